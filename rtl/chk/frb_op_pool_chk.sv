// Op pool checker

module frb_op_pool_chk
  import frb_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic      [  NUM_SRC-1:0]                          xbar_slc_req_valid,
    input logic      [  NUM_SRC-1:0]                          slc_xbar_req_ready,
    input req_flit_t [  NUM_SRC-1:0]                          xbar_slc_req_flit,
    input logic                                               top_slc_issue_en,
    input logic                                               pool_tp_t0_valid,
    input logic                                               tp_pool_t0_ready,
    input logic      [   POOL_W-1:0]                          pool_tp_t0_idx,
    input src_e                                               pool_tp_t0_src,
    input logic                                               pool_tp_t0_replay,
    input logic                                               tp_pool_t2_valid,
    input logic      [   POOL_W-1:0]                          tp_pool_t2_idx,
    input src_e                                               tp_pool_t2_src,
    input logic                                               tp_pool_t2_replay,
    input logic                                               tp_pool_t2_cancel,
    input logic                                               tp_pool_t2_wait_wbb,
    input logic                                               mshr_pool_freed,
    input logic                                               wbb_tp_freed,
    input logic                                               mshr_pool_replay_valid,
    input logic                                               pool_mshr_replay_ready,
    input logic      [   POOL_W-1:0]                          mshr_pool_replay_idx,
    input logic      [   MSHR_W-1:0]                          mshr_pool_replay_mshr,
    input logic                                               da_pool_done_valid,
    input logic      [   POOL_W-1:0]                          da_pool_done_idx,
    input logic      [POOL_SIZE-1:0]                          busy_q,
    input logic      [  NUM_SRC-1:0][             POOL_W-1:0] head_q,
    input logic      [  NUM_SRC-1:0][$clog2(POOL_SIZE+1)-1:0] count_q,
    input logic      [  NUM_SRC-1:0]                          open_valid_q,
    input logic      [  NUM_SRC-1:0]                          first_grant_q,
    input logic      [  NUM_SRC-1:0]                          cont_grant_q,
    input logic      [   POOL_W-1:0]                          free_idx,
    input logic                                               first_fire,
    input src_e                                               first_src,
    input logic                                               cont_fire,
    input src_e                                               cont_src,
    input logic      [  NUM_SRC-1:0]                          app,
    input logic      [  NUM_SRC-1:0][             POOL_W-1:0] app_idx,
    input logic                                               load_fire,
    input logic                                               pick_replay,
    input logic      [   POOL_W-1:0]                          load_idx,
    input logic      [  NUM_SRC-1:0]                          src_issue,
    input logic                                               maint_ready,
    input logic                                               t0_drop,
    input logic                                               maint_force,
    input logic      [  NUM_SRC-1:0][$clog2(POOL_SIZE+1)-1:0] unissued_q,
    input logic      [  NUM_SRC-1:0]                          dut_blocked_q
);

  localparam int COUNT_W = $clog2(POOL_SIZE + 1);
  localparam int SEQ_W = 8;
  localparam int SRC_DEPTH = 16;
  localparam int MAINT_SLOT = 16;

  logic [POOL_SIZE-1:0][SEQ_W-1:0] seq_q;
  logic [  NUM_SRC-1:0][SEQ_W-1:0] arrive_seq_q;
  logic [  NUM_SRC-1:0][SEQ_W-1:0] issue_seq_q;
  logic [  NUM_SRC-1:0][SEQ_W-1:0] retire_seq_q;
  logic [  NUM_SRC-1:0]            blocked_q;
  logic [  NUM_SRC-1:0]            wait_wbb_q;
  logic [          4:0]            maint_passed_q;
  logic [  COUNT_W+2:0]            queued;
  logic [  NUM_SRC-1:0]            t2_cancel;
  logic [  NUM_SRC-1:0]            t2_retire;
  logic                            t2_wake;
  logic                            free_any;

  always_comb begin
    queued = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      queued += (COUNT_W + 3)'(count_q[s]) + (COUNT_W + 3)'(open_valid_q[s]);
      t2_cancel[s] = tp_pool_t2_valid && !tp_pool_t2_replay && tp_pool_t2_cancel &&
        (tp_pool_t2_src == src_e'(s));
      t2_retire[s] = tp_pool_t2_valid && !tp_pool_t2_replay && !tp_pool_t2_cancel &&
        (tp_pool_t2_src == src_e'(s));
    end
  end

  assign t2_wake  = tp_pool_t2_wait_wbb ? wbb_tp_freed : mshr_pool_freed;
  assign free_any = (busy_q != '1);

  // Shadow arrival order per source
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q          <= '0;
      arrive_seq_q   <= '0;
      issue_seq_q    <= '0;
      retire_seq_q   <= '0;
      blocked_q      <= '0;
      wait_wbb_q     <= '0;
      maint_passed_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (app[s]) begin
          seq_q[app_idx[s]] <= arrive_seq_q[s];
          arrive_seq_q[s]   <= arrive_seq_q[s] + 1'b1;
        end
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (t2_cancel[s]) begin
          issue_seq_q[s] <= seq_q[tp_pool_t2_idx];
        end else if (src_issue[s]) begin
          issue_seq_q[s] <= seq_q[load_idx] + 1'b1;
        end
        if (t2_retire[s]) begin
          retire_seq_q[s] <= retire_seq_q[s] + 1'b1;
        end
        if (t2_cancel[s]) begin
          blocked_q[s]  <= !t2_wake;
          wait_wbb_q[s] <= tp_pool_t2_wait_wbb;
        end else if (wait_wbb_q[s] ? wbb_tp_freed : mshr_pool_freed) begin
          blocked_q[s] <= 1'b0;
        end
      end
      if (!maint_ready || src_issue[SRC_MAINT]) begin
        maint_passed_q <= '0;
      end else if (load_fire) begin
        maint_passed_q <= maint_passed_q + 1'b1;
      end
    end
  end

  // Entries
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_fire |-> free_any && !busy_q[free_idx]);

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    da_pool_done_valid |-> busy_q[da_pool_done_idx]);

  a_not_overcommitted :
  assert property (@(posedge clk) disable iff (!rst_n) queued <= (COUNT_W + 3)'($countones(
      busy_q
  )));

  a_replay_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    mshr_pool_replay_valid |-> busy_q[mshr_pool_replay_idx]);

  a_t0_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pool_tp_t0_valid |-> busy_q[pool_tp_t0_idx]);

  a_second_flit_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    cont_fire |-> xbar_slc_req_flit[cont_src].last);

  a_second_flit_high_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    cont_fire |-> xbar_slc_req_flit[cont_src].half);

  // Bank 0 holds a two-flit op's lower half, so its first flit must be half 0
  a_first_of_two_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_fire && !xbar_slc_req_flit[first_src].last |-> !xbar_slc_req_flit[first_src].half);

  a_dual_sources_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_fire && cont_fire |-> first_src != cont_src);

  // Arrival grants, one of each kind at most
  a_grants_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      first_grant_q
  ) && $onehot0(
      cont_grant_q
  ) && ((first_grant_q & cont_grant_q) == '0));

  // Issue gating
  a_no_issue_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !top_slc_issue_en |-> !load_fire && (slc_xbar_req_ready == '0));

  // The grants are registered from this cycle's enable, so it must not fall
  a_issue_en_held :
  assert property (@(posedge clk) disable iff (!rst_n) top_slc_issue_en |=> top_slc_issue_en);

  a_replay_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_fire && mshr_pool_replay_valid && !pick_replay |-> src_issue[SRC_MAINT]);

  a_maint_slot :
  assert property (@(posedge clk) disable iff (!rst_n) maint_passed_q < 5'(MAINT_SLOT));

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src

    // A first-flit grant holds room for the op it opens
    a_first_grant_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      first_grant_q[s] |->
        !open_valid_q[s] && free_any && (count_q[s] < COUNT_W'(SRC_DEPTH)));

    a_cont_grant_open :
    assert property (@(posedge clk) disable iff (!rst_n) cont_grant_q[s] |-> open_valid_q[s]);

    a_fifo_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      count_q[s] + COUNT_W'(open_valid_q[s]) <= COUNT_W'(SRC_DEPTH));

    a_t2_is_head :
    assert property (@(posedge clk) disable iff (!rst_n)
      (t2_retire[s] || t2_cancel[s]) |->
        (count_q[s] != '0) && (tp_pool_t2_idx == head_q[s]) &&
        (seq_q[tp_pool_t2_idx] == retire_seq_q[s]));

    a_issue_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      src_issue[s] |-> seq_q[load_idx] == issue_seq_q[s]);

    a_blocked_until_wake :
    assert property (@(posedge clk) disable iff (!rst_n) blocked_q[s] |-> !src_issue[s]);

    a_cancelled_load_discarded :
    assert property (@(posedge clk) disable iff (!rst_n)
      t2_cancel[s] && src_issue[s] |=> !pool_tp_t0_valid);

    // Drop a cancelled source's op from T0
    a_no_stale_t0 :
    assert property (@(posedge clk) disable iff (!rst_n)
      t2_cancel[s] && pool_tp_t0_valid && !tp_pool_t0_ready && !pool_tp_t0_replay &&
        (pool_tp_t0_src == src_e'(s)) |=> !pool_tp_t0_valid || !$stable(
        pool_tp_t0_idx
    ) || pool_tp_t0_replay);

    // Sources hold a flit until it is taken; before issue is enabled a
    // flit may be withdrawn
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      top_slc_issue_en && xbar_slc_req_valid[s] && !slc_xbar_req_ready[s] |=>
        xbar_slc_req_valid[s] && $stable(
        xbar_slc_req_flit[s]
    ));

  end

  // Handshakes
  a_t0_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_tp_t0_valid && !tp_pool_t0_ready && !t0_drop |=>
      pool_tp_t0_valid && $stable(
      pool_tp_t0_idx
  ));

  a_replay_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mshr_pool_replay_valid && !pool_mshr_replay_ready |=>
      mshr_pool_replay_valid && $stable(
      mshr_pool_replay_idx
  ) && $stable(
      mshr_pool_replay_mshr
  ));

  // Ops kept, in order, and the issue wait bound, also proved by the op_pool proof
  localparam int WAIT_W = $clog2(NUM_SRC + 1);

  logic                                   ref_pool_ok;
  logic                                   ref_env_ok;
  logic [POOL_SIZE-1:0]                   ref_busy;
  logic [  NUM_SRC-1:0][     COUNT_W-1:0] ref_queued;
  logic [  NUM_SRC-1:0][     COUNT_W-1:0] ref_unissued;
  logic [  NUM_SRC-1:0]                   ref_blocked;
  logic [  NUM_SRC-1:0]                   ref_waiting;
  logic [  NUM_SRC-1:0][      WAIT_W-1:0] ref_passed_by;
  logic [  NUM_SRC-1:0]                   req_take;
  logic [  NUM_SRC-1:0]                   req_last;
  logic                                   counts_match;
  logic                                   wait_in_bound;

  always_comb begin
    counts_match  = 1'b1;
    wait_in_bound = 1'b1;
    for (int s = 0; s < NUM_SRC; s++) begin
      req_take[s] = xbar_slc_req_valid[s] && slc_xbar_req_ready[s];
      req_last[s] = xbar_slc_req_flit[s].last;
      if ((count_q[s] != ref_queued[s]) || (unissued_q[s] != ref_unissued[s]) ||
          (dut_blocked_q[s] != ref_blocked[s])) begin
        counts_match = 1'b0;
      end
      if (ref_waiting[s] && (ref_passed_by[s] > WAIT_W'(NUM_SRC - 1))) begin
        wait_in_bound = 1'b0;
      end
    end
  end

  frb_op_pool_ref u_pool_ref (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_take        (req_take),
      .req_last        (req_last),
      .alloc_idx       (free_idx),
      .top_slc_issue_en(top_slc_issue_en),
      .src_issue       (src_issue),
      .load_idx        (load_idx),
      .replay_take     (mshr_pool_replay_valid && pool_mshr_replay_ready),
      .replay_idx      (mshr_pool_replay_idx),
      .t2_valid        (tp_pool_t2_valid),
      .t2_idx          (tp_pool_t2_idx),
      .t2_src          (tp_pool_t2_src),
      .t2_replay       (tp_pool_t2_replay),
      .t2_cancel       (tp_pool_t2_cancel),
      .t2_wait_wbb     (tp_pool_t2_wait_wbb),
      .mshr_freed      (mshr_pool_freed),
      .wbb_freed       (wbb_tp_freed),
      .done_valid      (da_pool_done_valid),
      .done_idx        (da_pool_done_idx),
      .pool_ok         (ref_pool_ok),
      .env_ok          (ref_env_ok),
      .busy            (ref_busy),
      .queued_count    (ref_queued),
      .unissued_count  (ref_unissued),
      .blocked         (ref_blocked),
      .waiting         (ref_waiting)
  );

  frb_op_pool_wait_ref u_wait_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .waiting    (ref_waiting),
      .src_issue  (src_issue),
      .maint_force(maint_force),
      .cancel     (t2_cancel),
      .passed_by  (ref_passed_by)
  );

  a_ops_kept_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ref_pool_ok)
  else $error("op lost, duplicated or out of order, or entry taken twice");

  a_busy_matches_ops :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q == ref_busy)
  else $error("pool entries in use differ from the ops held");

  a_source_counts_match :
  assert property (@(posedge clk) disable iff (!rst_n) counts_match)
  else $error("source FIFO counts differ from the ops queued");

  a_issue_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_in_bound)
  else $error("waiting source passed by more round-robin grants than the bound");

  // The tag pipeline, MSHRs and data stage keep to the rules the proof assumes
  a_neighbours_keep_entries :
  assert property (@(posedge clk) disable iff (!rst_n) ref_env_ok)
  else $error("replay, replay result or release of an entry in the wrong state");

endmodule

bind frb_op_pool frb_op_pool_chk u_frb_op_pool_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .xbar_slc_req_valid    (xbar_slc_req_valid),
    .slc_xbar_req_ready    (slc_xbar_req_ready),
    .xbar_slc_req_flit     (xbar_slc_req_flit),
    .top_slc_issue_en      (top_slc_issue_en),
    .pool_tp_t0_valid      (pool_tp_t0_valid),
    .tp_pool_t0_ready      (tp_pool_t0_ready),
    .pool_tp_t0_idx        (pool_tp_t0_idx),
    .pool_tp_t0_src        (pool_tp_t0_src),
    .pool_tp_t0_replay     (pool_tp_t0_replay),
    .tp_pool_t2_valid      (tp_pool_t2_valid),
    .tp_pool_t2_idx        (tp_pool_t2_idx),
    .tp_pool_t2_src        (tp_pool_t2_src),
    .tp_pool_t2_replay     (tp_pool_t2_replay),
    .tp_pool_t2_cancel     (tp_pool_t2_cancel),
    .tp_pool_t2_wait_wbb   (tp_pool_t2_wait_wbb),
    .mshr_pool_freed       (mshr_pool_freed),
    .wbb_tp_freed          (wbb_tp_freed),
    .mshr_pool_replay_valid(mshr_pool_replay_valid),
    .pool_mshr_replay_ready(pool_mshr_replay_ready),
    .mshr_pool_replay_idx  (mshr_pool_replay_idx),
    .mshr_pool_replay_mshr (mshr_pool_replay_mshr),
    .da_pool_done_valid    (da_pool_done_valid),
    .da_pool_done_idx      (da_pool_done_idx),
    .busy_q                (busy_q),
    .head_q                (head_q),
    .count_q               (count_q),
    .open_valid_q          (open_valid_q),
    .first_grant_q         (first_grant_q),
    .cont_grant_q          (cont_grant_q),
    .free_idx              (free_idx),
    .first_fire            (first_fire),
    .first_src             (first_src),
    .cont_fire             (cont_fire),
    .cont_src              (cont_src),
    .app                   (app),
    .app_idx               (app_idx),
    .load_fire             (load_fire),
    .pick_replay           (pick_replay),
    .load_idx              (load_idx),
    .src_issue             (src_issue),
    .maint_ready           (src_ready[SRC_MAINT]),
    .t0_drop               (t0_drop),
    .maint_force           (maint_force),
    .unissued_q            (unissued_q),
    .dut_blocked_q         (blocked_q)
);
