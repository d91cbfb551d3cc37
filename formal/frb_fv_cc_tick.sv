// Tick schedule proof

module frb_fv_cc_tick
  import frb_cc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [PERIOD_W-1:0] period
);

  localparam int PERIODS = PERIOD_MAX - PERIOD_MIN + 1;

  params_t              regs_params;
  logic    [TIME_W-1:0] tick_time;
  logic                 tick_pipe_valid;
  logic    [FLOW_W-1:0] tick_pipe_flow;
  rotation_t            tick_pipe_rotation;
  logic                 tick_lock_valid;
  logic    [FLOW_W-1:0] tick_lock_flow;

  always_comb begin
    regs_params        = '0;
    regs_params.period = period;
  end

  frb_cc_tick dut (.*);

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);

  // Any legal period, which may change in any cycle
  always_comb assume ((period >= PERIOD_W'(PERIOD_MIN)) && (period <= PERIOD_W'(PERIOD_MAX)));

  // Reference schedule, as the tick checker forms it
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

  assign slot_length      = 32'd1 << (period - PERIOD_W'(FLOW_W));
  assign phase            = tick_time & (slot_length - 1);
  assign period_number    = tick_time >> period;
  assign slot             = FLOW_W'(tick_time >> (period - PERIOD_W'(FLOW_W)));
  assign expect_tick      = (phase == 0);
  assign expect_lock      = expect_tick || (phase >= slot_length - TICK_LEAD);
  assign expect_lock_flow = expect_tick ? slot : slot + 1'b1;
  assign period_settled   = (period == period_q);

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

  // Past values for the checker's next-cycle and window properties
  logic              past_valid_q;
  logic              rose_q;
  logic [TIME_W-1:0] time_past_q;
  logic              lock_open_q;
  logic [       2:0] lock_age_q;
  logic              lock_open;
  logic [       2:0] lock_age;
  logic              lock_done;

  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
    rose_q       <= !rst_n;
    time_past_q  <= tick_time;
  end

  // Age of the oldest lock cycle still waiting for its tick
  assign lock_done = tick_pipe_valid || !period_settled;
  assign lock_open = lock_open_q || (period_settled && tick_lock_valid);
  assign lock_age  = lock_open_q ? lock_age_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_open_q <= 1'b0;
      lock_age_q  <= '0;
    end else begin
      lock_open_q <= lock_open && !lock_done;
      lock_age_q  <= lock_age + 1'b1;
    end
  end

  // Lemmas: the walker's flops agree with the time counter and the period
  // of the last cycle, and the checker's spacing agrees with the phase
  logic [      31:0] slot_length_q;
  logic [      31:0] phase_q;
  logic [FLOW_W-1:0] slot_q;

  assign slot_length_q = 32'd1 << (period_q - PERIOD_W'(FLOW_W));
  assign phase_q       = tick_time & (slot_length_q - 1);
  assign slot_q        = FLOW_W'(tick_time >> (period_q - PERIOD_W'(FLOW_W)));

  always @(posedge clk)
    if (rst_n) begin
      assert property ((period_q >= PERIOD_W'(PERIOD_MIN)) && (period_q <= PERIOD_W'(PERIOD_MAX)));
      assert property (tick_pipe_valid == (phase_q == 0));
      assert property (tick_lock_valid ==
          ((phase_q == 0) || (phase_q >= slot_length_q - TICK_LEAD)));
      assert property (tick_lock_flow == ((phase_q == 0) ? slot_q : slot_q + 1'b1));
      assert property (tick_pipe_rotation.period_mod4 == 2'(tick_time >> period_q));
      assert property (32'(tick_pipe_rotation.period_mod3) == (tick_time >> period_q) % 3);
      assert property (!seen_q || (gap_q == ((phase_q == 0) ? slot_length_q : phase_q)));
      assert property (!seen_q ||
          (last_flow_q == ((phase_q == 0) ? slot_q - 1'b1 : slot_q)));
      assert property (!lock_open_q || ((phase_q == 0) ? (lock_age_q <= 3'(TICK_LEAD)) :
          ((phase_q > slot_length_q - TICK_LEAD) &&
           (32'(lock_age_q) <= phase_q - (slot_length_q - TICK_LEAD)))));
    end

  for (genvar i = 0; i < PERIODS; i++) begin : g_mod3
    always @(posedge clk)
      if (rst_n) assert property (32'(dut.mod3_q[i]) == (tick_time >> (i + PERIOD_MIN)) % 3);
  end

  // a_time_zero_after_reset, a_time_advance
  always @(posedge clk) if (rst_n && rose_q) assert property (tick_time == '0);
  always @(posedge clk)
    if (rst_n && past_valid_q) assert property (tick_time == time_past_q + 1);

  // a_tick_on_its_cycle, a_tick_flow
  always @(posedge clk) if (rst_n && period_settled) assert property (tick_pipe_valid == expect_tick);
  always @(posedge clk)
    if (rst_n && period_settled && tick_pipe_valid) assert property (tick_pipe_flow == slot);

  // a_tick_spacing, a_tick_not_missed
  always @(posedge clk)
    if (rst_n && period_settled && tick_pipe_valid && seen_q)
      assert property ((gap_q == slot_length) && (tick_pipe_flow == last_flow_q + 1'b1));
  always @(posedge clk)
    if (rst_n && period_settled && seen_q && (gap_q >= slot_length))
      assert property (tick_pipe_valid);

  // a_tick_rotation
  always @(posedge clk)
    if (rst_n && period_settled && tick_pipe_valid)
      assert property ((tick_pipe_rotation.period_mod4 == period_number[1:0]) &&
          (32'(tick_pipe_rotation.period_mod3) == period_number % 3));

  // a_lock_window, a_lock_flow
  always @(posedge clk) if (rst_n && period_settled) assert property (tick_lock_valid == expect_lock);
  always @(posedge clk)
    if (rst_n && period_settled && tick_lock_valid)
      assert property (tick_lock_flow == expect_lock_flow);

  // a_lock_before_tick: no lock cycle waits more than TICK_LEAD cycles
  always @(posedge clk)
    if (rst_n && lock_open && !lock_done) assert property (lock_age < 3'(TICK_LEAD));

  // a_lock_names_tick
  always @(posedge clk)
    if (rst_n && tick_pipe_valid)
      assert property (tick_lock_valid && (tick_lock_flow == tick_pipe_flow));

endmodule
