// Write burst gatherer

module frb_ing_wgather
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write address and data from the skid buffers
    input  logic    skid_wgather_aw_valid,
    output logic    wgather_skid_aw_pop,
    /* verilator lint_off UNUSEDSIGNAL */  // lock, cache, prot and qos change nothing here
    input  axi_aw_t skid_wgather_aw,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    skid_wgather_w_valid,
    output logic    wgather_skid_w_pop,
    /* verilator lint_off UNUSEDSIGNAL */  // WLAST is implied by AWLEN
    input  axi_w_t  skid_wgather_w,
    /* verilator lint_on UNUSEDSIGNAL */

    // Partition modes: an atomic is checked against one and carries it
    input part_mode_t [NUM_PARTS-1:0] regs_wgather_part_mode,

    // Order tracker: write entries and visit reports
    output logic                     wgather_trk_wr_valid,
    input  logic                     trk_wgather_wr_ready,
    input  logic      [WR_TAG_W-1:0] trk_wgather_wr_entry,
    output wr_burst_t                wgather_trk_wr,
    output logic                     wgather_trk_wvisit_valid,
    output wr_visit_t                wgather_trk_wvisit,

    // Read beats owed by an atomic
    output logic                wgather_rsplit_atom_valid,
    input  logic                rsplit_wgather_atom_pop,
    output logic [AXI_ID_W-1:0] wgather_rsplit_atom_id,
    output logic [ AXI_LEN_W:0] wgather_rsplit_atom_beats,

    // Write flits, half 0 then half 1, or one ATOMIC flit. An AtomicLoad
    // flit also needs a read slot for the visit it offers.
    output logic                    wgather_ing_flit_valid,
    input  logic                    ing_wgather_flit_take,
    output logic                    wgather_ing_flit_second,
    output req_flit_t               wgather_ing_flit,
    output logic      [SLICE_W-1:0] wgather_ing_flit_slice,
    output logic                    wgather_ing_flit_slot,
    output rd_visit_t               wgather_ing_amo_visit
);

  localparam int BEATS_W = AXI_LEN_W + 1;
  localparam int BYTES_W = 15;
  localparam logic [ATOP_W-1:0] ATOP_COMPARE = 6'h31;
  localparam int HALF_OFF_W = LINE_OFF_W - 1;

  // Current burst
  logic                       burst_valid_q;
  logic     [     ADDR_W-1:0] burst_addr_q;
  logic     [    BEATS_W-1:0] burst_left_q;
  logic     [            2:0] burst_size_q;
  logic     [     ADDR_W-1:0] burst_wrap_q;
  logic     [   WR_TAG_W-1:0] burst_entry_q;
  logic     [     PART_W-1:0] burst_part_q;
  logic                       burst_drain_q;
  logic                       burst_atom_rd_q;
  logic                       burst_amo_q;
  logic                       burst_amo_load_q;
  amo_op_e                    burst_amo_op_q;
  part_mode_t                 burst_amo_mode_q;
  logic     [   AXI_ID_W-1:0] burst_id_q;
  logic     [    BEATS_W-1:0] burst_rd_beats_q;

  // Atomic read request
  logic                       atom_valid_q;
  logic     [   AXI_ID_W-1:0] atom_id_q;
  logic     [    BEATS_W-1:0] atom_beats_q;

  // Line image, shared by the visit being sent and the next one
  logic     [     LINE_W-1:0] image_data_q;
  logic     [LINE_STRB_W-1:0] image_strb_q;
  logic                       image_busy_q;
  logic     [       LA_W-1:0] image_la_q;
  logic     [   WR_TAG_W-1:0] image_entry_q;
  logic     [     PART_W-1:0] image_part_q;
  logic                       image_amo_q;
  logic                       image_amo_load_q;
  amo_op_e                    image_amo_op_q;
  part_mode_t                 image_amo_mode_q;
  logic     [            1:0] image_amo_size_q;
  logic     [ LINE_OFF_W-1:0] image_offset_q;
  logic     [   AXI_ID_W-1:0] image_id_q;
  logic                       second_valid_q;
  logic     [       LA_W-1:0] second_la_q;
  logic     [     PART_W-1:0] second_part_q;
  logic     [   WR_TAG_W-1:0] second_entry_q;
  logic                       second_full_q;
  op_hdr_t                    second_hdr;
  logic     [    SLICE_W-1:0] second_slice_q;
  logic     [    SLICE_W-1:0] image_slice_q;

  // Address decode
  logic     [ LINE_OFF_W-1:0] aw_size_mask;
  logic     [    BEATS_W-1:0] aw_beats;
  logic     [    BYTES_W-1:0] aw_bytes;
  logic                       aw_wrap_len_ok;
  logic                       aw_atomic;
  logic                       aw_amo_code;
  logic                       aw_amo_shape;
  logic                       aw_amo;
  amo_op_e                    aw_amo_op;
  part_mode_t                 aw_amo_mode;
  logic                       aw_err;
  logic                       aw_atom_rd;
  logic     [    BEATS_W-1:0] aw_rd_beats;
  logic     [     ADDR_W-1:0] aw_wrap;
  logic                       aw_take;

  // Beat handling
  logic     [     ADDR_W-1:0] beat_size_mask;
  logic     [     ADDR_W-1:0] beat_aligned;
  logic     [     ADDR_W-1:0] beat_next;
  logic                       beat_last;
  logic                       beat_line_end;
  logic                       beat_can_go;
  logic                       beat_fire;
  logic                       beat_merge;
  logic                       burst_end;
  logic     [     STRB_W-1:0] lane_low;
  logic     [     STRB_W-1:0] lane_high;
  logic     [     STRB_W-1:0] beat_strb;
  logic     [LINE_STRB_W-1:0] merge_strb;
  logic                       visit_end;
  logic     [     HALVES-1:0] half_free;
  logic     [     HALVES-1:0] half_clear;

  // Flit output
  logic                       first_fire;
  logic                       second_fire;
  op_hdr_t                    image_hdr;
  amo_arg_t                   image_amo_arg;
  logic                       image_half;
  logic     [     DATA_W-1:0] image_half_data  [HALVES];

  // Decode the waiting write address
  assign aw_size_mask = LINE_OFF_W'((7'd1 << skid_wgather_aw.size) - 7'd1);
  assign aw_beats = BEATS_W'(skid_wgather_aw.len) + 1'b1;
  assign aw_bytes = BYTES_W'(aw_beats) << skid_wgather_aw.size;
  assign aw_wrap_len_ok = (skid_wgather_aw.len == 8'd1) || (skid_wgather_aw.len == 8'd3) ||
      (skid_wgather_aw.len == 8'd7) || (skid_wgather_aw.len == 8'd15);
  assign aw_atomic = (skid_wgather_aw.atop != '0);

  // Perform ADD, SMAX and UMAX, little-endian, as AtomicStore or AtomicLoad
  always_comb begin
    aw_amo_code = ((skid_wgather_aw.atop[5:4] == ATOP_STORE) ||
        (skid_wgather_aw.atop[5:4] == ATOP_LOAD)) && !skid_wgather_aw.atop[3];
    case (skid_wgather_aw.atop[2:0])
      ATOP_OP_SMAX: aw_amo_op = AMO_SMAX;
      ATOP_OP_UMAX: aw_amo_op = AMO_UMAX;
      default: begin
        aw_amo_op = AMO_ADD;
        if (skid_wgather_aw.atop[2:0] != ATOP_OP_ADD) begin
          aw_amo_code = 1'b0;
        end
      end
    endcase
  end

  // One beat of 1 to 8 aligned bytes, at least one lane of its partition.
  // The mode read here is the one the atomic carries to the slice.
  assign aw_amo_mode = regs_wgather_part_mode[skid_wgather_aw.user];
  assign aw_amo_shape = (skid_wgather_aw.len == '0) && (skid_wgather_aw.size <= 3'd3) &&
      (skid_wgather_aw.burst == BURST_INCR) &&
      ((skid_wgather_aw.addr[LINE_OFF_W-1:0] & aw_size_mask) == '0) &&
      (skid_wgather_aw.size >= {1'b0, aw_amo_mode.lane_w});
  assign aw_amo = aw_atomic && aw_amo_code && aw_amo_shape;

  always_comb begin
    aw_err  = (aw_atomic && !aw_amo) || (skid_wgather_aw.size > 3'd5);
    aw_wrap = '1;
    case (skid_wgather_aw.burst)
      BURST_FIXED: aw_wrap = '0;
      BURST_INCR: ;
      BURST_WRAP: begin
        aw_wrap = ADDR_W'(aw_bytes - 1'b1);
        if (!aw_wrap_len_ok || ((skid_wgather_aw.addr[LINE_OFF_W-1:0] & aw_size_mask) != '0)) begin
          aw_err = 1'b1;
        end
      end
      default: aw_err = 1'b1;
    endcase
  end

  // AtomicLoad, AtomicSwap, AtomicCompare and the reserved encodings above
  // them also owe read beats
  always_comb begin
    aw_atom_rd  = 1'b0;
    aw_rd_beats = aw_beats;
    if (skid_wgather_aw.atop[5:4] == ATOP_LOAD) begin
      aw_atom_rd = 1'b1;
    end else if (skid_wgather_aw.atop[5:4] == 2'b11) begin
      aw_atom_rd = 1'b1;
      if (skid_wgather_aw.atop == ATOP_COMPARE) begin
        aw_rd_beats = (aw_beats + 1'b1) >> 1;
      end
    end
  end

  // Take a write entry when the beat engine frees up
  assign wgather_trk_wr_valid = skid_wgather_aw_valid && (!burst_valid_q || burst_end);
  assign aw_take = wgather_trk_wr_valid && trk_wgather_wr_ready;
  assign wgather_skid_aw_pop = aw_take;
  assign wgather_trk_wr.id = skid_wgather_aw.id;
  assign wgather_trk_wr.err = aw_err;

  // Work out where the beat lands
  assign beat_size_mask = (ADDR_W'(1) << burst_size_q) - 1'b1;
  assign beat_aligned = burst_addr_q & ~beat_size_mask;
  assign beat_next = (burst_addr_q & ~burst_wrap_q) |
      ((beat_aligned + (ADDR_W'(1) << burst_size_q)) & burst_wrap_q);
  assign beat_last = (burst_left_q == BEATS_W'(1));
  assign beat_line_end = beat_last ||
      (beat_next[ADDR_W-1:LINE_OFF_W] != burst_addr_q[ADDR_W-1:LINE_OFF_W]);

  // Keep only the byte lanes the beat owns
  assign lane_low = {STRB_W{1'b1}} << burst_addr_q[HALF_OFF_W-1:0];
  assign lane_high = ~({STRB_W{1'b1}} << ((HALF_OFF_W + 1)'(beat_aligned[HALF_OFF_W-1:0]) +
      ((HALF_OFF_W + 1)'(1) << burst_size_q)));
  // An atomic takes its operand's bytes whatever WSTRB says
  assign beat_strb = (burst_amo_q ? '1 : skid_wgather_w.strb) & lane_low & lane_high;

  // Accept a beat into the image, or drain it for an error burst
  always_comb begin
    beat_can_go = 1'b0;
    if (burst_valid_q) begin
      if (burst_drain_q) begin
        beat_can_go = !(beat_last && burst_atom_rd_q && atom_valid_q);
      end else begin
        beat_can_go = half_free[burst_addr_q[HALF_OFF_W]];
      end
    end
  end

  assign beat_fire = beat_can_go && skid_wgather_w_valid;
  assign beat_merge = beat_fire && !burst_drain_q;
  assign burst_end = beat_fire && beat_last;
  assign visit_end = beat_merge && beat_line_end;
  assign wgather_skid_w_pop = beat_fire;

  always_comb begin
    merge_strb = '0;
    if (beat_merge) begin
      merge_strb[burst_addr_q[HALF_OFF_W]*STRB_W+:STRB_W] = beat_strb;
    end
  end

  // Report every visit, and the end of a drained burst
  assign wgather_trk_wvisit_valid = visit_end || (beat_fire && burst_drain_q && beat_last);
  assign wgather_trk_wvisit.entry = burst_entry_q;
  assign wgather_trk_wvisit.last  = beat_last;

  // Load and step the burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q <= 1'b0;
      burst_left_q  <= '0;
      burst_drain_q <= 1'b0;
    end else if (aw_take) begin
      burst_valid_q <= 1'b1;
      burst_left_q  <= aw_beats;
      burst_drain_q <= aw_err;
    end else if (beat_fire) begin
      burst_valid_q <= !beat_last;
      burst_left_q  <= burst_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      burst_addr_q     <= skid_wgather_aw.addr;
      burst_size_q     <= skid_wgather_aw.size;
      burst_wrap_q     <= aw_wrap;
      burst_entry_q    <= trk_wgather_wr_entry;
      burst_part_q     <= skid_wgather_aw.user;
      burst_atom_rd_q  <= aw_atom_rd;
      burst_amo_q      <= aw_amo;
      burst_amo_load_q <= (skid_wgather_aw.atop[5:4] == ATOP_LOAD);
      burst_amo_op_q   <= aw_amo_op;
      burst_amo_mode_q <= aw_amo_mode;
      burst_id_q       <= skid_wgather_aw.id;
      burst_rd_beats_q <= aw_rd_beats;
    end else if (beat_fire) begin
      burst_addr_q <= beat_next;
    end
  end

  // Hand the atomic read beats over once its data is in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atom_valid_q <= 1'b0;
    end else if (burst_end && burst_drain_q && burst_atom_rd_q) begin
      atom_valid_q <= 1'b1;
    end else if (rsplit_wgather_atom_pop) begin
      atom_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_end && burst_drain_q && burst_atom_rd_q) begin
      atom_id_q    <= burst_id_q;
      atom_beats_q <= burst_rd_beats_q;
    end
  end

  assign wgather_rsplit_atom_valid = atom_valid_q;
  assign wgather_rsplit_atom_id = atom_id_q;
  assign wgather_rsplit_atom_beats = atom_beats_q;

  // Free each half of the image as its flit leaves. The next visit may
  // merge into a half in the cycle that half is sent, because the flit
  // carries the old contents. A visit that waits for its first flit keeps
  // half 1 even when the visit before it sends its second.
  assign half_free[0] = !image_busy_q || first_fire;
  assign half_free[1] = image_busy_q ? (first_fire && image_amo_q) :
      (!second_valid_q || second_fire);
  assign half_clear[0] = first_fire;
  assign half_clear[1] = second_fire || (first_fire && image_amo_q);

  // Merge the beat into the line image
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_strb_q <= '0;
      image_busy_q <= 1'b0;
    end else begin
      for (int h = 0; h < HALVES; h++) begin
        if (beat_merge || half_clear[h]) begin
          image_strb_q[h*STRB_W+:STRB_W] <= (half_clear[h] ? '0 : image_strb_q[h*STRB_W+:STRB_W]) |
              merge_strb[h*STRB_W+:STRB_W];
        end
      end
      if (beat_merge || first_fire) begin
        image_busy_q <= visit_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (merge_strb[b]) begin
        image_data_q[b*8+:8] <= skid_wgather_w.data[(b%STRB_W)*8+:8];
      end
    end
    if (beat_merge) begin
      image_la_q       <= burst_addr_q[ADDR_W-1:LINE_OFF_W];
      image_slice_q    <= slice_of(burst_addr_q[ADDR_W-1:LINE_OFF_W]);
      image_entry_q    <= burst_entry_q;
      image_part_q     <= burst_part_q;
      image_amo_q      <= burst_amo_q;
      image_amo_load_q <= burst_amo_load_q;
      image_amo_op_q   <= burst_amo_op_q;
      image_amo_mode_q <= burst_amo_mode_q;
      image_amo_size_q <= burst_size_q[1:0];
      image_offset_q   <= burst_addr_q[LINE_OFF_W-1:0];
      image_id_q       <= burst_id_q;
    end
  end

  // Build the header shared by both flits
  always_comb begin
    image_amo_arg        = '0;
    image_amo_arg.mode   = image_amo_mode_q;
    image_amo_arg.op     = image_amo_op_q;
    image_amo_arg.size   = image_amo_size_q;
    image_amo_arg.load   = image_amo_load_q;
    image_amo_arg.offset = image_offset_q;
    image_hdr            = '0;
    image_hdr.la         = image_la_q;
    image_hdr.part       = image_part_q;
    image_hdr.wr_tag     = image_entry_q;
    if (image_amo_q) begin
      image_hdr.kind = OP_ATOMIC;
      image_hdr.arg  = image_amo_arg;
    end else begin
      image_hdr.kind = OP_WRITE;
      image_hdr.full = &image_strb_q;
    end
  end

  // Zero the unwritten bytes so nothing stale leaves the unit
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      for (int b = 0; b < STRB_W; b++) begin
        image_half_data[h][b*8+:8] = image_strb_q[h*STRB_W+b] ?
            image_data_q[(h*STRB_W+b)*8+:8] : 8'h00;
      end
    end
  end

  // An atomic goes alone in the half that holds its operand
  assign image_half = image_amo_q && image_offset_q[LINE_OFF_W-1];

  // Rebuild the header of the second flit, which is always a WRITE
  always_comb begin
    second_hdr        = '0;
    second_hdr.kind   = OP_WRITE;
    second_hdr.la     = second_la_q;
    second_hdr.part   = second_part_q;
    second_hdr.wr_tag = second_entry_q;
    second_hdr.full   = second_full_q;
  end

  // Send half 0, then half 1 under the header held at the first flit
  assign wgather_ing_flit_valid = second_valid_q || image_busy_q;
  assign wgather_ing_flit_second = second_valid_q;
  assign second_fire = second_valid_q && ing_wgather_flit_take;
  assign first_fire = !second_valid_q && image_busy_q && ing_wgather_flit_take;

  always_comb begin
    if (second_valid_q) begin
      wgather_ing_flit.hdr  = second_hdr;
      wgather_ing_flit.half = 1'b1;
      wgather_ing_flit.last = 1'b1;
      wgather_ing_flit.data = image_half_data[1];
      wgather_ing_flit.strb = image_strb_q[STRB_W+:STRB_W];
    end else begin
      wgather_ing_flit.hdr  = image_hdr;
      wgather_ing_flit.half = image_half;
      wgather_ing_flit.last = image_amo_q;
      wgather_ing_flit.data = image_half_data[image_half];
      wgather_ing_flit.strb = image_strb_q[image_half*STRB_W+:STRB_W];
    end
  end

  // Keep the slice hash off the crossbar ready path
  assign wgather_ing_flit_slice = second_valid_q ? second_slice_q : image_slice_q;

  // Describe the read visit of an AtomicLoad
  assign wgather_ing_flit_slot = !second_valid_q && image_busy_q && image_amo_q && image_amo_load_q;

  always_comb begin
    wgather_ing_amo_visit           = '0;
    wgather_ing_amo_visit.id        = image_id_q;
    wgather_ing_amo_visit.offset    = image_offset_q;
    wgather_ing_amo_visit.size      = {1'b0, image_amo_size_q};
    wgather_ing_amo_visit.burst     = BURST_INCR;
    wgather_ing_amo_visit.wrap_mask = '1;
    wgather_ing_amo_visit.beats     = 7'd1;
    wgather_ing_amo_visit.last      = 1'b1;
    wgather_ing_amo_visit.amo       = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_valid_q <= 1'b0;
    end else if (first_fire || second_fire) begin
      second_valid_q <= first_fire && !image_amo_q;
    end
  end

  always_ff @(posedge clk) begin
    if (first_fire) begin
      second_la_q    <= image_la_q;
      second_part_q  <= image_part_q;
      second_entry_q <= image_entry_q;
      second_full_q  <= &image_strb_q;
      second_slice_q <= image_slice_q;
    end
  end

endmodule
