// AXI response order tracker

module frb_order_tracker
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read visits from the ingress
    input  logic                     ing_trk_rd_valid,
    output logic                     trk_ing_rd_ready,
    output logic      [RD_TAG_W-1:0] trk_ing_rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */  // the burst type is carried by the wrap mask
    input  rd_visit_t                ing_trk_rd,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write bursts and visits from the ingress
    input  logic                     ing_trk_wr_valid,
    output logic                     trk_ing_wr_ready,
    output logic      [WR_TAG_W-1:0] trk_ing_wr_entry,
    input  wr_burst_t                ing_trk_wr,
    input  logic                     ing_trk_wvisit_valid,
    input  wr_visit_t                ing_trk_wvisit,

    // Slice responses, always accepted
    input logic xbar_trk_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // routed on dst already, and slots count their own beats
    input rsp_t xbar_trk_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI read data and write response
    output logic   trk_axi_r_valid,
    input  logic   axi_trk_r_ready,
    output axi_r_t trk_axi_r,
    output logic   trk_axi_b_valid,
    input  logic   axi_trk_b_ready,
    output axi_b_t trk_axi_b
);

  localparam int LEFT_W = 6;
  localparam int WRAP_W = 3;
  localparam int VISITS_W = 8;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
    logic                last;
    logic                zero;
  } beat_meta_t;

  // Read slots
  logic       [  RD_SLOTS-1:0]                 slot_valid_q;
  logic       [  RD_SLOTS-1:0][  AXI_ID_W-1:0] slot_id_q;
  logic       [  RD_SLOTS-1:0][LINE_OFF_W-1:0] slot_offset_q;
  logic       [  RD_SLOTS-1:0][           2:0] slot_size_q;
  logic       [  RD_SLOTS-1:0][    WRAP_W-1:0] slot_wrap_q;
  logic       [  RD_SLOTS-1:0][    LEFT_W-1:0] slot_left_q;
  logic       [  RD_SLOTS-1:0]                 slot_last_q;
  logic       [  RD_SLOTS-1:0]                 slot_err_q;
  axi_resp_e  [  RD_SLOTS-1:0]                 slot_resp_q;
  logic       [  RD_SLOTS-1:0][    HALVES-1:0] slot_arrived_q;
  logic       [  RD_SLOTS-1:0]                 slot_wait_q;
  logic       [  RD_SLOTS-1:0][  RD_TAG_W-1:0] slot_wait_slot_q;
  logic       [  RD_SLOTS-1:0]                 slot_tail_q;
  logic       [  RD_SLOTS-1:0]                 slot_sent_q;
  logic       [  RD_SLOTS-1:0]                 slot_amo_q;

  // Read slot allocation
  logic       [  RD_TAG_W-1:0]                 alloc_slot;
  logic                                        offer_valid_q;
  logic       [  RD_TAG_W-1:0]                 offer_slot_q;
  logic                                        offer_next_valid;
  logic       [  RD_TAG_W-1:0]                 offer_next;
  logic                                        alloc_fire;
  logic       [  RD_SLOTS-1:0]                 alloc_match;
  logic                                        alloc_wait;
  logic                                        alloc_wait_live;
  logic       [  RD_TAG_W-1:0]                 alloc_wait_slot;
  logic       [    WRAP_W-1:0]                 alloc_wrap;

  // Slice responses
  logic                                        rsp_data;
  logic                                        rsp_ack;
  logic                                        rsp_wr_ack;
  logic       [  RD_TAG_W-1:0]                 rsp_slot;
  logic                                        rsp_error;

  // Beat selection
  logic       [  RD_SLOTS-1:0]                 slot_need_half;
  logic       [  RD_SLOTS-1:0]                 slot_ready;
  logic       [  RD_SLOTS-1:0]                 slot_grant;
  logic                                        cur_valid_q;
  logic       [  RD_TAG_W-1:0]                 cur_slot_q;
  logic                                        sel_valid;
  logic       [  RD_TAG_W-1:0]                 sel_slot;
  logic                                        sel_need_half;
  logic                                        sel_from_ram;
  logic                                        sel_bypass;
  logic                                        sel_zero;
  logic                                        new_bypass;
  logic       [LINE_OFF_W-1:0]                 sel_aligned;
  logic       [LINE_OFF_W-1:0]                 sel_step;
  logic       [LINE_OFF_W-1:0]                 sel_next_offset;
  logic       [LINE_OFF_W-1:0]                 sel_wrap_mask;
  logic                                        sel_done;
  beat_meta_t                                  sel_meta;
  logic                                        issue;
  logic                                        issue_slow;
  logic                                        issue_fast;
  logic                                        release_slot;

  // Beat pipeline and R queue
  logic                                        pend_valid_q;
  logic                                        pend_push;
  logic                                        pend_hold;
  logic                                        pend_held_q;
  logic       [    DATA_W-1:0]                 pend_data_q;
  logic       [    DATA_W-1:0]                 pend_data;
  logic                                        pend_free;
  logic                                        r_room;
  beat_meta_t                                  pend_meta_q;
  logic       [    DATA_W-1:0]                 ram_rdata;
  logic                                        r_push;
  axi_r_t                                      r_push_data;
  logic                                        r_valid_q;
  axi_r_t                                      r_q;
  axi_b_t                                      b_pop_data;

  // Write entries
  logic       [WR_ENTRIES-1:0]                 entry_valid_q;
  logic       [WR_ENTRIES-1:0][  AXI_ID_W-1:0] entry_id_q;
  logic       [WR_ENTRIES-1:0]                 entry_err_q;
  logic       [WR_ENTRIES-1:0]                 entry_no_ack_q;
  logic       [WR_ENTRIES-1:0][  VISITS_W-1:0] entry_open_q;
  logic       [WR_ENTRIES-1:0]                 entry_sent_q;
  logic       [WR_ENTRIES-1:0]                 entry_wait_q;
  logic       [WR_ENTRIES-1:0][  WR_TAG_W-1:0] entry_wait_entry_q;
  logic       [WR_ENTRIES-1:0]                 entry_tail_q;
  logic       [  WR_TAG_W-1:0]                 entry_alloc;
  logic                                        entry_alloc_fire;
  logic       [WR_ENTRIES-1:0]                 entry_match;
  logic                                        entry_alloc_wait;
  logic       [  WR_TAG_W-1:0]                 entry_alloc_wait_entry;
  logic       [WR_ENTRIES-1:0]                 entry_report;
  logic       [WR_ENTRIES-1:0]                 entry_ack;
  logic       [WR_ENTRIES-1:0]                 entry_done;
  logic       [WR_ENTRIES-1:0]                 entry_grant;
  logic       [  WR_TAG_W-1:0]                 b_entry;
  logic                                        b_push;
  logic                                        b_push_ready;
  axi_b_t                                      b_push_data;

  // Offer a free slot from a register, so the slot on offer never changes
  // while the ingress holds a flit that carries it
  always_comb begin
    offer_next = '0;
    offer_next_valid = 1'b0;
    for (int s = RD_SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid_q[s] && !(alloc_fire && (alloc_slot == RD_TAG_W'(s)))) begin
        offer_next = RD_TAG_W'(s);
        offer_next_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_slot_q  <= '0;
    end else if (!offer_valid_q || alloc_fire) begin
      offer_valid_q <= offer_next_valid;
      offer_slot_q  <= offer_next;
    end
  end

  assign alloc_slot = offer_slot_q;
  assign trk_ing_rd_ready = offer_valid_q;
  assign trk_ing_rd_slot = offer_slot_q;
  assign alloc_fire = ing_trk_rd_valid && trk_ing_rd_ready;

  // Chain the new slot behind the youngest slot of its ID. An ID has at
  // most one tail, so the match is encoded with an OR. A slot that leaves
  // in this cycle is no longer waited for.
  always_comb begin
    alloc_wait_slot = '0;
    for (int s = 0; s < RD_SLOTS; s++) begin
      alloc_match[s]  = slot_valid_q[s] && slot_tail_q[s] && (slot_id_q[s] == ing_trk_rd.id);
      alloc_wait_slot = alloc_wait_slot | (alloc_match[s] ? RD_TAG_W'(s) : '0);
    end
    alloc_wait = |alloc_match;
    alloc_wait_live = alloc_wait && !(release_slot && (alloc_wait_slot == sel_slot));
  end

  // Store the wrap mask, always 2^k - 1, as its number of ones k
  always_comb begin
    alloc_wrap = '0;
    for (int b = 0; b < LINE_OFF_W; b++) begin
      if (ing_trk_rd.wrap_mask[b]) begin
        alloc_wrap = WRAP_W'(b + 1);
      end
    end
  end

  // Decode slice responses
  assign rsp_data = xbar_trk_rsp_valid && xbar_trk_rsp.is_data;
  assign rsp_ack = xbar_trk_rsp_valid && !xbar_trk_rsp.is_data;
  assign rsp_slot = xbar_trk_rsp.rd_tag;
  assign rsp_error = (xbar_trk_rsp.resp != RESP_OKAY);

  // The one beat of an AtomicLoad also acknowledges its write entry
  assign rsp_wr_ack = rsp_ack || (rsp_data && slot_amo_q[rsp_slot]);

  // Find the slots whose next beat can go
  always_comb begin
    for (int s = 0; s < RD_SLOTS; s++) begin
      slot_need_half[s] = slot_offset_q[s][LINE_OFF_W-1];
      slot_ready[s] = slot_valid_q[s] && !slot_sent_q[s] && !slot_wait_q[s] &&
          (slot_err_q[s] || slot_arrived_q[s][slot_need_half[s]]);
    end
  end

  frb_rr_arb #(
      .N(RD_SLOTS)
  ) u_slot_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (slot_ready),
      .advance(issue && !cur_valid_q),
      .grant  (slot_grant)
  );

  // A response that fills the half a waiting slot needs goes straight to R
  assign new_bypass = rsp_data && slot_valid_q[rsp_slot] && !slot_sent_q[rsp_slot] &&
      !slot_wait_q[rsp_slot] &&
      !slot_err_q[rsp_slot] && (slot_need_half[rsp_slot] == xbar_trk_rsp.half);

  // Choose the slot for this cycle
  always_comb begin
    sel_valid = 1'b0;
    sel_slot  = '0;
    if (cur_valid_q) begin
      sel_valid = 1'b1;
      sel_slot  = cur_slot_q;
    end else if (|slot_ready) begin
      sel_valid = 1'b1;
      for (int s = 0; s < RD_SLOTS; s++) begin
        if (slot_grant[s]) begin
          sel_slot = RD_TAG_W'(s);
        end
      end
    end else if (new_bypass) begin
      sel_valid = 1'b1;
      sel_slot  = rsp_slot;
    end
  end

  assign sel_need_half = slot_need_half[sel_slot];
  assign sel_zero = slot_err_q[sel_slot];
  assign sel_from_ram = !sel_zero && slot_arrived_q[sel_slot][sel_need_half];
  assign sel_bypass = !sel_zero && !sel_from_ram && !pend_valid_q && rsp_data &&
      (rsp_slot == sel_slot) && (xbar_trk_rsp.half == sel_need_half);

  // Load the R register when it is empty or being taken. A beat read from
  // the RAM that cannot move on is kept in a register of its own, because the
  // macros keep read data for one cycle only.
  assign r_room = !r_valid_q || axi_trk_r_ready;
  assign pend_push = pend_valid_q && r_room;
  assign pend_hold = pend_valid_q && !r_room;
  assign pend_free = !pend_valid_q || pend_push;
  assign issue_slow = sel_valid && (sel_zero || sel_from_ram) && pend_free;
  assign issue_fast = sel_valid && sel_bypass && r_room;
  assign issue = issue_slow || issue_fast;

  // Step the beat address, wrapping inside the visit
  assign sel_aligned = slot_offset_q[sel_slot] &
      ~LINE_OFF_W'((7'd1 << slot_size_q[sel_slot]) - 7'd1);
  assign sel_step = LINE_OFF_W'(7'd1 << slot_size_q[sel_slot]);
  assign sel_wrap_mask = LINE_OFF_W'((7'd1 << slot_wrap_q[sel_slot]) - 7'd1);
  assign sel_next_offset = (slot_offset_q[sel_slot] & ~sel_wrap_mask) |
      ((sel_aligned + sel_step) & sel_wrap_mask);
  assign sel_done = (slot_left_q[sel_slot] == '0);
  assign release_slot = issue && sel_done;

  always_comb begin
    sel_meta.id   = slot_id_q[sel_slot];
    sel_meta.last = sel_done && slot_last_q[sel_slot];
    sel_meta.zero = sel_zero;
    if (sel_zero) begin
      sel_meta.resp = RESP_SLVERR;
    end else if (sel_bypass && rsp_error) begin
      sel_meta.resp = xbar_trk_rsp.resp;
    end else begin
      sel_meta.resp = slot_resp_q[sel_slot];
    end
  end

  // Stream the chosen slot until its visit is out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_slot_q  <= '0;
    end else if (issue) begin
      cur_valid_q <= !sel_done;
      cur_slot_q  <= sel_slot;
    end
  end

  // Update the read slots. A slot whose beats are all out stays allocated
  // until both halves have come in, because a visit that reads one half
  // still receives the other from its slice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q     <= '0;
      slot_id_q        <= '0;
      slot_offset_q    <= '0;
      slot_size_q      <= '0;
      slot_wrap_q      <= '0;
      slot_left_q      <= '0;
      slot_last_q      <= '0;
      slot_err_q       <= '0;
      slot_resp_q      <= '{default: RESP_OKAY};
      slot_arrived_q   <= '0;
      slot_wait_q      <= '0;
      slot_wait_slot_q <= '0;
      slot_tail_q      <= '0;
      slot_sent_q      <= '0;
      slot_amo_q       <= '0;
    end else begin
      for (int s = 0; s < RD_SLOTS; s++) begin
        if (slot_valid_q[s] && slot_sent_q[s] && (slot_err_q[s] || (&slot_arrived_q[s]))) begin
          slot_valid_q[s] <= 1'b0;
        end
        if (release_slot && (slot_wait_slot_q[s] == sel_slot)) begin
          slot_wait_q[s] <= 1'b0;
        end
        if (alloc_fire && alloc_match[s]) begin
          slot_tail_q[s] <= 1'b0;
        end
      end
      if (rsp_data) begin
        slot_arrived_q[rsp_slot][xbar_trk_rsp.half] <= 1'b1;
        if (rsp_error) begin
          slot_resp_q[rsp_slot] <= xbar_trk_rsp.resp;
        end
      end
      if (issue) begin
        slot_offset_q[sel_slot] <= sel_next_offset;
        slot_left_q[sel_slot]   <= slot_left_q[sel_slot] - 1'b1;
        if (sel_done) begin
          slot_sent_q[sel_slot] <= 1'b1;
          slot_tail_q[sel_slot] <= 1'b0;
        end
      end
      if (alloc_fire) begin
        slot_valid_q[alloc_slot]   <= 1'b1;
        slot_id_q[alloc_slot]      <= ing_trk_rd.id;
        slot_offset_q[alloc_slot]  <= ing_trk_rd.offset;
        slot_size_q[alloc_slot]    <= ing_trk_rd.size;
        slot_wrap_q[alloc_slot]    <= alloc_wrap;
        slot_left_q[alloc_slot]    <= LEFT_W'(ing_trk_rd.beats - 1'b1);
        slot_last_q[alloc_slot]    <= ing_trk_rd.last;
        slot_err_q[alloc_slot]     <= ing_trk_rd.err;
        slot_resp_q[alloc_slot]    <= RESP_OKAY;
        slot_amo_q[alloc_slot]     <= ing_trk_rd.amo;
        slot_arrived_q[alloc_slot] <= '0;
        // An AtomicLoad gets only the half that holds its operand
        if (ing_trk_rd.amo) begin
          slot_arrived_q[alloc_slot][!ing_trk_rd.offset[LINE_OFF_W-1]] <= 1'b1;
        end
        slot_wait_q[alloc_slot]      <= alloc_wait_live;
        slot_wait_slot_q[alloc_slot] <= alloc_wait_slot;
        slot_tail_q[alloc_slot]      <= 1'b1;
        slot_sent_q[alloc_slot]      <= 1'b0;
      end
    end
  end

  // Hold the response beats, one row a half
  frb_ram_1r1w #(
      .DEPTH(RD_SLOTS * HALVES),
      .WIDTH(DATA_W)
  ) u_rsp_ram (
      .clk  (clk),
      .re   (issue_slow && !sel_zero),
      .raddr({sel_slot, sel_need_half}),
      .rdata(ram_rdata),
      .we   (rsp_data),
      .waddr({rsp_slot, xbar_trk_rsp.half}),
      .wdata(xbar_trk_rsp.data),
      .wmask('1)
  );

  // Carry the beat through the RAM read until it is queued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_held_q  <= 1'b0;
    end else begin
      if (pend_free) begin
        pend_valid_q <= issue_slow;
      end
      pend_held_q <= pend_hold;
    end
  end

  // Capture the waiting beat in the cycle its read data is valid
  always_ff @(posedge clk) begin
    if (pend_hold && !pend_held_q) begin
      pend_data_q <= ram_rdata;
    end
  end

  assign pend_data = pend_held_q ? pend_data_q : ram_rdata;

  always_ff @(posedge clk) begin
    if (issue_slow) begin
      pend_meta_q <= sel_meta;
    end
  end

  // Send R beats from a register
  assign r_push = pend_push || issue_fast;

  always_comb begin
    if (pend_valid_q) begin
      r_push_data.id   = pend_meta_q.id;
      r_push_data.data = pend_meta_q.zero ? '0 : pend_data;
      r_push_data.resp = pend_meta_q.resp;
      r_push_data.last = pend_meta_q.last;
    end else begin
      r_push_data.id   = sel_meta.id;
      r_push_data.data = xbar_trk_rsp.data;
      r_push_data.resp = sel_meta.resp;
      r_push_data.last = sel_meta.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (r_room) begin
      r_valid_q <= r_push;
    end
  end

  always_ff @(posedge clk) begin
    if (r_push) begin
      r_q <= r_push_data;
    end
  end

  // Drive RESP and LAST low while no beat is offered. The R register has no
  // reset, and these outputs must be known from reset on.
  always_comb begin
    trk_axi_r = r_q;
    if (!r_valid_q) begin
      trk_axi_r.resp = RESP_OKAY;
      trk_axi_r.last = 1'b0;
    end
  end

  assign trk_axi_r_valid = r_valid_q;

  // Offer the lowest free write entry
  always_comb begin
    entry_alloc = '0;
    for (int e = WR_ENTRIES - 1; e >= 0; e--) begin
      if (!entry_valid_q[e]) begin
        entry_alloc = WR_TAG_W'(e);
      end
    end
  end

  assign trk_ing_wr_ready = !(&entry_valid_q);
  assign trk_ing_wr_entry = entry_alloc;
  assign entry_alloc_fire = ing_trk_wr_valid && trk_ing_wr_ready;

  always_comb begin
    entry_alloc_wait_entry = '0;
    for (int e = 0; e < WR_ENTRIES; e++) begin
      entry_match[e] = entry_valid_q[e] && entry_tail_q[e] &&
          (entry_id_q[e] == ing_trk_wr.id) && !(b_push && (b_entry == WR_TAG_W'(e)));
      if (entry_match[e]) begin
        entry_alloc_wait_entry = WR_TAG_W'(e);
      end
    end
    entry_alloc_wait = |entry_match;
  end

  // Count visits sent and acknowledged; an error burst sends none to the slices
  always_comb begin
    for (int e = 0; e < WR_ENTRIES; e++) begin
      entry_report[e] = ing_trk_wvisit_valid && (ing_trk_wvisit.entry == WR_TAG_W'(e)) &&
          !entry_no_ack_q[e];
      entry_ack[e] = rsp_wr_ack && (xbar_trk_rsp.wr_tag == WR_TAG_W'(e));
    end
  end

  // Send B once every visit of the burst is acknowledged
  always_comb begin
    for (int e = 0; e < WR_ENTRIES; e++) begin
      entry_done[e] = entry_valid_q[e] && !entry_wait_q[e] && entry_sent_q[e] &&
          (entry_open_q[e] == '0);
    end
  end

  frb_rr_arb #(
      .N(WR_ENTRIES)
  ) u_entry_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (entry_done),
      .advance(b_push),
      .grant  (entry_grant)
  );

  always_comb begin
    b_entry = '0;
    for (int e = 0; e < WR_ENTRIES; e++) begin
      if (entry_grant[e]) begin
        b_entry = WR_TAG_W'(e);
      end
    end
  end

  assign b_push = (|entry_done) && b_push_ready;
  assign b_push_data.id = entry_id_q[b_entry];
  assign b_push_data.resp = entry_err_q[b_entry] ? RESP_SLVERR : RESP_OKAY;

  /* verilator lint_off PINCONNECTEMPTY */  // the fill level is not needed
  frb_fifo #(
      .T    (axi_b_t),
      .DEPTH(2)
  ) u_b_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(b_push),
      .push_ready(b_push_ready),
      .push_data (b_push_data),
      .pop_valid (trk_axi_b_valid),
      .pop_ready (axi_trk_b_ready),
      .pop_data  (b_pop_data),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Drive BRESP low while no response is offered, because queue entries have no reset
  always_comb begin
    trk_axi_b = b_pop_data;
    if (!trk_axi_b_valid) begin
      trk_axi_b.resp = RESP_OKAY;
    end
  end

  // Update the write entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q      <= '0;
      entry_id_q         <= '0;
      entry_err_q        <= '0;
      entry_no_ack_q     <= '0;
      entry_open_q       <= '0;
      entry_sent_q       <= '0;
      entry_wait_q       <= '0;
      entry_wait_entry_q <= '0;
      entry_tail_q       <= '0;
    end else begin
      for (int e = 0; e < WR_ENTRIES; e++) begin
        if (b_push && (entry_wait_entry_q[e] == b_entry)) begin
          entry_wait_q[e] <= 1'b0;
        end
        if (entry_alloc_fire && entry_match[e]) begin
          entry_tail_q[e] <= 1'b0;
        end
        if (entry_report[e] && !entry_ack[e]) begin
          entry_open_q[e] <= entry_open_q[e] + 1'b1;
        end else if (entry_ack[e] && !entry_report[e]) begin
          entry_open_q[e] <= entry_open_q[e] - 1'b1;
        end
      end
      if (ing_trk_wvisit_valid && ing_trk_wvisit.last) begin
        entry_sent_q[ing_trk_wvisit.entry] <= 1'b1;
      end
      if (rsp_wr_ack && rsp_error) begin
        entry_err_q[xbar_trk_rsp.wr_tag] <= 1'b1;
      end
      if (b_push) begin
        entry_valid_q[b_entry] <= 1'b0;
        entry_tail_q[b_entry]  <= 1'b0;
      end
      if (entry_alloc_fire) begin
        entry_valid_q[entry_alloc]      <= 1'b1;
        entry_id_q[entry_alloc]         <= ing_trk_wr.id;
        entry_err_q[entry_alloc]        <= ing_trk_wr.err;
        entry_no_ack_q[entry_alloc]     <= ing_trk_wr.err;
        entry_open_q[entry_alloc]       <= '0;
        entry_sent_q[entry_alloc]       <= 1'b0;
        entry_wait_q[entry_alloc]       <= entry_alloc_wait;
        entry_wait_entry_q[entry_alloc] <= entry_alloc_wait_entry;
        entry_tail_q[entry_alloc]       <= 1'b1;
      end
    end
  end

endmodule
