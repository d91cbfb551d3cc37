// Grant legality proof

module frb_fv_cc_grant_legal
  import frb_cc_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            enable_s1,
    input logic                            enable_s2,
    input logic [         STAMP_W-1:0]     now_s1,
    input logic [           PATHS-1:0]     up_s1,
    input logic [PATHS-1:0][ RATE_W-1:0]   rate_s1,
    input logic [PATHS-1:0][TOKEN_W-1:0]   tokens_s1,
    input logic [PATHS-1:0][STAMP_W-1:0]   stamp_s1,
    input logic [         BURST_W-1:0]     burst,
    input logic                            take_s3,
    input logic [           MSS_W-1:0]     length_s3
);

  localparam int TOTAL_W = RATE_W + STAMP_W + 2;

  logic [           PATHS-1:0]   up_s3;
  logic [PATHS-1:0][TOKEN_W-1:0] refilled_s3;
  logic [           PATHS-1:0]   capped_s3;
  logic [           PATHS-1:0]   eligible_s3;
  logic                          any_eligible_s3;
  logic [          PATH_W-1:0]   best_s3;
  logic [PATHS-1:0][TOKEN_W-1:0] tokens_new_s3;

  frb_cc_refill dut (.*);

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);

  // The pipeline grants only when some path is eligible
  always_comb assume (!take_s3 || any_eligible_s3);

  // Follow the up bits to the decision, as the refill checker does
  logic [PATHS-1:0] up_s2_q;
  logic [PATHS-1:0] up_s3_q;
  logic             loaded_s2_q;
  logic             loaded_s3_q;

  always_ff @(posedge clk) begin
    if (enable_s1) up_s2_q <= up_s1;
    if (enable_s2) up_s3_q <= up_s2_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_s2_q <= 1'b0;
      loaded_s3_q <= 1'b0;
    end else begin
      loaded_s2_q <= loaded_s2_q || enable_s1;
      loaded_s3_q <= loaded_s3_q || (enable_s2 && loaded_s2_q);
    end
  end

  // Lemmas: the sums held in S3 lie above the lowest stored tokens, and the
  // up bits agree with the checker's copy
  for (genvar p = 0; p < PATHS; p++) begin : g_range
    always @(posedge clk)
      if (rst_n && loaded_s3_q)
        assert property ($signed(dut.total_s3_q[p]) >= -$signed(TOTAL_W'(1) << (TOKEN_W - 1)));
  end

  always @(posedge clk) if (rst_n) assert property (!loaded_s3_q || loaded_s2_q);
  always @(posedge clk) if (rst_n && loaded_s2_q) assert property (dut.up_s2_q == up_s2_q);
  always @(posedge clk) if (rst_n && loaded_s3_q) assert property (up_s3 == up_s3_q);

  // Grant legality from the pipe checker: an eligible path with the most
  // tokens, ties to the lowest
  logic best_is_best;

  always_comb begin
    best_is_best = eligible_s3[best_s3];
    for (int p = 0; p < PATHS; p++) begin
      if (eligible_s3[p] && ($signed(refilled_s3[p]) > $signed(refilled_s3[best_s3]))) begin
        best_is_best = 1'b0;
      end
      if (eligible_s3[p] && (refilled_s3[p] == refilled_s3[best_s3]) && (PATH_W'(p) < best_s3))
      begin
        best_is_best = 1'b0;
      end
    end
  end

  // a_grant_legal, a_take_eligible
  always @(posedge clk) if (rst_n && take_s3) assert property (best_is_best);

  // a_grant_eligible, without the path count
  always @(posedge clk) if (rst_n && take_s3) assert property (!refilled_s3[best_s3][TOKEN_W-1]);

  // a_eligible_up_tokens: eligible means up with tokens of zero or more
  logic [PATHS-1:0] nonnegative_s3;

  for (genvar p = 0; p < PATHS; p++) begin : g_eligible
    assign nonnegative_s3[p] = !refilled_s3[p][TOKEN_W-1];
  end

  always @(posedge clk)
    if (rst_n && loaded_s3_q) assert property (eligible_s3 == (up_s3_q & nonnegative_s3));

endmodule
