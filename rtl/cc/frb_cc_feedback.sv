// Congestion-control feedback flags

module frb_cc_feedback
  import frb_cc_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    fb_tvalid,
    output logic                    fb_tready,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved fields of the feedback
    input  logic [   FB_W-1:0]      fb_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  FLOWS-1:0]      sched_enabled,
    input  logic                    pipe_feedback_paths_valid,
    input  logic [ FLOW_W-1:0]      pipe_feedback_paths_flow,
    input  logic [PATHS_W-1:0]      pipe_feedback_paths_value,
    input  logic                    pipe_feedback_clear_valid,
    input  logic [ FLOW_W-1:0]      pipe_feedback_clear_flow,
    input  logic                    tick_pipe_valid,
    input  logic [ FLOW_W-1:0]      tick_pipe_flow,
    output logic [  PATHS-1:0][1:0] feedback_pipe_kinds,
    output logic                    feedback_regs_cnp,
    output logic                    feedback_regs_loss,
    output logic                    feedback_regs_timeout,
    output logic                    feedback_regs_drop
);

  typedef logic [PATHS-1:0][1:0] flow_kinds_t;

  logic        [ FLOW_W-1:0] in_flow;
  logic        [ PATH_W-1:0] in_path;
  kind_e                     in_kind;
  logic                      in_fire;
  logic                      in_accept;
  logic        [PATHS_W-1:0] paths_q   [FLOWS];
  logic                      accept_q;
  logic                      drop_q;
  logic        [ FLOW_W-1:0] flow_q;
  logic        [ PATH_W-1:0] path_q;
  kind_e                     kind_q;
  flow_kinds_t               kinds_q   [FLOWS];

  // Feedback is never stalled, so ready follows reset directly and is high in cycle 0
  assign fb_tready = rst_n;

  // Check the feedback against the flow as it stands in the cycle it is taken
  assign in_flow = fb_tdata[FB_FLOW_LSB+:FLOW_W];
  assign in_path = fb_tdata[FB_PATH_LSB+:PATH_W];
  assign in_kind = kind_e'(fb_tdata[FB_KIND_LSB+:2]);
  assign in_fire = fb_tvalid && fb_tready;
  assign in_accept = sched_enabled[in_flow] && ({1'b0, in_path} < paths_q[in_flow]) &&
      (in_kind != KIND_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
      drop_q   <= 1'b0;
      flow_q   <= '0;
      path_q   <= '0;
      kind_q   <= KIND_NONE;
    end else begin
      accept_q <= in_fire && in_accept;
      drop_q   <= in_fire && !in_accept;
      if (in_fire) begin
        flow_q <= in_flow;
        path_q <= in_path;
        kind_q <= in_kind;
      end
    end
  end

  // Count every feedback taken one cycle later
  assign feedback_regs_cnp     = accept_q && (kind_q == KIND_CNP);
  assign feedback_regs_loss    = accept_q && (kind_q == KIND_LOSS);
  assign feedback_regs_timeout = accept_q && (kind_q == KIND_TIMEOUT);
  assign feedback_regs_drop    = drop_q;

  // Path count of every flow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FLOWS; f++) begin
        paths_q[f] <= CONFIG_PATHS_RESET;
      end
    end else if (pipe_feedback_paths_valid) begin
      paths_q[pipe_feedback_paths_flow] <= pipe_feedback_paths_value;
    end
  end

  // Read the ticking flow's kinds in its tick cycle
  assign feedback_pipe_kinds = kinds_q[tick_pipe_flow];

  // Clear a flow's kinds at its tick or enable, and keep the worst kind of
  // each path. A feedback recorded at the same edge lands after the clear, so
  // the next tick sees it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FLOWS; f++) begin
        kinds_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < FLOWS; f++) begin
        if ((tick_pipe_valid && (tick_pipe_flow == FLOW_W'(f))) ||
            (pipe_feedback_clear_valid && (pipe_feedback_clear_flow == FLOW_W'(f)))) begin
          kinds_q[f] <= '0;
          if (accept_q && (flow_q == FLOW_W'(f))) begin
            kinds_q[f][path_q] <= kind_q;
          end
        end else if (accept_q && (flow_q == FLOW_W'(f)) && (kind_q > kinds_q[f][path_q])) begin
          kinds_q[f][path_q] <= kind_q;
        end
      end
    end
  end

endmodule
