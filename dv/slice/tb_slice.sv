// Slice testbench

`timescale 1ns / 1ps

module tb_slice
  import frb_pkg::*;
  import frb_tb_slice_pkg::*;
#(
    parameter int SETS = 64,
    parameter int SLICE_ID = 1
);

  localparam int SET_BITS = $clog2(SETS);
  localparam int TAG_LSB = 2 + SET_BITS;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int INIT_LIMIT = 1024;
  localparam logic [NUM_WAYS-1:0] ALL_WAYS = '1;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // Slice ports
  logic [NUM_SRC-1:0] xbar_slc_req_valid;
  logic [NUM_SRC-1:0] slc_xbar_req_ready;
  req_flit_t [NUM_SRC-1:0] xbar_slc_req_flit;
  logic slc_xbar_rsp_valid;
  logic xbar_slc_rsp_ready;
  rsp_t slc_xbar_rsp;
  logic slc_mif_ar_valid;
  logic mif_slc_ar_ready;
  fill_req_t slc_mif_ar;
  logic mif_slc_r_valid;
  fill_beat_t mif_slc_r;
  logic slc_mif_aw_valid;
  logic mif_slc_aw_ready;
  wb_req_t slc_mif_aw;
  logic slc_mif_w_valid;
  logic mif_slc_w_ready;
  wb_beat_t slc_mif_w;
  logic mif_slc_b_valid;
  wb_rsp_t mif_slc_b;
  logic [NUM_PARTS-1:0][NUM_WAYS-1:0] regs_slc_way_mask;
  logic slc_top_init_done;
  logic top_slc_issue_en;
  logic [NUM_WBB-1:0] slc_mnt_wbb_busy;
  slice_evt_t slc_regs_evt;

  frb_slice #(
      .SLICE_ID(SLICE_ID),
      .SETS(SETS)
  ) u_slice (
      .clk(clk),
      .rst_n(rst_n),
      .xbar_slc_req_valid(xbar_slc_req_valid),
      .slc_xbar_req_ready(slc_xbar_req_ready),
      .xbar_slc_req_flit(xbar_slc_req_flit),
      .xbar_slc_req_hint(xbar_slc_req_valid),
      .slc_xbar_rsp_valid(slc_xbar_rsp_valid),
      .xbar_slc_rsp_ready(xbar_slc_rsp_ready),
      .slc_xbar_rsp(slc_xbar_rsp),
      .slc_mif_ar_valid(slc_mif_ar_valid),
      .mif_slc_ar_ready(mif_slc_ar_ready),
      .slc_mif_ar(slc_mif_ar),
      .mif_slc_r_valid(mif_slc_r_valid),
      .mif_slc_r(mif_slc_r),
      .slc_mif_aw_valid(slc_mif_aw_valid),
      .mif_slc_aw_ready(mif_slc_aw_ready),
      .slc_mif_aw(slc_mif_aw),
      .slc_mif_w_valid(slc_mif_w_valid),
      .mif_slc_w_ready(mif_slc_w_ready),
      .slc_mif_w(slc_mif_w),
      .mif_slc_b_valid(mif_slc_b_valid),
      .mif_slc_b(mif_slc_b),
      .regs_slc_way_mask(regs_slc_way_mask),
      .slc_top_init_done(slc_top_init_done),
      .top_slc_issue_en(top_slc_issue_en),
      .slc_mnt_wbb_busy(slc_mnt_wbb_busy),
      .slc_regs_evt(slc_regs_evt)
  );

  // Testbench state
  frb_tb_mem mem;
  frb_tb_ref model;
  frb_tb_exact exact;
  frb_tb_op src_q[NUM_SRC][$];
  frb_tb_op cur_op[NUM_SRC];
  int cur_flit[NUM_SRC];
  bit src_hold[NUM_SRC];
  bit src_release_on_issue[NUM_SRC];
  frb_tb_book book;
  int open_ops;
  int max_open_ops;
  int ops_done;
  int ops_since_reset;
  int rsp_errors;
  longint release_cycle;
  bit trace;
  frb_tb_op first_op;
  longint cycle;
  longint last_progress;
  longint max_cycles;
  int errors;
  int rsp_ready_pct;
  int flit_gap_pct;
  int evt_hit;
  int evt_miss;
  int evt_wb;
  int evt_wb_err;
  int evt_fill_err;
  int evt_drop;
  int flush_serial;
  int resets;

  // Report a failed check
  function automatic void fail(input string msg);
    errors++;
    $error("tb_slice @%0d: %s", cycle, msg);
  endfunction

  // Addresses
  function automatic la_t make_la(input int set, input longint tag);
    return frb_tb_data::make_la(SET_BITS, SLICE_ID, set, tag);
  endfunction

  function automatic int set_of(input la_t la);
    return int'(la[TAG_LSB-1:2]);
  endfunction

  function automatic longint err_tag(input longint tag);
    return tag | (64'd1 << (ERR_LA_BIT - TAG_LSB));
  endfunction

  function automatic int ar_count(input la_t la);
    if (mem.ar_per_line.exists(la)) return mem.ar_per_line[la];
    return 0;
  endfunction

  function automatic req_flit_t junk_flit();
    line_t bits;
    bits = random_line();
    return bits[$bits(req_flit_t)-1:0];
  endfunction

  function automatic line_strb_t random_strb();
    return frb_tb_data::random_strb();
  endfunction

  function automatic frb_tb_op new_op(input int src, input op_kind_e kind, input la_t la,
                                      input int part, input line_t data, input line_strb_t strb);
    return book.make_op(src, kind, la, part, data, strb);
  endfunction

  task automatic issue(input int src, input op_kind_e kind, input la_t la, input int part,
                       input line_t data, input line_strb_t strb, output frb_tb_op op);
    op = book.make_op(src, kind, la, part, data, strb);
    src_q[src].push_back(op);
  endtask

  task automatic rd(input int src, input la_t la, input int part, output frb_tb_op op);
    issue(src, OP_READ, la, part, '0, '0, op);
  endtask

  task automatic wr(input int src, input la_t la, input int part, input line_t data,
                    input line_strb_t strb, output frb_tb_op op);
    issue(src, OP_WRITE, la, part, data, strb, op);
  endtask

  task automatic wait_op(input frb_tb_op op, input int limit, input string what);
    int waited;
    waited = 0;
    while (!op.done && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!op.done) fail($sformatf("%s: %s not answered in %0d cycles", what, op.describe(), limit));
  endtask

  task automatic drain();
    while (book.queued_ops > 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic expect_resp(input frb_tb_op op, input axi_resp_e resp, input string what);
    if (!op.done) fail($sformatf("%s: %s not answered", what, op.describe()));
    else if (op.resp != resp) begin
      fail($sformatf(
           "%s: %s answered %s, expected %s", what, op.describe(), op.resp.name(), resp.name()));
    end
  endtask

  task automatic expect_data(input frb_tb_op op, input line_t value, input string what);
    if (op.rdata !== value) begin
      fail($sformatf("%s: %s returned %h, expected %h", what, op.describe(), op.rdata, value));
    end
  endtask

  // Atomic, sketch, stash and maintenance ops
  task automatic amo(input int src, input la_t la, input int part, input amo_op_e amo_op,
                     input int size, input int offset, input bit load, input longint operand,
                     input part_mode_t mode, output frb_tb_op op);
    amo_arg_t arg;
    line_t data;
    line_strb_t strb;
    data = random_line();
    strb = '0;
    for (int k = 0; k < (1 << size); k++) begin
      data[(offset+k)*8+:8] = 8'(operand >> (8 * k));
      strb[offset+k] = 1'b1;
    end
    op = book.make_op(src, OP_ATOMIC, la, part, data, '0);
    op.strb = strb;
    arg = '0;
    arg.mode = mode;
    arg.op = amo_op;
    arg.size = 2'(size);
    arg.load = load;
    arg.offset = LINE_OFF_W'(offset);
    op.arg = ARG_W'(arg);
    src_q[src].push_back(op);
  endtask

  task automatic sketch(input int src, input la_t la, input int part, input part_mode_t mode,
                        input int offset, input int incr, output frb_tb_op op);
    sketch_arg_t arg;
    op = book.make_op(src, OP_SKETCH, la, part, '0, '0);
    arg = '0;
    arg.mode = mode;
    arg.offset = LINE_OFF_W'(offset);
    arg.incr = 17'(incr);
    op.arg = ARG_W'(arg);
    src_q[src].push_back(op);
  endtask

  task automatic stash(input int src, input la_t la, input int part, input line_t data,
                       output frb_tb_op op);
    issue(src, OP_STASH, la, part, data, '1, op);
  endtask

  task automatic maint(input int src, input la_t la, input int part, input maint_op_e mop,
                       output frb_tb_op op);
    maint_arg_t arg;
    op = book.make_op(src, OP_MAINT, la, part, '0, '0);
    arg = '0;
    arg.op = mop;
    op.arg = ARG_W'(arg);
    src_q[src].push_back(op);
  endtask

  task automatic set_mask(input int part, input logic [NUM_WAYS-1:0] mask);
    regs_slc_way_mask[part] <= mask;
    repeat (3) @(posedge clk);
  endtask

  // Read lines of one set one after the other, so the victim order is known
  task automatic read_serial(input int src, input int set, input longint tag0, input int count,
                             input int part);
    frb_tb_op op;
    for (int i = 0; i < count; i++) begin
      rd(src, make_la(set, tag0 + 64'(i)), part, op);
      wait_op(op, WATCHDOG_CYCLES, "serial read");
    end
  endtask

  // Evict every line of a set: 32 misses with the full mask leave none of the old lines
  task automatic evict_set(input int set);
    read_serial(0, set, 64'h20_0000 + 64'(flush_serial) * 32, 2 * NUM_WAYS, 0);
    flush_serial++;
  endtask

  // Clock edge work: watch the ports, then drive the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_slc_issue_en <= 1'b0;
    end else begin
      top_slc_issue_en <= slc_top_init_done;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (slc_xbar_req_ready != '0) fail("request ready asserted in reset");
      if (slc_xbar_rsp_valid || slc_mif_ar_valid || slc_mif_aw_valid || slc_mif_w_valid) begin
        fail("valid output asserted in reset");
      end
      if (slc_top_init_done) fail("init done asserted in reset");
      for (int s = 0; s < NUM_SRC; s++) begin
        xbar_slc_req_valid[s] <= 1'b1;
        xbar_slc_req_flit[s]  <= junk_flit();
      end
      mif_slc_r_valid <= 1'b0;
      mif_slc_b_valid <= 1'b0;
      xbar_slc_rsp_ready <= 1'($urandom_range(1));
      mif_slc_ar_ready <= 1'($urandom_range(1));
      mif_slc_aw_ready <= 1'($urandom_range(1));
      mif_slc_w_ready <= 1'($urandom_range(1));
    end else begin
      observe();
      drive();
    end
  end

  function automatic void observe();
    // Quiet until issue is enabled
    if (!top_slc_issue_en && (slc_xbar_rsp_valid || slc_mif_ar_valid || slc_mif_aw_valid)) begin
      fail("response or memory request before issue enable");
    end

    // Request flits
    for (int s = 0; s < NUM_SRC; s++) begin
      if (xbar_slc_req_valid[s] && slc_xbar_req_ready[s]) flit_accepted(s);
    end

    // Responses
    if (slc_xbar_rsp_valid && xbar_slc_rsp_ready) take_rsp(slc_xbar_rsp);

    // Memory side
    if (trace && slc_mif_ar_valid && mif_slc_ar_ready) begin
      $display("tb_slice @%0d: AR line %h id %0d", cycle, slc_mif_ar.la, slc_mif_ar.id);
    end
    if (trace && slc_mif_aw_valid && mif_slc_aw_ready) begin
      $display("tb_slice @%0d: AW line %h id %0d", cycle, slc_mif_aw.la, slc_mif_aw.id);
    end
    if (trace && slc_mif_w_valid && mif_slc_w_ready) begin
      $display("tb_slice @%0d: W last %0d", cycle, slc_mif_w.last);
    end
    if (trace && mif_slc_b_valid)
      $display("tb_slice @%0d: B id %0d %s", cycle, mif_slc_b.id, mif_slc_b.resp.name());
    if (trace && mif_slc_r_valid) begin
      $display("tb_slice @%0d: R id %0d last %0d %s", cycle, mif_slc_r.id, mif_slc_r.last,
               mif_slc_r.resp.name());
    end
    if (slc_mif_ar_valid && mif_slc_ar_ready) begin
      if (!model.fill_wanted(slc_mif_ar.la) && !exact.fill_wanted(slc_mif_ar.la)) begin
        fail($sformatf("fill of line %h with no open op that needs it", slc_mif_ar.la));
      end
      mem.ar_accept(slc_mif_ar, cycle);
      last_progress = cycle;
    end
    if (slc_mif_aw_valid && mif_slc_aw_ready) begin
      mem.aw_accept(slc_mif_aw, cycle);
      last_progress = cycle;
    end
    if (slc_mif_w_valid && mif_slc_w_ready) begin
      mem.w_accept(slc_mif_w, cycle);
      last_progress = cycle;
    end
    foreach (mem.aws[i]) begin
      if (!slc_mnt_wbb_busy[mem.aws[i].id])
        fail($sformatf("write-back entry %0d not busy", mem.aws[i].id));
    end
    foreach (mem.bq[i]) begin
      if (!slc_mnt_wbb_busy[mem.bq[i].id])
        fail($sformatf("write-back entry %0d not busy", mem.bq[i].id));
    end

    // Event pulses
    if (slc_regs_evt.hit) evt_hit++;
    if (slc_regs_evt.miss) evt_miss++;
    if (slc_regs_evt.wb) evt_wb++;
    if (slc_regs_evt.wb_err) evt_wb_err++;
    if (slc_regs_evt.fill_err) evt_fill_err++;
    if (slc_regs_evt.drop) evt_drop++;

    // Empty masks, for the error check
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (regs_slc_way_mask[p] == '0) model.mask_empty_last[p] = cycle;
      if (regs_slc_way_mask[p] == '0) exact.mask_empty_last[p] = cycle;
    end

    // Watchdog
    if (book.queued_ops > 0 && cycle - last_progress > longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "tb_slice @%0d: watchdog, no progress for %0d cycles with %0d ops open", cycle,
             WATCHDOG_CYCLES, book.queued_ops);
    end
    if (cycle > max_cycles) $fatal(1, "tb_slice @%0d: cycle limit reached", cycle);
  endfunction

  function automatic void flit_accepted(input int s);
    frb_tb_op op;
    op = cur_op[s];
    if (op == null) begin
      fail($sformatf("source %0d flit accepted with no op", s));
      return;
    end
    last_progress = cycle;
    if (cur_flit[s] == 0) begin
      op.first_time = cycle;
      open_ops++;
      if (open_ops > max_open_ops) max_open_ops = open_ops;
    end
    if (cur_flit[s] == op.flits() - 1) begin
      op.in_time = cycle;
      if (exact.owns(op.la)) exact.op_in(op);
      else model.op_in(op);
      cur_op[s] = null;
    end else begin
      cur_flit[s]++;
    end
  endfunction

  function automatic void take_rsp(input rsp_t rsp);
    frb_tb_op op;
    last_progress = cycle;
    if (int'(rsp.dst) >= NUM_SRC) begin
      fail($sformatf("response to destination %0d", rsp.dst));
      return;
    end
    op = book.lookup(rsp);
    if (op == null || op.first_time < 0) begin
      fail($sformatf(
           "%s response to source %0d rd_tag %0d wr_tag %0d with no open op",
           rsp.is_data ? "data" : "ack",
           rsp.dst,
           rsp.rd_tag,
           rsp.wr_tag
           ));
      return;
    end
    if (op.in_time < 0) fail($sformatf("%s answered before its last flit", op.describe()));
    if (rsp.rd_tag != op.rd_tag || rsp.wr_tag != op.wr_tag) begin
      fail($sformatf("%s answered with rd_tag %0d wr_tag %0d", op.describe(), rsp.rd_tag, rsp.wr_tag
           ));
    end
    if (rsp.resp != RESP_OKAY) rsp_errors++;
    if (rsp.is_data && op.kind == OP_ATOMIC) begin
      // An AtomicLoad answers with one beat, the old half that holds its operand
      if (!op.wants_data()) fail($sformatf("%s answered with data", op.describe()));
      if (rsp.half != op.offset() >> (LINE_OFF_W - 1) || !rsp.last) begin
        fail($sformatf("%s data beat has half %0d last %0d", op.describe(), rsp.half, rsp.last));
      end
      op.rsp_time = cycle;
      op.resp = rsp.resp;
      op.rdata[rsp.half*DATA_W+:DATA_W] = rsp.data;
      complete(op);
    end else if (rsp.is_data) begin
      if (op.kind != OP_READ) fail($sformatf("%s answered with data", op.describe()));
      if (rsp.half != op.beats[0] || rsp.last != (op.beats == HALVES - 1)) begin
        fail($sformatf(
             "%s data beat %0d has half %0d last %0d", op.describe(), op.beats, rsp.half, rsp.last
             ));
      end
      if (op.beats == 0) begin
        op.rsp_time = cycle;
        op.resp = rsp.resp;
      end else if (rsp.resp != op.resp) begin
        fail($sformatf(
             "%s beats answered %s then %s", op.describe(), op.resp.name(), rsp.resp.name()));
        if (rsp.resp != RESP_OKAY) op.resp = rsp.resp;
      end
      op.rdata[rsp.half*DATA_W+:DATA_W] = rsp.data;
      op.beats++;
      if (op.beats == HALVES) complete(op);
    end else begin
      if (op.wants_data()) fail($sformatf("%s answered with an ack", op.describe()));
      op.rsp_time = cycle;
      op.resp = rsp.resp;
      complete(op);
    end
  endfunction

  function automatic void complete(input frb_tb_op op);
    op.done = 1;
    open_ops--;
    book.release_op(op);
    ops_done++;
    if (op.kind != OP_MAINT) ops_since_reset++;
    if (exact.owns(op.la)) exact.op_done(op, cycle);
    else model.op_done(op, cycle);
  endfunction

  function automatic void drive();
    fill_beat_t beat;
    frb_tb_rd rd_pick;
    wb_rsp_t b;
    frb_tb_wb wb_pick;
    bit offer;

    // Sources
    for (int s = 0; s < NUM_SRC; s++) begin
      if (xbar_slc_req_valid[s] && !slc_xbar_req_ready[s] && cur_op[s] != null) continue;
      if (src_release_on_issue[s] && slc_top_init_done && !top_slc_issue_en) begin
        src_hold[s] = 0;
        src_release_on_issue[s] = 0;
        release_cycle = cycle;
        offer = 1;
      end else begin
        offer = ($urandom_range(99) >= flit_gap_pct);
      end
      if (cur_op[s] == null && offer && !src_hold[s] && src_q[s].size() > 0 && book.assign_tag(
              src_q[s][0]
          )) begin
        cur_op[s]   = src_q[s].pop_front();
        cur_flit[s] = 0;
      end
      if (cur_op[s] != null && offer && !src_hold[s]) begin
        xbar_slc_req_valid[s] <= 1'b1;
        xbar_slc_req_flit[s]  <= cur_op[s].flit(cur_flit[s]);
      end else begin
        xbar_slc_req_valid[s] <= 1'b0;
        xbar_slc_req_flit[s]  <= junk_flit();
      end
    end

    // Response backpressure
    xbar_slc_rsp_ready <= ($urandom_range(99) < rsp_ready_pct);

    // Memory
    mif_slc_ar_ready <= ($urandom_range(99) < mem.ar_ready_pct);
    mif_slc_aw_ready <= ($urandom_range(99) < mem.aw_ready_pct);
    mif_slc_w_ready <= ($urandom_range(99) < mem.w_ready_pct);
    if (mem.next_r(cycle, beat, rd_pick)) begin
      mif_slc_r_valid <= 1'b1;
      mif_slc_r <= beat;
      last_progress = cycle;
      if (rd_pick.beat == HALVES && rd_pick.err != 0) begin
        if (exact.owns(rd_pick.la)) exact.fill_error(rd_pick.la, cycle);
        else model.fill_error(rd_pick.la, cycle);
      end
    end else begin
      mif_slc_r_valid <= 1'b0;
      mif_slc_r <= fill_beat_t'(junk_flit());
    end
    if (mem.next_b(cycle, b, wb_pick)) begin
      mif_slc_b_valid <= 1'b1;
      mif_slc_b <= b;
      last_progress = cycle;
      if (wb_pick.err && exact.owns(wb_pick.la)) exact.poison(wb_pick.la);
      else if (wb_pick.err) model.poison(wb_pick.la);
    end else begin
      mif_slc_b_valid <= 1'b0;
      mif_slc_b <= wb_rsp_t'($urandom);
    end
  endfunction

  // Handshake rules at the slice outputs
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      slc_xbar_rsp_valid && !xbar_slc_rsp_ready |=> slc_xbar_rsp_valid && $stable(
      slc_xbar_rsp
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      slc_mif_ar_valid && !mif_slc_ar_ready |=> slc_mif_ar_valid && $stable(
      slc_mif_ar
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      slc_mif_aw_valid && !mif_slc_aw_ready |=> slc_mif_aw_valid && $stable(
      slc_mif_aw
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      slc_mif_w_valid && !mif_slc_w_ready |=> slc_mif_w_valid && $stable(
      slc_mif_w
  ));

  // Reset and the walk
  // Assert reset between edges, so no transfer is half seen, and release it on an edge
  task automatic apply_reset(input int length);
    @(negedge clk);
    rst_n = 1'b0;

    // Memory responses fall with reset, as the memory interface drops them
    mif_slc_r_valid = 1'b0;
    mif_slc_b_valid = 1'b0;
    for (int s = 0; s < NUM_SRC; s++) begin
      src_q[s].delete();
      cur_op[s] = null;
    end
    open_ops = 0;
    book.clear();
    mem.reset();
    model.reset();
    exact.reset();
    mem.n_ar = 0;
    mem.n_aw = 0;
    mem.n_fill_err = 0;
    mem.n_wb_err = 0;
    evt_hit = 0;
    evt_miss = 0;
    evt_wb = 0;
    evt_wb_err = 0;
    evt_fill_err = 0;
    evt_drop = 0;
    ops_since_reset = 0;
    resets++;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // The walk must end within the specification's 1,024 cycles
  task automatic wait_issue();
    int waited;
    waited = 0;
    while (!slc_top_init_done && waited < INIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!slc_top_init_done) $fatal(1, "tb_slice: reset walk did not end in %0d cycles", waited);
    while (!top_slc_issue_en) @(posedge clk);
    $display("tb_slice @%0d: reset walk done", cycle);
  endtask

  // Random traffic over a pool of lines
  la_t pool[$];
  int src_mask;
  int rd_pct;
  int op_rate_pct;
  int part_weight[NUM_PARTS];
  int mask_churn;
  longint reset_at;

  task automatic build_pool(input int n_sets, input int n_tags, input int err_pct);
    int set;
    longint tag;
    pool.delete();
    for (int i = 0; i < n_sets; i++) begin
      set = (i * (SETS / n_sets) + 3) % SETS;
      for (int t = 0; t < n_tags; t++) begin
        tag = 64'h100 + 64'(t);
        if (err_pct > 0 && t % 8 == 7) tag = err_tag(tag);
        pool.push_back(make_la(set, tag));
      end
    end
  endtask

  function automatic int pick_part();
    int total;
    int pick;
    total = 0;
    foreach (part_weight[p]) total += part_weight[p];
    pick = $urandom_range(total - 1);
    foreach (part_weight[p]) begin
      if (pick < part_weight[p]) return p;
      pick -= part_weight[p];
    end
    return 0;
  endfunction

  function automatic frb_tb_op random_op(input int src);
    la_t la;
    la = pool[$urandom_range(pool.size()-1)];
    if ($urandom_range(99) < rd_pct) return new_op(src, OP_READ, la, pick_part(), '0, '0);
    return new_op(src, OP_WRITE, la, pick_part(), random_line(), random_strb());
  endfunction

  function automatic logic [NUM_WAYS-1:0] random_mask();
    case ($urandom_range(
        5
    ))
      0: return 16'h00ff;
      1: return 16'hff00;
      2: return NUM_WAYS'(16'h3 << (2 * $urandom_range(7)));
      3: return NUM_WAYS'(16'h1 << $urandom_range(15));
      4: return NUM_WAYS'($urandom);
      default: return ALL_WAYS;
    endcase
  endfunction

  task automatic run_random(input int n_ops);
    int made;
    made = 0;
    $display("tb_slice @%0d: random traffic, %0d ops over %0d lines", cycle, n_ops, pool.size());
    while (made < n_ops) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (!src_mask[s] || src_q[s].size() >= 4 || $urandom_range(99) >= op_rate_pct) continue;
        src_q[s].push_back(random_op(s));
        made++;
        if (made % 1000 == 0) begin
          $display("tb_slice @%0d: %0d ops issued, %0d answered", cycle, made, ops_done);
        end
      end
      if (mask_churn > 0 && $urandom_range(mask_churn - 1) == 0) begin
        regs_slc_way_mask[$urandom_range(NUM_PARTS-1, 1)] <= random_mask();
      end
      if (reset_at > 0 && cycle >= reset_at) begin
        $display("tb_slice @%0d: reset in mid-traffic, %0d ops open", cycle, book.queued_ops);
        reset_at = 0;
        apply_reset($urandom_range(8, 1));
        wait_issue();
      end
      @(posedge clk);
    end
    drain();
  endtask

  // Evict every written line and compare memory with the reference
  task automatic flush_and_check();
    int sets[int];
    frb_tb_op last[int];
    int count[int];
    int busy;
    frb_tb_op op;
    longint tag;
    int waited;
    drain();
    for (int p = 0; p < NUM_PARTS; p++) regs_slc_way_mask[p] <= ALL_WAYS;
    repeat (4) @(posedge clk);
    foreach (model.lines[la]) sets[set_of(la)] = 1;
    foreach (exact.value[la]) sets[set_of(la)] = 1;
    $display("tb_slice @%0d: flushing %0d sets", cycle, sets.size());
    foreach (sets[s]) count[s] = 0;
    busy = 1;
    while (busy != 0) begin
      busy = 0;
      foreach (sets[s]) begin
        if (count[s] < 2 * NUM_WAYS) begin
          busy = 1;
          if (!last.exists(s) || last[s].done) begin
            tag = 64'h20_0000 + 64'(flush_serial) * 32 + 64'(count[s]);
            rd(count[s] % 2, make_la(s, tag), 0, op);
            last[s] = op;
            count[s]++;
          end
        end
      end
      @(posedge clk);
    end
    flush_serial++;
    drain();
    waited = 0;
    while (!mem.idle() && waited < WATCHDOG_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (!mem.idle()) fail("memory transfers still open after the flush");
    repeat (20) @(posedge clk);
    if (slc_mnt_wbb_busy != '0)
      fail($sformatf("write-back entries %b busy when idle", slc_mnt_wbb_busy));
    void'(model.check_memory());
    void'(exact.check_memory());
  endtask

  task automatic finish();
    flush_and_check();

    // Event counts against what the memory saw
    if (evt_wb != mem.n_aw)
      fail($sformatf("%0d write-back events for %0d write-backs", evt_wb, mem.n_aw));
    if (evt_wb_err != mem.n_wb_err) begin
      fail($sformatf(
           "%0d write-back error events for %0d failed write-backs", evt_wb_err, mem.n_wb_err));
    end
    if (evt_fill_err != mem.n_fill_err) begin
      fail($sformatf("%0d fill error events for %0d failed fills", evt_fill_err, mem.n_fill_err));
    end
    if (evt_miss < mem.n_ar) fail($sformatf("%0d miss events for %0d fills", evt_miss, mem.n_ar));
    if (evt_drop != exact.sketch_drops) begin
      fail($sformatf("%0d drop events for %0d sketch updates answered SLVERR", evt_drop,
                     exact.sketch_drops));
    end
    if (evt_hit + evt_miss != ops_since_reset) begin
      fail($sformatf("%0d hit and %0d miss events for %0d ops", evt_hit, evt_miss, ops_since_reset
           ));
    end

    errors += mem.errors + model.errors + exact.errors;
    $display("tb_slice @%0d: %0d ops answered, %0d reads checked, %0d fills, %0d write-backs",
             cycle, ops_done, model.reads_checked, mem.n_ar, mem.n_aw);
    $display("tb_slice: most ops open %0d, most fills in flight %0d, most write-backs %0d",
             max_open_ops, mem.max_rd_inflight, mem.max_wb_inflight);
    $display("tb_slice: %0d hit and %0d miss events, %0d ambiguous bytes", evt_hit, evt_miss,
             model.bytes_ambiguous);
    $display("tb_slice: %0d error responses, %0d failed fills, %0d failed write-backs", rsp_errors,
             mem.n_fill_err, mem.n_wb_err);
    $display("tb_slice: %0d exact reads and %0d updates checked, %0d sketch drops, %0d atomic errors",
             exact.reads_checked, exact.updates_checked, exact.sketch_drops, exact.amo_errors);
    if (model.reads_checked + exact.reads_checked == 0) fail("no read was checked");
    if (errors != 0) $fatal(1, "tb_slice: FAIL with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  endtask

  `include "tb_slice_tests.svh"
  `include "tb_slice_amo_tests.svh"

  // Test selection
  initial begin
    string test;
    int n_ops;
    int n_sets;
    int n_tags;
    int err_pct;
    int empty_pct;

    mem = new();
    model = new(mem);
    exact = new(mem);
    book = new();
    errors = 0;
    cycle = 0;
    last_progress = 0;
    flush_serial = 0;
    // Give the asynchronous reset a falling edge, whatever the start state
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    xbar_slc_req_valid = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      regs_slc_way_mask[p] = ALL_WAYS;
    end

    if (!$value$plusargs("test=%s", test)) test = "random";
    trace = $test$plusargs("trace");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("rsp_ready_pct=%d", rsp_ready_pct)) rsp_ready_pct = 80;
    if (!$value$plusargs("flit_gap_pct=%d", flit_gap_pct)) flit_gap_pct = 10;
    if (!$value$plusargs("lat_min=%d", mem.lat_min)) mem.lat_min = 1;
    if (!$value$plusargs("lat_max=%d", mem.lat_max)) mem.lat_max = 30;
    if (!$value$plusargs("mem_ready_pct=%d", mem.ar_ready_pct)) mem.ar_ready_pct = 80;
    mem.aw_ready_pct = mem.ar_ready_pct;
    mem.w_ready_pct  = mem.ar_ready_pct;
    if (!$value$plusargs("gap_pct=%d", mem.gap_pct)) mem.gap_pct = 10;
    if (!$value$plusargs("interleave_pct=%d", mem.interleave_pct)) mem.interleave_pct = 0;
    if (!$value$plusargs("ops=%d", n_ops)) n_ops = 3000;
    if (!$value$plusargs("sets=%d", n_sets)) n_sets = 4;
    if (!$value$plusargs("tags=%d", n_tags)) n_tags = 24;
    if (!$value$plusargs("srcs=%d", src_mask)) src_mask = 3;
    if (!$value$plusargs("rd_pct=%d", rd_pct)) rd_pct = 50;
    if (!$value$plusargs("rate_pct=%d", op_rate_pct)) op_rate_pct = 50;
    if (!$value$plusargs("err_pct=%d", err_pct)) err_pct = 0;
    if (!$value$plusargs("empty_pct=%d", empty_pct)) empty_pct = 0;
    if (!$value$plusargs("mask_churn=%d", mask_churn)) mask_churn = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    mem.fill_err_pct = err_pct;
    mem.wb_err_pct = err_pct;
    part_weight = '{40, 15, 15, 10, 5, 0, 10, 5};
    part_weight[5] = empty_pct;
    $display("tb_slice: test %s, %0d sets, slice %0d", test, SETS, SLICE_ID);

    // Reset with ops offered, which must not be taken
    if (test == "first_cycle") begin
      src_hold[0] = 1;
      src_release_on_issue[0] = 1;
    end
    repeat (2) @(posedge clk);
    apply_reset(6);
    if (test == "first_cycle") test_first_cycle_setup();
    wait_issue();

    case (test)
      "smoke": test_smoke();
      "hit_refill": test_hit_refill();
      "write_evict": test_write_evict();
      "wb_order": test_wb_order();
      "parked_writes": test_parked_writes();
      "two_way_pending": test_two_way_pending();
      "mshr_full": test_mshr_full();
      "wbb_full": test_wbb_full();
      "pool_full": test_pool_full();
      "empty_mask": test_empty_mask();
      "fill_err": test_fill_err();
      "wb_err": test_wb_err();
      "mask_narrow": test_mask_narrow();
      "part_isolate": test_part_isolate();
      "first_cycle": test_first_cycle();
      "pm_m1": test_pm_m1();
      "pm_m2": test_pm_m2();
      "pm_p147": test_pm_p147();
      "pm_p3": test_pm_p3();
      "pm_p9": test_pm_p9();
      "pm_p2": test_pm_p2();
      "pm_p5": test_pm_p5();
      "pm_p12": test_pm_p12();
      "amo_lanes": test_amo_lanes();
      "sketch_lanes": test_sketch_lanes();
      "amo_examples": test_amo_examples();
      "amo_carried_mode": test_amo_carried_mode();
      "cb_displace": test_cb_displace();
      "cb_victim": test_cb_victim();
      "cb_fill_err": test_cb_fill_err();
      "cb_hot_line": test_cb_hot_line();
      "pm_cb_inval": test_pm_cb_inval();
      "pm_cb_clean": test_pm_cb_clean();
      "pm_cb_maint_pending": test_pm_cb_maint_pending();
      "pm_cb_evict": test_pm_cb_evict();
      "pm_cb_clean_victim": test_pm_cb_clean_victim();
      "cb_random": run_cb_random(n_ops, n_sets, err_pct);
      "random": begin
        regs_slc_way_mask[1] <= 16'h00ff;
        regs_slc_way_mask[2] <= 16'hff00;
        regs_slc_way_mask[3] <= 16'h0300;
        regs_slc_way_mask[4] <= 16'h0f0f;
        regs_slc_way_mask[5] <= (empty_pct > 0) ? '0 : ALL_WAYS;
        regs_slc_way_mask[6] <= 16'h8001;
        build_pool(n_sets, n_tags, err_pct);
        run_random(n_ops);
      end
      default: $fatal(1, "tb_slice: unknown test %s", test);
    endcase
    finish();
  end

endmodule

