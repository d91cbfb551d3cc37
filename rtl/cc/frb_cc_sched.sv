// Congestion-control scheduler

module frb_cc_sched
  import frb_cc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the eligibility time wraps within WAIT_W bits
    input  logic          [TIME_W-1:0] tick_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       tick_lock_valid,
    input  logic          [FLOW_W-1:0] tick_lock_flow,
    input  logic                       pipe_sched_update_valid,
    input  sched_update_t              pipe_sched_update,
    input  logic                       pipe_sched_enable_valid,
    input  logic          [FLOW_W-1:0] pipe_sched_enable_flow,
    input  logic                       regs_sched_disable_valid,
    input  logic          [FLOW_W-1:0] regs_sched_disable_flow,
    input  logic          [ FLOWS-1:0] doorbell_sched_pending,
    input  logic          [ FLOWS-1:0] pipe_sched_active,
    input  logic          [ FLOWS-1:0] grant_sched_queued,
    input  logic                       grant_pipe_credit,
    output logic                       sched_pipe_attempt_valid,
    input  logic                       pipe_sched_attempt_ready,
    output logic          [FLOW_W-1:0] sched_pipe_attempt_flow,
    output logic          [ FLOWS-1:0] sched_enabled,
    output logic          [ FLOWS-1:0] sched_busy
);

  logic [  FLOWS-1:0] enabled_q;
  logic [  FLOWS-1:0] sendable_q;
  logic [  FLOWS-1:0] due_q;
  logic [ WAIT_W-1:0] deadline_q      [FLOWS];
  logic [ WAIT_W-1:0] now;
  logic [ WAIT_W-1:0] update_deadline;
  logic               update_due;
  logic [  FLOWS-1:0] locked;
  logic [  FLOWS-1:0] ready;
  logic [  FLOWS-1:0] pick;
  logic [2*FLOWS-1:0] request;
  logic [2*FLOWS-1:0] covered;
  logic [2*FLOWS-1:0] first;
  logic [ FLOW_W-1:0] start_q;
  logic               attempt_fire;

  assign now = tick_time[WAIT_W-1:0];

  // Enable state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_q <= '0;
    end else begin
      for (int f = 0; f < FLOWS; f++) begin
        if (regs_sched_disable_valid && (regs_sched_disable_flow == FLOW_W'(f))) begin
          enabled_q[f] <= 1'b0;
        end else if (pipe_sched_enable_valid && (pipe_sched_enable_flow == FLOW_W'(f))) begin
          enabled_q[f] <= 1'b1;
        end
      end
    end
  end

  // A wait of w cycles makes the flow due in cycle u + w. Store the cycle
  // before it, so the compare can set a registered due bit one cycle ahead.
  assign update_due = (pipe_sched_update.wait_cycles <= WAIT_W'(1));
  assign update_deadline = now + pipe_sched_update.wait_cycles - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sendable_q <= '0;
      due_q      <= '0;
      for (int f = 0; f < FLOWS; f++) begin
        deadline_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < FLOWS; f++) begin
        if (pipe_sched_update_valid && (pipe_sched_update.flow == FLOW_W'(f))) begin
          sendable_q[f] <= pipe_sched_update.unsent_nonzero && pipe_sched_update.any_up;
          due_q[f]      <= update_due;
          deadline_q[f] <= update_deadline;
        end else if (!due_q[f] && (deadline_q[f] == now)) begin
          due_q[f] <= 1'b1;
        end
      end
    end
  end

  // Flows ready for a grant attempt in this cycle
  always_comb begin
    locked = '0;
    locked[tick_lock_flow] = tick_lock_valid;
  end

  assign ready = enabled_q & sendable_q & due_q & ~doorbell_sched_pending & ~pipe_sched_active &
      ~locked;

  // Pick among them in turn, from the flow after the last one picked. The
  // search is a log-depth prefix over both halves of the doubled request,
  // because a borrow chain across 64 requesters does not fit the cycle.
  always_comb begin
    for (int f = 0; f < FLOWS; f++) begin
      request[f] = ready[f] && (FLOW_W'(f) >= start_q);
    end
    request[2*FLOWS-1:FLOWS] = ready;
    covered = request << 1;
    for (int shift = 1; shift < 2 * FLOWS; shift *= 2) begin
      covered |= covered << shift;
    end
    first = request & ~covered;
    pick  = first[FLOWS-1:0] | first[2*FLOWS-1:FLOWS];
  end

  always_comb begin
    sched_pipe_attempt_flow = '0;
    for (int f = 0; f < FLOWS; f++) begin
      if (pick[f]) begin
        sched_pipe_attempt_flow |= FLOW_W'(f);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (attempt_fire) begin
      start_q <= sched_pipe_attempt_flow + 1'b1;
    end
  end

  assign sched_pipe_attempt_valid = grant_pipe_credit && (ready != '0);
  assign attempt_fire = sched_pipe_attempt_valid && pipe_sched_attempt_ready;

  assign sched_enabled = enabled_q;
  assign sched_busy = doorbell_sched_pending | pipe_sched_active | grant_sched_queued;

endmodule
