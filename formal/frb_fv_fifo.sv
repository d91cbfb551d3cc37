// FIFO proof

module frb_fv_fifo #(
    parameter int DEPTH = 3,
    parameter int SEQ_W = 3,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [SEQ_W-1:0] push_data,
    input logic             pop_ready
);

  logic             push_ready;
  logic             pop_valid;
  logic [SEQ_W-1:0] pop_data;
  logic [   CW-1:0] count;

  frb_fifo #(
      .T    (logic [SEQ_W-1:0]),
      .DEPTH(DEPTH)
  ) dut (
      .*
  );

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  // Number pushes and pops
  logic [SEQ_W-1:0] in_seq_q;
  logic [SEQ_W-1:0] out_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_seq_q  <= '0;
      out_seq_q <= '0;
    end else begin
      if (push_valid && push_ready) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
      if (pop_valid && pop_ready) begin
        out_seq_q <= out_seq_q + 1'b1;
      end
    end
  end

  // Environment
  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);
  // Each push carries its own number; the FIFO does not look at data
  always_comb assume (push_data == in_seq_q);

  // In order, nothing lost or duplicated: each pop gives the next number pushed
  always @(posedge clk) if (rst_n) assert property (!pop_valid || (pop_data == out_seq_q));
  // The count is pushes less pops, and stays within the depth
  always @(posedge clk) if (rst_n) assert property (count == CW'(SEQ_W'(in_seq_q - out_seq_q)));
  always @(posedge clk) if (rst_n) assert property (count <= CW'(DEPTH));
  // Ready and valid follow the count
  always @(posedge clk) if (rst_n) assert property (push_ready == (count != CW'(DEPTH)));
  always @(posedge clk) if (rst_n) assert property (pop_valid == (count != '0));

endmodule
