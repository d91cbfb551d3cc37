// Tag pipeline

module frb_tag_pipe
  import frb_pkg::*;
#(
    parameter int SLICE_ID = 0,
    parameter int SETS = SETS_FULL
) (
    input logic clk,
    input logic rst_n,

    // Reset walk done
    output logic tp_slc_init_done,

    // T0 op from the op pool
    input  logic                 pool_tp_t0_valid,
    output logic                 tp_pool_t0_ready,
    input  logic    [POOL_W-1:0] pool_tp_t0_idx,
    input  src_e                 pool_tp_t0_src,
    input  op_hdr_t              pool_tp_t0_hdr,
    input  logic                 pool_tp_t0_replay,
    input  logic    [MSHR_W-1:0] pool_tp_t0_mshr,
    input  logic                 pool_tp_t0_fill_err,

    // T2 result to the op pool
    output logic              tp_pool_t2_valid,
    output logic [POOL_W-1:0] tp_pool_t2_idx,
    output src_e              tp_pool_t2_src,
    output logic              tp_pool_t2_replay,
    output logic              tp_pool_t2_cancel,
    output logic              tp_pool_t2_wait_wbb,

    // Ops to the data array
    output logic tp_da_op_valid,
    input  logic da_tp_op_ready,
    output dop_t tp_da_op,

    // Write-back entry allocation
    output logic             tp_wbb_alloc_valid,
    output logic [ LA_W-1:0] tp_wbb_alloc_la,
    input  logic             wbb_tp_has_free,
    input  logic [WBB_W-1:0] wbb_tp_alloc_id,

    // MSHR lookup in T1
    output logic [     LA_W-1:0] tp_mshr_t1_la,
    input  logic [NUM_MSHRS-1:0] mshr_tp_t1_line_match,
    input  logic [NUM_MSHRS-1:0] mshr_tp_t1_set_match,

    // MSHR state
    input logic [NUM_MSHRS-1:0]            mshr_tp_valid,
    input logic [NUM_MSHRS-1:0][WAY_W-1:0] mshr_tp_way,
    input logic [NUM_MSHRS-1:0]            mshr_tp_last,
    input logic                            mshr_tp_free_valid,
    input logic [   MSHR_W-1:0]            mshr_tp_free_id,

    // MSHR updates from T2
    output logic              tp_mshr_t2_alloc_valid,
    output logic [MSHR_W-1:0] tp_mshr_t2_alloc_id,
    output logic [  LA_W-1:0] tp_mshr_t2_alloc_la,
    output logic [ WAY_W-1:0] tp_mshr_t2_alloc_way,
    output logic              tp_mshr_t2_park_valid,
    output logic [MSHR_W-1:0] tp_mshr_t2_park_id,
    output logic [POOL_W-1:0] tp_mshr_t2_park_idx,
    output logic              tp_mshr_t2_retire_valid,
    output logic [MSHR_W-1:0] tp_mshr_t2_retire_id,
    output logic              tp_mshr_t2_retire_stash,
    input  logic [NUM_MSHRS-1:0] mshr_tp_failed,

    // Coalescing buffer match in T1 and entry changes in T2
    output logic [ SET_W_MAX-1:0]            tp_cb_t1_set,
    input  logic [CB_ENTRIES-1:0]            cb_tp_t1_set_match,
    input  logic [CB_ENTRIES-1:0]            cb_tp_valid,
    input  logic [CB_ENTRIES-1:0][WAY_W-1:0] cb_tp_way,
    /* verilator lint_off UNUSEDSIGNAL */
    // Entry sets are read only by the bound checker
    input  logic [CB_ENTRIES-1:0][SET_W_MAX-1:0] cb_tp_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      CB_W-1:0]            cb_tp_take_idx,
    output logic                             tp_cb_t2_touch_valid,
    output logic [      CB_W-1:0]            tp_cb_t2_touch_idx,
    output logic                             tp_cb_t2_take_valid,
    output logic [ SET_W_MAX-1:0]            tp_cb_t2_set,
    output logic [     WAY_W-1:0]            tp_cb_t2_way,
    output logic                             tp_cb_t2_free_valid,
    output logic [      CB_W-1:0]            tp_cb_t2_free_idx,

    // Configuration
    input logic [NUM_PARTS-1:0][NUM_WAYS-1:0] regs_slc_way_mask,

    // Events
    output logic tp_slc_evt_hit,
    output logic tp_slc_evt_miss,
    output logic tp_slc_evt_drop
);

  localparam int SET_W = $clog2(SETS);
  localparam int SET_LSB = SLICE_W;
  localparam int TAG_LSB = SET_LSB + SET_W;
  localparam int TAG_W = LA_W - TAG_LSB;
  localparam int PLRU_W = NUM_WAYS - 1;
  localparam int PLRU_SLOTS = 4;
  localparam int PLRU_SLOT_W = 16;
  localparam int PLRU_SLOT_SEL_W = $clog2(PLRU_SLOTS);
  localparam int PLRU_ROW_W = PLRU_SLOTS * PLRU_SLOT_W;
  localparam int PLRU_ROWS = SETS / PLRU_SLOTS;
  localparam int PLRU_ROW_AW = $clog2(PLRU_ROWS);

  typedef enum logic [1:0] {
    TAG_INVALID = 2'd0,
    TAG_CLEAN   = 2'd1,
    TAG_DIRTY   = 2'd2
  } tag_state_e;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    tag_state_e        state;
    logic [PART_W-1:0] owner;
  } tag_entry_t;

  typedef tag_entry_t [NUM_WAYS-1:0] tag_set_t;

  localparam int TAG_RAM_W = $bits(tag_set_t);

  typedef struct packed {
    logic [POOL_W-1:0] idx;
    src_e              src;
    op_hdr_t           hdr;
    logic              replay;
    logic [MSHR_W-1:0] mshr;
    logic              fill_err;
  } pipe_op_t;

  typedef enum logic [3:0] {
    OUT_ACK         = 4'd0,
    OUT_HIT         = 4'd1,
    OUT_REPLAY_ERR  = 4'd2,
    OUT_MAINT       = 4'd3,
    OUT_PARK        = 4'd4,
    OUT_ALLOC       = 4'd5,
    OUT_ERROR       = 4'd6,
    OUT_CANCEL_MSHR = 4'd7,
    OUT_CANCEL_WBB  = 4'd8
  } outcome_e;

  // Rebuild LA[1:0] from the slice number, set and tag
  function automatic logic [LA_W-1:0] line_address(input logic [TAG_W-1:0] tag,
                                                   input logic [SET_W-1:0] set);
    logic [LA_W-1:0] la;
    la = {tag, set, {SLICE_W{1'b0}}};
    la[SLICE_W-1:0] = slice_of(la) ^ SLICE_W'(SLICE_ID);
    return la;
  endfunction

  // Point every node on the way's path away from it
  function automatic logic [PLRU_W-1:0] plru_touch(input logic [PLRU_W-1:0] bits,
                                                   input logic [WAY_W-1:0] way);
    logic [PLRU_W-1:0] result;
    int                node;
    result = bits;
    node   = 0;
    for (int level = 0; level < WAY_W; level++) begin
      result[node] = !way[WAY_W-1-level];
      node         = 2 * node + 1 + int'(way[WAY_W-1-level]);
    end
    return result;
  endfunction

  // Reset walk
  logic                         init_busy_q;
  logic       [      SET_W-1:0] init_set_q;

  // Stage registers
  logic                         t1_valid_q;
  pipe_op_t                     t1_op_q;
  logic                         plru_fwd_valid_q;
  logic       [     PLRU_W-1:0] plru_fwd_q;

  logic                         t2_valid_q;
  pipe_op_t                     t2_op_q;
  tag_set_t                     t2_set_q;
  logic       [   NUM_WAYS-1:0] t2_hit_q;
  logic       [     PLRU_W-1:0] t2_plru_q;
  logic       [  NUM_MSHRS-1:0] t2_line_match_q;
  logic       [  NUM_MSHRS-1:0] t2_set_match_q;
  logic       [ CB_ENTRIES-1:0] t2_cb_set_match_q;

  logic                         dop_valid_q;
  dop_t                         dop_q;

  // Control
  logic                         stall;
  logic                         t1_reread;
  logic                         t0_take;
  logic                         t0_kill;
  pipe_op_t                     t0_op;
  logic       [      SET_W-1:0] t0_set;

  // RAM ports
  logic                         tag_ram_ce;
  logic                         tag_ram_we;
  logic       [      SET_W-1:0] tag_ram_addr;
  logic       [  TAG_RAM_W-1:0] tag_ram_wdata;
  logic       [  TAG_RAM_W-1:0] tag_ram_rdata;
  logic                         plru_ram_we;
  logic                         plru_ram_re;
  logic       [PLRU_ROW_AW-1:0] plru_ram_raddr;
  logic       [PLRU_ROW_AW-1:0] plru_ram_waddr;
  logic       [ PLRU_ROW_W-1:0] plru_ram_wdata;
  logic       [ PLRU_ROW_W-1:0] plru_ram_wmask;
  logic       [ PLRU_ROW_W-1:0] plru_ram_rdata;

  // T1
  logic       [      SET_W-1:0] t1_set_idx;
  logic       [      TAG_W-1:0] t1_tag;
  logic                         t1_same_set;
  logic                         t1_kill;
  tag_set_t                     t1_ram_set;
  tag_set_t                     t1_set;
  logic       [     PLRU_W-1:0] t1_ram_plru;
  logic       [     PLRU_W-1:0] t1_plru;
  logic       [   NUM_WAYS-1:0] t1_hit;
  logic       [  NUM_MSHRS-1:0] t1_line_match;
  logic       [  NUM_MSHRS-1:0] t1_set_match;

  // T2
  logic                         t2_fire;
  op_kind_e                     t2_kind;
  logic       [      SET_W-1:0] t2_set_idx;
  logic       [      TAG_W-1:0] t2_tag;
  // Only a few fields of the op argument matter here
  /* verilator lint_off UNUSEDSIGNAL */
  maint_arg_t                   t2_maint;
  amo_arg_t                     t2_amo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   NUM_WAYS-1:0] t2_mask;
  logic       [   NUM_WAYS-1:0] way_valid;
  logic       [   NUM_WAYS-1:0] pend_ways;
  logic       [   NUM_WAYS-1:0] allowed;
  logic                         pend_line;
  logic       [     MSHR_W-1:0] pend_id;
  logic                         hit_any;
  logic       [      WAY_W-1:0] hit_way;
  logic                         victim_valid;
  logic       [      WAY_W-1:0] victim_way;
  // The victim's owner is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t                   victim_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         needs_fill;
  logic                         is_maint;
  logic                         maint_acts;
  logic                         maint_pending;
  logic       [      WAY_W-1:0] maint_way;
  tag_entry_t                   maint_entry;
  logic       [      WAY_W-1:0] replay_way;
  logic                         rsp_data_kind;
  logic                         rsp_ack_kind;
  logic                         counted_kind;
  outcome_e                     outcome;

  // Coalescing buffer in T2
  logic       [   NUM_WAYS-1:0] cb_ways;
  logic       [   NUM_WAYS-1:0][CB_W-1:0] cb_way_idx;
  logic       [      WAY_W-1:0] op_way;
  logic                         op_buffered;
  logic                         victim_buffered;
  logic                         maint_buffered;
  logic                         is_update;

  logic                         t2_tag_we;
  logic       [      WAY_W-1:0] t2_wr_way;
  tag_entry_t                   t2_new_entry;
  tag_set_t                     t2_new_set;
  logic                         t2_plru_we;
  logic       [     PLRU_W-1:0] t2_new_plru;
  logic                         t2_dop_valid;
  dop_t                         t2_dop;
  logic                         t2_cancel;
  logic                         t2_evt_hit;
  logic                         t2_evt_miss;
  logic                         t2_evt_drop;
  logic                         evt_hit_q;
  logic                         evt_miss_q;
  logic                         evt_drop_q;

  // Walk every set once after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_set_q  <= '0;
    end else if (init_busy_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == SET_W'(SETS - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign tp_slc_init_done = !init_busy_q;

  // T0: take an op unless the pipeline holds or T2 writes the tags
  assign stall            = dop_valid_q && !da_tp_op_ready;
  assign t2_fire          = t2_valid_q && !stall;
  assign tp_pool_t0_ready = !init_busy_q && !stall && !t2_tag_we;
  assign t0_take          = pool_tp_t0_valid && tp_pool_t0_ready;
  assign t0_set           = pool_tp_t0_hdr.la[SET_LSB+:SET_W];

  assign t0_op.idx        = pool_tp_t0_idx;
  assign t0_op.src        = pool_tp_t0_src;
  assign t0_op.hdr        = pool_tp_t0_hdr;
  assign t0_op.replay     = pool_tp_t0_replay;
  assign t0_op.mshr       = pool_tp_t0_mshr;
  assign t0_op.fill_err   = pool_tp_t0_fill_err;

  // Drop the op of a source that T2 cancels this cycle; the pool rewinds it
  assign t0_kill          = t2_cancel && !pool_tp_t0_replay && (pool_tp_t0_src == t2_op_q.src);

  // Tag and PLRU RAMs. The macros keep read data for one cycle only, so T1's
  // set is read again in every cycle that the pipeline holds.
  assign t1_reread        = stall && t1_valid_q;
  assign tag_ram_ce       = init_busy_q || t2_tag_we || t0_take || t1_reread;
  assign tag_ram_we       = init_busy_q || t2_tag_we;
  assign tag_ram_addr     = init_busy_q ? init_set_q :
      (t2_tag_we ? t2_set_idx : (t1_reread ? t1_set_idx : t0_set));
  assign plru_ram_re      = t0_take || t1_reread;
  assign plru_ram_raddr   = t1_reread ? t1_set_idx[SET_W-1:PLRU_SLOT_SEL_W] :
      t0_set[SET_W-1:PLRU_SLOT_SEL_W];
  assign tag_ram_wdata    = init_busy_q ? '0 : t2_new_set;

  frb_ram_1p #(
      .DEPTH(SETS),
      .WIDTH(TAG_RAM_W)
  ) u_tag_ram (
      .clk  (clk),
      .ce   (tag_ram_ce),
      .we   (tag_ram_we),
      .addr (tag_ram_addr),
      .wdata(tag_ram_wdata),
      .rdata(tag_ram_rdata)
  );

  always_comb begin
    logic [PLRU_SLOT_SEL_W-1:0] slot;
    slot = t2_set_idx[PLRU_SLOT_SEL_W-1:0];
    plru_ram_we = init_busy_q || t2_plru_we;
    plru_ram_waddr = init_busy_q ? init_set_q[SET_W-1:PLRU_SLOT_SEL_W] :
        t2_set_idx[SET_W-1:PLRU_SLOT_SEL_W];
    plru_ram_wdata = init_busy_q ? '0 : {PLRU_SLOTS{{1'b0, t2_new_plru}}};
    plru_ram_wmask = '1;
    if (!init_busy_q) begin
      plru_ram_wmask = '0;
      plru_ram_wmask[slot*PLRU_SLOT_W+:PLRU_SLOT_W] = '1;
    end
  end

  frb_ram_1r1w #(
      .DEPTH(PLRU_ROWS),
      .WIDTH(PLRU_ROW_W)
  ) u_plru_ram (
      .clk  (clk),
      .re   (plru_ram_re),
      .raddr(plru_ram_raddr),
      .rdata(plru_ram_rdata),
      .we   (plru_ram_we),
      .waddr(plru_ram_waddr),
      .wdata(plru_ram_wdata),
      .wmask(plru_ram_wmask)
  );

  // Catch a PLRU write to the set read in the same cycle, which the RAM misses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plru_fwd_valid_q <= 1'b0;
    end else if (t0_take) begin
      plru_fwd_valid_q <= t2_plru_we && (t2_set_idx == t0_set);
    end
  end

  always_ff @(posedge clk) begin
    if (t0_take) begin
      plru_fwd_q <= t2_new_plru;
    end
  end

  // T0 to T1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
    end else if (!stall) begin
      t1_valid_q <= t0_take && !t0_kill;
    end
  end

  always_ff @(posedge clk) begin
    if (t0_take) begin
      t1_op_q <= t0_op;
    end
  end

  // T1: set contents with the bypass from T2
  assign t1_set_idx = t1_op_q.hdr.la[SET_LSB+:SET_W];
  assign t1_tag = t1_op_q.hdr.la[TAG_LSB+:TAG_W];
  assign t1_same_set = t2_valid_q && (t2_set_idx == t1_set_idx);
  assign t1_ram_set = tag_set_t'(tag_ram_rdata);
  assign t1_ram_plru = plru_fwd_valid_q ? plru_fwd_q :
      plru_ram_rdata[t1_set_idx[PLRU_SLOT_SEL_W-1:0]*PLRU_SLOT_W+:PLRU_W];
  assign t1_set = (t2_tag_we && t1_same_set) ? t2_new_set : t1_ram_set;
  assign t1_plru = (t2_plru_we && t1_same_set) ? t2_new_plru : t1_ram_plru;
  assign t1_kill = t2_cancel && !t1_op_q.replay && (t1_op_q.src == t2_op_q.src);

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      t1_hit[w] = (t1_set[w].state != TAG_INVALID) && (t1_set[w].tag == t1_tag);
    end
  end

  // Pending lines, with the MSHR that T2 allocates this cycle
  assign tp_mshr_t1_la = t1_op_q.hdr.la;

  always_comb begin
    t1_line_match = mshr_tp_t1_line_match;
    t1_set_match  = mshr_tp_t1_set_match;
    if (tp_mshr_t2_alloc_valid) begin
      if (tp_mshr_t2_alloc_la == t1_op_q.hdr.la) begin
        t1_line_match[tp_mshr_t2_alloc_id] = 1'b1;
      end
      if (t1_same_set) begin
        t1_set_match[tp_mshr_t2_alloc_id] = 1'b1;
      end
    end
  end

  always_comb begin
    tp_cb_t1_set              = '0;
    tp_cb_t1_set[SET_W-1:0]   = t1_set_idx;
  end

  // T1 to T2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid_q <= 1'b0;
    end else if (!stall) begin
      t2_valid_q <= t1_valid_q && !t1_kill;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && t1_valid_q) begin
      t2_op_q         <= t1_op_q;
      t2_set_q        <= t1_set;
      t2_hit_q        <= t1_hit;
      t2_plru_q       <= t1_plru;
      t2_line_match_q <= t1_line_match;
      t2_set_match_q  <= t1_set_match;
      t2_cb_set_match_q <= cb_tp_t1_set_match;
    end
  end

  // T2: decode the op
  assign t2_kind = t2_op_q.hdr.kind;
  assign t2_set_idx = t2_op_q.hdr.la[SET_LSB+:SET_W];
  assign t2_tag = t2_op_q.hdr.la[TAG_LSB+:TAG_W];
  assign t2_maint = maint_arg_t'(t2_op_q.hdr.arg);
  assign t2_amo = amo_arg_t'(t2_op_q.hdr.arg);
  assign t2_mask = regs_slc_way_mask[t2_op_q.hdr.part];
  assign is_maint = (t2_kind == OP_MAINT);
  assign needs_fill = (t2_kind == OP_READ) || (t2_kind == OP_ATOMIC) ||
      (t2_kind == OP_SKETCH) || ((t2_kind == OP_WRITE) && !t2_op_q.hdr.full);
  assign rsp_data_kind = (t2_kind == OP_READ) || ((t2_kind == OP_ATOMIC) && t2_amo.load);
  assign rsp_ack_kind = !rsp_data_kind;
  assign is_update = (t2_kind == OP_ATOMIC) || (t2_kind == OP_SKETCH);
  assign counted_kind = !is_maint && (t2_kind != OP_EPOCH) && !t2_op_q.replay;

  // Check pending information against the live MSHRs
  always_comb begin
    pend_ways = '0;
    pend_line = 1'b0;
    pend_id   = '0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (t2_set_match_q[m] && mshr_tp_valid[m]) begin
        pend_ways[mshr_tp_way[m]] = 1'b1;
      end
      if (t2_line_match_q[m] && mshr_tp_valid[m]) begin
        pend_line = 1'b1;
        pend_id   = MSHR_W'(m);
      end
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      way_valid[w] = (t2_set_q[w].state != TAG_INVALID);
    end
  end

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (t2_hit_q[w]) begin
        hit_way = WAY_W'(w);
      end
    end
  end

  assign hit_any = (t2_hit_q != '0);

  // Ways of the set held in the buffer, from the set match registered in T1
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

  assign op_way = t2_op_q.replay ? replay_way : hit_way;
  assign op_buffered = cb_ways[op_way];
  assign allowed = t2_mask & ~pend_ways;

  frb_victim_sel u_victim_sel (
      .allowed     (allowed),
      .way_valid   (way_valid),
      .plru        (t2_plru_q),
      .victim_valid(victim_valid),
      .victim_way  (victim_way)
  );

  assign victim_entry = t2_set_q[victim_way];
  assign replay_way = mshr_tp_way[t2_op_q.mshr];
  assign maint_way = t2_maint.by_way ? t2_maint.way : hit_way;
  assign maint_entry = t2_set_q[maint_way];
  assign maint_acts    = t2_maint.by_way ?
      (way_valid[t2_maint.way] && (maint_entry.owner == t2_op_q.hdr.part)) : hit_any;
  assign maint_pending = t2_maint.by_way ? (maint_acts && pend_ways[t2_maint.way]) : pend_line;
  assign victim_buffered = cb_ways[victim_way];
  assign maint_buffered = cb_ways[maint_way];

  // Choose the outcome
  always_comb begin
    outcome = OUT_ACK;
    if (t2_kind == OP_EPOCH) begin
      outcome = OUT_ACK;
    end else if (t2_op_q.replay) begin
      // A STASH parked on a failed fill still writes its line, and clears the
      // failure for the ops behind it, which may have left the MSHR already
      outcome = (t2_op_q.fill_err && mshr_tp_failed[t2_op_q.mshr] && (t2_kind != OP_STASH)) ?
          OUT_REPLAY_ERR : OUT_HIT;
    end else if (is_maint) begin
      if (maint_pending) begin
        outcome = OUT_CANCEL_MSHR;
      end else if (maint_acts) begin
        if ((maint_entry.state == TAG_DIRTY) && (t2_maint.op != MNT_INVAL) &&
            (t2_maint.op != MNT_ZERO) && !wbb_tp_has_free) begin
          outcome = OUT_CANCEL_WBB;
        end else begin
          outcome = OUT_MAINT;
        end
      end else if ((t2_maint.op == MNT_ZERO) && !t2_maint.by_way) begin
        outcome = OUT_ALLOC;
      end else begin
        outcome = OUT_ACK;
      end
    end else if (pend_line) begin
      outcome = OUT_PARK;
    end else if (hit_any) begin
      outcome = OUT_HIT;
    end else begin
      outcome = OUT_ALLOC;
    end

    // Check the resources of an allocation
    if (outcome == OUT_ALLOC) begin
      if (t2_mask == '0) begin
        outcome = OUT_ERROR;
      end else if (!victim_valid || (needs_fill && !mshr_tp_free_valid)) begin
        outcome = OUT_CANCEL_MSHR;
      end else if ((victim_entry.state == TAG_DIRTY) && !wbb_tp_has_free) begin
        outcome = OUT_CANCEL_WBB;
      end
    end
  end

  // Act on the outcome
  always_comb begin
    t2_tag_we               = 1'b0;
    t2_wr_way               = '0;
    t2_new_entry            = '0;
    t2_plru_we              = 1'b0;
    t2_new_plru             = t2_plru_q;
    t2_dop_valid            = 1'b0;
    t2_cancel               = 1'b0;
    tp_mshr_t2_alloc_valid  = 1'b0;
    tp_mshr_t2_park_valid   = 1'b0;
    tp_mshr_t2_park_id      = pend_id;
    tp_mshr_t2_retire_valid = 1'b0;
    tp_wbb_alloc_valid      = 1'b0;
    tp_wbb_alloc_la         = t2_op_q.hdr.la;
    t2_evt_hit              = 1'b0;
    t2_evt_miss             = 1'b0;
    t2_evt_drop             = 1'b0;
    tp_cb_t2_touch_valid    = 1'b0;
    tp_cb_t2_touch_idx      = cb_way_idx[op_way];
    tp_cb_t2_take_valid     = 1'b0;
    tp_cb_t2_free_valid     = 1'b0;
    tp_cb_t2_free_idx       = cb_way_idx[op_way];

    t2_dop                  = '0;
    t2_dop.kind             = t2_kind;
    t2_dop.set[SET_W-1:0]   = t2_set_idx;
    t2_dop.way              = hit_way;
    t2_dop.pool_idx         = t2_op_q.idx;
    t2_dop.dst              = t2_op_q.src;
    t2_dop.rd_tag           = t2_op_q.hdr.rd_tag;
    t2_dop.wr_tag           = t2_op_q.hdr.wr_tag;
    t2_dop.resp             = RESP_OKAY;
    t2_dop.wbb_id           = wbb_tp_alloc_id;
    t2_dop.mshr_id          = mshr_tp_free_id;
    t2_dop.arg              = t2_op_q.hdr.arg;
    t2_dop.cb_idx           = cb_way_idx[op_way];

    case (outcome)
      OUT_ACK: begin
        t2_dop_valid   = 1'b1;
        t2_dop.rsp_ack = 1'b1;
      end

      OUT_ERROR, OUT_REPLAY_ERR: begin
        t2_dop_valid    = 1'b1;
        t2_dop.rsp_data = rsp_data_kind;
        t2_dop.rsp_ack  = rsp_ack_kind;
        t2_dop.resp     = RESP_SLVERR;
        t2_evt_miss     = (outcome == OUT_ERROR) && counted_kind;
        t2_evt_drop     = (t2_kind == OP_SKETCH);
        // The last replay of a failed fill takes the line out of the tags
        if ((outcome == OUT_REPLAY_ERR) && mshr_tp_last[t2_op_q.mshr]) begin
          t2_tag_we          = 1'b1;
          t2_wr_way          = replay_way;
          t2_new_entry       = t2_set_q[replay_way];
          t2_new_entry.state = TAG_INVALID;
        end
      end

      OUT_HIT: begin
        t2_dop_valid   = 1'b1;
        t2_dop.way     = op_way;
        t2_wr_way      = t2_dop.way;
        t2_new_entry   = t2_set_q[t2_dop.way];
        t2_plru_we     = 1'b1;
        t2_new_plru    = plru_touch(t2_plru_q, t2_dop.way);
        t2_evt_hit     = counted_kind;
        case (t2_kind)
          OP_READ: begin
            t2_dop.rd_line  = 1'b1;
            t2_dop.rsp_data = 1'b1;
          end
          OP_WRITE, OP_STASH: begin
            t2_dop.rd_line = !t2_op_q.hdr.full;
            t2_dop.wr_line = 1'b1;
            t2_dop.use_wd  = 1'b1;
            t2_dop.rsp_ack = 1'b1;
          end
          default: begin
            t2_dop.amo      = 1'b1;
            t2_dop.rd_line  = 1'b1;
            t2_dop.wr_line  = 1'b1;
            t2_dop.rsp_data = rsp_data_kind;
            t2_dop.rsp_ack  = rsp_ack_kind;
          end
        endcase
        // Serve a buffered line from its entry, and bring an updated one in
        if (op_buffered) begin
          t2_dop.cb_hit        = 1'b1;
          t2_dop.rd_line       = 1'b0;
          tp_cb_t2_touch_valid = 1'b1;
        end else if (is_update) begin
          t2_dop.cb_idx       = cb_tp_take_idx;
          t2_dop.wr_line      = 1'b0;
          tp_cb_t2_take_valid = 1'b1;
        end
        // First write to a clean line
        if ((t2_kind != OP_READ) && (t2_new_entry.state == TAG_CLEAN)) begin
          t2_tag_we          = 1'b1;
          t2_new_entry.state = TAG_DIRTY;
        end
      end

      OUT_MAINT: begin
        t2_dop_valid   = 1'b1;
        t2_dop.rsp_ack = 1'b1;
        t2_dop.way     = maint_way;
        t2_dop.cb_hit  = maint_buffered;
        t2_dop.cb_idx  = cb_way_idx[maint_way];
        t2_wr_way      = maint_way;
        t2_new_entry   = maint_entry;
        tp_cb_t2_free_idx = cb_way_idx[maint_way];
        case (t2_maint.op)
          MNT_CLEAN, MNT_CLEAN_INVAL: begin
            if (maint_entry.state == TAG_DIRTY) begin
              t2_dop.rd_line     = !maint_buffered;
              t2_dop.wr_line     = maint_buffered && (t2_maint.op == MNT_CLEAN);
              t2_dop.to_wbb      = 1'b1;
              tp_wbb_alloc_valid = 1'b1;
              tp_wbb_alloc_la    = line_address(maint_entry.tag, t2_set_idx);
              t2_tag_we          = 1'b1;
              t2_new_entry.state = TAG_CLEAN;
            end
            if (t2_maint.op == MNT_CLEAN_INVAL) begin
              t2_tag_we           = 1'b1;
              t2_new_entry.state  = TAG_INVALID;
              tp_cb_t2_free_valid = maint_buffered;
            end
          end
          MNT_INVAL: begin
            t2_tag_we           = 1'b1;
            t2_new_entry.state  = TAG_INVALID;
            tp_cb_t2_free_valid = maint_buffered;
          end
          default: begin
            t2_dop.wr_line     = 1'b1;
            t2_dop.wr_zero     = 1'b1;
            t2_tag_we          = (maint_entry.state != TAG_DIRTY);
            t2_new_entry.state = TAG_DIRTY;
          end
        endcase
      end

      OUT_PARK: begin
        tp_mshr_t2_park_valid = 1'b1;
        t2_evt_miss           = counted_kind;
      end

      OUT_ALLOC: begin
        t2_dop_valid       = 1'b1;
        t2_dop.way         = victim_way;
        t2_dop.cb_idx      = cb_way_idx[victim_way];
        tp_cb_t2_free_valid = victim_buffered;
        tp_cb_t2_free_idx  = cb_way_idx[victim_way];
        t2_tag_we          = 1'b1;
        t2_wr_way          = victim_way;
        t2_new_entry.tag   = t2_tag;
        t2_new_entry.owner = t2_op_q.hdr.part;
        t2_new_entry.state = (t2_kind == OP_READ) ? TAG_CLEAN : TAG_DIRTY;
        t2_plru_we         = 1'b1;
        t2_new_plru        = plru_touch(t2_plru_q, victim_way);
        t2_evt_miss        = counted_kind;
        // A dirty buffered victim is read from its entry, a clean one is only dropped
        if (victim_entry.state == TAG_DIRTY) begin
          t2_dop.rd_line     = !victim_buffered;
          t2_dop.cb_hit      = victim_buffered;
          t2_dop.to_wbb      = 1'b1;
          tp_wbb_alloc_valid = 1'b1;
          tp_wbb_alloc_la    = line_address(victim_entry.tag, t2_set_idx);
        end
        if (needs_fill) begin
          // Victim-only op: the data array reads the victim and releases the fill
          t2_dop.victim_done     = 1'b1;
          tp_mshr_t2_alloc_valid = 1'b1;
          tp_mshr_t2_park_valid  = 1'b1;
          tp_mshr_t2_park_id     = mshr_tp_free_id;
        end else begin
          t2_dop.wr_line = 1'b1;
          t2_dop.use_wd  = !is_maint;
          t2_dop.wr_zero = is_maint;
          t2_dop.rsp_ack = 1'b1;
        end
      end

      default: begin
        t2_cancel = 1'b1;
      end
    endcase

    // Nothing takes effect unless T2 fires
    if (!t2_fire) begin
      t2_tag_we              = 1'b0;
      t2_plru_we             = 1'b0;
      t2_dop_valid           = 1'b0;
      t2_cancel              = 1'b0;
      tp_mshr_t2_alloc_valid = 1'b0;
      tp_mshr_t2_park_valid  = 1'b0;
      tp_wbb_alloc_valid     = 1'b0;
      t2_evt_hit             = 1'b0;
      t2_evt_miss            = 1'b0;
      t2_evt_drop            = 1'b0;
      tp_cb_t2_touch_valid   = 1'b0;
      tp_cb_t2_take_valid    = 1'b0;
      tp_cb_t2_free_valid    = 1'b0;
    end
    tp_mshr_t2_retire_valid = t2_fire && t2_op_q.replay;
  end

  always_comb begin
    t2_new_set            = t2_set_q;
    t2_new_set[t2_wr_way] = t2_new_entry;
  end

  assign tp_mshr_t2_alloc_id  = mshr_tp_free_id;
  assign tp_mshr_t2_alloc_la  = t2_op_q.hdr.la;
  assign tp_mshr_t2_alloc_way = victim_way;
  assign tp_mshr_t2_park_idx  = t2_op_q.idx;
  assign tp_mshr_t2_retire_id = t2_op_q.mshr;
  assign tp_mshr_t2_retire_stash = (t2_kind == OP_STASH) && t2_op_q.fill_err;
  assign tp_cb_t2_set         = t2_dop.set;
  assign tp_cb_t2_way         = op_way;

  // T2 result to the op pool
  assign tp_pool_t2_valid     = t2_fire;
  assign tp_pool_t2_idx       = t2_op_q.idx;
  assign tp_pool_t2_src       = t2_op_q.src;
  assign tp_pool_t2_replay    = t2_op_q.replay;
  assign tp_pool_t2_cancel    = t2_cancel;
  assign tp_pool_t2_wait_wbb  = (outcome == OUT_CANCEL_WBB);

  // Op register to the data array
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dop_valid_q <= 1'b0;
    end else if (!stall) begin
      dop_valid_q <= t2_dop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (t2_dop_valid) begin
      dop_q <= t2_dop;
    end
  end

  assign tp_da_op_valid = dop_valid_q;
  assign tp_da_op       = dop_q;

  // Register the events to keep the T2 decision off the slice's outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_hit_q  <= 1'b0;
      evt_miss_q <= 1'b0;
      evt_drop_q <= 1'b0;
    end else begin
      evt_hit_q  <= t2_evt_hit;
      evt_miss_q <= t2_evt_miss;
      evt_drop_q <= t2_evt_drop;
    end
  end

  assign tp_slc_evt_hit  = evt_hit_q;
  assign tp_slc_evt_miss = evt_miss_q;
  assign tp_slc_evt_drop = evt_drop_q;

endmodule
