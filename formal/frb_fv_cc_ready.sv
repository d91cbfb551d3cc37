// Scheduler readiness proof

module frb_fv_cc_ready
  import frb_cc_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic          [FLOW_W-1:0] watch_flow,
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

  localparam int SINCE_W = PERIOD_MAX + 2;

  logic [TIME_W-1:0] tick_time;
  logic              sched_pipe_attempt_valid;
  logic [FLOW_W-1:0] sched_pipe_attempt_flow;
  logic [ FLOWS-1:0] sched_enabled;
  logic [ FLOWS-1:0] sched_busy;

  frb_cc_sched dut (.*);

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);

  // Time counter as the tick walker keeps it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_time <= '0;
    end else begin
      tick_time <= tick_time + 1'b1;
    end
  end

  // One watched flow, any of the 64, held from the start
  logic [FLOW_W-1:0] watch_q;

  always_ff @(posedge clk) watch_q <= watch_flow;
  always_comb if (init_q) assume (watch_flow == watch_q);

  // The pipeline sends an update with every enable, and one for every
  // enabled flow at least once a period from its tick's refresh pass. The
  // registers never enable and disable one flow in the same cycle.
  logic               watch_update;
  logic [SINCE_W-1:0] since_update_q;

  assign watch_update = pipe_sched_update_valid && (pipe_sched_update.flow == watch_flow);

  always_comb
    assume (!pipe_sched_enable_valid || (pipe_sched_update_valid &&
      (pipe_sched_update.flow == pipe_sched_enable_flow)));
  always_comb
    assume (!(pipe_sched_enable_valid && regs_sched_disable_valid &&
      (pipe_sched_enable_flow == regs_sched_disable_flow)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_update_q <= '0;
    end else if (watch_update) begin
      since_update_q <= SINCE_W'(1);
    end else if (since_update_q != '1) begin
      since_update_q <= since_update_q + 1'b1;
    end
  end

  // Reference readiness of the watched flow, with the eligibility time kept
  // as a full cycle number, as the scheduler checker keeps it
  logic              enabled_ref;
  logic              sendable_ref;
  logic [TIME_W-1:0] due_at_ref;
  logic              due_ref;
  logic              ready_ref;
  logic [TIME_W-1:0] ahead;

  logic [FLOWS-1:0][WAIT_W-1:0] deadline;

  for (genvar f = 0; f < FLOWS; f++) begin : g_deadline
    assign deadline[f] = dut.deadline_q[f];
  end

  assign due_ref   = $signed(tick_time - due_at_ref) >= 0;
  assign ready_ref = enabled_ref && sendable_ref && due_ref && !doorbell_sched_pending[watch_flow] &&
      !pipe_sched_active[watch_flow] && !(tick_lock_valid && (tick_lock_flow == watch_flow));
  assign ahead     = due_at_ref - tick_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_ref  <= 1'b0;
      sendable_ref <= 1'b0;
      due_at_ref   <= '0;
    end else begin
      if (pipe_sched_enable_valid && (pipe_sched_enable_flow == watch_flow)) begin
        enabled_ref <= 1'b1;
      end
      if (regs_sched_disable_valid && (regs_sched_disable_flow == watch_flow)) begin
        enabled_ref <= 1'b0;
      end
      if (watch_update) begin
        sendable_ref <= pipe_sched_update.unsent_nonzero && pipe_sched_update.any_up;
        due_at_ref   <= tick_time + 32'(pipe_sched_update.wait_cycles);
      end
    end
  end

  always_comb assume (!enabled_ref || !since_update_q[SINCE_W-1]);

  // Lemmas: the scheduler's flags and eligibility time for the watched flow
  // follow the reference
  always @(posedge clk)
    if (rst_n) begin
      assert property (!enabled_ref || (dut.sendable_q[watch_flow] == sendable_ref));
      assert property (!enabled_ref || (dut.due_q[watch_flow] ?
          (($signed(ahead) <= 0) && (-ahead <= 32'(since_update_q))) :
          ((ahead >= 32'd1) && (ahead < 32'(2 ** WAIT_W)) &&
           (deadline[watch_flow] == WAIT_W'(due_at_ref - 1'b1)))));
      assert property (dut.ready[watch_flow] == ready_ref);
    end

  // a_enabled, for the watched flow
  always @(posedge clk) if (rst_n) assert property (sched_enabled[watch_flow] == enabled_ref);

  // a_attempt_ready_flow, a_attempt_when_ready, for the watched flow
  always @(posedge clk)
    if (rst_n && sched_pipe_attempt_valid && (sched_pipe_attempt_flow == watch_flow))
      assert property (ready_ref && grant_pipe_credit);
  always @(posedge clk)
    if (rst_n && grant_pipe_credit && ready_ref) assert property (sched_pipe_attempt_valid);

endmodule
