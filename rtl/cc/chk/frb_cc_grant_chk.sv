// Grant FIFO checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_cc_grant_chk
  import frb_cc_pkg::*;
  import frb_cc_pipe_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               pipe_grant_reserve,
    input logic               pipe_grant_release,
    input logic               pipe_grant_valid,
    input grant_t             pipe_grant_entry,
    input logic               grant_pipe_credit,
    input logic               gr_tvalid,
    input logic               gr_tready,
    input logic   [ GR_W-1:0] gr_tdata,
    input logic   [FLOWS-1:0] grant_sched_queued,
    input logic               grant_regs_taken,
    input logic   [MSS_W-1:0] grant_regs_length,
    input logic               push_ready
);

  localparam int INDEX_W = (GRANT_FIFO_DEPTH > 1) ? $clog2(GRANT_FIFO_DEPTH) : 1;

  // A grant is pushed PUSH_AGE cycles after its TIME and shows in the next
  // cycle at the earliest. At most GRANT_FIFO_DEPTH - 1 grants are committed
  // ahead of it at its TIME. With gr_tready high one of them leaves in each
  // of the PUSH_AGE + 1 cycles before it can show, and each one left after
  // that delays it by a cycle.
  localparam int PUSH_AGE = PUSH_STAGE - STAMP_STAGE;
  localparam int LEFT_AHEAD = GRANT_FIFO_DEPTH - 1 - (PUSH_AGE + 1);
  localparam int SHOW_BOUND = PUSH_AGE + 1 + ((LEFT_AHEAD > 0) ? LEFT_AHEAD : 0);

  grant_t                shadow_q    [GRANT_FIFO_DEPTH];
  logic   [ INDEX_W-1:0] head_q;
  logic   [ INDEX_W-1:0] tail_q;
  logic   [CREDIT_W-1:0] count_q;
  logic   [CREDIT_W-1:0] reserved_q;
  logic   [CREDIT_W-1:0] per_flow_q  [           FLOWS];
  logic                  out_fire;
  logic                  pushed_q;
  logic   [  TIME_W-1:0] last_time_q;
  logic   [    GR_W-1:0] head_packed;
  logic   [  TIME_W-1:0] cycle_q;
  logic   [  TIME_W-1:0] ready_low_q;
  logic                  ready_low_seen_q;
  logic                  shown_q;
  logic   [  TIME_W-1:0] head_time;
  logic                  ready_since_time;

  assign out_fire = gr_tvalid && gr_tready;

  // Expected stream word of the oldest grant
  always_comb begin
    head_packed = '0;
    head_packed[GR_FLOW_LSB+:FLOW_W] = shadow_q[head_q].flow;
    head_packed[GR_PATH_LSB+:PATH_W] = shadow_q[head_q].path;
    head_packed[GR_LENGTH_LSB+:MSS_W] = shadow_q[head_q].length;
    head_packed[GR_SEQUENCE_LSB+:SEQ_W] = shadow_q[head_q].byte_sequence;
    head_packed[GR_TIME_LSB+:TIME_W] = shadow_q[head_q].time_stamp;
  end

  // Own copy of the grants, the reservations and a count for every flow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
      reserved_q  <= '0;
      pushed_q    <= 1'b0;
      last_time_q <= '0;
      for (int f = 0; f < FLOWS; f++) begin
        per_flow_q[f] <= '0;
      end
    end else begin
      if (pipe_grant_valid) begin
        shadow_q[tail_q] <= pipe_grant_entry;
        tail_q <= (tail_q == INDEX_W'(GRANT_FIFO_DEPTH - 1)) ? '0 : tail_q + 1'b1;
        pushed_q <= 1'b1;
        last_time_q <= pipe_grant_entry.time_stamp;
      end
      if (out_fire) begin
        head_q <= (head_q == INDEX_W'(GRANT_FIFO_DEPTH - 1)) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + CREDIT_W'(pipe_grant_valid) - CREDIT_W'(out_fire);
      reserved_q <= reserved_q + CREDIT_W'(pipe_grant_reserve) -
          CREDIT_W'(pipe_grant_valid || pipe_grant_release);
      for (int f = 0; f < FLOWS; f++) begin
        per_flow_q[f] <= per_flow_q[f] +
            CREDIT_W'(pipe_grant_valid && (32'(pipe_grant_entry.flow) == f)) -
            CREDIT_W'(out_fire && (32'(shadow_q[head_q].flow) == f));
      end
    end
  end

  // Count cycles as the time counter does, and note the last cycle with
  // gr_tready low and whether the head grant has shown already
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q          <= '0;
      ready_low_q      <= '0;
      ready_low_seen_q <= 1'b0;
      shown_q          <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      shown_q <= gr_tvalid && !gr_tready;
      if (!gr_tready) begin
        ready_low_q      <= cycle_q;
        ready_low_seen_q <= 1'b1;
      end
    end
  end

  assign head_time = gr_tdata[GR_TIME_LSB+:TIME_W];
  assign ready_since_time = !ready_low_seen_q || ($signed(head_time - ready_low_q) > 0);

  // Grant stream
  a_gr_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !gr_tvalid);

  a_gr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    gr_tvalid && !gr_tready |=> gr_tvalid && $stable(
      gr_tdata
  ));

  a_gr_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) gr_tvalid == (count_q != '0));

  a_gr_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) gr_tvalid |-> gr_tdata == head_packed);

  // With gr_tready high from its TIME on, a grant shows within SHOW_BOUND
  // cycles of its TIME
  a_gr_show_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    gr_tvalid && !shown_q && ready_since_time |->
      ($signed(cycle_q - head_time) > 0) && ($signed(cycle_q - head_time) <= SHOW_BOUND));

  // Credits and reservations
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_pipe_credit == (32'(count_q) + 32'(reserved_q) < GRANT_FIFO_DEPTH));

  a_reserve_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_grant_reserve |-> grant_pipe_credit);

  a_push_or_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_grant_valid || pipe_grant_release |-> reserved_q != '0);

  a_push_release_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(pipe_grant_valid && pipe_grant_release));

  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_grant_valid |-> push_ready);

  a_committed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(count_q) + 32'(reserved_q) <= GRANT_FIFO_DEPTH);

  // Decision times rise strictly from one grant to the next, modulo 2^32
  a_push_time_rising :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_grant_valid && pushed_q |-> $signed(
      pipe_grant_entry.time_stamp - last_time_q
  ) > 0);

  a_push_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_grant_valid |-> pipe_grant_entry.length != '0 &&
      32'(pipe_grant_entry.length) <= MSS_MAX);

  // Flows with grants queued
  for (genvar f = 0; f < FLOWS; f++) begin : g_flow
    a_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant_sched_queued[f] == (per_flow_q[f] != '0));
  end

  // Counts
  a_taken_count :
  assert property (@(posedge clk) disable iff (!rst_n) grant_regs_taken == out_fire);

  a_taken_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_regs_taken |-> grant_regs_length == shadow_q[head_q].length);

  // Cover points
  c_grant_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    (count_q == CREDIT_W'(GRANT_FIFO_DEPTH)) && gr_tvalid && !gr_tready);

endmodule

bind frb_cc_grant frb_cc_grant_chk u_frb_cc_grant_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pipe_grant_reserve(pipe_grant_reserve),
    .pipe_grant_release(pipe_grant_release),
    .pipe_grant_valid  (pipe_grant_valid),
    .pipe_grant_entry  (pipe_grant_entry),
    .grant_pipe_credit (grant_pipe_credit),
    .gr_tvalid         (gr_tvalid),
    .gr_tready         (gr_tready),
    .gr_tdata          (gr_tdata),
    .grant_sched_queued(grant_sched_queued),
    .grant_regs_taken  (grant_regs_taken),
    .grant_regs_length (grant_regs_length),
    .push_ready        (push_ready)
);
