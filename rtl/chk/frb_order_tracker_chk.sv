// Order tracker checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_order_tracker_chk
  import frb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields of each struct are checked
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     ing_trk_rd_valid,
    input logic                                     trk_ing_rd_ready,
    input logic      [  RD_TAG_W-1:0]               trk_ing_rd_slot,
    input rd_visit_t                                ing_trk_rd,
    input logic                                     ing_trk_wr_valid,
    input logic                                     trk_ing_wr_ready,
    input logic      [  WR_TAG_W-1:0]               trk_ing_wr_entry,
    input wr_burst_t                                ing_trk_wr,
    input logic                                     ing_trk_wvisit_valid,
    input wr_visit_t                                ing_trk_wvisit,
    input logic                                     xbar_trk_rsp_valid,
    input rsp_t                                     xbar_trk_rsp,
    input logic                                     trk_axi_r_valid,
    input logic                                     axi_trk_r_ready,
    input axi_r_t                                   trk_axi_r,
    input logic                                     trk_axi_b_valid,
    input logic                                     axi_trk_b_ready,
    input axi_b_t                                   trk_axi_b,
    input logic      [  RD_SLOTS-1:0]               slot_valid_q,
    input logic      [  RD_SLOTS-1:0][         1:0] slot_arrived_q,
    input logic      [  RD_SLOTS-1:0]               slot_err_q,
    input logic      [  RD_SLOTS-1:0]               slot_sent_q,
    input logic      [  RD_SLOTS-1:0]               slot_amo_q,
    input logic                                     issue,
    input logic                                     cur_valid_q,
    input logic      [  RD_TAG_W-1:0]               sel_slot,
    input logic      [  RD_SLOTS-1:0]               slot_wait_q,
    input logic      [  RD_SLOTS-1:0][RD_TAG_W-1:0] slot_wait_slot_q,
    input logic      [  RD_SLOTS-1:0]               alloc_match,
    input logic      [WR_ENTRIES-1:0]               entry_valid_q,
    input logic      [WR_ENTRIES-1:0]               entry_sent_q,
    input logic      [WR_ENTRIES-1:0]               entry_no_ack_q,
    input logic      [WR_ENTRIES-1:0][         7:0] entry_open_q,
    input logic                                     b_push,
    input logic      [  WR_TAG_W-1:0]               b_entry,
    input logic                                     r_push,
    input logic                                     r_push_ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int SEQ_W = 32;
  localparam int NUM_IDS = 1 << AXI_ID_W;

  logic [     SEQ_W-1:0]               rd_seq_q;
  logic [     SEQ_W-1:0]               wr_seq_q;
  logic [  RD_SLOTS-1:0][   SEQ_W-1:0] slot_seq_q;
  logic [  RD_SLOTS-1:0][AXI_ID_W-1:0] slot_id_q;
  logic [WR_ENTRIES-1:0][   SEQ_W-1:0] entry_seq_q;
  logic [WR_ENTRIES-1:0][AXI_ID_W-1:0] entry_id_q;
  logic                                slot_starts;
  logic                                older_slot_waits;
  logic                                older_entry_waits;
  int                                  beats_owed_q      [NUM_IDS];
  int                                  bursts_owed_q     [NUM_IDS];
  logic                                r_overrun_q;
  logic                                r_last_stray_q;
  logic                                r_fire;
  logic                                r_last;
  logic                                rd_alloc;
  logic                                wait_on_gone;

  assign r_fire = trk_axi_r_valid && axi_trk_r_ready;
  assign r_last = r_fire && trk_axi_r.last;
  assign rd_alloc = ing_trk_rd_valid && trk_ing_rd_ready;
  assign slot_starts = issue && !cur_valid_q;

  // Number slots and entries in allocation order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_seq_q    <= '0;
      wr_seq_q    <= '0;
      slot_seq_q  <= '0;
      slot_id_q   <= '0;
      entry_seq_q <= '0;
      entry_id_q  <= '0;
    end else begin
      if (ing_trk_rd_valid && trk_ing_rd_ready) begin
        rd_seq_q                    <= rd_seq_q + 1'b1;
        slot_seq_q[trk_ing_rd_slot] <= rd_seq_q;
        slot_id_q[trk_ing_rd_slot]  <= ing_trk_rd.id;
      end
      if (ing_trk_wr_valid && trk_ing_wr_ready) begin
        wr_seq_q                      <= wr_seq_q + 1'b1;
        entry_seq_q[trk_ing_wr_entry] <= wr_seq_q;
        entry_id_q[trk_ing_wr_entry]  <= ing_trk_wr.id;
      end
    end
  end

  // Look for an older slot or entry of the same ID
  always_comb begin
    older_slot_waits = 1'b0;
    for (int s = 0; s < RD_SLOTS; s++) begin
      if (slot_valid_q[s] && !slot_sent_q[s] && (s != int'(sel_slot)) && (slot_id_q[s] == slot_id_q[sel_slot]) &&
          (slot_seq_q[s] < slot_seq_q[sel_slot])) begin
        older_slot_waits = 1'b1;
      end
    end
    older_entry_waits = 1'b0;
    for (int e = 0; e < WR_ENTRIES; e++) begin
      if (entry_valid_q[e] && (e != int'(b_entry)) && (entry_id_q[e] == entry_id_q[b_entry]) &&
          (entry_seq_q[e] < entry_seq_q[b_entry])) begin
        older_entry_waits = 1'b1;
      end
    end
  end

  // Look for a slot that waits on a slot with nothing left to send
  always_comb begin
    wait_on_gone = 1'b0;
    for (int s = 0; s < RD_SLOTS; s++) begin
      if (slot_valid_q[s] && slot_wait_q[s] && (!slot_valid_q[slot_wait_slot_q[s]] ||
          slot_sent_q[slot_wait_slot_q[s]])) begin
        wait_on_gone = 1'b1;
      end
    end
  end

  // Count the R beats and bursts each ID is owed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        beats_owed_q[i]  <= 0;
        bursts_owed_q[i] <= 0;
      end
      r_overrun_q    <= 1'b0;
      r_last_stray_q <= 1'b0;
    end else begin
      r_overrun_q    <= 1'b0;
      r_last_stray_q <= 1'b0;
      if (rd_alloc && r_fire && (trk_axi_r.id == ing_trk_rd.id)) begin
        beats_owed_q[ing_trk_rd.id] <= beats_owed_q[ing_trk_rd.id] + int'(ing_trk_rd.beats) - 1;
      end else begin
        if (rd_alloc) begin
          beats_owed_q[ing_trk_rd.id] <= beats_owed_q[ing_trk_rd.id] + int'(ing_trk_rd.beats);
        end
        if (r_fire) begin
          beats_owed_q[trk_axi_r.id] <= beats_owed_q[trk_axi_r.id] - 1;
        end
      end
      if (rd_alloc && ing_trk_rd.last && r_last && (trk_axi_r.id == ing_trk_rd.id)) begin
        bursts_owed_q[ing_trk_rd.id] <= bursts_owed_q[ing_trk_rd.id];
      end else begin
        if (rd_alloc && ing_trk_rd.last) begin
          bursts_owed_q[ing_trk_rd.id] <= bursts_owed_q[ing_trk_rd.id] + 1;
        end
        if (r_last) begin
          bursts_owed_q[trk_axi_r.id] <= bursts_owed_q[trk_axi_r.id] - 1;
        end
      end
      if (r_fire && (beats_owed_q[trk_axi_r.id] <= 0)) begin
        r_overrun_q <= 1'b1;
      end
      if (r_fire && trk_axi_r.last && (bursts_owed_q[trk_axi_r.id] <= 0)) begin
        r_last_stray_q <= 1'b1;
      end
    end
  end

  // Subordinate side of R and B
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_axi_r_valid && !axi_trk_r_ready |=> trk_axi_r_valid && $stable(
      trk_axi_r
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_axi_b_valid && !axi_trk_b_ready |=> trk_axi_b_valid && $stable(
      trk_axi_b
  ));

  // R beats never outrun what was asked for
  a_r_beats_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !r_overrun_q);
  a_rlast_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !r_last_stray_q);

  // No slot or entry is reused before it is released
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_rd_valid && trk_ing_rd_ready |-> !slot_valid_q[trk_ing_rd_slot]);
  a_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_wr_valid && trk_ing_wr_ready |-> !entry_valid_q[trk_ing_wr_entry]);

  // Slices answer only live slots and entries, each half once
  a_rsp_live_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    xbar_trk_rsp_valid && xbar_trk_rsp.is_data |->
      slot_valid_q[xbar_trk_rsp.rd_tag] && !slot_err_q[xbar_trk_rsp.rd_tag] &&
      !slot_arrived_q[xbar_trk_rsp.rd_tag][xbar_trk_rsp.half]);
  a_ack_open_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    xbar_trk_rsp_valid && (!xbar_trk_rsp.is_data || slot_amo_q[xbar_trk_rsp.rd_tag]) |->
      entry_valid_q[xbar_trk_rsp.wr_tag] && !entry_no_ack_q[xbar_trk_rsp.wr_tag] &&
      (entry_open_q[xbar_trk_rsp.wr_tag] != '0));
  a_report_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_wvisit_valid |-> entry_valid_q[ing_trk_wvisit.entry] &&
      !entry_sent_q[ing_trk_wvisit.entry]);

  // The R register has room for every beat pushed, and wrap masks are 2^k - 1
  a_r_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) r_push |-> r_push_ready);
  a_wrap_mask_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_rd_valid |-> ((ing_trk_rd.wrap_mask & (ing_trk_rd.wrap_mask + 1'b1)) == '0));

  // Per-ID order of R and B
  a_r_in_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) slot_starts |-> !older_slot_waits);
  a_b_in_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) b_push |-> !older_entry_waits);

  // Read chains stay well formed
  a_one_tail_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) ing_trk_rd_valid |-> $onehot0(alloc_match));
  a_wait_on_live_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !wait_on_gone);

  // B only once the last W is in and every visit is acknowledged
  a_b_after_last_visit :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_push |-> entry_valid_q[b_entry] && entry_sent_q[b_entry] && (entry_open_q[b_entry] == '0));

  // Watch the visits of every slot, by the reference shared with the formal proof
  logic [RD_SLOTS-1:0] beat_wrong;

  for (genvar s = 0; s < RD_SLOTS; s++) begin : g_watch
    frb_trk_watch_ref u_watch_ref (
        .clk            (clk),
        .rst_n          (rst_n),
        .pick           (trk_ing_rd_slot == RD_TAG_W'(s)),
        .alloc          (rd_alloc),
        .alloc_slot     (trk_ing_rd_slot),
        .alloc_id       (ing_trk_rd.id),
        .alloc_offset   (ing_trk_rd.offset),
        .alloc_size     (ing_trk_rd.size),
        .alloc_wrap_mask(ing_trk_rd.wrap_mask),
        .alloc_beats    (ing_trk_rd.beats),
        .alloc_last     (ing_trk_rd.last),
        .alloc_err      (ing_trk_rd.err),
        .rsp_valid      (xbar_trk_rsp_valid && xbar_trk_rsp.is_data),
        .rsp_slot       (xbar_trk_rsp.rd_tag),
        .rsp_half       (xbar_trk_rsp.half),
        .rsp_resp       (xbar_trk_rsp.resp),
        .rsp_data       (xbar_trk_rsp.data),
        .r_fire         (r_fire),
        .r_id           (trk_axi_r.id),
        .r_resp         (trk_axi_r.resp),
        .r_last         (trk_axi_r.last),
        .r_data         (trk_axi_r.data),
        .beat_wrong     (beat_wrong[s])
    );
  end

  // Every beat of a watched visit leaves once, in its place among the beats
  // of its ID, with its slice data, error and LAST
  a_r_watched_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_wrong == '0)
  else $error("R beat of ID %0h out of place or with the wrong data", trk_axi_r.id);

endmodule

bind frb_order_tracker frb_order_tracker_chk u_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ing_trk_rd_valid    (ing_trk_rd_valid),
    .trk_ing_rd_ready    (trk_ing_rd_ready),
    .trk_ing_rd_slot     (trk_ing_rd_slot),
    .ing_trk_rd          (ing_trk_rd),
    .ing_trk_wr_valid    (ing_trk_wr_valid),
    .trk_ing_wr_ready    (trk_ing_wr_ready),
    .trk_ing_wr_entry    (trk_ing_wr_entry),
    .ing_trk_wr          (ing_trk_wr),
    .ing_trk_wvisit_valid(ing_trk_wvisit_valid),
    .ing_trk_wvisit      (ing_trk_wvisit),
    .xbar_trk_rsp_valid  (xbar_trk_rsp_valid),
    .xbar_trk_rsp        (xbar_trk_rsp),
    .trk_axi_r_valid     (trk_axi_r_valid),
    .axi_trk_r_ready     (axi_trk_r_ready),
    .trk_axi_r           (trk_axi_r),
    .trk_axi_b_valid     (trk_axi_b_valid),
    .axi_trk_b_ready     (axi_trk_b_ready),
    .trk_axi_b           (trk_axi_b),
    .slot_valid_q        (slot_valid_q),
    .slot_arrived_q      (slot_arrived_q),
    .slot_err_q          (slot_err_q),
    .slot_sent_q         (slot_sent_q),
    .slot_amo_q          (slot_amo_q),
    .issue               (issue),
    .cur_valid_q         (cur_valid_q),
    .sel_slot            (sel_slot),
    .slot_wait_q         (slot_wait_q),
    .slot_wait_slot_q    (slot_wait_slot_q),
    .alloc_match         (alloc_match),
    .entry_valid_q       (entry_valid_q),
    .entry_sent_q        (entry_sent_q),
    .entry_no_ack_q      (entry_no_ack_q),
    .entry_open_q        (entry_open_q),
    .b_push              (b_push),
    .b_entry             (b_entry),
    .r_push              (r_push),
    .r_push_ready        (r_room)
);
