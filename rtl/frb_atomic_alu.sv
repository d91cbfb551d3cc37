// Atomic lane ALU

module frb_atomic_alu
  import frb_pkg::*;
(
    input  logic        [63:0] alu_old_word,
    input  logic               alu_is_sketch,
    input  amo_op_e            alu_amo_op,
    input  part_mode_t         alu_mode,
    input  logic        [ 7:0] alu_byte_en,
    input  logic        [63:0] alu_operand,
    input  logic signed [16:0] alu_incr,
    output logic        [63:0] alu_new_word
);

  localparam int WORD_W = 64;
  localparam int WORD_BYTES = WORD_W / 8;
  localparam int INCR_W = 17;
  localparam int NUM_LANE_W = 3;

  logic [NUM_LANE_W-1:0][WORD_W-1:0] width_word;
  logic [    WORD_W-1:0]             lane_word;
  logic                              do_add;
  logic                              signed_mode;
  logic                              unsigned_mode;

  assign do_add        = alu_is_sketch || (alu_amo_op == AMO_ADD);
  assign signed_mode   = (alu_mode.add_mode == ADD_SSAT);
  assign unsigned_mode = (alu_mode.add_mode == ADD_USAT);

  // Work every lane width in parallel, which leaves the add as the only long
  // path. Each sum holds the lane value plus the whole sketch increment, and
  // only the sum is saturated.
  for (genvar w = 0; w < NUM_LANE_W; w++) begin : g_width
    localparam int LANE_W = 8 << w;
    localparam int LANES = WORD_W / LANE_W;
    localparam int SUM_W = ((LANE_W > INCR_W) ? LANE_W : INCR_W) + 2;
    localparam logic [LANE_W-1:0] UMAX_VALUE = '1;
    localparam logic [LANE_W-1:0] SMAX_VALUE = {1'b0, {(LANE_W - 1) {1'b1}}};
    localparam logic [LANE_W-1:0] SMIN_VALUE = {1'b1, {(LANE_W - 1) {1'b0}}};

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic        [LANE_W-1:0] old_lane;
      logic        [LANE_W-1:0] arg_lane;
      logic signed [ SUM_W-1:0] old_ext;
      logic signed [ SUM_W-1:0] arg_ext;
      logic signed [ SUM_W-1:0] sum;
      logic                     sum_neg;
      logic                     sum_fits_unsigned;
      logic                     sum_fits_signed;
      logic                     sticky;
      logic        [LANE_W-1:0] add_lane;
      logic        [LANE_W-1:0] smax_lane;
      logic        [LANE_W-1:0] umax_lane;

      assign old_lane = alu_old_word[l*LANE_W+:LANE_W];
      assign arg_lane = alu_operand[l*LANE_W+:LANE_W];

      // Extend both terms to full precision
      assign old_ext  = signed_mode ? SUM_W'($signed(old_lane)) : SUM_W'(old_lane);

      always_comb begin
        if (alu_is_sketch) begin
          arg_ext = SUM_W'(alu_incr);
        end else if (signed_mode) begin
          arg_ext = SUM_W'($signed(arg_lane));
        end else begin
          arg_ext = SUM_W'(arg_lane);
        end
      end

      assign sum = old_ext + arg_ext;

      // Find the sum's range from its upper bits
      assign sum_neg = sum[SUM_W-1];
      assign sum_fits_unsigned = (sum[SUM_W-1:LANE_W] == '0);
      assign sum_fits_signed = (sum[SUM_W-1:LANE_W-1] == '0) || (sum[SUM_W-1:LANE_W-1] == '1);

      // Detect a lane held at a sticky limit
      always_comb begin
        sticky = 1'b0;
        if (unsigned_mode) begin
          sticky = (old_lane == UMAX_VALUE);
        end else if (signed_mode) begin
          sticky = (old_lane == SMAX_VALUE) || (old_lane == SMIN_VALUE);
        end
      end

      // Saturate or wrap the sum
      always_comb begin
        add_lane = sum[LANE_W-1:0];
        if (sticky) begin
          add_lane = old_lane;
        end else if (unsigned_mode && !sum_fits_unsigned) begin
          add_lane = sum_neg ? '0 : UMAX_VALUE;
        end else if (signed_mode && !sum_fits_signed) begin
          add_lane = sum_neg ? SMIN_VALUE : SMAX_VALUE;
        end
      end

      // Compare for the max ops
      assign smax_lane = ($signed(old_lane) >= $signed(arg_lane)) ? old_lane : arg_lane;
      assign umax_lane = (old_lane >= arg_lane) ? old_lane : arg_lane;

      // Pick the op's result
      always_comb begin
        if (do_add) begin
          width_word[w][l*LANE_W+:LANE_W] = add_lane;
        end else if (alu_amo_op == AMO_SMAX) begin
          width_word[w][l*LANE_W+:LANE_W] = smax_lane;
        end else begin
          width_word[w][l*LANE_W+:LANE_W] = umax_lane;
        end
      end
    end
  end

  // Select the partition's lane width
  always_comb begin
    case (alu_mode.lane_w)
      LANE_8:  lane_word = width_word[0];
      LANE_16: lane_word = width_word[1];
      default: lane_word = width_word[2];
    endcase
  end

  // Write only the covered bytes
  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      alu_new_word[b*8+:8] = alu_byte_en[b] ? lane_word[b*8+:8] : alu_old_word[b*8+:8];
    end
  end

endmodule
