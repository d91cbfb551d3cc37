// AXI5 ingress

module frb_axi_ingress
  import frb_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // kept for the atomic unit
    parameter int PORT = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    // Held low until every slice has finished its reset walk
    input logic top_ing_ready_en,

    // AXI write address, write data and read address
    input  logic    axi_ing_aw_valid,
    output logic    ing_axi_aw_ready,
    input  axi_aw_t axi_ing_aw,
    input  logic    axi_ing_w_valid,
    output logic    ing_axi_w_ready,
    input  axi_w_t  axi_ing_w,
    input  logic    axi_ing_ar_valid,
    output logic    ing_axi_ar_ready,
    input  axi_ar_t axi_ing_ar,

    // Order tracker: read visits
    output logic                     ing_trk_rd_valid,
    input  logic                     trk_ing_rd_ready,
    input  logic      [RD_TAG_W-1:0] trk_ing_rd_slot,
    output rd_visit_t                ing_trk_rd,

    // Order tracker: write bursts and their visits
    output logic                     ing_trk_wr_valid,
    input  logic                     trk_ing_wr_ready,
    input  logic      [WR_TAG_W-1:0] trk_ing_wr_entry,
    output wr_burst_t                ing_trk_wr,
    output logic                     ing_trk_wvisit_valid,
    output wr_visit_t                ing_trk_wvisit,

    // Line ops to the crossbar
    output logic                    ing_xbar_req_valid,
    input  logic                    xbar_ing_req_ready,
    output logic      [SLICE_W-1:0] ing_xbar_req_slice,
    output req_flit_t               ing_xbar_req_flit,

    // Lane modes for the atomic checks
    input part_mode_t [NUM_PARTS-1:0] regs_ing_part_mode
);

  axi_aw_t                  skid_aw;
  logic                     skid_aw_valid;
  logic                     skid_aw_pop;
  axi_w_t                   skid_w;
  logic                     skid_w_valid;
  logic                     skid_w_pop;
  axi_ar_t                  skid_ar;
  logic                     skid_ar_valid;
  logic                     skid_ar_pop;
  logic                     aw_push_ready;
  logic                     w_push_ready;
  logic                     ar_push_ready;

  logic                     atom_valid;
  logic                     atom_pop;
  logic      [AXI_ID_W-1:0] atom_id;
  logic      [ AXI_LEN_W:0] atom_beats;

  logic                     visit_valid;
  logic                     visit_take;
  rd_visit_t                visit;
  logic      [    LA_W-1:0] visit_la;
  logic      [  PART_W-1:0] visit_part;

  logic                     wr_flit_valid;
  logic                     wr_flit_take;
  logic                     wr_flit_second;
  logic                     wr_flit_slot;
  logic                     wgather_valid;
  req_flit_t                wgather_flit;
  rd_visit_t                amo_visit;
  req_flit_t                wr_flit;
  req_flit_t                rd_flit;
  logic                     amo_slot_pick;

  logic                     rd_flit_valid;
  logic                     pick_write;
  logic                     hold_q;
  logic                     hold_write_q;
  logic                     prefer_write_q;
  logic                     req_fire;

  // Skid buffers, closed until the slices are ready
  /* verilator lint_off PINCONNECTEMPTY */  // the fill level is not needed
  frb_fifo #(
      .T    (axi_aw_t),
      .DEPTH(2)
  ) u_aw_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(axi_ing_aw_valid && top_ing_ready_en),
      .push_ready(aw_push_ready),
      .push_data (axi_ing_aw),
      .pop_valid (skid_aw_valid),
      .pop_ready (skid_aw_pop),
      .pop_data  (skid_aw),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */  // the fill level is not needed
  frb_fifo #(
      .T    (axi_w_t),
      .DEPTH(2)
  ) u_w_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(axi_ing_w_valid && top_ing_ready_en),
      .push_ready(w_push_ready),
      .push_data (axi_ing_w),
      .pop_valid (skid_w_valid),
      .pop_ready (skid_w_pop),
      .pop_data  (skid_w),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */  // the fill level is not needed
  frb_fifo #(
      .T    (axi_ar_t),
      .DEPTH(2)
  ) u_ar_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(axi_ing_ar_valid && top_ing_ready_en),
      .push_ready(ar_push_ready),
      .push_data (axi_ing_ar),
      .pop_valid (skid_ar_valid),
      .pop_ready (skid_ar_pop),
      .pop_data  (skid_ar),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ing_axi_aw_ready = top_ing_ready_en && aw_push_ready;
  assign ing_axi_w_ready  = top_ing_ready_en && w_push_ready;
  assign ing_axi_ar_ready = top_ing_ready_en && ar_push_ready;

  // Read bursts into line visits
  frb_ing_rsplit u_rsplit (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .skid_rsplit_ar_valid     (skid_ar_valid),
      .rsplit_skid_ar_pop       (skid_ar_pop),
      .skid_rsplit_ar           (skid_ar),
      .wgather_rsplit_atom_valid(atom_valid),
      .rsplit_wgather_atom_pop  (atom_pop),
      .wgather_rsplit_atom_id   (atom_id),
      .wgather_rsplit_atom_beats(atom_beats),
      .rsplit_ing_visit_valid   (visit_valid),
      .ing_rsplit_visit_take    (visit_take),
      .rsplit_ing_visit         (visit),
      .rsplit_ing_visit_la      (visit_la),
      .rsplit_ing_visit_part    (visit_part)
  );

  // Write bursts into gathered line images
  frb_ing_wgather u_wgather (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .skid_wgather_aw_valid    (skid_aw_valid),
      .wgather_skid_aw_pop      (skid_aw_pop),
      .skid_wgather_aw          (skid_aw),
      .skid_wgather_w_valid     (skid_w_valid),
      .wgather_skid_w_pop       (skid_w_pop),
      .skid_wgather_w           (skid_w),
      .wgather_trk_wr_valid     (ing_trk_wr_valid),
      .trk_wgather_wr_ready     (trk_ing_wr_ready),
      .trk_wgather_wr_entry     (trk_ing_wr_entry),
      .wgather_trk_wr           (ing_trk_wr),
      .wgather_trk_wvisit_valid (ing_trk_wvisit_valid),
      .wgather_trk_wvisit       (ing_trk_wvisit),
      .wgather_rsplit_atom_valid(atom_valid),
      .rsplit_wgather_atom_pop  (atom_pop),
      .wgather_rsplit_atom_id   (atom_id),
      .wgather_rsplit_atom_beats(atom_beats),
      .regs_wgather_part_mode   (regs_ing_part_mode),
      .wgather_ing_flit_valid   (wgather_valid),
      .ing_wgather_flit_take    (wr_flit_take),
      .wgather_ing_flit_second  (wr_flit_second),
      .wgather_ing_flit         (wgather_flit),
      .wgather_ing_flit_slot    (wr_flit_slot),
      .wgather_ing_amo_visit    (amo_visit)
  );

  // An AtomicLoad flit carries the read slot on offer, like a read flit
  assign wr_flit_valid = wgather_valid && (!wr_flit_slot || trk_ing_rd_ready);

  always_comb begin
    wr_flit = wgather_flit;
    if (wr_flit_slot) begin
      wr_flit.hdr.rd_tag = trk_ing_rd_slot;
    end
  end

  // Build the read flit around the slot on offer
  always_comb begin
    rd_flit            = '0;
    rd_flit.hdr.kind   = OP_READ;
    rd_flit.hdr.la     = visit_la;
    rd_flit.hdr.part   = visit_part;
    rd_flit.hdr.rd_tag = trk_ing_rd_slot;
    rd_flit.last       = 1'b1;
  end

  assign rd_flit_valid = visit_valid && !visit.err && trk_ing_rd_ready;

  // Share the request port between reads and writes. A choice that is on offer
  // is held until the crossbar takes it, and the second flit of a write always
  // follows its first.
  always_comb begin
    if (wr_flit_second) begin
      pick_write = 1'b1;
    end else if (hold_q) begin
      pick_write = hold_write_q;
    end else if (wr_flit_valid && rd_flit_valid) begin
      pick_write = prefer_write_q;
    end else begin
      pick_write = wr_flit_valid;
    end
  end

  assign ing_xbar_req_valid = pick_write ? wr_flit_valid : rd_flit_valid;
  assign ing_xbar_req_flit  = pick_write ? wr_flit : rd_flit;
  assign ing_xbar_req_slice = slice_of(ing_xbar_req_flit.hdr.la);
  assign req_fire           = ing_xbar_req_valid && xbar_ing_req_ready;
  assign wr_flit_take       = req_fire && pick_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q         <= 1'b0;
      hold_write_q   <= 1'b0;
      prefer_write_q <= 1'b0;
    end else begin
      hold_q       <= ing_xbar_req_valid && !xbar_ing_req_ready;
      hold_write_q <= pick_write;
      if (req_fire) begin
        prefer_write_q <= !pick_write;
      end
    end
  end

  // Take a read slot with the flit, or alone for an error burst. An error
  // burst waits while an AtomicLoad flit is offered, so that the slot in that
  // flit stays on offer until the crossbar takes it.
  assign amo_slot_pick = pick_write && wr_flit_slot;

  always_comb begin
    if (amo_slot_pick) begin
      ing_trk_rd_valid = wr_flit_valid && xbar_ing_req_ready;
      ing_trk_rd       = amo_visit;
    end else begin
      ing_trk_rd_valid = visit_valid && (visit.err ? !(wgather_valid && wr_flit_slot) :
          (!pick_write && xbar_ing_req_ready));
      ing_trk_rd       = visit;
    end
  end

  assign visit_take = ing_trk_rd_valid && trk_ing_rd_ready && !amo_slot_pick;

endmodule
