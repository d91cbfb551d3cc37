// Refill checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_cc_refill_chk
  import frb_cc_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                enable_s1,
    input logic                                enable_s2,
    input logic [         STAMP_W-1:0]         now_s1,
    input logic [           PATHS-1:0]         up_s1,
    input logic [PATHS-1:0][  RATE_W-1:0]      rate_s1,
    input logic [PATHS-1:0][ TOKEN_W-1:0]      tokens_s1,
    input logic [PATHS-1:0][ STAMP_W-1:0]      stamp_s1,
    input logic [         BURST_W-1:0]         burst,
    input logic                                take_s3,
    input logic [           MSS_W-1:0]         length_s3,
    input logic [PATHS-1:0][ TOKEN_W-1:0]      refilled_s3,
    input logic [           PATHS-1:0]         eligible_s3,
    input logic [          PATH_W-1:0]         best_s3,
    input logic [PATHS-1:0][ TOKEN_W-1:0]      tokens_new_s3
);

  longint sum_s1[PATHS];
  longint sum_s2_q[PATHS];
  longint sum_s3_q[PATHS];
  logic [PATHS-1:0] up_s2_q;
  logic [PATHS-1:0] up_s3_q;
  logic [PATHS-1:0][TOKEN_W-1:0] tokens_s2_q;
  logic [PATHS-1:0][TOKEN_W-1:0] tokens_s3_q;
  logic [PATHS-1:0] refill_right;
  logic [PATHS-1:0] take_right;
  logic [PATHS-1:0] nonnegative_s3;

  // Sum the tokens and the full product without any clipping
  always_comb begin
    logic [STAMP_W-1:0] elapsed;
    for (int p = 0; p < PATHS; p++) begin
      elapsed = now_s1 - stamp_s1[p];
      sum_s1[p] = longint'($signed(tokens_s1[p])) + longint'(rate_s1[p]) * longint'(elapsed);
    end
  end

  always_ff @(posedge clk) begin
    if (enable_s1) begin
      sum_s2_q    <= sum_s1;
      up_s2_q     <= up_s1;
      tokens_s2_q <= tokens_s1;
    end
    if (enable_s2) begin
      sum_s3_q    <= sum_s2_q;
      up_s3_q     <= up_s2_q;
      tokens_s3_q <= tokens_s2_q;
    end
  end

  // Up paths take the sum clipped at the burst, down paths keep their tokens
  always_comb begin
    longint cap;
    longint expected;
    cap = longint'(burst) * 4096;
    for (int p = 0; p < PATHS; p++) begin
      expected = !up_s3_q[p] ? longint'($signed(tokens_s3_q[p])) :
          (sum_s3_q[p] > cap) ? cap : sum_s3_q[p];
      refill_right[p] = longint'($signed(refilled_s3[p])) == expected;
      take_right[p] = longint'($signed(tokens_new_s3[p])) ==
          ((take_s3 && (PATH_W'(p) == best_s3)) ? expected - longint'(length_s3) * 4096 : expected);
    end
  end

  a_refill :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_s1 ##1 enable_s2 |=> refill_right == '1);

  a_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_s1 ##1 enable_s2 |=> take_right == '1);

  // Eligible means up with tokens of zero or more
  for (genvar p = 0; p < PATHS; p++) begin : g_nonnegative
    assign nonnegative_s3[p] = !refilled_s3[p][TOKEN_W-1];
  end

  a_eligible_up_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_s1 ##1 enable_s2 |=> eligible_s3 == (up_s3_q & nonnegative_s3));

  a_take_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_s1 ##1 enable_s2 ##1 take_s3 |-> eligible_s3[best_s3]);

endmodule

bind frb_cc_pipe frb_cc_refill_chk u_refill_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable_s1    (valid_q[1]),
    .enable_s2    (valid_q[2]),
    .now_s1       (now_s1),
    .up_s1        (up_s1),
    .rate_s1      (rate_s1),
    .tokens_s1    (tokens_s1),
    .stamp_s1     (stamp_s1),
    .burst        (regs_params.burst),
    .take_s3      (grant_s3),
    .length_s3    (length_s3_q),
    .refilled_s3  (refilled_s3),
    .eligible_s3  (eligible_s3),
    .best_s3      (best_s3),
    .tokens_new_s3(tokens_new_s3)
);
