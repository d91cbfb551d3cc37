// Reduction lane ALU checker

module frb_reduce_alu_chk
  import frb_reduce_pkg::*;
(
    input logic  [DATA_W-1:0] alu_stored,
    input logic  [DATA_W-1:0] alu_payload,
    input op_e                alu_op,
    input lane_e              alu_lane,
    input logic  [DATA_W-1:0] alu_result,
    input logic               alu_saturated
);

  localparam int NUM_WIDTHS = 3;

  logic                  inputs_known;
  logic [NUM_WIDTHS-1:0] width_active;
  logic [NUM_WIDTHS-1:0] width_clamps;

  // Skip unknown inputs, which the accumulator gives between beats
  assign inputs_known = !$isunknown({alu_stored, alu_payload, alu_op, alu_lane});

  for (genvar w = 0; w < NUM_WIDTHS; w++) begin : g_width
    localparam int LANE_W = 8 << w;
    localparam int LANES = DATA_W / LANE_W;

    logic [LANES-1:0] lane_clamps;

    assign width_active[w] = inputs_known && (alu_lane == lane_e'(w));
    assign width_clamps[w] = |lane_clamps;

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic        [LANE_W-1:0] a;
      logic        [LANE_W-1:0] b;
      logic        [LANE_W-1:0] r;
      logic signed [LANE_W-1:0] a_signed;
      logic signed [LANE_W-1:0] b_signed;
      logic signed [LANE_W-1:0] r_signed;
      logic        [  LANE_W:0] exact_sum;
      logic                     picks_input;

      assign a = alu_stored[l*LANE_W+:LANE_W];
      assign b = alu_payload[l*LANE_W+:LANE_W];
      assign r = alu_result[l*LANE_W+:LANE_W];
      assign a_signed = a;
      assign b_signed = b;
      assign r_signed = r;
      assign exact_sum = {1'b0, a} + {1'b0, b};
      assign lane_clamps[l] = exact_sum[LANE_W];
      assign picks_input = (r == a) || (r == b);

      always_comb begin
        // Check that each lane depends on its own inputs only
        if (width_active[w] && (alu_op == OP_SUM)) begin
          a_sum_wraps : assert final (r == exact_sum[LANE_W-1:0]);
        end
        if (width_active[w] && (alu_op == OP_SUM_SAT)) begin
          a_sum_sat_not_below : assert final ((r >= a) && (r >= b));
          a_sum_sat_exact :
          assert final (exact_sum[LANE_W] ? (r == '1) : (r == exact_sum[LANE_W-1:0]));
        end

        // Check that a max or min keeps one input on the right side of the other
        if (width_active[w] && (alu_op == OP_MAX_S)) begin
          a_max_s_pick :
          assert final (picks_input && (r_signed >= a_signed) && (r_signed >= b_signed));
        end
        if (width_active[w] && (alu_op == OP_MAX_U)) begin
          a_max_u_pick : assert final (picks_input && (r >= a) && (r >= b));
        end
        if (width_active[w] && (alu_op == OP_MIN_S)) begin
          a_min_s_pick :
          assert final (picks_input && (r_signed <= a_signed) && (r_signed <= b_signed));
        end
        if (width_active[w] && (alu_op == OP_MIN_U)) begin
          a_min_u_pick : assert final (picks_input && (r <= a) && (r <= b));
        end
      end
    end

    // Flag a clamp for SUM_SAT only, when some lane of the job's width overflows
    always_comb begin
      if (width_active[w] && (alu_op <= OP_MIN_U)) begin
        a_saturated_flag :
        assert final (alu_saturated == ((alu_op == OP_SUM_SAT) && width_clamps[w]));
      end
    end
  end

endmodule

bind frb_reduce_alu frb_reduce_alu_chk u_frb_reduce_alu_chk (
    .alu_stored   (alu_stored),
    .alu_payload  (alu_payload),
    .alu_op       (alu_op),
    .alu_lane     (alu_lane),
    .alu_result   (alu_result),
    .alu_saturated(alu_saturated)
);
