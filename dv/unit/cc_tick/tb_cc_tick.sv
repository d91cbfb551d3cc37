// Tick walker and feedback flags testbench

module tb_cc_tick;
  import frb_cc_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int FEEDBACK_PERIOD = 10;
  localparam int FEEDBACK_T = 1 << FEEDBACK_PERIOD;
  localparam int MAX_REPORTS = 20;

  typedef logic [PATHS-1:0][1:0] flow_kinds_t;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b1;
  params_t                   params;
  logic        [ TIME_W-1:0] tick_time;
  logic                      tick_pipe_valid;
  logic        [ FLOW_W-1:0] tick_pipe_flow;
  rotation_t                 tick_pipe_rotation;
  logic                      tick_lock_valid;
  logic        [ FLOW_W-1:0] tick_lock_flow;
  logic                      fb_tvalid = 1'b0;
  logic                      fb_tready;
  logic        [   FB_W-1:0] fb_tdata = '0;
  logic        [  FLOWS-1:0] enabled = '0;
  logic                      paths_valid = 1'b0;
  logic        [ FLOW_W-1:0] paths_flow = '0;
  logic        [PATHS_W-1:0] paths_value = '0;
  logic                      clear_valid = 1'b0;
  logic        [ FLOW_W-1:0] clear_flow = '0;
  flow_kinds_t               kinds;
  logic                      count_cnp;
  logic                      count_loss;
  logic                      count_timeout;
  logic                      count_drop;

  frb_cc_tick u_tick (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_params       (params),
      .tick_time         (tick_time),
      .tick_pipe_valid   (tick_pipe_valid),
      .tick_pipe_flow    (tick_pipe_flow),
      .tick_pipe_rotation(tick_pipe_rotation),
      .tick_lock_valid   (tick_lock_valid),
      .tick_lock_flow    (tick_lock_flow)
  );

  frb_cc_feedback u_feedback (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fb_tvalid                (fb_tvalid),
      .fb_tready                (fb_tready),
      .fb_tdata                 (fb_tdata),
      .sched_enabled            (enabled),
      .pipe_feedback_paths_valid(paths_valid),
      .pipe_feedback_paths_flow (paths_flow),
      .pipe_feedback_paths_value(paths_value),
      .pipe_feedback_clear_valid(clear_valid),
      .pipe_feedback_clear_flow (clear_flow),
      .tick_pipe_valid          (tick_pipe_valid),
      .tick_pipe_flow           (tick_pipe_flow),
      .feedback_pipe_kinds      (kinds),
      .feedback_regs_cnp        (count_cnp),
      .feedback_regs_loss       (count_loss),
      .feedback_regs_timeout    (count_timeout),
      .feedback_regs_drop       (count_drop)
  );

  always #CLK_HALF clk = ~clk;

  int errors = 0;
  int checks = 0;
  int cnps = 0;
  int losses = 0;
  int timeouts = 0;
  int drops = 0;
  flow_kinds_t read_kinds[longint];
  int read_flow[longint];

  // Record every tick's read and every count pulse
  always @(posedge clk) begin
    if (rst_n) begin
      if (tick_pipe_valid) begin
        read_kinds[longint'(tick_time)] = kinds;
        read_flow[longint'(tick_time)]  = int'(tick_pipe_flow);
      end
      cnps += int'(count_cnp);
      losses += int'(count_loss);
      timeouts += int'(count_timeout);
      drops += int'(count_drop);
    end
  end

  function automatic void fail(input string text);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR at time %0d: %s", tick_time, text);
    end
  endfunction

  function automatic void expect_int(input string what, input longint seen, input longint want);
    checks++;
    if (seen != want) begin
      fail($sformatf("%s: seen %0d, expected %0d", what, seen, want));
    end
  endfunction

  // Drive inputs for cycle n from the falling edge inside it
  task automatic reach(input longint n);
    while (longint'(tick_time) < n) begin
      @(negedge clk);
    end
    if (longint'(tick_time) != n) begin
      fail($sformatf("cycle %0d already passed", n));
    end
  endtask

  task automatic idle_inputs();
    fb_tvalid   = 1'b0;
    paths_valid = 1'b0;
    clear_valid = 1'b0;
  endtask

  task automatic send_feedback(input longint n, input int flow, input int path, input kind_e kind);
    reach(n);
    fb_tvalid = 1'b1;
    fb_tdata = '0;
    fb_tdata[FB_FLOW_LSB+:FLOW_W] = FLOW_W'(flow);
    fb_tdata[FB_PATH_LSB+:PATH_W] = PATH_W'(path);
    fb_tdata[FB_KIND_LSB+:2] = kind;
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic set_paths(input longint n, input int flow, input int paths);
    reach(n);
    paths_valid = 1'b1;
    paths_flow  = FLOW_W'(flow);
    paths_value = PATHS_W'(paths);
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic clear_flags(input longint n, input int flow);
    reach(n);
    clear_valid = 1'b1;
    clear_flow  = FLOW_W'(flow);
    @(negedge clk);
    idle_inputs();
  endtask

  function automatic flow_kinds_t make_kinds(input kind_e p0, input kind_e p1, input kind_e p2,
                                             input kind_e p3);
    flow_kinds_t value;
    value[0] = p0;
    value[1] = p1;
    value[2] = p2;
    value[3] = p3;
    return value;
  endfunction

  task automatic expect_read(input longint tau, input int flow, input flow_kinds_t want);
    reach(tau + 1);
    checks++;
    if (!read_kinds.exists(tau)) begin
      fail($sformatf("no tick read in cycle %0d", tau));
    end else if (read_flow[tau] != flow) begin
      fail($sformatf("tick in cycle %0d for flow %0d, expected %0d", tau, read_flow[tau], flow));
    end else if (read_kinds[tau] != want) begin
      fail($sformatf("flow %0d read %b at %0d, expected %b", flow, read_kinds[tau], tau, want));
    end else begin
      $display("flow %0d tick at %0d read %b as expected", flow, tau, want);
    end
  endtask

  // First tick of a flow at or after a cycle, from the schedule of the specification
  function automatic longint next_tick(input longint after, input int flow, input int period);
    longint span = longint'(1) << period;
    longint tau = (after / span) * span + longint'(flow) * (span / FLOWS);
    if (tau < after) begin
      tau += span;
    end
    return tau;
  endfunction

  task automatic reset_engine(input int low_cycles);
    #1;
    rst_n = 1'b0;
    idle_inputs();
    repeat (low_cycles) @(posedge clk);
    checks++;
    if (fb_tready !== 1'b0) begin
      fail("fb_tready high in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Tick schedule for one period: every flow exactly once a period on its cycle
  task automatic check_schedule(input int period, input int periods);
    longint span = longint'(1) << period;
    longint start;
    int ticks[FLOWS];
    int lock_errors = 0;
    int tick_errors = 0;
    bit lock_expected;
    int lock_flow_expected;
    $display("checking the tick schedule for PERIOD %0d over %0d periods", period, periods);
    @(negedge clk);
    params.period = PERIOD_W'(period);
    repeat (2) @(negedge clk);
    start = ((longint'(tick_time) / span) + 1) * span;
    reach(start);
    for (int f = 0; f < FLOWS; f++) begin
      ticks[f] = 0;
    end
    for (longint t = start; t < start + span * periods; t++) begin
      longint offset = t % span;
      bit tick_expected = (offset % (span / FLOWS)) == 0;
      int flow_expected = int'(offset / (span / FLOWS));
      checks++;
      if (tick_pipe_valid !== tick_expected ||
          (tick_expected && (int'(tick_pipe_flow) != flow_expected))) begin
        tick_errors++;
        if (tick_errors < 5) begin
          fail($sformatf(
               "tick %b flow %0d, expected %b flow %0d",
               tick_pipe_valid,
               tick_pipe_flow,
               tick_expected,
               flow_expected
               ));
        end
      end
      if (tick_pipe_valid) begin
        ticks[tick_pipe_flow]++;
        checks++;
        if ((int'(tick_pipe_rotation.period_mod3) != int'((t >> period) % 3)) ||
            (int'(tick_pipe_rotation.period_mod4) != int'((t >> period) % 4))) begin
          fail($sformatf(
               "rotation %0d/%0d in period %0d",
               tick_pipe_rotation.period_mod3,
               tick_pipe_rotation.period_mod4,
               t >> period
               ));
        end
      end
      lock_expected = 1'b0;
      lock_flow_expected = 0;
      for (int k = 0; k <= TICK_LEAD; k++) begin
        if (((t + k) % span) % (span / FLOWS) == 0) begin
          lock_expected = 1'b1;
          lock_flow_expected = int'(((t + k) % span) / (span / FLOWS));
        end
      end
      checks++;
      if (tick_lock_valid !== lock_expected ||
          (lock_expected && (int'(tick_lock_flow) != lock_flow_expected))) begin
        lock_errors++;
        if (lock_errors < 5) begin
          fail($sformatf(
               "lock %b flow %0d, expected %b flow %0d",
               tick_lock_valid,
               tick_lock_flow,
               lock_expected,
               lock_flow_expected
               ));
        end
      end
      @(negedge clk);
    end
    for (int f = 0; f < FLOWS; f++) begin
      expect_int($sformatf("ticks of flow %0d", f), ticks[f], periods);
    end
  endtask

  // Feedback window, worst kind, drops and the enable clear
  task automatic check_feedback();
    longint tau;
    longint tau_next;
    longint n;
    int want_cnp = 0;
    int want_loss = 0;
    int want_timeout = 0;
    int want_drop = 0;
    params.period = PERIOD_W'(FEEDBACK_PERIOD);
    reach(4);
    enabled[5] = 1'b1;
    enabled[6] = 1'b1;
    set_paths(10, 5, 4);
    set_paths(11, 6, 2);

    $display("feedback taken at tau - 2 is read at tau, later feedback at the next tick");
    tau = next_tick(200, 5, FEEDBACK_PERIOD);
    tau_next = tau + FEEDBACK_T;
    send_feedback(tau - 2, 5, 1, KIND_CNP);
    send_feedback(tau - 1, 5, 2, KIND_LOSS);
    send_feedback(tau, 5, 3, KIND_TIMEOUT);
    want_cnp += 1;
    want_loss += 1;
    want_timeout += 1;
    expect_read(tau, 5, make_kinds(KIND_NONE, KIND_CNP, KIND_NONE, KIND_NONE));
    expect_read(tau_next, 5, make_kinds(KIND_NONE, KIND_NONE, KIND_LOSS, KIND_TIMEOUT));

    $display("the worst kind is kept");
    tau = tau_next + FEEDBACK_T;
    n   = tau_next + 40;
    send_feedback(n, 5, 0, KIND_TIMEOUT);
    send_feedback(n + 1, 5, 0, KIND_CNP);
    send_feedback(n + 2, 5, 0, KIND_LOSS);
    send_feedback(n + 3, 5, 1, KIND_CNP);
    send_feedback(n + 4, 5, 1, KIND_LOSS);
    send_feedback(n + 5, 5, 1, KIND_CNP);
    send_feedback(n + 6, 6, 1, KIND_CNP);
    want_cnp += 4;
    want_loss += 2;
    want_timeout += 1;
    expect_read(tau, 5, make_kinds(KIND_TIMEOUT, KIND_LOSS, KIND_NONE, KIND_NONE));
    expect_read(next_tick(tau, 6, FEEDBACK_PERIOD), 6, make_kinds(
                KIND_NONE, KIND_CNP, KIND_NONE, KIND_NONE));

    $display("drops: path at or above K, kind 0, a disabled flow, the reset K of 1");
    n = tau + 100;
    send_feedback(n, 6, 2, KIND_CNP);
    send_feedback(n + 1, 5, 0, KIND_NONE);
    send_feedback(n + 2, 7, 0, KIND_LOSS);
    want_drop += 3;
    enabled[9] = 1'b1;
    send_feedback(n + 3, 9, 1, KIND_CNP);
    send_feedback(n + 4, 9, 0, KIND_CNP);
    want_drop += 1;
    want_cnp += 1;
    expect_read(next_tick(n, 6, FEEDBACK_PERIOD), 6, '0);
    expect_read(next_tick(n, 7, FEEDBACK_PERIOD), 7, '0);
    expect_read(next_tick(n, 9, FEEDBACK_PERIOD), 9, make_kinds(
                KIND_CNP, KIND_NONE, KIND_NONE, KIND_NONE));

    $display("the enable state of the cycle a feedback is taken decides");
    n = longint'(tick_time) + 20;
    reach(n);
    send_feedback(n, 8, 0, KIND_LOSS);
    reach(n + 1);
    enabled[8] = 1'b1;
    send_feedback(n + 1, 8, 0, KIND_CNP);
    reach(n + 2);
    enabled[8] = 1'b0;
    send_feedback(n + 2, 8, 0, KIND_TIMEOUT);
    want_drop += 2;
    want_cnp += 1;
    expect_read(next_tick(n + 3, 8, FEEDBACK_PERIOD), 8, make_kinds(
                KIND_CNP, KIND_NONE, KIND_NONE, KIND_NONE));

    $display("an enable clears the flags, and feedback landing at that edge survives");
    tau = next_tick(longint'(tick_time) + 20, 5, FEEDBACK_PERIOD);
    n   = tau + 30;
    send_feedback(n, 5, 0, KIND_TIMEOUT);
    send_feedback(n + 1, 5, 3, KIND_CNP);
    send_feedback(n + 5, 5, 2, KIND_TIMEOUT);
    send_feedback(n + 6, 5, 1, KIND_LOSS);
    clear_flags(n + 7, 5);
    send_feedback(n + 20, 5, 3, KIND_CNP);
    reach(n + 21);
    clear_valid = 1'b1;
    clear_flow  = FLOW_W'(5);
    fb_tvalid   = 1'b1;
    fb_tdata    = '0;
    fb_tdata[FB_FLOW_LSB+:FLOW_W] = FLOW_W'(5);
    fb_tdata[FB_PATH_LSB+:PATH_W] = PATH_W'(2);
    fb_tdata[FB_KIND_LSB+:2] = KIND_CNP;
    @(negedge clk);
    idle_inputs();
    want_cnp += 3;
    want_timeout += 2;
    want_loss += 1;
    expect_read(tau + FEEDBACK_T, 5, make_kinds(KIND_NONE, KIND_NONE, KIND_CNP, KIND_CNP));
    n = tau + FEEDBACK_T + 30;
    send_feedback(n, 5, 3, KIND_TIMEOUT);
    clear_flags(n + 5, 5);
    want_timeout += 1;
    expect_read(tau + 2 * FEEDBACK_T, 5, '0);

    $display("a tick of a disabled flow reads and clears its flags");
    tau = next_tick(longint'(tick_time) + 20, 6, FEEDBACK_PERIOD);
    send_feedback(tau - 5, 6, 0, KIND_LOSS);
    reach(tau - 3);
    enabled[6] = 1'b0;
    want_loss += 1;
    expect_read(tau, 6, make_kinds(KIND_LOSS, KIND_NONE, KIND_NONE, KIND_NONE));
    expect_read(tau + FEEDBACK_T, 6, '0);

    reach(longint'(tick_time) + 4);
    expect_int("CNP counts", cnps, want_cnp);
    expect_int("LOSS counts", losses, want_loss);
    expect_int("TIMEOUT counts", timeouts, want_timeout);
    expect_int("drop counts", drops, want_drop);
  endtask

  // Ready in cycle 0, a feedback taken then, and flags lost in a reset
  task automatic check_reset();
    longint tau;
    params.period = PERIOD_W'(FEEDBACK_PERIOD);
    #1;
    checks++;
    if (tick_time != 0 || fb_tready !== 1'b1) begin
      fail($sformatf("cycle %0d after reset has fb_tready %b", tick_time, fb_tready));
    end
    send_feedback(0, 0, 0, KIND_CNP);
    reach(3);
    expect_int("drops after a feedback in cycle 0", drops, 1);
    enabled[3] = 1'b1;
    tau = next_tick(40, 3, FEEDBACK_PERIOD);
    send_feedback(10, 3, 0, KIND_TIMEOUT);
    reach(20);
    $display("resetting with a TIMEOUT recorded");
    reset_engine(3);
    enabled = '0;
    checks++;
    if (tick_time != 0) begin
      fail("time not zero after reset");
    end
    reach(2);
    enabled[3] = 1'b1;
    expect_read(tau, 3, '0);
    expect_int("TIMEOUT counts", timeouts, 1);
  endtask

  string test_name = "feedback";

  // Schedule across the 32-bit wrap of the time counter. The counter and the
  // period counts are loaded close to the wrap with the assertions paused,
  // because reaching it by counting would take 2^32 cycles.
  task automatic check_wrap(input int period);
    logic [TIME_W-1:0] start;
    longint span = longint'(1) << period;
    int wrap_errors = 0;
    $display("checking the tick schedule across the time wrap for PERIOD %0d", period);
    params.period = PERIOD_W'(period);
    start = '1 - TIME_W'(3 * span);
    $assertoff;
    @(negedge clk);
    u_tick.time_q = start;
    for (int i = 0; i <= PERIOD_MAX - PERIOD_MIN; i++) begin
      u_tick.mod3_q[i] = 2'((start >> (i + PERIOD_MIN)) % 3);
    end
    repeat (2) @(negedge clk);
    $asserton;
    for (longint k = 0; k < 6 * span; k++) begin
      longint t = longint'(tick_time);
      longint offset = t % span;
      bit tick_expected = (offset % (span / FLOWS)) == 0;
      checks++;
      if (tick_pipe_valid !== tick_expected ||
          (tick_expected && (int'(tick_pipe_flow) != int'(offset / (span / FLOWS)))) ||
          (tick_expected && (int'(tick_pipe_rotation.period_mod3) != int'((t >> period) % 3))) ||
          (tick_expected && (int'(tick_pipe_rotation.period_mod4) != int'((t >> period) % 4)))) begin
        wrap_errors++;
        if (wrap_errors < 5) begin
          fail($sformatf(
               "at %0d tick %b flow %0d rotation %0d/%0d",
               t,
               tick_pipe_valid,
               tick_pipe_flow,
               tick_pipe_rotation.period_mod3,
               tick_pipe_rotation.period_mod4
               ));
        end
      end
      @(negedge clk);
    end
    expect_int("time after the wrap", longint'(tick_time), 3 * span + 1);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    params = '0;
    params.period = PERIOD_RESET;
    reset_engine(4);
    $display("running test %s", test_name);
    case (test_name)
      "schedule": begin
        check_schedule(10, 3);
        check_schedule(13, 2);
        check_schedule(17, 2);
        check_schedule(11, 2);
      end
      "feedback": check_feedback();
      "reset": check_reset();
      "wrap": begin
        check_wrap(10);
        check_wrap(15);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (4) @(negedge clk);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "test %s failed", test_name);
    end
    $finish;
  end

endmodule
