// Congestion-control engine checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_cc_chk
  import frb_cc_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   db_tvalid,
    input logic                   db_tready,
    // Only the flow and bytes of a doorbell are followed
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [  DB_W-1:0] db_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   fb_tready,
    input logic                   gr_tvalid,
    input logic                   gr_tready,
    input logic      [  GR_W-1:0] gr_tdata,
    input logic                   apb_psel,
    input logic                   apb_penable,
    input logic                   apb_pready,
    input logic                   irq,
    // Only the burst of the parameters bounds the tokens
    /* verilator lint_off UNUSEDSIGNAL */
    input params_t                regs_params,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [TIME_W-1:0] tick_time,
    input logic      [ FLOWS-1:0] sched_enabled,
    input logic                   doorbell_pipe_valid,
    input logic                   pipe_doorbell_ready,
    input logic                   tick_pipe_valid,
    input logic      [FLOW_W-1:0] tick_pipe_flow,
    input logic                   pipe_rate_valid,
    // A tick's tokens are compared at entry, the new rate state taken from the result
    /* verilator lint_off UNUSEDSIGNAL */
    input rate_in_t               pipe_rate_entry,
    input logic                   rate_pipe_valid,
    input rate_out_t              rate_pipe_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   regs_pipe_access_valid,
    input logic                   pipe_regs_access_ready,
    // Only the kind and flow of an access mark an enable
    /* verilator lint_off UNUSEDSIGNAL */
    input access_t                regs_pipe_access,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   pipe_regs_response_valid,
    input logic                   enable_refused,
    input logic                   pipe_grant_valid,
    // The sequence of a grant plays no part in its pacing
    /* verilator lint_off UNUSEDSIGNAL */
    input grant_t                 pipe_grant_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int TOKEN_SCALE = RATE_FRAC;
  localparam int QUEUED_W = $clog2(DB_QUEUE_DEPTH + 1);
  localparam int WINDOW_RING = 8;
  localparam int RING_W = $clog2(WINDOW_RING);

  // Flow and take cycle of a doorbell still queued
  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [TIME_W-1:0] taken;
  } queued_t;

  // Own token bucket of every path, kept from the rate datapath and the grants
  typedef struct {
    logic   up;
    longint rate;
    longint tokens;
    longint stamp;
  } bucket_t;

  // Flow of each path in the rate datapath, aligned with its result
  typedef struct packed {
    logic                    valid;
    logic                    tick;
    logic [FLOW_W-1:0] flow;
    logic [TIME_W-1:0]       tau;
  } rate_owner_t;

  bucket_t                                    bucket_q             [FLOWS] [PATHS];
  rate_owner_t [RATE_LATENCY-1:0]             owner_line_q;
  rate_owner_t                                owner_now;
  rate_owner_t                                owner_result;
  logic        [      FLOW_W-1:0]             tick_flow_q;
  logic        [      TIME_W-1:0]             tick_tau_q;
  logic        [      FLOW_W-1:0]             enable_flow_q;
  logic                                       enable_open_q;
  logic        [       PATHS-1:0]             enable_paths_q;
  logic                                       enable_taken;
  logic                                       enable_done;
  logic        [       PATHS-1:0]             enable_paths;
  longint                                     burst_tokens;

  // Tokens of every path of the granted flow at the grant's time
  longint                                     grant_tokens         [PATHS];
  logic        [       PATHS-1:0]             grant_eligible;
  logic                                       grant_path_eligible;
  logic                                       grant_path_best;
  longint                                     tick_tokens;
  logic                                       tick_tokens_match;

  // Cycles in which each flow was last enabled and disabled
  logic        [       FLOWS-1:0]             enabled_q;
  logic        [       FLOWS-1:0][TIME_W-1:0] enabled_from_q;
  logic        [       FLOWS-1:0][TIME_W-1:0] enabled_until_q;
  logic        [      TIME_W-1:0]             grant_enabled_from;
  logic        [      TIME_W-1:0]             grant_enabled_until;
  logic        [      TIME_W-1:0]             grant_since_enable;
  logic        [      TIME_W-1:0]             grant_before_disable;
  logic                                       grant_while_enabled;

  // Grant stream
  logic                                       gr_shown_q;
  logic                                       gr_taken_any_q;
  logic        [      TIME_W-1:0]             gr_last_time_q;
  logic        [      TIME_W-1:0]             gr_time;
  logic                                       gr_first_show;
  logic                                       gr_take;
  logic        [       FLOWS-1:0][TIME_W-1:0] doorbell_time_q;
  logic        [       FLOWS-1:0]             doorbell_seen_q;
  logic        [      FLOW_W-1:0]             doorbell_flow;
  logic                                       doorbell_take;

  // Doorbell window, from an own copy of the intake queue
  queued_t                                    queued_q             [DB_QUEUE_DEPTH];
  logic        [    QUEUED_W-1:0]             queued_count_q;
  logic                                       doorbell_accept;
  logic                                       doorbell_pop;
  logic        [       FLOWS-1:0]             window_late;
  logic        [       FLOWS-1:0]             window_young;
  logic        [ WINDOW_RING-1:0][FLOWS-1:0]  window_late_q;
  logic        [ WINDOW_RING-1:0][FLOWS-1:0]  window_young_q;
  logic        [      TIME_W-1:0]             window_age;
  logic        [      RING_W-1:0]             window_slot;

  function automatic longint refill(input bucket_t bucket, input longint burst,
                                    input logic [TIME_W-1:0] now);
    logic   [TIME_W-1:0] elapsed;
    longint              tokens;
    if (!bucket.up) begin
      return bucket.tokens;
    end
    elapsed = now - TIME_W'(bucket.stamp);
    tokens  = bucket.tokens + bucket.rate * longint'(elapsed);
    return (tokens > burst) ? burst : tokens;
  endfunction

  assign burst_tokens = longint'(regs_params.burst) << TOKEN_SCALE;

  // Name the flow of each path sent through the rate datapath
  assign enable_taken = regs_pipe_access_valid && pipe_regs_access_ready &&
      (regs_pipe_access.kind == ACCESS_ENABLE);
  assign enable_done = enable_open_q && pipe_regs_response_valid;

  always_comb begin
    owner_now = '{
        valid: pipe_rate_valid,
        tick: (pipe_rate_entry.op == RATE_OP_TICK),
        flow : enable_flow_q,
        tau: tick_tau_q
    };
    if (pipe_rate_entry.op == RATE_OP_TICK) begin
      owner_now.flow = tick_flow_q;
      if (tick_pipe_valid && sched_enabled[tick_pipe_flow]) begin
        owner_now.flow = tick_pipe_flow;
        owner_now.tau  = tick_time;
      end
    end
  end

  assign owner_result = owner_line_q[RATE_LATENCY-1];

  // Paths that the enable sent through the datapath, this cycle's included
  always_comb begin
    enable_paths = enable_paths_q;
    if (rate_pipe_valid && !owner_result.tick) begin
      enable_paths[rate_pipe_result.path] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_line_q   <= '0;
      tick_flow_q    <= '0;
      tick_tau_q     <= '0;
      enable_flow_q  <= '0;
      enable_open_q  <= 1'b0;
      enable_paths_q <= '0;
    end else begin
      owner_line_q <= {owner_line_q[RATE_LATENCY-2:0], owner_now};
      if (tick_pipe_valid && sched_enabled[tick_pipe_flow]) begin
        tick_flow_q <= tick_pipe_flow;
        tick_tau_q  <= tick_time;
      end
      if (enable_taken) begin
        enable_flow_q  <= regs_pipe_access.flow;
        enable_open_q  <= 1'b1;
        enable_paths_q <= '0;
      end else if (enable_done) begin
        enable_open_q <= 1'b0;
      end
      if (!enable_taken) begin
        enable_paths_q <= enable_paths;
      end
    end
  end

  // A tick's refilled tokens against the own bucket
  assign tick_tokens = refill(
      bucket_q[owner_now.flow][pipe_rate_entry.path], burst_tokens, owner_now.tau
  );
  assign tick_tokens_match = bucket_q[owner_now.flow][pipe_rate_entry.path].up ?
      (tick_tokens == longint'(pipe_rate_entry.tokens)) : (pipe_rate_entry.tokens == '0);

  // The granted path must be eligible and hold the most tokens, ties to the lowest index
  always_comb begin
    grant_path_best = 1'b1;
    for (int p = 0; p < PATHS; p++) begin
      grant_tokens[p] =
          refill(bucket_q[pipe_grant_entry.flow][p], burst_tokens, pipe_grant_entry.time_stamp);
      grant_eligible[p] = bucket_q[pipe_grant_entry.flow][p].up && (grant_tokens[p] >= 0);
    end
    grant_path_eligible = grant_eligible[pipe_grant_entry.path];
    for (int p = 0; p < PATHS; p++) begin
      if (grant_eligible[p] && ((grant_tokens[p] > grant_tokens[pipe_grant_entry.path]) ||
                                ((grant_tokens[p] == grant_tokens[pipe_grant_entry.path]) &&
                                 (PATH_W'(p) < pipe_grant_entry.path)))) begin
        grant_path_best = 1'b0;
      end
    end
  end

  // Keep the buckets from ticks, enables and grants
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FLOWS; f++) begin
        for (int p = 0; p < PATHS; p++) begin
          bucket_q[f][p] <= '{up: 1'b0, rate: 0, tokens: 0, stamp: 0};
        end
      end
    end else begin
      if (rate_pipe_valid && owner_result.valid) begin
        bucket_q[owner_result.flow][rate_pipe_result.path] <= '{
            up: rate_pipe_result.rate.up,
            rate: longint'(rate_pipe_result.rate.rate_current),
            tokens: owner_result.tick ? longint'(rate_pipe_result.tokens) : 0,
            stamp: longint'(owner_result.tau)
        };
      end
      if (enable_done && !enable_refused) begin
        for (int p = 0; p < PATHS; p++) begin
          bucket_q[enable_flow_q][p].stamp <= longint'(tick_time);
          if (!enable_paths[p]) begin
            bucket_q[enable_flow_q][p].up <= 1'b0;
            bucket_q[enable_flow_q][p].tokens <= 0;
          end
        end
      end
      if (pipe_grant_valid) begin
        bucket_q[pipe_grant_entry.flow][pipe_grant_entry.path].tokens <=
            grant_tokens[pipe_grant_entry.path] -
            (longint'(pipe_grant_entry.length) << TOKEN_SCALE);
        bucket_q[pipe_grant_entry.flow][pipe_grant_entry.path].stamp <=
            longint'(pipe_grant_entry.time_stamp);
      end
    end
  end

  // Follow each flow's enable, which the scheduler takes one cycle after the completing cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_q       <= '0;
      enabled_from_q  <= '0;
      enabled_until_q <= '0;
    end else begin
      enabled_q <= sched_enabled;
      for (int f = 0; f < FLOWS; f++) begin
        if (sched_enabled[f] && !enabled_q[f]) begin
          enabled_from_q[f] <= tick_time;
        end
        if (!sched_enabled[f] && enabled_q[f]) begin
          enabled_until_q[f] <= tick_time - 1'b1;
        end
      end
    end
  end

  // Take this cycle's change of the granted flow's enable into account
  always_comb begin
    grant_enabled_from  = enabled_from_q[pipe_grant_entry.flow];
    grant_enabled_until = enabled_until_q[pipe_grant_entry.flow];
    if (sched_enabled[pipe_grant_entry.flow] && !enabled_q[pipe_grant_entry.flow]) begin
      grant_enabled_from = tick_time;
    end
    if (!sched_enabled[pipe_grant_entry.flow] && enabled_q[pipe_grant_entry.flow]) begin
      grant_enabled_until = tick_time - 1'b1;
    end
  end

  assign grant_since_enable = pipe_grant_entry.time_stamp - grant_enabled_from;
  assign grant_before_disable = grant_enabled_until - pipe_grant_entry.time_stamp;
  assign grant_while_enabled = sched_enabled[pipe_grant_entry.flow];

  // Grant stream order and timing
  assign gr_time = gr_tdata[GR_TIME_LSB+:TIME_W];
  assign gr_take = gr_tvalid && gr_tready;
  assign gr_first_show = gr_tvalid && !gr_shown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gr_shown_q     <= 1'b0;
      gr_taken_any_q <= 1'b0;
      gr_last_time_q <= '0;
    end else begin
      gr_shown_q <= gr_tvalid && !gr_tready;
      if (gr_take) begin
        gr_taken_any_q <= 1'b1;
        gr_last_time_q <= gr_time;
      end
    end
  end

  // Last doorbell taken of every flow
  assign doorbell_take = db_tvalid && db_tready;
  assign doorbell_flow = db_tdata[DB_FLOW_LSB+:FLOW_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doorbell_seen_q <= '0;
      doorbell_time_q <= '0;
    end else if (doorbell_take) begin
      doorbell_seen_q[doorbell_flow] <= 1'b1;
      doorbell_time_q[doorbell_flow] <= tick_time;
    end
  end

  // Follow the intake queue. A pop takes the head and every doorbell of its
  // flow behind it.
  assign doorbell_accept = doorbell_take && sched_enabled[doorbell_flow] &&
      (db_tdata[DB_BYTES_LSB+:UNSENT_W] != '0);
  assign doorbell_pop = doorbell_pipe_valid && pipe_doorbell_ready;

  // Sort the doorbells left unapplied by the pass stamped in this cycle by
  // age. Those popped now go to a later pass, so they still count.
  always_comb begin
    window_late  = '0;
    window_young = '0;
    for (int k = 0; k < DB_QUEUE_DEPTH; k++) begin
      if (k < int'(queued_count_q)) begin
        if ($signed(tick_time - queued_q[k].taken) >= DB_WINDOW) begin
          window_late[queued_q[k].flow] = 1'b1;
        end else begin
          window_young[queued_q[k].flow] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_count_q <= '0;
      window_late_q  <= '0;
      window_young_q <= '0;
    end else begin
      queued_t next[DB_QUEUE_DEPTH];
      int      kept;
      next = queued_q;
      kept = 0;
      for (int k = 0; k < DB_QUEUE_DEPTH; k++) begin
        if ((k < int'(queued_count_q)) && !(doorbell_pop && (queued_q[k].flow == queued_q[0].flow))) begin
          next[kept] = queued_q[k];
          kept       = kept + 1;
        end
      end
      if (doorbell_accept && (kept < DB_QUEUE_DEPTH)) begin
        next[kept] = '{flow: doorbell_flow, taken: tick_time};
        kept       = kept + 1;
      end
      queued_q       <= next;
      queued_count_q <= QUEUED_W'(kept);

      // Keep each cycle's sort for the grant stamped in it
      window_late_q[tick_time[RING_W-1:0]]     <= window_late;
      window_young_q[tick_time[RING_W-1:0]]    <= window_young;
    end
  end

  assign window_age  = tick_time - pipe_grant_entry.time_stamp;
  assign window_slot = pipe_grant_entry.time_stamp[RING_W-1:0];

  // Nothing is accepted or offered in reset
  a_ports_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !db_tready && !fb_tready && !gr_tvalid &&
    !apb_pready && !irq);

  a_feedback_ready :
  assert property (@(posedge clk) rst_n |-> fb_tready);

  a_doorbell_ready_first_cycle :
  assert property (@(posedge clk) rst_n && (tick_time == '0) |-> db_tready);

  // Grant stream
  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    gr_tvalid && !gr_tready |=> gr_tvalid && $stable(
      gr_tdata
  ));

  a_grant_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    gr_tvalid |-> (gr_tdata[GR_W-1:GR_TIME_LSB+TIME_W] == '0) &&
      (gr_tdata[GR_LENGTH_LSB-1:GR_PATH_LSB+PATH_W] == '0) &&
      (gr_tdata[GR_PATH_LSB-1:GR_FLOW_LSB+FLOW_W] == '0) &&
      (gr_tdata[GR_SEQUENCE_LSB-1:GR_LENGTH_LSB+MSS_W] == '0) &&
      (gr_tdata[GR_LENGTH_LSB+:MSS_W] != '0) &&
      (gr_tdata[GR_LENGTH_LSB+:MSS_W] <= MSS_W'(MSS_MAX)));

  a_grant_time_rises :
  assert property (@(posedge clk) disable iff (!rst_n) gr_take && gr_taken_any_q |-> $signed(
      gr_time - gr_last_time_q
  ) > 0);

  a_grant_time_before_show :
  assert property (@(posedge clk) disable iff (!rst_n) gr_first_show |-> $signed(
      tick_time - gr_time
  ) > 0);

  // Every grant is allowed by its path's tokens, refilled at the path's rate
  a_pacing_tokens_allow :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_grant_valid |-> grant_path_eligible);

  a_grant_most_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_grant_valid |-> grant_path_best);

  // A grant's time lies while its flow is enabled
  a_grant_while_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_grant_valid |-> !grant_since_enable[TIME_W-1] &&
      (grant_while_enabled || !grant_before_disable[TIME_W-1]));

  // A doorbell taken in cycle t is applied before every grant of its flow
  // with a TIME of t + DB_WINDOW or later
  a_doorbell_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_grant_valid |-> (window_age != '0) && (window_age < WINDOW_RING) &&
      !window_late_q[window_slot][pipe_grant_entry.flow])
  else
    $error("a_doorbell_window: grant of flow %0d with TIME %0d leaves a doorbell of the flow taken at TIME - %0d or earlier unapplied",
           pipe_grant_entry.flow, pipe_grant_entry.time_stamp, DB_WINDOW);

  a_doorbell_window_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_take |-> queued_count_q < QUEUED_W'(DB_QUEUE_DEPTH));

  a_tick_tokens_refilled :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_rate_valid && owner_now.tick |-> tick_tokens_match);

  // Cover points
  c_doorbell_in_window :
  cover property (@(posedge clk) disable iff (!rst_n)
    pipe_grant_valid && doorbell_seen_q[pipe_grant_entry.flow] &&
      (pipe_grant_entry.time_stamp - doorbell_time_q[pipe_grant_entry.flow] < DB_WINDOW));

  c_doorbell_window_young :
  cover property (@(posedge clk) disable iff (!rst_n)
    pipe_grant_valid && window_young_q[window_slot][pipe_grant_entry.flow]);

  c_grant_in_disable_window :
  cover property (@(posedge clk) disable iff (!rst_n)
    pipe_grant_valid && !sched_enabled[pipe_grant_entry.flow] &&
      (grant_before_disable <= DISABLE_WINDOW));

  c_reset_under_traffic :
  cover property (@(posedge clk) gr_tvalid ##1 !rst_n);

  c_doorbell_first_cycle :
  cover property (@(posedge clk) rst_n && (tick_time == '0) && doorbell_take);

  c_apb_first_cycle :
  cover property (@(posedge clk) rst_n && (tick_time == '0) && apb_psel && !apb_penable);

endmodule

bind frb_cc frb_cc_chk u_frb_cc_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .db_tvalid               (db_tvalid),
    .db_tready               (db_tready),
    .db_tdata                (db_tdata),
    .fb_tready               (fb_tready),
    .gr_tvalid               (gr_tvalid),
    .gr_tready               (gr_tready),
    .gr_tdata                (gr_tdata),
    .apb_psel                (apb_psel),
    .apb_penable             (apb_penable),
    .apb_pready              (apb_pready),
    .irq                     (irq),
    .regs_params             (regs_params),
    .tick_time               (tick_time),
    .sched_enabled           (sched_enabled),
    .doorbell_pipe_valid     (doorbell_pipe_valid),
    .pipe_doorbell_ready     (pipe_doorbell_ready),
    .tick_pipe_valid         (tick_pipe_valid),
    .tick_pipe_flow          (tick_pipe_flow),
    .pipe_rate_valid         (pipe_rate_valid),
    .pipe_rate_entry         (pipe_rate_entry),
    .rate_pipe_valid         (rate_pipe_valid),
    .rate_pipe_result        (rate_pipe_result),
    .regs_pipe_access_valid  (regs_pipe_access_valid),
    .pipe_regs_access_ready  (pipe_regs_access_ready),
    .regs_pipe_access        (regs_pipe_access),
    .pipe_regs_response_valid(pipe_regs_response_valid),
    .enable_refused          (pipe_regs_response.error),
    .pipe_grant_valid        (pipe_grant_valid),
    .pipe_grant_entry        (pipe_grant_entry)
);
