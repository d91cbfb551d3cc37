// Read burst splitter

module frb_ing_rsplit
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read address from the skid buffer
    input  logic    skid_rsplit_ar_valid,
    output logic    rsplit_skid_ar_pop,
    /* verilator lint_off UNUSEDSIGNAL */  // lock, cache, prot and qos change nothing here
    input  axi_ar_t skid_rsplit_ar,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read beats owed by an atomic, answered with an error
    input  logic                wgather_rsplit_atom_valid,
    output logic                rsplit_wgather_atom_pop,
    input  logic [AXI_ID_W-1:0] wgather_rsplit_atom_id,
    input  logic [ AXI_LEN_W:0] wgather_rsplit_atom_beats,

    // Line visits
    output logic                    rsplit_ing_visit_valid,
    input  logic                    ing_rsplit_visit_take,
    output rd_visit_t               rsplit_ing_visit,
    output logic      [   LA_W-1:0] rsplit_ing_visit_la,
    output logic      [ PART_W-1:0] rsplit_ing_visit_part,
    output logic      [SLICE_W-1:0] rsplit_ing_visit_slice
);

  localparam int BEATS_W = AXI_LEN_W + 1;
  localparam int BYTES_W = 15;
  localparam int VISIT_BEATS_W = 7;
  localparam logic [VISIT_BEATS_W-1:0] MAX_VISIT_BEATS = 7'd64;

  logic                     active_q;
  logic                     from_atom_q;
  logic                     held_q;
  logic [       ADDR_W-1:0] addr_q;
  logic [      BEATS_W-1:0] left_q;

  logic                     from_atom;
  logic [     AXI_ID_W-1:0] burst_id;
  logic [       ADDR_W-1:0] burst_addr;
  logic [    AXI_LEN_W-1:0] burst_len;
  logic [              2:0] burst_size;
  logic [              1:0] burst_type;
  logic [   AXI_USER_W-1:0] burst_user;
  logic                     burst_err;
  logic [      BEATS_W-1:0] burst_beats;

  logic [       ADDR_W-1:0] addr;
  logic [      BEATS_W-1:0] left;
  logic [   LINE_OFF_W-1:0] size_mask;
  logic [   LINE_OFF_W-1:0] offset_aligned;
  logic [VISIT_BEATS_W-1:0] line_beats;
  logic [      BYTES_W-1:0] burst_bytes;
  logic                     wrap_len_ok;
  logic                     decode_err;
  logic                     wrap_in_line;
  logic [VISIT_BEATS_W-1:0] limit_beats;
  logic [VISIT_BEATS_W-1:0] visit_beats;
  logic                     visit_last;
  logic [              2:0] wrap_lines_mask;
  logic [   LINE_OFF_W-1:0] visit_wrap_mask;
  logic [       ADDR_W-1:0] addr_next;
  logic                     visit_fire;

  // Pick the burst source, atomics first between bursts. A visit on offer
  // keeps its source until it is taken.
  assign from_atom = (active_q || held_q) ? from_atom_q : wgather_rsplit_atom_valid;

  always_comb begin
    if (from_atom) begin
      burst_id    = wgather_rsplit_atom_id;
      burst_addr  = '0;
      burst_len   = '0;
      burst_size  = '0;
      burst_type  = BURST_INCR;
      burst_user  = '0;
      burst_beats = wgather_rsplit_atom_beats;
    end else begin
      burst_id    = skid_rsplit_ar.id;
      burst_addr  = skid_rsplit_ar.addr;
      burst_len   = skid_rsplit_ar.len;
      burst_size  = skid_rsplit_ar.size;
      burst_type  = skid_rsplit_ar.burst;
      burst_user  = skid_rsplit_ar.user;
      burst_beats = BEATS_W'(skid_rsplit_ar.len) + 1'b1;
    end
  end

  // Check the burst against the protocol
  assign size_mask = LINE_OFF_W'((7'd1 << burst_size) - 7'd1);
  assign burst_bytes = BYTES_W'(burst_beats) << burst_size;
  assign wrap_len_ok = (burst_len == 8'd1) || (burst_len == 8'd3) || (burst_len == 8'd7) ||
      (burst_len == 8'd15);

  always_comb begin
    decode_err = from_atom || (burst_size > 3'd5);
    case (burst_type)
      BURST_FIXED: ;
      BURST_INCR: ;
      BURST_WRAP: begin
        if (!wrap_len_ok || ((burst_addr[LINE_OFF_W-1:0] & size_mask) != '0)) begin
          decode_err = 1'b1;
        end
      end
      default: decode_err = 1'b1;
    endcase
  end

  assign burst_err = decode_err;

  // Size the visit at the current address
  assign addr = active_q ? addr_q : burst_addr;
  assign left = active_q ? left_q : burst_beats;
  assign offset_aligned = addr[LINE_OFF_W-1:0] & ~size_mask;
  assign line_beats = (MAX_VISIT_BEATS - VISIT_BEATS_W'(offset_aligned)) >> burst_size;
  assign wrap_in_line = (burst_type == BURST_WRAP) && (burst_bytes <= BYTES_W'(LINE_BYTES));

  always_comb begin
    if (burst_err || (burst_type == BURST_FIXED) || wrap_in_line) begin
      limit_beats = MAX_VISIT_BEATS;
    end else begin
      limit_beats = line_beats;
    end
    if (left <= BEATS_W'(limit_beats)) begin
      visit_beats = VISIT_BEATS_W'(left);
      visit_last  = 1'b1;
    end else begin
      visit_beats = limit_beats;
      visit_last  = 1'b0;
    end
  end

  always_comb begin
    if (burst_err || (burst_type == BURST_FIXED)) begin
      visit_wrap_mask = '0;
    end else if (wrap_in_line) begin
      visit_wrap_mask = LINE_OFF_W'(burst_bytes - 1'b1);
    end else begin
      visit_wrap_mask = '1;
    end
  end

  // Step to the next line, wrapping inside the wrap region
  assign wrap_lines_mask = 3'(burst_bytes >> LINE_OFF_W) - 3'd1;

  always_comb begin
    addr_next = addr;
    if (burst_type == BURST_INCR) begin
      addr_next[ADDR_W-1:LINE_OFF_W] = addr[ADDR_W-1:LINE_OFF_W] + 1'b1;
      addr_next[LINE_OFF_W-1:0] = '0;
    end else if ((burst_type == BURST_WRAP) && !wrap_in_line) begin
      addr_next[LINE_OFF_W+2:LINE_OFF_W] = (addr[LINE_OFF_W+2:LINE_OFF_W] & ~wrap_lines_mask) |
          ((addr[LINE_OFF_W+2:LINE_OFF_W] + 3'd1) & wrap_lines_mask);
      addr_next[LINE_OFF_W-1:0] = '0;
    end
  end

  // Load the visit into the output register
  logic                    split_valid;
  logic                    split_take;
  rd_visit_t               split_visit;
  logic                    visit_valid_q;
  rd_visit_t               visit_q;
  logic      [   LA_W-1:0] visit_la_q;
  logic      [ PART_W-1:0] visit_part_q;
  logic      [SLICE_W-1:0] visit_slice_q;

  assign split_valid = from_atom || skid_rsplit_ar_valid;
  assign split_take  = !visit_valid_q || ing_rsplit_visit_take;
  assign visit_fire  = split_valid && split_take;

  always_comb begin
    split_visit           = '0;
    split_visit.id        = burst_id;
    split_visit.offset    = addr[LINE_OFF_W-1:0];
    split_visit.size      = burst_size;
    split_visit.burst     = burst_type;
    split_visit.wrap_mask = visit_wrap_mask;
    split_visit.beats     = visit_beats;
    split_visit.last      = visit_last;
    split_visit.err       = burst_err;
  end

  // Retire the burst on its last visit
  assign rsplit_skid_ar_pop = visit_fire && visit_last && !from_atom;
  assign rsplit_wgather_atom_pop = visit_fire && visit_last && from_atom;

  // Track the burst between visits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      from_atom_q <= 1'b0;
      held_q      <= 1'b0;
      left_q      <= '0;
    end else begin
      held_q      <= split_valid && !split_take;
      from_atom_q <= from_atom;
      if (visit_fire) begin
        active_q <= !visit_last;
        left_q   <= left - BEATS_W'(visit_beats);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (visit_fire) begin
      addr_q <= addr_next;
    end
  end

  // Offer the visit from a register. The crossbar ready then reaches only
  // the load enables here, and the slot request starts at a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_valid_q <= 1'b0;
    end else if (split_take) begin
      visit_valid_q <= split_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (visit_fire) begin
      visit_q       <= split_visit;
      visit_la_q    <= addr[ADDR_W-1:LINE_OFF_W];
      visit_part_q  <= burst_user;
      visit_slice_q <= slice_of(addr[ADDR_W-1:LINE_OFF_W]);
    end
  end

  assign rsplit_ing_visit_valid = visit_valid_q;
  assign rsplit_ing_visit       = visit_q;
  assign rsplit_ing_visit_la    = visit_la_q;
  assign rsplit_ing_visit_part  = visit_part_q;
  assign rsplit_ing_visit_slice = visit_slice_q;

endmodule
