// Token refill and grant decision

module frb_cc_refill
  import frb_cc_pkg::*;
(
    input  logic                               clk,
    input  logic                               enable_s1,
    input  logic                               enable_s2,
    input  logic        [         STAMP_W-1:0] now_s1,
    input  logic        [           PATHS-1:0] up_s1,
    input  logic        [PATHS-1:0][ RATE_W-1:0] rate_s1,
    input  logic        [PATHS-1:0][TOKEN_W-1:0] tokens_s1,
    input  logic        [PATHS-1:0][STAMP_W-1:0] stamp_s1,
    input  logic        [         BURST_W-1:0] burst,
    input  logic                               take_s3,
    input  logic        [           MSS_W-1:0] length_s3,
    output logic        [           PATHS-1:0] up_s3,
    output logic        [PATHS-1:0][TOKEN_W-1:0] refilled_s3,
    output logic        [           PATHS-1:0] capped_s3,
    output logic        [           PATHS-1:0] eligible_s3,
    output logic                               any_eligible_s3,
    output logic        [          PATH_W-1:0] best_s3,
    output logic        [PATHS-1:0][TOKEN_W-1:0] tokens_new_s3
);

  // The tokens are added inside the multiplier's sum, so the refilled value
  // needs one bit above the product and one for the sign
  localparam int PRODUCT_W = RATE_W + STAMP_W;
  localparam int TOTAL_W = PRODUCT_W + 2;
  localparam int CAP_W = BURST_W + RATE_FRAC;

  // The low bits of the elapsed time settle early in S1, so their product is
  // formed there and S2 multiplies the high bits alone
  localparam int LOW_W = 6;
  localparam int HIGH_W = STAMP_W - LOW_W;
  localparam int PART_W = RATE_W + LOW_W;

  logic [PATHS-1:0][ RATE_W-1:0] rate_up_s1;
  logic [PATHS-1:0][STAMP_W-1:0] elapsed_s1;
  logic [PATHS-1:0][ PART_W-1:0] part_s1;
  logic [PATHS-1:0][ PART_W-1:0] part_s2_q;
  logic [PATHS-1:0][ HIGH_W-1:0] elapsed_s2_q;
  logic [PATHS-1:0][ RATE_W-1:0] rate_s2_q;
  logic [PATHS-1:0][TOKEN_W-1:0] tokens_s2_q;
  logic [PATHS-1:0]              up_s2_q;
  logic [PATHS-1:0][TOTAL_W-1:0] total_s2;
  logic [PATHS-1:0][TOTAL_W-1:0] total_s3_q;
  logic [PATHS-1:0]              up_s3_q;
  logic [  CAP_W-1:0]            cap;
  logic [TOKEN_W-1:0]            cap_taken;
  logic [PATHS-1:0][PATHS-1:0]   at_least;
  logic [PATHS-1:0]              wins;
  logic [PATHS-1:0][TOKEN_W-1:0] taken_s3;

  // Elapsed time since each path's stamp, modulo the stamp range. A down
  // path multiplies by a zero rate, so its tokens stay as stored.
  assign cap = {burst, RATE_FRAC'(0)};

  for (genvar p = 0; p < PATHS; p++) begin : g_elapsed
    assign rate_up_s1[p] = up_s1[p] ? rate_s1[p] : '0;
    assign elapsed_s1[p] = now_s1 - stamp_s1[p];
    assign part_s1[p] = PART_W'(rate_up_s1[p]) * PART_W'(elapsed_s1[p][LOW_W-1:0]);
  end

  always_ff @(posedge clk) begin
    if (enable_s1) begin
      tokens_s2_q <= tokens_s1;
      up_s2_q     <= up_s1;
      rate_s2_q   <= rate_up_s1;
      part_s2_q   <= part_s1;
      for (int p = 0; p < PATHS; p++) begin
        elapsed_s2_q[p] <= elapsed_s1[p][STAMP_W-1:LOW_W];
      end
    end
  end

  // Add rate times elapsed time to the tokens
  for (genvar p = 0; p < PATHS; p++) begin : g_total
    assign total_s2[p] = TOTAL_W'($signed(tokens_s2_q[p])) + TOTAL_W'(part_s2_q[p]) +
        ((TOTAL_W'(rate_s2_q[p]) * TOTAL_W'(elapsed_s2_q[p])) << LOW_W);
  end

  always_ff @(posedge clk) begin
    if (enable_s2) begin
      total_s3_q <= total_s2;
      up_s3_q    <= up_s2_q;
    end
  end

  // Clip at the burst
  for (genvar p = 0; p < PATHS; p++) begin : g_cap
    assign capped_s3[p] = $signed(total_s3_q[p]) >= $signed(TOTAL_W'(cap));
    assign refilled_s3[p] = capped_s3[p] ? TOKEN_W'(cap) : total_s3_q[p][TOKEN_W-1:0];
  end

  assign up_s3 = up_s3_q;

  // Compare the clipped values through the unclipped sums, so that the
  // comparisons run beside the clip
  for (genvar p = 0; p < PATHS; p++) begin : g_eligible
    assign eligible_s3[p] = up_s3_q[p] && !total_s3_q[p][TOTAL_W-1];
    for (genvar q = 0; q < PATHS; q++) begin : g_compare
      if (q > p) begin : g_pair
        assign at_least[p][q] = capped_s3[p] ||
            (!capped_s3[q] && ($signed(total_s3_q[p]) >= $signed(total_s3_q[q])));
      end else begin : g_none
        assign at_least[p][q] = 1'b1;
      end
    end
  end

  // Pick the most tokens, ties to the lowest path
  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      wins[p] = eligible_s3[p];
      for (int q = 0; q < PATHS; q++) begin
        if ((q < p) && eligible_s3[q] && at_least[q][p]) begin
          wins[p] = 1'b0;
        end
        if ((q > p) && eligible_s3[q] && !at_least[p][q]) begin
          wins[p] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    best_s3 = '0;
    for (int p = PATHS - 1; p >= 0; p--) begin
      if (wins[p]) begin
        best_s3 = PATH_W'(p);
      end
    end
  end

  assign any_eligible_s3 = eligible_s3 != '0;

  // Take the grant from the chosen path, from both the sum and the cap
  assign cap_taken = TOKEN_W'(cap) - TOKEN_W'({length_s3, RATE_FRAC'(0)});

  for (genvar p = 0; p < PATHS; p++) begin : g_take
    logic [TOKEN_W-1:0] sum_taken;

    assign sum_taken = total_s3_q[p][TOKEN_W-1:0] - TOKEN_W'({length_s3, RATE_FRAC'(0)});
    assign taken_s3[p] = capped_s3[p] ? cap_taken : sum_taken;
    assign tokens_new_s3[p] = (take_s3 && wins[p]) ? taken_s3[p] : refilled_s3[p];
  end

endmodule
