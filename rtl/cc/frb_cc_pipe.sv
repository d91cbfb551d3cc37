// Congestion-control event pipeline

module frb_cc_pipe
  import frb_cc_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Only the burst and the minimum rate are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  params_t                        regs_params,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [  TIME_W-1:0]   tick_time,
    input  logic                           tick_pipe_valid,
    input  logic          [  FLOW_W-1:0]   tick_pipe_flow,
    input  rotation_t                      tick_pipe_rotation,
    input  logic          [   PATHS-1:0][1:0] feedback_pipe_kinds,
    input  logic                           tick_lock_valid,
    input  logic          [  FLOW_W-1:0]   tick_lock_flow,
    input  logic                           regs_pipe_access_valid,
    output logic                           pipe_regs_access_ready,
    input  access_t                        regs_pipe_access,
    output logic                           pipe_regs_response_valid,
    output response_t                      pipe_regs_response,
    output logic                           pipe_regs_tick_active,
    output logic                           pipe_regs_overflow_drop,
    input  logic                           doorbell_pipe_valid,
    output logic                           pipe_doorbell_ready,
    input  doorbell_t                      doorbell_pipe_entry,
    input  logic                           sched_pipe_attempt_valid,
    output logic                           pipe_sched_attempt_ready,
    input  logic          [  FLOW_W-1:0]   sched_pipe_attempt_flow,
    input  logic          [   FLOWS-1:0]   sched_enabled,
    input  logic          [   FLOWS-1:0]   sched_busy,
    output logic                           pipe_sched_update_valid,
    output sched_update_t                  pipe_sched_update,
    output logic                           pipe_sched_enable_valid,
    output logic          [  FLOW_W-1:0]   pipe_sched_enable_flow,
    output logic          [   FLOWS-1:0]   pipe_sched_active,
    output logic                           pipe_feedback_paths_valid,
    output logic          [  FLOW_W-1:0]   pipe_feedback_paths_flow,
    output logic          [ PATHS_W-1:0]   pipe_feedback_paths_value,
    output logic                           pipe_feedback_clear_valid,
    output logic          [  FLOW_W-1:0]   pipe_feedback_clear_flow,
    output logic                           pipe_rate_valid,
    output rate_in_t                       pipe_rate_entry,
    input  logic                           rate_pipe_valid,
    // The cut and down flags go to the registers from the datapath itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  rate_out_t                      rate_pipe_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           grant_pipe_credit,
    output logic                           pipe_grant_reserve,
    output logic                           pipe_grant_release,
    output logic                           pipe_grant_valid,
    output grant_t                         pipe_grant_entry
);

  // Stages: S0 takes the event and reads the head row, S1 stamps the pass,
  // S4 decides and S7 writes back and updates the scheduler
  localparam int STAGES = 7;
  localparam int ENTRY_STAGE = 4;
  localparam int WRITE_STAGE = 7;
  localparam int STAMP_STAGE = 1;
  localparam int PUSH_STAGE = 5;
  localparam int WAIT_OFFSET = WRITE_STAGE - STAMP_STAGE;
  localparam logic [TIME_W-1:0] PUSH_AGE = PUSH_STAGE - STAMP_STAGE;

  // A tick's refresh pass reads the row once the last path is written
  localparam int REFRESH_GAP = WRITE_STAGE;
  localparam int COUNT_W = 4;

  // A pass other than an attempt may grant only after the doorbell head has
  // gone this many cycles without waiting, so that every doorbell taken
  // DB_WINDOW cycles before its stamp has been applied
  localparam int QUIET = DB_WINDOW - 1;
  localparam int QUIET_W = $clog2(QUIET + 1);

  typedef enum logic [2:0] {
    PASS_ATTEMPT,
    PASS_DOORBELL,
    PASS_REFRESH,
    PASS_TICK,
    PASS_ENABLE,
    PASS_ACCESS
  } pass_e;

  typedef enum logic [1:0] {
    OP_IDLE,
    OP_TICK,
    OP_ENABLE
  } op_e;

  typedef struct packed {
    pass_e             kind;
    logic [FLOW_W-1:0] flow;
    logic [PATH_W-1:0] sub;
    logic              reserved;
  } ctl_t;

  // Head row: what a grant needs to refill and decide
  typedef struct packed {
    logic                   up;
    logic [RATE_W-1:0]      rate_current;
    logic [TOKEN_W-1:0]     tokens;
    logic [STAMP_W-1:0]     stamp;
  } head_path_t;

  typedef struct packed {
    flow_config_t                settings;
    head_path_t [PATHS-1:0]      path;
  } head_t;

  // Path row: the rest of each path, read after the refill
  typedef struct packed {
    logic [HOLD_W-1:0]      hold;
    logic [RATE_W-1:0]      rate_target;
    logic [ALPHA_W-1:0]     alpha;
    logic [STEP_W-1:0]      step_i;
    logic [STEP_W-1:0]      step_j;
    logic [RECIP_W-1:0]     recip;
    logic [RECIP_EXP_W-1:0] recip_exp;
    logic [BYTES_W-1:0]     bytes;
  } path_state_t;

  typedef path_state_t [PATHS-1:0] path_row_t;

  // Sequence row: the byte stream
  typedef struct packed {
    logic [UNSENT_W-1:0] unsent;
    logic [SEQ_W-1:0]    byte_sequence;
  } seq_row_t;

  localparam int HEAD_W = $bits(head_t);
  localparam int PATH_ROW_W = $bits(path_row_t);
  localparam int SEQ_W_ROW = $bits(seq_row_t);

  // Reset clearing
  logic     [FLOW_W:0]          init_row_q;
  logic                         init_done;

  // Event choice
  logic                         tick_take;
  logic                         access_enable;
  logic                         access_take;
  logic                         doorbell_free;
  logic                         slot_free;
  logic                         doorbell_take;
  logic                         attempt_take;
  logic                         forced_valid;
  ctl_t                         forced_ctl;
  logic                         take_s0;
  ctl_t                         ctl_s0;
  logic                         turn_doorbell_q;
  logic     [QUIET_W-1:0]       doorbell_quiet_q;
  logic                         doorbell_settled;

  // Operation sequencer for ticks and enables
  op_e                          op_state_q;
  logic     [COUNT_W-1:0]       op_count_q;
  logic     [FLOW_W-1:0]        op_flow_q;
  logic     [COUNT_W-1:0]       refresh_count;

  // Tick context, held from the tick to its last path
  logic     [STAMP_W-1:0]       tick_stamp_q;
  rotation_t                    tick_rotation_q;
  logic     [PATHS-1:0][1:0]    tick_kinds_q;
  logic     [SUM_W-1:0]         tick_sum_q;

  // Rate context, the flow configuration seen by the datapath
  logic     [PATHS_W-1:0]       rate_paths_q;
  logic                         rate_fixed_q;
  logic     [RATE_W-1:0]        rate_max_q;

  // Register access context, one access at a time
  logic                         access_open_q;
  access_e                      access_kind_q;
  logic     [PATH_W-1:0]        access_path_q;
  state_e                       access_state_q;
  logic     [31:0]              access_wdata_q;
  logic     [3:0]               access_wstrb_q;
  logic                         access_enabled_q;
  logic                         access_busy_q;
  flow_config_t                 access_config_q;
  logic                         access_error_q;
  logic     [31:0]              access_rdata_q;

  // Stage control
  logic     [STAGES:1]          valid_q;
  ctl_t                         ctl_q       [STAGES:1];
  logic                         squash_s1;

  // S1
  head_t                        head_rd;
  logic     [STAMP_W-1:0]       now_s1;
  logic     [PATHS-1:0]         up_s1;
  logic     [PATHS-1:0][RATE_W-1:0] rate_s1;
  logic     [PATHS-1:0][TOKEN_W-1:0] tokens_s1;
  logic     [PATHS-1:0][STAMP_W-1:0] stamp_s1;
  logic     [PATH_W-1:0]        lane_s1;
  logic     [SUM_W-1:0]         sum_up_s1;
  logic     [31:0]              stored_word_s1;
  logic     [31:0]              strobe_mask_s1;
  logic     [31:0]              merged_s1;
  flow_config_t                 merged_config_s1;
  logic     [UNSENT_W-1:0]      bytes_s1_q;
  logic     [UNSENT_W-1:0]      bytes_s2_q;
  logic     [MSS_W-1:0]         mss_s2_q;
  logic     [MSS_W-1:0]         mss_s3_q;
  logic     [PATH_W-1:0]        lane_s2_q;
  logic     [PATH_W-1:0]        lane_s3_q;
  logic     [PATH_W-1:0]        lane_s4_q;
  logic                         lane_up_s2_q;
  logic                         lane_up_s3_q;
  logic                         lane_up_s4_q;
  logic     [RATE_W-1:0]        lane_rate_s2_q;
  logic     [RATE_W-1:0]        lane_rate_s3_q;
  logic     [RATE_W-1:0]        lane_rate_s4_q;

  // S2
  seq_row_t                     seq_rd;
  logic     [UNSENT_W:0]        unsent_sum_s2;
  logic                         overflow_s2;
  logic                         applied_s2;
  logic     [RATE_W+1:0]        rate_floor_s2;
  logic                         config_bad_s2;
  logic                         overflow_s3_q;
  logic     [UNSENT_W-1:0]      unsent_s3_q;
  logic     [SEQ_W-1:0]         sequence_s3_q;
  logic                         applied_s3_q;

  // S3
  logic     [MSS_W-1:0]         length_s3;
  logic     [UNSENT_W-1:0]      unsent_s4_q;
  logic     [SEQ_W-1:0]         sequence_s4_q;
  logic                         applied_s4_q;
  logic     [MSS_W-1:0]         length_s4_q;

  // S4
  path_row_t                    path_rd;
  logic     [PATHS-1:0]         up_s4;
  logic     [PATHS-1:0][TOKEN_W-1:0] refilled_s4;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [PATHS-1:0]         capped_s4;
  logic     [PATHS-1:0]         eligible_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         any_eligible_s4;
  logic     [PATH_W-1:0]        best_s4;
  logic     [PATHS-1:0][TOKEN_W-1:0] tokens_new_s4;
  logic                         decides_s4;
  logic                         grant_s4;
  path_state_t                  lane_state_s4;

  // S5
  logic                         grant_s5_q;
  logic     [PATH_W-1:0]        best_s5_q;
  logic     [MSS_W-1:0]         length_s5_q;
  logic     [UNSENT_W-1:0]      unsent_s5_q;
  logic     [SEQ_W-1:0]         sequence_s5_q;
  logic                         applied_s5_q;
  logic     [BYTES_W-1:0]       bytes_s5_q;
  logic     [PATHS-1:0]         up_s5_q;
  logic     [PATHS-1:0][TOKEN_W-1:0] tokens_s5_q;
  logic     [PATHS-1:0][RECIP_W-1:0] recip_s5_q;
  logic     [PATHS-1:0][RECIP_EXP_W-1:0] recip_exp_s5_q;
  logic     [UNSENT_W-1:0]      unsent_left_s5;
  logic     [BYTES_W:0]         bytes_sum_s5;
  logic     [BYTES_W-1:0]       bytes_new_s5;
  logic                         seq_write_s5;

  // S6 and S7
  logic                         grant_s6_q;
  logic                         grant_s7_q;
  logic     [PATH_W-1:0]        best_s6_q;
  logic     [PATH_W-1:0]        best_s7_q;
  logic     [TOKEN_W-1:0]       tokens_s6_q;
  logic     [TOKEN_W-1:0]       tokens_s7_q;
  logic     [BYTES_W-1:0]       bytes_s6_q;
  logic     [BYTES_W-1:0]       bytes_s7_q;
  logic                         unsent_nonzero_s6_q;
  logic                         unsent_nonzero_s7_q;
  logic                         any_up_s7;
  logic     [WAIT_W-1:0]        wait_s7;
  logic                         rate_write_s7;
  logic                         ends_s7;
  logic                         enable_done_s7;
  logic     [STAMP_W-1:0]       write_time_s7;

  // Scheduler interlock
  logic     [FLOWS-1:0]         active_q;

  // RAM ports
  logic                         head_re;
  logic                         head_we;
  logic     [FLOW_W-1:0]        head_waddr;
  head_t                        head_wdata;
  head_t                        head_wmask;
  logic                         seq_re;
  logic                         seq_we;
  logic     [FLOW_W-1:0]        seq_waddr;
  seq_row_t                     seq_wdata;
  logic                         path_re;
  logic                         path_we;
  logic     [FLOW_W-1:0]        path_waddr;
  path_row_t                    path_wdata;
  path_row_t                    path_wmask;
  logic     [HEAD_W-1:0]        head_rdata;
  logic     [PATH_ROW_W-1:0]    path_rdata;
  logic     [SEQ_W_ROW-1:0]     seq_rdata;

  // Path of a tick's sub-pass: the rotation's start, then one step each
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

  // FLOW_CONFIG as software sees it
  function automatic logic [31:0] config_word(input logic [PATHS_W-1:0] paths, input logic fixed,
                                              input logic [MSS_W-1:0] mss);
    logic [31:0] word;
    word = '0;
    word[CONFIG_PATHS_LSB+:PATHS_W] = paths;
    word[CONFIG_FIXED_BIT] = fixed;
    word[CONFIG_MSS_LSB+:MSS_W] = mss;
    return word;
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

  // Take the tick of an enabled flow in its own cycle
  assign tick_take = tick_pipe_valid && sched_enabled[tick_pipe_flow];

  // Slots that a running tick or enable owns
  assign refresh_count = COUNT_W'(rate_paths_q) + COUNT_W'(REFRESH_GAP);

  always_comb begin
    forced_valid = 1'b0;
    forced_ctl   = '{kind: PASS_TICK, flow: op_flow_q, sub: op_count_q[PATH_W-1:0], reserved: 1'b0};
    case (op_state_q)
      OP_TICK: begin
        if ((op_count_q == COUNT_W'(1)) ||
            ((op_count_q == COUNT_W'(2)) && (rate_paths_q > PATHS_W'(2))) ||
            ((op_count_q == COUNT_W'(3)) && (rate_paths_q > PATHS_W'(3)))) begin
          forced_valid = 1'b1;
        end else if (op_count_q == refresh_count) begin
          forced_valid        = 1'b1;
          forced_ctl.kind     = PASS_REFRESH;
          forced_ctl.sub      = '0;
          forced_ctl.reserved = grant_pipe_credit && doorbell_settled;
        end
      end
      OP_ENABLE: begin
        forced_valid    = 1'b1;
        forced_ctl.kind = PASS_ENABLE;
      end
      default: begin
      end
    endcase
  end

  // A flow is free when it is outside the pipeline and not locked for its tick
  function automatic logic flow_free(input logic [FLOW_W-1:0] flow, input logic [FLOWS-1:0] active,
                                     input logic lock_valid, input logic [FLOW_W-1:0] lock_flow);
    return !active[flow] && !(lock_valid && (lock_flow == flow));
  endfunction

  // Register accesses wait for the clearing, and an enable also waits for
  // any tick close enough to meet its four slots or its datapath entries
  assign access_enable = regs_pipe_access.kind == ACCESS_ENABLE;
  assign access_take = regs_pipe_access_valid && init_done && !tick_take && !forced_valid &&
      !access_open_q &&
      flow_free(regs_pipe_access.flow, active_q, tick_lock_valid, tick_lock_flow) &&
      (!access_enable || ((op_state_q == OP_IDLE) && !tick_lock_valid));
  assign pipe_regs_access_ready = access_take;

  // Doorbells and grant attempts take turns
  assign slot_free = init_done && !tick_take && !forced_valid && !access_take;
  assign doorbell_free = flow_free(doorbell_pipe_entry.flow, active_q, tick_lock_valid,
                                   tick_lock_flow);
  assign pipe_doorbell_ready = slot_free && doorbell_free &&
      (turn_doorbell_q || !sched_pipe_attempt_valid);
  assign pipe_sched_attempt_ready = slot_free &&
      !(doorbell_pipe_valid && doorbell_free && turn_doorbell_q);
  assign doorbell_take = doorbell_pipe_valid && pipe_doorbell_ready;
  assign attempt_take = sched_pipe_attempt_valid && pipe_sched_attempt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_doorbell_q <= 1'b0;
    end else if (doorbell_take) begin
      turn_doorbell_q <= 1'b0;
    end else if (attempt_take) begin
      turn_doorbell_q <= 1'b1;
    end
  end

  // Count the cycles since the doorbell head last waited
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doorbell_quiet_q <= '0;
    end else if (doorbell_pipe_valid && !pipe_doorbell_ready) begin
      doorbell_quiet_q <= '0;
    end else if (doorbell_quiet_q != QUIET_W'(QUIET)) begin
      doorbell_quiet_q <= doorbell_quiet_q + 1'b1;
    end
  end

  assign doorbell_settled = doorbell_quiet_q == QUIET_W'(QUIET);

  // Pick the event of this cycle
  always_comb begin
    take_s0 = 1'b1;
    ctl_s0  = '{kind: PASS_TICK, flow: tick_pipe_flow, sub: '0, reserved: 1'b0};
    if (tick_take) begin
      ctl_s0 = '{kind: PASS_TICK, flow: tick_pipe_flow, sub: '0, reserved: 1'b0};
    end else if (forced_valid) begin
      ctl_s0 = forced_ctl;
    end else if (access_take) begin
      ctl_s0 = '{
          kind: access_enable ? PASS_ENABLE : PASS_ACCESS,
          flow: regs_pipe_access.flow,
          sub: '0,
          reserved: 1'b0
      };
    end else if (doorbell_take) begin
      ctl_s0 = '{
          kind: PASS_DOORBELL,
          flow: doorbell_pipe_entry.flow,
          sub: '0,
          reserved: grant_pipe_credit && doorbell_settled
      };
    end else if (attempt_take) begin
      ctl_s0 = '{kind: PASS_ATTEMPT, flow: sched_pipe_attempt_flow, sub: '0, reserved: 1'b1};
    end else begin
      take_s0 = 1'b0;
    end
  end

  assign pipe_grant_reserve = take_s0 && ctl_s0.reserved;

  // Step the operation sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_state_q <= OP_IDLE;
      op_count_q <= '0;
      op_flow_q  <= '0;
    end else if (tick_take) begin
      op_state_q <= OP_TICK;
      op_count_q <= COUNT_W'(1);
      op_flow_q  <= tick_pipe_flow;
    end else if (access_take && access_enable) begin
      op_state_q <= OP_ENABLE;
      op_count_q <= COUNT_W'(1);
      op_flow_q  <= regs_pipe_access.flow;
    end else if (op_state_q != OP_IDLE) begin
      op_count_q <= op_count_q + 1'b1;
      if ((op_state_q == OP_ENABLE) && (op_count_q == COUNT_W'(PATHS - 1))) begin
        op_state_q <= OP_IDLE;
      end
      if ((op_state_q == OP_TICK) && forced_valid && (forced_ctl.kind == PASS_REFRESH)) begin
        op_state_q <= OP_IDLE;
      end
    end
  end

  // Keep what the tick's paths need from its own cycle
  always_ff @(posedge clk) begin
    if (tick_take) begin
      tick_stamp_q    <= tick_time[STAMP_W-1:0];
      tick_rotation_q <= tick_pipe_rotation;
      tick_kinds_q    <= feedback_pipe_kinds;
    end
  end

  // Keep the access until its response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_open_q <= 1'b0;
    end else if (access_take) begin
      access_open_q <= 1'b1;
    end else if (pipe_regs_response_valid) begin
      access_open_q <= 1'b0;
    end
  end

  // Sample enabled and busy before the access makes the flow active
  always_ff @(posedge clk) begin
    if (access_take) begin
      access_kind_q    <= regs_pipe_access.kind;
      access_path_q    <= regs_pipe_access.path;
      access_state_q   <= regs_pipe_access.state;
      access_wdata_q   <= regs_pipe_access.wdata;
      access_wstrb_q   <= regs_pipe_access.wstrb;
      access_enabled_q <= sched_enabled[regs_pipe_access.flow];
      access_busy_q    <= sched_busy[regs_pipe_access.flow];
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

  // Carry the doorbell's bytes to the sequence row
  always_ff @(posedge clk) begin
    if (doorbell_take) begin
      bytes_s1_q <= doorbell_pipe_entry.bytes;
    end
    if (valid_q[1]) begin
      bytes_s2_q <= bytes_s1_q;
    end
  end

  // S1: head row and the pass's stamp
  assign head_rd = head_t'(head_rdata);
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

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      mss_s2_q       <= head_rd.settings.mss;
      lane_s2_q      <= lane_s1;
      lane_up_s2_q   <= up_s1[lane_s1];
      lane_rate_s2_q <= rate_s1[lane_s1];
    end
    if (valid_q[2]) begin
      mss_s3_q       <= mss_s2_q;
      lane_s3_q      <= lane_s2_q;
      lane_up_s3_q   <= lane_up_s2_q;
      lane_rate_s3_q <= lane_rate_s2_q;
    end
    if (valid_q[3]) begin
      lane_s4_q      <= lane_s3_q;
      lane_up_s4_q   <= lane_up_s3_q;
      lane_rate_s4_q <= lane_rate_s3_q;
    end
  end

  // Record the flow configuration for the datapath, and the tick's sum
  always_ff @(posedge clk) begin
    if (valid_q[1] && ((ctl_q[1].kind == PASS_TICK) || (ctl_q[1].kind == PASS_ENABLE))) begin
      rate_paths_q <= head_rd.settings.paths;
      rate_fixed_q <= head_rd.settings.fixed;
      rate_max_q   <= head_rd.settings.max_rate;
    end
    if (valid_q[1] && (ctl_q[1].kind == PASS_TICK) && (ctl_q[1].sub == '0)) begin
      tick_sum_q <= sum_up_s1;
    end
  end

  // Merge a configuration write with the stored fields
  assign stored_word_s1 = (access_kind_q == ACCESS_WRITE_MAX) ?
      32'(head_rd.settings.max_rate) : config_word(head_rd.settings.paths, head_rd.settings.fixed, head_rd.settings.mss);

  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign strobe_mask_s1[8*b+:8] = {8{access_wstrb_q[b]}};
  end

  assign merged_s1 = (access_wdata_q & strobe_mask_s1) | (stored_word_s1 & ~strobe_mask_s1);

  always_comb begin
    merged_config_s1 = head_rd.settings;
    if (access_kind_q == ACCESS_WRITE_CONFIG) begin
      merged_config_s1.paths = merged_s1[CONFIG_PATHS_LSB+:PATHS_W];
      merged_config_s1.fixed = merged_s1[CONFIG_FIXED_BIT];
      merged_config_s1.mss   = merged_s1[CONFIG_MSS_LSB+:MSS_W];
    end else if (access_kind_q == ACCESS_WRITE_MAX) begin
      merged_config_s1.max_rate = merged_s1[RATE_W-1:0];
    end
  end

  // S2: sequence row, the doorbell and the access checks
  assign seq_rd = seq_row_t'(seq_rdata);
  assign unsent_sum_s2 = {1'b0, seq_rd.unsent} + {1'b0, bytes_s2_q};
  assign overflow_s2 = unsent_sum_s2[UNSENT_W];
  assign applied_s2 = (ctl_q[2].kind == PASS_DOORBELL) && !overflow_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_s3_q <= 1'b0;
    end else begin
      overflow_s3_q <= valid_q[2] && (ctl_q[2].kind == PASS_DOORBELL) && overflow_s2;
    end
  end

  assign pipe_regs_overflow_drop = overflow_s3_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      unsent_s3_q   <= applied_s2 ? unsent_sum_s2[UNSENT_W-1:0] : seq_rd.unsent;
      sequence_s3_q <= seq_rd.byte_sequence;
      applied_s3_q  <= applied_s2;
    end
  end

  // A flow's maximum must cover the minimum rate on each path
  always_comb begin
    case (access_config_q.paths)
      3'd1:    rate_floor_s2 = (RATE_W + 2)'(regs_params.rate_min);
      3'd2:    rate_floor_s2 = (RATE_W + 2)'(regs_params.rate_min) << 1;
      3'd3:    rate_floor_s2 = ((RATE_W + 2)'(regs_params.rate_min) << 1) +
                               (RATE_W + 2)'(regs_params.rate_min);
      default: rate_floor_s2 = (RATE_W + 2)'(regs_params.rate_min) << 2;
    endcase
  end

  assign config_bad_s2 = (access_config_q.paths == '0) || (access_config_q.paths > PATHS_W'(PATHS)) ||
      (access_config_q.mss < MSS_W'(MSS_MIN)) || (access_config_q.mss > MSS_W'(MSS_MAX)) ||
      ((RATE_W + 2)'(access_config_q.max_rate) < rate_floor_s2);

  always_ff @(posedge clk) begin
    if (valid_q[1] && ((ctl_q[1].kind == PASS_ACCESS) ||
                       ((ctl_q[1].kind == PASS_ENABLE) && (ctl_q[1].sub == '0)))) begin
      access_config_q <= merged_config_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_error_q <= 1'b0;
    end else if (valid_q[2] && ((ctl_q[2].kind == PASS_ACCESS) ||
                                ((ctl_q[2].kind == PASS_ENABLE) && (ctl_q[2].sub == '0)))) begin
      case (access_kind_q)
        ACCESS_WRITE_CONFIG, ACCESS_WRITE_MAX: begin
          access_error_q <= access_enabled_q || access_busy_q || config_bad_s2;
        end
        ACCESS_ENABLE: begin
          access_error_q <= access_busy_q || config_bad_s2;
        end
        default: begin
          access_error_q <= 1'b0;
        end
      endcase
    end
  end

  // Build the read data as the fields arrive
  always_ff @(posedge clk) begin
    if (valid_q[1] && ((ctl_q[1].kind == PASS_ACCESS) || (ctl_q[1].kind == PASS_ENABLE))) begin
      access_rdata_q <= '0;
      case (access_kind_q)
        ACCESS_READ_CONFIG: access_rdata_q <= config_word(head_rd.settings.paths, head_rd.settings.fixed, head_rd.settings.mss);
        ACCESS_READ_MAX:    access_rdata_q <= 32'(head_rd.settings.max_rate);
        ACCESS_READ_STATUS: begin
          access_rdata_q[STATUS_ENABLED_BIT] <= access_enabled_q;
          access_rdata_q[STATUS_BUSY_BIT] <= access_busy_q;
          access_rdata_q[STATUS_PATHS_UP_LSB+:PATHS] <= up_s1;
        end
        ACCESS_READ_STATE: begin
          if (access_state_q == STATE_RATE_CURRENT) begin
            access_rdata_q <= 32'(rate_s1[access_path_q]);
          end
        end
        default: begin
        end
      endcase
    end else if (valid_q[2] && (ctl_q[2].kind == PASS_ACCESS) &&
                 (access_kind_q == ACCESS_READ_STATE)) begin
      if (access_state_q == STATE_UNSENT) begin
        access_rdata_q <= seq_rd.unsent;
      end else if (access_state_q == STATE_SEQUENCE) begin
        access_rdata_q <= seq_rd.byte_sequence;
      end
    end else if (valid_q[4] && (ctl_q[4].kind == PASS_ACCESS) &&
                 (access_kind_q == ACCESS_READ_STATE)) begin
      case (access_state_q)
        STATE_RATE_TARGET: access_rdata_q <= 32'(path_rd[access_path_q].rate_target);
        STATE_ALPHA:       access_rdata_q <= 32'(path_rd[access_path_q].alpha);
        STATE_TOKENS:      access_rdata_q <= 32'($signed(refilled_s4[access_path_q]));
        STATE_BYTES:       access_rdata_q <= 32'(path_rd[access_path_q].bytes);
        STATE_PATH: begin
          access_rdata_q <= '0;
          access_rdata_q[STATE_PATH_UP_BIT] <= up_s4[access_path_q];
          access_rdata_q[STATE_PATH_HOLD_LSB+:HOLD_W] <= path_rd[access_path_q].hold;
          access_rdata_q[STATE_PATH_I_LSB+:STEP_W] <= path_rd[access_path_q].step_i;
          access_rdata_q[STATE_PATH_J_LSB+:STEP_W] <= path_rd[access_path_q].step_j;
        end
        default: begin
        end
      endcase
    end
  end

  // S3: grant length
  assign length_s3 = ((unsent_s3_q[UNSENT_W-1:MSS_W] == '0) && (unsent_s3_q[MSS_W-1:0] < mss_s3_q)) ?
      unsent_s3_q[MSS_W-1:0] : mss_s3_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      unsent_s4_q   <= unsent_s3_q;
      sequence_s4_q <= sequence_s3_q;
      applied_s4_q  <= applied_s3_q;
      length_s4_q   <= length_s3;
    end
  end

  // S1 to S4: refill and decide
  frb_cc_refill u_refill (
      .clk            (clk),
      .enable_s1      (valid_q[1]),
      .enable_s2      (valid_q[2]),
      .enable_s3      (valid_q[3]),
      .now_s1         (now_s1),
      .up_s1          (up_s1),
      .rate_s1        (rate_s1),
      .tokens_s1      (tokens_s1),
      .stamp_s1       (stamp_s1),
      .burst          (regs_params.burst),
      .take_s4        (grant_s4),
      .length_s4      (length_s4_q),
      .up_s4          (up_s4),
      .refilled_s4    (refilled_s4),
      .capped_s4      (capped_s4),
      .eligible_s4    (eligible_s4),
      .any_eligible_s4(any_eligible_s4),
      .best_s4        (best_s4),
      .tokens_new_s4  (tokens_new_s4)
  );

  // S4: decide the grant; the enabled check sits three cycles after the stamp
  assign path_rd = path_row_t'(path_rdata);
  assign decides_s4 = (ctl_q[4].kind == PASS_ATTEMPT) || (ctl_q[4].kind == PASS_DOORBELL) ||
      (ctl_q[4].kind == PASS_REFRESH);
  assign grant_s4 = valid_q[4] && decides_s4 && ctl_q[4].reserved &&
      sched_enabled[ctl_q[4].flow] && (length_s4_q != '0) && any_eligible_s4;

  // Send a tick's or an enable's path to the rate datapath
  assign lane_state_s4 = path_rd[lane_s4_q];
  assign pipe_rate_valid = valid_q[ENTRY_STAGE] && ((ctl_q[ENTRY_STAGE].kind == PASS_TICK) ||
      ((ctl_q[ENTRY_STAGE].kind == PASS_ENABLE) && !access_error_q));

  always_comb begin
    pipe_rate_entry = '{
        op: (ctl_q[ENTRY_STAGE].kind == PASS_ENABLE) ? RATE_OP_ENABLE : RATE_OP_TICK,
        first: ctl_q[ENTRY_STAGE].sub == '0,
        path: lane_s4_q,
        in_use: (ctl_q[ENTRY_STAGE].kind == PASS_TICK) || (PATHS_W'(lane_s4_q) < rate_paths_q),
        fixed: rate_fixed_q,
        paths: rate_paths_q,
        max_rate: rate_max_q,
        kind: kind_e'(tick_kinds_q[lane_s4_q]),
        rate: '{
            up: lane_up_s4_q,
            hold: lane_state_s4.hold,
            rate_current: lane_rate_s4_q,
            rate_target: lane_state_s4.rate_target,
            alpha: lane_state_s4.alpha,
            step_i: lane_state_s4.step_i,
            step_j: lane_state_s4.step_j,
            recip: lane_state_s4.recip,
            recip_exp: lane_state_s4.recip_exp
        },
        tokens: refilled_s4[lane_s4_q],
        bytes: lane_state_s4.bytes,
        sum_up: tick_sum_q
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_s5_q <= 1'b0;
    end else if (valid_q[4]) begin
      grant_s5_q <= grant_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      best_s5_q     <= best_s4;
      length_s5_q   <= length_s4_q;
      unsent_s5_q   <= unsent_s4_q;
      sequence_s5_q <= sequence_s4_q;
      applied_s5_q  <= applied_s4_q;
      bytes_s5_q    <= path_rd[best_s4].bytes;
      up_s5_q       <= up_s4;
      tokens_s5_q   <= tokens_new_s4;
      for (int p = 0; p < PATHS; p++) begin
        recip_s5_q[p]     <= path_rd[p].recip;
        recip_exp_s5_q[p] <= path_rd[p].recip_exp;
      end
    end
  end

  // S5: push the grant and write the sequence row
  assign pipe_grant_valid = valid_q[5] && grant_s5_q;
  assign pipe_grant_release = valid_q[5] && ctl_q[5].reserved && !grant_s5_q;
  assign pipe_grant_entry = '{
          length: length_s5_q,
          byte_sequence: sequence_s5_q,
          time_stamp: tick_time - PUSH_AGE,
          flow: ctl_q[5].flow,
          path: best_s5_q
      };

  assign unsent_left_s5 = grant_s5_q ? unsent_s5_q - UNSENT_W'(length_s5_q) : unsent_s5_q;
  assign seq_write_s5 = valid_q[5] && (grant_s5_q || applied_s5_q ||
      ((ctl_q[5].kind == PASS_ENABLE) && (ctl_q[5].sub == '0) && !access_error_q));
  assign seq_waddr = ctl_q[5].flow;

  always_comb begin
    seq_wdata = '{unsent: unsent_left_s5, byte_sequence: sequence_s5_q + SEQ_W'(length_s5_q)};
    if (!grant_s5_q) begin
      seq_wdata.byte_sequence = sequence_s5_q;
    end
    if (ctl_q[5].kind == PASS_ENABLE) begin
      seq_wdata = '0;
    end
    if (!init_done) begin
      seq_wdata = '0;
    end
  end

  assign seq_we = seq_write_s5 || !init_done;

  // Count the granted bytes on the path, saturating
  assign bytes_sum_s5 = {1'b0, bytes_s5_q} + (BYTES_W + 1)'(length_s5_q);
  assign bytes_new_s5 = bytes_sum_s5[BYTES_W] ? BYTES_MAX : bytes_sum_s5[BYTES_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_s6_q <= 1'b0;
      grant_s7_q <= 1'b0;
    end else begin
      if (valid_q[5]) begin
        grant_s6_q <= grant_s5_q;
      end
      if (valid_q[6]) begin
        grant_s7_q <= grant_s6_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      best_s6_q           <= best_s5_q;
      tokens_s6_q         <= tokens_s5_q[best_s5_q];
      bytes_s6_q          <= bytes_new_s5;
      unsent_nonzero_s6_q <= unsent_left_s5 != '0;
    end
    if (valid_q[6]) begin
      best_s7_q           <= best_s6_q;
      tokens_s7_q         <= tokens_s6_q;
      bytes_s7_q          <= bytes_s6_q;
      unsent_nonzero_s7_q <= unsent_nonzero_s6_q;
    end
  end

  // S5 to S7: eligibility wait from the new tokens
  frb_cc_wait #(
      .OFFSET(WAIT_OFFSET)
  ) u_wait (
      .clk         (clk),
      .enable_s5   (valid_q[5]),
      .enable_s6   (valid_q[6]),
      .up_s5       (up_s5_q),
      .tokens_s5   (tokens_s5_q),
      .recip_s5    (recip_s5_q),
      .recip_exp_s5(recip_exp_s5_q),
      .any_up_s7   (any_up_s7),
      .wait_s7     (wait_s7)
  );

  // S7: write back, update the scheduler and answer the registers
  assign write_time_s7 = tick_time[STAMP_W-1:0] - STAMP_W'(WRITE_STAGE - STAMP_STAGE);
  assign rate_write_s7 = valid_q[WRITE_STAGE] && rate_pipe_valid &&
      ((ctl_q[WRITE_STAGE].kind == PASS_TICK) ||
      ((ctl_q[WRITE_STAGE].kind == PASS_ENABLE) && !access_error_q));
  assign enable_done_s7 = valid_q[WRITE_STAGE] && (ctl_q[WRITE_STAGE].kind == PASS_ENABLE) &&
      (ctl_q[WRITE_STAGE].sub == PATH_W'(PATHS - 1));

  always_comb begin
    head_we    = 1'b0;
    head_waddr = ctl_q[WRITE_STAGE].flow;
    head_wdata = '0;
    head_wmask = '0;
    if (!init_done) begin
      head_we                    = 1'b1;
      head_waddr                 = init_row_q[FLOW_W-1:0];
      head_wdata.settings.paths    = CONFIG_PATHS_RESET;
      head_wdata.settings.fixed    = 1'b0;
      head_wdata.settings.mss      = CONFIG_MSS_RESET;
      head_wdata.settings.max_rate = MAX_RATE_RESET;
      head_wmask                 = '1;
    end else if (valid_q[WRITE_STAGE] && grant_s7_q) begin
      head_we                                = 1'b1;
      head_wdata.path[best_s7_q].tokens      = tokens_s7_q;
      head_wdata.path[best_s7_q].stamp       = write_time_s7;
      head_wmask.path[best_s7_q].tokens      = '1;
      head_wmask.path[best_s7_q].stamp       = '1;
    end else if (rate_write_s7) begin
      head_we                                          = 1'b1;
      head_wdata.path[rate_pipe_result.path].up        = rate_pipe_result.rate.up;
      head_wdata.path[rate_pipe_result.path].rate_current = rate_pipe_result.rate.rate_current;
      head_wdata.path[rate_pipe_result.path].tokens    = rate_pipe_result.tokens;
      // An enable's stamp is its completing cycle, the last sub-pass's write
      head_wdata.path[rate_pipe_result.path].stamp =
          (ctl_q[WRITE_STAGE].kind == PASS_TICK) ? tick_stamp_q :
          tick_time[STAMP_W-1:0] + STAMP_W'(PATHS - 1) - STAMP_W'(ctl_q[WRITE_STAGE].sub);
      head_wmask.path[rate_pipe_result.path]           = '1;
    end else if (valid_q[WRITE_STAGE] && (ctl_q[WRITE_STAGE].kind == PASS_ACCESS) &&
                 ((access_kind_q == ACCESS_WRITE_CONFIG) || (access_kind_q == ACCESS_WRITE_MAX)) &&
                 !access_error_q) begin
      head_we           = 1'b1;
      head_wdata.settings = access_config_q;
      head_wmask.settings = '1;
    end
  end

  always_comb begin
    path_we    = 1'b0;
    path_waddr = ctl_q[WRITE_STAGE].flow;
    path_wdata = '0;
    path_wmask = '0;
    if (!init_done) begin
      path_we    = 1'b1;
      path_waddr = init_row_q[FLOW_W-1:0];
      path_wmask = '1;
    end else if (valid_q[WRITE_STAGE] && grant_s7_q) begin
      path_we                       = 1'b1;
      path_wdata[best_s7_q].bytes   = bytes_s7_q;
      path_wmask[best_s7_q].bytes   = '1;
    end else if (rate_write_s7) begin
      path_we = 1'b1;
      path_wdata[rate_pipe_result.path] = '{
          hold: rate_pipe_result.rate.hold,
          rate_target: rate_pipe_result.rate.rate_target,
          alpha: rate_pipe_result.rate.alpha,
          step_i: rate_pipe_result.rate.step_i,
          step_j: rate_pipe_result.rate.step_j,
          recip: rate_pipe_result.rate.recip,
          recip_exp: rate_pipe_result.rate.recip_exp,
          bytes: rate_pipe_result.bytes
      };
      path_wmask[rate_pipe_result.path] = '1;
    end
  end

  // Update the scheduler after every pass that can change readiness
  always_comb begin
    pipe_sched_update_valid = 1'b0;
    pipe_sched_update = '{
        flow: ctl_q[WRITE_STAGE].flow,
        unsent_nonzero: unsent_nonzero_s7_q,
        any_up: any_up_s7,
        wait_cycles: wait_s7
    };
    if (valid_q[WRITE_STAGE] && ((ctl_q[WRITE_STAGE].kind == PASS_ATTEMPT) ||
                                 (ctl_q[WRITE_STAGE].kind == PASS_DOORBELL) ||
                                 (ctl_q[WRITE_STAGE].kind == PASS_REFRESH))) begin
      pipe_sched_update_valid = 1'b1;
    end else if (enable_done_s7 && !access_error_q) begin
      pipe_sched_update_valid = 1'b1;
      pipe_sched_update = '{
          flow: ctl_q[WRITE_STAGE].flow,
          unsent_nonzero: 1'b0,
          any_up: 1'b1,
          wait_cycles: '0
      };
    end
  end

  assign pipe_sched_enable_valid = enable_done_s7 && !access_error_q;
  assign pipe_sched_enable_flow = ctl_q[WRITE_STAGE].flow;
  assign pipe_feedback_clear_valid = enable_done_s7 && !access_error_q;
  assign pipe_feedback_clear_flow = ctl_q[WRITE_STAGE].flow;

  assign pipe_feedback_paths_valid = valid_q[WRITE_STAGE] &&
      (ctl_q[WRITE_STAGE].kind == PASS_ACCESS) && (access_kind_q == ACCESS_WRITE_CONFIG) &&
      !access_error_q;
  assign pipe_feedback_paths_flow = ctl_q[WRITE_STAGE].flow;
  assign pipe_feedback_paths_value = access_config_q.paths;

  // Answer the access
  assign pipe_regs_response_valid = (valid_q[WRITE_STAGE] &&
      (ctl_q[WRITE_STAGE].kind == PASS_ACCESS)) || enable_done_s7;
  assign pipe_regs_response = '{rdata: access_rdata_q, error: access_error_q};

  // Release the flow when its pass or operation ends
  assign ends_s7 = valid_q[WRITE_STAGE] && ((ctl_q[WRITE_STAGE].kind == PASS_ATTEMPT) ||
      (ctl_q[WRITE_STAGE].kind == PASS_DOORBELL) || (ctl_q[WRITE_STAGE].kind == PASS_REFRESH) ||
      (ctl_q[WRITE_STAGE].kind == PASS_ACCESS)) || enable_done_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else begin
      if (ends_s7) begin
        active_q[ctl_q[WRITE_STAGE].flow] <= 1'b0;
      end
      if (take_s0) begin
        active_q[ctl_s0.flow] <= 1'b1;
      end
    end
  end

  assign pipe_sched_active = active_q;

  // Hold parameter writes from the tick's cycle until its refresh pass
  assign pipe_regs_tick_active = tick_take || (op_state_q == OP_TICK);

  // Flow state RAMs
  assign head_re = take_s0;
  assign seq_re = valid_q[1];
  assign path_re = valid_q[3];

  frb_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(HEAD_W)
  ) u_head_ram (
      .clk  (clk),
      .re   (head_re),
      .raddr(ctl_s0.flow),
      .rdata(head_rdata),
      .we   (head_we),
      .waddr(head_waddr),
      .wdata(head_wdata),
      .wmask(head_wmask)
  );

  frb_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(SEQ_W_ROW)
  ) u_seq_ram (
      .clk  (clk),
      .re   (seq_re),
      .raddr(ctl_q[1].flow),
      .rdata(seq_rdata),
      .we   (seq_we),
      .waddr(init_done ? seq_waddr : init_row_q[FLOW_W-1:0]),
      .wdata(seq_wdata),
      .wmask('1)
  );

  frb_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(PATH_ROW_W)
  ) u_path_ram (
      .clk  (clk),
      .re   (path_re),
      .raddr(ctl_q[3].flow),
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

  // The datapath answers exactly when the writing stage expects it
  if (ENTRY_STAGE + RATE_LATENCY != WRITE_STAGE) begin : g_latency_check
    $error("frb_cc_pipe expects the rate datapath's result in its writing stage");
  end

endmodule
