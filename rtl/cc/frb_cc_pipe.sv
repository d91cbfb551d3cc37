// Congestion-control event pipeline

module frb_cc_pipe
  import frb_cc_pkg::*;
  import frb_cc_pipe_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Only the burst and the minimum rate are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  params_t                          regs_params,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [    TIME_W-1:0]   tick_time,
    input  logic                             tick_pipe_valid,
    input  logic          [    FLOW_W-1:0]   tick_pipe_flow,
    input  rotation_t                        tick_pipe_rotation,
    input  logic          [PATHS-1:0][1:0]   feedback_pipe_kinds,
    input  logic                             tick_lock_valid,
    input  logic          [    FLOW_W-1:0]   tick_lock_flow,
    input  logic                             regs_pipe_access_valid,
    output logic                             pipe_regs_access_ready,
    input  access_t                          regs_pipe_access,
    output logic                             pipe_regs_response_valid,
    output response_t                        pipe_regs_response,
    output logic                             pipe_regs_tick_active,
    output logic          [DB_DROPS_W-1:0]   pipe_regs_overflow_drops,
    input  logic                             doorbell_pipe_valid,
    output logic                             pipe_doorbell_ready,
    input  doorbell_t                        doorbell_pipe_entry,
    input  logic [DB_QUEUE_DEPTH-1:1][UNSENT_W-1:0] doorbell_pipe_run_bytes,
    input  logic          [     FLOWS-1:0]   doorbell_pending,
    input  logic                             sched_pipe_attempt_valid,
    output logic                             pipe_sched_attempt_ready,
    input  logic          [    FLOW_W-1:0]   sched_pipe_attempt_flow,
    input  logic          [     FLOWS-1:0]   sched_enabled,
    input  logic          [     FLOWS-1:0]   sched_busy,
    output logic                             pipe_sched_update_valid,
    output sched_update_t                    pipe_sched_update,
    output logic                             pipe_sched_enable_valid,
    output logic          [    FLOW_W-1:0]   pipe_sched_enable_flow,
    output logic          [     FLOWS-1:0]   pipe_sched_active,
    output logic                             pipe_feedback_paths_valid,
    output logic          [    FLOW_W-1:0]   pipe_feedback_paths_flow,
    output logic          [   PATHS_W-1:0]   pipe_feedback_paths_value,
    output logic                             pipe_feedback_clear_valid,
    output logic          [    FLOW_W-1:0]   pipe_feedback_clear_flow,
    output logic                             pipe_rate_valid,
    output rate_in_t                         pipe_rate_entry,
    input  logic                             rate_pipe_valid,
    // The cut and down flags go to the registers from the datapath itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  rate_out_t                        rate_pipe_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             grant_pipe_credit,
    output logic                             pipe_grant_reserve,
    output logic                             pipe_grant_release,
    output logic                             pipe_grant_valid,
    output grant_t                           pipe_grant_entry
);

  localparam int HEAD_W = $bits(head_t);
  localparam int PATH_ROW_W = $bits(path_row_t);
  localparam int SEQ_ROW_W = $bits(seq_row_t);
  localparam int WAIT_OFFSET = WRITE_STAGE - STAMP_STAGE;
  localparam logic [TIME_W-1:0] PUSH_AGE = PUSH_STAGE - STAMP_STAGE;
  localparam logic [STAMP_W-1:0] WRITE_AGE = STAMP_W'(WRITE_STAGE - STAMP_STAGE);

  // Reset clearing
  logic     [FLOW_W:0]               init_row_q;
  logic                              init_done;

  // Issue
  logic                              tick_take;
  logic                              age_take;
  logic                              age_due;
  logic                              access_take;
  logic                              own_slot;
  logic                              tick_running;
  logic                              take_s0;
  ctl_t                              ctl_s0;
  logic     [FLOWS-1:0]              take_flows;

  // Tick context, held from the tick to its last path
  logic     [STAMP_W-1:0]            tick_stamp_q;
  rotation_t                         tick_rotation_q;
  logic     [PATHS-1:0][1:0]         tick_kinds_q;
  logic     [SUM_W-1:0]              tick_sum_q;
  logic     [PATHS_W-1:0]            tick_paths_q;
  logic                              tick_fixed_q;
  logic     [RATE_W-1:0]             tick_max_q;
  logic                              entry_enable;
  logic     [PATHS_W-1:0]            entry_paths;
  logic                              entry_fixed;
  logic     [RATE_W-1:0]             entry_max;

  // Register access
  logic                              access_open;
  logic                              access_writes_settings;
  logic                              access_writes_paths;
  flow_config_t                      access_settings;
  logic                              access_error;
  logic     [31:0]                   access_rdata;

  // Stage control
  logic     [STAGES:1]               valid_q;
  ctl_t                              ctl_q        [STAGES:1];
  logic                              squash_s1;
  logic     [STAGES:1]               access_stage;
  logic     [2:1]                    setup_stage;
  logic     [STAGES:1]               decides_stage;

  // S1
  head_t                             head_rd;
  seq_row_t                          seq_rd;
  logic     [STAMP_W-1:0]            now_s1;
  logic     [PATHS-1:0]              up_s1;
  logic     [PATHS-1:0][RATE_W-1:0]  rate_s1;
  logic     [PATHS-1:0][TOKEN_W-1:0] tokens_s1;
  logic     [PATHS-1:0][STAMP_W-1:0] stamp_s1;
  logic     [PATH_W-1:0]             lane_s1;
  logic     [SUM_W-1:0]              sum_up_s1;
  logic     [UNSENT_W-1:0]           bytes_s1_q;
  logic     [DB_QUEUE_DEPTH-1:1][UNSENT_W-1:0] run_s1_q;
  step_t                             head_step_s1;
  step_t                             first_step_s1;
  logic     [DB_DROPS_W-1:0]         drops_s1;
  logic     [UNSENT_W-1:0]           room_s2_q;
  logic     [DB_QUEUE_DEPTH-1:2][UNSENT_W-1:0] rest_s2_q;
  logic     [DB_DROPS_W-1:0]         drops_s2_q;
  logic     [SEQ_W-1:0]              sequence_s2_q;
  logic                              applied_s2_q;
  logic     [MSS_W-1:0]              mss_s2_q;
  logic     [PATH_W-1:0]             lane_s2_q;
  logic                              lane_up_s2_q;
  logic     [RATE_W-1:0]             lane_rate_s2_q;

  // S2
  logic     [UNSENT_W-1:0]           room_s2;
  logic     [UNSENT_W-1:0]           unsent_s2;
  logic     [DB_DROPS_W-1:0]         drops_s2;
  logic     [DB_DROPS_W-1:0]         drops_s3_q;
  logic     [MSS_W-1:0]              length_s2;
  logic     [UNSENT_W-1:0]           unsent_s3_q;
  logic     [SEQ_W-1:0]              sequence_s3_q;
  logic                              applied_s3_q;
  logic     [MSS_W-1:0]              length_s3_q;
  logic     [PATH_W-1:0]             lane_s3_q;
  logic                              lane_up_s3_q;
  logic     [RATE_W-1:0]             lane_rate_s3_q;

  // S3
  path_row_t                         path_rd;
  logic     [PATHS-1:0]              up_s3;
  logic     [PATHS-1:0][TOKEN_W-1:0] refilled_s3;
  logic     [PATHS-1:0]              eligible_s3;
  logic                              any_eligible_s3;
  logic     [PATH_W-1:0]             best_s3;
  logic     [PATHS-1:0][TOKEN_W-1:0] tokens_new_s3;
  logic                              grant_s3;
  path_state_t                       lane_state_s3;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [PATHS-1:0]              capped_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  // S4
  logic                              grant_s4_q;
  logic     [PATH_W-1:0]             best_s4_q;
  logic     [MSS_W-1:0]              length_s4_q;
  logic     [UNSENT_W-1:0]           unsent_s4_q;
  logic     [SEQ_W-1:0]              sequence_s4_q;
  logic                              applied_s4_q;
  logic     [BYTES_W-1:0]            bytes_s4_q;
  logic     [PATHS-1:0]              up_s4_q;
  logic     [PATHS-1:0][TOKEN_W-1:0] tokens_s4_q;
  logic     [PATHS-1:0][RECIP_W-1:0] recip_s4_q;
  logic     [PATHS-1:0][RECIP_EXP_W-1:0] recip_exp_s4_q;
  logic     [UNSENT_W-1:0]           unsent_left_s4;
  logic     [BYTES_W:0]              bytes_sum_s4;
  logic     [BYTES_W-1:0]            bytes_new_s4;

  // S5 and S6
  logic                              grant_s5_q;
  logic                              grant_s6_q;
  logic                              pace_s4;
  logic                              pace_s5_q;
  logic                              pace_s6_q;
  logic     [PATH_W-1:0]             best_s5_q;
  logic     [PATH_W-1:0]             best_s6_q;
  logic     [TOKEN_W-1:0]            tokens_s5_q;
  logic     [TOKEN_W-1:0]            tokens_s6_q;
  logic     [BYTES_W-1:0]            bytes_s5_q;
  logic     [BYTES_W-1:0]            bytes_s6_q;
  logic                              unsent_nonzero_s5_q;
  logic                              unsent_nonzero_s6_q;
  logic                              any_up_s6;
  logic     [WAIT_W-1:0]             wait_s6;
  logic                              rate_write_s6;
  logic                              rate_pass_s6;
  logic                              pace_write_s6;
  logic                              grant_write_s6;
  logic                              settings_write_s6;
  logic     [STAMP_W-1:0]            stamp_s6;
  logic                              enable_done_s6;
  logic                              ends_s6;
  logic     [STAMP_W-1:0]            write_time_s6;

  // Scheduler interlock
  logic     [FLOWS-1:0]              active_q;

  // RAM ports
  logic                              head_we;
  logic     [FLOW_W-1:0]             head_waddr;
  head_t                             head_wdata;
  head_t                             head_wmask;
  logic                              seq_we;
  logic     [FLOW_W-1:0]             seq_waddr;
  seq_row_t                          seq_wdata;
  logic                              path_we;
  logic     [FLOW_W-1:0]             path_waddr;
  path_row_t                         path_wdata;
  path_row_t                         path_wmask;
  logic     [HEAD_W-1:0]             head_rdata;
  logic     [PATH_ROW_W-1:0]         path_rdata;
  logic     [SEQ_ROW_W-1:0]          seq_rdata;

  // Start a tick's paths at the rotation and step once a sub-pass
  function automatic logic [PATH_W-1:0] tick_lane(input logic [PATHS_W-1:0] paths,
                                                  input rotation_t rotation,
                                                  input logic [PATH_W-1:0] sub);
    logic [PATHS_W-1:0] start;
    logic [PATHS_W-1:0] lane;
    case (paths)
      3'd2:    start = {2'b00, rotation.period_mod4[0]};
      3'd3:    start = {1'b0, rotation.period_mod3};
      3'd4:    start = {1'b0, rotation.period_mod4};
      default: start = '0;
    endcase
    lane = start + PATHS_W'(sub);
    if ((lane >= paths) && (paths != '0)) begin
      lane = lane - paths;
    end
    return PATH_W'(lane);
  endfunction

  // Apply a doorbell when it fits in the room left, and drop it otherwise
  function automatic step_t apply_doorbell(input logic [UNSENT_W-1:0] room,
                                           input logic [UNSENT_W-1:0] bytes);
    logic [UNSENT_W:0] left;
    left = {1'b0, room} - {1'b0, bytes};
    return left[UNSENT_W] ? '{drop: 1'b1, room: room} : '{drop: 1'b0, room: left[UNSENT_W-1:0]};
  endfunction

  // Write every row once after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row_q <= '0;
    end else if (!init_done) begin
      init_row_q <= init_row_q + 1'b1;
    end
  end

  assign init_done = init_row_q[FLOW_W];

  // A disabled flow gets no tick, so its stamps would age past their range.
  // Refresh them at its tick once in 2^PERIOD_MAX cycles, half the range.
  assign age_due = (tick_time[PERIOD_MAX-1:0] >> regs_params.period) == '0;

  // Take one event in S0
  frb_cc_pipe_issue u_issue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_done               (init_done),
      .tick_pipe_valid         (tick_pipe_valid),
      .tick_pipe_flow          (tick_pipe_flow),
      .tick_refresh            (age_due),
      .sched_enabled           (sched_enabled),
      .tick_lock_valid         (tick_lock_valid),
      .tick_lock_flow          (tick_lock_flow),
      .active                  (active_q),
      .regs_pipe_access_valid  (regs_pipe_access_valid),
      .access_flow             (regs_pipe_access.flow),
      .access_enable           (regs_pipe_access.kind == ACCESS_ENABLE),
      .access_open             (access_open),
      .doorbell_pipe_valid     (doorbell_pipe_valid),
      .doorbell_flow           (doorbell_pipe_entry.flow),
      .doorbell_pending        (doorbell_pending),
      .sched_pipe_attempt_valid(sched_pipe_attempt_valid),
      .sched_pipe_attempt_flow (sched_pipe_attempt_flow),
      .grant_pipe_credit       (grant_pipe_credit),
      .tick_paths              (tick_paths_q),
      .tick_take               (tick_take),
      .age_take                (age_take),
      .access_take             (access_take),
      .pipe_doorbell_ready     (pipe_doorbell_ready),
      .pipe_sched_attempt_ready(pipe_sched_attempt_ready),
      .own_slot                (own_slot),
      .tick_running            (tick_running),
      .take_s0                 (take_s0),
      .ctl_s0                  (ctl_s0),
      .take_flows              (take_flows)
  );

  assign pipe_regs_access_ready = access_take;
  assign pipe_grant_reserve = take_s0 && ctl_s0.reserved;

  // Keep what the tick's paths need from its own cycle
  always_ff @(posedge clk) begin
    if (tick_take) begin
      tick_stamp_q    <= tick_time[STAMP_W-1:0];
      tick_rotation_q <= tick_pipe_rotation;
      tick_kinds_q    <= feedback_pipe_kinds;
    end
  end

  // Carry the doorbell's bytes, and those of its run, to the sequence row
  always_ff @(posedge clk) begin
    if (doorbell_pipe_valid && pipe_doorbell_ready) begin
      bytes_s1_q <= doorbell_pipe_entry.bytes;
      run_s1_q   <= doorbell_pipe_run_bytes;
    end
  end

  // Advance the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[1] <= take_s0;
      valid_q[2] <= valid_q[1] && !squash_s1;
      for (int s = 3; s <= STAGES; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_s0) begin
      ctl_q[1] <= ctl_s0;
    end
    for (int s = 2; s <= STAGES; s++) begin
      if (valid_q[s-1]) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  for (genvar s = 1; s <= 2; s++) begin : g_setup
    assign setup_stage[s] = access_stage[s] ||
        (valid_q[s] && (ctl_q[s].kind == PASS_ENABLE) && (ctl_q[s].sub == '0));
  end

  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    assign access_stage[s] = valid_q[s] && (ctl_q[s].kind == PASS_ACCESS);
    assign decides_stage[s] = valid_q[s] && ((ctl_q[s].kind == PASS_ATTEMPT) ||
        (ctl_q[s].kind == PASS_DOORBELL) || (ctl_q[s].kind == PASS_REFRESH));
  end

  // Read the head and sequence rows and stamp the pass in S1
  assign head_rd = head_t'(head_rdata);
  assign seq_rd = seq_row_t'(seq_rdata);
  assign now_s1 = (ctl_q[1].kind == PASS_TICK) ? tick_stamp_q : tick_time[STAMP_W-1:0];

  for (genvar p = 0; p < PATHS; p++) begin : g_head
    assign up_s1[p]     = head_rd.path[p].up;
    assign rate_s1[p]   = head_rd.path[p].rate_current;
    assign tokens_s1[p] = head_rd.path[p].tokens;
    assign stamp_s1[p]  = head_rd.path[p].stamp;
  end

  // Drop the sub-passes of a tick beyond the flow's paths
  assign squash_s1 = (ctl_q[1].kind == PASS_TICK) &&
      (PATHS_W'(ctl_q[1].sub) >= head_rd.settings.paths);
  assign lane_s1 = (ctl_q[1].kind == PASS_TICK) ?
      tick_lane(head_rd.settings.paths, tick_rotation_q, ctl_q[1].sub) : ctl_q[1].sub;

  always_comb begin
    sum_up_s1 = '0;
    for (int p = 0; p < PATHS; p++) begin
      if (up_s1[p]) begin
        sum_up_s1 = sum_up_s1 + SUM_W'(rate_s1[p]);
      end
    end
  end

  // Record the tick's flow configuration and sum from its head. An enable
  // keeps its configuration with the access. The path count steps the
  // issue's slots, so it is reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_paths_q <= CONFIG_PATHS_RESET;
    end else if (valid_q[1] && (ctl_q[1].kind == PASS_TICK) && (ctl_q[1].sub == '0)) begin
      tick_paths_q <= head_rd.settings.paths;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1] && (ctl_q[1].kind == PASS_TICK) && (ctl_q[1].sub == '0)) begin
      tick_fixed_q <= head_rd.settings.fixed;
      tick_max_q   <= head_rd.settings.max_rate;
      tick_sum_q   <= sum_up_s1;
    end
  end

  // Apply the doorbell and then each doorbell of its run in arrival order,
  // and drop one that would take the unsent bytes past 2^32 - 1. The room
  // left below that limit is the complement of the unsent bytes. To keep the
  // chain of subtractions short, S1 takes the head and the first run slot and
  // S2 the rest. A slot of another flow carries zero bytes and changes nothing.
  assign head_step_s1 = apply_doorbell(~seq_rd.unsent, bytes_s1_q);
  assign first_step_s1 = apply_doorbell(head_step_s1.room, run_s1_q[1]);
  assign drops_s1 = DB_DROPS_W'(head_step_s1.drop) + DB_DROPS_W'(first_step_s1.drop);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      room_s2_q      <= ctl_q[1].doorbell ? first_step_s1.room : ~seq_rd.unsent;
      sequence_s2_q  <= seq_rd.byte_sequence;
      applied_s2_q   <= ctl_q[1].doorbell;
      mss_s2_q       <= head_rd.settings.mss;
      lane_s2_q      <= lane_s1;
      lane_up_s2_q   <= up_s1[lane_s1];
      lane_rate_s2_q <= rate_s1[lane_s1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_s2_q <= '0;
    end else begin
      drops_s2_q <= (valid_q[1] && ctl_q[1].doorbell) ? drops_s1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      rest_s2_q <= ctl_q[1].doorbell ? run_s1_q[DB_QUEUE_DEPTH-1:2] : '0;
    end
  end

  // Apply the rest of the run in S2
  always_comb begin
    step_t step;
    room_s2  = room_s2_q;
    drops_s2 = drops_s2_q;
    for (int k = 2; k < DB_QUEUE_DEPTH; k++) begin
      step     = apply_doorbell(room_s2, rest_s2_q[k]);
      room_s2  = step.room;
      drops_s2 = drops_s2 + DB_DROPS_W'(step.drop);
    end
  end

  assign unsent_s2 = ~room_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_s3_q <= '0;
    end else begin
      drops_s3_q <= valid_q[2] ? drops_s2 : '0;
    end
  end

  assign pipe_regs_overflow_drops = drops_s3_q;

  // Work out the grant's length in S2
  assign length_s2 = ((unsent_s2[UNSENT_W-1:MSS_W] == '0) &&
      (unsent_s2[MSS_W-1:0] < mss_s2_q)) ? unsent_s2[MSS_W-1:0] : mss_s2_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      unsent_s3_q    <= unsent_s2;
      sequence_s3_q  <= sequence_s2_q;
      applied_s3_q   <= applied_s2_q;
      length_s3_q    <= length_s2;
      lane_s3_q      <= lane_s2_q;
      lane_up_s3_q   <= lane_up_s2_q;
      lane_rate_s3_q <= lane_rate_s2_q;
    end
  end

  // Refill and decide from S1 to S3
  frb_cc_refill u_refill (
      .clk            (clk),
      .enable_s1      (valid_q[1]),
      .enable_s2      (valid_q[2]),
      .now_s1         (now_s1),
      .up_s1          (up_s1),
      .rate_s1        (rate_s1),
      .tokens_s1      (tokens_s1),
      .stamp_s1       (stamp_s1),
      .burst          (regs_params.burst),
      .take_s3        (grant_s3),
      .length_s3      (length_s3_q),
      .up_s3          (up_s3),
      .refilled_s3    (refilled_s3),
      .capped_s3      (capped_s3),
      .eligible_s3    (eligible_s3),
      .any_eligible_s3(any_eligible_s3),
      .best_s3        (best_s3),
      .tokens_new_s3  (tokens_new_s3)
  );

  // Decide the grant in S3, checking the enable two cycles after the stamp.
  // An unsettled pass grants nothing, because a doorbell that the window may
  // require in its grant is still queued.
  assign path_rd = path_row_t'(path_rdata);
  assign grant_s3 = decides_stage[DECIDE_STAGE] && ctl_q[DECIDE_STAGE].reserved &&
      ctl_q[DECIDE_STAGE].settled && sched_enabled[ctl_q[DECIDE_STAGE].flow] &&
      (length_s3_q != '0) && any_eligible_s3;

  // Send a tick's or an enable's path to the rate datapath. The refilled
  // tokens come late in the cycle and only pass through the datapath's muxes.
  assign lane_state_s3 = path_rd[lane_s3_q];
  assign entry_enable = ctl_q[ENTRY_STAGE].kind == PASS_ENABLE;
  assign pipe_rate_valid = valid_q[ENTRY_STAGE] && ((ctl_q[ENTRY_STAGE].kind == PASS_TICK) ||
      (entry_enable && !access_error));

  assign entry_paths = entry_enable ? access_settings.paths : tick_paths_q;
  assign entry_fixed = entry_enable ? access_settings.fixed : tick_fixed_q;
  assign entry_max = entry_enable ? access_settings.max_rate : tick_max_q;

  always_comb begin
    pipe_rate_entry = '{
        op: entry_enable ? RATE_OP_ENABLE : RATE_OP_TICK,
        first: ctl_q[ENTRY_STAGE].sub == '0,
        path: lane_s3_q,
        in_use: !entry_enable || (PATHS_W'(lane_s3_q) < entry_paths),
        fixed: entry_fixed,
        paths: entry_paths,
        max_rate: entry_max,
        kind: kind_e'(tick_kinds_q[lane_s3_q]),
        rate: '{
            up: lane_up_s3_q,
            hold: lane_state_s3.hold,
            rate_current: lane_rate_s3_q,
            rate_target: lane_state_s3.rate_target,
            alpha: lane_state_s3.alpha,
            step_i: lane_state_s3.step_i,
            step_j: lane_state_s3.step_j,
            recip: lane_state_s3.recip,
            recip_exp: lane_state_s3.recip_exp
        },
        tokens: refilled_s3[lane_s3_q],
        bytes: lane_state_s3.bytes,
        sum_up: tick_sum_q
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_s4_q <= 1'b0;
    end else if (valid_q[3]) begin
      grant_s4_q <= grant_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      best_s4_q     <= (ctl_q[3].kind == PASS_AGE) ? lane_s3_q : best_s3;
      length_s4_q   <= length_s3_q;
      unsent_s4_q   <= unsent_s3_q;
      sequence_s4_q <= sequence_s3_q;
      applied_s4_q  <= applied_s3_q;
      bytes_s4_q    <= path_rd[best_s3].bytes;
      up_s4_q       <= up_s3;
      tokens_s4_q   <= tokens_new_s3;
      for (int p = 0; p < PATHS; p++) begin
        recip_s4_q[p]     <= path_rd[p].recip;
        recip_exp_s4_q[p] <= path_rd[p].recip_exp;
      end
    end
  end

  // Push the grant and write the sequence row in S4
  assign pipe_grant_valid = valid_q[PUSH_STAGE] && grant_s4_q;
  assign pipe_grant_release = valid_q[PUSH_STAGE] && ctl_q[PUSH_STAGE].reserved && !grant_s4_q;
  assign pipe_grant_entry = '{
          length: length_s4_q,
          byte_sequence: sequence_s4_q,
          time_stamp: tick_time - PUSH_AGE,
          flow: ctl_q[PUSH_STAGE].flow,
          path: best_s4_q
      };

  assign unsent_left_s4 = grant_s4_q ? unsent_s4_q - UNSENT_W'(length_s4_q) : unsent_s4_q;

  always_comb begin
    seq_we    = 1'b0;
    seq_waddr = ctl_q[PUSH_STAGE].flow;
    seq_wdata = '{unsent: unsent_left_s4, byte_sequence: sequence_s4_q};
    if (!init_done) begin
      seq_we    = 1'b1;
      seq_waddr = init_row_q[FLOW_W-1:0];
      seq_wdata = '0;
    end else if (valid_q[PUSH_STAGE] && (ctl_q[PUSH_STAGE].kind == PASS_ENABLE)) begin
      seq_we    = (ctl_q[PUSH_STAGE].sub == '0) && !access_error;
      seq_wdata = '0;
    end else if (valid_q[PUSH_STAGE] && (grant_s4_q || applied_s4_q)) begin
      seq_we = 1'b1;
      if (grant_s4_q) begin
        seq_wdata.byte_sequence = sequence_s4_q + SEQ_W'(length_s4_q);
      end
    end
  end

  // Count the granted bytes on the path, saturating
  assign bytes_sum_s4 = {1'b0, bytes_s4_q} + (BYTES_W + 1)'(length_s4_q);
  assign bytes_new_s4 = bytes_sum_s4[BYTES_W] ? BYTES_MAX : bytes_sum_s4[BYTES_W-1:0];

  // Write the chosen path's tokens back after a grant, and each up path's
  // after an age refresh
  assign pace_s4 = grant_s4_q || ((ctl_q[4].kind == PASS_AGE) && up_s4_q[best_s4_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_s5_q <= 1'b0;
      grant_s6_q <= 1'b0;
      pace_s5_q  <= 1'b0;
      pace_s6_q  <= 1'b0;
    end else begin
      if (valid_q[4]) begin
        grant_s5_q <= grant_s4_q;
        pace_s5_q  <= pace_s4;
      end
      if (valid_q[5]) begin
        grant_s6_q <= grant_s5_q;
        pace_s6_q  <= pace_s5_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      best_s5_q           <= best_s4_q;
      tokens_s5_q         <= tokens_s4_q[best_s4_q];
      bytes_s5_q          <= bytes_new_s4;
      unsent_nonzero_s5_q <= unsent_left_s4 != '0;
    end
    if (valid_q[5]) begin
      best_s6_q           <= best_s5_q;
      tokens_s6_q         <= tokens_s5_q;
      bytes_s6_q          <= bytes_s5_q;
      unsent_nonzero_s6_q <= unsent_nonzero_s5_q;
    end
  end

  // Time the eligibility wait from the new tokens in S4 to S6
  frb_cc_wait #(
      .OFFSET(WAIT_OFFSET)
  ) u_wait (
      .clk         (clk),
      .enable_s4   (valid_q[4]),
      .enable_s5   (valid_q[5]),
      .up_s4       (up_s4_q),
      .tokens_s4   (tokens_s4_q),
      .recip_s4    (recip_s4_q),
      .recip_exp_s4(recip_exp_s4_q),
      .any_up_s6   (any_up_s6),
      .wait_s6     (wait_s6)
  );

  // Write back, update the scheduler and answer the registers in S6
  assign write_time_s6 = tick_time[STAMP_W-1:0] - WRITE_AGE;
  assign rate_write_s6 = valid_q[WRITE_STAGE] && rate_pipe_valid &&
      ((ctl_q[WRITE_STAGE].kind == PASS_TICK) ||
       ((ctl_q[WRITE_STAGE].kind == PASS_ENABLE) && !access_error));
  assign enable_done_s6 = valid_q[WRITE_STAGE] && (ctl_q[WRITE_STAGE].kind == PASS_ENABLE) &&
      (ctl_q[WRITE_STAGE].sub == PATH_W'(PATHS - 1));

  // Offer the same data to every path and let the masks pick the fields,
  // so that the write conditions steer only the masks. A pass from the rate
  // datapath writes its whole path, a grant or age refresh its tokens and
  // stamp, and a grant its byte counter.
  assign rate_pass_s6 = (ctl_q[WRITE_STAGE].kind == PASS_TICK) ||
      (ctl_q[WRITE_STAGE].kind == PASS_ENABLE);
  assign pace_write_s6 = valid_q[WRITE_STAGE] && pace_s6_q;
  assign grant_write_s6 = valid_q[WRITE_STAGE] && grant_s6_q;
  assign settings_write_s6 = access_stage[WRITE_STAGE] && access_writes_settings && !access_error;

  // An enable's paths are stamped with its completing cycle, the writing
  // cycle of its last path
  always_comb begin
    stamp_s6 = write_time_s6;
    if (ctl_q[WRITE_STAGE].kind == PASS_TICK) begin
      stamp_s6 = tick_stamp_q;
    end else if (ctl_q[WRITE_STAGE].kind == PASS_ENABLE) begin
      stamp_s6 = tick_time[STAMP_W-1:0] + STAMP_W'(PATHS - 1) - STAMP_W'(ctl_q[WRITE_STAGE].sub);
    end
  end

  always_comb begin
    head_wdata.settings = access_settings;
    head_wmask.settings = {$bits(flow_config_t){settings_write_s6}};
    for (int p = 0; p < PATHS; p++) begin
      head_wdata.path[p] = '{
          up: rate_pipe_result.rate.up,
          rate_current: rate_pipe_result.rate.rate_current,
          tokens: rate_pass_s6 ? rate_pipe_result.tokens : tokens_s6_q,
          stamp: stamp_s6
      };
      head_wmask.path[p] = '0;
      if (rate_write_s6 && (rate_pipe_result.path == PATH_W'(p))) begin
        head_wmask.path[p] = '1;
      end
      if (pace_write_s6 && (best_s6_q == PATH_W'(p))) begin
        head_wmask.path[p].tokens = '1;
        head_wmask.path[p].stamp  = '1;
      end
    end
    head_we    = rate_write_s6 || pace_write_s6 || settings_write_s6;
    head_waddr = ctl_q[WRITE_STAGE].flow;
    if (!init_done) begin
      head_wdata                   = '0;
      head_wdata.settings.paths    = CONFIG_PATHS_RESET;
      head_wdata.settings.mss      = CONFIG_MSS_RESET;
      head_wdata.settings.max_rate = MAX_RATE_RESET;
      head_wmask                   = '1;
      head_we                      = 1'b1;
      head_waddr                   = init_row_q[FLOW_W-1:0];
    end
  end

  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      path_wdata[p] = '{
          hold: rate_pipe_result.rate.hold,
          rate_target: rate_pipe_result.rate.rate_target,
          alpha: rate_pipe_result.rate.alpha,
          step_i: rate_pipe_result.rate.step_i,
          step_j: rate_pipe_result.rate.step_j,
          recip: rate_pipe_result.rate.recip,
          recip_exp: rate_pipe_result.rate.recip_exp,
          bytes: rate_pass_s6 ? rate_pipe_result.bytes : bytes_s6_q
      };
      path_wmask[p] = '0;
      if (rate_write_s6 && (rate_pipe_result.path == PATH_W'(p))) begin
        path_wmask[p] = '1;
      end
      if (grant_write_s6 && (best_s6_q == PATH_W'(p))) begin
        path_wmask[p].bytes = '1;
      end
    end
    path_we    = rate_write_s6 || grant_write_s6;
    path_waddr = ctl_q[WRITE_STAGE].flow;
    if (!init_done) begin
      path_wdata = '0;
      path_wmask = '1;
      path_we    = 1'b1;
      path_waddr = init_row_q[FLOW_W-1:0];
    end
  end

  // Update the scheduler after every pass that can change readiness
  always_comb begin
    pipe_sched_update_valid = decides_stage[WRITE_STAGE];
    pipe_sched_update = '{
        flow: ctl_q[WRITE_STAGE].flow,
        unsent_nonzero: unsent_nonzero_s6_q,
        any_up: any_up_s6,
        wait_cycles: wait_s6
    };
    if (enable_done_s6 && !access_error) begin
      pipe_sched_update_valid = 1'b1;
      pipe_sched_update = '{
          flow: ctl_q[WRITE_STAGE].flow,
          unsent_nonzero: 1'b0,
          any_up: 1'b1,
          wait_cycles: '0
      };
    end
  end

  assign pipe_sched_enable_valid = enable_done_s6 && !access_error;
  assign pipe_sched_enable_flow = ctl_q[WRITE_STAGE].flow;
  assign pipe_feedback_clear_valid = enable_done_s6 && !access_error;
  assign pipe_feedback_clear_flow = ctl_q[WRITE_STAGE].flow;

  assign pipe_feedback_paths_valid = access_stage[WRITE_STAGE] && access_writes_paths &&
      !access_error;
  assign pipe_feedback_paths_flow = ctl_q[WRITE_STAGE].flow;
  assign pipe_feedback_paths_value = access_settings.paths;

  // Register accesses
  frb_cc_pipe_access u_access (
      .clk             (clk),
      .rst_n           (rst_n),
      .access_take     (access_take),
      .access_kind     (regs_pipe_access.kind),
      .access_path     (regs_pipe_access.path),
      .access_state    (regs_pipe_access.state),
      .access_wdata    (regs_pipe_access.wdata),
      .access_wstrb    (regs_pipe_access.wstrb),
      .access_enabled  (sched_enabled[regs_pipe_access.flow]),
      .access_busy     (sched_busy[regs_pipe_access.flow]),
      .response_valid  (pipe_regs_response_valid),
      .rate_min        (regs_params.rate_min),
      .setup_s1        (setup_stage[1]),
      .read_s1         (access_stage[1]),
      .settings_s1     (head_rd.settings),
      .up_s1           (up_s1),
      .rate_s1         (rate_s1),
      .seq_s1          (seq_rd),
      .check_s2        (setup_stage[2]),
      .read_s3         (access_stage[3]),
      .path_s3         (path_rd),
      .up_s3           (up_s3),
      .refilled_s3     (refilled_s3),
      .access_open     (access_open),
      .writes_settings (access_writes_settings),
      .writes_paths    (access_writes_paths),
      .settings        (access_settings),
      .error           (access_error),
      .rdata           (access_rdata)
  );

  assign pipe_regs_response_valid = access_stage[WRITE_STAGE] || enable_done_s6;
  assign pipe_regs_response = '{rdata: access_rdata, error: access_error};

  // Hold the flow from the cycle after its event is taken until its pass
  // or operation ends
  assign ends_s6 = decides_stage[WRITE_STAGE] || access_stage[WRITE_STAGE] || enable_done_s6 ||
      (valid_q[WRITE_STAGE] && (ctl_q[WRITE_STAGE].kind == PASS_AGE) &&
       (ctl_q[WRITE_STAGE].sub == PATH_W'(PATHS - 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else begin
      for (int f = 0; f < FLOWS; f++) begin
        if (take_flows[f]) begin
          active_q[f] <= 1'b1;
        end else if (ends_s6 && (ctl_q[WRITE_STAGE].flow == FLOW_W'(f))) begin
          active_q[f] <= 1'b0;
        end
      end
    end
  end

  assign pipe_sched_active = active_q;

  // Hold parameter writes from the tick's cycle until its refresh pass
  assign pipe_regs_tick_active = tick_take || tick_running;

  // Flow state RAMs
  frb_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(HEAD_W)
  ) u_head_ram (
      .clk  (clk),
      .re   (take_s0),
      .raddr(ctl_s0.flow),
      .rdata(head_rdata),
      .we   (head_we),
      .waddr(head_waddr),
      .wdata(head_wdata),
      .wmask(head_wmask)
  );

  frb_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(SEQ_ROW_W)
  ) u_seq_ram (
      .clk  (clk),
      .re   (take_s0),
      .raddr(ctl_s0.flow),
      .rdata(seq_rdata),
      .we   (seq_we),
      .waddr(seq_waddr),
      .wdata(seq_wdata),
      .wmask('1)
  );

  frb_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(PATH_ROW_W)
  ) u_path_ram (
      .clk  (clk),
      .re   (valid_q[PATH_READ_STAGE]),
      .raddr(ctl_q[PATH_READ_STAGE].flow),
      .rdata(path_rdata),
      .we   (path_we),
      .waddr(path_waddr),
      .wdata(path_wdata),
      .wmask(path_wmask)
  );

  // Passes taken before a tick's lock must be written back before the tick
  if (TICK_LEAD < WRITE_STAGE) begin : g_lead_check
    $error("frb_cc_pipe needs TICK_LEAD of at least its writing stage");
  end

  // A grant may be skipped only when its stamp lies within the disable window
  if (DECIDE_STAGE - STAMP_STAGE > DISABLE_WINDOW) begin : g_window_check
    $error("frb_cc_pipe checks the enable later than the disable window allows");
  end

  // The datapath answers exactly when the writing stage expects it
  if (ENTRY_STAGE + RATE_LATENCY != WRITE_STAGE) begin : g_latency_check
    $error("frb_cc_pipe expects the rate datapath's result in its writing stage");
  end

endmodule
