// Reduction accumulator checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_reduce_accum_chk
  import frb_reduce_pkg::*;
#(
    localparam int OUT_W = $clog2(OUT_FIFO_DEPTH + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        wq_pop,
    input logic                        direct_w,
    input logic       [    BANK_W-1:0] wq_head_bank,
    input logic                        slots_accum_op_valid,
    input logic                        slots_accum_op_ready,
    input act_e                        op_act,
    input logic                        op_result,
    input hdr_t                        op_hdr,
    input logic       [    SLOT_W-1:0] op_slot_index,
    input logic       [   BEATS_W-1:0] op_beats,
    input logic                        accum_ingress_release_valid,
    input logic       [   BEATS_W-1:0] accum_ingress_release_beats,
    input logic                        accum_egress_valid,
    input logic                        egress_header,
    input kind_e                       egress_kind,
    input hdr_t                        egress_hdr,
    input logic                        egress_last,
    input logic                        egress_accum_credit,
    input job_event_t                  accum_regs_retire,
    input logic                        saturate_valid,
    input logic       [      JOBS-1:0] accum_regs_write_jobs,
    input logic                        seq_header_done_q,
    input logic       [    BEAT_W-1:0] seq_beat_q,
    input logic       [     OUT_W-1:0] credit_q,
    input logic                        issue_r,
    input logic                        bank_read_r,
    input logic       [    BANK_W-1:0] r_bank,
    input logic                        valid_x_q,
    input logic                        x_sends,
    input logic                        x_uses_operand,
    input logic                        x_writes,
    input act_e                        x_act,
    input logic       [    BANK_W-1:0] x_bank,
    input logic       [BANK_ROW_W-1:0] x_row,
    input logic       [    DATA_W-1:0] operand_x,
    input logic       [    DATA_W-1:0] result_x,
    input logic                        hit_w_x,
    input logic       [  WQ_DEPTH-1:0] hit_queue_x,
    input logic                        valid_w_q,
    input logic                        w_writes,
    input logic       [     JOB_W-1:0] w_job,
    input logic       [    BANK_W-1:0] w_bank,
    input logic       [BANK_ROW_W-1:0] w_row,
    input logic       [    DATA_W-1:0] data_w_q,
    input logic       [  WQ_DEPTH-1:0] wq_valid_q,
    input logic                        wq_overflow,
    input logic       [     BANKS-1:0] bank_ce,
    input logic       [     BANKS-1:0] bank_we,
    input logic       [BANK_ROW_W-1:0] bank_addr                  [BANKS],
    input logic       [    DATA_W-1:0] bank_wdata                 [BANKS]
);

  localparam int PEND_DEPTH = WQ_DEPTH + 2;
  localparam int PEND_W = $clog2(PEND_DEPTH + 1);
  localparam int RING = 8;
  localparam int RING_W = $clog2(RING);
  localparam int KEY_W = BANK_W + BANK_ROW_W;

  typedef struct packed {
    logic [JOB_W-1:0]      job;
    logic [BANK_W-1:0]     bank;
    logic [BANK_ROW_W-1:0] row;
    logic [DATA_W-1:0]     data;
  } pend_t;

  typedef struct packed {
    logic               sends;
    kind_e              kind;
    hdr_t               hdr;
    logic [BEATS_W-1:0] beats;
  } ring_t;

  // Beats that left W and are not yet in their bank, oldest first
  pend_t                pend_q           [    PEND_DEPTH];
  logic                 operand_newest_q;
  logic  [  PEND_W-1:0] pend_count_q;
  pend_t                list             [PEND_DEPTH + 1];
  logic  [  PEND_W-1:0] list_count;
  logic  [PEND_DEPTH:0] list_written;
  pend_t                pend_next        [    PEND_DEPTH];
  logic  [  PEND_W-1:0] pend_count_next;
  logic  [   BANKS-1:0] write_unmatched;
  logic  [   BANKS-1:0] oldest_found;
  logic  [  PEND_W-1:0] oldest_index     [         BANKS];
  logic  [    JOBS-1:0] pend_jobs;

  // Newest value of every row touched since reset
  logic  [  DATA_W-1:0] shadow           [logic            [KEY_W-1:0]];

  // Ops in the order that R starts them
  ring_t                ring_q           [          RING];
  logic  [  RING_W-1:0] ring_tail_q;
  logic  [  RING_W-1:0] release_ptr_q;
  logic  [  RING_W-1:0] done_ptr_q;
  logic  [ BEATS_W-1:0] out_beat_q;
  logic  [   OUT_W-1:0] outstanding_q;
  logic  [ BEATS_W-1:0] release_beats;
  ring_t                done_op;
  logic                 op_fire;
  logic                 op_sends;

  // Back-to-back detection
  logic                 prev_done_q;
  logic  [  SLOT_W-1:0] prev_slot_q;
  logic                 prev_version_q;
  logic                 first_slot;
  logic                 same_version;
  logic  [ MAX_BEATS:1] b2b_hit;

  assign op_fire = slots_accum_op_valid && slots_accum_op_ready;
  assign op_sends = (op_act == ACT_RESEND) ||
      (op_result && ((op_act == ACT_STORE) ||
      (op_act == ACT_ADD)));

  // Line up the pending beats with the one in W behind them
  always_comb begin
    for (int e = 0; e < PEND_DEPTH; e++) begin
      list[e] = pend_q[e];
    end
    list[PEND_DEPTH] = '0;
    list_count = pend_count_q;
    if (valid_w_q && w_writes && (pend_count_q < PEND_W'(PEND_DEPTH))) begin
      list[pend_count_q] = '{job: w_job, bank: w_bank, row: w_row, data: data_w_q};
      list_count = pend_count_q + 1'b1;
    end
  end

  // Match each bank write with the oldest beat owed to that bank
  always_comb begin
    list_written    = '0;
    write_unmatched = '0;
    for (int b = 0; b < BANKS; b++) begin
      oldest_found[b] = 1'b0;
      oldest_index[b] = '0;
      for (int e = 0; e <= PEND_DEPTH; e++) begin
        if (!oldest_found[b] && (PEND_W'(e) < list_count) && (list[e].bank == BANK_W'(b))) begin
          oldest_found[b] = 1'b1;
          oldest_index[b] = PEND_W'(e);
        end
      end
      if (bank_ce[b] && bank_we[b]) begin
        write_unmatched[b] = !oldest_found[b] || (list[oldest_index[b]].row != bank_addr[b]) ||
            (list[oldest_index[b]].data != bank_wdata[b]);
        list_written[oldest_index[b]] = oldest_found[b];
      end
    end
  end

  // Keep the beats not written, in order
  always_comb begin
    pend_count_next = '0;
    for (int k = 0; k < PEND_DEPTH; k++) begin
      pend_next[k] = '0;
    end
    for (int e = 0; e <= PEND_DEPTH; e++) begin
      if ((PEND_W'(e) < list_count) && !list_written[e]) begin
        for (int k = 0; k < PEND_DEPTH; k++) begin
          if (PEND_W'(k) == pend_count_next) begin
            pend_next[k] = list[e];
          end
        end
        pend_count_next = pend_count_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_count_q <= '0;
    end else begin
      pend_q       <= pend_next;
      pend_count_q <= pend_count_next;
    end
  end

  always_comb begin
    pend_jobs = '0;
    for (int e = 0; e < PEND_DEPTH; e++) begin
      if (PEND_W'(e) < pend_count_q) begin
        pend_jobs[pend_q[e].job] = 1'b1;
      end
    end
  end

  // Compare each operand with the newest value of its row, then record
  // the value that X produces. The array is dynamic, so it takes blocking
  // assignments, and the compare runs before the update in the same block.
  // The result is held for a cycle and asserted below.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
      operand_newest_q <= 1'b1;
    end else begin
      operand_newest_q <= !(valid_x_q && x_uses_operand && (shadow.exists(
          {x_bank, x_row}
      ) != 0) && (operand_x != shadow[{x_bank, x_row}]));
      if (valid_x_q && x_writes) begin
        /* verilator lint_off BLKSEQ */
        shadow[{x_bank, x_row}] = result_x;
        /* verilator lint_on BLKSEQ */
      end
    end
  end

  a_operand_newest :
  assert property (@(posedge clk) disable iff (!rst_n) operand_newest_q);

  // Record each op at its first slot, and follow its release and its end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_tail_q   <= '0;
      release_ptr_q <= '0;
      done_ptr_q    <= '0;
      out_beat_q    <= '0;
      outstanding_q <= '0;
      prev_done_q   <= 1'b0;
    end else begin
      if (issue_r && first_slot) begin
        ring_q[ring_tail_q] <= '{
            sends: op_sends,
            kind: (op_act == ACT_RESEND) ? KIND_RESEND : KIND_RESULT,
            hdr: op_hdr,
            beats: op_beats
        };
        ring_tail_q <= ring_tail_q + 1'b1;
      end
      if (op_fire) begin
        prev_slot_q <= op_slot_index;
        prev_version_q <= op_hdr.version;
      end
      prev_done_q <= op_fire;
      if (accum_ingress_release_valid) begin
        release_ptr_q <= release_ptr_q + 1'b1;
      end
      if (accum_regs_retire.valid) begin
        done_ptr_q <= done_ptr_q + 1'b1;
      end
      if (accum_egress_valid) begin
        if (egress_last) begin
          done_ptr_q <= done_ptr_q + 1'b1;
          out_beat_q <= '0;
        end else begin
          out_beat_q <= out_beat_q + 1'b1;
        end
      end
      if (accum_egress_valid != egress_accum_credit) begin
        outstanding_q <= egress_accum_credit ? outstanding_q - 1'b1 : outstanding_q + 1'b1;
      end
    end
  end

  assign release_beats = ring_q[release_ptr_q].beats;
  assign done_op = ring_q[done_ptr_q];
  assign first_slot = !seq_header_done_q && (seq_beat_q == '0);
  assign same_version = prev_done_q && (op_slot_index == prev_slot_q) &&
      (op_hdr.version == prev_version_q);

  // The write queue never overflows and holds exactly the beats still owed to the banks
  a_wq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !wq_overflow);
  a_wq_packed :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && wq_valid_q[1] |-> wq_valid_q[0]);
  a_wq_matches_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> pend_count_q == PEND_W'($countones(
      wq_valid_q
  )));
  a_write_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> accum_regs_write_jobs == pend_jobs);

  // Every writing beat is written once, in the order that it left W within its bank
  a_write_in_bank_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> write_unmatched == '0);
  a_no_write_under_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && issue_r && bank_read_r |-> bank_ce[r_bank] && !bank_we[r_bank]);

  // The queue head and a direct W write never meet in one bank
  a_one_write_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && wq_pop && direct_w |-> wq_head_bank != w_bank);

  // Credits
  a_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> 32'(credit_q) <= OUT_FIFO_DEPTH);
  a_credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> 32'(credit_q) + 32'(valid_x_q && x_sends) + 32'(accum_egress_valid) +
        32'(outstanding_q) == OUT_FIFO_DEPTH);
  a_issue_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && issue_r && op_sends |-> credit_q != '0);
  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && accum_egress_valid |-> outstanding_q < OUT_W'(OUT_FIFO_DEPTH));
  a_credit_for_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && egress_accum_credit |-> outstanding_q != '0);

  // Releases come once per op, in order, with its P
  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && accum_ingress_release_valid |-> (release_ptr_q != ring_tail_q) &&
        (accum_ingress_release_beats == release_beats));
  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && issue_r && first_slot |-> (ring_tail_q + 1'b1) != done_ptr_q);

  // An op ends with one retire when it sends nothing, or with the last beat of its packet
  a_retire_or_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> !(accum_regs_retire.valid && accum_egress_valid));
  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && accum_regs_retire.valid |-> (done_ptr_q != ring_tail_q) && !done_op.sends &&
        (accum_regs_retire.job == done_op.hdr.job));
  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && accum_egress_valid && egress_header |-> (done_ptr_q != ring_tail_q) &&
        done_op.sends && (out_beat_q == '0) && !egress_last &&
        (egress_kind == done_op.kind) && (egress_hdr == done_op.hdr));
  a_beat_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && accum_egress_valid && !egress_header |-> (done_ptr_q != ring_tail_q) &&
        done_op.sends && (out_beat_q != '0) &&
        (egress_last == (out_beat_q == done_op.beats)));

  // The first slot of the head op, with a credit when it sends, is held at
  // most two cycles, while W and X drain the beats that fill the queue
  localparam int ISSUE_WAIT = 2;
  localparam int WAIT_W = $clog2(ISSUE_WAIT + 2);

  logic              first_ready;
  logic [WAIT_W-1:0] issue_wait_q;

  assign first_ready = slots_accum_op_valid && first_slot && (!op_sends || (credit_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_wait_q <= '0;
    end else if (first_ready && !issue_r) begin
      issue_wait_q <= issue_wait_q + 1'b1;
    end else begin
      issue_wait_q <= '0;
    end
  end

  a_first_slot_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> 32'(issue_wait_q) <= ISSUE_WAIT);

  // cover points

  // Back-to-back ADDs on one slot version, for every P
  for (genvar p = 1; p <= MAX_BEATS; p++) begin : g_b2b
    assign b2b_hit[p] = issue_r && first_slot && (op_act == ACT_ADD) && same_version &&
        (op_beats == BEATS_W'(p));
  end

  c_b2b_same_version_p1 :
  cover property (@(posedge clk) disable iff (!rst_n) b2b_hit[1]);
  c_b2b_same_version_p2 :
  cover property (@(posedge clk) disable iff (!rst_n) b2b_hit[2]);
  c_b2b_same_version_p3 :
  cover property (@(posedge clk) disable iff (!rst_n) b2b_hit[3]);
  c_b2b_same_version_p4 :
  cover property (@(posedge clk) disable iff (!rst_n) b2b_hit[4]);
  c_b2b_same_version_p5 :
  cover property (@(posedge clk) disable iff (!rst_n) b2b_hit[5]);
  c_b2b_same_version_p6 :
  cover property (@(posedge clk) disable iff (!rst_n) b2b_hit[6]);
  c_b2b_same_version_p7 :
  cover property (@(posedge clk) disable iff (!rst_n) b2b_hit[7]);
  c_b2b_same_version_p8 :
  cover property (@(posedge clk) disable iff (!rst_n) b2b_hit[8]);

  // Bypasses
  c_bypass_w :
  cover property (@(posedge clk) disable iff (!rst_n) valid_x_q && x_uses_operand && hit_w_x);
  c_bypass_queue :
  cover property (@(posedge clk) disable iff (!rst_n)
    valid_x_q && x_uses_operand && !hit_w_x && (hit_queue_x != '0));
  c_resend_meets_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    valid_x_q && x_uses_operand && (x_act == ACT_RESEND) && (hit_w_x || (hit_queue_x != '0)));

  // Stalls and clamps
  c_wq_full :
  cover property (@(posedge clk) disable iff (!rst_n) wq_valid_q == '1);
  c_credit_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
    slots_accum_op_valid && op_sends && (credit_q == '0));
  c_sat_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) saturate_valid);

endmodule

bind frb_reduce_accum frb_reduce_accum_chk u_frb_reduce_accum_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .wq_pop                     (wq_pop),
    .direct_w                   (direct_w),
    .wq_head_bank               (wq_entry_q[0].bank),
    .slots_accum_op_valid       (slots_accum_op_valid),
    .slots_accum_op_ready       (slots_accum_op_ready),
    .op_act                     (slots_accum_op.act),
    .op_result                  (slots_accum_op.result),
    .op_hdr                     (slots_accum_op.hdr),
    .op_slot_index              (slots_accum_op.slot_index),
    .op_beats                   (slots_accum_op.beats),
    .accum_ingress_release_valid(accum_ingress_release_valid),
    .accum_ingress_release_beats(accum_ingress_release_beats),
    .accum_egress_valid         (accum_egress_valid),
    .egress_header              (accum_egress_beat.header),
    .egress_kind                (accum_egress_beat.kind),
    .egress_hdr                 (accum_egress_beat.hdr),
    .egress_last                (accum_egress_beat.last),
    .egress_accum_credit        (egress_accum_credit),
    .accum_regs_retire          (accum_regs_retire),
    .saturate_valid             (accum_regs_saturate.valid),
    .accum_regs_write_jobs      (accum_regs_write_jobs),
    .seq_header_done_q          (seq_header_done_q),
    .seq_beat_q                 (seq_beat_q),
    .credit_q                   (credit_q),
    .issue_r                    (issue_r),
    .bank_read_r                (bank_read_r),
    .r_bank                     (slot_r.bank),
    .valid_x_q                  (valid_x_q),
    .x_sends                    (slot_x_q.sends),
    .x_uses_operand             (slot_x_q.uses_operand),
    .x_writes                   (slot_x_q.writes),
    .x_act                      (slot_x_q.act),
    .x_bank                     (slot_x_q.bank),
    .x_row                      (slot_x_q.row),
    .operand_x                  (operand_x),
    .result_x                   (result_x),
    .hit_w_x                    (hit_w_x),
    .hit_queue_x                (hit_queue_x),
    .valid_w_q                  (valid_w_q),
    .w_writes                   (slot_w_q.writes),
    .w_job                      (slot_w_q.hdr.job),
    .w_bank                     (slot_w_q.bank),
    .w_row                      (slot_w_q.row),
    .data_w_q                   (data_w_q),
    .wq_valid_q                 (wq_valid_q),
    .wq_overflow                (wq_overflow),
    .bank_ce                    (bank_ce),
    .bank_we                    (bank_we),
    .bank_addr                  (bank_addr),
    .bank_wdata                 (bank_wdata)
);
