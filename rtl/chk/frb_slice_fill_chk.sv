// Slice fill-read checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_slice_fill_chk
  import frb_pkg::*;
#(
    parameter  int SETS    = SETS_FULL,
    localparam int SET_W   = $clog2(SETS),
    localparam int SET_LSB = SLICE_W,
    localparam int TAG_W   = LA_W - SLICE_W - SET_W,
    localparam int STATE_W = 2,
    localparam int ENTRY_W = TAG_W + STATE_W + PART_W
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields under check are read
    input logic                    clk,
    input logic                    rst_n,
    input logic                    t2_fire,
    input logic      [        3:0] t2_outcome,
    input logic                    t2_needs_fill,
    input logic      [   LA_W-1:0] t2_la,
    input logic      [  WAY_W-1:0] victim_way,
    input logic                    t2_tag_we,
    input logic      [  WAY_W-1:0] t2_wr_way,
    input logic      [ENTRY_W-1:0] t2_new_entry,
    input logic                    slc_mif_ar_valid,
    input fill_req_t               slc_mif_ar
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Encodings of the tag pipeline
  localparam logic [STATE_W-1:0] STATE_INVALID = '0;
  localparam logic [3:0] OUTCOME_ALLOC = 4'd5;

  logic [SET_W-1:0]               t2_set;
  logic [TAG_W-1:0]               new_tag;
  logic                           new_invalid;
  logic                           no_fill_alloc;
  logic [SET_W-1:0]               ar_set;
  logic                           ar_to_no_fill_line;

  // Lines allocated without a fill, by set and way, until their tag changes
  logic [ SETS-1:0][NUM_WAYS-1:0] no_fill_q;
  logic [ LA_W-1:0]               no_fill_la_q       [SETS][NUM_WAYS];

  assign t2_set        = t2_la[SET_LSB+:SET_W];
  assign new_tag       = t2_new_entry[ENTRY_W-1-:TAG_W];
  assign new_invalid   = (t2_new_entry[PART_W+:STATE_W] == STATE_INVALID);
  assign no_fill_alloc = t2_fire && (t2_outcome == OUTCOME_ALLOC) && !t2_needs_fill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_fill_q <= '0;
    end else begin
      // Drop a line when its way is invalidated or given another tag
      if (t2_tag_we && no_fill_q[t2_set][t2_wr_way] && (new_invalid
          || (new_tag != no_fill_la_q[t2_set][t2_wr_way][LA_W-1-:TAG_W]))) begin
        no_fill_q[t2_set][t2_wr_way] <= 1'b0;
      end
      if (no_fill_alloc) begin
        no_fill_q[t2_set][victim_way] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (no_fill_alloc) begin
      no_fill_la_q[t2_set][victim_way] <= t2_la;
    end
  end

  // Look up the fill read among the lines of its set
  assign ar_set = slc_mif_ar.la[SET_LSB+:SET_W];

  always_comb begin
    ar_to_no_fill_line = 1'b0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (no_fill_q[ar_set][w] && (no_fill_la_q[ar_set][w] == slc_mif_ar.la)) begin
        ar_to_no_fill_line = 1'b1;
      end
    end
  end

  // A line allocated by a STASH, a full-line WRITE or a ZERO is never read from memory
  a_no_fill_read :
  assert property (@(posedge clk) disable iff (!rst_n) slc_mif_ar_valid |-> !ar_to_no_fill_line)
  else $error("fill read of line %h, allocated without a fill", slc_mif_ar.la);

endmodule

bind frb_slice frb_slice_fill_chk #(
    .SETS(SETS)
) u_frb_slice_fill_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .t2_fire         (u_tag_pipe.t2_fire),
    .t2_outcome      (u_tag_pipe.outcome),
    .t2_needs_fill   (u_tag_pipe.needs_fill),
    .t2_la           (u_tag_pipe.t2_op_q.hdr.la),
    .victim_way      (u_tag_pipe.victim_way),
    .t2_tag_we       (u_tag_pipe.t2_tag_we),
    .t2_wr_way       (u_tag_pipe.t2_wr_way),
    .t2_new_entry    (u_tag_pipe.t2_new_entry),
    .slc_mif_ar_valid(slc_mif_ar_valid),
    .slc_mif_ar      (slc_mif_ar)
);
