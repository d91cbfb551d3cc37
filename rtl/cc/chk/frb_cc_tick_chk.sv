// Tick walker checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_cc_tick_chk
  import frb_cc_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the period sets the schedule
    input params_t                regs_params,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [TIME_W-1:0] tick_time,
    input logic                   tick_pipe_valid,
    input logic      [FLOW_W-1:0] tick_pipe_flow,
    input rotation_t              tick_pipe_rotation,
    input logic                   tick_lock_valid,
    input logic      [FLOW_W-1:0] tick_lock_flow
);

  logic [PERIOD_W-1:0] period;
  logic [PERIOD_W-1:0] period_q;
  logic                period_settled;
  logic [        31:0] slot_length;
  logic [        31:0] phase;
  logic [        31:0] period_number;
  logic [  FLOW_W-1:0] slot;
  logic                expect_tick;
  logic                expect_lock;
  logic [  FLOW_W-1:0] expect_lock_flow;
  logic                seen_q;
  logic [        31:0] gap_q;
  logic [  FLOW_W-1:0] last_flow_q;

  // Reference schedule from the time counter
  assign period           = regs_params.period;
  assign slot_length      = 32'd1 << (period - PERIOD_W'(FLOW_W));
  assign phase            = tick_time & (slot_length - 1);
  assign period_number    = tick_time >> period;
  assign slot             = FLOW_W'(tick_time >> (period - PERIOD_W'(FLOW_W)));
  assign expect_tick      = (phase == 0);
  assign expect_lock      = expect_tick || (phase >= slot_length - TICK_LEAD);
  assign expect_lock_flow = expect_tick ? slot : slot + 1'b1;

  // The walker takes a new period one cycle late, which is harmless because
  // the period changes only while every flow is disabled
  assign period_settled   = (period == period_q);

  // Track the spacing of successive ticks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q    <= PERIOD_RESET;
      seen_q      <= 1'b0;
      gap_q       <= '0;
      last_flow_q <= '0;
    end else begin
      period_q <= period;
      gap_q    <= gap_q + 1;
      if (!period_settled) begin
        seen_q <= 1'b0;
      end else if (tick_pipe_valid) begin
        seen_q      <= 1'b1;
        gap_q       <= 32'd1;
        last_flow_q <= tick_pipe_flow;
      end
    end
  end

  // Time counter
  a_time_zero_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> tick_time == '0);

  a_time_advance :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> tick_time == $past(tick_time) + 1);

  // Schedule
  a_period_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    (period >= PERIOD_W'(PERIOD_MIN)) && (period <= PERIOD_W'(PERIOD_MAX)));

  a_tick_on_its_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    period_settled |-> tick_pipe_valid == expect_tick);

  a_tick_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
    period_settled && tick_pipe_valid |-> tick_pipe_flow == slot);

  a_tick_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    period_settled && tick_pipe_valid && seen_q |->
      gap_q == slot_length && tick_pipe_flow == last_flow_q + 1'b1);

  a_tick_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n)
    period_settled && seen_q && gap_q >= slot_length |-> tick_pipe_valid);

  a_tick_rotation :
  assert property (@(posedge clk) disable iff (!rst_n)
    period_settled && tick_pipe_valid |-> tick_pipe_rotation.period_mod4 == period_number[1:0] &&
      32'(tick_pipe_rotation.period_mod3) == period_number % 3);

  // Lock window before every tick
  a_lock_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    period_settled |-> tick_lock_valid == expect_lock);

  a_lock_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
    period_settled && tick_lock_valid |-> tick_lock_flow == expect_lock_flow);

  a_lock_before_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
    period_settled && tick_lock_valid |-> ##[0:TICK_LEAD] (tick_pipe_valid || !period_settled));

  a_lock_names_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
    tick_pipe_valid |-> tick_lock_valid && tick_lock_flow == tick_pipe_flow);

  // Cover points
  c_tick_flow_63 :
  cover property (@(posedge clk) disable iff (!rst_n) tick_pipe_valid && tick_pipe_flow == '1);

  c_tick_period_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    tick_pipe_valid && tick_pipe_flow == '0 && seen_q);

endmodule

bind frb_cc_tick frb_cc_tick_chk u_frb_cc_tick_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_params       (regs_params),
    .tick_time         (tick_time),
    .tick_pipe_valid   (tick_pipe_valid),
    .tick_pipe_flow    (tick_pipe_flow),
    .tick_pipe_rotation(tick_pipe_rotation),
    .tick_lock_valid   (tick_lock_valid),
    .tick_lock_flow    (tick_lock_flow)
);
