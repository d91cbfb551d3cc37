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

    // Partition modes for the atomic checks, carried in the ATOMIC op
    input part_mode_t [NUM_PARTS-1:0] regs_ing_part_mode
);

  logic                     aw_skid_valid_q;
  axi_aw_t                  aw_skid_q;
  axi_aw_t                  skid_aw;
  logic                     skid_aw_valid;
  logic                     skid_aw_pop;
  logic                     w_skid_valid_q;
  axi_w_t                   w_skid_q;
  axi_w_t                   skid_w;
  logic                     skid_w_valid;
  logic                     skid_w_pop;
  logic                     ar_skid_valid_q;
  axi_ar_t                  ar_skid_q;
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
  logic      [ SLICE_W-1:0] visit_slice;
  logic      [ SLICE_W-1:0] wr_flit_slice;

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

  // Hold one AW, with a ready from a flop. The burst registers behind it
  // take it as the previous burst ends, so only an atomic or a one-beat write
  // can see a gap, and a one-beat write needs two flits anyway.
  assign aw_push_ready = !aw_skid_valid_q;
  assign skid_aw_valid = aw_skid_valid_q;
  assign skid_aw       = aw_skid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_skid_valid_q <= 1'b0;
    end else if (aw_push_ready || skid_aw_pop) begin
      aw_skid_valid_q <= aw_push_ready && axi_ing_aw_valid && top_ing_ready_en;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_push_ready && axi_ing_aw_valid) begin
      aw_skid_q <= axi_ing_aw;
    end
  end

  // Hold one W beat and refill in the cycle it is taken. WREADY therefore
  // follows the image and the crossbar ready combinationally, which keeps
  // one beat a cycle with a single entry.
  assign w_push_ready = !skid_w_valid || skid_w_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_skid_valid_q <= 1'b0;
    end else if (w_push_ready) begin
      w_skid_valid_q <= axi_ing_w_valid && top_ing_ready_en;
    end
  end

  always_ff @(posedge clk) begin
    if (w_push_ready && axi_ing_w_valid) begin
      w_skid_q <= axi_ing_w;
    end
  end

  assign skid_w_valid  = w_skid_valid_q;
  assign skid_w        = w_skid_q;

  // Hold one AR, with a ready from a flop. A READ brings two response beats,
  // so the gap after a one-visit read costs no R bandwidth.
  assign ar_push_ready = !ar_skid_valid_q;
  assign skid_ar_valid = ar_skid_valid_q;
  assign skid_ar       = ar_skid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_skid_valid_q <= 1'b0;
    end else if (ar_push_ready || skid_ar_pop) begin
      ar_skid_valid_q <= ar_push_ready && axi_ing_ar_valid && top_ing_ready_en;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_push_ready && axi_ing_ar_valid) begin
      ar_skid_q <= axi_ing_ar;
    end
  end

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
      .rsplit_ing_visit_part    (visit_part),
      .rsplit_ing_visit_slice   (visit_slice)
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
      .wgather_ing_flit_slice   (wr_flit_slice),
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
  assign ing_xbar_req_slice = pick_write ? wr_flit_slice : visit_slice;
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
      ing_trk_rd = visit;
    end
  end

  assign visit_take = ing_trk_rd_valid && trk_ing_rd_ready && !amo_slot_pick;

endmodule
