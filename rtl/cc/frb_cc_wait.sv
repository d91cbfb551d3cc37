// Eligibility wait of a flow

module frb_cc_wait
  import frb_cc_pkg::*;
#(
    // Cycles from the pass's stamp to its update
    parameter int OFFSET = 5
) (
    input  logic                                 clk,
    input  logic                                 enable_s4,
    input  logic                                 enable_s5,
    input  logic [PATHS-1:0]                     up_s4,
    input  logic [PATHS-1:0][       TOKEN_W-1:0] tokens_s4,
    input  logic [PATHS-1:0][       RECIP_W-1:0] recip_s4,
    input  logic [PATHS-1:0][   RECIP_EXP_W-1:0] recip_exp_s4,
    output logic                                 any_up_s6,
    output logic [ WAIT_W-1:0]                   wait_s6
);

  // A grant leaves at most MSS_MAX bytes of debt on a path whose tokens were
  // not negative, so a negative token count fits in DEBT_W signed bits
  localparam int DEBT_W = $clog2(MSS_MAX) + RATE_FRAC + 1;

  // The product keeps its sign, so an arithmetic shift floors it and the
  // negated result is the rounded-up wait without an adder for the rounding
  localparam int PRODUCT_W = DEBT_W + RECIP_W + 1;
  localparam int SCALED_W = PRODUCT_W - 16;
  localparam int CLAMP_W = WAIT_W + 1;
  localparam logic [CLAMP_W-1:0] CLAMP_MAX = '1;
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;

  logic [PATHS-1:0][   SCALED_W-1:0] scaled_s4;
  logic [PATHS-1:0][   SCALED_W-1:0] scaled_s5_q;
  logic [PATHS-1:0][RECIP_EXP_W-1:0] recip_exp_s5_q;
  logic [PATHS-1:0]                  short_s5_q;
  logic [PATHS-1:0]                  up_s5_q;
  logic [PATHS-1:0][    CLAMP_W-1:0] wait_s5;
  logic [PATHS-1:0][    CLAMP_W-1:0] wait_s6_q;
  logic [PATHS-1:0]                  up_s6_q;
  logic [  CLAMP_W-1:0]              least_s6;

  // Multiply each deficit by the reciprocal of its rate
  for (genvar p = 0; p < PATHS; p++) begin : g_product
    logic signed [PRODUCT_W-1:0] product;

    assign product = $signed(PRODUCT_W'($signed(tokens_s4[p][DEBT_W-1:0]))) *
        $signed({{(PRODUCT_W - RECIP_W) {1'b0}}, recip_s4[p]});
    assign scaled_s4[p] = SCALED_W'(product >>> 16);
  end

  always_ff @(posedge clk) begin
    if (enable_s4) begin
      scaled_s5_q    <= scaled_s4;
      recip_exp_s5_q <= recip_exp_s4;
      up_s5_q        <= up_s4;
      for (int p = 0; p < PATHS; p++) begin
        short_s5_q[p] <= tokens_s4[p][TOKEN_W-1];
      end
    end
  end

  // Shift by the exponent, negate and clamp
  for (genvar p = 0; p < PATHS; p++) begin : g_shift
    logic signed [SCALED_W-1:0] shifted;
    logic        [SCALED_W-1:0] negated;

    assign shifted = $signed(scaled_s5_q[p]) >>> recip_exp_s5_q[p];
    assign negated = -shifted;
    assign wait_s5[p] = !short_s5_q[p] ? '0 :
        (negated[SCALED_W-1:CLAMP_W] != '0) ? CLAMP_MAX : negated[CLAMP_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (enable_s5) begin
      wait_s6_q <= wait_s5;
      up_s6_q   <= up_s5_q;
    end
  end

  // Take the soonest up path and count from the update
  always_comb begin
    least_s6 = CLAMP_MAX;
    for (int p = 0; p < PATHS; p++) begin
      if (up_s6_q[p] && (wait_s6_q[p] < least_s6)) begin
        least_s6 = wait_s6_q[p];
      end
    end
  end

  assign any_up_s6 = up_s6_q != '0;
  assign wait_s6 = !any_up_s6 || (least_s6 <= CLAMP_W'(OFFSET)) ? '0 :
      (least_s6 - CLAMP_W'(OFFSET) > CLAMP_W'(WAIT_MAX)) ? WAIT_MAX :
      WAIT_W'(least_s6 - CLAMP_W'(OFFSET));

endmodule
