// Event pipeline interlock proof

module frb_fv_cc_interlock
  import frb_cc_pkg::*;
  import frb_cc_pipe_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input params_t                       regs_params,
    input logic          [   TIME_W-1:0] tick_time,
    input rotation_t                     tick_pipe_rotation,
    input logic          [PATHS-1:0][1:0] feedback_pipe_kinds,
    input logic                          tick_start,
    input logic                          regs_pipe_access_valid,
    input access_t                       regs_pipe_access,
    input logic                          doorbell_pipe_valid,
    input doorbell_t                     doorbell_pipe_entry,
    input logic [DB_QUEUE_DEPTH-1:1][UNSENT_W-1:0] doorbell_pipe_run_bytes,
    input logic          [    FLOWS-1:0] doorbell_pending,
    input logic                          sched_pipe_attempt_valid,
    input logic          [   FLOW_W-1:0] sched_pipe_attempt_flow,
    input logic          [    FLOWS-1:0] sched_busy,
    input logic                          disable_valid,
    input logic          [   FLOW_W-1:0] disable_flow,
    input logic                          rate_pipe_valid,
    input rate_out_t                     rate_pipe_result,
    input logic                          grant_pipe_credit
);

  logic                tick_pipe_valid;
  logic [  FLOW_W-1:0] tick_pipe_flow;
  logic                tick_lock_valid;
  logic [  FLOW_W-1:0] tick_lock_flow;
  logic                pipe_regs_access_ready;
  logic                pipe_regs_response_valid;
  response_t           pipe_regs_response;
  logic                pipe_regs_tick_active;
  logic [DB_DROPS_W-1:0] pipe_regs_overflow_drops;
  logic                pipe_doorbell_ready;
  logic                pipe_sched_attempt_ready;
  logic [   FLOWS-1:0] sched_enabled;
  logic                pipe_sched_update_valid;
  sched_update_t       pipe_sched_update;
  logic                pipe_sched_enable_valid;
  logic [  FLOW_W-1:0] pipe_sched_enable_flow;
  logic [   FLOWS-1:0] pipe_sched_active;
  logic                pipe_feedback_paths_valid;
  logic [  FLOW_W-1:0] pipe_feedback_paths_flow;
  logic [ PATHS_W-1:0] pipe_feedback_paths_value;
  logic                pipe_feedback_clear_valid;
  logic [  FLOW_W-1:0] pipe_feedback_clear_flow;
  logic                pipe_rate_valid;
  rate_in_t            pipe_rate_entry;
  logic                pipe_grant_reserve;
  logic                pipe_grant_release;
  logic                pipe_grant_valid;
  grant_t              pipe_grant_entry;

  frb_cc_pipe dut (.*);

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);

  // The stored rows hold legal path counts, as the configuration writes
  // refuse the rest
  always_comb
    assume ((dut.head_rd.settings.paths >= PATHS_W'(1)) &&
      (dut.head_rd.settings.paths <= PATHS_W'(PATHS)));

  // Ticks of flows in turn, at least 16 cycles apart, each announced by a
  // lock TICK_LEAD cycles ahead. A longer period only delays the lock.
  localparam int LOCK_CYCLES = TICK_LEAD + 1;
  localparam int TICK_GAP = 16;

  logic [       2:0] lock_phase_q;
  logic [       4:0] since_tick_q;
  logic [FLOW_W-1:0] next_flow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_phase_q <= 3'(LOCK_CYCLES);
      since_tick_q <= 5'(TICK_GAP);
      next_flow_q  <= '0;
    end else if (lock_phase_q == 3'(LOCK_CYCLES)) begin
      lock_phase_q <= '0;
      since_tick_q <= 5'd1;
      next_flow_q  <= next_flow_q + 1'b1;
    end else begin
      if (since_tick_q != '1) since_tick_q <= since_tick_q + 1'b1;
      if (lock_phase_q != '0) begin
        lock_phase_q <= lock_phase_q + 1'b1;
      end else if (tick_start && (since_tick_q >= 5'(TICK_GAP - LOCK_CYCLES))) begin
        lock_phase_q <= 3'd1;
      end
    end
  end

  assign tick_lock_valid = lock_phase_q != '0;
  assign tick_lock_flow  = next_flow_q;
  assign tick_pipe_valid = lock_phase_q == 3'(LOCK_CYCLES);
  assign tick_pipe_flow  = next_flow_q;

  // Enable flags as the scheduler keeps them; a disable may come in any cycle
  logic [FLOWS-1:0] enabled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_q <= '0;
    end else begin
      for (int f = 0; f < FLOWS; f++) begin
        if (disable_valid && (disable_flow == FLOW_W'(f))) begin
          enabled_q[f] <= 1'b0;
        end else if (pipe_sched_enable_valid && (pipe_sched_enable_flow == FLOW_W'(f))) begin
          enabled_q[f] <= 1'b1;
        end
      end
    end
  end

  assign sched_enabled = enabled_q;

  // Register accesses: one at a time, held until taken, and an ENABLE only
  // for a disabled flow, since the registers refuse the rest themselves
  logic access_waiting_q;

  frb_fv_held_stream #(
      .T(access_t)
  ) u_access_held (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_pipe_access_valid),
      .ready(pipe_regs_access_ready),
      .data (regs_pipe_access)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_waiting_q <= 1'b0;
    end else if (regs_pipe_access_valid && pipe_regs_access_ready) begin
      access_waiting_q <= 1'b1;
    end else if (pipe_regs_response_valid) begin
      access_waiting_q <= 1'b0;
    end
  end

  always_comb assume (!(regs_pipe_access_valid && access_waiting_q));
  always_comb assume (regs_pipe_access.kind <= ACCESS_READ_STATE);
  always_comb
    assume (!(regs_pipe_access_valid && (regs_pipe_access.kind == ACCESS_ENABLE) &&
      sched_enabled[regs_pipe_access.flow]));

  // Doorbells wait until taken
  frb_fv_held_stream #(
      .T(doorbell_t)
  ) u_doorbell_held (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(doorbell_pipe_valid),
      .ready(pipe_doorbell_ready),
      .data (doorbell_pipe_entry)
  );

  // Grant attempts name a ready flow, only with a credit
  always_comb
    assume (!sched_pipe_attempt_valid || (grant_pipe_credit &&
      sched_enabled[sched_pipe_attempt_flow] && !pipe_sched_active[sched_pipe_attempt_flow] &&
      !(tick_lock_valid && (tick_lock_flow == sched_pipe_attempt_flow))));

  // Lemmas: the tick model's spacing, the issue's counters against it, the
  // flags of held flows against the passes and operations in flight, the
  // age of passes of a locked flow, and one register access at a time
  ctl_t [STAGES:1] stage_ctl;
  logic [FLOWS-1:0] in_flight;
  logic [STAGES:1]  enable_stage;
  logic [STAGES:1]  access_stage;
  logic [STAGES:1]  closed_tick;
  logic [STAGES:1]  closed_age;
  logic             enable_in_flight;
  logic [       2:0] access_ops;

  always_comb begin
    in_flight = '0;
    for (int s = 1; s <= STAGES; s++) begin
      if (dut.valid_q[s]) in_flight[stage_ctl[s].flow] = 1'b1;
    end
    if (dut.u_issue.tick_running_q) in_flight[dut.u_issue.tick_flow_q] = 1'b1;
    if (dut.u_issue.enable_running_q) in_flight[dut.u_issue.enable_flow_q] = 1'b1;
  end

  for (genvar s = 1; s <= STAGES; s++) begin : g_kind
    assign stage_ctl[s] = dut.ctl_q[s];
    assign enable_stage[s] = dut.valid_q[s] && (stage_ctl[s].kind == PASS_ENABLE);
    assign access_stage[s] = dut.valid_q[s] && (stage_ctl[s].kind == PASS_ACCESS);
  end

  always_comb begin
    closed_tick = '0;
    closed_age  = '0;
    for (int s = 1; s <= STAGES; s++) begin
      for (int u = 1; u < s; u++) begin
        if (dut.valid_q[u] && (stage_ctl[u].flow == stage_ctl[s].flow)) begin
          if (stage_ctl[u].kind == PASS_REFRESH) closed_tick[s] = 1'b1;
          if ((stage_ctl[u].kind == PASS_AGE) && (stage_ctl[u].sub == PATH_W'(PATHS - 1))) begin
            closed_age[s] = 1'b1;
          end
        end
      end
    end
  end

  assign enable_in_flight = dut.u_issue.enable_running_q || (enable_stage != '0);

  always_comb begin
    access_ops = 3'(enable_in_flight);
    for (int s = 1; s <= STAGES; s++) access_ops += 3'(access_stage[s]);
  end

  always @(posedge clk)
    if (rst_n) begin
      assert property (lock_phase_q <= 3'(LOCK_CYCLES));
      assert property ((dut.tick_paths_q >= PATHS_W'(1)) && (dut.tick_paths_q <= PATHS_W'(PATHS)));
      assert property ((lock_phase_q == '0) || (since_tick_q >= 5'(TICK_GAP - LOCK_CYCLES) +
          5'(lock_phase_q)));
      assert property (!dut.u_issue.tick_running_q ||
          ((dut.u_issue.tick_count_q == 4'(since_tick_q)) && (since_tick_q < 5'd16) &&
           (dut.u_issue.tick_flow_q == next_flow_q - 1'b1) &&
           (dut.u_issue.tick_age_q ? (dut.u_issue.tick_count_q <= 4'd3) :
                                     (dut.u_issue.tick_count_q <= dut.u_issue.refresh_count))));
      assert property (!dut.u_issue.enable_running_q || ((dut.u_issue.enable_count_q != '0) &&
          (lock_phase_q <= 3'(LOCK_CYCLES - PATHS) + 3'(dut.u_issue.enable_count_q))));
      assert property ((lock_phase_q == '0) || (lock_phase_q == 3'(LOCK_CYCLES)) ||
          (dut.u_issue.lock_age_q == 3'(lock_phase_q - 1'b1)));
      assert property (!(dut.u_issue.enable_running_q && dut.u_issue.tick_running_q) ||
          (!dut.u_issue.tick_age_q &&
           (dut.u_issue.tick_count_q >= 4'd2 + 4'(dut.u_issue.enable_count_q)) &&
           (dut.u_issue.tick_count_q >= 4'(dut.tick_paths_q) + 4'(dut.u_issue.enable_count_q)) &&
           (dut.u_issue.tick_count_q + 4'(PATHS) <=
            dut.u_issue.refresh_count + 4'(dut.u_issue.enable_count_q))));
      assert property (dut.active_q == in_flight);
      assert property (access_ops <= 3'd1);
      assert property (dut.access_open == (access_ops == 3'd1));
      assert property (access_waiting_q == dut.access_open);
      assert property (!dut.u_issue.enable_running_q ||
          !sched_enabled[dut.u_issue.enable_flow_q]);
    end

  for (genvar s = 1; s <= STAGES; s++) begin : g_lemma
    always @(posedge clk)
      if (rst_n && dut.valid_q[s]) begin
        // passes of a locked flow were taken before the lock, or are an enable's
        assert property (!(tick_lock_valid && (stage_ctl[s].flow == tick_lock_flow)) ||
            (stage_ctl[s].kind == PASS_ENABLE) || (s >= int'(lock_phase_q)));
        assert property (!(stage_ctl[s].kind inside {PASS_TICK, PASS_REFRESH, PASS_AGE}) ||
            ((stage_ctl[s].flow == next_flow_q - 1'b1) &&
             ((stage_ctl[s].kind == PASS_REFRESH) ?
              ((s + WRITE_STAGE + 1 <= int'(since_tick_q)) &&
               (int'(since_tick_q) <= s + WRITE_STAGE + PATHS)) :
              (s + int'(stage_ctl[s].sub) == int'(since_tick_q)))));
        assert property (!(dut.u_issue.tick_running_q &&
            (stage_ctl[s].flow == dut.u_issue.tick_flow_q)) ||
            (stage_ctl[s].kind == (dut.u_issue.tick_age_q ? PASS_AGE : PASS_TICK)));
        assert property ((stage_ctl[s].kind != PASS_ENABLE) ||
            (!sched_enabled[stage_ctl[s].flow] &&
             (!dut.u_issue.enable_running_q || (stage_ctl[s].flow == dut.u_issue.enable_flow_q))));
        assert property (!(dut.u_issue.enable_running_q &&
            (stage_ctl[s].flow == dut.u_issue.enable_flow_q)) ||
            (stage_ctl[s].kind == PASS_ENABLE));
      end

    // a tick's and an age refresh's paths are followed by the pass that ends them
    always @(posedge clk)
      if (rst_n && dut.valid_q[s] && (stage_ctl[s].kind == PASS_TICK))
        assert property ((dut.u_issue.tick_running_q && !dut.u_issue.tick_age_q &&
            (dut.u_issue.tick_flow_q == stage_ctl[s].flow) &&
            (int'(stage_ctl[s].sub) + s == int'(dut.u_issue.tick_count_q))) || closed_tick[s]);
    always @(posedge clk)
      if (rst_n && dut.valid_q[s] && (stage_ctl[s].kind == PASS_AGE))
        assert property ((dut.u_issue.tick_running_q && dut.u_issue.tick_age_q &&
            (dut.u_issue.tick_flow_q == stage_ctl[s].flow) &&
            (int'(stage_ctl[s].sub) + s == int'(dut.u_issue.tick_count_q))) ||
            (stage_ctl[s].sub == PATH_W'(PATHS - 1)) || closed_age[s]);

    // an enable's paths follow one another, the last one taken behind them
    always @(posedge clk)
      if (rst_n && enable_stage[s]) begin
        if (dut.u_issue.enable_running_q) begin
          assert property (int'(stage_ctl[s].sub) + s == int'(dut.u_issue.enable_count_q));
        end else begin
          assert property ((s + int'(stage_ctl[s].sub) >= PATHS) &&
              enable_stage[s+int'(stage_ctl[s].sub)-PATHS+1] &&
              (stage_ctl[s+int'(stage_ctl[s].sub)-PATHS+1].sub == PATH_W'(PATHS - 1)));
        end
      end
    always @(posedge clk)
      if (rst_n && dut.valid_q[s]) assert property (stage_ctl[s].kind <= PASS_AGE);

    // two passes of one flow belong to one tick or one enable
    for (genvar t = s + 1; t <= STAGES; t++) begin : g_pair
      always @(posedge clk)
        if (rst_n && enable_stage[s] && enable_stage[t])
          assert property ((stage_ctl[s].flow == stage_ctl[t].flow) &&
              (stage_ctl[t].sub < stage_ctl[s].sub));
      always @(posedge clk)
        if (rst_n && dut.valid_q[s] && dut.valid_q[t] && (stage_ctl[s].flow == stage_ctl[t].flow))
          assert property ((enable_stage[s] && enable_stage[t]) ||
              ((stage_ctl[s].kind == PASS_AGE) && (stage_ctl[t].kind == PASS_AGE) &&
               (stage_ctl[t].sub < stage_ctl[s].sub)) ||
              ((stage_ctl[s].kind == PASS_REFRESH) && (stage_ctl[t].kind == PASS_TICK)) ||
              ((stage_ctl[s].kind == PASS_TICK) && (stage_ctl[t].kind == PASS_TICK) &&
               (stage_ctl[t].sub < stage_ctl[s].sub)));
    end
  end

  // Checker terms
  logic [STAGES:1] flow_in_stage;
  logic [STAGES:1] stage_owned;
  logic            take_tick;
  logic            take_age;

  assign take_tick = dut.ctl_s0.kind == PASS_TICK;
  assign take_age  = dut.ctl_s0.kind == PASS_AGE;

  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    assign flow_in_stage[s] = dut.valid_q[s] && (stage_ctl[s].flow == dut.ctl_s0.flow);
    assign stage_owned[s] = stage_ctl[s].kind inside {PASS_TICK, PASS_ENABLE, PASS_AGE};
  end

  logic             past_take_q;
  logic [FLOW_W-1:0] past_flow_q;

  always_ff @(posedge clk) begin
    past_take_q <= rst_n && dut.take_s0;
    past_flow_q <= dut.ctl_s0.flow;
  end

  // a_interlock_stages, a_own_slot_op, a_interlock_active, a_interlock_lock
  always @(posedge clk)
    if (rst_n && dut.take_s0 && !(dut.own_slot && !dut.tick_take))
      assert property (flow_in_stage == '0);
  always @(posedge clk)
    if (rst_n && dut.take_s0 && dut.own_slot && !dut.tick_take)
      assert property ((flow_in_stage & ~stage_owned) == '0);
  always @(posedge clk)
    if (rst_n && dut.take_s0 && !(dut.own_slot && !dut.tick_take))
      assert property (!dut.active_q[dut.ctl_s0.flow]);
  always @(posedge clk)
    if (rst_n && dut.take_s0 && !dut.own_slot && !dut.tick_take && !dut.age_take)
      assert property (!(tick_lock_valid && (tick_lock_flow == dut.ctl_s0.flow)));

  // a_take_flows, a_active_after_take
  always @(posedge clk)
    if (rst_n)
      assert property (dut.take_flows == (dut.take_s0 ? (FLOWS'(1) << dut.ctl_s0.flow) : '0));
  always @(posedge clk) if (rst_n && past_take_q) assert property (dut.active_q[past_flow_q]);

  // a_doorbell_pass, a_doorbell_pass_flow
  always @(posedge clk)
    if (rst_n)
      assert property ((doorbell_pipe_valid && pipe_doorbell_ready) ==
          (dut.take_s0 && dut.ctl_s0.doorbell));
  always @(posedge clk)
    if (rst_n && dut.take_s0 && dut.ctl_s0.doorbell)
      assert property ((dut.ctl_s0.flow == doorbell_pipe_entry.flow) &&
          (dut.ctl_s0.kind inside {PASS_DOORBELL, PASS_REFRESH}));

  // a_tick_taken
  always @(posedge clk)
    if (rst_n && tick_pipe_valid && sched_enabled[tick_pipe_flow])
      assert property (dut.take_s0 && take_tick && (dut.ctl_s0.flow == tick_pipe_flow) &&
          !dut.own_slot);

  // a_age_taken
  always @(posedge clk)
    if (rst_n && tick_pipe_valid && dut.age_due && dut.init_done && !sched_enabled[tick_pipe_flow] &&
        !dut.active_q[tick_pipe_flow])
      assert property (dut.take_s0 && take_age && (dut.ctl_s0.flow == tick_pipe_flow) &&
          !dut.own_slot);

  // a_tick_alone, a_own_single, a_enable_clear_of_tick of the issue checker
  always @(posedge clk) if (rst_n && dut.tick_take) assert property (!dut.u_issue.tick_running_q);
  always @(posedge clk)
    if (rst_n) assert property (!(dut.u_issue.tick_own && dut.u_issue.enable_running_q));
  always @(posedge clk)
    if (rst_n && dut.u_issue.enable_running_q) assert property (!dut.tick_take);

endmodule
