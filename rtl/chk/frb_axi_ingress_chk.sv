// AXI ingress checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_axi_ingress_chk
  import frb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields of each struct are checked
    input logic                     clk,
    input logic                     rst_n,
    input logic                     top_ing_ready_en,
    input logic                     axi_ing_aw_valid,
    input logic                     ing_axi_aw_ready,
    input axi_aw_t                  axi_ing_aw,
    input logic                     axi_ing_w_valid,
    input logic                     ing_axi_w_ready,
    input axi_w_t                   axi_ing_w,
    input logic                     axi_ing_ar_valid,
    input logic                     ing_axi_ar_ready,
    input axi_ar_t                  axi_ing_ar,
    input logic                     ing_trk_rd_valid,
    input logic                     trk_ing_rd_ready,
    input logic      [RD_TAG_W-1:0] trk_ing_rd_slot,
    input rd_visit_t                ing_trk_rd,
    input logic                     ing_trk_wr_valid,
    input logic                     trk_ing_wr_ready,
    input logic      [WR_TAG_W-1:0] trk_ing_wr_entry,
    input logic                     ing_trk_wvisit_valid,
    input wr_visit_t                ing_trk_wvisit,
    input logic                     ing_xbar_req_valid,
    input logic                     xbar_ing_req_ready,
    input logic      [ SLICE_W-1:0] ing_xbar_req_slice,
    input req_flit_t                ing_xbar_req_flit,
    input logic                     skid_w_pop,
    input logic                     skid_w_last,
    input logic                     burst_last_beat,
    input logic                     visit_valid,
    input logic                     visit_take,
    input rd_visit_t                visit,
    input logic      [    LA_W-1:0] visit_la,
    input logic      [  PART_W-1:0] visit_part
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic                      req_fire;
  logic                      second_due_q;
  op_hdr_t                   first_hdr_q;
  logic     [WR_ENTRIES-1:0] entry_open_q;
  logic                      req_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // the padding of the argument is not checked
  amo_arg_t                  req_amo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    STRB_W-1:0] amo_strb;

  assign req_fire = ing_xbar_req_valid && xbar_ing_req_ready;
  assign req_amo = amo_arg_t'(ing_xbar_req_flit.hdr.arg);
  assign req_slot = (ing_xbar_req_flit.hdr.kind == OP_READ) ||
      ((ing_xbar_req_flit.hdr.kind == OP_ATOMIC) && req_amo.load);
  assign amo_strb = STRB_W'(((33'd1 << (1 << req_amo.size)) - 1'b1) <<
      req_amo.offset[LINE_OFF_W-2:0]);

  // Track the write pairs and open entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_due_q <= 1'b0;
      first_hdr_q  <= '0;
      entry_open_q <= '0;
    end else begin
      if (req_fire && (ing_xbar_req_flit.hdr.kind == OP_WRITE)) begin
        second_due_q <= !ing_xbar_req_flit.half;
        first_hdr_q  <= ing_xbar_req_flit.hdr;
      end
      if (ing_trk_wvisit_valid && ing_trk_wvisit.last) begin
        entry_open_q[ing_trk_wvisit.entry] <= 1'b0;
      end
      if (ing_trk_wr_valid && trk_ing_wr_ready) begin
        entry_open_q[trk_ing_wr_entry] <= 1'b1;
      end
    end
  end

  // Manager side of the AXI handshakes
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_ing_aw_valid && !ing_axi_aw_ready |=> axi_ing_aw_valid && $stable(
      axi_ing_aw
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_ing_w_valid && !ing_axi_w_ready |=> axi_ing_w_valid && $stable(
      axi_ing_w
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_ing_ar_valid && !ing_axi_ar_ready |=> axi_ing_ar_valid && $stable(
      axi_ing_ar
  ));

  // Nothing is taken before the slices are ready
  a_closed_until_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    !top_ing_ready_en |-> !ing_axi_aw_ready && !ing_axi_w_ready && !ing_axi_ar_ready);

  // A request on offer is held until it is taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_xbar_req_valid && !xbar_ing_req_ready |=>
      ing_xbar_req_valid && $stable(
      ing_xbar_req_flit
  ) && $stable(
      ing_xbar_req_slice
  ));

  // Every request goes to the slice of its line
  a_req_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_xbar_req_valid |-> ing_xbar_req_slice == slice_of(
      ing_xbar_req_flit.hdr.la
  ));

  // The second flit of a write follows its first with the same header
  a_write_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_xbar_req_valid && second_due_q |->
      ing_xbar_req_flit.half && ing_xbar_req_flit.last && (ing_xbar_req_flit.hdr == first_hdr_q));
  a_no_stray_second :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_xbar_req_valid && !second_due_q && (ing_xbar_req_flit.hdr.kind != OP_ATOMIC) |->
      !ing_xbar_req_flit.half);

  // An atomic is one aligned flit in the half of its operand
  a_atomic_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_xbar_req_valid && (ing_xbar_req_flit.hdr.kind == OP_ATOMIC) |->
      ing_xbar_req_flit.last && !ing_xbar_req_flit.hdr.full &&
      (ing_xbar_req_flit.half == req_amo.offset[LINE_OFF_W-1]) &&
      (req_amo.op inside {AMO_ADD, AMO_SMAX, AMO_UMAX}) &&
      ((req_amo.offset & ((6'd1 << req_amo.size) - 6'd1)) == '0) &&
      (ing_xbar_req_flit.strb == amo_strb));
  // An atomic carries a legal mode whose lanes fit in its 2^size bytes
  a_atomic_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_xbar_req_valid && (ing_xbar_req_flit.hdr.kind == OP_ATOMIC) |->
      (req_amo.mode.lane_w != 2'd3) && (req_amo.mode.add_mode != 2'd3) &&
      (req_amo.size >= req_amo.mode.lane_w));
  a_full_means_all_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_xbar_req_valid && (ing_xbar_req_flit.hdr.kind == OP_WRITE) &&
      ing_xbar_req_flit.hdr.full |-> (ing_xbar_req_flit.strb == '1));

  // A read visit takes its slot together with its flit
  a_read_slot_with_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_rd_valid && trk_ing_rd_ready && !ing_trk_rd.err |->
      req_fire && req_slot && (ing_xbar_req_flit.hdr.rd_tag == trk_ing_rd_slot) &&
      (ing_trk_rd.amo == (ing_xbar_req_flit.hdr.kind == OP_ATOMIC)));
  a_read_flit_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_fire && req_slot |-> ing_trk_rd_valid && trk_ing_rd_ready && !ing_trk_rd.err);
  a_visit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    visit_valid && !visit_take |=> visit_valid && $stable(
      visit
  ) && $stable(
      visit_la
  ) && $stable(
      visit_part
  ));
  a_visit_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_rd_valid |-> (ing_trk_rd.beats != '0) && (ing_trk_rd.beats <= 7'd64));

  // Visits are reported only for open write entries
  a_report_open_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_wvisit_valid |-> entry_open_q[ing_trk_wvisit.entry]);
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_wr_valid && trk_ing_wr_ready |-> !entry_open_q[trk_ing_wr_entry]);

  // WLAST marks the last beat that AWLEN gives
  a_wlast_matches_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    skid_w_pop |-> (skid_w_last == burst_last_beat));

  // cover points

  localparam int AHEAD_W = 8;

  logic                             visit_open_q;
  logic        [        LA_W-1:0]   visit_first_la_q;
  logic signed [     AHEAD_W-1:0]   aw_lead_q;
  logic                             aw_fire;
  logic                             w_fire;

  assign aw_fire = axi_ing_aw_valid && ing_axi_aw_ready;
  assign w_fire  = axi_ing_w_valid && ing_axi_w_ready;

  // Track the first line of each read burst, and AW bursts not yet closed by WLAST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_open_q     <= 1'b0;
      visit_first_la_q <= '0;
      aw_lead_q        <= '0;
    end else begin
      if (visit_take) begin
        visit_open_q <= !visit.last;
        if (!visit_open_q) begin
          visit_first_la_q <= visit_la;
        end
      end
      aw_lead_q <= aw_lead_q + AHEAD_W'(aw_fire) - AHEAD_W'(w_fire && axi_ing_w.last);
    end
  end

  c_wrap_revisit :
  cover property (@(posedge clk) disable iff (!rst_n)
    visit_take && visit_open_q && (visit.burst == BURST_WRAP) && (visit_la == visit_first_la_q));

  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && !aw_fire && (aw_lead_q <= 0));

endmodule

bind frb_axi_ingress frb_axi_ingress_chk u_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .top_ing_ready_en    (top_ing_ready_en),
    .axi_ing_aw_valid    (axi_ing_aw_valid),
    .ing_axi_aw_ready    (ing_axi_aw_ready),
    .axi_ing_aw          (axi_ing_aw),
    .axi_ing_w_valid     (axi_ing_w_valid),
    .ing_axi_w_ready     (ing_axi_w_ready),
    .axi_ing_w           (axi_ing_w),
    .axi_ing_ar_valid    (axi_ing_ar_valid),
    .ing_axi_ar_ready    (ing_axi_ar_ready),
    .axi_ing_ar          (axi_ing_ar),
    .ing_trk_rd_valid    (ing_trk_rd_valid),
    .trk_ing_rd_ready    (trk_ing_rd_ready),
    .trk_ing_rd_slot     (trk_ing_rd_slot),
    .ing_trk_rd          (ing_trk_rd),
    .ing_trk_wr_valid    (ing_trk_wr_valid),
    .trk_ing_wr_ready    (trk_ing_wr_ready),
    .trk_ing_wr_entry    (trk_ing_wr_entry),
    .ing_trk_wvisit_valid(ing_trk_wvisit_valid),
    .ing_trk_wvisit      (ing_trk_wvisit),
    .ing_xbar_req_valid  (ing_xbar_req_valid),
    .xbar_ing_req_ready  (xbar_ing_req_ready),
    .ing_xbar_req_slice  (ing_xbar_req_slice),
    .ing_xbar_req_flit   (ing_xbar_req_flit),
    .skid_w_pop          (skid_w_pop),
    .skid_w_last         (skid_w.last),
    .burst_last_beat     (u_wgather.beat_last),
    .visit_valid         (visit_valid),
    .visit_take          (visit_take),
    .visit               (visit),
    .visit_la            (visit_la),
    .visit_part          (visit_part)
);
