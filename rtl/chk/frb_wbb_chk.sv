// Write-back buffer checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_wbb_chk
  import frb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tp_wbb_alloc_valid,
    input logic     [   LA_W-1:0] tp_wbb_alloc_la,
    input logic                   wbb_tp_has_free,
    input logic     [  WBB_W-1:0] wbb_tp_alloc_id,
    input logic                   da_wbb_line_valid,
    input logic                   wbb_da_line_ready,
    input logic     [  WBB_W-1:0] da_wbb_line_id,
    input logic                   wbb_mif_aw_valid,
    input logic                   mif_wbb_aw_ready,
    input wb_req_t                wbb_mif_aw,
    input logic                   wbb_mif_w_valid,
    input logic                   mif_wbb_w_ready,
    input wb_beat_t               wbb_mif_w,
    input logic                   mif_wbb_b_valid,
    input logic     [  WBB_W-1:0] mif_wbb_b_id,
    input logic     [NUM_WBB-1:0] wbb_busy,
    input logic                   w_queue_push_ready
);

  localparam int SEQ_W = 16;

  logic [NUM_WBB-1:0] lined_q;
  logic [NUM_WBB-1:0] aw_sent_q;
  logic [NUM_WBB-1:0] w_sent_q;
  logic [   LA_W-1:0] la_q            [NUM_WBB];
  logic [  SEQ_W-1:0] seq_q           [NUM_WBB];
  logic [  SEQ_W-1:0] next_seq_q;
  logic [  WBB_W-1:0] w_order_q       [NUM_WBB];
  logic [  WBB_W-1:0] w_head_q;
  logic [  WBB_W-1:0] w_tail_q;
  logic               w_second_q;
  logic [NUM_WBB-1:0] older_same_line;
  logic               aw_fire;
  logic               w_fire;
  logic               line_fire;

  assign aw_fire   = wbb_mif_aw_valid && mif_wbb_aw_ready;
  assign w_fire    = wbb_mif_w_valid && mif_wbb_w_ready;
  assign line_fire = da_wbb_line_valid && wbb_da_line_ready;

  // Keep an own copy of every entry's line and age
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lined_q    <= '0;
      aw_sent_q  <= '0;
      w_sent_q   <= '0;
      next_seq_q <= '0;
      w_head_q   <= '0;
      w_tail_q   <= '0;
      w_second_q <= 1'b0;
    end else begin
      if (tp_wbb_alloc_valid) begin
        la_q[wbb_tp_alloc_id]      <= tp_wbb_alloc_la;
        seq_q[wbb_tp_alloc_id]     <= next_seq_q;
        lined_q[wbb_tp_alloc_id]   <= 1'b0;
        aw_sent_q[wbb_tp_alloc_id] <= 1'b0;
        w_sent_q[wbb_tp_alloc_id]  <= 1'b0;
        next_seq_q                 <= next_seq_q + 1'b1;
      end
      if (line_fire) begin
        lined_q[da_wbb_line_id] <= 1'b1;
      end
      if (aw_fire) begin
        aw_sent_q[wbb_mif_aw.id] <= 1'b1;
        w_order_q[w_tail_q]      <= wbb_mif_aw.id;
        w_tail_q                 <= w_tail_q + 1'b1;
      end
      if (w_fire) begin
        w_second_q <= !w_second_q;
        if (wbb_mif_w.last) begin
          w_sent_q[w_order_q[w_head_q]] <= 1'b1;
          w_head_q <= w_head_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < NUM_WBB; entry++) begin
      older_same_line[entry] = wbb_busy[entry] && (entry != int'(wbb_mif_aw.id))
          && (la_q[entry] == la_q[wbb_mif_aw.id])
          && ((seq_q[entry] - seq_q[wbb_mif_aw.id]) >= (SEQ_W'(1) << (SEQ_W - 1)));
    end
  end

  // Allocate only a free entry, and take lines only for waiting entries
  assert_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    tp_wbb_alloc_valid |-> wbb_tp_has_free && !wbb_busy[wbb_tp_alloc_id]);
  assert_line_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_fire |-> wbb_busy[da_wbb_line_id] && !lined_q[da_wbb_line_id]);

  // Hold memory requests until taken
  assert_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wbb_mif_aw_valid && !mif_wbb_aw_ready |=> wbb_mif_aw_valid && $stable(
      wbb_mif_aw
  ));
  assert_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wbb_mif_w_valid && !mif_wbb_w_ready |=> wbb_mif_w_valid && $stable(
      wbb_mif_w
  ));

  // Send AW once its line is in, and never ahead of an older entry of the same line
  assert_aw_has_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    wbb_mif_aw_valid |-> wbb_busy[wbb_mif_aw.id] && lined_q[wbb_mif_aw.id]
        && !aw_sent_q[wbb_mif_aw.id] && wbb_mif_aw.la == la_q[wbb_mif_aw.id]);
  assert_aw_line_order :
  assert property (@(posedge clk) disable iff (!rst_n) wbb_mif_aw_valid |-> older_same_line == '0);

  // Send two W beats per AW, after it
  assert_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wbb_mif_w_valid |-> w_head_q != w_tail_q);
  assert_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> wbb_mif_w.last == w_second_q);

  // Queue every AW for its beats
  assert_w_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> w_queue_push_ready);

  // Free an entry only after all its beats
  assert_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n)
    mif_wbb_b_valid |-> wbb_busy[mif_wbb_b_id] && w_sent_q[mif_wbb_b_id]);

  // Nothing lost or duplicated: an entry comes into use only by its allocation,
  // and leaves it only by its B
  for (genvar e = 0; e < NUM_WBB; e++) begin : g_entry
    assert_busy_by_alloc :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !wbb_busy[e] |=>
        wbb_busy[e] == $past(tp_wbb_alloc_valid && (wbb_tp_alloc_id == WBB_W'(e))));
    assert_free_by_b :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wbb_busy[e] |=> !wbb_busy[e] == $past(mif_wbb_b_valid && (mif_wbb_b_id == WBB_W'(e))));
  end

endmodule

bind frb_wbb frb_wbb_chk u_frb_wbb_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .tp_wbb_alloc_valid(tp_wbb_alloc_valid),
    .tp_wbb_alloc_la   (tp_wbb_alloc_la),
    .wbb_tp_has_free   (wbb_tp_has_free),
    .wbb_tp_alloc_id   (wbb_tp_alloc_id),
    .da_wbb_line_valid (da_wbb_line_valid),
    .wbb_da_line_ready (wbb_da_line_ready),
    .da_wbb_line_id    (da_wbb_line_id),
    .wbb_mif_aw_valid  (wbb_mif_aw_valid),
    .mif_wbb_aw_ready  (mif_wbb_aw_ready),
    .wbb_mif_aw        (wbb_mif_aw),
    .wbb_mif_w_valid   (wbb_mif_w_valid),
    .mif_wbb_w_ready   (mif_wbb_w_ready),
    .wbb_mif_w         (wbb_mif_w),
    .mif_wbb_b_valid   (mif_wbb_b_valid),
    .mif_wbb_b_id      (mif_wbb_b.id),
    .wbb_busy          (wbb_busy),
    .w_queue_push_ready(w_queue_push_ready)
);
