// Congestion-control register checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_cc_regs_chk
  import frb_cc_pkg::*;
#(
    parameter int COUNTERS = 10
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         apb_psel,
    input logic                         apb_penable,
    input logic                         apb_pwrite,
    input logic    [        31:0]       apb_prdata,
    input logic                         apb_pready,
    input logic                         apb_pslverr,
    input logic                         irq,
    input params_t                      regs_params,
    input logic    [   FLOWS-1:0]       sched_enabled,
    input logic                         regs_pipe_access_valid,
    input logic                         pipe_regs_access_ready,
    input access_t                      regs_pipe_access,
    input logic                         pipe_regs_response_valid,
    input logic                         pipe_regs_tick_active,
    input logic                         regs_sched_disable_valid,
    input logic                         doorbell_regs_taken,
    input logic                         doorbell_regs_drop,
    input logic    [DB_DROPS_W-1:0]     pipe_regs_overflow_drops,
    input logic                         feedback_regs_cnp,
    input logic                         feedback_regs_loss,
    input logic                         feedback_regs_timeout,
    input logic                         feedback_regs_drop,
    input logic                         rate_regs_cut,
    input logic                         rate_regs_path_down,
    input logic                         grant_regs_taken,
    input logic    [   MSS_W-1:0]       grant_regs_length,
    input logic                         held_through_pipe,
    input logic                         held_param,
    input params_t                      params_q,
    input logic                         held_refused,
    input logic                         held_control,
    input logic    [COUNTERS-1:0][31:0] counter_q,
    input logic    [   IRQ_W-1:0]       irq_status_q,
    input logic    [   IRQ_W-1:0]       irq_enable_q,
    input logic    [   IRQ_W-1:0]       irq_set,
    input logic    [   IRQ_W-1:0]       irq_clear
);

  logic                      access;
  logic                      complete;
  logic                      any_enabled;
  logic                      accepted_q;
  logic [COUNTERS-1:0][31:0] expected_q;
  logic [COUNTERS-1:0][31:0] expected_step;
  logic [        31:0]       drops;

  assign access = apb_psel && apb_penable;
  assign complete = access && apb_pready;
  assign any_enabled = |sched_enabled;

  // Own count of every event, in register order
  assign drops = 32'(doorbell_regs_drop) + 32'(pipe_regs_overflow_drops);

  always_comb begin
    expected_step[0] = 32'(doorbell_regs_taken);
    expected_step[1] = drops;
    expected_step[2] = 32'(grant_regs_taken);
    expected_step[3] = grant_regs_taken ? 32'(grant_regs_length) : '0;
    expected_step[4] = 32'(feedback_regs_cnp);
    expected_step[5] = 32'(feedback_regs_loss);
    expected_step[6] = 32'(feedback_regs_timeout);
    expected_step[7] = 32'(feedback_regs_drop);
    expected_step[8] = 32'(rate_regs_cut);
    expected_step[9] = 32'(rate_regs_path_down);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
      accepted_q <= 1'b0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        expected_q[c] <= expected_q[c] + expected_step[c];
      end
      if (regs_pipe_access_valid && pipe_regs_access_ready) begin
        accepted_q <= 1'b1;
      end else if (pipe_regs_response_valid) begin
        accepted_q <= 1'b0;
      end
    end
  end

  // APB completer
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !apb_pready);

  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !irq);

  a_error_only_when_complete :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> complete);

  a_read_data_only_when_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(complete && !apb_pwrite) |-> apb_prdata == '0);

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    complete && !apb_pwrite && apb_pslverr && !held_through_pipe |-> apb_prdata == '0);

  a_local_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access && $past(
      rst_n
  ) && !held_through_pipe |-> apb_pready);

  a_pipe_completes_on_response :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && held_through_pipe |-> apb_pready == pipe_regs_response_valid);

  // Pipeline accesses
  a_access_only_in_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_pipe_access_valid |-> access && held_through_pipe && !accepted_q);

  a_access_sees_written_params :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_pipe_access_valid |-> regs_params == params_q);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_pipe_access_valid && !pipe_regs_access_ready |=> regs_pipe_access_valid && $stable(
      regs_pipe_access
  ));

  a_response_after_acceptance :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_regs_response_valid |-> access && held_through_pipe &&
      (accepted_q || (regs_pipe_access_valid && pipe_regs_access_ready)));

  a_enable_only_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_pipe_access_valid && (regs_pipe_access.kind == ACCESS_ENABLE) |->
      !sched_enabled[regs_pipe_access.flow]);

  a_disable_in_completing_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_sched_disable_valid |-> complete && apb_pwrite && held_control && !apb_pslverr);

  // Parameters
  // A tick pass sees no parameter change while it runs, and every write reaches the engine after it
  a_params_still_during_tick :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      pipe_regs_tick_active
  ) |-> $stable(
      regs_params.rate_min
  ) && $stable(
      regs_params.line_rate
  ) && $stable(
      regs_params.burst
  ) && $stable(
      regs_params.rate_ai
  ) && $stable(
      regs_params.rate_hai
  ) && $stable(
      regs_params.alpha_shift
  ) && $stable(
      regs_params.recovery_steps
  ) && $stable(
      regs_params.byte_shift
  ) && $stable(
      regs_params.hold_ticks
  ));

  a_params_follow_writes :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      !pipe_regs_tick_active
  ) |-> regs_params == params_q);

  a_params_change_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      params_q
  ) |-> $past(
      complete && apb_pwrite && held_param && !held_refused
  ));

  a_time_base_fixed_while_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      any_enabled
  ) |-> $stable(
      regs_params.period
  ) && $stable(
      regs_params.rate_min
  ) && $stable(
      regs_params.line_rate
  ) && $stable(
      regs_params.burst
  ));

  a_params_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (regs_params.period >= PERIOD_W'(PERIOD_MIN)) &&
      (regs_params.period <= PERIOD_W'(PERIOD_MAX)) && (regs_params.rate_min != '0) &&
      (regs_params.rate_min <= regs_params.line_rate) &&
      (regs_params.burst >= BURST_W'(BURST_MIN)) && (regs_params.rate_init != '0) &&
      (regs_params.alpha_shift >= SHIFT_W'(ALPHA_SHIFT_MIN)) &&
      (regs_params.alpha_shift <= SHIFT_W'(ALPHA_SHIFT_MAX)) &&
      (regs_params.recovery_steps >= STEP_W'(RECOVERY_MIN)) &&
      (regs_params.recovery_steps <= STEP_W'(RECOVERY_MAX)) &&
      (regs_params.byte_shift >= BYTE_SHIFT_W'(BYTE_SHIFT_MIN)) &&
      (regs_params.byte_shift <= BYTE_SHIFT_W'(BYTE_SHIFT_MAX)) &&
      (regs_params.hold_ticks >= HOLD_W'(HOLD_MIN)));

  // Only an event may set a status bit beside a refused write
  a_refused_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    complete && apb_pwrite && held_refused && !held_through_pipe |=> $stable(
      params_q
  ) && $stable(
      irq_enable_q
  ) && ((irq_status_q & ~$past(
      irq_status_q
  ) & ~$past(
      irq_set
  )) == '0) && ((~irq_status_q & $past(
      irq_status_q
  )) == '0));

  // Counters and interrupt
  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    a_counter_counts_every_event :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 counter_q[c] == $past(expected_q[c]));
  end

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q));

  a_irq_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n) irq_set != '0 |=> (irq_status_q & $past(
      irq_set
  )) == $past(
      irq_set
  ));

  // Cover points
  c_param_write_during_tick :
  cover property (@(posedge clk) disable iff (!rst_n)
    complete && apb_pwrite && held_param && !held_refused && pipe_regs_tick_active);

  c_two_drops_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
    doorbell_regs_drop && (pipe_regs_overflow_drops != '0));

  c_several_overflow_drops :
  cover property (@(posedge clk) disable iff (!rst_n) pipe_regs_overflow_drops > DB_DROPS_W'(1));

  c_irq_set_and_clear :
  cover property (@(posedge clk) disable iff (!rst_n) (irq_set & irq_clear) != '0);

  c_enable_of_enabled_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
    complete && apb_pwrite && held_control && apb_pslverr);

endmodule

bind frb_cc_regs frb_cc_regs_chk u_frb_cc_regs_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .apb_psel                (apb_psel),
    .apb_penable             (apb_penable),
    .apb_pwrite              (apb_pwrite),
    .apb_prdata              (apb_prdata),
    .apb_pready              (apb_pready),
    .apb_pslverr             (apb_pslverr),
    .irq                     (irq),
    .regs_params             (regs_params),
    .sched_enabled           (sched_enabled),
    .regs_pipe_access_valid  (regs_pipe_access_valid),
    .pipe_regs_access_ready  (pipe_regs_access_ready),
    .regs_pipe_access        (regs_pipe_access),
    .pipe_regs_response_valid(pipe_regs_response_valid),
    .pipe_regs_tick_active   (pipe_regs_tick_active),
    .regs_sched_disable_valid(regs_sched_disable_valid),
    .doorbell_regs_taken     (doorbell_regs_taken),
    .doorbell_regs_drop      (doorbell_regs_drop),
    .pipe_regs_overflow_drops(pipe_regs_overflow_drops),
    .feedback_regs_cnp       (feedback_regs_cnp),
    .feedback_regs_loss      (feedback_regs_loss),
    .feedback_regs_timeout   (feedback_regs_timeout),
    .feedback_regs_drop      (feedback_regs_drop),
    .rate_regs_cut           (rate_regs_cut),
    .rate_regs_path_down     (rate_regs_path_down),
    .grant_regs_taken        (grant_regs_taken),
    .grant_regs_length       (grant_regs_length),
    .held_through_pipe       (held_q.through_pipe),
    .held_param              (held_q.sel == SEL_PARAM),
    .params_q                (params_q),
    .held_refused            (held_q.refused),
    .held_control            (held_q.sel == SEL_FLOW_CONTROL),
    .counter_q               (counter_q),
    .irq_status_q            (irq_status_q),
    .irq_enable_q            (irq_enable_q),
    .irq_set                 (irq_set),
    .irq_clear               (irq_clear)
);
