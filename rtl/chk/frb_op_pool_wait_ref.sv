// Op pool issue wait counter

module frb_op_pool_wait_ref
  import frb_pkg::*;
#(
    localparam int WAIT_W = $clog2(NUM_SRC + 1)
) (
    input logic clk,
    input logic rst_n,

    // Sources with an op to issue and not blocked, loads into T0 and cancels
    input logic [NUM_SRC-1:0] waiting,
    input logic [NUM_SRC-1:0] src_issue,
    input logic               maint_force,
    input logic [NUM_SRC-1:0] cancel,

    output logic [NUM_SRC-1:0][WAIT_W-1:0] passed_by
);

  // Count round-robin grants that pass a waiting source by; forced
  // maintenance slots and replays are not round-robin grants
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_by <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (!waiting[s] || src_issue[s] || cancel[s]) begin
          passed_by[s] <= '0;
        end else if ((src_issue != '0) && !maint_force) begin
          passed_by[s] <= passed_by[s] + 1'b1;
        end
      end
    end
  end

endmodule
