// Reduction lane ALU

module frb_reduce_alu
  import frb_reduce_pkg::*;
(
    input  logic  [DATA_W-1:0] alu_stored,
    input  logic  [DATA_W-1:0] alu_payload,
    input  op_e                alu_op,
    input  lane_e              alu_lane,
    output logic  [DATA_W-1:0] alu_result,
    output logic               alu_saturated
);

  localparam int NUM_WIDTHS = 3;

  logic [NUM_WIDTHS-1:0][DATA_W-1:0] width_result;
  logic [NUM_WIDTHS-1:0]             width_clamped;

  // Work every lane width in parallel
  for (genvar w = 0; w < NUM_WIDTHS; w++) begin : g_width
    localparam int LANE_W = 8 << w;
    localparam int LANES = DATA_W / LANE_W;

    logic [LANES-1:0] lane_carry;

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic [LANE_W-1:0] stored_lane;
      logic [LANE_W-1:0] payload_lane;
      logic [  LANE_W:0] sum;
      logic              below_unsigned;
      logic              below_signed;
      logic [LANE_W-1:0] lane_result;

      assign stored_lane = alu_stored[l*LANE_W+:LANE_W];
      assign payload_lane = alu_payload[l*LANE_W+:LANE_W];
      assign sum = {1'b0, stored_lane} + {1'b0, payload_lane};
      assign lane_carry[l] = sum[LANE_W];

      // Derive the signed order from the unsigned one and the sign bits
      assign below_unsigned = stored_lane < payload_lane;
      assign below_signed = (stored_lane[LANE_W-1] != payload_lane[LANE_W-1]) ?
          stored_lane[LANE_W-1] : below_unsigned;

      // Pick the operation's result
      always_comb begin
        case (alu_op)
          OP_SUM_SAT: lane_result = sum[LANE_W] ? '1 : sum[LANE_W-1:0];
          OP_MAX_S:   lane_result = below_signed ? payload_lane : stored_lane;
          OP_MAX_U:   lane_result = below_unsigned ? payload_lane : stored_lane;
          OP_MIN_S:   lane_result = below_signed ? stored_lane : payload_lane;
          OP_MIN_U:   lane_result = below_unsigned ? stored_lane : payload_lane;
          default:    lane_result = sum[LANE_W-1:0];
        endcase
      end

      assign width_result[w][l*LANE_W+:LANE_W] = lane_result;
    end

    assign width_clamped[w] = |lane_carry;
  end

  // Select the job's lane width
  always_comb begin
    case (alu_lane)
      LANE_8: begin
        alu_result    = width_result[0];
        alu_saturated = width_clamped[0];
      end
      LANE_16: begin
        alu_result    = width_result[1];
        alu_saturated = width_clamped[1];
      end
      default: begin
        alu_result    = width_result[2];
        alu_saturated = width_clamped[2];
      end
    endcase
    alu_saturated = alu_saturated && (alu_op == OP_SUM_SAT);
  end

endmodule
