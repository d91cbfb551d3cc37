// Event pipeline issue checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_cc_pipe_issue_chk
  import frb_cc_pkg::*;
#(
    parameter int COUNT_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               tick_take,
    input logic               age_take,
    input logic               tick_running_q,
    input logic               tick_age_q,
    input logic [COUNT_W-1:0] tick_count_q,
    input logic [COUNT_W-1:0] refresh_count,
    input logic               tick_own,
    input logic               enable_running_q,
    input logic               access_take,
    input logic               access_enable,
    input logic               doorbell_take,
    input logic               attempt_take,
    input logic               slot_free,
    input logic               doorbell_pipe_valid,
    input logic               doorbell_free,
    input logic               sched_pipe_attempt_valid,
    input logic               doorbell_turn
);

  // A tick finds no running tick, and owned slots never overlap
  a_tick_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick_take || age_take |-> !tick_running_q && !(tick_take && age_take));

  a_own_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(tick_own && enable_running_q));

  a_enable_clear_of_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_running_q |-> !tick_take && !age_take);

  a_refresh_reached :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick_running_q && !tick_age_q |-> tick_count_q <= refresh_count);

  a_one_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_take && access_enable |-> !enable_running_q);

  // Doorbells and attempts take turns when both can go
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(doorbell_take && attempt_take));

  a_turns :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free && doorbell_pipe_valid && doorbell_free && sched_pipe_attempt_valid |->
      (doorbell_turn ? doorbell_take : attempt_take));

endmodule

bind frb_cc_pipe_issue frb_cc_pipe_issue_chk #(.COUNT_W(COUNT_W)) u_issue_chk (.*);
