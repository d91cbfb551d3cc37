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
    input logic                           doorbell_pipe_run,
    input logic      [DB_RUN_BYTES_W-1:0] doorbell_pipe_run_bytes,
    input logic                           pipe_doorbell_absorb,
    input logic      [         FLOWS-1:0] doorbell_sched_pending,
    input logic                           doorbell_regs_taken,
    input logic                           doorbell_regs_drop
);

  localparam int COUNT_W = $clog2(DB_QUEUE_DEPTH + 1);

  doorbell_t                      taken;
  logic                           fire;
  logic                           accept;
  logic                           pop;
  logic      [       COUNT_W-1:0] run_expect;
  logic      [DB_RUN_BYTES_W-1:0] run_bytes_expect;
  logic                           run_split;
  logic      [         FLOWS-1:0] pending_expect;
  doorbell_t                      shadow_q         [DB_QUEUE_DEPTH];
  logic      [       COUNT_W-1:0] count_q;
  logic                           pop_q;
  logic      [        FLOW_W-1:0] run_flow_q;
  logic      [       COUNT_W-1:0] run_count_q;
  logic                           run_split_q;
  logic                           fire_q;
  logic                           drop_expect_q;

  assign fire = db_tvalid && db_tready;
  assign taken.flow = db_tdata[DB_FLOW_LSB+:FLOW_W];
  assign taken.bytes = db_tdata[DB_BYTES_LSB+:UNSENT_W];
  assign accept = fire && sched_enabled[taken.flow] && (taken.bytes != '0);
  assign pop = doorbell_pipe_valid && pipe_doorbell_ready;

  // Count the head's flow behind the head in the copy, and note whether
  // another flow's doorbell lies between two of them
  always_comb begin
    logic other;
    other = 1'b0;
    run_expect = '0;
    run_split = 1'b0;
    run_bytes_expect = DB_RUN_BYTES_W'(shadow_q[0].bytes);
    for (int k = 1; k < DB_QUEUE_DEPTH; k++) begin
      if (k < int'(count_q)) begin
        if (shadow_q[k].flow == shadow_q[0].flow) begin
          run_expect = run_expect + 1'b1;
          run_bytes_expect = run_bytes_expect + DB_RUN_BYTES_W'(shadow_q[k].bytes);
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
  // the head, and an applied run the first doorbells of its flow, as many as
  // were queued behind the head at its pop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q       <= '0;
      pop_q         <= 1'b0;
      run_flow_q    <= '0;
      run_count_q   <= '0;
      run_split_q   <= 1'b0;
      fire_q        <= 1'b0;
      drop_expect_q <= 1'b0;
    end else begin
      doorbell_t next[DB_QUEUE_DEPTH];
      int kept;
      int absorb_left;
      next = shadow_q;
      kept = 0;
      absorb_left = pipe_doorbell_absorb ? int'(run_count_q) : 0;
      for (int k = 0; k < DB_QUEUE_DEPTH; k++) begin
        if (k < int'(count_q)) begin
          if (k == 0 && pop) begin
          end else if ((absorb_left > 0) && (shadow_q[k].flow == run_flow_q)) begin
            absorb_left = absorb_left - 1;
          end else begin
            next[kept] = shadow_q[k];
            kept = kept + 1;
          end
        end
      end
      if (accept && (kept < DB_QUEUE_DEPTH)) begin
        next[kept] = taken;
        kept = kept + 1;
      end
      shadow_q      <= next;
      count_q       <= COUNT_W'(kept);
      pop_q         <= pop;
      run_flow_q    <= shadow_q[0].flow;
      run_count_q   <= pop ? run_expect : '0;
      run_split_q   <= pop && run_split;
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
    doorbell_pipe_valid && !pipe_doorbell_ready && !pipe_doorbell_absorb |=>
      doorbell_pipe_valid && $stable(
      doorbell_pipe_entry
  ));

  // Run of the head's flow, and its removal in the cycle after the head's pop
  a_pipe_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_pipe_valid |-> doorbell_pipe_run == (run_expect != '0));

  a_pipe_run_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_pipe_valid |-> doorbell_pipe_run_bytes == run_bytes_expect);

  a_absorb_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_doorbell_absorb |-> pop_q && (run_count_q != '0));

  // A run is never popped while it is being removed
  a_absorb_not_run_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_doorbell_absorb && pop |-> doorbell_pipe_entry.flow != run_flow_q);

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
  c_run_absorbed :
  cover property (@(posedge clk) disable iff (!rst_n)
    pipe_doorbell_absorb && (run_count_q == COUNT_W'(DB_QUEUE_DEPTH - 1)));

  c_run_split_absorbed :
  cover property (@(posedge clk) disable iff (!rst_n) pipe_doorbell_absorb && run_split_q);

  c_run_absorbed_with_pop :
  cover property (@(posedge clk) disable iff (!rst_n) pipe_doorbell_absorb && pop);

  c_run_left_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
    pop_q && (run_count_q != '0) && !pipe_doorbell_absorb);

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
    .doorbell_pipe_run      (doorbell_pipe_run),
    .doorbell_pipe_run_bytes(doorbell_pipe_run_bytes),
    .pipe_doorbell_absorb   (pipe_doorbell_absorb),
    .doorbell_sched_pending (doorbell_sched_pending),
    .doorbell_regs_taken    (doorbell_regs_taken),
    .doorbell_regs_drop     (doorbell_regs_drop)
);
