// Round-robin arbiter

module frb_rr_arb #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant
);

  logic [N-1:0] mask_q;
  logic [N-1:0] req_masked;
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_plain;

  assign req_masked   = req & mask_q;
  assign grant_masked = req_masked & ~(req_masked - 1'b1);
  assign grant_plain  = req & ~(req - 1'b1);
  assign grant        = (req_masked != '0) ? grant_masked : grant_plain;

  // Give priority to the requesters above the last grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (req != '0)) begin
      mask_q <= ~((grant - 1'b1) | grant);
    end
  end

endmodule
