// Scheduler checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_cc_sched_chk
  import frb_cc_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic          [TIME_W-1:0] tick_time,
    input logic                       tick_lock_valid,
    input logic          [FLOW_W-1:0] tick_lock_flow,
    input logic                       pipe_sched_update_valid,
    input sched_update_t              pipe_sched_update,
    input logic                       pipe_sched_enable_valid,
    input logic          [FLOW_W-1:0] pipe_sched_enable_flow,
    input logic                       regs_sched_disable_valid,
    input logic          [FLOW_W-1:0] regs_sched_disable_flow,
    input logic          [ FLOWS-1:0] doorbell_sched_pending,
    input logic          [ FLOWS-1:0] pipe_sched_active,
    input logic          [ FLOWS-1:0] grant_sched_queued,
    input logic                       grant_pipe_credit,
    input logic                       sched_pipe_attempt_valid,
    input logic                       pipe_sched_attempt_ready,
    input logic          [FLOW_W-1:0] sched_pipe_attempt_flow,
    input logic          [ FLOWS-1:0] sched_enabled,
    input logic          [ FLOWS-1:0] sched_busy
);

  localparam int PASSED_W = FLOW_W + 1;

  logic [   FLOWS-1:0] enabled_ref;
  logic [   FLOWS-1:0] sendable_ref;
  logic [  TIME_W-1:0] due_at_ref          [FLOWS];
  logic [   FLOWS-1:0] due_ref;
  logic [   FLOWS-1:0] ready_ref;
  logic [   FLOWS-1:0] blocked_by_doorbell;
  logic [PASSED_W-1:0] passed_q            [FLOWS];
  logic                attempt_fire;

  assign attempt_fire = sched_pipe_attempt_valid && pipe_sched_attempt_ready;

  // Reference readiness, with the eligibility time kept as a full cycle number
  always_comb begin
    for (int f = 0; f < FLOWS; f++) begin
      due_ref[f] = $signed(tick_time - due_at_ref[f]) >= 0;
      ready_ref[f] = enabled_ref[f] && sendable_ref[f] && due_ref[f] &&
          !doorbell_sched_pending[f] && !pipe_sched_active[f] &&
          !(tick_lock_valid && (32'(tick_lock_flow) == f));
      blocked_by_doorbell[f] = enabled_ref[f] && sendable_ref[f] && due_ref[f] &&
          doorbell_sched_pending[f] && !pipe_sched_active[f] &&
          !(tick_lock_valid && (32'(tick_lock_flow) == f));
    end
  end

  // Count the attempts that pass over a flow while it stays ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_ref  <= '0;
      sendable_ref <= '0;
      for (int f = 0; f < FLOWS; f++) begin
        due_at_ref[f] <= '0;
        passed_q[f]   <= '0;
      end
    end else begin
      for (int f = 0; f < FLOWS; f++) begin
        if (pipe_sched_enable_valid && (32'(pipe_sched_enable_flow) == f)) begin
          enabled_ref[f] <= 1'b1;
        end
        if (regs_sched_disable_valid && (32'(regs_sched_disable_flow) == f)) begin
          enabled_ref[f] <= 1'b0;
        end
        if (pipe_sched_update_valid && (32'(pipe_sched_update.flow) == f)) begin
          sendable_ref[f] <= pipe_sched_update.unsent_nonzero && pipe_sched_update.any_up;
          due_at_ref[f]   <= tick_time + 32'(pipe_sched_update.wait_cycles);
        end
        if (attempt_fire) begin
          if (ready_ref[f] && (32'(sched_pipe_attempt_flow) != f)) begin
            passed_q[f] <= passed_q[f] + 1'b1;
          end else begin
            passed_q[f] <= '0;
          end
        end
      end
    end
  end

  // Enable state and BUSY
  a_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) sched_enabled == enabled_ref);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_busy == (doorbell_sched_pending | pipe_sched_active | grant_sched_queued));

  a_enable_and_disable_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pipe_sched_enable_valid && regs_sched_disable_valid &&
      (pipe_sched_enable_flow == regs_sched_disable_flow)));

  // Attempts name a flow ready in the same cycle, only with a credit
  a_attempt_ready_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_pipe_attempt_valid |-> ready_ref[sched_pipe_attempt_flow]);

  a_attempt_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_pipe_attempt_valid |-> grant_pipe_credit);

  a_attempt_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_pipe_credit && (ready_ref != '0) |-> sched_pipe_attempt_valid);

  a_attempt_never_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_pipe_attempt_valid && tick_lock_valid |-> sched_pipe_attempt_flow != tick_lock_flow);

  // The pipeline holds the flow of an accepted attempt from the next cycle
  a_attempt_makes_active :
  assert property (@(posedge clk) disable iff (!rst_n) attempt_fire |=> pipe_sched_active[$past(
      sched_pipe_attempt_flow
  )]);

  // Round robin: a flow ready at every attempt waits for fewer than FLOWS of them
  for (genvar f = 0; f < FLOWS; f++) begin : g_flow
    a_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(passed_q[f]) < FLOWS);
  end

  // Cover points
  c_disable_with_grants_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_sched_disable_valid && grant_sched_queued[regs_sched_disable_flow] &&
      sched_enabled[regs_sched_disable_flow]);

  c_attempt_blocked_by_doorbell :
  cover property (@(posedge clk) disable iff (!rst_n)
    grant_pipe_credit && (blocked_by_doorbell != '0));

endmodule

bind frb_cc_sched frb_cc_sched_chk u_frb_cc_sched_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .tick_time               (tick_time),
    .tick_lock_valid         (tick_lock_valid),
    .tick_lock_flow          (tick_lock_flow),
    .pipe_sched_update_valid (pipe_sched_update_valid),
    .pipe_sched_update       (pipe_sched_update),
    .pipe_sched_enable_valid (pipe_sched_enable_valid),
    .pipe_sched_enable_flow  (pipe_sched_enable_flow),
    .regs_sched_disable_valid(regs_sched_disable_valid),
    .regs_sched_disable_flow (regs_sched_disable_flow),
    .doorbell_sched_pending  (doorbell_sched_pending),
    .pipe_sched_active       (pipe_sched_active),
    .grant_sched_queued      (grant_sched_queued),
    .grant_pipe_credit       (grant_pipe_credit),
    .sched_pipe_attempt_valid(sched_pipe_attempt_valid),
    .pipe_sched_attempt_ready(pipe_sched_attempt_ready),
    .sched_pipe_attempt_flow (sched_pipe_attempt_flow),
    .sched_enabled           (sched_enabled),
    .sched_busy              (sched_busy)
);
