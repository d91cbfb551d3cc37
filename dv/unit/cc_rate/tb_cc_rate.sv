// Rate datapath unit testbench

module tb_cc_rate;
  import frb_cc_pkg::*;

  import "DPI-C" function void cc_rate_ref_params(
    input int rate_min,
    input int line_rate,
    input int rate_ai,
    input int rate_hai,
    input int rate_init,
    input int alpha_shift,
    input int recovery_steps,
    input int byte_shift,
    input int hold_ticks
  );
  import "DPI-C" function int cc_rate_ref_step(
    input int op,
    input int first,
    input int in_use,
    input int fixed,
    input int paths,
    input int max_rate,
    input int kind,
    input int sum_up,
    input int in_fields[11],
    output int out_fields[11]
  );
  import "DPI-C" function int cc_rate_ref_share(
    input int max_rate,
    input int paths
  );
  import "DPI-C" function void cc_rate_ref_recip(
    input int rate,
    output int q,
    output int n
  );
  import "DPI-C" function longint cc_rate_ref_wait(
    input longint deficit,
    input int q,
    input int n
  );
  import "DPI-C" function int cc_rate_ref_guarantee_sweep(
    input int stride,
    output int checks
  );
  import "DPI-C" function int cc_rate_ref_share_sweep(output int checks);

  localparam int MAX_CYCLES = 3_000_000;
  localparam int WATCHDOG_CYCLES = 2000;
  localparam int RESET_CYCLES = 5;
  localparam int MAX_REPORTS = 30;
  localparam int PULSE_SLACK = 2;
  localparam int RANDOM_GROUPS = 3000;
  localparam int PARAM_EVERY = 60;
  localparam int COVER_FLOOR = 10;
  localparam int RATE_TOP = (1 << RATE_W) - 1;
  localparam int TOKEN_LOW = -MSS_MAX * 4096;

  // Flags returned by the model
  localparam int F_CUT = 0;
  localparam int F_DOWN = 1;
  localparam int F_ROW_TIMEOUT = 2;
  localparam int F_ROW_HOLD = 3;
  localparam int F_ROW_COME_BACK = 4;
  localparam int F_ROW_LOSS = 5;
  localparam int F_ROW_CNP = 6;
  localparam int F_ROW_QUIET = 7;
  localparam int F_ROW_FIXED = 8;
  localparam int F_FAST = 9;
  localparam int F_ADDITIVE = 10;
  localparam int F_HYPER = 11;
  localparam int F_LIMIT_BINDING = 12;
  localparam int F_NEGATIVE_HEADROOM = 13;
  localparam int F_ZERO_HEADROOM = 14;
  localparam int F_TARGET_AT_LINE = 15;
  localparam int F_BYTE_STEP = 16;
  localparam int F_UNUSED = 17;
  localparam int F_ENABLE = 18;
  localparam int F_I_SATURATED = 19;
  localparam int F_J_SATURATED = 20;
  localparam int F_FLOOR_AT_MIN = 21;
  localparam int NUM_FLAGS = 22;
  localparam string FLAG_NAMES[NUM_FLAGS] = '{
      "cut",
      "down",
      "row timeout",
      "row hold",
      "row come back",
      "row loss",
      "row cnp",
      "row quiet",
      "row fixed",
      "fast recovery",
      "additive increase",
      "hyper increase",
      "limit binding",
      "negative headroom",
      "zero headroom",
      "target at line rate",
      "byte counter step",
      "path not in use",
      "enable",
      "i at 15",
      "j at 15",
      "cut floored at RATE_MIN"
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  params_t   params;
  logic      in_valid;
  rate_in_t  in_entry;
  logic      out_valid;
  rate_out_t out_result;
  logic      cut_pulse;
  logic      down_pulse;

  frb_cc_rate u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_params        (params),
      .pipe_rate_valid    (in_valid),
      .pipe_rate_entry    (in_entry),
      .rate_pipe_valid    (out_valid),
      .rate_pipe_result   (out_result),
      .rate_regs_cut      (cut_pulse),
      .rate_regs_path_down(down_pulse)
  );

  typedef struct {
    longint    due;
    rate_in_t  entry;
    rate_out_t result;
    int        flags;
    string     what;
  } expect_t;

  expect_t expected_q[$];
  longint  cut_q[$];
  longint  down_q[$];
  int      cut_delay = -1;
  int      down_delay = -1;
  longint  cycle = 0;
  longint  last_progress = 0;
  int      errors = 0;
  int      checks = 0;
  int      paths_sent = 0;
  int      results_seen = 0;
  int      cuts_seen = 0;
  int      downs_seen = 0;
  int      cover_count[NUM_FLAGS];
  string   test_name = "table";

  task automatic fail(input string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%s: %s", test_name, message);
    end
  endtask

  task automatic check(input bit ok, input string message);
    checks++;
    if (!ok) fail(message);
  endtask

  function automatic string show_rate(input path_rate_t rate);
    return $sformatf(
        "up %0d hold %0d Rc %0d Rt %0d alpha %0d i %0d j %0d recip %0d exp %0d",
        rate.up,
        rate.hold,
        rate.rate_current,
        rate.rate_target,
        rate.alpha,
        rate.step_i,
        rate.step_j,
        rate.recip,
        rate.recip_exp
    );
  endfunction

  function automatic string show_entry(input rate_in_t e);
    return $sformatf(
        "%s first %0d path %0d in_use %0d fixed %0d K %0d M %0d kind %s sum_up %0d, %s, tokens %0d bytes %0d",
        e.op.name(),
        e.first,
        e.path,
        e.in_use,
        e.fixed,
        e.paths,
        e.max_rate,
        e.kind.name(),
        e.sum_up,
        show_rate(e.rate),
        e.tokens,
        e.bytes
    );
  endfunction

  function automatic string show_result(input rate_out_t r);
    return $sformatf("path %0d, %s, tokens %0d bytes %0d cut %0d down %0d", r.path, show_rate(
                     r.rate), r.tokens, r.bytes, r.cut, r.down);
  endfunction

  // Path state with its reciprocal as the engine keeps it
  function automatic path_rate_t make_rate(input bit up, input int hold, input int rc, input int rt,
                                           input int alpha, input int step_i, input int step_j);
    path_rate_t rate;
    int q, n;
    cc_rate_ref_recip(rc, q, n);
    rate.up = up;
    rate.hold = HOLD_W'(hold);
    rate.rate_current = RATE_W'(rc);
    rate.rate_target = RATE_W'(rt);
    rate.alpha = ALPHA_W'(alpha);
    rate.step_i = STEP_W'(step_i);
    rate.step_j = STEP_W'(step_j);
    rate.recip = RECIP_W'(q);
    rate.recip_exp = RECIP_EXP_W'(n);
    return rate;
  endfunction

  function automatic rate_in_t make_tick(input bit first, input int path, input bit in_use,
                                         input bit fixed, input int paths, input int max_rate,
                                         input kind_e kind, input path_rate_t rate,
                                         input int tokens, input int bytes, input int sum_up);
    rate_in_t e;
    e.op = RATE_OP_TICK;
    e.first = first;
    e.path = PATH_W'(path);
    e.in_use = in_use;
    e.fixed = fixed;
    e.paths = PATHS_W'(paths);
    e.max_rate = RATE_W'(max_rate);
    e.kind = kind;
    e.rate = rate;
    e.tokens = TOKEN_W'(tokens);
    e.bytes = BYTES_W'(bytes);
    e.sum_up = SUM_W'(sum_up);
    return e;
  endfunction

  function automatic rate_in_t random_entry();
    rate_in_t e;
    logic [($bits(rate_in_t)+31)/32*32-1:0] bits;
    for (int w = 0; w < $bits(bits); w += 32) begin
      bits[w+:32] = $urandom();
    end
    e = rate_in_t'(bits[$bits(rate_in_t)-1:0]);
    return e;
  endfunction

  // Expected result of one path from the reference
  function automatic int model_step(input rate_in_t e, output rate_out_t want);
    int fields_in [11];
    int fields_out[11];
    int flags;
    fields_in[0] = int'(e.rate.up);
    fields_in[1] = int'(e.rate.hold);
    fields_in[2] = int'(e.rate.rate_current);
    fields_in[3] = int'(e.rate.rate_target);
    fields_in[4] = int'(e.rate.alpha);
    fields_in[5] = int'(e.rate.step_i);
    fields_in[6] = int'(e.rate.step_j);
    fields_in[7] = int'(e.rate.recip);
    fields_in[8] = int'(e.rate.recip_exp);
    fields_in[9] = int'(e.tokens);
    fields_in[10] = int'(e.bytes);
    flags = cc_rate_ref_step(int'(e.op), int'(e.first), int'(e.in_use), int'(e.fixed), int'(e.paths
                             ), int'(e.max_rate), int'(e.kind), int'(e.sum_up), fields_in,
                             fields_out);
    want.path = e.path;
    want.rate.up = fields_out[0][0];
    want.rate.hold = HOLD_W'(fields_out[1]);
    want.rate.rate_current = RATE_W'(fields_out[2]);
    want.rate.rate_target = RATE_W'(fields_out[3]);
    want.rate.alpha = ALPHA_W'(fields_out[4]);
    want.rate.step_i = STEP_W'(fields_out[5]);
    want.rate.step_j = STEP_W'(fields_out[6]);
    want.rate.recip = RECIP_W'(fields_out[7]);
    want.rate.recip_exp = RECIP_EXP_W'(fields_out[8]);
    want.tokens = TOKEN_W'(fields_out[9]);
    want.bytes = BYTES_W'(fields_out[10]);
    want.cut = flags[F_CUT];
    want.down = flags[F_DOWN];
    return flags;
  endfunction

  task automatic set_params(input params_t value);
    params = value;
    cc_rate_ref_params(int'(value.rate_min), int'(value.line_rate), int'(value.rate_ai), int'(
                       value.rate_hai), int'(value.rate_init), int'(value.alpha_shift), int'(
                       value.recovery_steps), int'(value.byte_shift), int'(value.hold_ticks));
  endtask

  function automatic params_t reset_params();
    params_t value;
    value.period = PERIOD_RESET;
    value.rate_min = RATE_MIN_RESET;
    value.line_rate = LINE_RATE_RESET;
    value.burst = BURST_RESET;
    value.rate_ai = RATE_AI_RESET;
    value.rate_hai = RATE_HAI_RESET;
    value.rate_init = RATE_INIT_RESET;
    value.alpha_shift = ALPHA_SHIFT_RESET;
    value.recovery_steps = RECOVERY_RESET;
    value.byte_shift = BYTE_SHIFT_RESET;
    value.hold_ticks = HOLD_RESET;
    return value;
  endfunction

  // Drive one path in the next cycle and queue its expected result
  task automatic send(input rate_in_t e, input string what, output rate_out_t want);
    expect_t item;
    int flags;
    @(posedge clk);
    #1;
    in_valid = 1'b1;
    in_entry = e;
    flags = model_step(e, want);
    item.due = cycle + RATE_LATENCY;
    item.entry = e;
    item.result = want;
    item.flags = flags;
    item.what = what;
    expected_q.push_back(item);
    if (flags[F_CUT]) cut_q.push_back(cycle);
    if (flags[F_DOWN]) down_q.push_back(cycle);
    for (int b = 0; b < NUM_FLAGS; b++) begin
      if (flags[b]) cover_count[b]++;
    end
    paths_sent++;
  endtask

  task automatic send_only(input rate_in_t e, input string what);
    rate_out_t want;
    send(e, what, want);
  endtask

  // Idle cycles carry junk, which the datapath must ignore
  task automatic idle(input int count);
    repeat (count) begin
      @(posedge clk);
      #1;
      in_valid = 1'b0;
      in_entry = random_entry();
    end
  endtask

  task automatic drain();
    idle(1);
    while (expected_q.size() > 0 || cut_q.size() > 0 || down_q.size() > 0) begin
      idle(1);
    end
    idle(1);
  endtask

  task automatic change_params(input params_t value);
    drain();
    set_params(value);
    idle(1);
  endtask

  // Compare a result with the model, field by field
  task automatic compare(input expect_t item);
    rate_out_t got;
    rate_out_t want;
    string     where;
    got   = out_result;
    want  = item.result;
    where = $sformatf("%s (%s)", item.what, show_entry(item.entry));
    check(got.path === want.path, $sformatf("%s: path %0d, expected %0d", where, got.path,
                                            want.path));
    check(got.rate.up === want.rate.up && got.rate.hold === want.rate.hold, $sformatf(
          "%s: up %0d hold %0d, expected up %0d hold %0d", where, got.rate.up, got.rate.hold,
          want.rate.up, want.rate.hold));
    check(got.rate.rate_current === want.rate.rate_current, $sformatf(
          "%s: Rc %0d, expected %0d", where, got.rate.rate_current, want.rate.rate_current));
    check(got.rate.rate_target === want.rate.rate_target, $sformatf(
          "%s: Rt %0d, expected %0d", where, got.rate.rate_target, want.rate.rate_target));
    check(got.rate.alpha === want.rate.alpha, $sformatf("%s: alpha %0d, expected %0d", where,
                                                        got.rate.alpha, want.rate.alpha));
    check(got.rate.step_i === want.rate.step_i && got.rate.step_j === want.rate.step_j,
          $sformatf("%s: i %0d j %0d, expected i %0d j %0d", where, got.rate.step_i,
                    got.rate.step_j, want.rate.step_i, want.rate.step_j));
    check(got.rate.recip === want.rate.recip && got.rate.recip_exp === want.rate.recip_exp,
          $sformatf("%s: recip %0d exp %0d, expected recip %0d exp %0d", where, got.rate.recip,
                    got.rate.recip_exp, want.rate.recip, want.rate.recip_exp));
    check(got.tokens === want.tokens, $sformatf("%s: tokens %0d, expected %0d", where,
                                                got.tokens, want.tokens));
    check(got.bytes === want.bytes, $sformatf("%s: byte counter %0d, expected %0d", where,
                                              got.bytes, want.bytes));
    check(got.cut === want.cut && got.down === want.down, $sformatf(
          "%s: cut %0d down %0d, expected cut %0d down %0d", where, got.cut, got.down, want.cut,
          want.down));
    check_guarantee(got.rate);
  endtask

  // The wait from the returned reciprocal must never exceed ceil(D / Rc)
  task automatic check_guarantee(input path_rate_t rate);
    longint deficits[4];
    longint rc;
    rc = longint'(rate.rate_current);
    if (rc == 0) return;
    deficits[0] = 1;
    deficits[1] = rc + 1;
    deficits[2] = longint'(MSS_MAX) * 4096;
    deficits[3] = longint'($urandom_range(1, MSS_MAX * 4096));
    foreach (deficits[d]) begin
      longint exact;
      longint wait_cycles;
      exact = (deficits[d] + rc - 1) / rc;
      wait_cycles = cc_rate_ref_wait(deficits[d], int'(rate.recip), int'(rate.recip_exp));
      check(wait_cycles <= exact, $sformatf(
            "Rc %0d, recip %0d exp %0d: deficit %0d waits %0d cycles, above ceil(D / R) = %0d", rc,
            rate.recip, rate.recip_exp, deficits[d], wait_cycles, exact));
    end
  endtask

  // Pulses come at one fixed delay after their path enters, learned from the first pulse
  task automatic watch_pulse(input logic pulse, ref longint queue[$], ref int delay,
                             input string name, ref int seen);
    if (pulse === 1'b1) begin
      seen++;
      if (queue.size() == 0) begin
        check(1'b0, $sformatf("%s pulse in cycle %0d with no %s expected", name, cycle, name));
      end else begin
        if (delay < 0) begin
          delay = int'(cycle - queue[0]);
          $display("tb_cc_rate: %s pulse %0d cycles after its path entered", name, delay);
          check(delay >= 0 && delay <= RATE_LATENCY + PULSE_SLACK, $sformatf(
                "%s pulse %0d cycles after its path entered", name, delay));
        end
        check(cycle == queue[0] + delay, $sformatf(
              "%s pulse in cycle %0d for a path that entered in cycle %0d, delay %0d", name, cycle,
              queue[0], delay));
        void'(queue.pop_front());
      end
    end else if (queue.size() > 0) begin
      if ((delay >= 0 && cycle >= queue[0] + delay) ||
          (delay < 0 && cycle > queue[0] + RATE_LATENCY + PULSE_SLACK)) begin
        check(1'b0, $sformatf("no %s pulse for the path that entered in cycle %0d", name, queue[0]
              ));
        void'(queue.pop_front());
      end
    end else if (pulse !== 1'b0) begin
      check(1'b0, $sformatf("%s pulse is %b in cycle %0d", name, pulse, cycle));
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Check the outputs in the middle of each cycle
  always @(negedge clk) begin
    if (rst_n) begin
      if (expected_q.size() > 0 && expected_q[0].due == cycle) begin
        check(out_valid === 1'b1, $sformatf("no result in cycle %0d for %s", cycle,
                                            expected_q[0].what));
        if (out_valid === 1'b1) begin
          compare(expected_q[0]);
        end
        void'(expected_q.pop_front());
        results_seen++;
        last_progress = cycle;
      end else begin
        check(out_valid === 1'b0, $sformatf("rate_pipe_valid %b in cycle %0d with no result due",
                                            out_valid, cycle));
        if (expected_q.size() > 0 && expected_q[0].due < cycle) begin
          fail($sformatf("result for %s lost", expected_q[0].what));
          void'(expected_q.pop_front());
        end
      end
      watch_pulse(cut_pulse, cut_q, cut_delay, "cut", cuts_seen);
      watch_pulse(down_pulse, down_q, down_delay, "path down", downs_seen);
    end
  end

  // Watchdog on the length of the run and on results that stop coming
  initial begin
    forever begin
      @(negedge clk);
      if (expected_q.size() == 0) last_progress = cycle;
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        fail($sformatf("watchdog: no result in %0d cycles, %0d waiting", WATCHDOG_CYCLES,
                       expected_q.size()));
        finish_test(1'b0);
      end
      if (cycle > MAX_CYCLES) begin
        fail($sformatf("watchdog: %0d cycles", MAX_CYCLES));
        finish_test(1'b0);
      end
    end
  end

  // Check the model against a value worked out by hand
  task automatic expect_value(input string what, input longint got, input longint want);
    check(got == want, $sformatf("model: %s is %0d, worked out by hand as %0d", what, got, want));
  endtask

  // One path alone as a tick of a one-path flow
  task automatic single(input string what, input bit fixed, input kind_e kind,
                        input path_rate_t rate, input int tokens, input int bytes,
                        output rate_out_t want);
    send(make_tick(1'b1, 0, 1'b1, fixed, 1, RATE_TOP, kind, rate, tokens, bytes,
                   rate.up ? int'(rate.rate_current) : 0), what, want);
  endtask

  task automatic test_table();
    rate_out_t want;
    params_t   value;
    $display("tb_cc_rate: one path through every row of the tick table");
    value = reset_params();
    change_params(value);

    // Take an up path down
    single("timeout, DCQCN", 1'b0, KIND_TIMEOUT, make_rate(1'b1, 0, 100000, 200000, 30000, 7, 3),
           -5000, 123456, want);
    expect_value("timeout Rc", want.rate.rate_current, 256);
    expect_value("timeout Rt", want.rate.rate_target, 100000);
    expect_value("timeout hold", want.rate.hold, 4);
    expect_value("timeout up", want.rate.up, 0);
    expect_value("timeout tokens", want.tokens, 0);
    expect_value("timeout bytes", want.bytes, 0);
    expect_value("timeout i", want.rate.step_i, 0);
    expect_value("timeout alpha", want.rate.alpha, 30000);
    expect_value("timeout down", want.down, 1);
    single("timeout, fixed", 1'b1, KIND_TIMEOUT, make_rate(1'b1, 0, 100000, 100000, 65536, 2, 2),
           777, 5, want);
    expect_value("fixed timeout Rc", want.rate.rate_current, 100000);
    expect_value("fixed timeout Rt", want.rate.rate_target, 100000);
    expect_value("fixed timeout down", want.down, 1);
    expect_value("fixed timeout cut", want.cut, 0);

    // Count down the hold and bring paths back
    for (int k = 0; k < 4; k++) begin
      single($sformatf("hold, DCQCN, %s recorded", kind_e'(k)), 1'b0, kind_e'(k), make_rate(
             1'b0, 3, 256, 50000, 40000, 0, 0), 0, 0, want);
      expect_value("hold count", want.rate.hold, 2);
      expect_value("hold up", want.rate.up, 0);
      single($sformatf("come back, DCQCN, %s recorded", kind_e'(k)), 1'b0, kind_e'(k), make_rate(
             1'b0, 1, 256, 50000, 40000, 0, 0), 0, 0, want);
      expect_value("come back up", want.rate.up, 1);
      expect_value("come back hold", want.rate.hold, 0);
      expect_value("come back Rc", want.rate.rate_current, 256);
      expect_value("come back Rt", want.rate.rate_target, 50000);
      single($sformatf("hold, fixed, %s recorded", kind_e'(k)), 1'b1, kind_e'(k), make_rate(
             1'b0, 200, 3000, 3000, 0, 0, 0), 0, 0, want);
      single($sformatf("come back, fixed, %s recorded", kind_e'(k)), 1'b1, kind_e'(k), make_rate(
             1'b0, 1, 3000, 3000, 0, 0, 0), 0, 0, want);
      expect_value("fixed come back Rc", want.rate.rate_current, 3000);
    end
    single("hold at 255", 1'b0, KIND_NONE, make_rate(1'b0, 255, 256, 1000, 0, 0, 0), 0, 0, want);
    expect_value("hold from 255", want.rate.hold, 254);

    // Cut on LOSS and CNP
    single("loss halves Rc rounding up", 1'b0, KIND_LOSS, make_rate(1'b1, 0, 1001, 4000, 1000, 9,
           9), 4096, 99999, want);
    expect_value("loss Rc", want.rate.rate_current, 501);
    expect_value("loss Rt", want.rate.rate_target, 1001);
    expect_value("loss alpha", want.rate.alpha, 65536);
    expect_value("loss i", want.rate.step_i, 0);
    expect_value("loss bytes", want.bytes, 0);
    expect_value("loss tokens kept", want.tokens, 4096);
    expect_value("loss cut", want.cut, 1);
    single("cnp with alpha 0", 1'b0, KIND_CNP, make_rate(1'b1, 0, 70000, 90000, 0, 3, 4), -100, 7,
           want);
    expect_value("cnp alpha 0 Rc", want.rate.rate_current, 70000);
    expect_value("cnp alpha 0 Rt", want.rate.rate_target, 70000);
    expect_value("cnp alpha 0 alpha", want.rate.alpha, 4096);
    single("cnp with alpha 1, floored at RATE_MIN", 1'b0, KIND_CNP, make_rate(1'b1, 0, 300, 300,
           65536, 0, 0), 0, 0, want);
    expect_value("cnp floor Rc", want.rate.rate_current, 256);
    expect_value("cnp floor alpha", want.rate.alpha, 65536);
    single("cnp with alpha 1/2 at the top rate", 1'b0, KIND_CNP, make_rate(1'b1, 0, RATE_TOP,
           RATE_TOP, 32768, 15, 15), 0, BYTES_MAX, want);
    expect_value("cnp half Rc", want.rate.rate_current, 786432);
    expect_value("cnp half alpha", want.rate.alpha, 32768 - 2048 + 4096);
    single("cnp with alpha 65535", 1'b0, KIND_CNP, make_rate(1'b1, 0, RATE_TOP, RATE_TOP, 65535, 1,
           1), 0, 0, want);
    single("loss with alpha 0", 1'b0, KIND_LOSS, make_rate(1'b1, 0, 5000, 6000, 0, 1, 1), 0, 0,
           want);
    expect_value("loss alpha 0 Rc", want.rate.rate_current, 2500);
    single("fixed cnp changes nothing", 1'b1, KIND_CNP, make_rate(1'b1, 0, 4000, 4000, 1234, 3, 4
           ), -20000, 4242, want);
    expect_value("fixed cnp Rc", want.rate.rate_current, 4000);
    expect_value("fixed cnp alpha", want.rate.alpha, 1234);
    expect_value("fixed cnp i", want.rate.step_i, 3);
    expect_value("fixed cnp bytes", want.bytes, 4242);
    expect_value("fixed cnp cut", want.cut, 0);
    single("fixed loss changes nothing", 1'b1, KIND_LOSS, make_rate(1'b1, 0, 4000, 4000, 1234, 3,
           4), -20000, 1 << 20, want);
    single("fixed quiet changes nothing", 1'b1, KIND_NONE, make_rate(1'b1, 0, 4000, 4000, 1234, 3,
           4), 5, 1 << 20, want);
    expect_value("fixed quiet j", want.rate.step_j, 4);
    expect_value("fixed quiet bytes", want.bytes, 1 << 20);

    // Step quietly through the three increases
    single("fast recovery", 1'b0, KIND_NONE, make_rate(1'b1, 0, 1000, 3000, 65536, 0, 0), 8, 10,
           want);
    expect_value("fast Rt", want.rate.rate_target, 3000);
    expect_value("fast Rc", want.rate.rate_current, 2000);
    expect_value("fast alpha", want.rate.alpha, 61440);
    expect_value("fast i", want.rate.step_i, 1);
    expect_value("fast tokens kept", want.tokens, 8);
    single("fast recovery, i reaches F - 1", 1'b0, KIND_NONE, make_rate(1'b1, 0, 1000, 3001, 0, 3,
           4), 0, 0, want);
    expect_value("fast at F - 1 Rt", want.rate.rate_target, 3001);
    expect_value("fast at F - 1 Rc", want.rate.rate_current, 2000);
    single("additive, i reaches F", 1'b0, KIND_NONE, make_rate(1'b1, 0, 1000, 3000, 100, 4, 0), 0,
           0, want);
    expect_value("additive Rt", want.rate.rate_target, 3000 + 1024);
    expect_value("additive Rc", want.rate.rate_current, (1000 + 4024) >> 1);
    expect_value("additive alpha", want.rate.alpha, 100 - 6);
    single("additive, j reaches F with the byte counter", 1'b0, KIND_NONE, make_rate(1'b1, 0, 1000,
           3000, 100, 3, 4), 0, 1 << 17, want);
    expect_value("additive by j, j", want.rate.step_j, 5);
    expect_value("additive by j, bytes", want.bytes, 0);
    expect_value("additive by j, Rt", want.rate.rate_target, 4024);
    single("additive, i above F and j at F", 1'b0, KIND_NONE, make_rate(1'b1, 0, 1000, 3000, 100,
           5, 5), 0, (1 << 17) - 1, want);
    expect_value("i above F alone, Rt", want.rate.rate_target, 4024);
    single("additive, i at F and j above F", 1'b0, KIND_NONE, make_rate(1'b1, 0, 1000, 3000, 100,
           4, 5), 0, 1 << 17, want);
    expect_value("j above F alone, Rt", want.rate.rate_target, 4024);
    single("hyper, i and j above F", 1'b0, KIND_NONE, make_rate(1'b1, 0, 1000, 3000, 100, 5, 5), 0,
           (1 << 17) + 3, want);
    expect_value("hyper Rt", want.rate.rate_target, 3000 + 8192);
    expect_value("hyper bytes", want.bytes, 3);
    expect_value("hyper j", want.rate.step_j, 6);
    single("hyper, i and j at 15", 1'b0, KIND_NONE, make_rate(1'b1, 0, 400000, 500000, 1, 15, 15),
           0, BYTES_MAX, want);
    expect_value("i saturated", want.rate.step_i, 15);
    expect_value("j saturated", want.rate.step_j, 15);
    expect_value("saturated bytes", want.bytes, BYTES_MAX - (1 << 17));
    expect_value("alpha 1 quiet", want.rate.alpha, 1);
    single("quiet, alpha 0", 1'b0, KIND_NONE, make_rate(1'b1, 0, 400000, 500000, 0, 14, 0), 0, 0,
           want);
    expect_value("quiet alpha 0", want.rate.alpha, 0);
    expect_value("i to 15", want.rate.step_i, 15);
    single("quiet, byte counter just below", 1'b0, KIND_NONE, make_rate(1'b1, 0, 400000, 500000,
           17, 1, 14), 0, (1 << 17) - 1, want);
    expect_value("below threshold j", want.rate.step_j, 14);
    expect_value("below threshold bytes", want.bytes, (1 << 17) - 1);
    single("quiet, byte counter at", 1'b0, KIND_NONE, make_rate(1'b1, 0, 400000, 500000, 17, 1, 14
           ), 0, 1 << 17, want);
    expect_value("at threshold j", want.rate.step_j, 15);
    single("hyper capped at the line rate", 1'b0, KIND_NONE, make_rate(1'b1, 0, RATE_TOP - 20,
           RATE_TOP - 10, 0, 15, 15), 0, 1 << 18, want);
    expect_value("line cap Rt", want.rate.rate_target, RATE_TOP);
    expect_value("line cap Rc", want.rate.rate_current, RATE_TOP - 10);
    single("additive at the line rate", 1'b0, KIND_NONE, make_rate(1'b1, 0, RATE_TOP, RATE_TOP, 0,
           8, 0), 0, 0, want);
    expect_value("at line Rc", want.rate.rate_current, RATE_TOP);

    // Try a low line rate and the other parameter limits
    value.line_rate = 20'd50000;
    value.rate_ai = 20'd40000;
    change_params(value);
    single("additive capped by a low line rate", 1'b0, KIND_NONE, make_rate(1'b1, 0, 20000, 30000,
           0, 8, 0), 0, 0, want);
    expect_value("low line Rt", want.rate.rate_target, 50000);
    expect_value("low line Rc", want.rate.rate_current, 35000);
    value = reset_params();
    value.alpha_shift = 4'd1;
    value.recovery_steps = 4'd1;
    value.byte_shift = 5'd6;
    value.hold_ticks = 8'd1;
    value.rate_min = 20'd1;
    change_params(value);
    single("G 1 cut", 1'b0, KIND_CNP, make_rate(1'b1, 0, 3, 3, 65536, 0, 0), 0, 0, want);
    expect_value("G 1 cut alpha", want.rate.alpha, 65536);
    expect_value("G 1 cut Rc", want.rate.rate_current, 2);
    single("G 1 quiet", 1'b0, KIND_NONE, make_rate(1'b1, 0, 3, 3, 65536, 0, 0), 0, 64, want);
    expect_value("G 1 quiet alpha", want.rate.alpha, 32768);
    expect_value("F 1 hyper needs i and j at 2", want.rate.rate_target, 3 + 1024);
    single("F 1 hyper", 1'b0, KIND_NONE, make_rate(1'b1, 0, 3, 3, 65536, 1, 1), 0, 64, want);
    expect_value("F 1 hyper Rt", want.rate.rate_target, 3 + 8192);
    single("byte shift 6 just below", 1'b0, KIND_NONE, make_rate(1'b1, 0, 3, 3, 0, 0, 0), 0, 63,
           want);
    expect_value("byte shift 6 below", want.rate.step_j, 0);
    single("hold 1 timeout", 1'b0, KIND_TIMEOUT, make_rate(1'b1, 0, 5, 9, 0, 0, 0), 0, 0, want);
    expect_value("hold 1", want.rate.hold, 1);
    expect_value("RATE_MIN 1", want.rate.rate_current, 1);
    value.alpha_shift = 4'd10;
    value.recovery_steps = 4'd14;
    value.byte_shift = 5'd24;
    value.hold_ticks = 8'd255;
    change_params(value);
    single("G 10 cut", 1'b0, KIND_CNP, make_rate(1'b1, 0, 1000, 1000, 65536, 0, 0), 0, 0, want);
    expect_value("G 10 cut alpha", want.rate.alpha, 65536);
    single("G 10 quiet", 1'b0, KIND_NONE, make_rate(1'b1, 0, 1000, 1000, 65536, 0, 0), 0, 0, want);
    expect_value("G 10 quiet alpha", want.rate.alpha, 65536 - 64);
    single("F 14 fast at i 13", 1'b0, KIND_NONE, make_rate(1'b1, 0, 1000, 2000, 0, 12, 13), 0, 0,
           want);
    expect_value("F 14 fast Rt", want.rate.rate_target, 2000);
    single("F 14 hyper at 15", 1'b0, KIND_NONE, make_rate(1'b1, 0, 1000, 2000, 0, 14, 14), 0,
           1 << 24, want);
    expect_value("F 14 hyper Rt", want.rate.rate_target, 2000 + 8192);
    expect_value("byte shift 24 at", want.bytes, 0);
    single("byte shift 24 below", 1'b0, KIND_NONE, make_rate(1'b1, 0, 1000, 2000, 0, 14, 14), 0,
           (1 << 24) - 1, want);
    expect_value("F 14 additive at j 14", want.rate.rate_target, 2000 + 1024);
    single("hold 255 timeout", 1'b0, KIND_TIMEOUT, make_rate(1'b1, 0, 5, 9, 0, 0, 0), 0, 0, want);
    expect_value("hold 255", want.rate.hold, 255);

    // Pass paths not in use unchanged
    value = reset_params();
    change_params(value);
    for (int k = 0; k < 4; k++) begin
      rate_in_t e;
      e = make_tick(1'b1, 3, 1'b0, k[0], 3, 5000, kind_e'(k), make_rate(1'b1, 0, 777, 888, 999, 1,
                    2), -3, 44, 777);
      send(e, $sformatf("path not in use, %s recorded", kind_e'(k)), want);
      expect_value("unused Rc", want.rate.rate_current, 777);
      expect_value("unused cut", want.cut, 0);
      expect_value("unused down", want.down, 0);
      e.rate = '0;
      e.tokens = '0;
      e.bytes = '0;
      send(e, "cleared path not in use", want);
    end
    drain();
  endtask

  // One tick of a flow: the paths in rotated order from s, back to back
  task automatic tick(input string what, input bit fixed, input int paths, input int max_rate,
                      input int start, input kind_e kinds[4], input path_rate_t rates[4],
                      input int tokens[4], input int bytes[4], output rate_out_t results[4]);
    int sum;
    sum = 0;
    for (int p = 0; p < paths; p++) begin
      if (rates[p].up) sum += int'(rates[p].rate_current);
    end
    for (int n = 0; n < paths; n++) begin
      int p;
      p = (start + n) % paths;
      send(make_tick(n == 0, p, 1'b1, fixed, paths, max_rate, kinds[p], rates[p], tokens[p],
                     bytes[p], sum), $sformatf("%s, path %0d", what, p), results[p]);
    end
  endtask

  task automatic test_limit();
    rate_out_t  results [4];
    path_rate_t rates   [4];
    kind_e      kinds   [4];
    int         tokens  [4];
    int         bytes   [4];
    params_t    value;
    $display("tb_cc_rate: coupled limit");
    value = reset_params();
    value.rate_min = 20'd10;
    change_params(value);
    foreach (tokens[p]) begin
      tokens[p] = 0;
      bytes[p]  = 0;
      kinds[p]  = KIND_NONE;
    end

    // Bring path 1 back at RATE_MIN beside a path at the maximum
    for (int s = 0; s < 2; s++) begin
      rates[0] = make_rate(1'b1, 0, 1000, 1000, 0, 9, 9);
      rates[1] = make_rate(1'b0, 1, 10, 900, 0, 0, 0);
      tick($sformatf("come back over the maximum, s %0d", s), 1'b0, 2, 1000, s, kinds, rates,
           tokens, bytes, results);
      expect_value("path 0 kept at the maximum", results[0].rate.rate_current, 1000);
      expect_value("path 0 target rises", results[0].rate.rate_target, 1000 + 8192);
      expect_value("path 1 back at RATE_MIN", results[1].rate.rate_current, 10);
      expect_value("path 1 up", results[1].rate.up, 1);
    end

    // Share positive headroom in order
    for (int s = 0; s < 2; s++) begin
      rates[0] = make_rate(1'b1, 0, 1000, 3000, 0, 0, 0);
      rates[1] = make_rate(1'b1, 0, 1500, 3000, 0, 0, 0);
      tick($sformatf("positive headroom, s %0d", s), 1'b0, 2, 3000, s, kinds, rates, tokens,
           bytes, results);
      if (s == 0) begin
        expect_value("first path takes the headroom", results[0].rate.rate_current, 1500);
        expect_value("second path finds none", results[1].rate.rate_current, 1500);
      end else begin
        expect_value("first path takes the headroom", results[1].rate.rate_current, 2000);
        expect_value("second path finds none", results[0].rate.rate_current, 1000);
      end
    end

    // Try headroom of zero, below zero and one
    rates[0] = make_rate(1'b1, 0, 1000, 3000, 0, 0, 0);
    rates[1] = make_rate(1'b1, 0, 2000, 3000, 0, 0, 0);
    tick("zero headroom", 1'b0, 2, 3000, 0, kinds, rates, tokens, bytes, results);
    expect_value("zero headroom path 0", results[0].rate.rate_current, 1000);
    expect_value("zero headroom path 1", results[1].rate.rate_current, 2000);
    expect_value("zero headroom target moves", results[0].rate.rate_target, 3000);
    tick("negative headroom", 1'b0, 2, 2999, 1, kinds, rates, tokens, bytes, results);
    expect_value("negative headroom path 1", results[1].rate.rate_current, 2000);
    tick("headroom of one", 1'b0, 2, 3001, 0, kinds, rates, tokens, bytes, results);
    expect_value("headroom of one, path 0", results[0].rate.rate_current, 1001);
    expect_value("headroom of one, path 1", results[1].rate.rate_current, 2000);

    // A cut or a time-out early in the order frees headroom for the later paths
    for (int s = 0; s < 4; s++) begin
      rates[0] = make_rate(1'b1, 0, 4000, 8000, 65536, 0, 0);
      rates[1] = make_rate(1'b1, 0, 4000, 8000, 0, 0, 0);
      rates[2] = make_rate(1'b1, 0, 4000, 8000, 0, 0, 0);
      rates[3] = make_rate(1'b1, 0, 4000, 8000, 0, 0, 0);
      kinds[0] = KIND_LOSS;
      kinds[1] = KIND_NONE;
      kinds[2] = KIND_TIMEOUT;
      kinds[3] = KIND_NONE;
      tick($sformatf("K 4 with a loss and a time-out, s %0d", s), 1'b0, 4, 16000, s, kinds, rates,
           tokens, bytes, results);
    end
    kinds[0] = KIND_NONE;
    kinds[2] = KIND_NONE;

    // Sweep K and the rotation near the maximum
    for (int k = 1; k <= 4; k++) begin
      for (int s = 0; s < k; s++) begin
        for (int near = -2; near <= 2; near++) begin
          int max_rate;
          max_rate = 40000;
          for (int p = 0; p < 4; p++) begin
            rates[p] = make_rate(p < k, p < k ? 0 : 0, max_rate / k + near * 500 - p * 100,
                                 max_rate, 0, 0, 0);
            if (p >= k) rates[p] = '0;
          end
          tick($sformatf("K %0d, s %0d, sum %0d from the maximum", k, s, near), 1'b0, k, max_rate,
               s, kinds, rates, tokens, bytes, results);
        end
      end
    end

    // Keep S and H from wrapping near the top of the range
    for (int s = 0; s < 4; s++) begin
      for (int p = 0; p < 4; p++) begin
        rates[p] = make_rate(1'b1, 0, RATE_TOP - p, RATE_TOP, 0, 15, 15);
      end
      tick($sformatf("four paths at the top, s %0d", s), 1'b0, 4, RATE_TOP, s, kinds, rates,
           tokens, bytes, results);
      expect_value("top path kept", results[s].rate.rate_current, RATE_TOP - s);
    end
    for (int p = 0; p < 4; p++) begin
      rates[p] = make_rate(1'b1, 0, 300 + p, RATE_TOP, 0, 15, 15);
    end
    tick("four slow paths under the top maximum", 1'b0, 4, RATE_TOP, 2, kinds, rates, tokens,
         bytes, results);

    // Tick flows back to back, each with its own sum
    for (int p = 0; p < 4; p++) begin
      rates[p] = make_rate(1'b1, 0, 5000, 9000, 0, 0, 0);
    end
    tick("full flow before", 1'b0, 4, 20000, 1, kinds, rates, tokens, bytes, results);
    tick("flow with room after", 1'b0, 3, 30000, 2, kinds, rates, tokens, bytes, results);
    expect_value("room after a full flow", results[2].rate.rate_current, 7000);
    tick("one path flow after", 1'b0, 1, 5500, 0, kinds, rates, tokens, bytes, results);
    expect_value("K 1 limited", results[0].rate.rate_current, 5500);
    idle(2);
    tick("after idle cycles", 1'b0, 2, 10000, 1, kinds, rates, tokens, bytes, results);
    expect_value("after idle, no headroom", results[1].rate.rate_current, 5000);

    // Skip the limit in fixed mode
    for (int p = 0; p < 4; p++) begin
      rates[p] = make_rate(1'b1, 0, 9000, 9000, 0, 15, 15);
    end
    tick("fixed flow over its maximum", 1'b1, 4, 1000, 3, kinds, rates, tokens, bytes, results);
    expect_value("fixed over maximum", results[0].rate.rate_current, 9000);
    drain();
  endtask

  task automatic enable_flow(input string what, input bit fixed, input int paths,
                             input int max_rate, output rate_out_t results[4]);
    for (int p = 0; p < PATHS; p++) begin
      rate_in_t e;
      e = random_entry();
      e.op = RATE_OP_ENABLE;
      e.first = p == 0;
      e.path = PATH_W'(p);
      e.in_use = p < paths;
      e.fixed = fixed;
      e.paths = PATHS_W'(paths);
      e.max_rate = RATE_W'(max_rate);
      send(e, $sformatf("%s, path %0d", what, p), results[p]);
    end
  endtask

  task automatic test_enable();
    rate_out_t results[4];
    params_t   value;
    $display("tb_cc_rate: enable");
    value = reset_params();
    value.rate_init = 20'd70000;
    change_params(value);

    // Take the smallest of RATE_INIT, the share and the line rate
    for (int fixed = 0; fixed < 2; fixed++) begin
      for (int k = 1; k <= 4; k++) begin
        enable_flow($sformatf("enable K %0d, fixed %0d, top maximum", k, fixed), fixed[0], k,
                    RATE_TOP, results);
        enable_flow($sformatf("enable K %0d, fixed %0d, maximum K x RATE_MIN", k, fixed), fixed[0],
                    k, k * 256, results);
        expect_value("share at K x RATE_MIN", results[0].rate.rate_current, 256);
        enable_flow($sformatf("enable K %0d, fixed %0d, maximum 150001", k, fixed), fixed[0], k,
                    150001, results);
      end
    end
    enable_flow("enable K 3 DCQCN, top maximum", 1'b0, 3, RATE_TOP, results);
    expect_value("DCQCN K 3 takes RATE_INIT", results[2].rate.rate_current, 70000);
    expect_value("K 3 alpha", results[2].rate.alpha, 65536);
    expect_value("K 3 path 3 cleared", results[3].rate.rate_current, 0);
    expect_value("K 3 path 3 down", results[3].rate.up, 0);
    enable_flow("enable K 3 fixed, top maximum", 1'b1, 3, RATE_TOP, results);
    expect_value("share of the top over 3", results[0].rate.rate_current, 349525);
    expect_value("share of the top over 3, target", results[0].rate.rate_target, 349525);
    enable_flow("enable K 4 DCQCN, small share", 1'b0, 4, 100000, results);
    expect_value("share below RATE_INIT", results[1].rate.rate_current, 25000);

    // Lower RATE_INIT below RATE_MIN and the line rate below the share
    value.rate_init = 20'd1;
    value.rate_min = 20'd500;
    value.line_rate = 20'd20000;
    change_params(value);
    enable_flow("enable with RATE_INIT below RATE_MIN", 1'b0, 2, 100000, results);
    expect_value("RATE_INIT raised to RATE_MIN", results[0].rate.rate_current, 500);
    enable_flow("enable fixed above the line rate", 1'b1, 1, 100000, results);
    expect_value("fixed capped at the line rate", results[0].rate.rate_current, 20000);
    value.rate_init = 20'd30000;
    change_params(value);
    enable_flow("enable DCQCN above the line rate", 1'b0, 2, 100000, results);
    expect_value("DCQCN capped at the line rate", results[1].rate.rate_current, 20000);
    value.line_rate = 20'(RATE_TOP);
    value.rate_init = 20'(RATE_TOP);
    value.rate_min = 20'd1;
    change_params(value);
    enable_flow("enable at the top", 1'b0, 1, RATE_TOP, results);
    expect_value("top enable", results[0].rate.rate_current, RATE_TOP);
    enable_flow("enable at one", 1'b1, 1, 1, results);
    expect_value("enable at one", results[0].rate.rate_current, 1);

    // Split many maxima three ways
    for (int n = 0; n < 200; n++) begin
      int max_rate;
      max_rate = (n < 50) ? 3 * (n + 1) + (n % 3) : $urandom_range(3, RATE_TOP);
      enable_flow($sformatf("enable K 3 fixed, maximum %0d", max_rate), 1'b1, 3, max_rate, results
                  );
      expect_value($sformatf("share of %0d over 3", max_rate), results[0].rate.rate_current,
                   max_rate / 3);
    end

    // Enable with the reset parameters
    value = reset_params();
    change_params(value);
    enable_flow("enable after reset parameters", 1'b0, 4, 300000, results);
    expect_value("reset RATE_INIT over 4", results[0].rate.rate_current, 75000);
    drain();
  endtask

  task automatic test_recip();
    rate_out_t results[4];
    int        q;
    int        n;
    int        sweep_checks;
    int        sweep_bad;
    int        stride;
    int        rates  [$];
    params_t   value;
    $display("tb_cc_rate: reciprocal");
    value = reset_params();
    value.rate_min = 20'd1;
    change_params(value);

    // Compare hand values at both ends
    cc_rate_ref_recip(1, q, n);
    expect_value("Q of 1", q, 65280);
    expect_value("n of 1", n, 0);
    cc_rate_ref_recip(RATE_TOP, q, n);
    expect_value("Q of 2^20 - 1", q, 32768);
    expect_value("n of 2^20 - 1", n, 19);
    cc_rate_ref_recip(3, q, n);
    expect_value("Q of 3", q, 43577);
    cc_rate_ref_recip(256, q, n);
    expect_value("Q of 256", q, 65280);
    expect_value("n of 256", n, 8);
    expect_value("wait of 1 at rate 1", cc_rate_ref_wait(1, 65280, 0), 1);
    expect_value("wait of 2^20 - 1 at the top rate", cc_rate_ref_wait(RATE_TOP, 32768, 19), 1);

    // Sweep the guarantee over every rate, and the share over every maximum
    sweep_bad = cc_rate_ref_guarantee_sweep(1, sweep_checks);
    $display("tb_cc_rate: wait estimate above ceil(D / R) in %0d of %0d cases", sweep_bad,
             sweep_checks);
    checks += sweep_checks;
    if (sweep_bad != 0) fail($sformatf("specification: %0d waits above ceil(D / R)", sweep_bad));
    sweep_bad = cc_rate_ref_share_sweep(sweep_checks);
    $display("tb_cc_rate: share(M, K) differs from floor(M / K) in %0d of %0d cases", sweep_bad,
             sweep_checks);
    checks += sweep_checks;
    if (sweep_bad != 0) fail($sformatf("specification: %0d shares differ from floor(M / K)",
                                       sweep_bad));

    // Send rates at both ends and at every leading one
    rates = '{1, 2, 3, 255, 256, 257, 511, 512, 513, RATE_TOP, RATE_TOP - 1, 1 << 19};
    for (int b = 0; b < RATE_W; b++) begin
      rates.push_back(1 << b);
      rates.push_back((2 << b) - 1);
      rates.push_back((1 << b) + 1);
    end
    foreach (rates[r]) begin
      if (rates[r] < 1 || rates[r] > RATE_TOP) continue;
      enable_flow($sformatf("reciprocal of %0d at enable", rates[r]), 1'b1, 1, rates[r], results);
      expect_value("enabled at the rate", results[0].rate.rate_current, rates[r]);
      single($sformatf("reciprocal of %0d, fixed tick", rates[r]), 1'b1, KIND_NONE, make_rate(
             1'b1, 0, rates[r], rates[r], 0, 0, 0), 0, 0, results[0]);
      single($sformatf("reciprocal of %0d, DCQCN quiet tick", rates[r]), 1'b0, KIND_NONE,
             make_rate(1'b1, 0, rates[r], rates[r], 0, 0, 0), 0, 0, results[0]);
    end

    // Send every rate once, one a cycle, as a one-path fixed-rate enable
    stride = 1;
    void'($value$plusargs("recip_stride=%d", stride));
    $display("tb_cc_rate: every %0d rate from 1 to 2^20 - 1 through the datapath", stride);
    for (int r = 1; r <= RATE_TOP; r += stride) begin
      rate_in_t e;
      e = random_entry();
      e.op = RATE_OP_ENABLE;
      e.first = 1'b1;
      e.path = '0;
      e.in_use = 1'b1;
      e.fixed = 1'b1;
      e.paths = 3'd1;
      e.max_rate = RATE_W'(r);
      send_only(e, $sformatf("reciprocal sweep at %0d", r));
      if (r % 131072 == 1) begin
        $display("tb_cc_rate: sweep at rate %0d, %0d checks, %0d errors", r, checks, errors);
      end
    end
    drain();
  endtask

  // Draw a path state that the engine can hold, for one flow and the current parameters
  function automatic int draw_rate_value(input int low, input int high);
    int span;
    if (high <= low) return low;
    case ($urandom_range(0, 7))
      0: return low;
      1: return high;
      2: return low + $urandom_range(0, 3);
      3: return high - $urandom_range(0, 3);
      default: return $urandom_range(low, high);
    endcase
  endfunction

  function automatic int draw_step(input int recovery);
    case ($urandom_range(0, 7))
      0: return 15;
      1: return 14;
      2: return recovery;
      3: return recovery - 1;
      4: return recovery + 1;
      5, 6: return $urandom_range(0, recovery - 1);
      default: return $urandom_range(0, 15);
    endcase
  endfunction

  function automatic int draw_bytes(input int shift);
    int threshold;
    threshold = 1 << shift;
    case ($urandom_range(0, 7))
      0: return 0;
      1: return threshold - 1;
      2: return threshold;
      3: return threshold + 1;
      4: return int'(BYTES_MAX);
      5: return $urandom_range(0, threshold - 1);
      default: return $urandom() & int'(BYTES_MAX);
    endcase
  endfunction

  function automatic int draw_alpha();
    case ($urandom_range(0, 5))
      0: return 0;
      1: return 65536;
      2: return $urandom_range(1, 64);
      default: return $urandom_range(0, 65536);
    endcase
  endfunction

  function automatic kind_e draw_kind();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 45) return KIND_NONE;
    if (pick < 70) return KIND_CNP;
    if (pick < 85) return KIND_LOSS;
    return KIND_TIMEOUT;
  endfunction

  function automatic params_t draw_params();
    params_t value;
    value = reset_params();
    value.rate_min = 20'(($urandom_range(0, 3) == 0) ? 1 : $urandom_range(1, 4000));
    value.line_rate = 20'(($urandom_range(0, 2) == 0) ? RATE_TOP : $urandom_range(
                          value.rate_min, RATE_TOP));
    value.rate_ai = 20'(($urandom_range(0, 3) == 0) ? $urandom_range(0, RATE_TOP) :
                        $urandom_range(0, 4096));
    value.rate_hai = 20'(($urandom_range(0, 3) == 0) ? $urandom_range(0, RATE_TOP) :
                         $urandom_range(0, 65536));
    value.rate_init = 20'($urandom_range(1, RATE_TOP));
    value.alpha_shift = 4'($urandom_range(ALPHA_SHIFT_MIN, ALPHA_SHIFT_MAX));
    value.recovery_steps = 4'($urandom_range(RECOVERY_MIN, RECOVERY_MAX));
    value.byte_shift = 5'($urandom_range(BYTE_SHIFT_MIN, BYTE_SHIFT_MAX));
    value.hold_ticks = 8'(($urandom_range(0, 1) == 0) ? $urandom_range(1, 3) :
                          $urandom_range(HOLD_MIN, 255));
    return value;
  endfunction

  task automatic random_tick(input params_t value);
    rate_out_t  results[4];
    path_rate_t rates  [4];
    kind_e      kinds  [4];
    int         tokens [4];
    int         bytes  [4];
    int         paths;
    int         max_rate;
    int         share;
    int         low;
    int         line;
    bit         fixed;
    paths = $urandom_range(1, 4);
    fixed = $urandom_range(0, 3) == 0;
    low = int'(value.rate_min);
    line = int'(value.line_rate);
    max_rate = draw_rate_value(paths * low, RATE_TOP);
    share = cc_rate_ref_share(max_rate, paths);

    // Enable now and then
    if ($urandom_range(0, 9) == 0) begin
      enable_flow("random enable", fixed, paths, max_rate, results);
      return;
    end

    for (int p = 0; p < 4; p++) begin
      int rc;
      int rt;
      bit up;
      int hold;
      up = $urandom_range(0, 4) != 0;
      if (fixed) begin
        rc = share < line ? share : line;
        if ($urandom_range(0, 9) == 0) rc = draw_rate_value(low, line);
        rt = rc;
      end else begin
        rt = draw_rate_value(low, line);
        case ($urandom_range(0, 3))
          0: rc = draw_rate_value(low, rt);
          1: rc = (share < rt) ? share - $urandom_range(0, 2) * 8 : rt;
          default: rc = draw_rate_value(low, rt);
        endcase
        if (rc < low) rc = low;
        if (!up && $urandom_range(0, 2) != 0) rc = low;
      end
      hold = up ? 0 : (($urandom_range(0, 1) == 0) ? 1 : $urandom_range(1, int'(value.hold_ticks)
                                                                             ));
      rates[p] = make_rate(up, hold, rc, rt, draw_alpha(), draw_step(int'(value.recovery_steps)),
                           draw_step(int'(value.recovery_steps)));
      kinds[p] = draw_kind();
      tokens[p] = up ? (($urandom_range(0, 3) == 0) ? 0 : int'($urandom_range(
          0, (MSS_MAX + 65535) * 4096)) + TOKEN_LOW) : 0;
      bytes[p] = draw_bytes(int'(value.byte_shift));
      if (!up) bytes[p] = 0;
    end
    tick("random tick", fixed, paths, max_rate, $urandom_range(0, paths - 1), kinds, rates,
         tokens, bytes, results);
  endtask

  task automatic test_random();
    params_t value;
    $display("tb_cc_rate: %0d random ticks and enables, one path a cycle", RANDOM_GROUPS);
    value = draw_params();
    change_params(value);
    for (int g = 0; g < RANDOM_GROUPS; g++) begin
      if (g > 0 && g % PARAM_EVERY == 0) begin
        value = draw_params();
        change_params(value);
      end
      random_tick(value);
      if ($urandom_range(0, 9) == 0) idle($urandom_range(1, 3));
      if ((g + 1) % 500 == 0) begin
        $display("tb_cc_rate: %0d groups, %0d paths, %0d checks, %0d errors", g + 1, paths_sent,
                 checks, errors);
      end
    end
    drain();

    // Every row, increase and limit case must have come up
    for (int b = 0; b < NUM_FLAGS; b++) begin
      check(cover_count[b] >= COVER_FLOOR, $sformatf("only %0d paths with %s, floor %0d",
                                                     cover_count[b], FLAG_NAMES[b], COVER_FLOOR));
    end
  endtask

  function automatic int check_floor();
    case (test_name)
      "table": return 800;
      "limit": return 1400;
      "enable": return 9000;
      "recip": return 8_000_000;
      "random": return 80000;
      default: return 1;
    endcase
  endfunction

  task automatic finish_test(input bit completed);
    int floor;
    floor = check_floor();
    for (int b = 0; b < NUM_FLAGS; b++) begin
      $display("tb_cc_rate: %s: %0d", FLAG_NAMES[b], cover_count[b]);
    end
    $display("tb_cc_rate: %0d paths sent, %0d results, %0d cut and %0d path-down pulses",
             paths_sent, results_seen, cuts_seen, downs_seen);
    $display("tb_cc_rate: %0d checks (floor %0d), %0d errors, %0d cycles", checks, floor, errors,
             cycle);
    if (completed && errors == 0 && checks >= floor) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks, floor %0d", errors, checks, floor);
    end
    $finish;
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    $display("tb_cc_rate: test %s, RATE_LATENCY %0d", test_name, RATE_LATENCY);
    foreach (cover_count[b]) cover_count[b] = 0;
    set_params(reset_params());
    in_valid = 1'b0;
    in_entry = random_entry();

    // Reset the unit
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    rst_n = 1'b1;
    idle(2);

    case (test_name)
      "table": test_table();
      "limit": test_limit();
      "enable": test_enable();
      "recip": test_recip();
      "random": test_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test(1'b1);
  end

endmodule
