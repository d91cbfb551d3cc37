// Tag pipeline checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_tag_pipe_chk
  import frb_pkg::*;
#(
    parameter  int SETS    = SETS_FULL,
    localparam int SET_W   = $clog2(SETS),
    localparam int TAG_W   = LA_W - SLICE_W - SET_W,
    localparam int STATE_W = 2,
    localparam int ENTRY_W = TAG_W + STATE_W + PART_W
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        init_busy_q,
    input logic                        tp_pool_t0_ready,
    input logic                        pool_tp_t0_valid,
    input logic                        tp_pool_t2_valid,
    input logic                        tp_pool_t2_replay,
    input logic                        tp_pool_t2_cancel,
    input logic                        tp_da_op_valid,
    input logic                        da_tp_op_ready,
    input dop_t                        tp_da_op,
    input logic                        t2_fire,
    input logic                        t2_tag_we,
    input logic [NUM_WAYS*ENTRY_W-1:0] t2_new_set,
    input logic [        NUM_WAYS-1:0] t2_mask,
    input logic [        NUM_WAYS-1:0] pend_ways,
    input logic [        NUM_WAYS-1:0] t2_hit_q,
    input logic [           WAY_W-1:0] victim_way,
    input logic                        tp_mshr_t2_alloc_valid,
    input logic                        tp_mshr_t2_park_valid,
    input logic [          MSHR_W-1:0] tp_mshr_t2_park_id,
    input logic                        tp_mshr_t2_retire_valid,
    input logic [          MSHR_W-1:0] tp_mshr_t2_retire_id,
    input logic [       NUM_MSHRS-1:0] mshr_tp_valid,
    input logic                        mshr_tp_free_valid,
    input logic                        tp_wbb_alloc_valid,
    input logic                        wbb_tp_has_free,
    input logic                        t2_op_replay,
    input logic                        t2_op_fill_err,
    input logic [           WAY_W-1:0] replay_way,
    input logic [      CB_ENTRIES-1:0] t2_cb_set_match_q,
    input logic [      CB_ENTRIES-1:0] cb_tp_valid,
    input logic [CB_ENTRIES-1:0][WAY_W-1:0] cb_tp_way,
    input logic [CB_ENTRIES-1:0][SET_W_MAX-1:0] cb_tp_set,
    input logic [           SET_W-1:0] t2_set_idx,
    input logic [NUM_WAYS*ENTRY_W-1:0] t2_set_q,
    input logic                        t2_valid_q
);

  localparam logic [STATE_W-1:0] STATE_INVALID = '0;

  logic [NUM_WAYS-1:0][ENTRY_W-1:0] new_set;
  logic                             duplicate;

  assign new_set = t2_new_set;

  // Find a tag held by two valid ways of the set being written
  always_comb begin
    duplicate = 1'b0;
    for (int a = 0; a < NUM_WAYS; a++) begin
      for (int b = a + 1; b < NUM_WAYS; b++) begin
        if ((new_set[a][PART_W+:STATE_W] != STATE_INVALID) &&
            (new_set[b][PART_W+:STATE_W] != STATE_INVALID) &&
            (new_set[a][ENTRY_W-1-:TAG_W] == new_set[b][ENTRY_W-1-:TAG_W])) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  logic [NUM_WAYS-1:0][ENTRY_W-1:0] t2_entries;
  logic                             cb_stale;
  logic                             cb_not_resident;

  assign t2_entries = t2_set_q;

  // Compare the registered buffer match with the live entries, and check that
  // every buffered way of the set in T2 holds a valid line
  always_comb begin
    logic [SET_W_MAX-1:0] t2_set_ext;
    t2_set_ext            = '0;
    t2_set_ext[SET_W-1:0] = t2_set_idx;
    cb_stale              = 1'b0;
    cb_not_resident       = 1'b0;
    for (int e = 0; e < CB_ENTRIES; e++) begin
      if (cb_tp_valid[e] && (t2_cb_set_match_q[e] != (cb_tp_set[e] == t2_set_ext))) begin
        cb_stale = 1'b1;
      end
      if (cb_tp_valid[e] && t2_cb_set_match_q[e]
          && (t2_entries[cb_tp_way[e]][PART_W+:STATE_W] == STATE_INVALID)) begin
        cb_not_resident = 1'b1;
      end
    end
  end

  a_cb_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n) t2_valid_q |-> !cb_stale)
  else $error("T2 decides on a stale coalescing-buffer match");

  a_cb_resident :
  assert property (@(posedge clk) disable iff (!rst_n) t2_valid_q |-> !cb_not_resident)
  else $error("a buffered line is not resident in its set and way");

  a_no_line_in_two_ways :
  assert property (@(posedge clk) disable iff (!rst_n) t2_tag_we |-> !duplicate)
  else $error("tag write puts one line in two ways");

  a_victim_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_fire && tp_mshr_t2_alloc_valid) |-> t2_mask[victim_way] && !pend_ways[victim_way])
  else $error("victim outside the allowed ways");

  a_alloc_has_mshr :
  assert property (@(posedge clk) disable iff (!rst_n) tp_mshr_t2_alloc_valid |-> mshr_tp_free_valid)
  else $error("MSHR allocated with none free");

  a_park_on_live_mshr :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tp_mshr_t2_park_valid && !tp_mshr_t2_alloc_valid) |-> mshr_tp_valid[tp_mshr_t2_park_id])
  else $error("op parked on an idle MSHR");

  a_retire_live_mshr :
  assert property (@(posedge clk) disable iff (!rst_n)
    tp_mshr_t2_retire_valid |-> mshr_tp_valid[tp_mshr_t2_retire_id])
  else $error("replay retired on an idle MSHR");

  a_wbb_alloc_has_free :
  assert property (@(posedge clk) disable iff (!rst_n) tp_wbb_alloc_valid |-> wbb_tp_has_free)
  else $error("write-back entry allocated with none free");

  a_replay_never_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tp_pool_t2_valid && tp_pool_t2_replay) |-> !tp_pool_t2_cancel)
  else $error("replay cancelled");

  a_replay_finds_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_fire && t2_op_replay && !t2_op_fill_err) |-> t2_hit_q[replay_way])
  else $error("replay misses its reserved way");

  a_no_issue_during_walk :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy_q |-> !tp_pool_t0_ready)
  else $error("op taken during the reset walk");

  a_dop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tp_da_op_valid && !da_tp_op_ready) |=> (tp_da_op_valid && $stable(
      tp_da_op
  )))
  else $error("op to the data array changed before it was taken");

  c_t0_offer_blocked :
  cover property (@(posedge clk) disable iff (!rst_n)
    pool_tp_t0_valid && !tp_pool_t0_ready && !init_busy_q);

endmodule

bind frb_tag_pipe frb_tag_pipe_chk #(
    .SETS(SETS)
) u_frb_tag_pipe_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .init_busy_q            (init_busy_q),
    .tp_pool_t0_ready       (tp_pool_t0_ready),
    .pool_tp_t0_valid       (pool_tp_t0_valid),
    .tp_pool_t2_valid       (tp_pool_t2_valid),
    .tp_pool_t2_replay      (tp_pool_t2_replay),
    .tp_pool_t2_cancel      (tp_pool_t2_cancel),
    .tp_da_op_valid         (tp_da_op_valid),
    .da_tp_op_ready         (da_tp_op_ready),
    .tp_da_op               (tp_da_op),
    .t2_fire                (t2_fire),
    .t2_tag_we              (t2_tag_we),
    .t2_new_set             (t2_new_set),
    .t2_mask                (t2_mask),
    .pend_ways              (pend_ways),
    .t2_hit_q               (t2_hit_q),
    .victim_way             (victim_way),
    .tp_mshr_t2_alloc_valid (tp_mshr_t2_alloc_valid),
    .tp_mshr_t2_park_valid  (tp_mshr_t2_park_valid),
    .tp_mshr_t2_park_id     (tp_mshr_t2_park_id),
    .tp_mshr_t2_retire_valid(tp_mshr_t2_retire_valid),
    .tp_mshr_t2_retire_id   (tp_mshr_t2_retire_id),
    .mshr_tp_valid          (mshr_tp_valid),
    .mshr_tp_free_valid     (mshr_tp_free_valid),
    .tp_wbb_alloc_valid     (tp_wbb_alloc_valid),
    .wbb_tp_has_free        (wbb_tp_has_free),
    .t2_op_replay           (t2_op_q.replay),
    .t2_op_fill_err         (t2_op_q.fill_err),
    .replay_way             (replay_way),
    .t2_cb_set_match_q      (t2_cb_set_match_q),
    .cb_tp_valid            (cb_tp_valid),
    .cb_tp_way              (cb_tp_way),
    .cb_tp_set              (cb_tp_set),
    .t2_set_idx             (t2_set_idx),
    .t2_set_q               (t2_set_q),
    .t2_valid_q             (t2_valid_q)
);
