// FIFO checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_fifo_chk #(
    parameter int W = 1,
    parameter int DEPTH = 2,
    localparam int CW = $clog2(DEPTH + 1),
    localparam int PW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic          clk,
    input logic          rst_n,
    input logic          push_valid,
    input logic          push_ready,
    input logic [ W-1:0] push_data,
    input logic          pop_valid,
    input logic          pop_ready,
    input logic [ W-1:0] pop_data,
    input logic [CW-1:0] count
);

  // Own copy of the entries in push order
  logic [ W-1:0] shadow_q[DEPTH];
  logic [PW-1:0] head_q;
  logic [PW-1:0] tail_q;
  logic [CW-1:0] count_q;
  logic          push_fire;
  logic          pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_fire) begin
        shadow_q[tail_q] <= push_data;
        tail_q <= (tail_q == PW'(DEPTH - 1)) ? '0 : tail_q + 1'b1;
      end
      if (pop_fire) begin
        head_q <= (head_q == PW'(DEPTH - 1)) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + CW'(push_fire) - CW'(pop_fire);
    end
  end

  // In order, nothing lost or duplicated
  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_data == shadow_q[head_q]);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == count_q);
  a_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CW'(DEPTH));
  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (count != CW'(DEPTH)));
  a_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));

endmodule

bind frb_fifo frb_fifo_chk #(
    .W    ($bits(T)),
    .DEPTH(DEPTH)
) u_frb_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);
