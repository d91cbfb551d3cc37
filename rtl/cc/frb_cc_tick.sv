// Congestion-control tick walker

module frb_cc_tick
  import frb_cc_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the period sets the schedule
    input  params_t                regs_params,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [TIME_W-1:0] tick_time,
    output logic                   tick_pipe_valid,
    output logic      [FLOW_W-1:0] tick_pipe_flow,
    output rotation_t              tick_pipe_rotation,
    output logic                   tick_lock_valid,
    output logic      [FLOW_W-1:0] tick_lock_flow
);

  localparam int PERIODS = PERIOD_MAX - PERIOD_MIN + 1;
  localparam int SLOT_MAX_W = PERIOD_MAX - FLOW_W;
  localparam int SPAN_W = PERIOD_MAX + 2;

  logic      [    TIME_W-1:0]      time_q;
  logic      [    TIME_W-1:0]      time_next;
  logic      [  PERIOD_W-1:0]      period;
  logic      [  PERIOD_W-1:0]      slot_shift;
  logic      [  SLOT_MAX_W:0]      slot_length;
  logic      [SLOT_MAX_W-1:0]      phase;
  logic      [    FLOW_W-1:0]      slot;
  logic                            tick_next;
  logic                            lock_next;
  logic      [    FLOW_W-1:0]      lock_flow_next;
  logic      [   PERIODS-1:0][1:0] mod3_q;
  logic      [   PERIODS-1:0][1:0] mod3_next;
  rotation_t                       rotation_next;
  logic                            tick_q;
  logic                            lock_q;
  logic      [    FLOW_W-1:0]      lock_flow_q;
  rotation_t                       rotation_q;

  assign period = regs_params.period;
  assign slot_shift = period - PERIOD_W'(FLOW_W);
  assign time_next = time_q + 1'b1;

  // Place the next cycle within its flow's slot of T/64 cycles
  assign slot_length = (SLOT_MAX_W + 1)'(1) << slot_shift;
  assign phase = time_next[SLOT_MAX_W-1:0] & (slot_length[SLOT_MAX_W-1:0] - 1'b1);
  assign slot = FLOW_W'(time_next[SPAN_W-1:0] >> slot_shift);

  // Tick on the slot's first cycle, lock from TICK_LEAD cycles before it
  assign tick_next = (phase == '0);
  assign lock_next = tick_next || ({1'b0, phase} >= slot_length - (SLOT_MAX_W + 1)'(TICK_LEAD));
  assign lock_flow_next = tick_next ? slot : slot + 1'b1;

  // Count periods modulo 3 for every legal period, so a new period needs no restart
  for (genvar i = 0; i < PERIODS; i++) begin : g_mod3
    always_comb begin
      mod3_next[i] = mod3_q[i];
      if (time_next == '0) begin
        mod3_next[i] = '0;
      end else if (time_next[i+PERIOD_MIN-1:0] == '0) begin
        mod3_next[i] = (mod3_q[i] == 2'd2) ? 2'd0 : mod3_q[i] + 1'b1;
      end
    end
  end

  always_comb begin
    rotation_next.period_mod3 = '0;
    for (int i = 0; i < PERIODS; i++) begin
      if (period == PERIOD_W'(i + PERIOD_MIN)) begin
        rotation_next.period_mod3 = mod3_next[i];
      end
    end
    rotation_next.period_mod4 = 2'(time_next[SPAN_W-1:0] >> period);
  end

  // Register the schedule a cycle ahead from this cycle's period. A new period
  // takes effect one cycle late, which is safe because it is written only while
  // every flow is disabled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q      <= '0;
      mod3_q      <= '0;
      tick_q      <= 1'b1;
      lock_q      <= 1'b1;
      lock_flow_q <= '0;
      rotation_q  <= '0;
    end else begin
      time_q      <= time_next;
      mod3_q      <= mod3_next;
      tick_q      <= tick_next;
      lock_q      <= lock_next;
      lock_flow_q <= lock_flow_next;
      rotation_q  <= rotation_next;
    end
  end

  // The lock names the tick's own flow in the tick cycle
  assign tick_time          = time_q;
  assign tick_pipe_valid    = tick_q;
  assign tick_pipe_flow     = lock_flow_q;
  assign tick_pipe_rotation = rotation_q;
  assign tick_lock_valid    = lock_q;
  assign tick_lock_flow     = lock_flow_q;

endmodule
