// Doorbell intake checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_cc_doorbell_chk
  import frb_cc_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         db_tvalid,
    input logic                                         db_tready,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved fields of the doorbell
    input logic      [                        DB_W-1:0] db_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [                       FLOWS-1:0] sched_enabled,
    input logic                                         doorbell_pipe_valid,
    input logic                                         pipe_doorbell_ready,
    input doorbell_t                                    doorbell_pipe_entry,
    input logic      [DB_QUEUE_DEPTH-1:1][UNSENT_W-1:0] doorbell_pipe_run_bytes,
    input logic      [                       FLOWS-1:0] doorbell_sched_pending,
    input logic                                         doorbell_regs_taken,
    input logic                                         doorbell_regs_drop
);

  localparam int COUNT_W = $clog2(DB_QUEUE_DEPTH + 1);

  doorbell_t                                    taken;
  logic                                         fire;
  logic                                         accept;
  logic                                         pop;
  logic      [DB_QUEUE_DEPTH-1:1][UNSENT_W-1:0] run_expect;
  logic      [                    COUNT_W-1:0] run_count;
  logic                                         run_split;
  logic      [                      FLOWS-1:0] pending_expect;
  doorbell_t                                    shadow_q         [DB_QUEUE_DEPTH];
  logic      [                    COUNT_W-1:0] count_q;
  logic                                         fire_q;
  logic                                         drop_expect_q;

  assign fire = db_tvalid && db_tready;
  assign taken.flow = db_tdata[DB_FLOW_LSB+:FLOW_W];
  assign taken.bytes = db_tdata[DB_BYTES_LSB+:UNSENT_W];
  assign accept = fire && sched_enabled[taken.flow] && (taken.bytes != '0);
  assign pop = doorbell_pipe_valid && pipe_doorbell_ready;

  // List the head's flow behind the head in the copy, and note whether
  // another flow's doorbell lies between two of them
  always_comb begin
    logic other;
    other = 1'b0;
    run_expect = '0;
    run_count = '0;
    run_split = 1'b0;
    for (int k = 1; k < DB_QUEUE_DEPTH; k++) begin
      if (k < int'(count_q)) begin
        if (shadow_q[k].flow == shadow_q[0].flow) begin
          run_expect[k] = shadow_q[k].bytes;
          run_count = run_count + 1'b1;
          run_split = run_split || other;
        end else begin
          other = 1'b1;
        end
      end
    end
  end

  always_comb begin
    pending_expect = '0;
    for (int k = 0; k < DB_QUEUE_DEPTH; k++) begin
      if (k < int'(count_q)) begin
        pending_expect[shadow_q[k].flow] = 1'b1;
      end
    end
  end

  // Keep a copy of the accepted doorbells in arrival order. A pop removes
  // the head and every doorbell of its flow.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q       <= '0;
      fire_q        <= 1'b0;
      drop_expect_q <= 1'b0;
    end else begin
      doorbell_t next[DB_QUEUE_DEPTH];
      int kept;
      next = shadow_q;
      kept = 0;
      for (int k = 0; k < DB_QUEUE_DEPTH; k++) begin
        if ((k < int'(count_q)) && !(pop && (shadow_q[k].flow == shadow_q[0].flow))) begin
          next[kept] = shadow_q[k];
          kept = kept + 1;
        end
      end
      if (accept && (kept < DB_QUEUE_DEPTH)) begin
        next[kept] = taken;
        kept = kept + 1;
      end
      shadow_q      <= next;
      count_q       <= COUNT_W'(kept);
      fire_q        <= fire;
      drop_expect_q <= fire && !accept;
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
    doorbell_pipe_valid |-> doorbell_pipe_entry == shadow_q[0]);

  a_pipe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_pipe_valid && !pipe_doorbell_ready |=> doorbell_pipe_valid && $stable(
      doorbell_pipe_entry
  ));

  // Run of the head's flow, in arrival order by slot
  a_pipe_run_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_pipe_valid |-> doorbell_pipe_run_bytes == run_expect);

  a_pipe_entry_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_pipe_valid |-> doorbell_pipe_entry.bytes != '0);

  // Pending from the cycle after a doorbell is taken through the cycle it leaves
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) doorbell_sched_pending == pending_expect);

  // Counts
  a_taken_count :
  assert property (@(posedge clk) disable iff (!rst_n) doorbell_regs_taken == fire_q);

  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) doorbell_regs_drop == drop_expect_q);

  // Cover points
  c_run_popped :
  cover property (@(posedge clk) disable iff (!rst_n)
    pop && (run_count == COUNT_W'(DB_QUEUE_DEPTH - 1)));

  c_run_split_popped :
  cover property (@(posedge clk) disable iff (!rst_n) pop && run_split);

  c_run_popped_with_push :
  cover property (@(posedge clk) disable iff (!rst_n) pop && (run_count != '0) && accept);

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
    .doorbell_pipe_run_bytes(doorbell_pipe_run_bytes),
    .doorbell_sched_pending (doorbell_sched_pending),
    .doorbell_regs_taken    (doorbell_regs_taken),
    .doorbell_regs_drop     (doorbell_regs_drop)
);
