// Event pipeline checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_cc_pipe_chk
  import frb_cc_pkg::*;
  import frb_cc_pipe_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                take_s0,
    input logic                                tick_take,
    input logic                                age_take,
    input logic                                age_due,
    input logic                                init_done,
    input logic                                take_age,
    input logic                                own_slot,
    input logic         [FLOW_W-1:0]           take_flow,
    input logic         [FLOWS-1:0]            take_flows,
    input logic         [STAGES:1]             valid_q,
    input logic         [STAGES:1][FLOW_W-1:0] stage_flow,
    input logic         [FLOWS-1:0]            active_q,
    input logic                                tick_lock_valid,
    input logic         [FLOW_W-1:0]           tick_lock_flow,
    input logic                                tick_pipe_valid,
    input logic         [FLOW_W-1:0]           tick_pipe_flow,
    input logic                                take_tick,
    input logic                                take_doorbell,
    input pass_e                               take_kind,
    input logic         [FLOWS-1:0]            sched_enabled,
    input logic                                pipe_regs_tick_active,
    input logic                                doorbell_pipe_valid,
    input logic                                pipe_doorbell_ready,
    input doorbell_t                           doorbell_pipe_entry,
    input logic                                sched_pipe_attempt_valid,
    input logic                                pipe_sched_attempt_ready,
    input logic         [FLOW_W-1:0]           sched_pipe_attempt_flow,
    input logic                                regs_pipe_access_valid,
    input logic                                pipe_regs_access_ready,
    input access_t                             regs_pipe_access,
    input logic                                pipe_regs_response_valid,
    input logic                                grant_pipe_credit,
    input logic                                pipe_grant_reserve,
    input logic                                pipe_grant_valid,
    input logic                                pipe_grant_release,
    input logic                                pipe_sched_update_valid,
    input logic         [FLOW_W-1:0]           update_flow,
    input logic                                update_any_up,
    input logic                                pipe_rate_valid,
    input logic         [STAGES:1]             stage_rate,
    input logic         [STAGES:1]             stage_owned,
    input logic                                rate_pipe_valid,
    input logic         [DB_DROPS_W-1:0]       pipe_regs_overflow_drops,
    input logic         [PATHS_W-1:0]          paths_s1,
    input logic         [MSS_W-1:0]            mss_s1,
    input logic                                grant_s3,
    input logic                                doorbell_s3,
    input logic                                refresh_doorbell_s3,
    input logic         [PATHS-1:0]            eligible_s3,
    input logic         [PATHS-1:0]            capped_s3,
    input logic         [PATHS-1:0][TOKEN_W-1:0] refilled_s3,
    input logic         [PATHS-1:0][TOKEN_W-1:0] tokens_new_s3,
    input logic         [PATH_W-1:0]           best_s3,
    input logic                                doorbell_s1,
    input logic         [UNSENT_W-1:0]         unsent_s1,
    input logic         [UNSENT_W-1:0]         bytes_s1,
    input logic [DB_QUEUE_DEPTH-1:1][UNSENT_W-1:0] run_bytes_s1,
    input logic                                valid_s2,
    input logic         [UNSENT_W-1:0]         unsent_s2,
    input logic                                settled_s3
);

  localparam int OUTSTANDING_W = $clog2(STAGES + 2);
  localparam longint UNSENT_MAX = (longint'(1) << UNSENT_W) - 1;

  logic [  PATHS_W-1:0] paths_s2_q;
  logic [  PATHS_W-1:0] paths_s3_q;
  logic [    MSS_W-1:0] mss_s2_q;
  logic [    MSS_W-1:0] mss_s3_q;
  logic [OUTSTANDING_W-1:0] reserved_q;
  logic [DB_DROPS_W-1:0] drops_expect;
  logic [UNSENT_W-1:0] unsent_expect;
  logic                 access_open_q;
  logic [   STAGES:1]   flow_in_stage;
  logic                 best_is_best;

  // Follow the flow's configuration to the decision
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      paths_s2_q <= paths_s1;
      mss_s2_q   <= mss_s1;
    end
    if (valid_q[2]) begin
      paths_s3_q <= paths_s2_q;
      mss_s3_q   <= mss_s2_q;
    end
  end

  // Count credits reserved and not yet used
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + OUTSTANDING_W'(pipe_grant_reserve) -
          OUTSTANDING_W'(pipe_grant_valid || pipe_grant_release);
    end
  end

  // Track the one open register access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_open_q <= 1'b0;
    end else if (regs_pipe_access_valid && pipe_regs_access_ready) begin
      access_open_q <= 1'b1;
    end else if (pipe_regs_response_valid) begin
      access_open_q <= 1'b0;
    end
  end

  // Interlock: a new event finds its flow in no stage
  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    assign flow_in_stage[s] = valid_q[s] && (stage_flow[s] == take_flow);
  end

  a_interlock_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_s0 && !(own_slot && !tick_take) |-> (flow_in_stage == '0));

  // A slot owned by a tick or enable meets only that operation's own passes
  a_own_slot_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_s0 && own_slot && !tick_take |-> ((flow_in_stage & ~stage_owned) == '0));

  a_interlock_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_s0 && !(own_slot && !tick_take) |-> !active_q[take_flow]);

  a_interlock_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_s0 && !own_slot && !tick_take && !age_take |->
      !(tick_lock_valid && (tick_lock_flow == take_flow)));

  a_take_flows :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_flows == (take_s0 ? (FLOWS'(1) << take_flow) : '0));

  a_active_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) take_s0 |=> active_q[$past(take_flow)]);

  // Ticks are never delayed and never meet a slot owned by an operation
  a_tick_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick_pipe_valid && sched_enabled[tick_pipe_flow] |->
      take_s0 && take_tick && (take_flow == tick_pipe_flow) && !own_slot);

  a_age_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick_pipe_valid && age_due && init_done && !sched_enabled[tick_pipe_flow] &&
      !active_q[tick_pipe_flow] |->
      take_s0 && take_age && (take_flow == tick_pipe_flow) && !own_slot);

  a_tick_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick_pipe_valid && sched_enabled[tick_pipe_flow] |-> pipe_regs_tick_active);

  // Handshakes into the pipeline hold until taken
  a_doorbell_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      doorbell_pipe_valid && !pipe_doorbell_ready |=>
      doorbell_pipe_valid && $stable(doorbell_pipe_entry));

  a_access_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_pipe_access_valid && !pipe_regs_access_ready |=>
      regs_pipe_access_valid && $stable(regs_pipe_access));

  // Every doorbell popped is applied by the pass taken with it, of its own
  // flow, which is its own pass or its tick's refresh pass
  a_doorbell_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (doorbell_pipe_valid && pipe_doorbell_ready) == (take_s0 && take_doorbell));

  a_doorbell_pass_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_s0 && take_doorbell |->
      (take_flow == doorbell_pipe_entry.flow) && (take_kind inside {PASS_DOORBELL, PASS_REFRESH}));

  a_attempt_ready_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_pipe_attempt_valid && pipe_sched_attempt_ready |->
      !active_q[sched_pipe_attempt_flow] &&
      !(tick_lock_valid && (tick_lock_flow == sched_pipe_attempt_flow)));

  // One response for each access
  a_response_open :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_regs_response_valid |-> access_open_q);

  a_access_one :
  assert property (@(posedge clk) disable iff (!rst_n) access_open_q |-> !pipe_regs_access_ready);

  // Credits
  a_reserve_credit :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_grant_reserve |-> grant_pipe_credit);

  a_push_or_release :
  assert property (@(posedge clk) disable iff (!rst_n) !(pipe_grant_valid && pipe_grant_release));

  a_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_grant_valid || pipe_grant_release |-> reserved_q != '0);

  // Updates come while the flow is still held
  a_update_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_sched_update_valid |-> active_q[update_flow]);

  // The rate datapath sees only ticks and enables, and answers on time
  a_rate_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_rate_valid |-> valid_q[ENTRY_STAGE] && stage_rate[ENTRY_STAGE]);

  a_rate_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_rate_valid |-> ##RATE_LATENCY rate_pipe_valid);

  a_rate_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      rate_pipe_valid |-> valid_q[WRITE_STAGE] && stage_rate[WRITE_STAGE]);

  // Grant legality: an eligible path with the most tokens, ties to the lowest
  always_comb begin
    best_is_best = eligible_s3[best_s3];
    for (int p = 0; p < PATHS; p++) begin
      if (eligible_s3[p] && ($signed(refilled_s3[p]) > $signed(refilled_s3[best_s3]))) begin
        best_is_best = 1'b0;
      end
      if (eligible_s3[p] && (refilled_s3[p] == refilled_s3[best_s3]) && (PATH_W'(p) < best_s3))
      begin
        best_is_best = 1'b0;
      end
    end
  end

  a_grant_legal :
  assert property (@(posedge clk) disable iff (!rst_n) grant_s3 |-> best_is_best);

  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_s3 |-> !refilled_s3[best_s3][TOKEN_W-1] && (paths_s3_q > PATHS_W'(best_s3)));

  // Cover points
  c_grant_paths_1 :
  cover property (@(posedge clk) disable iff (!rst_n) grant_s3 && (paths_s3_q == PATHS_W'(1)));

  c_grant_paths_4 :
  cover property (@(posedge clk) disable iff (!rst_n) grant_s3 && (paths_s3_q == PATHS_W'(4)));

  c_grant_mss_64 :
  cover property (@(posedge clk) disable iff (!rst_n) grant_s3 && (mss_s3_q == MSS_W'(MSS_MIN)));

  c_grant_mss_9216 :
  cover property (@(posedge clk) disable iff (!rst_n) grant_s3 && (mss_s3_q == MSS_W'(MSS_MAX)));

  c_tokens_at_cap :
  cover property (@(posedge clk) disable iff (!rst_n) valid_q[3] && (capped_s3 != '0));

  c_tokens_negative :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant_s3 && tokens_new_s3[best_s3][TOKEN_W-1]);

  c_no_path_up :
  cover property (@(posedge clk) disable iff (!rst_n)
      pipe_sched_update_valid && !update_any_up);

  c_doorbell_grant :
  cover property (@(posedge clk) disable iff (!rst_n) grant_s3 && doorbell_s3);

  c_refresh_doorbell_grant :
  cover property (@(posedge clk) disable iff (!rst_n) grant_s3 && refresh_doorbell_s3);

  // Doorbells of a pass applied one by one in arrival order, each checked
  // against the unsent bytes left by those before it
  always_comb begin
    longint unsent;
    longint bytes;
    unsent = longint'(unsent_s1);
    drops_expect = '0;
    for (int k = 0; k < DB_QUEUE_DEPTH; k++) begin
      bytes = (k == 0) ? longint'(bytes_s1) : longint'(run_bytes_s1[k]);
      if (unsent + bytes > UNSENT_MAX) begin
        drops_expect = drops_expect + 1'b1;
      end else begin
        unsent = unsent + bytes;
      end
    end
    unsent_expect = UNSENT_W'(unsent);
  end

  a_apply_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_s1 |=> valid_s2 && (unsent_s2 == $past(unsent_expect)));

  a_drops_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_s1 |=> ##1 pipe_regs_overflow_drops == $past(drops_expect, 2));

  a_drops_only_doorbells :
  assert property (@(posedge clk) disable iff (!rst_n)
    !doorbell_s1 |=> ##1 pipe_regs_overflow_drops == '0);

  // Only a settled pass decides a grant
  a_grant_settled :
  assert property (@(posedge clk) disable iff (!rst_n) grant_s3 |-> settled_s3);

  c_run_drops_several :
  cover property (@(posedge clk) disable iff (!rst_n) drops_expect > DB_DROPS_W'(1) && doorbell_s1);

  c_run_applied_after_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
    doorbell_s1 && (longint'(unsent_s1) + longint'(bytes_s1) > UNSENT_MAX) &&
    (drops_expect < DB_DROPS_W'(DB_QUEUE_DEPTH)) && (run_bytes_s1 != '0) &&
    (unsent_expect != unsent_s1));

  c_overflow_drop :
  cover property (@(posedge clk) disable iff (!rst_n) pipe_regs_overflow_drops != '0);

endmodule

bind frb_cc_pipe frb_cc_pipe_chk u_pipe_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .take_s0                 (take_s0),
    .tick_take               (tick_take),
    .age_take                (age_take),
    .age_due                 (age_due),
    .init_done               (init_done),
    .take_age                (ctl_s0.kind == PASS_AGE),
    .own_slot                (own_slot),
    .take_flow               (ctl_s0.flow),
    .take_flows              (take_flows),
    .valid_q                 (valid_q),
    .stage_flow              ({ctl_q[6].flow, ctl_q[5].flow, ctl_q[4].flow, ctl_q[3].flow,
                               ctl_q[2].flow, ctl_q[1].flow}),
    .active_q                (active_q),
    .tick_lock_valid         (tick_lock_valid),
    .tick_lock_flow          (tick_lock_flow),
    .tick_pipe_valid         (tick_pipe_valid),
    .tick_pipe_flow          (tick_pipe_flow),
    .take_tick               (ctl_s0.kind == PASS_TICK),
    .take_doorbell           (ctl_s0.doorbell),
    .take_kind               (ctl_s0.kind),
    .sched_enabled           (sched_enabled),
    .pipe_regs_tick_active   (pipe_regs_tick_active),
    .doorbell_pipe_valid     (doorbell_pipe_valid),
    .pipe_doorbell_ready     (pipe_doorbell_ready),
    .doorbell_pipe_entry     (doorbell_pipe_entry),
    .sched_pipe_attempt_valid(sched_pipe_attempt_valid),
    .pipe_sched_attempt_ready(pipe_sched_attempt_ready),
    .sched_pipe_attempt_flow (sched_pipe_attempt_flow),
    .regs_pipe_access_valid  (regs_pipe_access_valid),
    .pipe_regs_access_ready  (pipe_regs_access_ready),
    .regs_pipe_access        (regs_pipe_access),
    .pipe_regs_response_valid(pipe_regs_response_valid),
    .grant_pipe_credit       (grant_pipe_credit),
    .pipe_grant_reserve      (pipe_grant_reserve),
    .pipe_grant_valid        (pipe_grant_valid),
    .pipe_grant_release      (pipe_grant_release),
    .pipe_sched_update_valid (pipe_sched_update_valid),
    .update_flow             (pipe_sched_update.flow),
    .update_any_up           (pipe_sched_update.any_up),
    .pipe_rate_valid         (pipe_rate_valid),
    .stage_rate              ({ctl_q[6].kind inside {PASS_TICK, PASS_ENABLE},
                               ctl_q[5].kind inside {PASS_TICK, PASS_ENABLE},
                               ctl_q[4].kind inside {PASS_TICK, PASS_ENABLE},
                               ctl_q[3].kind inside {PASS_TICK, PASS_ENABLE},
                               ctl_q[2].kind inside {PASS_TICK, PASS_ENABLE},
                               ctl_q[1].kind inside {PASS_TICK, PASS_ENABLE}}),
    .stage_owned             ({ctl_q[6].kind inside {PASS_TICK, PASS_ENABLE, PASS_AGE},
                               ctl_q[5].kind inside {PASS_TICK, PASS_ENABLE, PASS_AGE},
                               ctl_q[4].kind inside {PASS_TICK, PASS_ENABLE, PASS_AGE},
                               ctl_q[3].kind inside {PASS_TICK, PASS_ENABLE, PASS_AGE},
                               ctl_q[2].kind inside {PASS_TICK, PASS_ENABLE, PASS_AGE},
                               ctl_q[1].kind inside {PASS_TICK, PASS_ENABLE, PASS_AGE}}),
    .rate_pipe_valid         (rate_pipe_valid),
    .pipe_regs_overflow_drops(pipe_regs_overflow_drops),
    .paths_s1                (head_rd.settings.paths),
    .mss_s1                  (head_rd.settings.mss),
    .grant_s3                (grant_s3),
    .doorbell_s3             (ctl_q[DECIDE_STAGE].kind == PASS_DOORBELL),
    .refresh_doorbell_s3     ((ctl_q[DECIDE_STAGE].kind == PASS_REFRESH) &&
                              ctl_q[DECIDE_STAGE].doorbell),
    .eligible_s3             (eligible_s3),
    .capped_s3               (capped_s3),
    .refilled_s3             (refilled_s3),
    .tokens_new_s3           (tokens_new_s3),
    .best_s3                 (best_s3),
    .doorbell_s1             (valid_q[1] && ctl_q[1].doorbell),
    .unsent_s1               (seq_rd.unsent),
    .bytes_s1                (bytes_s1_q),
    .run_bytes_s1            (run_s1_q),
    .valid_s2                (valid_q[2]),
    .unsent_s2               (unsent_s2),
    .settled_s3              (ctl_q[DECIDE_STAGE].settled)
);
