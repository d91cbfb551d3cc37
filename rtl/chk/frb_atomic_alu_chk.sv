// Atomic lane ALU checker

module frb_atomic_alu_chk
  import frb_pkg::*;
(
    input logic        [63:0] alu_old_word,
    input logic               alu_is_sketch,
    input amo_op_e            alu_amo_op,
    input part_mode_t         alu_mode,
    input logic        [ 7:0] alu_byte_en,
    input logic        [63:0] alu_operand,
    input logic signed [16:0] alu_incr,
    input logic        [63:0] alu_new_word
);

  localparam int WORD_W = 64;
  localparam int NUM_LANE_W = 3;

  logic [WORD_W-1:0] byte_mask;
  logic              do_add;
  logic              add_up;
  logic              inputs_known;

  always_comb begin
    for (int b = 0; b < WORD_W / 8; b++) begin
      byte_mask[b*8+:8] = {8{alu_byte_en[b]}};
    end
  end

  assign do_add = alu_is_sketch || (alu_amo_op == AMO_ADD);
  assign add_up = alu_is_sketch ? !alu_incr[16] : 1'b1;

  // Skip unknown inputs, which the unit sees between ops
  assign inputs_known = !$isunknown(
      {alu_old_word, alu_is_sketch, alu_amo_op, alu_mode, alu_byte_en, alu_operand, alu_incr}
  );

  // Check that bytes outside the op stay
  always_comb begin
    if (inputs_known) begin
      a_outside_kept : assert final (((alu_new_word ^ alu_old_word) & ~byte_mask) == '0);
    end
  end

  // Check the lanes of the active width that the op covers whole
  for (genvar w = 0; w < NUM_LANE_W; w++) begin : g_width
    localparam int LANE_W = 8 << w;
    localparam int LANE_BYTES = LANE_W / 8;
    localparam int LANES = WORD_W / LANE_W;
    localparam logic [LANE_W-1:0] SMAX_VALUE = {1'b0, {(LANE_W - 1) {1'b1}}};
    localparam logic [LANE_W-1:0] SMIN_VALUE = {1'b1, {(LANE_W - 1) {1'b0}}};

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic        [LANE_W-1:0] old_lane;
      logic        [LANE_W-1:0] arg_lane;
      logic        [LANE_W-1:0] new_lane;
      logic signed [LANE_W-1:0] old_signed;
      logic signed [LANE_W-1:0] arg_signed;
      logic signed [LANE_W-1:0] new_signed;
      logic                     active;
      logic                     sticky;
      logic                     signed_up;

      assign old_lane = alu_old_word[l*LANE_W+:LANE_W];
      assign arg_lane = alu_operand[l*LANE_W+:LANE_W];
      assign new_lane = alu_new_word[l*LANE_W+:LANE_W];
      assign old_signed = old_lane;
      assign arg_signed = arg_lane;
      assign new_signed = new_lane;
      assign signed_up = alu_is_sketch ? add_up : !arg_lane[LANE_W-1];
      assign active = inputs_known && (alu_mode.lane_w == lane_w_e'(w)) &&
          (alu_byte_en[l*LANE_BYTES+:LANE_BYTES] == '1);
      assign sticky = ((alu_mode.add_mode == ADD_USAT) && (old_lane == '1)) ||
          ((alu_mode.add_mode == ADD_SSAT) && ((old_lane == SMAX_VALUE) || (old_lane == SMIN_VALUE)));

      always_comb begin
        if (active && do_add && sticky) begin
          a_sticky_kept : assert final (new_lane == old_lane);
        end

        // Check that a saturating add moves only toward the addend's sign
        if (active && do_add && (alu_mode.add_mode == ADD_USAT)) begin
          a_usat_direction :
          assert final (add_up ? (new_lane >= old_lane) : (new_lane <= old_lane));
        end
        if (active && do_add && (alu_mode.add_mode == ADD_SSAT)) begin
          a_ssat_direction :
          assert final (signed_up ? (new_signed >= old_signed) : (new_signed <= old_signed));
        end

        // Check that a max keeps one input and never lowers the lane
        if (active && !alu_is_sketch && (alu_amo_op == AMO_SMAX)) begin
          a_smax_pick :
          assert final (((new_lane == old_lane) || (new_lane == arg_lane)) &&
                        (new_signed >= old_signed) && (new_signed >= arg_signed));
        end
        if (active && !alu_is_sketch && (alu_amo_op == AMO_UMAX)) begin
          a_umax_pick :
          assert final (((new_lane == old_lane) || (new_lane == arg_lane)) &&
                        (new_lane >= old_lane) && (new_lane >= arg_lane));
        end
      end
    end
  end

endmodule

bind frb_atomic_alu frb_atomic_alu_chk u_frb_atomic_alu_chk (
    .alu_old_word (alu_old_word),
    .alu_is_sketch(alu_is_sketch),
    .alu_amo_op   (alu_amo_op),
    .alu_mode     (alu_mode),
    .alu_byte_en  (alu_byte_en),
    .alu_operand  (alu_operand),
    .alu_incr     (alu_incr),
    .alu_new_word (alu_new_word)
);
