// Feedback flags checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_cc_feedback_chk
  import frb_cc_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    fb_tvalid,
    input logic                    fb_tready,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved fields of the feedback
    input logic [   FB_W-1:0]      fb_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [  FLOWS-1:0]      sched_enabled,
    input logic                    pipe_feedback_paths_valid,
    input logic [ FLOW_W-1:0]      pipe_feedback_paths_flow,
    input logic [PATHS_W-1:0]      pipe_feedback_paths_value,
    input logic                    pipe_feedback_clear_valid,
    input logic [ FLOW_W-1:0]      pipe_feedback_clear_flow,
    input logic                    tick_pipe_valid,
    input logic [ FLOW_W-1:0]      tick_pipe_flow,
    input logic [  PATHS-1:0][1:0] feedback_pipe_kinds,
    input logic                    feedback_regs_cnp,
    input logic                    feedback_regs_loss,
    input logic                    feedback_regs_timeout,
    input logic                    feedback_regs_drop,
    input logic [  PATHS-1:0][1:0] kinds_q                  [FLOWS]
);

  typedef struct packed {
    logic                    valid;
    logic [FLOW_W-1:0] flow;
    logic [PATH_W-1:0]       path;
    kind_e                   kind;
  } record_t;

  logic    [PATHS_W-1:0]      paths_ref    [  FLOWS];
  logic    [  PATHS-1:0][1:0] kinds_ref    [  FLOWS];
  logic                       fire;
  record_t                    taken;
  logic                       taken_accept;
  record_t                    taken_q;
  record_t                    history_q    [FB_LEAD];
  logic                       fire_q;
  record_t                    deferred_q;

  // Decide the feedback from the checker's own copy of the path counts
  assign fire = fb_tvalid && fb_tready;

  always_comb begin
    taken.flow = fb_tdata[FB_FLOW_LSB+:FLOW_W];
    taken.path = fb_tdata[FB_PATH_LSB+:PATH_W];
    taken.kind = kind_e'(fb_tdata[FB_KIND_LSB+:2]);
    taken_accept = sched_enabled[taken.flow] && (taken.kind != KIND_NONE) &&
        (32'(taken.path) < 32'(paths_ref[taken.flow]));
    taken.valid = fire && taken_accept;
  end

  // Reference flags: cleared by a tick or an enable, then written by the
  // feedback taken the cycle before, at its worst kind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FLOWS; f++) begin
        paths_ref[f] <= 3'd1;
        kinds_ref[f] <= '0;
      end
      taken_q <= '0;
      for (int i = 0; i < FB_LEAD; i++) begin
        history_q[i] <= '0;
      end
      fire_q     <= 1'b0;
      deferred_q <= '0;
    end else begin
      if (pipe_feedback_paths_valid) begin
        paths_ref[pipe_feedback_paths_flow] <= pipe_feedback_paths_value;
      end
      for (int f = 0; f < FLOWS; f++) begin
        if ((tick_pipe_valid && (32'(tick_pipe_flow) == f)) ||
            (pipe_feedback_clear_valid && (32'(pipe_feedback_clear_flow) == f))) begin
          kinds_ref[f] <= '0;
        end
      end
      if (taken_q.valid) begin
        if ((tick_pipe_valid && (tick_pipe_flow == taken_q.flow)) ||
            (pipe_feedback_clear_valid && (pipe_feedback_clear_flow == taken_q.flow))) begin
          kinds_ref[taken_q.flow] <= '0;
          kinds_ref[taken_q.flow][taken_q.path] <= taken_q.kind;
        end else if (taken_q.kind > kinds_ref[taken_q.flow][taken_q.path]) begin
          kinds_ref[taken_q.flow][taken_q.path] <= taken_q.kind;
        end
      end
      taken_q      <= taken;
      history_q[0] <= taken;
      for (int i = 1; i < FB_LEAD; i++) begin
        history_q[i] <= history_q[i-1];
      end
      fire_q           <= fire;
      deferred_q       <= taken_q;
      deferred_q.valid <= tick_pipe_valid && taken_q.valid && (taken_q.flow == tick_pipe_flow);
    end
  end

  // Stream
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !fb_tready);

  a_ready_outside_reset :
  assert property (@(posedge clk) rst_n |-> fb_tready);

  // One count per feedback taken, of the right kind
  a_one_count_per_feedback :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {feedback_regs_cnp, feedback_regs_loss, feedback_regs_timeout, feedback_regs_drop}
  ) && ((feedback_regs_cnp || feedback_regs_loss || feedback_regs_timeout || feedback_regs_drop) ==
        fire_q));

  a_count_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire_q |-> feedback_regs_drop == !taken_q.valid &&
      feedback_regs_cnp == (taken_q.valid && taken_q.kind == KIND_CNP) &&
      feedback_regs_loss == (taken_q.valid && taken_q.kind == KIND_LOSS) &&
      feedback_regs_timeout == (taken_q.valid && taken_q.kind == KIND_TIMEOUT));

  // Kinds read by a tick and the flags of every flow
  a_tick_reads_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    tick_pipe_valid |-> feedback_pipe_kinds == kinds_ref[tick_pipe_flow]);

  for (genvar f = 0; f < FLOWS; f++) begin : g_flow
    a_flags_match :
    assert property (@(posedge clk) disable iff (!rst_n) kinds_q[f] == kinds_ref[f]);
  end

  // Cover points
  c_feedback_applied_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    tick_pipe_valid && history_q[FB_LEAD-1].valid &&
      (history_q[FB_LEAD-1].flow == tick_pipe_flow) &&
      (feedback_pipe_kinds[history_q[FB_LEAD-1].path] == history_q[FB_LEAD-1].kind));

  c_feedback_deferred :
  cover property (@(posedge clk) disable iff (!rst_n)
    deferred_q.valid && (kinds_q[deferred_q.flow][deferred_q.path] == deferred_q.kind));

  c_enable_clears_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
    pipe_feedback_clear_valid &&
      !(taken_q.valid && (taken_q.flow == pipe_feedback_clear_flow)) &&
      ((kinds_q[pipe_feedback_clear_flow][0] == KIND_TIMEOUT) ||
       (kinds_q[pipe_feedback_clear_flow][1] == KIND_TIMEOUT) ||
       (kinds_q[pipe_feedback_clear_flow][2] == KIND_TIMEOUT) ||
       (kinds_q[pipe_feedback_clear_flow][3] == KIND_TIMEOUT)));

endmodule

bind frb_cc_feedback frb_cc_feedback_chk u_frb_cc_feedback_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .fb_tvalid                (fb_tvalid),
    .fb_tready                (fb_tready),
    .fb_tdata                 (fb_tdata),
    .sched_enabled            (sched_enabled),
    .pipe_feedback_paths_valid(pipe_feedback_paths_valid),
    .pipe_feedback_paths_flow (pipe_feedback_paths_flow),
    .pipe_feedback_paths_value(pipe_feedback_paths_value),
    .pipe_feedback_clear_valid(pipe_feedback_clear_valid),
    .pipe_feedback_clear_flow (pipe_feedback_clear_flow),
    .tick_pipe_valid          (tick_pipe_valid),
    .tick_pipe_flow           (tick_pipe_flow),
    .feedback_pipe_kinds      (feedback_pipe_kinds),
    .feedback_regs_cnp        (feedback_regs_cnp),
    .feedback_regs_loss       (feedback_regs_loss),
    .feedback_regs_timeout    (feedback_regs_timeout),
    .feedback_regs_drop       (feedback_regs_drop),
    .kinds_q                  (kinds_q)
);
