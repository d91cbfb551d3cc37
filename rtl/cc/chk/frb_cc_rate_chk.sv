// Rate datapath checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_cc_rate_chk
  import frb_cc_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input params_t                  regs_params,
    input logic                     pipe_rate_valid,
    input rate_in_t                 pipe_rate_entry,
    input logic                     rate_pipe_valid,
    input rate_out_t                rate_pipe_result,
    input logic                     rate_regs_cut,
    input logic                     rate_regs_path_down,
    input logic                     increase_fast,
    input logic                     increase_additive,
    input logic                     increase_hyper,
    input logic                     limit_quiet,
    input logic                     limit_first,
    input logic signed [   SUM_W:0] headroom_now,
    input logic        [RATE_W-1:0] limit_rise,
    input logic        [RATE_W-1:0] limit_old_rate,
    input logic        [RATE_W-1:0] limit_new_rate
);

  localparam int PRODUCT_W = RATE_W + RECIP_W + 9;
  localparam int HEADROOM_W = SUM_W + 1;

  // Entries and parameters in flight, aligned with their results
  logic        [RATE_LATENCY-1:0] valid_line_q;
  rate_in_t    [RATE_LATENCY-1:0] entry_line_q;
  // Only the rate fields of the parameters and the entry are checked at the result
  /* verilator lint_off UNUSEDSIGNAL */
  params_t                        params_q;
  rate_in_t                       entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           entry_tick;
  logic                           entry_dcqcn_up;
  logic                           entry_bounded;
  logic        [      RATE_W-1:0] result_rate;
  logic        [      RATE_W-1:0] result_target;
  logic        [      RATE_W-1:0] enable_rate;
  logic        [      RATE_W-1:0] enable_base;
  logic        [   PRODUCT_W-1:0] recip_product;
  logic        [   PRODUCT_W-1:0] recip_unit;
  logic signed [  HEADROOM_W-1:0] first_headroom_q;
  logic                           first_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line_q <= '0;
    end else begin
      valid_line_q <= {valid_line_q[RATE_LATENCY-2:0], pipe_rate_valid};
    end
  end

  always_ff @(posedge clk) begin
    entry_line_q <= {entry_line_q[RATE_LATENCY-2:0], pipe_rate_entry};
    params_q     <= regs_params;
  end

  assign entry = entry_line_q[RATE_LATENCY-1];
  assign entry_tick = (entry.op == RATE_OP_TICK);
  assign entry_dcqcn_up = entry_tick && entry.in_use && !entry.fixed && entry.rate.up;
  assign entry_bounded = (entry.rate.rate_current <= entry.rate.rate_target) &&
      (entry.rate.rate_target <= params_q.line_rate) &&
      (entry.rate.rate_current >= params_q.rate_min);
  assign result_rate = rate_pipe_result.rate.rate_current;
  assign result_target = rate_pipe_result.rate.rate_target;

  // Rate at enable by the package's share function, with its own multiply
  assign enable_base = (params_q.rate_init < params_q.rate_min) ? params_q.rate_min :
      params_q.rate_init;

  always_comb begin
    enable_rate = rate_share(entry.max_rate, entry.paths);
    if (enable_rate > params_q.line_rate) begin
      enable_rate = params_q.line_rate;
    end
    if (!entry.fixed && (enable_base < enable_rate)) begin
      enable_rate = enable_base;
    end
  end

  // Reciprocal against the rate it stands for
  assign recip_product = PRODUCT_W'(result_rate) * PRODUCT_W'(rate_pipe_result.rate.recip);
  assign recip_unit = PRODUCT_W'(1) << (RECIP_W + 32'(rate_pipe_result.rate.recip_exp));

  // Track the first path's headroom into the limit stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
    end else begin
      first_valid_q <= valid_line_q[0] && entry_line_q[0].first &&
          (entry_line_q[0].op == RATE_OP_TICK);
    end
  end

  always_ff @(posedge clk) begin
    first_headroom_q <= HEADROOM_W'(entry_line_q[0].max_rate) - HEADROOM_W'(entry_line_q[0].sum_up);
  end

  // Results in order, a fixed time after their entries
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rate_pipe_valid == valid_line_q[RATE_LATENCY-1]);

  a_result_path :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid |-> rate_pipe_result.path == entry.path);

  // Event pulses
  a_cut_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_regs_cut == (rate_pipe_valid && rate_pipe_result.cut));

  a_down_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_regs_path_down == (rate_pipe_valid && rate_pipe_result.down));

  a_cut_only_dcqcn_feedback :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && rate_pipe_result.cut |->
      entry_dcqcn_up && ((entry.kind == KIND_CNP) || (entry.kind == KIND_LOSS)));

  a_down_only_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && rate_pipe_result.down |->
      entry_tick && entry.in_use && entry.rate.up && (entry.kind == KIND_TIMEOUT));

  // Rate bounds hold across a tick
  a_tick_keeps_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && entry_tick && entry.in_use && !entry.fixed && entry_bounded |->
      (result_rate <= result_target) && (result_target <= params_q.line_rate) &&
      (result_rate >= params_q.rate_min));

  a_cut_never_raises :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && rate_pipe_result.cut && entry_bounded |->
      (result_rate <= entry.rate.rate_current) && (result_target == entry.rate.rate_current));

  a_fixed_rate_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && entry_tick && entry.fixed |->
      (result_rate == entry.rate.rate_current) && (result_target == entry.rate.rate_target) &&
      (rate_pipe_result.rate.alpha == entry.rate.alpha));

  a_unused_path_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && entry_tick && !entry.in_use |->
      (rate_pipe_result.tokens == entry.tokens) && (rate_pipe_result.bytes == entry.bytes) &&
      (rate_pipe_result.rate.up == entry.rate.up) && (result_rate == entry.rate.rate_current) &&
      !rate_pipe_result.cut && !rate_pipe_result.down);

  // Enable
  a_enable_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && !entry_tick && entry.in_use |->
      rate_pipe_result.rate.up && (result_rate == enable_rate) && (result_target == enable_rate) &&
      (rate_pipe_result.rate.alpha == ALPHA_ONE) && (rate_pipe_result.tokens == '0) &&
      (rate_pipe_result.bytes == '0) && (rate_pipe_result.rate.hold == '0));

  a_enable_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && !entry_tick && !entry.in_use |->
      (rate_pipe_result.rate == '0) && (rate_pipe_result.tokens == '0) &&
      (rate_pipe_result.bytes == '0));

  // Reciprocal never later than the true time, and within one part in 256
  a_recip_exponent :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && (result_rate != '0) |->
      (result_rate >> rate_pipe_result.rate.recip_exp) == RATE_W'(1));

  a_recip_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && (result_rate != '0) |->
      (recip_product <= recip_unit) && (((recip_unit - recip_product) << 8) <= recip_unit));

  a_recip_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && (result_rate == '0) |->
      (rate_pipe_result.rate.recip == '0) && (rate_pipe_result.rate.recip_exp == '0));

  // Coupled limit
  a_first_headroom :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_valid_q |-> limit_first && (headroom_now == first_headroom_q));

  a_limit_never_lowers :
  assert property (@(posedge clk) disable iff (!rst_n)
    limit_quiet |-> limit_new_rate >= limit_old_rate);

  a_limit_within_headroom :
  assert property (@(posedge clk) disable iff (!rst_n)
    limit_quiet && (limit_new_rate > limit_old_rate) |->
      (headroom_now > 0) &&
      ($signed(
      HEADROOM_W'(limit_new_rate - limit_old_rate)
  ) <= headroom_now) && (limit_new_rate - limit_old_rate <= limit_rise));

  // Cover points
  c_tick_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rate_pipe_valid && rate_pipe_result.down);

  c_tick_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && entry_tick && entry.in_use && !entry.rate.up && !rate_pipe_result.rate.up);

  c_tick_come_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && entry_tick && entry.in_use && !entry.rate.up && rate_pipe_result.rate.up);

  c_tick_loss :
  cover property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && rate_pipe_result.cut && (entry.kind == KIND_LOSS));

  c_tick_cnp :
  cover property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && rate_pipe_result.cut && (entry.kind == KIND_CNP));

  c_tick_quiet :
  cover property (@(posedge clk) disable iff (!rst_n) limit_quiet);

  c_tick_fixed :
  cover property (@(posedge clk) disable iff (!rst_n)
    rate_pipe_valid && entry_tick && entry.in_use && entry.fixed && entry.rate.up &&
      (entry.kind != KIND_TIMEOUT));

  c_increase_fast :
  cover property (@(posedge clk) disable iff (!rst_n) increase_fast);

  c_increase_additive :
  cover property (@(posedge clk) disable iff (!rst_n) increase_additive);

  c_increase_hyper :
  cover property (@(posedge clk) disable iff (!rst_n) increase_hyper);

  c_limit_binding :
  cover property (@(posedge clk) disable iff (!rst_n)
    limit_quiet && (limit_new_rate - limit_old_rate < limit_rise));

  c_limit_negative_headroom :
  cover property (@(posedge clk) disable iff (!rst_n) limit_quiet && (headroom_now < 0));

endmodule

bind frb_cc_rate frb_cc_rate_chk u_frb_cc_rate_chk (
    .clk(clk),
    .rst_n(rst_n),
    .regs_params(regs_params),
    .pipe_rate_valid(pipe_rate_valid),
    .pipe_rate_entry(pipe_rate_entry),
    .rate_pipe_valid(rate_pipe_valid),
    .rate_pipe_result(rate_pipe_result),
    .rate_regs_cut(rate_regs_cut),
    .rate_regs_path_down(rate_regs_path_down),
    .increase_fast      (decoded_valid_q && (decoded_q.action == ACTION_QUIET) &&
                         (decoded_q.increase == INCREASE_FAST)),
    .increase_additive  (decoded_valid_q && (decoded_q.action == ACTION_QUIET) &&
                         (decoded_q.increase == INCREASE_ADDITIVE)),
    .increase_hyper     (decoded_valid_q && (decoded_q.action == ACTION_QUIET) &&
                         (decoded_q.increase == INCREASE_HYPER)),
    .limit_quiet(multiplied_valid_q && (multiplied_q.action == ACTION_QUIET)),
    .limit_first(multiplied_valid_q && multiplied_q.first),
    .headroom_now(headroom_now),
    .limit_rise(multiplied_q.amount),
    .limit_old_rate(multiplied_q.rate_current),
    .limit_new_rate(new_rate)
);
