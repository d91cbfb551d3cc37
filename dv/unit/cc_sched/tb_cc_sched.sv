// Scheduler unit testbench

module tb_cc_sched;
  import frb_cc_pkg::*;

  localparam int MAX_CYCLES = 400_000;
  localparam int WATCHDOG_CYCLES = 6000;
  localparam int RESET_CYCLES = 5;
  localparam int MAX_REPORTS = 30;
  localparam int FAIR_PICKS = 64;
  localparam int WAIT_MAX = (1 << WAIT_W) - 1;
  localparam int LOCK_CYCLES = TICK_LEAD + 1;
  localparam int TICK_SPACING = 16;
  localparam int MAX_PASSES = 6;

  // Kinds of pass in the pipeline model
  localparam int PASS_ATTEMPT = 0;
  localparam int PASS_DOORBELL = 1;
  localparam int PASS_TICK = 2;
  localparam int PASS_ENABLE = 3;
  localparam int PASS_READ = 4;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [   TIME_W-1:0] tick_time;
  logic                 lock_valid;
  logic [   FLOW_W-1:0] lock_flow;
  logic                 update_valid;
  sched_update_t        update;
  logic                 enable_valid;
  logic [   FLOW_W-1:0] enable_flow;
  logic                 disable_valid;
  logic [   FLOW_W-1:0] disable_flow;
  logic [    FLOWS-1:0] pending;
  logic [    FLOWS-1:0] active;
  logic [    FLOWS-1:0] queued;
  logic                 credit;
  logic                 attempt_valid;
  logic                 attempt_ready;
  logic [   FLOW_W-1:0] attempt_flow;
  logic [    FLOWS-1:0] enabled;
  logic [    FLOWS-1:0] busy;

  frb_cc_sched u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tick_time               (tick_time),
      .tick_lock_valid         (lock_valid),
      .tick_lock_flow          (lock_flow),
      .pipe_sched_update_valid (update_valid),
      .pipe_sched_update       (update),
      .pipe_sched_enable_valid (enable_valid),
      .pipe_sched_enable_flow  (enable_flow),
      .regs_sched_disable_valid(disable_valid),
      .regs_sched_disable_flow (disable_flow),
      .doorbell_sched_pending  (pending),
      .pipe_sched_active       (active),
      .grant_sched_queued      (queued),
      .grant_pipe_credit       (credit),
      .sched_pipe_attempt_valid(attempt_valid),
      .pipe_sched_attempt_ready(attempt_ready),
      .sched_pipe_attempt_flow (attempt_flow),
      .sched_enabled           (enabled),
      .sched_busy              (busy)
  );

  // Inputs of the next cycle, applied just after the clock edge
  typedef struct packed {
    logic                 lock_valid;
    logic [FLOW_W-1:0]    lock_flow;
    logic                 update_valid;
    sched_update_t        update;
    logic                 enable_valid;
    logic [FLOW_W-1:0]    enable_flow;
    logic                 disable_valid;
    logic [FLOW_W-1:0]    disable_flow;
    logic [FLOWS-1:0]     pending;
    logic [FLOWS-1:0]     active;
    logic [FLOWS-1:0]     queued;
    logic                 credit;
    logic                 attempt_ready;
  } drive_t;

  drive_t        drive;

  // Model of the scheduler's own state
  bit            model_enabled      [FLOWS];
  bit            model_unsent       [FLOWS];
  bit            model_up           [FLOWS];
  longint        model_due          [FLOWS];
  bit            ready_before       [FLOWS];
  logic [FLOWS-1:0] enabled_in_cycle;
  int            waited             [FLOWS];

  // Pipeline model
  typedef struct {
    int     flow;
    int     kind;
    longint entered;
    longint last;
    bit     sends_update;
  } pass_t;

  pass_t         passes             [$];
  int            doorbells          [FLOWS];
  longint        grant_leave        [$];
  int            grant_flow         [$];
  longint        next_tick;
  int            tick_flow;

  // Knobs of the random traffic, in percent
  int            credit_percent = 85;
  int            ready_percent = 70;
  int            doorbell_percent = 10;
  int            enable_percent = 3;
  int            disable_percent = 1;
  int            read_percent = 3;
  int            grant_percent = 60;
  int            unsent_percent = 85;
  int            up_percent = 90;
  int            long_wait_percent = 10;
  int            tick_gap_max = 48;
  bit            auto_mode = 1'b0;
  bit            answer_picks = 1'b0;
  logic [FLOWS-1:0] answer_active = '0;

  longint        cycle = 0;
  longint        time_start = 0;
  longint        last_progress = 0;
  int            errors = 0;
  int            checks = 0;
  int            handshakes = 0;
  int            attempts = 0;
  int            max_waited = 0;
  int            cover_locked_ready = 0;
  int            cover_pending_blocked = 0;
  int            cover_active_blocked = 0;
  int            cover_credit_blocked = 0;
  int            cover_disabled_update = 0;
  int            cover_clamp_due = 0;
  int            cover_zero_wait = 0;
  int            cover_multi_ready = 0;
  int            cover_queued_ready = 0;
  int            updates_sent = 0;
  int            enables_sent = 0;
  int            disables_sent = 0;
  string         test_name = "basic";
  longint        random_cycles = 30000;

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%s: cycle %0d: %s", test_name, cycle, message);
    end
  endfunction

  function automatic void check(input bit ok, input string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  // Why a flow is not ready in this cycle, or "" when it is
  function automatic string not_ready(input int f);
    if (!model_enabled[f]) return "disabled";
    if (!model_unsent[f]) return "no unsent bytes";
    if (!model_up[f]) return "no path up";
    if (cycle < model_due[f]) return $sformatf("not due until cycle %0d", model_due[f]);
    if (pending[f]) return "doorbell pending";
    if (active[f]) return "active in the pipeline";
    if (lock_valid && lock_flow == FLOW_W'(f)) return "locked for its tick";
    return "";
  endfunction

  function automatic string show_flows(input logic [FLOWS-1:0] mask);
    string text;
    text = "";
    for (int f = 0; f < FLOWS; f++) begin
      if (mask[f]) text = {text, $sformatf(" %0d", f)};
    end
    return text == "" ? " none" : text;
  endfunction

  // Check the outputs of this cycle and move the model across the edge that ends it
  task automatic monitor();
    logic [FLOWS-1:0] ready;
    logic [FLOWS-1:0] waiting;
    logic [FLOWS-1:0] locked;
    logic [FLOWS-1:0] expect_enabled;
    logic [FLOWS-1:0] expect_busy;
    bit               handshake;
    int               picked;

    for (int f = 0; f < FLOWS; f++) begin
      expect_enabled[f] = model_enabled[f];
      waiting[f] = model_enabled[f] & model_unsent[f] & model_up[f] & (cycle >= model_due[f]);
    end
    locked = '0;
    if (lock_valid === 1'b1) locked[lock_flow] = 1'b1;
    ready = waiting & ~pending & ~active & ~locked;
    expect_busy = pending | active | queued;
    enabled_in_cycle = expect_enabled;
    if ((waiting & ~pending & ~active & locked) != '0) cover_locked_ready++;
    if ((waiting & pending) != '0) cover_pending_blocked++;
    if ((waiting & ~pending & active) != '0) cover_active_blocked++;
    if ((ready & queued) != '0) cover_queued_ready++;
    if ($countones(ready) > 1) cover_multi_ready++;
    if (!credit && ready != '0) cover_credit_blocked++;

    // Enable flops and the busy mask
    checks += 2;
    if (enabled !== expect_enabled) begin
      fail($sformatf("sched_enabled has%s, expected%s", show_flows(enabled), show_flows(
           expect_enabled)));
    end
    if (busy !== expect_busy) begin
      fail($sformatf("sched_busy has%s, expected pending | active | queued =%s", show_flows(busy),
                     show_flows(expect_busy)));
    end

    // Attempts only with credit, for a ready flow, and whenever a flow is ready
    checks++;
    handshake = 1'b0;
    picked = -1;
    if ($isunknown(attempt_valid)) begin
      fail($sformatf("sched_pipe_attempt_valid is %b", attempt_valid));
    end else if (attempt_valid) begin
      attempts++;
      checks += 2;
      if ($isunknown(attempt_flow)) begin
        fail($sformatf("attempt flow is %b", attempt_flow));
      end else begin
        picked = int'(attempt_flow);
        if (!ready[picked]) begin
          fail($sformatf("attempt of flow %0d, which is not ready: %s", picked, not_ready(picked)));
        end
        handshake = attempt_ready === 1'b1;
      end
      if (credit !== 1'b1) fail($sformatf("attempt of flow %0d without credit", picked));
    end else if (credit && ready != '0) begin
      fail($sformatf("no attempt with credit while flows%s are ready", show_flows(ready)));
    end

    // Round-robin: no ready flow sees more than FAIR_PICKS picks of others while it waits
    for (int f = 0; f < FLOWS; f++) begin
      if (!ready[f] || !ready_before[f]) waited[f] = 0;
      if (handshake && ready[f]) begin
        if (f == picked) begin
          if (waited[f] > max_waited) max_waited = waited[f];
          waited[f] = 0;
        end else begin
          waited[f]++;
          if (waited[f] == FAIR_PICKS + 1) begin
            fail($sformatf("flow %0d ready through %0d picks of other flows", f, waited[f]));
          end
        end
      end
      ready_before[f] = ready[f];
    end
    if (handshake) begin
      checks++;
      handshakes++;
      last_progress = cycle;
    end

    // Edge: enable, disable and update
    if (enable_valid) model_enabled[enable_flow] = 1'b1;
    if (disable_valid) model_enabled[disable_flow] = 1'b0;
    if (update_valid) begin
      int f;
      f = int'(update.flow);
      if (!model_enabled[f] && !(enable_valid && enable_flow == update.flow)) begin
        cover_disabled_update++;
      end
      if (update.wait_cycles == WAIT_W'(WAIT_MAX)) cover_clamp_due++;
      if (update.wait_cycles == '0) cover_zero_wait++;
      model_unsent[f] = update.unsent_nonzero;
      model_up[f] = update.any_up;
      model_due[f] = cycle + longint'(update.wait_cycles);
    end
  endtask

  task automatic apply();
    tick_time = TIME_W'(time_start + cycle);
    lock_valid = drive.lock_valid;
    lock_flow = drive.lock_flow;
    update_valid = drive.update_valid;
    update = drive.update;
    enable_valid = drive.enable_valid;
    enable_flow = drive.enable_flow;
    disable_valid = drive.disable_valid;
    disable_flow = drive.disable_flow;
    pending = drive.pending;
    active = drive.active | answer_active;
    queued = drive.queued;
    credit = drive.credit;
    attempt_ready = drive.attempt_ready;
  endtask

  // Apply the inputs just after each edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      #1;
      apply();
    end
  end

  // Check in mid-cycle, then plan the next cycle
  always @(negedge clk) begin
    if (rst_n) begin
      bit handshake;
      handshake = attempt_valid === 1'b1 && attempt_ready === 1'b1;
      monitor();
      drive.update_valid = 1'b0;
      drive.enable_valid = 1'b0;
      drive.disable_valid = 1'b0;
      if (auto_mode) plan(handshake, int'(attempt_flow));

      // Directed tests: a taken attempt makes a one-cycle pass that ends in an update
      answer_active = '0;
      if (!auto_mode && answer_picks && handshake) begin
        answer_active[attempt_flow] = 1'b1;
        drive.update_valid = 1'b1;
        drive.update.flow = attempt_flow;
        drive.update.unsent_nonzero = 1'b1;
        drive.update.any_up = 1'b1;
        drive.update.wait_cycles = '0;
      end
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        fail($sformatf("watchdog: no attempt taken in %0d cycles", WATCHDOG_CYCLES));
        finish_test(1'b0);
      end
      if (cycle > MAX_CYCLES) begin
        fail($sformatf("watchdog: %0d cycles", MAX_CYCLES));
        finish_test(1'b0);
      end
    end
  end

  // One cycle: the test sets the inputs, and they apply after the next edge
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  task automatic steps(input int count);
    repeat (count) step();
  endtask

  // Pipeline model: passes, doorbells, grants, ticks and register accesses
  function automatic bit flow_free(input int f, input longint at);
    if (lock_at(f, at)) return 1'b0;
    foreach (passes[i]) begin
      if (passes[i].flow == f) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit lock_at(input int f, input longint at);
    return at >= next_tick - TICK_LEAD && at <= next_tick && f == tick_flow;
  endfunction

  // A flow ticks once a period, so the next tick's flow has no pass still running
  function automatic int pick_tick_flow();
    int f;
    f = $urandom_range(0, FLOWS - 1);
    for (int n = 0; n < FLOWS; n++) begin
      bit running;
      running = 1'b0;
      foreach (passes[i]) begin
        if (passes[i].flow == f) running = 1'b1;
      end
      if (!running) return f;
      f = (f + 1) % FLOWS;
    end
    return f;
  endfunction

  function automatic int draw_wait();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < long_wait_percent / 2) return WAIT_MAX;
    if (pick < long_wait_percent) return $urandom_range(65, WAIT_MAX - 1);
    if (pick < 45) return 0;
    if (pick < 65) return $urandom_range(1, 3);
    return $urandom_range(4, 64);
  endfunction

  function automatic bit end_taken(input longint at);
    foreach (passes[i]) begin
      if (passes[i].last == at) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Passes end one a cycle. A pass other than a tick ends within TICK_LEAD cycles, so that
  // an event that entered before the lock is gone by the tick.
  function automatic longint free_end(input longint entered, input int length, input bit tick);
    for (longint at = entered + length; at <= entered + TICK_LEAD || tick; at++) begin
      if (!end_taken(at)) return at;
    end
    for (longint at = entered + 1; at < entered + length; at++) begin
      if (!end_taken(at)) return at;
    end
    return -1;
  endfunction

  function automatic void start_pass(input int f, input int kind, input longint entered,
                                     input int length, input bit sends_update);
    pass_t item;
    item.flow = f;
    item.kind = kind;
    item.entered = entered;
    item.last = free_end(entered, length, kind == PASS_TICK);
    item.sends_update = sends_update;
    if (item.last < 0) fail($sformatf("model: no cycle free for the end of a pass of flow %0d", f));
    else passes.push_back(item);
  endfunction

  function automatic int pass_length();
    return $urandom_range(1, TICK_LEAD);
  endfunction

  task automatic plan(input bit handshake, input int picked);
    longint next;
    bit     slot_taken;
    bit     tick_now;
    int     f;
    next = cycle + 1;
    slot_taken = 1'b0;

    // Drop the passes that ended in this cycle
    for (int i = passes.size() - 1; i >= 0; i--) begin
      if (passes[i].last <= cycle) passes.delete(i);
    end

    // Take the event of this cycle
    tick_now = cycle == next_tick;
    if (tick_now) begin
      slot_taken = 1'b1;
      if (enabled_in_cycle[tick_flow]) begin
        bit busy_flow;
        string running;
        busy_flow = 1'b0;
        running = "";
        foreach (passes[i]) begin
          if (passes[i].flow == tick_flow) begin
            busy_flow = 1'b1;
            running = $sformatf("%s kind %0d from %0d to %0d", running, passes[i].kind, passes[i].entered, passes[i].last);
          end
        end
        if (busy_flow) fail($sformatf("model: flow %0d still active at its tick:%s", tick_flow, running));
        else start_pass(tick_flow, PASS_TICK, cycle, $urandom_range(4, TICK_LEAD + 4), 1'b1);
      end
      next_tick = cycle + $urandom_range(TICK_SPACING, tick_gap_max);
      tick_flow = pick_tick_flow();
    end
    if (handshake) begin
      if (slot_taken) fail("model: attempt accepted in a tick cycle");
      slot_taken = 1'b1;
      start_pass(picked, PASS_ATTEMPT, cycle, pass_length(), 1'b1);
    end
    if (!slot_taken && passes.size() < MAX_PASSES && free_end(cycle, 1, 1'b0) >= 0) begin
      int pick;
      pick = $urandom_range(0, 99);
      f = $urandom_range(0, FLOWS - 1);
      for (int n = 0; n < FLOWS && doorbells[f] == 0; n++) f = (f + 1) % FLOWS;
      if (pick < 50 && doorbells[f] > 0 && flow_free(f, cycle)) begin
        doorbells[f]--;
        start_pass(f, PASS_DOORBELL, cycle, pass_length(), 1'b1);
      end else if (pick < 50 + enable_percent * 5) begin
        f = $urandom_range(0, FLOWS - 1);
        if (!model_enabled[f] && !pending[f] && !active[f] && !queued[f] && doorbells[f] == 0 &&
            flow_free(f, cycle)) begin
          start_pass(f, PASS_ENABLE, cycle, pass_length(), 1'b1);
        end
      end else if (pick < 50 + enable_percent * 5 + read_percent * 5) begin
        f = $urandom_range(0, FLOWS - 1);
        if (flow_free(f, cycle)) start_pass(f, PASS_READ, cycle, pass_length(), 1'b0);
      end
    end

    // Doorbells taken in this cycle are pending from the next
    if ($urandom_range(0, 99) < doorbell_percent) begin
      f = $urandom_range(0, FLOWS - 1);
      if (model_enabled[f] && doorbells[f] < DB_QUEUE_DEPTH) doorbells[f]++;
    end

    // Let grants leave the FIFO after a while
    for (int i = grant_leave.size() - 1; i >= 0; i--) begin
      if (grant_leave[i] <= cycle) begin
        grant_leave.delete(i);
        grant_flow.delete(i);
      end
    end

    // Set the inputs of the next cycle
    drive.active = '0;
    drive.pending = '0;
    drive.queued = '0;
    foreach (passes[i]) begin
      if (passes[i].last >= next) drive.active[passes[i].flow] = 1'b1;
      if (passes[i].last == next) begin
        int flow;
        flow = passes[i].flow;
        if (passes[i].sends_update) begin
          drive.update_valid = 1'b1;
          drive.update.flow = FLOW_W'(flow);
          drive.update.unsent_nonzero = $urandom_range(0, 99) < unsent_percent;
          drive.update.any_up = $urandom_range(0, 99) < up_percent;
          drive.update.wait_cycles = WAIT_W'(draw_wait());
          updates_sent++;
        end
        if (passes[i].kind == PASS_ENABLE) begin
          drive.enable_valid = 1'b1;
          drive.enable_flow = FLOW_W'(flow);
          enables_sent++;
        end
        if ((passes[i].kind == PASS_ATTEMPT || passes[i].kind == PASS_DOORBELL) &&
            $urandom_range(0, 99) < grant_percent) begin
          grant_leave.push_back(next + $urandom_range(0, 40));
          grant_flow.push_back(flow);
        end
      end
    end
    foreach (grant_flow[i]) drive.queued[grant_flow[i]] = 1'b1;
    for (int g = 0; g < FLOWS; g++) begin
      if (doorbells[g] > 0) drive.pending[g] = 1'b1;
    end
    if (!drive.enable_valid && $urandom_range(0, 99) < disable_percent) begin
      drive.disable_valid = 1'b1;
      drive.disable_flow = FLOW_W'($urandom_range(0, FLOWS - 1));

      // Often a flow in a pass, whose update then comes for a disabled flow
      if (passes.size() > 0 && $urandom_range(0, 1) == 0) begin
        drive.disable_flow = FLOW_W'(passes[$urandom_range(0, passes.size() - 1)].flow);
      end
      disables_sent++;
    end
    drive.lock_valid = next >= next_tick - TICK_LEAD && next <= next_tick;
    drive.lock_flow = drive.lock_valid ? FLOW_W'(tick_flow) : FLOW_W'($urandom());
    drive.credit = $urandom_range(0, 99) < credit_percent;
    drive.attempt_ready = next != next_tick && $urandom_range(0, 99) < ready_percent &&
        free_end(next, 1, 1'b0) >= 0;
    if (!drive.update_valid) drive.update = sched_update_t'($urandom());
    if (!drive.enable_valid) drive.enable_flow = FLOW_W'($urandom());
    if (!drive.disable_valid) drive.disable_flow = FLOW_W'($urandom());
  endtask

  function automatic drive_t quiet();
    drive_t value;
    value = '0;
    value.credit = 1'b1;
    value.attempt_ready = 1'b1;
    return value;
  endfunction

  task automatic reset_unit();
    for (int f = 0; f < FLOWS; f++) begin
      model_enabled[f] = 1'b0;
      model_unsent[f] = 1'b0;
      model_up[f] = 1'b0;
      model_due[f] = 0;
      ready_before[f] = 1'b0;
      waited[f] = 0;
      doorbells[f] = 0;
    end
    passes.delete();
    grant_leave.delete();
    grant_flow.delete();
    drive = quiet();
    apply();
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle = -1;
    last_progress = 0;
    answer_active = '0;
    next_tick = 1 << 30;
    tick_flow = 0;
  endtask

  // Hand-written expectation of this cycle's attempt
  task automatic expect_attempt(input int flow, input string what);
    check(attempt_valid === 1'b1 && attempt_flow === FLOW_W'(flow), $sformatf(
          "%s: attempt valid %b flow %0d, expected flow %0d", what, attempt_valid, attempt_flow,
          flow));
  endtask

  task automatic expect_none(input string what);
    check(attempt_valid === 1'b0, $sformatf("%s: attempt of flow %0d, expected none", what,
                                            attempt_flow));
  endtask

  // Send an update in the next cycle
  task automatic send_update(input int flow, input bit unsent, input bit up, input int wait_cycles);
    drive.update_valid = 1'b1;
    drive.update.flow = FLOW_W'(flow);
    drive.update.unsent_nonzero = unsent;
    drive.update.any_up = up;
    drive.update.wait_cycles = WAIT_W'(wait_cycles);
  endtask

  // Enable a flow as the pipeline does: active, then the enable with its update
  task automatic enable_now(input int flow, input int wait_cycles);
    drive.active[flow] = 1'b1;
    step();
    drive.enable_valid = 1'b1;
    drive.enable_flow = FLOW_W'(flow);
    send_update(flow, 1'b1, 1'b1, wait_cycles);
    step();
    check(enabled[flow] === 1'b0, $sformatf("flow %0d enabled in its enabling cycle", flow));
    drive.active[flow] = 1'b0;
  endtask

  // Take one attempt of a flow, hold it active for a pass, then send the update
  task automatic measure_wait(input int flow, input int wait_cycles, input int length);
    longint update_cycle;
    longint first;
    drive.attempt_ready = 1'b1;
    step();
    expect_attempt(flow, $sformatf("attempt before a wait of %0d", wait_cycles));
    drive.active[flow] = 1'b1;
    steps(length - 1);
    send_update(flow, 1'b1, 1'b1, wait_cycles);
    drive.attempt_ready = 1'b0;
    step();
    update_cycle = cycle;
    expect_none("attempt in the update cycle");
    drive.active[flow] = 1'b0;
    first = -1;
    for (int n = 0; n < wait_cycles + 4 && first < 0; n++) begin
      step();
      if (attempt_valid === 1'b1 && attempt_flow === FLOW_W'(flow)) first = cycle;
    end
    check(first == update_cycle + ((wait_cycles > 0) ? wait_cycles : 1), $sformatf(
          "wait %0d from cycle %0d: first attempt in cycle %0d, expected %0d", wait_cycles,
          update_cycle, first, update_cycle + ((wait_cycles > 0) ? wait_cycles : 1)));
  endtask

  task automatic test_basic();
    longint seen[FLOWS];
    $display("tb_cc_sched: enable, readiness, waits and disable, cycle by cycle");
    drive = quiet();
    steps(8);
    expect_none("after reset");
    check(enabled === '0, $sformatf("sched_enabled %h after reset", enabled));

    // Enable a flow, ready from the next cycle
    enable_now(5, 0);
    drive.attempt_ready = 1'b0;
    step();
    expect_attempt(5, "first cycle after the enable");
    check(enabled[5] === 1'b1, "flow 5 enabled after its enabling cycle");
    step();
    expect_attempt(5, "attempt held while not taken");

    // Hold the flow back one way at a time
    drive.pending[5] = 1'b1;
    step();
    expect_none("doorbell pending");
    drive.pending[5] = 1'b0;
    drive.active[5] = 1'b1;
    step();
    expect_none("flow active");
    drive.active[5] = 1'b0;
    drive.lock_valid = 1'b1;
    drive.lock_flow = 6'd5;
    step();
    expect_none("flow locked for its tick");
    drive.lock_flow = 6'd4;
    step();
    expect_attempt(5, "another flow locked");
    drive.lock_valid = 1'b0;
    drive.lock_flow = 6'd5;
    step();
    expect_attempt(5, "lock flow named with the valid low");
    drive.credit = 1'b0;
    step();
    expect_none("no credit");
    drive.credit = 1'b1;
    drive.queued[5] = 1'b1;
    step();
    expect_attempt(5, "a grant queued does not hold attempts");
    check(busy[5] === 1'b1, "busy with a grant queued");
    drive.queued[5] = 1'b0;

    // Measure waits from 0 to the clamp
    foreach (seen[f]) seen[f] = -1;
    measure_wait(5, 0, 4);
    measure_wait(5, 1, 3);
    measure_wait(5, 2, 5);
    measure_wait(5, 3, 2);
    measure_wait(5, 100, 6);
    measure_wait(5, 1000, 3);
    measure_wait(5, WAIT_MAX, 4);

    // Clear the unsent bytes, then the paths
    drive.attempt_ready = 1'b0;
    send_update(5, 1'b0, 1'b1, 0);
    step();
    steps(3);
    expect_none("nothing unsent");
    send_update(5, 1'b1, 1'b0, 0);
    step();
    steps(3);
    expect_none("no path up");
    send_update(5, 1'b1, 1'b1, 0);
    step();
    step();
    expect_attempt(5, "after an update with bytes and a path");

    // Disable, with attempts in the disabling cycle only
    drive.disable_valid = 1'b1;
    drive.disable_flow = 6'd5;
    step();
    expect_attempt(5, "disabling cycle");
    step();
    expect_none("after disable");
    check(enabled[5] === 1'b0, "flow 5 disabled after its disabling cycle");

    // An update for a disabled flow is kept and harmless
    send_update(5, 1'b1, 1'b1, 0);
    step();
    steps(4);
    expect_none("update of a disabled flow");
    enable_now(5, 7);
    steps(6);
    expect_none("wait of 7 from the enable");
    step();
    expect_attempt(5, "due 7 cycles after the enable");

    // Send the enable's update one cycle late, while the pass holds the flow
    drive.active[9] = 1'b1;
    step();
    drive.enable_valid = 1'b1;
    drive.enable_flow = 6'd9;
    step();
    send_update(9, 1'b1, 1'b1, 0);
    step();
    drive.active[9] = 1'b0;
    step();
    check(attempt_valid === 1'b1, "an attempt with flows 5 and 9 ready");

    // Share the picks between two ready flows
    answer_picks = 1'b1;
    drive.attempt_ready = 1'b1;
    begin
      int picks_5;
      int picks_9;
      picks_5 = 0;
      picks_9 = 0;
      for (int n = 0; n < 8; n++) begin
        step();
        if (attempt_valid === 1'b1 && attempt_flow == 6'd5) picks_5++;
        if (attempt_valid === 1'b1 && attempt_flow == 6'd9) picks_9++;
      end
      check(picks_5 >= 3 && picks_9 >= 3, $sformatf(
            "eight picks of two ready flows went %0d to 5 and %0d to 9", picks_5, picks_9));
    end

    // Toggle the busy masks at random
    for (int n = 0; n < 64; n++) begin
      drive.pending = {$urandom(), $urandom()};
      drive.active = {$urandom(), $urandom()};
      drive.queued = {$urandom(), $urandom()};
      drive.attempt_ready = $urandom_range(0, 1);
      drive.credit = $urandom_range(0, 1);
      step();
    end
    drive.pending = '0;
    drive.active = '0;
    drive.queued = '0;
    drive.credit = 1'b1;

    // Enable every flow, each ready at once
    drive.attempt_ready = 1'b0;
    for (int f = 0; f < FLOWS; f++) begin
      if (f != 5 && f != 9) enable_now(f, 0);
    end
    steps(2);
    check(enabled === '1, $sformatf("sched_enabled %h with every flow enabled", enabled));
    drive.attempt_ready = 1'b1;
    for (int n = 0; n < 3 * FLOWS; n++) begin
      step();
      if (attempt_valid === 1'b1) seen[attempt_flow] = cycle;
    end
    for (int f = 0; f < FLOWS; f++) begin
      check(seen[f] >= 0, $sformatf("flow %0d never picked among 64 ready flows", f));
    end
  endtask

  task automatic test_random(input longint cycles);
    auto_mode = 1'b1;
    drive = quiet();
    next_tick = cycle + 40;
    tick_flow = $urandom_range(0, FLOWS - 1);
    for (longint n = 0; n < cycles; n++) begin
      step();
      if ((n + 1) % 5000 == 0) begin
        $display("tb_cc_sched: %0d cycles, %0d attempts taken, %0d checks, %0d errors", n + 1,
                 handshakes, checks, errors);
      end
    end
    auto_mode = 1'b0;
  endtask

  // Three checks a cycle at least in the random tests
  function automatic int check_floor();
    if (test_name == "basic") return 10000;
    return 3 * int'(random_cycles);
  endfunction

  task automatic finish_test(input bit completed);
    int floor;
    floor = check_floor();
    $display("tb_cc_sched: %0d updates, %0d enables, %0d disables, %0d attempts offered, %0d taken",
             updates_sent, enables_sent, disables_sent, attempts, handshakes);
    $display("tb_cc_sched: most picks of others while a flow waited %0d, limit %0d", max_waited,
             FAIR_PICKS);
    $display(
        "tb_cc_sched: cycles with a flow held by the lock %0d, by a doorbell %0d, active %0d, credit low %0d, several ready %0d",
        cover_locked_ready, cover_pending_blocked, cover_active_blocked, cover_credit_blocked,
        cover_multi_ready);
    $display(
        "tb_cc_sched: updates of disabled flows %0d, waits at 0 %0d, waits at the clamp %0d, ready with a grant queued %0d",
        cover_disabled_update, cover_zero_wait, cover_clamp_due, cover_queued_ready);
    $display("tb_cc_sched: %0d checks (floor %0d), %0d errors, %0d cycles", checks, floor, errors,
             cycle);
    if (completed && errors == 0 && checks >= floor) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks, floor %0d", errors, checks, floor);
    end
    $finish;
  endtask

  // Every case of the random traffic must have come up
  task automatic check_cover(input int floor);
    check(cover_locked_ready >= floor, $sformatf("only %0d cycles held by the lock",
                                                 cover_locked_ready));
    check(cover_pending_blocked >= floor, $sformatf("only %0d cycles held by a doorbell",
                                                    cover_pending_blocked));
    check(cover_active_blocked >= floor, $sformatf("only %0d cycles held active",
                                                   cover_active_blocked));
    check(cover_credit_blocked >= floor, $sformatf("only %0d cycles without credit",
                                                   cover_credit_blocked));
    check(cover_disabled_update >= floor, $sformatf("only %0d updates of disabled flows",
                                                    cover_disabled_update));
    check(cover_clamp_due >= floor, $sformatf("only %0d waits at the clamp", cover_clamp_due));
    check(cover_multi_ready >= floor, $sformatf("only %0d cycles with several ready flows",
                                                cover_multi_ready));
    check(enables_sent >= floor && disables_sent >= floor, $sformatf(
          "only %0d enables and %0d disables", enables_sent, disables_sent));
  endtask

  initial begin
    longint cycles;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", random_cycles));
    cycles = random_cycles;
    $display("tb_cc_sched: test %s", test_name);
    reset_unit();
    case (test_name)
      "basic": test_basic();
      "fair": begin
        // Keep every flow enabled and ready again after its pass
        enable_percent = 40;
        disable_percent = 0;
        doorbell_percent = 2;
        unsent_percent = 100;
        up_percent = 100;
        long_wait_percent = 0;
        credit_percent = 100;
        ready_percent = 80;
        read_percent = 0;
        tick_gap_max = 200;
        test_random(cycles);
        check(handshakes >= cycles / 2, $sformatf("only %0d attempts taken", handshakes));
        check(enables_sent == FLOWS, $sformatf("%0d flows enabled", enables_sent));
      end
      "random": begin
        test_random(cycles);
        check_cover(10);
      end
      "clamp": begin
        long_wait_percent = 60;
        enable_percent = 6;
        disable_percent = 2;
        test_random(cycles);
        check_cover(5);
      end
      "wrap": begin
        // Wrap the time counter during the run
        time_start = 64'h1_0000_0000 - 64'(cycles / 2);
        long_wait_percent = 30;
        test_random(cycles);
        check_cover(5);
      end
      "reset": begin
        // Reset in the middle of the traffic, with flows enabled and passes running
        test_random(cycles / 2);
        $display("tb_cc_sched: reset with %0d passes running", passes.size());
        reset_unit();
        test_random(cycles / 2);
        check_cover(5);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test(1'b1);
  end

endmodule
