// Token refill and grant decision

module frb_cc_refill
  import frb_cc_pkg::*;
(
    input  logic                            clk,
    input  logic                            enable_s1,
    input  logic                            enable_s2,
    input  logic                            enable_s3,
    input  logic        [      STAMP_W-1:0] now_s1,
    input  logic        [        PATHS-1:0] up_s1,
    input  logic        [PATHS-1:0][RATE_W-1:0] rate_s1,
    input  logic        [PATHS-1:0][TOKEN_W-1:0] tokens_s1,
    input  logic        [PATHS-1:0][STAMP_W-1:0] stamp_s1,
    input  logic        [      BURST_W-1:0] burst,
    input  logic                            take_s4,
    input  logic        [        MSS_W-1:0] length_s4,
    output logic        [        PATHS-1:0] up_s4,
    output logic        [PATHS-1:0][TOKEN_W-1:0] refilled_s4,
    output logic        [        PATHS-1:0] capped_s4,
    output logic        [        PATHS-1:0] eligible_s4,
    output logic                            any_eligible_s4,
    output logic        [       PATH_W-1:0] best_s4,
    output logic        [PATHS-1:0][TOKEN_W-1:0] tokens_new_s4
);

  // The product saturates at 2^29 - 1, which lifts any token count past the
  // largest burst, so the cap gives the same result as the full product
  localparam int PRODUCT_W = RATE_W + STAMP_W;
  localparam int GAIN_W = TOKEN_W;
  localparam int TOTAL_W = TOKEN_W + 2;
  localparam int CAP_W = BURST_W + RATE_FRAC;

  logic [PATHS-1:0][ STAMP_W-1:0] elapsed_s1;
  logic [PATHS-1:0][ STAMP_W-1:0] elapsed_s2_q;
  logic [PATHS-1:0][  RATE_W-1:0] rate_s2_q;
  logic [PATHS-1:0][ TOKEN_W-1:0] tokens_s2_q;
  logic [PATHS-1:0]               up_s2_q;
  logic [PATHS-1:0][PRODUCT_W-1:0] product_s2;
  logic [PATHS-1:0][  GAIN_W-1:0] gain_s2;
  logic [PATHS-1:0][  GAIN_W-1:0] gain_s3_q;
  logic [PATHS-1:0][ TOKEN_W-1:0] tokens_s3_q;
  logic [PATHS-1:0]               up_s3_q;
  logic [   CAP_W-1:0]            cap_s3;
  logic [PATHS-1:0][ TOKEN_W-1:0] refilled_s3;
  logic [PATHS-1:0]               capped_s3;
  logic [PATHS-1:0][ TOKEN_W-1:0] refilled_s4_q;
  logic [PATHS-1:0]               capped_s4_q;
  logic [PATHS-1:0]               up_s4_q;
  logic [PATHS-1:0][PATHS-1:0]    at_least;
  logic [PATHS-1:0]               wins;
  logic [PATHS-1:0][ TOKEN_W-1:0] taken_s4;

  // Elapsed time since each path's stamp, modulo the stamp range
  for (genvar p = 0; p < PATHS; p++) begin : g_elapsed
    assign elapsed_s1[p] = now_s1 - stamp_s1[p];
  end

  always_ff @(posedge clk) begin
    if (enable_s1) begin
      elapsed_s2_q <= elapsed_s1;
      rate_s2_q    <= rate_s1;
      tokens_s2_q  <= tokens_s1;
      up_s2_q      <= up_s1;
    end
  end

  // Multiply rate by elapsed time
  for (genvar p = 0; p < PATHS; p++) begin : g_product
    assign product_s2[p] = PRODUCT_W'(rate_s2_q[p]) * PRODUCT_W'(elapsed_s2_q[p]);
    assign gain_s2[p] = (product_s2[p][PRODUCT_W-1:GAIN_W] != '0) ? '1 : product_s2[p][GAIN_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (enable_s2) begin
      gain_s3_q   <= gain_s2;
      tokens_s3_q <= tokens_s2_q;
      up_s3_q     <= up_s2_q;
    end
  end

  // Add and clip at the burst
  assign cap_s3 = {burst, RATE_FRAC'(0)};

  for (genvar p = 0; p < PATHS; p++) begin : g_refill
    logic signed [TOTAL_W-1:0] sum;

    assign sum = TOTAL_W'($signed(tokens_s3_q[p])) + $signed({2'b00, gain_s3_q[p]});
    assign capped_s3[p] = up_s3_q[p] && (sum > $signed(TOTAL_W'(cap_s3)));
    assign refilled_s3[p] = !up_s3_q[p] ? tokens_s3_q[p] :
        capped_s3[p] ? TOKEN_W'(cap_s3) : sum[TOKEN_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (enable_s3) begin
      refilled_s4_q <= refilled_s3;
      capped_s4_q   <= capped_s3;
      up_s4_q       <= up_s3_q;
    end
  end

  assign refilled_s4 = refilled_s4_q;
  assign capped_s4 = capped_s4_q;
  assign up_s4 = up_s4_q;

  // Eligible paths, and every pairwise comparison at once
  for (genvar p = 0; p < PATHS; p++) begin : g_eligible
    assign eligible_s4[p] = up_s4_q[p] && !refilled_s4_q[p][TOKEN_W-1];
    for (genvar q = 0; q < PATHS; q++) begin : g_compare
      if (q > p) begin : g_pair
        assign at_least[p][q] = $signed(refilled_s4_q[p]) >= $signed(refilled_s4_q[q]);
      end else begin : g_none
        assign at_least[p][q] = 1'b1;
      end
    end
  end

  // Pick the most tokens, ties to the lowest path
  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      wins[p] = eligible_s4[p];
      for (int q = 0; q < PATHS; q++) begin
        if ((q < p) && eligible_s4[q] && at_least[q][p]) begin
          wins[p] = 1'b0;
        end
        if ((q > p) && eligible_s4[q] && !at_least[p][q]) begin
          wins[p] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    best_s4 = '0;
    for (int p = PATHS - 1; p >= 0; p--) begin
      if (wins[p]) begin
        best_s4 = PATH_W'(p);
      end
    end
  end

  assign any_eligible_s4 = eligible_s4 != '0;

  // Take the grant from the chosen path
  for (genvar p = 0; p < PATHS; p++) begin : g_take
    assign taken_s4[p] = refilled_s4_q[p] - TOKEN_W'({length_s4, RATE_FRAC'(0)});
    assign tokens_new_s4[p] = (take_s4 && wins[p]) ? taken_s4[p] : refilled_s4_q[p];
  end

endmodule
