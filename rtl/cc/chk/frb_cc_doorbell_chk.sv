// Doorbell intake checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_cc_doorbell_chk
  import frb_cc_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           db_tvalid,
    input logic                           db_tready,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved fields of the doorbell
    input logic      [          DB_W-1:0] db_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [         FLOWS-1:0] sched_enabled,
    input logic                           doorbell_pipe_valid,
    input logic                           pipe_doorbell_ready,
    input doorbell_t                      doorbell_pipe_entry,
    input logic                           doorbell_pipe_alone,
    input logic      [      DB_RUN_W-1:0] doorbell_pipe_run,
    input logic      [DB_RUN_BYTES_W-1:0] doorbell_pipe_run_bytes,
    input logic                           doorbell_pipe_run_whole,
    input logic      [      DB_RUN_W-1:0] pipe_doorbell_absorb,
    input logic      [         FLOWS-1:0] doorbell_sched_pending,
    input logic                           doorbell_regs_taken,
    input logic                           doorbell_regs_drop
);

  localparam int COUNT_W = $clog2(DB_QUEUE_DEPTH + 1);
  localparam int INDEX_W = (DB_QUEUE_DEPTH > 1) ? $clog2(DB_QUEUE_DEPTH) : 1;

  doorbell_t                      taken;
  logic                           fire;
  logic                           accept;
  logic                           pop;
  logic      [       COUNT_W-1:0] leave;
  logic      [      DB_RUN_W-1:0] run_expect;
  logic      [DB_RUN_BYTES_W-1:0] run_bytes_expect;
  logic      [      DB_RUN_W-1:0] run_q;
  logic                           pop_q;
  doorbell_t                      shadow_q         [DB_QUEUE_DEPTH];
  logic      [       INDEX_W-1:0] head_q;
  logic      [       INDEX_W-1:0] tail_q;
  logic      [       COUNT_W-1:0] count_q;
  logic      [       COUNT_W-1:0] per_flow_q       [         FLOWS];
  logic                           fire_q;
  logic                           drop_expect_q;

  assign fire = db_tvalid && db_tready;
  assign taken.flow = db_tdata[DB_FLOW_LSB+:FLOW_W];
  assign taken.bytes = db_tdata[DB_BYTES_LSB+:UNSENT_W];
  assign accept = fire && sched_enabled[taken.flow] && (taken.bytes != '0);
  assign pop = doorbell_pipe_valid && pipe_doorbell_ready;
  assign leave = pop ? COUNT_W'(1) : COUNT_W'(pipe_doorbell_absorb);

  // Entry k places behind the head of the copy
  function automatic doorbell_t behind(input int k);
    return shadow_q[(int'(head_q)+k)%DB_QUEUE_DEPTH];
  endfunction

  // Count the head's flow right behind the head, in the copy
  always_comb begin
    logic member;
    member = 1'b1;
    run_expect = '0;
    run_bytes_expect = DB_RUN_BYTES_W'(behind(0).bytes);
    for (int k = 1; k < DB_QUEUE_DEPTH; k++) begin
      member = member && (k < int'(count_q)) && (behind(k).flow == behind(0).flow);
      if (member) begin
        run_expect = run_expect + 1'b1;
        run_bytes_expect = run_bytes_expect + DB_RUN_BYTES_W'(behind(k).bytes);
      end
    end
  end

  // Own copy of the accepted doorbells in order, and a count for every flow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      fire_q        <= 1'b0;
      drop_expect_q <= 1'b0;
      pop_q         <= 1'b0;
      run_q         <= '0;
      for (int f = 0; f < FLOWS; f++) begin
        per_flow_q[f] <= '0;
      end
    end else begin
      if (accept) begin
        shadow_q[tail_q] <= taken;
        tail_q <= (tail_q == INDEX_W'(DB_QUEUE_DEPTH - 1)) ? '0 : tail_q + 1'b1;
      end
      head_q  <= INDEX_W'((int'(head_q) + int'(leave)) % DB_QUEUE_DEPTH);
      count_q <= count_q + COUNT_W'(accept) - leave;
      for (int f = 0; f < FLOWS; f++) begin
        per_flow_q[f] <= per_flow_q[f] + COUNT_W'(accept && (32'(taken.flow) == f)) -
            ((32'(behind(0).flow) == f) ? leave : '0);
      end
      fire_q        <= fire;
      drop_expect_q <= fire && !accept;
      pop_q         <= pop;
      run_q         <= doorbell_pipe_run;
    end
  end

  // Doorbell stream
  a_db_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !db_tready);

  a_db_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    db_tready == (count_q != COUNT_W'(DB_QUEUE_DEPTH)));

  // Pipeline handshake, in order, nothing lost or duplicated
  a_pipe_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) doorbell_pipe_valid == (count_q != '0));

  a_pipe_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_pipe_valid |-> doorbell_pipe_entry == shadow_q[head_q]);

  a_pipe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_pipe_valid && !pipe_doorbell_ready && (pipe_doorbell_absorb == '0) |=>
      doorbell_pipe_valid && $stable(
      doorbell_pipe_entry
  ));

  a_pipe_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_pipe_alone == (count_q <= COUNT_W'(1)));

  // Run of the head's flow, and its removal in the cycle after the head's pop
  a_pipe_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_pipe_valid |-> doorbell_pipe_run == run_expect);

  a_pipe_run_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_pipe_valid |-> doorbell_pipe_run_bytes == run_bytes_expect);

  a_pipe_run_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_pipe_valid |->
      doorbell_pipe_run_whole == (COUNT_W'(doorbell_pipe_run) + 1'b1 == count_q));

  a_absorb_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_doorbell_absorb != '0 |-> pop_q && (pipe_doorbell_absorb == run_q));

  a_absorb_not_with_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_doorbell_absorb != '0 |-> !pop);

  a_pipe_entry_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_pipe_valid |-> doorbell_pipe_entry.bytes != '0);

  // Pending from the cycle after a doorbell is taken through the cycle it is popped
  for (genvar f = 0; f < FLOWS; f++) begin : g_flow
    a_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
      doorbell_sched_pending[f] == (per_flow_q[f] != '0));
  end

  // Counts
  a_taken_count :
  assert property (@(posedge clk) disable iff (!rst_n) doorbell_regs_taken == fire_q);

  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) doorbell_regs_drop == drop_expect_q);

  // Cover points
  c_run_absorbed :
  cover property (@(posedge clk) disable iff (!rst_n)
    pipe_doorbell_absorb == DB_RUN_W'(DB_QUEUE_DEPTH - 1));

  c_run_left_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
    pop_q && (run_q != '0) && (pipe_doorbell_absorb == '0));

  c_doorbell_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    (count_q == COUNT_W'(DB_QUEUE_DEPTH)) && db_tvalid);

endmodule

bind frb_cc_doorbell frb_cc_doorbell_chk u_frb_cc_doorbell_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .db_tvalid              (db_tvalid),
    .db_tready              (db_tready),
    .db_tdata               (db_tdata),
    .sched_enabled          (sched_enabled),
    .doorbell_pipe_valid    (doorbell_pipe_valid),
    .pipe_doorbell_ready    (pipe_doorbell_ready),
    .doorbell_pipe_entry    (doorbell_pipe_entry),
    .doorbell_pipe_alone    (doorbell_pipe_alone),
    .doorbell_pipe_run      (doorbell_pipe_run),
    .doorbell_pipe_run_bytes(doorbell_pipe_run_bytes),
    .doorbell_pipe_run_whole(doorbell_pipe_run_whole),
    .pipe_doorbell_absorb   (pipe_doorbell_absorb),
    .doorbell_sched_pending (doorbell_sched_pending),
    .doorbell_regs_taken    (doorbell_regs_taken),
    .doorbell_regs_drop     (doorbell_regs_drop)
);
