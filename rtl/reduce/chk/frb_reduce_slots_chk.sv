// Slot table checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_reduce_slots_chk
  import frb_reduce_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input job_cfg_t                 regs_slots_cfg          [JOBS],
    input logic                     ingress_slots_desc_valid,
    input logic                     ingress_slots_desc_ready,
    input desc_t                    ingress_slots_desc,
    input logic                     slots_accum_op_valid,
    input logic                     slots_accum_op_ready,
    input slot_op_t                 slots_accum_op,
    input logic                     regs_slots_clear_valid,
    input logic                     regs_slots_clear_ready,
    input clear_req_t               regs_slots_clear,
    input job_event_t               slots_regs_clear_done,
    input logic                     slots_regs_result,
    input logic                     slots_regs_resend,
    input logic                     slots_regs_duplicate,
    input logic                     desc_take_s0,
    input logic        [SLOT_W-1:0] desc_row_s0,
    input logic                     desc_valid_s1_q,
    input desc_t                    desc_s1_q,
    input logic        [SLOT_W-1:0] desc_row_s1_q,
    input logic                     bypass_hit_s1,
    input slot_state_t              state_s1,
    input slot_state_t              state_next_s1,
    input logic                     write_s1,
    input slot_op_t                 op_s1,
    input logic                     op_push_ready,
    input logic                     walk_take,
    input logic                     walk_active_q,
    input logic                     walk_write,
    input logic                     walk_last,
    input logic        [SLOT_W-1:0] walk_row_q,
    input logic                     ram_we,
    input logic        [SLOT_W-1:0] ram_waddr,
    input slot_state_t              ram_wdata
);

  localparam int RANGE_W = SLOT_W + 2;

  // Walk range and own copy of the table
  logic        [RANGE_W-1:0] walk_base_q;
  logic        [RANGE_W-1:0] walk_end_q;
  logic        [  JOB_W-1:0] walk_job_q;
  slot_state_t               shadow_q       [SLOTS];
  logic        [  SLOTS-1:0] shadow_known_q;

  // Parts taken per slot version since its last RESULT or CLEAR, while one job owns it
  logic        [  SLOTS-1:0] owned_q;
  logic        [  JOB_W-1:0] owner_q        [SLOTS];
  logic        [   RANK_W:0] parts_q        [SLOTS] [2];

  logic        [  JOB_W-1:0] job_s1;
  logic                      version_s1;
  logic        [ RANK_W-1:0] rank_s1;
  logic        [   RANK_W:0] workers_s1;
  logic                      owned_s1;
  logic                      take_s1;
  logic                      s0_in_walk;
  logic                      s1_in_walk;
  logic        [RANGE_W-1:0] clear_end;
  logic        [   SLOT_W:0] desc_count;
  logic        [   RANK_W:0] desc_workers;

  assign job_s1 = desc_s1_q.hdr.job;
  assign version_s1 = desc_s1_q.hdr.version;
  assign rank_s1 = desc_s1_q.hdr.rank;
  assign workers_s1 = regs_slots_cfg[job_s1].workers;
  assign owned_s1 = owned_q[desc_row_s1_q] && (owner_q[desc_row_s1_q] == job_s1);
  assign take_s1 = desc_valid_s1_q && (op_s1.act inside {ACT_STORE, ACT_ADD});
  assign s0_in_walk = (RANGE_W'(desc_row_s0) >= walk_base_q) && (RANGE_W'(desc_row_s0) < walk_end_q);
  assign s1_in_walk = (RANGE_W'(desc_row_s1_q) >= walk_base_q) &&
      (RANGE_W'(desc_row_s1_q) < walk_end_q);
  assign clear_end = RANGE_W'(regs_slots_clear.base) + RANGE_W'(regs_slots_clear.count);
  assign desc_count = regs_slots_cfg[ingress_slots_desc.hdr.job].count;
  assign desc_workers = regs_slots_cfg[ingress_slots_desc.hdr.job].workers;

  // Track the walk and the table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_base_q    <= '0;
      walk_end_q     <= '0;
      walk_job_q     <= '0;
      shadow_known_q <= '0;
      owned_q        <= '0;
    end else begin
      if (walk_take) begin
        walk_base_q <= RANGE_W'(regs_slots_clear.base);
        walk_end_q  <= clear_end;
        walk_job_q  <= regs_slots_clear.job;
      end
      if (ram_we) begin
        shadow_q[ram_waddr]       <= ram_wdata;
        shadow_known_q[ram_waddr] <= 1'b1;
      end
      if (walk_write) begin
        owned_q[walk_row_q]    <= 1'b1;
        owner_q[walk_row_q]    <= walk_job_q;
        parts_q[walk_row_q][0] <= '0;
        parts_q[walk_row_q][1] <= '0;
      end else if (desc_valid_s1_q && !owned_s1) begin
        owned_q[desc_row_s1_q] <= 1'b0;
      end else if (take_s1 && owned_s1) begin
        parts_q[desc_row_s1_q][version_s1] <= op_s1.result ? '0 :
            parts_q[desc_row_s1_q][version_s1] + 1'b1;
      end
    end
  end

  // Descriptor stream from the ingress
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_slots_desc_valid && !ingress_slots_desc_ready |=>
      ingress_slots_desc_valid && $stable(
      ingress_slots_desc
  ));

  a_desc_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_take_s0 |-> ((SLOT_W + 1)'(ingress_slots_desc.hdr.slot) < desc_count) &&
      ((RANK_W + 1)'(ingress_slots_desc.hdr.rank) < desc_workers));

  // Op stream to the accumulator
  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    slots_accum_op_valid && !slots_accum_op_ready |=>
      slots_accum_op_valid && $stable(
      slots_accum_op
  ));

  a_s1_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid_s1_q |-> op_push_ready);

  a_op_matches_cfg :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_valid_s1_q |-> (op_s1.beats == regs_slots_cfg[job_s1].beats) &&
      (op_s1.op == regs_slots_cfg[job_s1].op) && (op_s1.lane == regs_slots_cfg[job_s1].lane) &&
      (op_s1.hdr == desc_s1_q.hdr) && (op_s1.buf_addr == desc_s1_q.buf_addr) && (op_s1.slot_index ==
      regs_slots_cfg[job_s1].base + desc_s1_q.hdr.slot));

  a_result_only_on_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_valid_s1_q && op_s1.result |-> write_s1);

  // Clear stream and walker
  a_clear_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_slots_clear_valid && !regs_slots_clear_ready |=> regs_slots_clear_valid);

  a_clear_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_take |-> (regs_slots_clear.count != '0) && (clear_end <= RANGE_W'(SLOTS)));

  a_walk_rows_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_write |-> (RANGE_W'(walk_row_q) >= walk_base_q) && (RANGE_W'(walk_row_q) < walk_end_q));

  a_walk_waits_for_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) write_s1 |-> !walk_write);

  a_done_after_last_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_write && walk_last |=> slots_regs_clear_done.valid &&
      (slots_regs_clear_done.job == walk_job_q) && !walk_active_q);

  a_done_only_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) slots_regs_clear_done.valid |-> $past(
      walk_write && walk_last
  ));

  a_no_read_under_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_active_q && desc_take_s0 |-> !s0_in_walk);

  a_no_op_under_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_active_q && desc_valid_s1_q |-> !s1_in_walk);

  // S1 sees the state that every earlier write left
  a_state_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_valid_s1_q && shadow_known_q[desc_row_s1_q] |-> state_s1 == shadow_q[desc_row_s1_q]);

  // Slot invariants
  a_rank_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_s1 |-> state_next_s1.version[version_s1].seen[rank_s1] &&
      !state_next_s1.version[!version_s1].seen[rank_s1]);

  a_seen_rank_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_valid_s1_q && state_s1.version[version_s1].seen[rank_s1] |-> !write_s1);

  a_result_leaves_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_valid_s1_q && op_s1.result |-> state_next_s1.version[version_s1].count == '0);

  a_count_below_n :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_s1 && owned_s1 |->
      (RANK_W + 1)'(state_next_s1.version[version_s1].count) < workers_s1);

  a_count_is_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_valid_s1_q && owned_s1 |->
      (RANK_W + 1)'(state_s1.version[version_s1].count) == parts_q[desc_row_s1_q][version_s1]);

  a_one_result_per_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_valid_s1_q && op_s1.result && owned_s1 |->
      parts_q[desc_row_s1_q][version_s1] + 1'b1 == workers_s1);

  a_no_change_without_take :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid_s1_q && !take_s1 |-> !write_s1);

  a_events_at_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {slots_regs_result, slots_regs_resend, slots_regs_duplicate}
  ) && (slots_regs_resend == (desc_valid_s1_q && (op_s1.act == ACT_RESEND))) &&
      (slots_regs_duplicate == (desc_valid_s1_q && (op_s1.act == ACT_DROP))));

  // A descriptor waits at most one cycle while the op FIFO drains
  localparam int TAKE_WAIT = 1;
  localparam int WAIT_W = $clog2(TAKE_WAIT + 2);

  logic [WAIT_W-1:0] take_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_wait_q <= '0;
    end else if (slots_accum_op_valid && !slots_accum_op_ready) begin
      take_wait_q <= '0;
    end else if (ingress_slots_desc_valid && !ingress_slots_desc_ready) begin
      take_wait_q <= take_wait_q + 1'b1;
    end else begin
      take_wait_q <= '0;
    end
  end

  a_desc_take_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> 32'(take_wait_q) <= TAKE_WAIT);

  // Cover points
  c_slot_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) desc_valid_s1_q && bypass_hit_s1);

  c_walk_waits :
  cover property (@(posedge clk) disable iff (!rst_n) walk_active_q && write_s1);

  c_n1_result :
  cover property (@(posedge clk) disable iff (!rst_n)
    slots_regs_result && (workers_s1 == (RANK_W + 1)'(1)));

  c_n32_result :
  cover property (@(posedge clk) disable iff (!rst_n)
    slots_regs_result && (workers_s1 == (RANK_W + 1)'(RANKS)));

  c_resend :
  cover property (@(posedge clk) disable iff (!rst_n) slots_regs_resend);

  c_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) slots_regs_duplicate);

endmodule

bind frb_reduce_slots frb_reduce_slots_chk u_frb_reduce_slots_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_slots_cfg          (regs_slots_cfg),
    .ingress_slots_desc_valid(ingress_slots_desc_valid),
    .ingress_slots_desc_ready(ingress_slots_desc_ready),
    .ingress_slots_desc      (ingress_slots_desc),
    .slots_accum_op_valid    (slots_accum_op_valid),
    .slots_accum_op_ready    (slots_accum_op_ready),
    .slots_accum_op          (slots_accum_op),
    .regs_slots_clear_valid  (regs_slots_clear_valid),
    .regs_slots_clear_ready  (regs_slots_clear_ready),
    .regs_slots_clear        (regs_slots_clear),
    .slots_regs_clear_done   (slots_regs_clear_done),
    .slots_regs_result       (slots_regs_result),
    .slots_regs_resend       (slots_regs_resend),
    .slots_regs_duplicate    (slots_regs_duplicate),
    .desc_take_s0            (desc_take_s0),
    .desc_row_s0             (desc_row_s0),
    .desc_valid_s1_q         (desc_valid_s1_q),
    .desc_s1_q               (desc_s1_q),
    .desc_row_s1_q           (desc_row_s1_q),
    .bypass_hit_s1           (bypass_hit_s1),
    .state_s1                (state_s1),
    .state_next_s1           (state_next_s1),
    .write_s1                (write_s1),
    .op_s1                   (op_s1),
    .op_push_ready           (op_push_ready),
    .walk_take               (walk_take),
    .walk_active_q           (walk_active_q),
    .walk_write              (walk_write),
    .walk_last               (walk_last),
    .walk_row_q              (walk_row_q),
    .ram_we                  (ram_we),
    .ram_waddr               (ram_waddr),
    .ram_wdata               (ram_wdata)
);
