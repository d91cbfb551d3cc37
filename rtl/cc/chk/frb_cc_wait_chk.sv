// Eligibility wait checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_cc_wait_chk
  import frb_cc_pkg::*;
#(
    parameter int OFFSET = 5
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 enable_s4,
    input logic [PATHS-1:0]                     up_s4,
    input logic [PATHS-1:0][       TOKEN_W-1:0] tokens_s4,
    input logic [PATHS-1:0][       RECIP_W-1:0] recip_s4,
    input logic [PATHS-1:0][   RECIP_EXP_W-1:0] recip_exp_s4,
    input logic                                 any_up_s6,
    input logic [ WAIT_W-1:0]                   wait_s6
);

  localparam longint OFFSET_CYCLES = longint'(OFFSET);
  localparam longint WAIT_MAX = (1 << WAIT_W) - 1;

  longint expected_s4;

  // The wait of each short path by the rounded-up formula, the soonest of
  // the up paths, then counted from the update and clamped
  always_comb begin
    longint least;
    longint debt;
    longint wait_path;
    int     shift;
    least = -1;
    for (int p = 0; p < PATHS; p++) begin
      debt = -longint'($signed(tokens_s4[p]));
      shift = 16 + int'(recip_exp_s4[p]);
      wait_path = 0;
      if (up_s4[p]) begin
        if (tokens_s4[p][TOKEN_W-1]) begin
          wait_path = (debt * longint'(recip_s4[p]) + (longint'(1) <<< shift) - 1) >>> shift;
        end
        if ((least < 0) || (wait_path < least)) begin
          least = wait_path;
        end
      end
    end
    if (least <= OFFSET_CYCLES) begin
      expected_s4 = 0;
    end else if (least - OFFSET_CYCLES > WAIT_MAX) begin
      expected_s4 = WAIT_MAX;
    end else begin
      expected_s4 = least - OFFSET_CYCLES;
    end
  end

  a_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_s4 |-> ##2 (longint'(wait_s6) == $past(expected_s4, 2)) &&
      (any_up_s6 == $past(up_s4 != '0, 2)));

endmodule

bind frb_cc_pipe frb_cc_wait_chk #(
    .OFFSET(WAIT_OFFSET)
) u_wait_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .enable_s4   (valid_q[4]),
    .up_s4       (up_s4_q),
    .tokens_s4   (tokens_s4_q),
    .recip_s4    (recip_s4_q),
    .recip_exp_s4(recip_exp_s4_q),
    .any_up_s6   (any_up_s6),
    .wait_s6     (wait_s6)
);
