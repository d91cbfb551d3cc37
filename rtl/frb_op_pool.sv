// Slice op pool

module frb_op_pool
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Line ops, one channel per source
    input  logic      [NUM_SRC-1:0] xbar_slc_req_valid,
    output logic      [NUM_SRC-1:0] slc_xbar_req_ready,
    input  req_flit_t [NUM_SRC-1:0] xbar_slc_req_flit,
    input  logic      [NUM_SRC-1:0] xbar_slc_req_hint,

    // Reset walk finished in every slice
    input logic top_slc_issue_en,

    // T0 issue to the tag pipeline
    output logic                 pool_tp_t0_valid,
    input  logic                 tp_pool_t0_ready,
    output logic    [POOL_W-1:0] pool_tp_t0_idx,
    output src_e                 pool_tp_t0_src,
    output op_hdr_t              pool_tp_t0_hdr,
    output logic                 pool_tp_t0_replay,
    output logic    [MSHR_W-1:0] pool_tp_t0_mshr,
    output logic                 pool_tp_t0_fill_err,

    // T2 result
    input logic              tp_pool_t2_valid,
    input logic [POOL_W-1:0] tp_pool_t2_idx,
    input src_e              tp_pool_t2_src,
    input logic              tp_pool_t2_replay,
    input logic              tp_pool_t2_cancel,
    input logic              tp_pool_t2_wait_wbb,

    // Wake-ups for blocked sources
    input logic mshr_pool_freed,
    input logic wbb_tp_freed,

    // Replays of parked ops
    input  logic              mshr_pool_replay_valid,
    output logic              pool_mshr_replay_ready,
    input  logic [POOL_W-1:0] mshr_pool_replay_idx,
    input  logic [MSHR_W-1:0] mshr_pool_replay_mshr,
    input  logic              mshr_pool_replay_fill_err,

    // Write data to the data stage
    input  logic                   da_pool_wd_rd_en,
    input  logic [     POOL_W-1:0] da_pool_wd_rd_idx,
    output logic [     LINE_W-1:0] pool_da_wd_data,
    output logic [LINE_STRB_W-1:0] pool_da_wd_strb,

    // Entry release
    input logic              da_pool_done_valid,
    input logic [POOL_W-1:0] da_pool_done_idx
);

  localparam int RAM_DEPTH = 2 ** POOL_W;
  localparam int COUNT_W = $clog2(POOL_SIZE + 1);
  localparam int WD_W = DATA_W + STRB_W;
  // A source may hold at most this many queued ops, so one stalled source
  // always leaves entries for the others.
  localparam int SRC_DEPTH = 16;
  localparam int MAINT_SLOT = 16;
  // Pad the header word so the RAM wrapper maps it onto register-file macros;
  // below 4,096 bits the wrapper builds flops, which would cost about 2,700.
  localparam int MACRO_MIN_BITS = 4096;
  localparam int HDR_RAM_W = MACRO_MIN_BITS / RAM_DEPTH;
  localparam int MAINT_CNT_W = $clog2(MAINT_SLOT);

  typedef struct packed {
    src_e    src;
    op_hdr_t hdr;
  } entry_hdr_t;

  typedef struct packed {
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } wd_word_t;

  // Entry state
  logic       [  POOL_SIZE-1:0]              busy_q;
  logic       [  POOL_SIZE-1:0][ POOL_W-1:0] next_q;

  // Source lists
  logic       [    NUM_SRC-1:0][ POOL_W-1:0] head_q;
  logic       [    NUM_SRC-1:0][ POOL_W-1:0] tail_q;
  logic       [    NUM_SRC-1:0][ POOL_W-1:0] issue_q;
  logic       [    NUM_SRC-1:0][COUNT_W-1:0] count_q;
  logic       [    NUM_SRC-1:0][COUNT_W-1:0] unissued_q;
  logic       [    NUM_SRC-1:0]              blocked_q;
  logic       [    NUM_SRC-1:0]              wait_wbb_q;
  logic       [    NUM_SRC-1:0]              open_valid_q;
  logic       [    NUM_SRC-1:0][ POOL_W-1:0] open_idx_q;

  // T0 register
  logic                                      t0_valid_q;
  logic       [     POOL_W-1:0]              t0_idx_q;
  src_e                                      t0_src_q;
  logic                                      t0_replay_q;
  logic       [     MSHR_W-1:0]              t0_mshr_q;
  logic                                      t0_fill_err_q;
  logic       [MAINT_CNT_W-1:0]              maint_wait_q;

  // Arrival
  logic       [     POOL_W-1:0]              free_idx;
  logic       [    NUM_SRC-1:0]              first_grant_q;
  logic       [    NUM_SRC-1:0]              cont_grant_q;
  logic       [    NUM_SRC-1:0]              req_take;
  logic                                      first_fire;
  src_e                                      first_src;
  req_flit_t                                 first_flit;
  logic                                      cont_fire;
  src_e                                      cont_src;
  /* verilator lint_off UNUSEDSIGNAL */  // the header repeats the opening flit's
  req_flit_t                                 cont_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [     POOL_W-1:0]              cont_idx;
  logic       [    NUM_SRC-1:0]              app;
  logic       [    NUM_SRC-1:0][ POOL_W-1:0] app_idx;
  logic       [  POOL_SIZE-1:0][ HALVES-1:0] half_valid_q;
  logic       [     HALVES-1:0]              rd_half_valid_q;
  logic       [    NUM_SRC-1:0][COUNT_W-1:0] count_left;
  logic       [    NUM_SRC-1:0][COUNT_W-1:0] unissued_left;

  // Next cycle's grants
  logic       [  POOL_SIZE-1:0]              busy_d;
  logic       [    NUM_SRC-1:0][COUNT_W-1:0] count_d;
  logic       [    NUM_SRC-1:0]              open_valid_d;
  logic                                      free_next;
  logic       [    NUM_SRC-1:0]              first_cand;
  logic       [    NUM_SRC-1:0]              first_pick;
  logic       [    NUM_SRC-1:0]              cont_cand;
  logic       [    NUM_SRC-1:0]              cont_pick;

  // T2 results
  logic       [    NUM_SRC-1:0]              t2_retire;
  logic       [    NUM_SRC-1:0]              t2_cancel;
  logic                                      t2_wake;
  logic       [     POOL_W-1:0]              retire_next;

  // Issue
  logic       [    NUM_SRC-1:0]              src_ready;
  logic       [    NUM_SRC-1:0]              src_grant;
  logic                                      maint_force;
  logic                                      t0_take;
  logic                                      t0_drop;
  logic                                      t0_free;
  logic                                      pick_replay;
  logic                                      load_fire;
  logic                                      load_stale;
  logic       [    NUM_SRC-1:0]              load_onehot;
  logic       [     POOL_W-1:0]              load_issue;
  logic                                      load_cancel;
  logic                                      t0_cancel;
  src_e                                      load_src;
  logic       [     POOL_W-1:0]              load_idx;
  logic       [    NUM_SRC-1:0]              src_issue;

  // RAM ports
  logic       [     HALVES-1:0]              wd_we;
  wd_word_t   [     HALVES-1:0]              wd_wdata;
  logic       [     HALVES-1:0][ POOL_W-1:0] wd_waddr;
  wd_word_t   [     HALVES-1:0]              wd_rdata;
  wd_word_t                                  wd_upper;
  logic       [  HDR_RAM_W-1:0]              hdr_wdata;
  /* verilator lint_off UNUSEDSIGNAL */  // padding bits above the header
  logic       [  HDR_RAM_W-1:0]              hdr_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      hdr_re;
  logic       [     POOL_W-1:0]              hdr_raddr;
  entry_hdr_t                                t0_hdr;

  // Follow a list link; indices past the pool read zero
  function automatic logic [POOL_W-1:0] next_of(input logic [POOL_SIZE-1:0][POOL_W-1:0] links,
                                                input logic [POOL_W-1:0] idx);
    logic [POOL_W-1:0] result;
    result = '0;
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (idx == POOL_W'(i)) begin
        result = links[i];
      end
    end
    return result;
  endfunction

  // Read the halves held by an entry
  function automatic logic [HALVES-1:0] half_valid_of(input logic [POOL_SIZE-1:0][HALVES-1:0] flags,
                                                      input logic [POOL_W-1:0] idx);
    logic [HALVES-1:0] result;
    result = '0;
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (idx == POOL_W'(i)) begin
        result = flags[i];
      end
    end
    return result;
  endfunction

  // Pick the lowest free entry
  always_comb begin
    free_idx = '0;
    for (int i = POOL_SIZE - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        free_idx = POOL_W'(i);
      end
    end
  end

  // Accept up to two flits a cycle on the registered grants: one that opens
  // an op into bank 0 and one that continues an open op into bank 1
  always_comb begin
    first_src  = SRC_ING0;
    first_flit = xbar_slc_req_flit[0];
    cont_src   = SRC_ING0;
    cont_flit  = xbar_slc_req_flit[0];
    cont_idx   = open_idx_q[0];
    for (int s = 1; s < NUM_SRC; s++) begin
      if (first_grant_q[s]) begin
        first_src  = src_e'(s);
        first_flit = xbar_slc_req_flit[s];
      end
      if (cont_grant_q[s]) begin
        cont_src  = src_e'(s);
        cont_flit = xbar_slc_req_flit[s];
        cont_idx  = open_idx_q[s];
      end
    end
  end

  assign slc_xbar_req_ready = first_grant_q | cont_grant_q;
  assign req_take           = xbar_slc_req_valid & slc_xbar_req_ready;
  assign first_fire         = (req_take & first_grant_q) != '0;
  assign cont_fire          = (req_take & cont_grant_q) != '0;

  // Append ops whose last flit is in
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      app[s]     = 1'b0;
      app_idx[s] = free_idx;
      if (cont_fire && cont_flit.last && (cont_src == src_e'(s))) begin
        app[s]     = 1'b1;
        app_idx[s] = cont_idx;
      end
      if (first_fire && first_flit.last && (first_src == src_e'(s))) begin
        app[s] = 1'b1;
      end
    end
  end

  // Decode T2 results
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      t2_retire[s] = tp_pool_t2_valid && !tp_pool_t2_replay && !tp_pool_t2_cancel &&
        (tp_pool_t2_src == src_e'(s));
      t2_cancel[s] = tp_pool_t2_valid && !tp_pool_t2_replay && tp_pool_t2_cancel &&
        (tp_pool_t2_src == src_e'(s));
    end
  end

  assign t2_wake     = tp_pool_t2_wait_wbb ? wbb_tp_freed : mshr_pool_freed;
  assign retire_next = next_of(next_q, tp_pool_t2_idx);

  // Per-source list updates
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      count_left[s]    = count_q[s] - COUNT_W'(t2_retire[s]);
      unissued_left[s] = unissued_q[s] - COUNT_W'(src_issue[s]);
      count_d[s]       = count_left[s] + COUNT_W'(app[s]);
    end
  end

  // Hold the entry of a two-flit op between its flits
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      open_valid_d[s] = open_valid_q[s];
      if (first_fire && !first_flit.last && (first_src == src_e'(s))) begin
        open_valid_d[s] = 1'b1;
      end else if (cont_fire && cont_flit.last && (cont_src == src_e'(s))) begin
        open_valid_d[s] = 1'b0;
      end
    end
  end

  // Track busy entries
  always_comb begin
    busy_d = busy_q;
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (first_fire && (free_idx == POOL_W'(i))) begin
        busy_d[i] = 1'b1;
      end else if (da_pool_done_valid && (da_pool_done_idx == POOL_W'(i))) begin
        busy_d[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  // Offer next cycle's grants to the sources that will offer a flit then. A
  // source's hint is its valid, except for the stash engine, which names the
  // slice of its next flit. A first flit always goes to bank 0 and a second
  // flit to bank 1, whatever their halves, so both grants can be given
  // without knowing the next flits.
  assign free_next = (busy_d != '1);

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      cont_cand[s] = top_slc_issue_en && xbar_slc_req_hint[s] && open_valid_d[s];
      first_cand[s] = top_slc_issue_en && xbar_slc_req_hint[s] && !open_valid_d[s] &&
          free_next && (count_d[s] < COUNT_W'(SRC_DEPTH));
    end
  end

  frb_rr_arb #(
      .N(NUM_SRC)
  ) u_first_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (first_cand),
      .advance(1'b1),
      .grant  (first_pick)
  );

  frb_rr_arb #(
      .N(NUM_SRC)
  ) u_cont_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cont_cand),
      .advance(1'b1),
      .grant  (cont_pick)
  );

  // Register the grants, which drive the ready outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_grant_q <= '0;
      cont_grant_q  <= '0;
    end else begin
      first_grant_q <= first_pick;
      cont_grant_q  <= cont_pick;
    end
  end

  // Link appended ops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (app[s] && (count_q[s] != '0)) begin
          for (int i = 0; i < POOL_SIZE; i++) begin
            if (tail_q[s] == POOL_W'(i)) begin
              next_q[i] <= app_idx[s];
            end
          end
        end
      end
    end
  end

  // Update source lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= '0;
      tail_q       <= '0;
      issue_q      <= '0;
      count_q      <= '0;
      unissued_q   <= '0;
      blocked_q    <= '0;
      wait_wbb_q   <= '0;
      open_valid_q <= '0;
      open_idx_q   <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        // Append and retire
        if (app[s]) begin
          tail_q[s] <= app_idx[s];
        end
        if (app[s] && (count_left[s] == '0)) begin
          head_q[s] <= app_idx[s];
        end else if (t2_retire[s]) begin
          head_q[s] <= retire_next;
        end
        if (app[s] != t2_retire[s]) begin
          count_q[s] <= count_d[s];
        end

        // Issue pointer; a cancel rewinds it to the head
        if (t2_cancel[s]) begin
          issue_q[s]    <= head_q[s];
          unissued_q[s] <= count_q[s] + COUNT_W'(app[s]);
        end else begin
          if (app[s] && (unissued_left[s] == '0)) begin
            issue_q[s] <= app_idx[s];
          end else if (src_issue[s]) begin
            issue_q[s] <= next_of(next_q, issue_q[s]);
          end
          if (app[s] != src_issue[s]) begin
            unissued_q[s] <= app[s] ? unissued_q[s] + 1'b1 : unissued_q[s] - 1'b1;
          end
        end

        // Block a cancelled source until its resource frees
        if (t2_cancel[s]) begin
          blocked_q[s]  <= !t2_wake;
          wait_wbb_q[s] <= tp_pool_t2_wait_wbb;
        end else if (blocked_q[s] && (wait_wbb_q[s] ? wbb_tp_freed : mshr_pool_freed)) begin
          blocked_q[s] <= 1'b0;
        end

        // Hold the entry of a two-flit op between its flits
        open_valid_q[s] <= open_valid_d[s];
        if (first_fire && !first_flit.last && (first_src == src_e'(s))) begin
          open_idx_q[s] <= free_idx;
        end
      end
    end
  end

  // Choose the next op for T0
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      src_ready[s] = (unissued_q[s] != '0) && !blocked_q[s];
    end
  end

  frb_rr_arb #(
      .N(NUM_SRC)
  ) u_issue_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (src_ready),
      .advance(load_fire && !pick_replay && !maint_force),
      .grant  (src_grant)
  );

  assign maint_force = src_ready[SRC_MAINT] && (maint_wait_q == MAINT_CNT_W'(MAINT_SLOT - 1));
  assign t0_take     = t0_valid_q && tp_pool_t0_ready;
  assign t0_drop     = t0_valid_q && !t0_take && !t0_replay_q && t0_cancel;
  assign t0_free     = !t0_valid_q || t0_take;
  assign pick_replay = mshr_pool_replay_valid && !maint_force;
  assign load_fire   = t0_free && top_slc_issue_en && (mshr_pool_replay_valid || (src_ready != '0));

  always_comb begin
    load_onehot = maint_force ? NUM_SRC'(1) << SRC_MAINT : src_grant;
    load_src    = SRC_ING0;
    load_issue  = issue_q[0];
    load_cancel = t2_cancel[0];
    t0_cancel   = t2_cancel[0];
    for (int s = 1; s < NUM_SRC; s++) begin
      if (load_onehot[s]) begin
        load_src    = src_e'(s);
        load_issue  = issue_q[s];
        load_cancel = t2_cancel[s];
      end
      if (t0_src_q == src_e'(s)) begin
        t0_cancel = t2_cancel[s];
      end
    end
  end

  assign load_idx = pick_replay ? mshr_pool_replay_idx : load_issue;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      src_issue[s] = load_fire && !pick_replay && (load_src == src_e'(s));
    end
  end

  // An op loaded as its source cancels is discarded; the cancel rewinds the
  // source, so the op issues again. Leaving the cancel out of the arbiter keeps
  // the late T2 decision off the header RAM address path.
  assign load_stale = load_fire && !pick_replay && load_cancel;

  assign pool_mshr_replay_ready = t0_free && top_slc_issue_en && !maint_force;

  // Load the T0 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t0_valid_q    <= 1'b0;
      t0_idx_q      <= '0;
      t0_src_q      <= SRC_ING0;
      t0_replay_q   <= 1'b0;
      t0_mshr_q     <= '0;
      t0_fill_err_q <= 1'b0;
    end else begin
      if (t0_free) begin
        t0_valid_q <= load_fire && !load_stale;
      end else if (t0_drop) begin
        t0_valid_q <= 1'b0;
      end
      if (load_fire) begin
        t0_idx_q      <= load_idx;
        t0_src_q      <= load_src;
        t0_replay_q   <= pick_replay;
        t0_mshr_q     <= mshr_pool_replay_mshr;
        t0_fill_err_q <= pick_replay && mshr_pool_replay_fill_err;
      end
    end
  end

  // Count issue slots that pass maintenance by
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_wait_q <= '0;
    end else if (load_fire || !src_ready[SRC_MAINT]) begin
      if (!src_ready[SRC_MAINT] || (src_issue[SRC_MAINT])) begin
        maint_wait_q <= '0;
      end else begin
        maint_wait_q <= maint_wait_q + 1'b1;
      end
    end
  end

  // Drive T0; the source comes from the header so replays carry their own
  assign pool_tp_t0_valid    = t0_valid_q;
  assign pool_tp_t0_idx      = t0_idx_q;
  assign pool_tp_t0_src      = t0_hdr.src;
  assign pool_tp_t0_hdr      = t0_hdr.hdr;
  assign pool_tp_t0_replay   = t0_replay_q;
  assign pool_tp_t0_mshr     = t0_mshr_q;
  assign pool_tp_t0_fill_err = t0_fill_err_q;

  // Header RAM, read as the op enters T0, and again in every cycle that T0
  // holds it, because the macros keep read data for one cycle only
  assign hdr_wdata           = HDR_RAM_W'({first_src, first_flit.hdr});
  assign t0_hdr              = entry_hdr_t'(hdr_rdata[$bits(entry_hdr_t)-1:0]);
  assign hdr_re              = t0_free ? load_fire : t0_valid_q;
  assign hdr_raddr           = t0_free ? load_idx : t0_idx_q;

  frb_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(HDR_RAM_W)
  ) u_hdr_ram (
      .clk  (clk),
      .re   (hdr_re),
      .raddr(hdr_raddr),
      .rdata(hdr_rdata),
      .we   (first_fire),
      .waddr(free_idx),
      .wdata(hdr_wdata),
      .wmask('1)
  );

  // Write first flits to bank 0 and second flits to bank 1
  assign wd_we[0]    = first_fire;
  assign wd_waddr[0] = free_idx;
  assign wd_wdata[0] = '{strb: first_flit.strb, data: first_flit.data};
  assign wd_we[1]    = cont_fire;
  assign wd_waddr[1] = cont_idx;
  assign wd_wdata[1] = '{strb: cont_flit.strb, data: cont_flit.data};

  // Track which halves an entry holds, so a one-flit op never shows the
  // stale strobes of an earlier op in its other half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q    <= '0;
      rd_half_valid_q <= '0;
    end else begin
      for (int i = 0; i < POOL_SIZE; i++) begin
        if (first_fire && (free_idx == POOL_W'(i))) begin
          half_valid_q[i] <= HALVES'(1) << first_flit.half;
        end else if (cont_fire && (cont_idx == POOL_W'(i))) begin
          half_valid_q[i][cont_flit.half] <= 1'b1;
        end
      end
      if (da_pool_wd_rd_en) begin
        rd_half_valid_q <= half_valid_of(half_valid_q, da_pool_wd_rd_idx);
      end
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_wd_bank
    frb_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(WD_W)
    ) u_wd_ram (
        .clk  (clk),
        .re   (da_pool_wd_rd_en),
        .raddr(da_pool_wd_rd_idx),
        .rdata(wd_rdata[h]),
        .we   (wd_we[h]),
        .waddr(wd_waddr[h]),
        .wdata(wd_wdata[h]),
        .wmask('1)
    );
  end

  // Return each half from its bank. A one-flit op in the upper half sits in
  // bank 0, so the upper half takes bank 0 when the entry holds no lower half.
  // The select is a flop loaded with the read, so only its 288-bit fan-out
  // tree lies in front of the mux.
  assign wd_upper = rd_half_valid_q[0] ? wd_rdata[1] : wd_rdata[0];

  assign pool_da_wd_data = {wd_upper.data, wd_rdata[0].data};
  assign pool_da_wd_strb = {
    wd_upper.strb & {STRB_W{rd_half_valid_q[1]}}, wd_rdata[0].strb & {STRB_W{rd_half_valid_q[0]}}
  };

endmodule
