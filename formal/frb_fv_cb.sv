// Coalescing buffer proof

module frb_fv_cb
  import frb_pkg::*;
#(
    parameter int SETS = 4,
    // Ways take 2**FV_WAY_W values; their upper bits are zero
    parameter int FV_WAY_W = 2,
    localparam int SET_W = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,

    // T1 op entering T2
    input logic             t1_valid,
    input logic [SET_W-1:0] t1_set_low,

    // T2 outcome, op and way; the way is the hit, maintenance or victim way
    input logic      [         2:0] t2_outcome,
    input op_kind_e                 t2_kind,
    input logic                     t2_full,
    input logic                     t2_load,
    input maint_op_e                t2_maint_op,
    input logic      [FV_WAY_W-1:0] t2_way_low,

    // Fill of a pending line written
    input logic                      fill_done,
    input logic [SET_W+FV_WAY_W-1:0] fill_done_line,

    // Data array neighbours
    input logic                       mshr_da_fill_valid,
    input fill_wr_t                   mshr_da_fill,
    input logic     [     LINE_W-1:0] pool_da_wd_data,
    input logic     [LINE_STRB_W-1:0] pool_da_wd_strb,
    input logic                       wbb_da_line_ready,
    input logic                       slc_da_rsp_ready
);

  // Atomic unit ports
  logic     [ SET_W_MAX-1:0]                tp_cb_t1_set;
  logic     [CB_ENTRIES-1:0]                cb_tp_t1_set_match;
  logic     [CB_ENTRIES-1:0]                cb_tp_valid;
  logic     [CB_ENTRIES-1:0][    WAY_W-1:0] cb_tp_way;
  logic     [CB_ENTRIES-1:0][SET_W_MAX-1:0] cb_tp_set;
  logic     [      CB_W-1:0]                cb_tp_take_idx;
  logic                                     tp_cb_t2_touch_valid;
  logic     [      CB_W-1:0]                tp_cb_t2_touch_idx;
  logic                                     tp_cb_t2_take_valid;
  logic     [ SET_W_MAX-1:0]                tp_cb_t2_set;
  logic     [     WAY_W-1:0]                tp_cb_t2_way;
  logic                                     tp_cb_t2_free_valid;
  logic     [      CB_W-1:0]                tp_cb_t2_free_idx;
  logic     [      CB_W-1:0]                da_cb_d2_idx;
  logic     [    LINE_W-1:0]                cb_da_d2_line;
  logic                                     cb_da_d2_dirty;
  logic     [ SET_W_MAX-1:0]                cb_da_d2_set;
  logic     [     WAY_W-1:0]                cb_da_d2_way;
  logic                                     da_cb_d2_write;
  logic                                     da_cb_d2_take;
  logic                                     da_cb_d2_clean;
  logic     [ SET_W_MAX-1:0]                da_cb_d2_set;
  logic     [     WAY_W-1:0]                da_cb_d2_way;
  logic     [    LINE_W-1:0]                da_cb_d2_line;
  logic                                     da_cb_d2_alu_valid;
  op_kind_e                                 da_cb_d2_kind;
  logic     [     ARG_W-1:0]                da_cb_d2_arg;
  logic     [    LINE_W-1:0]                da_cb_d2_base;
  logic     [    DATA_W-1:0]                da_cb_d2_operand;
  logic     [    LINE_W-1:0]                cb_da_d2_result;
  logic                                     da_cb_d1_read;
  logic     [ SET_W_MAX-1:0]                da_cb_d1_set;
  logic     [     WAY_W-1:0]                da_cb_d1_way;

  // Data array ports
  logic                                     tp_da_op_valid;
  logic                                     da_tp_op_ready;
  dop_t                                     tp_da_op;
  logic                                     da_pool_wd_rd_en;
  logic     [    POOL_W-1:0]                da_pool_wd_rd_idx;
  logic                                     da_wbb_line_valid;
  logic     [     WBB_W-1:0]                da_wbb_line_id;
  logic     [    LINE_W-1:0]                da_wbb_line_data;
  logic                                     da_mshr_victim_valid;
  logic     [    MSHR_W-1:0]                da_mshr_victim_id;
  logic                                     da_pool_done_valid;
  logic     [    POOL_W-1:0]                da_pool_done_idx;
  logic                                     da_slc_rsp_valid;
  rsp_t                                     da_slc_rsp;

  frb_atomic_unit u_cb (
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

  frb_data_array #(
      .SETS(SETS)
  ) u_da (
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
      .da_slc_rsp_valid    (da_slc_rsp_valid),
      .slc_da_rsp_ready    (slc_da_rsp_ready),
      .da_slc_rsp          (da_slc_rsp),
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

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  localparam int LINES = SETS << FV_WAY_W;
  localparam int LINE_IDX_W = SET_W + FV_WAY_W;

  typedef enum logic [2:0] {
    FV_NONE  = 3'd0,
    FV_ACK   = 3'd1,
    FV_ERROR = 3'd2,
    FV_HIT   = 3'd3,
    FV_MAINT = 3'd4,
    FV_ALLOC = 3'd5
  } fv_outcome_e;

  // Tag states, encoded as in the tag pipeline
  localparam logic [1:0] LINE_INVALID = 2'd0;
  localparam logic [1:0] LINE_CLEAN = 2'd1;
  localparam logic [1:0] LINE_DIRTY = 2'd2;

  // T2 stage and the op register to the data array, as in the tag pipeline
  logic                  stall;
  logic                  t2_fire;
  logic                  t2_valid_q;
  logic [ SET_W_MAX-1:0] t2_set_q;
  logic [CB_ENTRIES-1:0] t2_cb_set_match_q;
  logic                  t2_dop_valid;
  dop_t                  t2_dop;
  logic                  dop_valid_q;
  dop_t                  dop_q;
  logic [     WAY_W-1:0] t2_way;

  assign tp_cb_t1_set = SET_W_MAX'(t1_set_low);
  assign stall        = dop_valid_q && !da_tp_op_ready;
  assign t2_fire      = t2_valid_q && !stall;
  assign t2_way       = WAY_W'(t2_way_low);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid_q  <= 1'b0;
      dop_valid_q <= 1'b0;
    end else if (!stall) begin
      t2_valid_q  <= t1_valid;
      dop_valid_q <= t2_dop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      t2_set_q          <= tp_cb_t1_set;
      t2_cb_set_match_q <= cb_tp_t1_set_match;
    end
    if (t2_dop_valid) begin
      dop_q <= t2_dop;
    end
  end

  assign tp_da_op_valid = dop_valid_q;
  assign tp_da_op       = dop_q;

  // Tag state and pending fill of each line, as T2 keeps them
  logic [     LINES-1:0][1:0] state_q;
  logic [     LINES-1:0]      pending_q;
  logic [     LINES-1:0]      victim_out_q;
  logic [LINE_IDX_W-1:0]      t2_line;
  logic [LINE_IDX_W-1:0]      d2_line;
  logic [           1:0]      t2_state;
  logic [           1:0]      t2_new_state;
  logic                       t2_state_we;

  assign t2_line  = {t2_set_q[SET_W-1:0], t2_way_low};
  assign d2_line  = {u_da.op_d2_q.set[SET_W-1:0], u_da.op_d2_q.way[FV_WAY_W-1:0]};
  assign t2_state = state_q[t2_line];

  // Buffered ways of the T2 set, from the T1 match and the live entries
  logic [NUM_WAYS-1:0]           cb_ways;
  logic [NUM_WAYS-1:0][CB_W-1:0] cb_way_idx;
  logic                          buffered;

  always_comb begin
    cb_ways    = '0;
    cb_way_idx = '0;
    for (int e = 0; e < CB_ENTRIES; e++) begin
      if (t2_cb_set_match_q[e] && cb_tp_valid[e]) begin
        cb_ways[cb_tp_way[e]]    = 1'b1;
        cb_way_idx[cb_tp_way[e]] = CB_W'(e);
      end
    end
  end

  assign buffered = cb_ways[t2_way];

  // Build the op and the buffer change of each outcome as T2 does
  fv_outcome_e outcome;
  maint_arg_t  maint_arg;
  amo_arg_t    amo_arg;
  logic        is_maint;
  logic        is_update;
  logic        needs_fill;
  logic        rsp_data_kind;

  assign outcome       = fv_outcome_e'(t2_outcome);
  assign is_maint      = (t2_kind == OP_MAINT);
  assign is_update     = (t2_kind == OP_ATOMIC) || (t2_kind == OP_SKETCH);
  assign needs_fill    = (t2_kind == OP_READ) || is_update || ((t2_kind == OP_WRITE) && !t2_full);
  assign rsp_data_kind = (t2_kind == OP_READ) || ((t2_kind == OP_ATOMIC) && t2_load);

  always_comb begin
    maint_arg    = '0;
    maint_arg.op = t2_maint_op;
    amo_arg      = '0;
    amo_arg.load = t2_load;
  end

  always_comb begin
    t2_dop_valid         = 1'b0;
    t2_dop               = '0;
    t2_dop.kind          = t2_kind;
    t2_dop.set           = t2_set_q;
    t2_dop.way           = t2_way;
    t2_dop.cb_idx        = cb_way_idx[t2_way];
    t2_dop.arg           = is_maint ? ARG_W'(maint_arg) : ARG_W'(amo_arg);
    tp_cb_t2_take_valid  = 1'b0;
    tp_cb_t2_touch_valid = 1'b0;
    tp_cb_t2_free_valid  = 1'b0;
    t2_state_we          = 1'b0;
    t2_new_state         = t2_state;

    case (outcome)
      FV_ACK: begin
        t2_dop_valid   = 1'b1;
        t2_dop.rsp_ack = 1'b1;
      end

      FV_ERROR: begin
        t2_dop_valid    = 1'b1;
        t2_dop.rsp_data = rsp_data_kind;
        t2_dop.rsp_ack  = !rsp_data_kind;
        t2_dop.resp     = RESP_SLVERR;
      end

      FV_HIT: begin
        t2_dop_valid = 1'b1;
        case (t2_kind)
          OP_READ: begin
            t2_dop.rd_line  = 1'b1;
            t2_dop.rsp_data = 1'b1;
          end
          OP_WRITE, OP_STASH: begin
            t2_dop.rd_line = !t2_full;
            t2_dop.wr_line = 1'b1;
            t2_dop.use_wd  = 1'b1;
            t2_dop.rsp_ack = 1'b1;
          end
          default: begin
            t2_dop.amo      = 1'b1;
            t2_dop.rd_line  = 1'b1;
            t2_dop.wr_line  = 1'b1;
            t2_dop.rsp_data = rsp_data_kind;
            t2_dop.rsp_ack  = !rsp_data_kind;
          end
        endcase
        if (buffered) begin
          t2_dop.cb_hit        = 1'b1;
          t2_dop.rd_line       = 1'b0;
          tp_cb_t2_touch_valid = 1'b1;
        end else if (is_update) begin
          t2_dop.cb_idx       = cb_tp_take_idx;
          t2_dop.wr_line      = 1'b0;
          tp_cb_t2_take_valid = 1'b1;
        end
        if (t2_kind != OP_READ) begin
          t2_state_we  = 1'b1;
          t2_new_state = LINE_DIRTY;
        end
      end

      FV_MAINT: begin
        t2_dop_valid   = 1'b1;
        t2_dop.rsp_ack = 1'b1;
        t2_dop.cb_hit  = buffered;
        t2_state_we    = 1'b1;
        case (t2_maint_op)
          MNT_CLEAN, MNT_CLEAN_INVAL: begin
            if (t2_state == LINE_DIRTY) begin
              t2_dop.rd_line = !buffered;
              t2_dop.wr_line = buffered && (t2_maint_op == MNT_CLEAN);
              t2_dop.to_wbb  = 1'b1;
              t2_new_state   = LINE_CLEAN;
            end
            if (t2_maint_op == MNT_CLEAN_INVAL) begin
              t2_new_state        = LINE_INVALID;
              tp_cb_t2_free_valid = buffered;
            end
          end
          MNT_INVAL: begin
            t2_new_state        = LINE_INVALID;
            tp_cb_t2_free_valid = buffered;
          end
          default: begin
            t2_dop.wr_line = 1'b1;
            t2_dop.wr_zero = 1'b1;
            t2_new_state   = LINE_DIRTY;
          end
        endcase
      end

      FV_ALLOC: begin
        t2_dop_valid        = 1'b1;
        tp_cb_t2_free_valid = buffered;
        t2_state_we         = 1'b1;
        t2_new_state        = (t2_kind == OP_READ) ? LINE_CLEAN : LINE_DIRTY;
        if (t2_state == LINE_DIRTY) begin
          t2_dop.rd_line = !buffered;
          t2_dop.cb_hit  = buffered;
          t2_dop.to_wbb  = 1'b1;
        end
        if (needs_fill) begin
          t2_dop.victim_done = 1'b1;
        end else begin
          t2_dop.wr_line = 1'b1;
          t2_dop.use_wd  = !is_maint;
          t2_dop.wr_zero = is_maint;
          t2_dop.rsp_ack = 1'b1;
        end
      end

      default: begin
      end
    endcase
  end

  assign tp_cb_t2_touch_idx = cb_way_idx[t2_way];
  assign tp_cb_t2_free_idx  = cb_way_idx[t2_way];
  assign tp_cb_t2_set       = t2_set_q;
  assign tp_cb_t2_way       = t2_way;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= '0;
      pending_q    <= '0;
      victim_out_q <= '0;
    end else begin
      if (fill_done) begin
        pending_q[fill_done_line] <= 1'b0;
      end
      if (da_mshr_victim_valid) begin
        victim_out_q[d2_line] <= 1'b1;
      end
      if (t2_fire && t2_state_we) begin
        state_q[t2_line] <= t2_new_state;
      end
      if (t2_fire && t2_dop_valid && t2_dop.victim_done) begin
        pending_q[t2_line]    <= 1'b1;
        victim_out_q[t2_line] <= 1'b0;
      end
    end
  end

  // Environment
  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);

  // T2 has an outcome only when it fires. The ops that T2 cancels or parks
  // have none, and neither do replays, which are hits once the fill is in.
  always_comb assume (t2_fire || (outcome == FV_NONE));
  always_comb assume (t2_outcome <= 3'd5);

  // Kinds by outcome: an EPOCH or a maintenance op that finds nothing is
  // acknowledged, maintenance acts on a line in MAINT, and a miss allocates
  always_comb assume ((outcome != FV_MAINT) || is_maint);
  always_comb
    assume ((outcome != FV_HIT) || (!is_maint && (t2_kind != OP_EPOCH) && (t2_kind <= OP_EPOCH)));
  always_comb
    assume ((outcome != FV_ALLOC) || (t2_kind != OP_EPOCH) && (t2_kind <= OP_EPOCH)
      && (!is_maint || (t2_maint_op == MNT_ZERO)));
  always_comb
    assume ((outcome != FV_ERROR) || (!is_maint && (t2_kind != OP_EPOCH) && (t2_kind <= OP_EPOCH)));
  always_comb assume ((t2_kind == OP_WRITE) || !t2_full);
  always_comb assume ((t2_kind == OP_ATOMIC) || !t2_load);

  // A hit or a maintenance action finds a valid line, and no op but a replay
  // reaches a line whose fill is in flight; a victim is never pending
  always_comb
    assume (!((outcome == FV_HIT) || (outcome == FV_MAINT)) || (t2_state != LINE_INVALID));
  always_comb
    assume (!((outcome == FV_HIT) || (outcome == FV_MAINT) || (outcome == FV_ALLOC))
      || !pending_q[t2_line]);

  // A fill is written only after its victim is read out
  always_comb assume (!fill_done || (pending_q[fill_done_line] && victim_out_q[fill_done_line]));

  // Hazards, by the reference shared with the bound checker
  logic duplicate;
  logic stale_read;

  frb_cb_hazard_ref u_hazard_ref (
      .valid     (u_cb.valid_q),
      .set       (u_cb.set_q),
      .way       (u_cb.way_q),
      .data_dirty(u_cb.data_dirty_q),
      .data_set  (u_cb.data_set_q),
      .data_way  (u_cb.data_way_q),
      .read      (da_cb_d1_read),
      .read_set  (da_cb_d1_set),
      .read_way  (da_cb_d1_way),
      .duplicate (duplicate),
      .stale_read(stale_read)
  );

  // The match registered for T2 still holds for every live entry
  logic stale_match;

  always_comb begin
    stale_match = 1'b0;
    for (int e = 0; e < CB_ENTRIES; e++) begin
      if (cb_tp_valid[e] && (t2_cb_set_match_q[e] != (cb_tp_set[e] == t2_set_q))) begin
        stale_match = 1'b1;
      end
    end
  end

  always @(posedge clk) if (rst_n) assert property (!t2_valid_q || !stale_match);
  // At most one entry a line
  always @(posedge clk) if (rst_n) assert property (!duplicate);
  // No array read of a line while a dirty entry holds it
  always @(posedge clk) if (rst_n) assert property (!stale_read);

endmodule
