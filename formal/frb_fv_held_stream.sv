// Stream held until taken

// The source of a valid/ready stream keeps an item that was not taken, as a
// FIFO head does
module frb_fv_held_stream #(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input T     data
);

  logic wait_q;
  T     held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
    end else begin
      wait_q <= valid && !ready;
    end
  end

  always_ff @(posedge clk) begin
    held_q <= data;
  end

  always_comb if (wait_q) assume (valid && (data == held_q));

endmodule
