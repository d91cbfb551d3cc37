// Directed tests of paths, windows and meeting requests

class frb_cc_tb_corner extends frb_cc_tb_directed;

  function new(virtual frb_cc_tb_if vif);
    super.new(vif);
  endfunction

  // Wait for the next grant of flow f and return its TIME
  task next_grant(int f, output longint t, input int limit = 20000);
    longint count = score.flow[f].grants;
    longint start = now();
    while (score.flow[f].grants == count) begin
      cycles(1);
      if (now() - start > limit) begin
        expect_true(0, $sformatf("no grant of flow %0d within %0d cycles", f, limit));
        t = -1;
        return;
      end
    end
    t = score.flow[f].last_grant_time;
  endtask

  // Read FLOW_STATUS back to back until BUSY falls or cycle stop_at has
  // passed, keeping each read's setup cycle and value
  task poll_flow_status(int f, longint stop_at, output longint setups[$], output logic [31:0] values[$]);
    logic [31:0] data;
    bit slverr, done;
    longint setup;
    setups.delete();
    values.delete();
    do begin
      apb.transfer(0, flow_reg(f, REG_FLOW_STATUS), '0, 4'h0, data, slverr, done, setup);
      setups.push_back(setup);
      values.push_back(data);
    end while (data[STATUS_BUSY_BIT] && now() < stop_at);
  endtask

  // Setup cycle of the last read that showed BUSY, or -1
  function longint last_busy_setup(longint setups[$], logic [31:0] values[$]);
    longint last = -1;
    foreach (values[i]) if (values[i][STATUS_BUSY_BIT]) last = setups[i];
    return last;
  endfunction

  // Poll FLOW_STATUS of a disabled flow until BUSY falls. No read set up
  // more than 32 cycles after the flow's last grant left may show BUSY.
  task poll_until_idle(int f, longint disabled_at, int limit, output longint idle_setup);
    longint setups[$];
    logic [31:0] values[$];
    logic [31:0] data;
    poll_flow_status(f, disabled_at + limit, setups, values);
    data = values[$];
    expect_true(!data[STATUS_BUSY_BIT], $sformatf("flow %0d still BUSY %0d cycles after its disable",
                                                  f, limit));
    foreach (setups[i])
      expect_true(!values[i][STATUS_BUSY_BIT] || setups[i] <= score.flow[f].last_taken + 32,
                  $sformatf("flow %0d BUSY in a read set up in cycle %0d, its last grant left in %0d",
                            f, setups[i], score.flow[f].last_taken));
    idle_setup = setups[$];
  endtask

  // ------------------------------------------------------------------
  // Path counts and segment sizes
  // ------------------------------------------------------------------

  task test_paths_mss();
    int flows[6] = '{0, 1, 2, 3, 4, 5};
    set_param(REG_PERIOD, 10);
    start_flow(0, 1, 1, 64, 'h10000);
    start_flow(1, 4, 1, 64, 'h40000);
    start_flow(2, 1, 0, 9216, 'hFFFFF);
    start_flow(3, 4, 0, 9216, 'hFFFFF);
    start_flow(4, 3, 1, 1500, 'h60000);
    start_flow(5, 2, 1, 9216, 'h80000);
    sink.mode = 1;
    for (int i = 0; i < 120; i++) begin
      int f = flows[$urandom_range(5)];
      doorbell(f, $urandom_range(99) < 20 ? $urandom_range(63, 1) : $urandom_range(40000, 1));
    end
    wait_drained();
    foreach (flows[i]) begin
      frb_cc_tb_flow fl = score.flow[flows[i]];
      for (int p = 0; p < fl.paths; p++)
        expect_true(fl.path_grants[p] > 0, $sformatf("flow %0d (K = %0d) never granted path %0d",
                                                     flows[i], fl.paths, p));
      $display("[%0d] flow %0d K = %0d MSS %0d: %0d grants, paths %0d %0d %0d %0d", now(),
               flows[i], fl.paths, fl.mss, fl.grants, fl.path_grants[0], fl.path_grants[1],
               fl.path_grants[2], fl.path_grants[3]);
    end
    check_rates(3, "K = 4, MSS 9216");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // The last up path times out and comes back
  // ------------------------------------------------------------------

  task test_last_path();
    logic [31:0] status;
    longint down_tick, up_tick;
    set_param(REG_PERIOD, 10);
    set_param(REG_HOLD_TICKS, 3);
    set_param(REG_IRQ_ENABLE, 4);
    start_flow(6, 2, 0, 1024, 'h40000);
    start_flow(7, 1, 1, 512, 'h4000);
    doorbell(6, 60000);
    doorbell(7, 30000);
    cycles(300);

    // Both paths of flow 6 and the one path of flow 7 time out
    clear_of_tick(6, 60);
    feedback(6, 0, 3);
    feedback(6, 1, 3);
    feedback(7, 0, 3);
    wait_streams_idle();
    down_tick = score.next_tick(6, now());
    wait_until(score.next_tick(7, now()) + 40);
    flow_status(6, status);
    expect_true(status[STATUS_PATHS_UP_LSB+:PATHS] == 0, $sformatf(
                "flow 6 PATHS_UP %b after both paths timed out", status[STATUS_PATHS_UP_LSB+:PATHS]));
    flow_status(7, status);
    expect_true(status[STATUS_PATHS_UP_LSB+:PATHS] == 0, "flow 7 has a path up after its time-out");
    expect_true(vif.irq === 1'b1, "irq low with PATH_DOWN set and enabled");
    doorbell(6, 5000);
    doorbell(7, 5000);

    // No grant while no path is up
    up_tick = down_tick + 3 * (longint'(1) << 10);
    wait_until(up_tick - 20);
    expect_true(score.flow[6].last_grant_time <= down_tick, $sformatf(
                "flow 6 granted at %0d with no path up since %0d", score.flow[6].last_grant_time,
                down_tick));
    check_rates(6, "both paths down");
    wait_until(up_tick + 40);
    flow_status(6, status);
    expect_true(status[STATUS_PATHS_UP_LSB+:PATHS] == 4'b0011, $sformatf(
                "flow 6 PATHS_UP %b after the hold-down", status[STATUS_PATHS_UP_LSB+:PATHS]));
    check_rates(6, "come back at RATE_MIN");
    check_rates(7, "fixed rate come back at the share");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // A doorbell inside the window D of a grant of its flow
  // ------------------------------------------------------------------

  // Flow 5 has MSS 1,500 and pays a grant of 1,500 back in 1,500 cycles,
  // so its next grant of the last 100 bytes is decided at a known time.
  // A doorbell of 4,000 bytes lands in turn at every offset around it.
  task test_doorbell_window();
    int short_grants = 0;
    int long_grants = 0;
    score.lateness_limit = LATENESS_LIMIT;
    set_param(REG_PERIOD, 17);
    for (int offset = -12; offset <= 6; offset++) begin
      longint first, next, due;
      start_flow(5, 1, 1, 1500, 'h1000);
      doorbell(5, 1600);
      next_grant(5, first);
      due = first + 1500;
      doorbell(5, 4000, due + offset);
      next_grant(5, next);
      wait_streams_idle();
      $display("[%0d] doorbell taken at %0d, grant at %0d of %0d bytes", now(), db.taken_cycle,
               next, score.flow[5].granted - 1500);
      if (score.flow[5].granted == 1600) short_grants++;
      else long_grants++;
      disable_flow(5);
      wait_not_busy(5);
    end
    $display("[%0d] doorbell window: %0d grants of the 100 bytes left, %0d of a full MSS",
             now(), short_grants, long_grants);
    expect_true(short_grants > 0 && long_grants > 0,
                "the sweep did not meet both orders of doorbell and grant");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Coupled limit with a path back at RATE_MIN
  // ------------------------------------------------------------------

  // K = 2, maximum 1,000, RATE_MIN 10: path 1 times out, path 0 climbs to
  // the maximum, and path 1 comes back at RATE_MIN above it
  task test_coupled_limit();
    set_param(REG_PERIOD, 10);
    set_param(REG_RATE_MIN, 10);
    set_param(REG_RATE_AI, 100);
    set_param(REG_RATE_HAI, 300);
    set_param(REG_RECOVERY_STEPS, 1);
    set_param(REG_HOLD_TICKS, 6);
    set_param(REG_RATE_INIT, 'hFFFFF);
    rates.tracked[3] = 1;
    rates.tracked[9] = 1;
    rates.tracked[10] = 1;
    start_flow(3, 2, 0, 1024, 1000);
    check_rates(3, "enable", 1);
    feedback(3, 1, 3);
    for (int i = 0; i < 12; i++) begin
      ticks(3, 1);
      check_rates(3, $sformatf("tick %0d", i + 1), 1);
      if (i == 8) feedback(3, 0, 1);
    end

    // Three and four paths, so that the first path of the limit rotates
    // over all of them
    start_flow(9, 4, 0, 1024, 2000);
    start_flow(10, 3, 0, 1024, 1500);
    feedback(9, 1, 3);
    feedback(9, 3, 1);
    feedback(10, 2, 3);
    for (int i = 0; i < 10; i++) begin
      ticks(10, 1);
      check_rates(9, $sformatf("K = 4, tick %0d", i + 1), 1);
      check_rates(10, $sformatf("K = 3, tick %0d", i + 1), 1);
      if (i == 6) begin
        feedback(9, 0, 2);
        feedback(10, 1, 1);
      end
    end
    $display("[%0d] coupled limit: %0d ticks followed, %0d limited, %0d with negative headroom",
             now(), rates.ticks, rates.limited_ticks, rates.negative_ticks);
    expect_true(rates.limited_ticks > 0 && rates.negative_ticks > 0,
                "the limit never bound or the headroom never went negative");
    doorbell(3, 600);
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Disable and enable between a time-out and its tick
  // ------------------------------------------------------------------

  task test_disable_timeout();
    logic [31:0] status;
    set_param(REG_PERIOD, 11);
    set_param(REG_HOLD_TICKS, 2);
    rates.tracked[3] = 1;
    start_flow(3, 4, 0, 1024, 'h80000);
    for (int round = 0; round < 3; round++) begin
      longint tau;
      clear_of_tick(3, 600);
      tau = score.next_tick(3, now());
      feedback(3, 2, 3);
      doorbell(3, 3000);
      wait_streams_idle();
      disable_flow(3);
      wait_not_busy(3);

      // Round 1 lets the tick pass while the flow is disabled
      if (round == 1) wait_until(tau + 4);
      expect_true(round == 1 || now() < tau - 80, "disable and enable did not fit before the tick");
      enable(3);
      wait_until(score.next_tick(3, now()) + 40);
      flow_status(3, status);
      expect_true(status[STATUS_PATHS_UP_LSB+:PATHS] == 4'b1111, $sformatf(
                  "round %0d: PATHS_UP %b after the tick, enable should have cleared the time-out",
                  round, status[STATUS_PATHS_UP_LSB+:PATHS]));
      check_rates(3, $sformatf("round %0d after the tick", round), 1);
      read_expect(REG_CNT_PATHS_DOWN, 0, '1, "no path taken down");
    end
    read_expect(REG_CNT_TIMEOUTS, 3, '1, "time-outs counted");
    doorbell(3, 20000);
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Disable with grants queued
  // ------------------------------------------------------------------

  task test_disable_queued();
    logic [31:0] status;
    longint disabled_at;
    set_param(REG_PERIOD, 12);
    start_flow(9, 4, 1, 256, 'hFFFFF);
    start_flow(10, 1, 1, 256, 'hFFFFF);
    sink.stall = 1;
    doorbell(9, 100000);
    doorbell(10, 100000);
    cycles(100);

    // Disable while the grant FIFO holds grants of flow 9
    disable_flow(9);
    disabled_at = score.flow[9].disable_cycle;
    flow_status(9, status);
    expect_true(status[STATUS_BUSY_BIT] && !status[STATUS_ENABLED_BIT], $sformatf(
                "FLOW_STATUS9 %08h with grants queued, expected BUSY and disabled", status));
    write_expect(flow_reg(9, REG_FLOW_CONTROL), 1, 1, "enable of BUSY flow 9");
    write_expect(flow_reg(9, REG_FLOW_CONFIG), config_word(2, 1, 256), 1, "FLOW_CONFIG of BUSY flow 9");
    write_expect(flow_reg(9, REG_FLOW_MAX_RATE), 'h1000, 1, "FLOW_MAX_RATE of BUSY flow 9");
    doorbell(9, 500);
    feedback(9, 0, 1);
    cycles(200);
    flow_status(9, status);
    expect_true(status[STATUS_BUSY_BIT], "flow 9 not BUSY while its grants wait");

    // Let the grants go and poll until the flow falls idle
    sink.stall = 0;
    sink.mode = 1;
    begin
      longint idle_setup;
      poll_until_idle(9, disabled_at, 3000, idle_setup);
      $display("[%0d] flow 9: last grant left in cycle %0d, first read without BUSY set up in %0d",
               now(), score.flow[9].last_taken, idle_setup);
    end
    $display("[%0d] flow 9 disabled at %0d, last grant TIME %0d, %0d of %0d bytes granted", now(),
             disabled_at, score.flow[9].last_grant_time, score.flow[9].granted,
             score.flow[9].accepted);
    enable(9);
    doorbell(9, 3000);
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Disable at every offset from a grant
  // ------------------------------------------------------------------

  localparam int WINDOW_FLOW = 5;
  localparam int WINDOW_OFFSETS = 16;
  localparam int WINDOW_STEADY_GAPS = 4;
  localparam int WINDOW_TICK_MARGIN = 800;

  // The last few gaps between grant TIMEs are equal
  function bit steady_gaps(longint times[$]);
    int n = times.size();
    if (n < WINDOW_STEADY_GAPS + 1) return 0;
    for (int i = n - WINDOW_STEADY_GAPS; i < n - 1; i++)
      if (times[i + 1] - times[i] != times[n - 1] - times[n - 2]) return 0;
    return 1;
  endfunction

  // One round: enable and fill the flow, wait for a steady spacing of its
  // grants, and disable it so that the write completes offset cycles after
  // a grant's TIME. A grant that shows too late to aim at is replaced by
  // the TIME whole gaps after it.
  task disable_window_round(int paths, int offset, output bit judged, output int made_late);
    frb_cc_tb_flow fl = score.flow[WINDOW_FLOW];
    longint position_step = (longint'(1) << score.period_bits()) / FLOWS;
    longint next_position = (now() / position_step + 1) * position_step;
    longint times[$];
    longint gap, reference, target, completed, idle_setup;
    longint last_sure = -1;
    string reference_kind = "derived";
    string recent = "";
    logic [31:0] data;
    judged = 0;
    made_late = 0;

    // Keep the round clear of every flow's tick position, so that nothing
    // else takes a pipeline slot and the spacing holds
    if (next_position - now() < WINDOW_TICK_MARGIN) wait_until(next_position + 4);

    // Enable, fill and wait for a steady spacing
    enable(WINDOW_FLOW);
    doorbell(WINDOW_FLOW, 50000);
    do begin
      longint t;
      next_grant(WINDOW_FLOW, t);
      if (t < 0) return;
      times.push_back(t);
    end while (!steady_gaps(times) && times.size() < 40);
    expect_true(steady_gaps(times), $sformatf(
                "K = %0d offset %0d: no steady spacing in %0d grants", paths, offset, times.size()));
    if (!steady_gaps(times)) return;
    gap = times[$] - times[$-1];

    // Aim the disable's completing cycle
    reference = times[$];
    while (reference + offset - 1 < now()) reference += gap;
    target = reference + offset;
    wait_until(target - 1);
    disable_flow(WINDOW_FLOW);
    completed = fl.disable_cycle;
    expect_true(completed == target, $sformatf(
                "K = %0d offset %0d: disable completed in cycle %0d, aimed at %0d", paths, offset,
                completed, target));
    poll_until_idle(WINDOW_FLOW, completed, 2000, idle_setup);

    // No grant after the completing cycle. The grants up to the write's
    // setup cycle keep their spacing, because the engine cannot see the
    // write earlier, so a gap that reaches past c - 4 is a lost grant.
    foreach (fl.recent_times[i]) begin
      longint t = fl.recent_times[i];
      if (t <= completed - 4) last_sure = t;
      if (t >= completed - 3 && t <= completed) made_late++;
      if (t == reference) reference_kind = "seen";
      if (t >= completed - 3 * gap) recent = {recent, $sformatf(" %0d", t)};
    end
    expect_true(fl.last_grant_time <= completed, $sformatf(
                "K = %0d offset %0d: grant TIME %0d after the disable completed in cycle %0d",
                paths, offset, fl.last_grant_time, completed));
    expect_true(last_sure >= 0 && last_sure + gap > completed - 4, $sformatf(
                "K = %0d offset %0d: last grant TIME at or before c - 4 is %0d, a gap of %0d leaves one out before cycle %0d",
                paths, offset, last_sure, gap, completed - 4));

    // Bytes of the grants that were not made stay unsent
    read_state(WINDOW_FLOW, 0, REG_STATE_UNSENT, data);
    expect_true(longint'(data) == fl.unsent(), $sformatf(
                "K = %0d offset %0d: STATE_UNSENT %0d after the disable, expected %0d", paths,
                offset, data, fl.unsent()));
    read_value(REG_STATE_SEQUENCE, data);
    expect_true(longint'(data) == fl.granted, $sformatf(
                "K = %0d offset %0d: STATE_SEQUENCE %0d after the disable, expected %0d", paths,
                offset, data, fl.granted));
    $display("[%0d] K = %0d offset %2d: c %0d, reference TIME %0d (%s), gap %0d, last TIMEs%s, %0d from c - 3 to c, idle read at %0d",
             now(), paths, offset, completed, reference, reference_kind, gap,
             recent, made_late, idle_setup);
    judged = 1;
  endtask

  task test_disable_window();
    int paths[2] = '{1, 4};
    int planned = 0;
    int judged_rounds = 0;
    int made_late = 0;
    int rounds_late = 0;
    score.lateness_limit = LATENESS_LIMIT;
    set_param(REG_PERIOD, 17);
    foreach (paths[k]) begin
      configure(WINDOW_FLOW, paths[k], 1, 64, 'hFFFFF);
      for (int offset = 0; offset < WINDOW_OFFSETS; offset++) begin
        bit judged;
        int late;
        planned++;
        disable_window_round(paths[k], offset, judged, late);
        if (judged) judged_rounds++;
        if (late > 0) rounds_late++;
        made_late += late;
      end
    end
    $display("[%0d] disable window: %0d of %0d rounds judged, %0d grants from c - 3 to c made in %0d rounds",
             now(), judged_rounds, planned, made_late, rounds_late);
    expect_true(judged_rounds == planned, $sformatf("only %0d of %0d rounds were judged",
                                                    judged_rounds, planned));
    final_check();
  endtask

  // Global parameter writes at every offset around a tick of an enabled
  // flow. Every quiet tick is an additive increase, so Rt shows whether the
  // tick took the new RATE_AI.
  task test_param_writes();
    logic [31:0] data;
    bit slverr, done;
    longint setup;
    set_param(REG_PERIOD, 10);
    set_param(REG_RECOVERY_STEPS, 1);
    set_param(REG_RATE_INIT, 'h1000);
    rates.tracked[1] = 1;
    start_flow(1, 2, 0, 1024, 'hFFFFF);
    for (int offset = -24; offset <= 8; offset++) begin
      longint tau = score.next_tick(1, now() + 60);
      wait_until(tau + offset);
      apb.transfer(1, REG_RATE_AI, 32'h400 + 32'(16 * (offset + 24)), 4'hf, data, slverr, done,
                   setup);
      $display("[%0d] RATE_AI write set up at tick %0d plus %0d completed in cycle %0d", now(), tau,
               setup - tau, now() - 1);
      wait_until(tau + 40);
      check_rates(1, $sformatf("RATE_AI written at tick plus %0d", offset), 1);
    end
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Tokens of a disabled flow after BURST changes
  // ------------------------------------------------------------------

  // The flow keeps its state while disabled, and its tokens are read
  // refilled to the read. BURST may change only while every flow is
  // disabled, so this is the one case in which a read meets a burst size
  // below the tokens last stored.
  task test_disabled_tokens();
    logic [31:0] data;
    set_param(REG_BURST, 40000);
    start_flow(6, 2, 1, 1024, 'h40000);
    doorbell(6, 3000);
    wait_drained();
    cycles(3000);
    disable_flow(6);
    wait_not_busy(6);
    for (int i = 0; i < 3; i++) begin
      longint burst = i == 0 ? 2000 : (i == 1 ? 65535 : 64);
      set_param(REG_BURST, burst);
      cycles(200);
      for (int p = 0; p < 2; p++) begin
        read_state(6, p, REG_STATE_TOKENS, data);
        $display("[%0d] BURST %0d: flow 6 path %0d tokens %0d bytes", now(), burst, p,
                 longint'(signed'(data)) / TOKEN_ONE);
        expect_true(longint'(signed'(data)) <= burst * TOKEN_ONE, $sformatf(
                    "flow 6 path %0d tokens %0d above BURST %0d", p, longint'(signed'(data)), burst));
      end
    end
    enable(6);
    doorbell(6, 5000);
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Idle for longer than twice the longest period
  // ------------------------------------------------------------------

  // Flow 62 stays enabled and idle for 2.6 periods of 2^17 cycles, so its
  // tokens must be at the burst size when bytes come. Flow 61 is disabled
  // in debt right after a grant and read 2^18 + 16,384 cycles later. At a
  // quarter byte a cycle only a refill over the whole idle time brings its
  // tokens to the burst size, and a count of elapsed cycles that wraps at
  // 2^18 leaves them near 3,000 bytes.
  task test_long_idle();
    logic [31:0] data;
    longint start;
    set_param(REG_PERIOD, 17);
    set_param(REG_BURST, 65535);
    start_flow(62, 4, 1, 1024, 'h4000);
    start_flow(61, 1, 1, 1024, 'h400);
    start_flow(3, 2, 0, 9216, 'hFFFFF);
    doorbell(62, 5000);
    doorbell(3, 20000);
    doorbell(61, 2048);
    wait_drained();
    disable_flow(61);
    wait_not_busy(61);
    read_state(61, 0, REG_STATE_TOKENS, data);
    $display("[%0d] flow 61 disabled with %0d bytes of tokens", now(), longint'(signed'(data)) / TOKEN_ONE);

    // Idle, with a read now and then
    start = now();
    while (now() < score.flow[61].last_grant_time + (1 << 18) + 16384 - 200) begin
      cycles(200);
      if ((now() - start) % 20000 < 200) read_value(REG_TIME, data);
    end
    read_state(61, 0, REG_STATE_TOKENS, data);
    expect_true(data == 32'(65535 * TOKEN_ONE), $sformatf(
                "flow 61 tokens %0d bytes %0d cycles after its last grant, expected BURST",
                longint'(signed'(data)) / TOKEN_ONE, now() - score.flow[61].last_grant_time));
    while (now() - start < 340000) begin
      cycles(20000);
      read_value(REG_TIME, data);
    end
    for (int p = 0; p < 4; p++) begin
      read_state(62, p, REG_STATE_TOKENS, data);
      expect_true(data == 32'(65535 * TOKEN_ONE), $sformatf(
                  "flow 62 path %0d tokens %0d after the idle time, expected BURST", p,
                  longint'(signed'(data))));
    end

    // Four full buckets leave at once
    start = now();
    doorbell(62, 200000);
    doorbell(3, 50000);
    wait_streams_idle();
    while (score.flow[62].granted < 205000 && now() - start < 4000) cycles(1);
    $display("[%0d] flow 62 granted %0d bytes in %0d cycles after the idle time", now(),
             score.flow[62].granted - 5000, now() - start);
    expect_true(score.flow[62].granted >= 205000, "flow 62 did not spend its four full buckets at once");
    check_rates(3, "after the idle time");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Slow paths whose debt takes many periods to pay back
  // ------------------------------------------------------------------

  task test_slow_pacing();
    int flows[4] = '{2, 17, 40, 63};
    int mss[4] = '{6815, 9216, 3000, 1500};
    longint max_rate[4] = '{520, 1200, 300, 4000};
    score.lateness_limit = LATENESS_LIMIT;
    set_param(REG_PERIOD, 10);
    set_param(REG_RATE_MIN, 16);
    set_param(REG_BURST, 2164);
    foreach (flows[i]) start_flow(flows[i], i % 2 + 2, 1, mss[i], max_rate[i]);
    foreach (flows[i]) doorbell(flows[i], 1390);
    cycles(50);
    foreach (flows[i]) doorbell(flows[i], 16199 + 5000 * i);
    for (int i = 0; i < 8; i++) begin
      cycles(5000);
      $display("[%0d] slow pacing: %0d grants", now(), score.grants_shown);
    end
    foreach (flows[i]) begin
      frb_cc_tb_flow fl = score.flow[flows[i]];
      $display("[%0d] flow %0d: rate %0d a path, %0d grants, least room under the bound %0d bytes",
               now(), flows[i], fl.rate, fl.grants, fl.worst_margin / TOKEN_ONE);
      disable_flow(flows[i]);
    end
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Grant FIFO full and doorbell queue full
  // ------------------------------------------------------------------

  task test_queues();
    set_param(REG_PERIOD, 12);
    for (int f = 0; f < 16; f++) start_flow(f, f % 4 + 1, 1, 64 + 64 * f, 'hFFFFF);

    // Grants pile up behind a stalled sink
    sink.stall = 1;
    for (int f = 0; f < 16; f++) doorbell(f, 5000);
    wait_streams_idle();
    cycles(300);
    expect_true(vif.gr_tvalid === 1'b1, "no grant waiting behind the stalled sink");
    sink.stall = 0;
    sink.mode = 2;

    // Doorbells back to back with no gap
    db.gap_percent = 0;
    for (int i = 0; i < 400; i++) doorbell(i % 16, $urandom_range(200, 1));
    wait_streams_idle();
    $display("[%0d] doorbells stalled for %0d cycles in all", now(), db.stall_cycles);
    sink.mode = 1;
    sink.ready_percent = 10;
    for (int i = 0; i < 200; i++) doorbell($urandom_range(15), $urandom_range(3000, 1));
    cycles(2000);
    final_check();
  endtask
endclass
