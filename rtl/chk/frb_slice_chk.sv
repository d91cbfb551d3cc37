// Slice checker

// Reset is sampled by the covers as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_slice_chk
  import frb_pkg::*;
#(
    parameter  int SETS    = SETS_FULL,
    localparam int SET_W   = $clog2(SETS),
    localparam int TAG_W   = LA_W - SLICE_W - SET_W,
    localparam int ENTRY_W = TAG_W + 2 + PART_W
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields under cover are read
    input logic                                     clk,
    input logic                                     rst_n,
    input logic            [     NUM_SRC-1:0]       xbar_slc_req_valid,
    input logic            [     NUM_SRC-1:0]       slc_xbar_req_ready,
    input logic                                     top_slc_issue_en,
    input logic            [   POOL_SIZE-1:0]       pool_busy,
    input logic                                     pool_tp_t0_valid,
    input logic                                     tp_pool_t2_cancel,
    input logic                                     tp_pool_t2_wait_wbb,
    input logic                                     wbb_tp_freed,
    input logic                                     t0_kill,
    input logic                                     t1_valid,
    input logic                                     t1_kill,
    input logic                                     t2_fire,
    input logic            [             3:0]       t2_outcome,
    input op_hdr_t                                  t2_hdr,
    input src_e                                     t2_src,
    input logic                                     t2_replay,
    input logic            [    NUM_WAYS-1:0]       t2_mask,
    input logic            [    NUM_WAYS-1:0]       t2_pend_ways,
    input logic            [   NUM_MSHRS-1:0]       t2_line_match,
    input logic            [       WAY_W-1:0]       t2_hit_way,
    input logic            [NUM_WAYS*ENTRY_W-1:0]   t2_set,
    input logic            [       WAY_W-1:0]       t2_maint_way,
    input logic                                     t2_maint_buffered,
    input logic            [             1:0]       t2_maint_state,
    input logic                                     tp_mshr_t2_alloc_valid,
    input logic            [      MSHR_W-1:0]       tp_mshr_t2_alloc_id,
    input logic                                     tp_mshr_t2_park_valid,
    input logic            [      MSHR_W-1:0]       tp_mshr_t2_park_id,
    input logic            [   NUM_MSHRS-1:0]       mshr_tp_valid,
    input logic                                     mshr_ar_valid,
    input logic                                     wbb_mshr_lookup_hit,
    input logic                                     mif_slc_r_valid,
    input fill_beat_t                               mif_slc_r,
    input logic                                     tp_wbb_alloc_valid,
    input logic            [        LA_W-1:0]       tp_wbb_alloc_la,
    input logic            [       WBB_W-1:0]       wbb_tp_alloc_id,
    input logic            [     NUM_WBB-1:0]       wbb_same_line,
    input logic            [     NUM_WBB-1:0]       wbb_busy,
    input logic                                     mif_slc_b_valid,
    input wb_rsp_t                                  mif_slc_b,
    input logic            [  CB_ENTRIES-1:0]       cb_valid,
    input logic                                     tp_cb_t2_take_valid,
    input logic                                     da_cb_d2_alu_valid,
    input op_kind_e                                 da_cb_d2_kind,
    input logic            [       ARG_W-1:0]       da_cb_d2_arg,
    input logic            [            63:0]       alu_old_word,
    input logic            [            63:0]       alu_operand,
    input logic            [             7:0]       alu_byte_en,
    input logic            [            63:0]       alu_new_word
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Outcomes of T2, in the tag pipeline's encoding
  localparam logic [3:0] OUT_HIT = 4'd1;
  localparam logic [3:0] OUT_REPLAY_ERR = 4'd2;
  localparam logic [3:0] OUT_MAINT = 4'd3;
  localparam logic [3:0] OUT_PARK = 4'd4;
  localparam logic [3:0] OUT_ALLOC = 4'd5;
  localparam logic [3:0] OUT_ERROR = 4'd6;
  localparam logic [1:0] TAG_DIRTY = 2'd2;
  localparam int WORD_W = 64;
  localparam int NUM_LANE_W = 3;
  localparam int NEAR_CYCLES = 8;
  localparam int AGE_W = 4;

  logic                                  t2_update;
  logic        [    NUM_WAYS-1:0][ENTRY_W-1:0] t2_entries;
  logic        [      PART_W-1:0]        t2_hit_owner;
  logic                                  t2_park_only;
  logic                                  t2_alloc;
  /* verilator lint_off UNUSEDSIGNAL */  // only a few fields of each argument are read
  maint_arg_t                            t2_maint_arg;
  amo_arg_t                              amo_arg;
  sketch_arg_t                           sketch_arg;
  /* verilator lint_on UNUSEDSIGNAL */
  part_mode_t                            alu_mode;
  logic                                  amo_valid;
  logic                                  add_valid;
  logic        [             1:0]        issue_en_q;
  logic                                  ran_q;
  logic                                  ops_open_q;
  logic        [   NUM_MSHRS-1:0][NUM_SRC-1:0] write_parked_q;
  logic        [   NUM_MSHRS-1:0]        fill_started_q;
  logic                                  fill_open_q;
  logic        [      MSHR_W-1:0]        fill_id_q;
  logic        [     NUM_WBB-1:0]        wb_open_q;
  logic        [        LA_W-1:0]        wb_la_q          [NUM_WBB];
  logic        [     NUM_WBB-1:0]        t2_line_in_wbb;
  logic        [        LA_W-1:0]        read_la_q;
  logic        [       AGE_W-1:0]        read_age_q;
  logic        [        LA_W-1:0]        stash_la_q;
  logic        [       AGE_W-1:0]        stash_age_q;
  logic                                  t2_core_read;
  logic                                  t2_stash_write;
  logic        [  NUM_LANE_W-1:0][7:0]   lane_sticky;
  /* verilator lint_off UNUSEDSIGNAL */  // only the 16-bit lanes are compared with their neighbours
  logic        [  NUM_LANE_W-1:0][7:0]   lane_counting;
  /* verilator lint_on UNUSEDSIGNAL */

  assign t2_entries = t2_set;
  assign t2_hit_owner = t2_entries[t2_hit_way][PART_W-1:0];
  assign t2_update = (t2_hdr.kind == OP_ATOMIC) || (t2_hdr.kind == OP_SKETCH);
  assign t2_park_only = t2_fire && (t2_outcome == OUT_PARK);
  assign t2_alloc = t2_fire && (t2_outcome == OUT_ALLOC);
  assign t2_maint_arg = maint_arg_t'(t2_hdr.arg);
  assign amo_arg = amo_arg_t'(da_cb_d2_arg);
  assign sketch_arg = sketch_arg_t'(da_cb_d2_arg);
  assign alu_mode = (da_cb_d2_kind == OP_SKETCH) ? sketch_arg.mode : amo_arg.mode;
  assign amo_valid = da_cb_d2_alu_valid && (da_cb_d2_kind == OP_ATOMIC);
  assign add_valid = da_cb_d2_alu_valid &&
      ((da_cb_d2_kind == OP_SKETCH) || (amo_arg.op == AMO_ADD));
  assign t2_core_read = t2_fire && (t2_hdr.kind == OP_READ) &&
      ((t2_src == SRC_ING0) || (t2_src == SRC_ING1));
  assign t2_stash_write = t2_fire && (t2_hdr.kind == OP_STASH) && !t2_replay;

  // Remember whether ops were open at the last clock before a reset. The
  // history starts empty, so the reset at power-up never counts, and plain
  // always blocks let the initial value share the variable.
  initial begin
    ran_q = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      ran_q      <= 1'b1;
      ops_open_q <= (pool_busy != '0);
    end
  end

  // Track parked writes, started fills, open write-backs and recent lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_en_q     <= '0;
      fill_open_q    <= 1'b0;
      fill_id_q      <= '0;
      write_parked_q <= '0;
      fill_started_q <= '0;
      wb_open_q      <= '0;
      read_age_q     <= '0;
      stash_age_q    <= '0;
    end else begin
      issue_en_q <= {issue_en_q[0], top_slc_issue_en};

      if (tp_mshr_t2_alloc_valid) begin
        write_parked_q[tp_mshr_t2_alloc_id] <= '0;
        fill_started_q[tp_mshr_t2_alloc_id] <= 1'b0;
      end
      if (tp_mshr_t2_park_valid && (t2_hdr.kind == OP_WRITE)) begin
        write_parked_q[tp_mshr_t2_park_id][t2_src] <= 1'b1;
      end
      if (mif_slc_r_valid) begin
        fill_started_q[mif_slc_r.id] <= 1'b1;
        fill_open_q                  <= !mif_slc_r.last;
        fill_id_q                    <= mif_slc_r.id;
      end

      if (mif_slc_b_valid) begin
        wb_open_q[mif_slc_b.id] <= 1'b0;
      end
      if (tp_wbb_alloc_valid) begin
        wb_open_q[wbb_tp_alloc_id] <= 1'b1;
      end

      if (t2_core_read) begin
        read_age_q <= AGE_W'(NEAR_CYCLES);
      end else if (read_age_q != '0) begin
        read_age_q <= read_age_q - 1'b1;
      end
      if (t2_stash_write) begin
        stash_age_q <= AGE_W'(NEAR_CYCLES);
      end else if (stash_age_q != '0) begin
        stash_age_q <= stash_age_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tp_wbb_alloc_valid) begin
      wb_la_q[wbb_tp_alloc_id] <= tp_wbb_alloc_la;
    end
    if (t2_core_read) begin
      read_la_q <= t2_hdr.la;
    end
    if (t2_stash_write) begin
      stash_la_q <= t2_hdr.la;
    end
  end

  always_comb begin
    for (int entry = 0; entry < NUM_WBB; entry++) begin
      t2_line_in_wbb[entry] = wb_open_q[entry] && (wb_la_q[entry] == t2_hdr.la);
    end
  end

  // Classify the lanes of an add at every lane width
  for (genvar w = 0; w < NUM_LANE_W; w++) begin : g_width
    localparam int LANE_W = 8 << w;
    localparam int LANES = WORD_W / LANE_W;
    localparam logic [LANE_W-1:0] UMAX_VALUE = '1;
    localparam logic [LANE_W-1:0] SMAX_VALUE = {1'b0, {(LANE_W - 1) {1'b1}}};
    localparam logic [LANE_W-1:0] SMIN_VALUE = {1'b1, {(LANE_W - 1) {1'b0}}};

    for (genvar l = 0; l < 8; l++) begin : g_lane
      if (l < LANES) begin : g_used
        logic [LANE_W-1:0] old_lane;
        logic [LANE_W-1:0] new_lane;
        logic              enabled;
        logic              addend_neg;
        logic              addend_zero;
        logic              at_limit;

        assign old_lane = alu_old_word[l*LANE_W+:LANE_W];
        assign new_lane = alu_new_word[l*LANE_W+:LANE_W];
        assign enabled = add_valid && (alu_mode.lane_w == lane_w_e'(w)) &&
            alu_byte_en[l*LANE_W/8];
        assign addend_neg = (da_cb_d2_kind == OP_SKETCH) ? sketch_arg.incr[16] :
            ((alu_mode.add_mode == ADD_SSAT) && alu_operand[l*LANE_W+LANE_W-1]);
        assign addend_zero = (da_cb_d2_kind == OP_SKETCH) ? (sketch_arg.incr == '0) :
            (alu_operand[l*LANE_W+:LANE_W] == '0);
        assign at_limit = ((alu_mode.add_mode == ADD_USAT) && (old_lane == UMAX_VALUE)) ||
            ((alu_mode.add_mode == ADD_SSAT) &&
             (((old_lane == SMAX_VALUE) && addend_neg) ||
              ((old_lane == SMIN_VALUE) && !addend_neg)));

        // A sticky lane keeps its limit against an addend that would move it
        assign lane_sticky[w][l] = enabled && !addend_zero && at_limit && (new_lane == old_lane);
        assign lane_counting[w][l] = enabled && (new_lane != old_lane);
      end else begin : g_unused
        assign lane_sticky[w][l]    = 1'b0;
        assign lane_counting[w][l]  = 1'b0;
      end
    end
  end

  // Tie the outcome constants above to what T2 does with each outcome
  a_outcome_park :
  assert property (@(posedge clk) disable iff (!rst_n)
    t2_park_only |-> tp_mshr_t2_park_valid && !tp_mshr_t2_alloc_valid && !t2_replay)
  else $error("T2 outcome %0d decoded as a park without one", t2_outcome);

  a_outcome_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    t2_fire && (t2_outcome == OUT_ERROR) |-> (t2_mask == '0) && !t2_replay)
  else $error("T2 outcome %0d decoded as an empty-mask miss with a mask", t2_outcome);

  a_outcome_maint :
  assert property (@(posedge clk) disable iff (!rst_n)
    t2_fire && (t2_outcome == OUT_MAINT) |-> (t2_hdr.kind == OP_MAINT))
  else $error("T2 outcome %0d decoded as maintenance for another op", t2_outcome);

  a_outcome_replay_err :
  assert property (@(posedge clk) disable iff (!rst_n)
    t2_fire && (t2_outcome == OUT_REPLAY_ERR) |-> t2_replay)
  else $error("T2 outcome %0d decoded as a failed replay for a new op", t2_outcome);

  a_outcome_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    t2_alloc |-> !t2_replay && (t2_mask != '0) && (tp_mshr_t2_park_valid == tp_mshr_t2_alloc_valid))
  else $error("T2 outcome %0d decoded as an allocation without one", t2_outcome);

  a_outcome_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    t2_fire && (t2_outcome == OUT_HIT) |-> !tp_mshr_t2_park_valid && !tp_mshr_t2_alloc_valid)
  else $error("T2 outcome %0d decoded as a hit that parks", t2_outcome);

  // cover points

  // Misses, merging and replay
  c_read_merged :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_park_only && (t2_hdr.kind == OP_READ));

  c_two_writes_parked :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_park_only && (t2_hdr.kind == OP_WRITE) && write_parked_q[tp_mshr_t2_park_id][t2_src]);

  c_cancel_drops_younger :
  cover property (@(posedge clk) disable iff (!rst_n)
    tp_pool_t2_cancel && ((t1_valid && t1_kill) || (pool_tp_t0_valid && t0_kill)));

  c_wbb_free_at_cancel :
  cover property (@(posedge clk) disable iff (!rst_n)
    tp_pool_t2_cancel && tp_pool_t2_wait_wbb && wbb_tp_freed);

  c_t2_after_last_replay :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_fire && !t2_replay && ((t2_line_match & ~mshr_tp_valid) != '0));

  c_fill_err_parked :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_fire && (t2_outcome == OUT_REPLAY_ERR));

  c_fill_held_by_wb :
  cover property (@(posedge clk) disable iff (!rst_n) mshr_ar_valid && wbb_mshr_lookup_hit);

  c_fill_beats_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n)
    mif_slc_r_valid && fill_open_q && (mif_slc_r.id != fill_id_q));

  c_mshr_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) mshr_tp_valid == '1);

  c_pool_full :
  cover property (@(posedge clk) disable iff (!rst_n) pool_busy == '1);

  c_full_write_miss :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_alloc && (t2_hdr.kind == OP_WRITE) && t2_hdr.full);

  // Write-backs
  c_wb_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
    mif_slc_b_valid && ((mif_slc_b.resp == RESP_SLVERR) || (mif_slc_b.resp == RESP_DECERR)));

  c_wb_same_line_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
    tp_wbb_alloc_valid && (wbb_same_line != '0));

  c_wbb_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) wbb_busy == '1);

  // Partitions
  c_two_way_one_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_alloc && ($countones(t2_mask) == 2) && ($countones(t2_mask & t2_pend_ways) == 1));

  c_hit_outside_mask :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_fire && (t2_outcome == OUT_HIT) && !t2_replay && !t2_mask[t2_hit_way] &&
      (t2_hit_owner == t2_hdr.part));

  c_empty_mask_miss :
  cover property (@(posedge clk) disable iff (!rst_n) t2_fire && (t2_outcome == OUT_ERROR));

  c_maint_removed_way :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_fire && (t2_outcome == OUT_MAINT) && t2_maint_arg.by_way && !t2_mask[t2_maint_way]);

  // Reset and start
  c_reset_ops_open :
  cover property (@(posedge clk) !rst_n && ran_q && ops_open_q);

  // Grants are registered, so a flit offered in the first cycle of issue is
  // taken in the second at the earliest
  c_first_cycle_transfer :
  cover property (@(posedge clk) disable iff (!rst_n)
    top_slc_issue_en && (issue_en_q == 2'b01) && ((xbar_slc_req_valid & slc_xbar_req_ready) != '0));

  // Atomic ops at every lane width and add mode
  c_amo_add_lane8_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_ADD) &&
      (alu_mode.lane_w == LANE_8) && (alu_mode.add_mode == ADD_WRAP));

  c_amo_add_lane8_usat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_ADD) &&
      (alu_mode.lane_w == LANE_8) && (alu_mode.add_mode == ADD_USAT));

  c_amo_add_lane8_ssat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_ADD) &&
      (alu_mode.lane_w == LANE_8) && (alu_mode.add_mode == ADD_SSAT));

  c_amo_add_lane16_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_ADD) &&
      (alu_mode.lane_w == LANE_16) && (alu_mode.add_mode == ADD_WRAP));

  c_amo_add_lane16_usat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_ADD) &&
      (alu_mode.lane_w == LANE_16) && (alu_mode.add_mode == ADD_USAT));

  c_amo_add_lane16_ssat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_ADD) &&
      (alu_mode.lane_w == LANE_16) && (alu_mode.add_mode == ADD_SSAT));

  c_amo_add_lane32_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_ADD) &&
      (alu_mode.lane_w == LANE_32) && (alu_mode.add_mode == ADD_WRAP));

  c_amo_add_lane32_usat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_ADD) &&
      (alu_mode.lane_w == LANE_32) && (alu_mode.add_mode == ADD_USAT));

  c_amo_add_lane32_ssat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_ADD) &&
      (alu_mode.lane_w == LANE_32) && (alu_mode.add_mode == ADD_SSAT));

  c_amo_smax_lane8_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_SMAX) &&
      (alu_mode.lane_w == LANE_8) && (alu_mode.add_mode == ADD_WRAP));

  c_amo_smax_lane8_usat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_SMAX) &&
      (alu_mode.lane_w == LANE_8) && (alu_mode.add_mode == ADD_USAT));

  c_amo_smax_lane8_ssat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_SMAX) &&
      (alu_mode.lane_w == LANE_8) && (alu_mode.add_mode == ADD_SSAT));

  c_amo_smax_lane16_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_SMAX) &&
      (alu_mode.lane_w == LANE_16) && (alu_mode.add_mode == ADD_WRAP));

  c_amo_smax_lane16_usat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_SMAX) &&
      (alu_mode.lane_w == LANE_16) && (alu_mode.add_mode == ADD_USAT));

  c_amo_smax_lane16_ssat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_SMAX) &&
      (alu_mode.lane_w == LANE_16) && (alu_mode.add_mode == ADD_SSAT));

  c_amo_smax_lane32_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_SMAX) &&
      (alu_mode.lane_w == LANE_32) && (alu_mode.add_mode == ADD_WRAP));

  c_amo_smax_lane32_usat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_SMAX) &&
      (alu_mode.lane_w == LANE_32) && (alu_mode.add_mode == ADD_USAT));

  c_amo_smax_lane32_ssat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_SMAX) &&
      (alu_mode.lane_w == LANE_32) && (alu_mode.add_mode == ADD_SSAT));

  c_amo_umax_lane8_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_UMAX) &&
      (alu_mode.lane_w == LANE_8) && (alu_mode.add_mode == ADD_WRAP));

  c_amo_umax_lane8_usat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_UMAX) &&
      (alu_mode.lane_w == LANE_8) && (alu_mode.add_mode == ADD_USAT));

  c_amo_umax_lane8_ssat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_UMAX) &&
      (alu_mode.lane_w == LANE_8) && (alu_mode.add_mode == ADD_SSAT));

  c_amo_umax_lane16_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_UMAX) &&
      (alu_mode.lane_w == LANE_16) && (alu_mode.add_mode == ADD_WRAP));

  c_amo_umax_lane16_usat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_UMAX) &&
      (alu_mode.lane_w == LANE_16) && (alu_mode.add_mode == ADD_USAT));

  c_amo_umax_lane16_ssat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_UMAX) &&
      (alu_mode.lane_w == LANE_16) && (alu_mode.add_mode == ADD_SSAT));

  c_amo_umax_lane32_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_UMAX) &&
      (alu_mode.lane_w == LANE_32) && (alu_mode.add_mode == ADD_WRAP));

  c_amo_umax_lane32_usat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_UMAX) &&
      (alu_mode.lane_w == LANE_32) && (alu_mode.add_mode == ADD_USAT));

  c_amo_umax_lane32_ssat :
  cover property (@(posedge clk) disable iff (!rst_n)
    amo_valid && (amo_arg.op == AMO_UMAX) &&
      (alu_mode.lane_w == LANE_32) && (alu_mode.add_mode == ADD_SSAT));

  // Saturation
  c_sticky_usat :
  cover property (@(posedge clk) disable iff (!rst_n)
    (lane_sticky != '0) && (alu_mode.add_mode == ADD_USAT));

  c_sticky_ssat :
  cover property (@(posedge clk) disable iff (!rst_n)
    (lane_sticky != '0) && (alu_mode.add_mode == ADD_SSAT));

  c_sat16_beside_counting :
  cover property (@(posedge clk) disable iff (!rst_n)
    (lane_sticky[1] != '0) && (lane_counting[1] != '0));

  // Coalescing buffer
  c_cb_full :
  cover property (@(posedge clk) disable iff (!rst_n) cb_valid == '1);

  c_cb_displace :
  cover property (@(posedge clk) disable iff (!rst_n) tp_cb_t2_take_valid && (cb_valid == '1));

  // Updates that wait on a fill
  c_atomic_parked :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_park_only && (t2_hdr.kind == OP_ATOMIC));

  c_sketch_parked :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_park_only && (t2_hdr.kind == OP_SKETCH));

  c_atomic_fill_err :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_fire && (t2_outcome == OUT_REPLAY_ERR) && (t2_hdr.kind == OP_ATOMIC));

  c_update_during_evict :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_alloc && t2_update && (t2_line_in_wbb != '0));

  c_update_during_refill :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_park_only && t2_update && fill_started_q[tp_mshr_t2_park_id]);

  // Maintenance on a dirty line held in the buffer
  c_maint_dirty_buffered :
  cover property (@(posedge clk) disable iff (!rst_n)
    t2_fire && (t2_outcome == OUT_MAINT) && t2_maint_buffered && (t2_maint_state == TAG_DIRTY));

  // A core read and a stash write of one line within a few cycles
  c_stash_meets_read :
  cover property (@(posedge clk) disable iff (!rst_n)
    (t2_stash_write && (read_age_q != '0) && (read_la_q == t2_hdr.la)) ||
    (t2_core_read && (stash_age_q != '0) && (stash_la_q == t2_hdr.la)));

endmodule

bind frb_slice frb_slice_chk #(
    .SETS(SETS)
) u_frb_slice_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .xbar_slc_req_valid    (xbar_slc_req_valid),
    .slc_xbar_req_ready    (slc_xbar_req_ready),
    .top_slc_issue_en      (top_slc_issue_en),
    .pool_busy             (u_op_pool.busy_q),
    .pool_tp_t0_valid      (pool_tp_t0_valid),
    .tp_pool_t2_cancel     (tp_pool_t2_cancel),
    .tp_pool_t2_wait_wbb   (tp_pool_t2_wait_wbb),
    .wbb_tp_freed          (wbb_tp_freed),
    .t0_kill               (u_tag_pipe.t0_kill),
    .t1_valid              (u_tag_pipe.t1_valid_q),
    .t1_kill               (u_tag_pipe.t1_kill),
    .t2_fire               (u_tag_pipe.t2_fire),
    .t2_outcome            (u_tag_pipe.outcome),
    .t2_hdr                (u_tag_pipe.t2_op_q.hdr),
    .t2_src                (u_tag_pipe.t2_op_q.src),
    .t2_replay             (u_tag_pipe.t2_op_q.replay),
    .t2_mask               (u_tag_pipe.t2_mask),
    .t2_pend_ways          (u_tag_pipe.pend_ways),
    .t2_line_match         (u_tag_pipe.t2_line_match_q),
    .t2_hit_way            (u_tag_pipe.hit_way),
    .t2_set                (u_tag_pipe.t2_set_q),
    .t2_maint_way          (u_tag_pipe.maint_way),
    .t2_maint_buffered     (u_tag_pipe.maint_buffered),
    .t2_maint_state        (u_tag_pipe.maint_entry.state),
    .tp_mshr_t2_alloc_valid(tp_mshr_t2_alloc_valid),
    .tp_mshr_t2_alloc_id   (tp_mshr_t2_alloc_id),
    .tp_mshr_t2_park_valid (tp_mshr_t2_park_valid),
    .tp_mshr_t2_park_id    (tp_mshr_t2_park_id),
    .mshr_tp_valid         (mshr_tp_valid),
    .mshr_ar_valid         (u_mshr.ar_valid_q),
    .wbb_mshr_lookup_hit   (wbb_mshr_lookup_hit),
    .mif_slc_r_valid       (mif_slc_r_valid),
    .mif_slc_r             (mif_slc_r),
    .tp_wbb_alloc_valid    (tp_wbb_alloc_valid),
    .tp_wbb_alloc_la       (tp_wbb_alloc_la),
    .wbb_tp_alloc_id       (wbb_tp_alloc_id),
    .wbb_same_line         (u_wbb.same_line),
    .wbb_busy              (slc_mnt_wbb_busy),
    .mif_slc_b_valid       (mif_slc_b_valid),
    .mif_slc_b             (mif_slc_b),
    .cb_valid              (cb_tp_valid),
    .tp_cb_t2_take_valid   (tp_cb_t2_take_valid),
    .da_cb_d2_alu_valid    (da_cb_d2_alu_valid),
    .da_cb_d2_kind         (da_cb_d2_kind),
    .da_cb_d2_arg          (da_cb_d2_arg),
    .alu_old_word          (u_atomic_unit.old_word),
    .alu_operand           (u_atomic_unit.operand_word),
    .alu_byte_en           (u_atomic_unit.byte_en),
    .alu_new_word          (u_atomic_unit.new_word)
);
