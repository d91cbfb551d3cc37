// Environment and helpers shared by the tests

class frb_cc_tb_env;
  virtual frb_cc_tb_if vif;
  frb_cc_tb_stream_driver db;
  frb_cc_tb_stream_driver fb;
  frb_cc_tb_grant_sink sink;
  frb_cc_tb_apb apb;
  frb_cc_tb_score score;
  frb_cc_tb_rates rates;
  string test_name;
  int errors;
  int checks;
  int min_checks;
  bit drained;

  // A fixed-rate flow with the sink always ready is granted within this
  // many cycles of becoming ready in the tests that ask for it. The figure
  // is the testbench's own, far above the 24-cycle grant latency, so that
  // only an eligibility estimate later than the true time exceeds it.
  localparam int LATENESS_LIMIT = 64;

  function new(virtual frb_cc_tb_if vif);
    this.vif = vif;
    db = new(vif, 0);
    fb = new(vif, 1);
    sink = new(vif);
    apb = new(vif);
    score = new();
    rates = new(score);
    score.rates = rates;
    min_checks = 100;
  endfunction

  function void expect_true(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s: %s", test_name, message);
    end
  endfunction

  function int total_errors();
    return errors + score.errors + apb.errors + frb_cc_model_errors();
  endfunction

  function int total_checks();
    return checks + score.checks + apb.checks;
  endfunction

  task cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  task wait_until(longint cycle);
    while (now() < cycle) @(negedge vif.clk);
  endtask

  // Reset at a random point of a cycle; queued stimulus is lost. The point
  // never falls on the rising edge, where the order against the flops and
  // the checkers' sampling would be a race of the simulator.
  task assert_reset();
    int delay = $urandom_range(CLK_PERIOD - 2, 1);
    if (delay >= CLK_PERIOD / 2) delay++;
    #(delay);
    vif.rst_n = 1'b0;
    db.flush();
    fb.flush();
  endtask

  // Release a quarter cycle after a rising edge and return at the falling
  // edge of cycle 0, where queued stimulus is presented
  task release_reset(int low_cycles);
    repeat (low_cycles) @(posedge vif.clk);
    #(CLK_PERIOD / 4);
    vif.rst_n = 1'b1;
    @(negedge vif.clk);
  endtask

  task pulse_reset(int low_cycles);
    assert_reset();
    release_reset(low_cycles);
  endtask

  task start_up();
    vif.rst_n = 1'b1;
    #1;
    vif.rst_n = 1'b0;
    apb.start();
    db.start();
    fb.start();
    sink.start();
    release_reset(8);
  endtask

  // Register access
  task write(logic [11:0] addr, logic [31:0] data, output bit slverr,
             input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    bit done;
    longint setup;
    apb.transfer(1, addr, data, strb, unused, slverr, done, setup);
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, output bit slverr);
    bit done;
    longint setup;
    apb.transfer(0, addr, '0, 4'h0, data, slverr, done, setup);
  endtask

  task write_expect(logic [11:0] addr, logic [31:0] data, bit refuse, string what,
                    logic [3:0] strb = 4'hf);
    bit slverr;
    write(addr, data, slverr, strb);
    if (!apb.last_done) return;
    expect_true(slverr == refuse, $sformatf("%s: write of %08h to %03h with strobes %b %s", what,
                                            data, addr, strb, slverr ? "refused" : "taken"));
  endtask

  task read_value(logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    expect_true(!slverr || !apb.last_done, $sformatf("read of %03h refused", addr));
  endtask

  task read_expect(logic [11:0] addr, logic [31:0] value, logic [31:0] mask, string what);
    logic [31:0] data;
    read_value(addr, data);
    if (!apb.last_done) return;
    expect_true((data & mask) == (value & mask), $sformatf(
                "%s: %03h reads %08h, expected %08h under mask %08h", what, addr, data, value, mask));
  endtask

  task set_param(logic [11:0] addr, longint value);
    write_expect(addr, 32'(value), 0, $sformatf("parameter %03h", addr));
  endtask

  // Flow setup. Every write must leave M at K x RATE_MIN or above, so the
  // maximum goes first unless it falls below the old K's floor.
  task configure(int f, int paths, bit fixed, int mss, longint max_rate);
    int old_paths = int'(score.flow[f].config_value[CONFIG_PATHS_LSB+:PATHS_W]);
    bit rate_first = max_rate >= old_paths * score.get(REG_RATE_MIN);
    if (rate_first)
      write_expect(flow_reg(f, REG_FLOW_MAX_RATE), 32'(max_rate), 0,
                   $sformatf("FLOW_MAX_RATE%0d", f));
    write_expect(flow_reg(f, REG_FLOW_CONFIG), config_word(paths, fixed, mss), 0,
                 $sformatf("FLOW_CONFIG%0d", f));
    if (!rate_first)
      write_expect(flow_reg(f, REG_FLOW_MAX_RATE), 32'(max_rate), 0,
                   $sformatf("FLOW_MAX_RATE%0d", f));
  endtask

  task enable(int f);
    write_expect(flow_reg(f, REG_FLOW_CONTROL), 32'h1, 0, $sformatf("enable of flow %0d", f));
  endtask

  task disable_flow(int f);
    write_expect(flow_reg(f, REG_FLOW_CONTROL), 32'h0, 0, $sformatf("disable of flow %0d", f));
  endtask

  task start_flow(int f, int paths, bit fixed, int mss, longint max_rate);
    configure(f, paths, fixed, mss, max_rate);
    enable(f);
  endtask

  // Stimulus
  function void doorbell(int f, longint bytes, longint at = -1);
    db.push({32'(bytes), 26'b0, 6'(f)}, at);
  endfunction

  function void feedback(int f, int p, int kind, longint at = -1);
    logic [63:0] data = '0;
    data[FB_FLOW_LSB+:FLOW_W] = 6'(f);
    data[FB_PATH_LSB+:PATH_W] = 2'(p);
    data[FB_KIND_LSB+:2] = 2'(kind);
    fb.push(data, at);
  endfunction

  task wait_streams_idle();
    while (!db.idle() || !fb.idle()) @(negedge vif.clk);
  endtask

  // Flow state through STATE_SELECT
  task read_state(int f, int p, logic [11:0] addr, output logic [31:0] data);
    write_expect(REG_STATE_SELECT, (32'(p) << SELECT_PATH_LSB) | 32'(f), 0, "STATE_SELECT");
    read_value(addr, data);
  endtask

  task flow_status(int f, output logic [31:0] status);
    read_value(flow_reg(f, REG_FLOW_STATUS), status);
  endtask

  // Stay clear of the flow's tick so that a read is decided
  task clear_of_tick(int f, int margin = 120);
    longint tick = score.next_tick(f, now());
    if (tick - now() < margin) wait_until(tick + 4);
  endtask

  // Counters and FLOW_STATUS move a few cycles after the tick, so wait
  // well past it by default
  task wait_tick(int f, int after = 40);
    wait_until(score.next_tick(f, now() + 1) + after);
  endtask

  // Compare Rc and Rt of every used path with the model and, when asked,
  // with the rates worked out here
  task check_rates(int f, string what, bit own = 0);
    logic [31:0] current, target, path_word;
    clear_of_tick(f, 160);
    for (int p = 0; p < score.flow[f].paths; p++) begin
      longint model_current, model_target;
      read_state(f, p, REG_STATE_RATE_CURRENT, current);
      read_value(REG_STATE_RATE_TARGET, target);
      model_current = longint'(frb_cc_model_expected_rate(f, p, 0));
      model_target = longint'(frb_cc_model_expected_rate(f, p, 1));
      expect_true(longint'(current) == model_current && longint'(target) == model_target,
                  $sformatf("%s: flow %0d path %0d Rc %0d Rt %0d, model %0d and %0d", what, f, p,
                            current, target, model_current, model_target));
      if (own) begin
        frb_cc_tb_rate_path st = rates.path[f][p];
        read_value(REG_STATE_PATH, path_word);
        expect_true(longint'(current) == st.current && longint'(target) == st.target &&
                    path_word[STATE_PATH_UP_BIT] == st.up &&
                    longint'(path_word[STATE_PATH_HOLD_LSB+:HOLD_W]) == st.hold &&
                    int'(path_word[STATE_PATH_I_LSB+:STEP_W]) == st.step_i &&
                    int'(path_word[STATE_PATH_J_LSB+:STEP_W]) == st.step_j,
                    $sformatf("%s: flow %0d path %0d Rc %0d Rt %0d STATE_PATH %08h, expected Rc %0d Rt %0d up %0d hold %0d i %0d j %0d",
                              what, f, p, current, target, path_word, st.current, st.target,
                              st.up, st.hold, st.step_i, st.step_j));
        read_state(f, p, REG_STATE_ALPHA, path_word);
        expect_true(longint'(path_word) == st.alpha, $sformatf(
                    "%s: flow %0d path %0d alpha %0d, expected %0d", what, f, p, path_word, st.alpha));
      end
      $display("[%0d] %s: flow %0d path %0d Rc %0d Rt %0d", now(), what, f, p, current, target);
    end
  endtask

  task ticks(int f, int count);
    repeat (count) wait_tick(f);
  endtask

  // Wait until every enabled flow's bytes are granted and nothing is left
  task wait_drained(int limit = 200000);
    longint start = now();
    longint left = score.bytes_left();
    while (!(score.drained() && db.idle() && vif.gr_tvalid !== 1'b1)) begin
      cycles(16);
      if (score.bytes_left() != left) begin
        left = score.bytes_left();
        last_progress = now();
      end
      if (now() - start > limit) begin
        expect_true(0, $sformatf("%0d bytes of enabled flows still ungranted after %0d cycles",
                                 score.bytes_left(), limit));
        foreach (score.flow[f])
          if (score.flow[f].enabled && score.flow[f].unsent() != 0)
            $display("[%0d] flow %0d: K = %0d, %s, MSS %0d, %0d bytes ungranted, last grant TIME %0d",
                     now(), f, score.flow[f].paths, score.flow[f].fixed ? "fixed rate" : "DCQCN",
                     score.flow[f].mss, score.flow[f].unsent(), score.flow[f].last_grant_time);
        return;
      end
    end
    drained = 1;
  endtask

  task wait_not_busy(int f, int limit = 2000);
    logic [31:0] status;
    longint start = now();
    do begin
      flow_status(f, status);
      if (now() - start > limit) begin
        expect_true(0, $sformatf("flow %0d still BUSY after %0d cycles", f, limit));
        return;
      end
    end while (status[STATUS_BUSY_BIT]);
  endtask

  // Unsent bytes and sequence against the bytes of the flow, tokens within
  // their range, and paths K to 3 with zero state, engine idle. The tokens
  // of a disabled flow are left to cc_disabled_tokens, because BURST may
  // have changed since the flow was disabled.
  task check_flow_state(int f);
    frb_cc_tb_flow fl = score.flow[f];
    logic [31:0] data;
    if (fl.epochs == 0) return;
    read_state(f, 0, REG_STATE_UNSENT, data);
    if (!fl.lost_track) begin
      expect_true(longint'(data) == fl.unsent(), $sformatf(
                  "flow %0d STATE_UNSENT %0d, expected %0d", f, data, fl.unsent()));
      read_value(REG_STATE_SEQUENCE, data);
      expect_true(longint'(data) == (fl.granted & 64'hFFFF_FFFF), $sformatf(
                  "flow %0d STATE_SEQUENCE %0d, expected %0d", f, data, fl.granted));
    end
    for (int p = 0; p < PATHS; p++) begin
      longint tokens;
      if (p < fl.paths && !fl.enabled) continue;
      read_state(f, p, REG_STATE_TOKENS, data);
      tokens = longint'(signed'(data));
      if (p < fl.paths) begin
        expect_true(tokens >= -longint'(fl.mss) * TOKEN_ONE &&
                    tokens <= score.get(REG_BURST) * TOKEN_ONE, $sformatf(
                    "flow %0d path %0d tokens %0d outside -MSS to BURST", f, p, tokens));
      end else begin
        expect_true(data == 0, $sformatf("flow %0d unused path %0d tokens %0d", f, p, tokens));
        for (int s = 2; s < 8; s++) begin
          if (s == 5) continue;
          read_value(REG_STATE_UNSENT + 12'(4 * s), data);
          expect_true(data == 0, $sformatf("flow %0d unused path %0d state %03h reads %08h", f, p,
                                           REG_STATE_UNSENT + 12'(4 * s), data));
        end
      end
    end
  endtask

  // Counters, FLOW_STATUS of every flow and the interrupt, engine idle
  task final_check(bit drain = 1);
    logic [31:0] data;
    logic [31:0] status;
    string names[8] = '{
        "CNT_DOORBELLS",
        "CNT_DOORBELL_DROPS",
        "CNT_GRANTS",
        "CNT_GRANTED_BYTES",
        "CNT_CNPS",
        "CNT_LOSSES",
        "CNT_TIMEOUTS",
        "CNT_FEEDBACK_DROPS"
    };
    $display("[%0d] final check", now());
    sink.mode = 0;
    sink.stall = 0;
    wait_streams_idle();
    if (drain) wait_drained();
    else drained = 0;
    while (vif.gr_tvalid === 1'b1) cycles(1);
    cycles(48);

    // Counters
    for (int i = 0; i < 8; i++) begin
      logic [11:0] addr = REG_CNT_DOORBELLS + 12'(4 * i);
      read_value(addr, data);
      if (score.counters_open && (i == 1 || i == 0)) continue;
      expect_true(longint'(data) == (score.counter(i) & 64'hFFFF_FFFF), $sformatf(
                  "%s reads %0d, expected %0d", names[i], data, score.counter(i)));
    end
    read_value(REG_CNT_CUTS, data);
    $display("[%0d] counters: doorbells %0d, drops %0d, grants %0d, bytes %0d, CNP %0d, LOSS %0d, TIMEOUT %0d, feedback drops %0d, cuts %0d",
             now(), score.counter(0), score.counter(1), score.counter(2), score.counter(3),
             score.counter(4), score.counter(5), score.counter(6), score.counter(7), data);
    read_value(REG_CNT_PATHS_DOWN, data);

    // FLOW_STATUS of every flow
    for (int f = 0; f < FLOWS; f++) begin
      frb_cc_tb_flow fl = score.flow[f];
      logic [3:0] used = 4'((1 << (fl.enable_cycle >= 0 ? fl.paths : 0)) - 1);
      flow_status(f, status);
      expect_true(status[STATUS_ENABLED_BIT] == fl.enabled && !status[STATUS_BUSY_BIT] &&
                  (status[STATUS_PATHS_UP_LSB+:PATHS] & ~used) == 0 &&
                  (status & ~32'h0000_0F03) == 0, $sformatf(
                  "FLOW_STATUS%0d reads %08h, flow %s, K = %0d", f, status,
                  fl.enabled ? "enabled" : "disabled", fl.paths));
    end

    if (score.lateness_samples > 0)
      $display("[%0d] fixed-rate grants decided at most %0d cycles after their flow was ready (%0d grants, limit %0d)",
               now(), score.lateness_worst, score.lateness_samples, score.lateness_limit);

    // Flow state of every flow that was enabled
    for (int f = 0; f < FLOWS; f++) check_flow_state(f);

    // Interrupt level against its registers
    read_value(REG_IRQ_STATUS, status);
    expect_true(vif.irq === |(status & score.irq_enable), $sformatf(
                "irq %b with IRQ_STATUS %08h and IRQ_ENABLE %08h", vif.irq, status, score.irq_enable));
    frb_cc_model_finish(32'(now()), int'(drained));
  endtask
endclass
