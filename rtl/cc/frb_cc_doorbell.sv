// Congestion-control doorbell intake

module frb_cc_doorbell
  import frb_cc_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            db_tvalid,
    output logic                                            db_tready,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved fields of the doorbell
    input  logic      [                           DB_W-1:0] db_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [                          FLOWS-1:0] sched_enabled,
    output logic                                            doorbell_pipe_valid,
    input  logic                                            pipe_doorbell_ready,
    output doorbell_t                                       doorbell_pipe_entry,
    output logic      [DB_QUEUE_DEPTH-1:1][UNSENT_W-1:0]    doorbell_pipe_run_bytes,
    output logic      [                          FLOWS-1:0] doorbell_sched_pending,
    output logic                                            doorbell_regs_taken,
    output logic                                            doorbell_regs_drop
);

  localparam int COUNT_W = $clog2(DB_QUEUE_DEPTH + 1);

  doorbell_t                      in_entry;
  logic                           in_fire;
  logic                           in_accept;
  logic                           push;
  logic                           pop;
  doorbell_t                      slots_q        [DB_QUEUE_DEPTH];
  logic      [DB_QUEUE_DEPTH-1:0] held_q;
  logic      [DB_QUEUE_DEPTH-1:0] member;
  logic      [DB_QUEUE_DEPTH-1:0] leaving;
  doorbell_t                      slots_next     [DB_QUEUE_DEPTH];
  logic      [DB_QUEUE_DEPTH-1:0] held_next;
  logic                           taken_q;
  logic                           drop_q;

  // Take a doorbell whenever a slot is free. Ready follows reset directly, so
  // it is high in cycle 0.
  assign db_tready = rst_n && !held_q[DB_QUEUE_DEPTH-1];
  assign in_fire = db_tvalid && db_tready;

  // Drop it against the enable state of the cycle it is taken
  assign in_entry.flow = db_tdata[DB_FLOW_LSB+:FLOW_W];
  assign in_entry.bytes = db_tdata[DB_BYTES_LSB+:UNSENT_W];
  assign in_accept = sched_enabled[in_entry.flow] && (in_entry.bytes != '0);
  assign push = in_fire && in_accept;

  // Hand the oldest doorbell to the pipeline. The queue is kept in arrival
  // order from slot 0, so slot 0 is the head.
  assign doorbell_pipe_valid = held_q[0];
  assign doorbell_pipe_entry = slots_q[0];
  assign pop = held_q[0] && pipe_doorbell_ready;

  // Find the run, every doorbell of the head's flow behind the head, with
  // other flows' doorbells between them or not. Its bytes go out by slot, so
  // in arrival order, and zero where a slot holds another flow's doorbell.
  always_comb begin
    member = '0;
    for (int k = 1; k < DB_QUEUE_DEPTH; k++) begin
      member[k] = held_q[k] && (slots_q[k].flow == slots_q[0].flow);
      doorbell_pipe_run_bytes[k] = member[k] ? slots_q[k].bytes : '0;
    end
  end

  // Remove the head and its run together, since the pass that pops the head
  // applies or drops them all
  assign leaving = pop ? (member | DB_QUEUE_DEPTH'(1)) : '0;

  // Close up the queue behind the leaving doorbells and append the new one
  always_comb begin
    logic [COUNT_W-1:0] rank;
    rank       = '0;
    held_next  = '0;
    slots_next = slots_q;
    for (int i = 0; i < DB_QUEUE_DEPTH; i++) begin
      if (held_q[i] && !leaving[i]) begin
        slots_next[rank[COUNT_W-2:0]] = slots_q[i];
        held_next[rank[COUNT_W-2:0]]  = 1'b1;
        rank = rank + 1'b1;
      end
    end
    if (push && (rank < COUNT_W'(DB_QUEUE_DEPTH))) begin
      slots_next[rank[COUNT_W-2:0]] = in_entry;
      held_next[rank[COUNT_W-2:0]]  = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_next;
    end
  end

  // Store doorbells, whose payload needs no reset
  always_ff @(posedge clk) begin
    slots_q <= slots_next;
  end

  // Mark every flow with a doorbell held, through the cycle it leaves
  always_comb begin
    doorbell_sched_pending = '0;
    for (int i = 0; i < DB_QUEUE_DEPTH; i++) begin
      if (held_q[i]) begin
        doorbell_sched_pending[slots_q[i].flow] = 1'b1;
      end
    end
  end

  // Count doorbells taken and dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      drop_q  <= 1'b0;
    end else begin
      taken_q <= in_fire;
      drop_q  <= in_fire && !in_accept;
    end
  end

  assign doorbell_regs_taken = taken_q;
  assign doorbell_regs_drop  = drop_q;

  if (DB_QUEUE_DEPTH < 2 || (DB_QUEUE_DEPTH & (DB_QUEUE_DEPTH - 1)) != 0) begin : g_depth_check
    $error("frb_cc_doorbell needs a queue depth that is a power of two, at least 2");
  end

endmodule
