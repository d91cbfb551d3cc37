// Congestion-control doorbell intake

module frb_cc_doorbell
  import frb_cc_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           db_tvalid,
    output logic                           db_tready,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved fields of the doorbell
    input  logic      [          DB_W-1:0] db_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [         FLOWS-1:0] sched_enabled,
    output logic                           doorbell_pipe_valid,
    input  logic                           pipe_doorbell_ready,
    output doorbell_t                      doorbell_pipe_entry,
    output logic                           doorbell_pipe_alone,
    output logic      [      DB_RUN_W-1:0] doorbell_pipe_run,
    output logic      [DB_RUN_BYTES_W-1:0] doorbell_pipe_run_bytes,
    output logic                           doorbell_pipe_run_whole,
    input  logic      [      DB_RUN_W-1:0] pipe_doorbell_absorb,
    output logic      [         FLOWS-1:0] doorbell_sched_pending,
    output logic                           doorbell_regs_taken,
    output logic                           doorbell_regs_drop
);

  localparam int SLOT_W = (DB_QUEUE_DEPTH > 1) ? $clog2(DB_QUEUE_DEPTH) : 1;

  // Slot k places behind a slot, around the ring
  function automatic logic [SLOT_W-1:0] slot_after(input logic [SLOT_W-1:0] slot, input int k);
    int sum;
    sum = int'(slot) + k;
    if (sum >= DB_QUEUE_DEPTH) begin
      sum = sum - DB_QUEUE_DEPTH;
    end
    return SLOT_W'(sum);
  endfunction

  doorbell_t                      in_entry;
  logic                           in_fire;
  logic                           in_accept;
  logic                           push;
  logic                           pop;
  logic      [      DB_RUN_W-1:0] leave_count;
  doorbell_t                      slots_q      [DB_QUEUE_DEPTH];
  logic      [DB_QUEUE_DEPTH-1:0] held_q;
  logic      [DB_QUEUE_DEPTH-1:0] link_q;
  logic      [        FLOW_W-1:0] last_flow_q;
  logic      [DB_QUEUE_DEPTH-1:0] leaving;
  logic      [        SLOT_W-1:0] write_slot_q;
  logic      [        SLOT_W-1:0] read_slot_q;
  logic      [          SLOT_W:0] held_count;
  logic                           taken_q;
  logic                           drop_q;

  // Take a doorbell whenever a slot is free. Ready follows reset directly, so
  // it is high in cycle 0.
  assign db_tready = rst_n && !(&held_q);
  assign in_fire = db_tvalid && db_tready;

  // Drop it against the enable state of the cycle it is taken
  assign in_entry.flow = db_tdata[DB_FLOW_LSB+:FLOW_W];
  assign in_entry.bytes = db_tdata[DB_BYTES_LSB+:UNSENT_W];
  assign in_accept = sched_enabled[in_entry.flow] && (in_entry.bytes != '0);
  assign push = in_fire && in_accept;

  // Hand the oldest doorbell to the pipeline
  assign doorbell_pipe_valid = held_q[read_slot_q];
  assign doorbell_pipe_entry = slots_q[read_slot_q];
  assign pop = doorbell_pipe_valid && pipe_doorbell_ready;

  // Tell the pipeline when no doorbell waits behind the head
  always_comb begin
    held_count = '0;
    for (int i = 0; i < DB_QUEUE_DEPTH; i++) begin
      held_count = held_count + (SLOT_W + 1)'(held_q[i]);
    end
  end

  assign doorbell_pipe_alone = held_count <= (SLOT_W + 1)'(1);

  // Find the run of the head's flow right behind the head. An entry's link
  // says that its flow is that of the doorbell queued just before it.
  always_comb begin
    logic member;
    member = 1'b1;
    doorbell_pipe_run = '0;
    doorbell_pipe_run_bytes = DB_RUN_BYTES_W'(slots_q[read_slot_q].bytes);
    for (int k = 1; k < DB_QUEUE_DEPTH; k++) begin
      member = member && held_q[slot_after(read_slot_q, k)] && link_q[slot_after(read_slot_q, k)];
      if (member) begin
        doorbell_pipe_run = doorbell_pipe_run + 1'b1;
        doorbell_pipe_run_bytes = doorbell_pipe_run_bytes +
            DB_RUN_BYTES_W'(slots_q[slot_after(read_slot_q, k)].bytes);
      end
    end
  end

  assign doorbell_pipe_run_whole = held_count == (SLOT_W + 1)'(doorbell_pipe_run) + 1'b1;

  // Remove the head on a pop, or the run that the pipeline applied with the
  // head popped in the last cycle. The two never meet, because the run's
  // flow is then in the pipeline and its doorbells cannot be taken.
  assign leave_count = pop ? DB_RUN_W'(1) : pipe_doorbell_absorb;

  always_comb begin
    leaving = '0;
    for (int k = 0; k < DB_QUEUE_DEPTH - 1; k++) begin
      if (DB_RUN_W'(k) < leave_count) begin
        leaving[slot_after(read_slot_q, k)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= '0;
      write_slot_q <= '0;
      read_slot_q  <= '0;
    end else begin
      if (push) begin
        write_slot_q <= (write_slot_q == SLOT_W'(DB_QUEUE_DEPTH - 1)) ? '0 : write_slot_q + 1'b1;
      end
      if (leave_count != '0) begin
        read_slot_q <= slot_after(read_slot_q, int'(leave_count));
      end
      for (int i = 0; i < DB_QUEUE_DEPTH; i++) begin
        if (push && (write_slot_q == SLOT_W'(i))) begin
          held_q[i] <= 1'b1;
        end else if (leaving[i]) begin
          held_q[i] <= 1'b0;
        end
      end
    end
  end

  // Store doorbells, whose payload needs no reset
  always_ff @(posedge clk) begin
    if (push) begin
      slots_q[write_slot_q] <= in_entry;
      link_q[write_slot_q]  <= in_entry.flow == last_flow_q;
    end
  end

  // Keep the flow of the last doorbell queued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_flow_q <= '0;
    end else if (push) begin
      last_flow_q <= in_entry.flow;
    end
  end

  // Mark every flow with a doorbell held, through the cycle it is popped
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

endmodule
