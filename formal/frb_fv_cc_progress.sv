// Scheduler progress proof

module frb_fv_cc_progress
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
    input logic                       pipe_sched_attempt_ready
);

  localparam int PASSED_W = FLOW_W + 1;

  logic                sched_pipe_attempt_valid;
  logic [  FLOW_W-1:0] sched_pipe_attempt_flow;
  logic [   FLOWS-1:0] sched_enabled;
  logic [   FLOWS-1:0] sched_busy;

  frb_cc_sched dut (.*);

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);

  // Count the attempts that pass over a flow while it stays ready
  logic                attempt_fire;
  logic [PASSED_W-1:0] passed_q [FLOWS];

  assign attempt_fire = sched_pipe_attempt_valid && pipe_sched_attempt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FLOWS; f++) begin
        passed_q[f] <= '0;
      end
    end else if (attempt_fire) begin
      for (int f = 0; f < FLOWS; f++) begin
        if (dut.ready[f] && (sched_pipe_attempt_flow != FLOW_W'(f))) begin
          passed_q[f] <= passed_q[f] + 1'b1;
        end else begin
          passed_q[f] <= '0;
        end
      end
    end
  end

  // Lemma: every attempt that passes over a ready flow moves the start of
  // the search closer to it
  for (genvar f = 0; f < FLOWS; f++) begin : g_flow
    logic [FLOW_W-1:0] distance;

    assign distance = FLOW_W'(f) - dut.start_q;

    always @(posedge clk)
      if (rst_n && (passed_q[f] != '0))
        assert property ((PASSED_W'(passed_q[f]) + PASSED_W'(distance)) < PASSED_W'(FLOWS));

    // a_round_robin
    always @(posedge clk) if (rst_n) assert property (32'(passed_q[f]) < FLOWS);
  end

  // a_attempt_ready_flow, a_attempt_with_credit, a_attempt_when_ready,
  // a_attempt_never_locked, against the scheduler's own readiness
  always @(posedge clk)
    if (rst_n && sched_pipe_attempt_valid)
      assert property (dut.ready[sched_pipe_attempt_flow] && grant_pipe_credit);
  always @(posedge clk)
    if (rst_n && grant_pipe_credit && (dut.ready != '0)) assert property (sched_pipe_attempt_valid);
  always @(posedge clk)
    if (rst_n && sched_pipe_attempt_valid && tick_lock_valid)
      assert property (sched_pipe_attempt_flow != tick_lock_flow);

endmodule
