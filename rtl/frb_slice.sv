// Cache slice

module frb_slice
  import frb_pkg::*;
#(
    parameter int SLICE_ID = 0,
    parameter int SETS = SETS_FULL
) (
    input logic clk,
    input logic rst_n,

    // Line ops, one channel per source
    input  logic      [NUM_SRC-1:0] xbar_slc_req_valid,
    output logic      [NUM_SRC-1:0] slc_xbar_req_ready,
    input  req_flit_t [NUM_SRC-1:0] xbar_slc_req_flit,
    input  logic      [NUM_SRC-1:0] xbar_slc_req_hint,

    // Responses
    output logic slc_xbar_rsp_valid,
    input  logic xbar_slc_rsp_ready,
    output rsp_t slc_xbar_rsp,

    // Fills
    output logic       slc_mif_ar_valid,
    input  logic       mif_slc_ar_ready,
    output fill_req_t  slc_mif_ar,
    input  logic       mif_slc_r_valid,
    input  fill_beat_t mif_slc_r,

    // Write-backs
    output logic     slc_mif_aw_valid,
    input  logic     mif_slc_aw_ready,
    output wb_req_t  slc_mif_aw,
    output logic     slc_mif_w_valid,
    input  logic     mif_slc_w_ready,
    output wb_beat_t slc_mif_w,
    input  logic     mif_slc_b_valid,
    input  wb_rsp_t  mif_slc_b,

    // Configuration
    input logic [NUM_PARTS-1:0][NUM_WAYS-1:0] regs_slc_way_mask,

    // Reset walk: this slice done, and every slice done
    output logic slc_top_init_done,
    input  logic top_slc_issue_en,

    // Write-back entries in use, for maintenance completion
    output logic [NUM_WBB-1:0] slc_mnt_wbb_busy,

    output slice_evt_t slc_regs_evt
);

  // Op pool and tag pipeline
  logic                                  pool_tp_t0_valid;
  logic                                  tp_pool_t0_ready;
  logic     [     POOL_W-1:0]            pool_tp_t0_idx;
  src_e                                  pool_tp_t0_src;
  op_hdr_t                               pool_tp_t0_hdr;
  logic                                  pool_tp_t0_replay;
  logic     [     MSHR_W-1:0]            pool_tp_t0_mshr;
  logic                                  pool_tp_t0_fill_err;
  logic                                  tp_pool_t2_valid;
  logic     [     POOL_W-1:0]            tp_pool_t2_idx;
  src_e                                  tp_pool_t2_src;
  logic                                  tp_pool_t2_replay;
  logic                                  tp_pool_t2_cancel;
  logic                                  tp_pool_t2_wait_wbb;

  // Replays and wake-ups
  logic                                  mshr_pool_replay_valid;
  logic                                  pool_mshr_replay_ready;
  logic     [     POOL_W-1:0]            mshr_pool_replay_idx;
  logic     [     MSHR_W-1:0]            mshr_pool_replay_mshr;
  logic                                  mshr_pool_replay_fill_err;
  logic                                  mshr_pool_freed;
  logic                                  wbb_tp_freed;

  // Data array
  logic                                  tp_da_op_valid;
  logic                                  da_tp_op_ready;
  dop_t                                  tp_da_op;
  logic                                  da_pool_wd_rd_en;
  logic     [     POOL_W-1:0]            da_pool_wd_rd_idx;
  logic     [     LINE_W-1:0]            pool_da_wd_data;
  logic     [LINE_STRB_W-1:0]            pool_da_wd_strb;
  logic                                  da_pool_done_valid;
  logic     [     POOL_W-1:0]            da_pool_done_idx;
  logic                                  mshr_da_fill_valid;
  fill_wr_t                              mshr_da_fill;
  logic                                  da_mshr_victim_valid;
  logic     [     MSHR_W-1:0]            da_mshr_victim_id;

  // Write-back buffer
  logic                                  tp_wbb_alloc_valid;
  logic     [       LA_W-1:0]            tp_wbb_alloc_la;
  logic                                  wbb_tp_has_free;
  logic     [      WBB_W-1:0]            wbb_tp_alloc_id;
  logic                                  da_wbb_line_valid;
  logic                                  wbb_da_line_ready;
  logic     [      WBB_W-1:0]            da_wbb_line_id;
  logic     [     LINE_W-1:0]            da_wbb_line_data;
  logic     [       LA_W-1:0]            mshr_wbb_lookup_la;
  logic                                  wbb_mshr_lookup_hit;

  // Tag pipeline and MSHRs
  logic     [       LA_W-1:0]            tp_mshr_t1_la;
  logic     [  NUM_MSHRS-1:0]            mshr_tp_t1_line_match;
  logic     [  NUM_MSHRS-1:0]            mshr_tp_t1_set_match;
  logic     [  NUM_MSHRS-1:0]            mshr_tp_valid;
  logic     [  NUM_MSHRS-1:0][WAY_W-1:0] mshr_tp_way;
  logic     [  NUM_MSHRS-1:0]            mshr_tp_last;
  logic                                  mshr_tp_free_valid;
  logic     [     MSHR_W-1:0]            mshr_tp_free_id;
  logic                                  tp_mshr_t2_alloc_valid;
  logic     [     MSHR_W-1:0]            tp_mshr_t2_alloc_id;
  logic     [       LA_W-1:0]            tp_mshr_t2_alloc_la;
  logic     [      WAY_W-1:0]            tp_mshr_t2_alloc_way;
  logic                                  tp_mshr_t2_park_valid;
  logic     [     MSHR_W-1:0]            tp_mshr_t2_park_id;
  logic     [     POOL_W-1:0]            tp_mshr_t2_park_idx;
  logic                                  tp_mshr_t2_retire_valid;
  logic     [     MSHR_W-1:0]            tp_mshr_t2_retire_id;
  logic                                  tp_mshr_t2_retire_stash;
  logic     [  NUM_MSHRS-1:0]            mshr_tp_failed;

  // Coalescing buffer and tag pipeline
  logic     [  SET_W_MAX-1:0]            tp_cb_t1_set;
  logic     [ CB_ENTRIES-1:0]            cb_tp_t1_set_match;
  logic     [ CB_ENTRIES-1:0]            cb_tp_valid;
  logic     [ CB_ENTRIES-1:0][WAY_W-1:0] cb_tp_way;
  logic     [ CB_ENTRIES-1:0][SET_W_MAX-1:0] cb_tp_set;
  logic     [       CB_W-1:0]            cb_tp_take_idx;
  logic                                  tp_cb_t2_touch_valid;
  logic     [       CB_W-1:0]            tp_cb_t2_touch_idx;
  logic                                  tp_cb_t2_take_valid;
  logic     [  SET_W_MAX-1:0]            tp_cb_t2_set;
  logic     [      WAY_W-1:0]            tp_cb_t2_way;
  logic                                  tp_cb_t2_free_valid;
  logic     [       CB_W-1:0]            tp_cb_t2_free_idx;

  // Coalescing buffer and data stage
  logic     [       CB_W-1:0]            da_cb_d2_idx;
  logic     [     LINE_W-1:0]            cb_da_d2_line;
  logic                                  cb_da_d2_dirty;
  logic     [  SET_W_MAX-1:0]            cb_da_d2_set;
  logic     [      WAY_W-1:0]            cb_da_d2_way;
  logic                                  da_cb_d2_write;
  logic                                  da_cb_d2_take;
  logic                                  da_cb_d2_clean;
  logic     [  SET_W_MAX-1:0]            da_cb_d2_set;
  logic     [      WAY_W-1:0]            da_cb_d2_way;
  logic     [     LINE_W-1:0]            da_cb_d2_line;
  logic                                  da_cb_d2_alu_valid;
  op_kind_e                              da_cb_d2_kind;
  logic     [      ARG_W-1:0]            da_cb_d2_arg;
  logic     [     LINE_W-1:0]            da_cb_d2_base;
  logic     [     DATA_W-1:0]            da_cb_d2_operand;
  logic     [     LINE_W-1:0]            cb_da_d2_result;
  logic                                  da_cb_d1_read;
  logic     [  SET_W_MAX-1:0]            da_cb_d1_set;
  logic     [      WAY_W-1:0]            da_cb_d1_way;

  // Events
  logic                                  tp_slc_evt_hit;
  logic                                  tp_slc_evt_miss;
  logic                                  tp_slc_evt_drop;
  logic                                  mshr_slc_evt_fill_err;
  logic                                  wbb_evt_wb;
  logic                                  wbb_evt_wb_err;
  logic                                  tp_slc_init_done;

  frb_op_pool u_op_pool (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .xbar_slc_req_valid       (xbar_slc_req_valid),
      .slc_xbar_req_ready       (slc_xbar_req_ready),
      .xbar_slc_req_flit        (xbar_slc_req_flit),
      .xbar_slc_req_hint        (xbar_slc_req_hint),
      .top_slc_issue_en         (top_slc_issue_en),
      .pool_tp_t0_valid         (pool_tp_t0_valid),
      .tp_pool_t0_ready         (tp_pool_t0_ready),
      .pool_tp_t0_idx           (pool_tp_t0_idx),
      .pool_tp_t0_src           (pool_tp_t0_src),
      .pool_tp_t0_hdr           (pool_tp_t0_hdr),
      .pool_tp_t0_replay        (pool_tp_t0_replay),
      .pool_tp_t0_mshr          (pool_tp_t0_mshr),
      .pool_tp_t0_fill_err      (pool_tp_t0_fill_err),
      .tp_pool_t2_valid         (tp_pool_t2_valid),
      .tp_pool_t2_idx           (tp_pool_t2_idx),
      .tp_pool_t2_src           (tp_pool_t2_src),
      .tp_pool_t2_replay        (tp_pool_t2_replay),
      .tp_pool_t2_cancel        (tp_pool_t2_cancel),
      .tp_pool_t2_wait_wbb      (tp_pool_t2_wait_wbb),
      .mshr_pool_freed          (mshr_pool_freed),
      .wbb_tp_freed             (wbb_tp_freed),
      .mshr_pool_replay_valid   (mshr_pool_replay_valid),
      .pool_mshr_replay_ready   (pool_mshr_replay_ready),
      .mshr_pool_replay_idx     (mshr_pool_replay_idx),
      .mshr_pool_replay_mshr    (mshr_pool_replay_mshr),
      .mshr_pool_replay_fill_err(mshr_pool_replay_fill_err),
      .da_pool_wd_rd_en         (da_pool_wd_rd_en),
      .da_pool_wd_rd_idx        (da_pool_wd_rd_idx),
      .pool_da_wd_data          (pool_da_wd_data),
      .pool_da_wd_strb          (pool_da_wd_strb),
      .da_pool_done_valid       (da_pool_done_valid),
      .da_pool_done_idx         (da_pool_done_idx)
  );

  frb_tag_pipe #(
      .SLICE_ID(SLICE_ID),
      .SETS    (SETS)
  ) u_tag_pipe (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tp_slc_init_done       (tp_slc_init_done),
      .pool_tp_t0_valid       (pool_tp_t0_valid),
      .tp_pool_t0_ready       (tp_pool_t0_ready),
      .pool_tp_t0_idx         (pool_tp_t0_idx),
      .pool_tp_t0_src         (pool_tp_t0_src),
      .pool_tp_t0_hdr         (pool_tp_t0_hdr),
      .pool_tp_t0_replay      (pool_tp_t0_replay),
      .pool_tp_t0_mshr        (pool_tp_t0_mshr),
      .pool_tp_t0_fill_err    (pool_tp_t0_fill_err),
      .tp_pool_t2_valid       (tp_pool_t2_valid),
      .tp_pool_t2_idx         (tp_pool_t2_idx),
      .tp_pool_t2_src         (tp_pool_t2_src),
      .tp_pool_t2_replay      (tp_pool_t2_replay),
      .tp_pool_t2_cancel      (tp_pool_t2_cancel),
      .tp_pool_t2_wait_wbb    (tp_pool_t2_wait_wbb),
      .tp_da_op_valid         (tp_da_op_valid),
      .da_tp_op_ready         (da_tp_op_ready),
      .tp_da_op               (tp_da_op),
      .tp_wbb_alloc_valid     (tp_wbb_alloc_valid),
      .tp_wbb_alloc_la        (tp_wbb_alloc_la),
      .wbb_tp_has_free        (wbb_tp_has_free),
      .wbb_tp_alloc_id        (wbb_tp_alloc_id),
      .tp_mshr_t1_la          (tp_mshr_t1_la),
      .mshr_tp_t1_line_match  (mshr_tp_t1_line_match),
      .mshr_tp_t1_set_match   (mshr_tp_t1_set_match),
      .mshr_tp_valid          (mshr_tp_valid),
      .mshr_tp_way            (mshr_tp_way),
      .mshr_tp_last           (mshr_tp_last),
      .mshr_tp_free_valid     (mshr_tp_free_valid),
      .mshr_tp_free_id        (mshr_tp_free_id),
      .tp_mshr_t2_alloc_valid (tp_mshr_t2_alloc_valid),
      .tp_mshr_t2_alloc_id    (tp_mshr_t2_alloc_id),
      .tp_mshr_t2_alloc_la    (tp_mshr_t2_alloc_la),
      .tp_mshr_t2_alloc_way   (tp_mshr_t2_alloc_way),
      .tp_mshr_t2_park_valid  (tp_mshr_t2_park_valid),
      .tp_mshr_t2_park_id     (tp_mshr_t2_park_id),
      .tp_mshr_t2_park_idx    (tp_mshr_t2_park_idx),
      .tp_mshr_t2_retire_valid(tp_mshr_t2_retire_valid),
      .tp_mshr_t2_retire_id   (tp_mshr_t2_retire_id),
      .tp_mshr_t2_retire_stash(tp_mshr_t2_retire_stash),
      .mshr_tp_failed         (mshr_tp_failed),
      .tp_cb_t1_set           (tp_cb_t1_set),
      .cb_tp_t1_set_match     (cb_tp_t1_set_match),
      .cb_tp_valid            (cb_tp_valid),
      .cb_tp_way              (cb_tp_way),
      .cb_tp_set              (cb_tp_set),
      .cb_tp_take_idx         (cb_tp_take_idx),
      .tp_cb_t2_touch_valid   (tp_cb_t2_touch_valid),
      .tp_cb_t2_touch_idx     (tp_cb_t2_touch_idx),
      .tp_cb_t2_take_valid    (tp_cb_t2_take_valid),
      .tp_cb_t2_set           (tp_cb_t2_set),
      .tp_cb_t2_way           (tp_cb_t2_way),
      .tp_cb_t2_free_valid    (tp_cb_t2_free_valid),
      .tp_cb_t2_free_idx      (tp_cb_t2_free_idx),
      .regs_slc_way_mask      (regs_slc_way_mask),
      .tp_slc_evt_hit         (tp_slc_evt_hit),
      .tp_slc_evt_miss        (tp_slc_evt_miss),
      .tp_slc_evt_drop        (tp_slc_evt_drop)
  );

  frb_atomic_unit u_atomic_unit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tp_cb_t1_set        (tp_cb_t1_set),
      .cb_tp_t1_set_match  (cb_tp_t1_set_match),
      .cb_tp_valid         (cb_tp_valid),
      .cb_tp_way           (cb_tp_way),
      .cb_tp_set           (cb_tp_set),
      .cb_tp_take_idx      (cb_tp_take_idx),
      .tp_cb_t2_touch_valid(tp_cb_t2_touch_valid),
      .tp_cb_t2_touch_idx  (tp_cb_t2_touch_idx),
      .tp_cb_t2_take_valid (tp_cb_t2_take_valid),
      .tp_cb_t2_set        (tp_cb_t2_set),
      .tp_cb_t2_way        (tp_cb_t2_way),
      .tp_cb_t2_free_valid (tp_cb_t2_free_valid),
      .tp_cb_t2_free_idx   (tp_cb_t2_free_idx),
      .da_cb_d2_idx        (da_cb_d2_idx),
      .cb_da_d2_line       (cb_da_d2_line),
      .cb_da_d2_dirty      (cb_da_d2_dirty),
      .cb_da_d2_set        (cb_da_d2_set),
      .cb_da_d2_way        (cb_da_d2_way),
      .da_cb_d2_write      (da_cb_d2_write),
      .da_cb_d2_take       (da_cb_d2_take),
      .da_cb_d2_clean      (da_cb_d2_clean),
      .da_cb_d2_set        (da_cb_d2_set),
      .da_cb_d2_way        (da_cb_d2_way),
      .da_cb_d2_line       (da_cb_d2_line),
      .da_cb_d2_alu_valid  (da_cb_d2_alu_valid),
      .da_cb_d2_kind       (da_cb_d2_kind),
      .da_cb_d2_arg        (da_cb_d2_arg),
      .da_cb_d2_base       (da_cb_d2_base),
      .da_cb_d2_operand    (da_cb_d2_operand),
      .cb_da_d2_result     (cb_da_d2_result),
      .da_cb_d1_read       (da_cb_d1_read),
      .da_cb_d1_set        (da_cb_d1_set),
      .da_cb_d1_way        (da_cb_d1_way)
  );

  frb_mshr #(
      .SETS(SETS)
  ) u_mshr (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tp_mshr_t1_la            (tp_mshr_t1_la),
      .mshr_tp_t1_line_match    (mshr_tp_t1_line_match),
      .mshr_tp_t1_set_match     (mshr_tp_t1_set_match),
      .mshr_tp_valid            (mshr_tp_valid),
      .mshr_tp_way              (mshr_tp_way),
      .mshr_tp_last             (mshr_tp_last),
      .mshr_tp_free_valid       (mshr_tp_free_valid),
      .mshr_tp_free_id          (mshr_tp_free_id),
      .tp_mshr_t2_alloc_valid   (tp_mshr_t2_alloc_valid),
      .tp_mshr_t2_alloc_id      (tp_mshr_t2_alloc_id),
      .tp_mshr_t2_alloc_la      (tp_mshr_t2_alloc_la),
      .tp_mshr_t2_alloc_way     (tp_mshr_t2_alloc_way),
      .tp_mshr_t2_park_valid    (tp_mshr_t2_park_valid),
      .tp_mshr_t2_park_id       (tp_mshr_t2_park_id),
      .tp_mshr_t2_park_idx      (tp_mshr_t2_park_idx),
      .tp_mshr_t2_retire_valid  (tp_mshr_t2_retire_valid),
      .tp_mshr_t2_retire_id     (tp_mshr_t2_retire_id),
      .tp_mshr_t2_retire_stash  (tp_mshr_t2_retire_stash),
      .mshr_tp_failed           (mshr_tp_failed),
      .mshr_pool_replay_valid   (mshr_pool_replay_valid),
      .pool_mshr_replay_ready   (pool_mshr_replay_ready),
      .mshr_pool_replay_idx     (mshr_pool_replay_idx),
      .mshr_pool_replay_mshr    (mshr_pool_replay_mshr),
      .mshr_pool_replay_fill_err(mshr_pool_replay_fill_err),
      .mshr_pool_freed          (mshr_pool_freed),
      .da_mshr_victim_valid     (da_mshr_victim_valid),
      .da_mshr_victim_id        (da_mshr_victim_id),
      .mshr_wbb_lookup_la       (mshr_wbb_lookup_la),
      .wbb_mshr_lookup_hit      (wbb_mshr_lookup_hit),
      .mshr_mif_ar_valid        (slc_mif_ar_valid),
      .mif_mshr_ar_ready        (mif_slc_ar_ready),
      .mshr_mif_ar              (slc_mif_ar),
      .mif_mshr_r_valid         (mif_slc_r_valid),
      .mif_mshr_r               (mif_slc_r),
      .mshr_da_fill_valid       (mshr_da_fill_valid),
      .mshr_da_fill             (mshr_da_fill),
      .mshr_slc_evt_fill_err    (mshr_slc_evt_fill_err)
  );

  frb_data_array #(
      .SETS(SETS)
  ) u_data_array (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tp_da_op_valid      (tp_da_op_valid),
      .da_tp_op_ready      (da_tp_op_ready),
      .tp_da_op            (tp_da_op),
      .mshr_da_fill_valid  (mshr_da_fill_valid),
      .mshr_da_fill        (mshr_da_fill),
      .da_pool_wd_rd_en    (da_pool_wd_rd_en),
      .da_pool_wd_rd_idx   (da_pool_wd_rd_idx),
      .pool_da_wd_data     (pool_da_wd_data),
      .pool_da_wd_strb     (pool_da_wd_strb),
      .da_wbb_line_valid   (da_wbb_line_valid),
      .wbb_da_line_ready   (wbb_da_line_ready),
      .da_wbb_line_id      (da_wbb_line_id),
      .da_wbb_line_data    (da_wbb_line_data),
      .da_mshr_victim_valid(da_mshr_victim_valid),
      .da_mshr_victim_id   (da_mshr_victim_id),
      .da_pool_done_valid  (da_pool_done_valid),
      .da_pool_done_idx    (da_pool_done_idx),
      .da_slc_rsp_valid    (slc_xbar_rsp_valid),
      .slc_da_rsp_ready    (xbar_slc_rsp_ready),
      .da_slc_rsp          (slc_xbar_rsp),
      .da_cb_d2_idx        (da_cb_d2_idx),
      .cb_da_d2_line       (cb_da_d2_line),
      .cb_da_d2_dirty      (cb_da_d2_dirty),
      .cb_da_d2_set        (cb_da_d2_set),
      .cb_da_d2_way        (cb_da_d2_way),
      .da_cb_d2_write      (da_cb_d2_write),
      .da_cb_d2_take       (da_cb_d2_take),
      .da_cb_d2_clean      (da_cb_d2_clean),
      .da_cb_d2_set        (da_cb_d2_set),
      .da_cb_d2_way        (da_cb_d2_way),
      .da_cb_d2_line       (da_cb_d2_line),
      .da_cb_d2_alu_valid  (da_cb_d2_alu_valid),
      .da_cb_d2_kind       (da_cb_d2_kind),
      .da_cb_d2_arg        (da_cb_d2_arg),
      .da_cb_d2_base       (da_cb_d2_base),
      .da_cb_d2_operand    (da_cb_d2_operand),
      .cb_da_d2_result     (cb_da_d2_result),
      .da_cb_d1_read       (da_cb_d1_read),
      .da_cb_d1_set        (da_cb_d1_set),
      .da_cb_d1_way        (da_cb_d1_way)
  );

  frb_wbb u_wbb (
      .clk                (clk),
      .rst_n              (rst_n),
      .tp_wbb_alloc_valid (tp_wbb_alloc_valid),
      .tp_wbb_alloc_la    (tp_wbb_alloc_la),
      .wbb_tp_has_free    (wbb_tp_has_free),
      .wbb_tp_alloc_id    (wbb_tp_alloc_id),
      .wbb_tp_freed       (wbb_tp_freed),
      .da_wbb_line_valid  (da_wbb_line_valid),
      .wbb_da_line_ready  (wbb_da_line_ready),
      .da_wbb_line_id     (da_wbb_line_id),
      .da_wbb_line_data   (da_wbb_line_data),
      .mshr_wbb_lookup_la (mshr_wbb_lookup_la),
      .wbb_mshr_lookup_hit(wbb_mshr_lookup_hit),
      .wbb_mif_aw_valid   (slc_mif_aw_valid),
      .mif_wbb_aw_ready   (mif_slc_aw_ready),
      .wbb_mif_aw         (slc_mif_aw),
      .wbb_mif_w_valid    (slc_mif_w_valid),
      .mif_wbb_w_ready    (mif_slc_w_ready),
      .wbb_mif_w          (slc_mif_w),
      .mif_wbb_b_valid    (mif_slc_b_valid),
      .mif_wbb_b          (mif_slc_b),
      .wbb_busy           (slc_mnt_wbb_busy),
      .wbb_evt_wb         (wbb_evt_wb),
      .wbb_evt_wb_err     (wbb_evt_wb_err)
  );

  // Status and events
  assign slc_top_init_done = tp_slc_init_done;

  assign slc_regs_evt = '{
          hit: tp_slc_evt_hit,
          miss: tp_slc_evt_miss,
          wb: wbb_evt_wb,
          wb_err: wbb_evt_wb_err,
          fill_err: mshr_slc_evt_fill_err,
          drop: tp_slc_evt_drop
      };

endmodule
