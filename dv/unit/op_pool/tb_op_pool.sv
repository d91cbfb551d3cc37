// Op pool unit testbench

module tb_op_pool;
  import frb_pkg::*;

  localparam int OPS_PER_SRC = 300;
  localparam int MAX_CYCLES = 100000;
  localparam int RATE_WARMUP = 20;
  localparam int RATE_MIN_WINDOW = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic      [    NUM_SRC-1:0] req_valid;
  logic      [    NUM_SRC-1:0] req_ready;
  req_flit_t [    NUM_SRC-1:0] req_flit;
  logic                        issue_en;
  logic                        t0_valid;
  logic                        t0_ready;
  logic      [     POOL_W-1:0] t0_idx;
  src_e                        t0_src;
  op_hdr_t                     t0_hdr;
  logic                        t0_replay;
  logic      [     MSHR_W-1:0] t0_mshr;
  logic                        t0_fill_err;
  logic                        t2_valid;
  logic      [     POOL_W-1:0] t2_idx;
  src_e                        t2_src;
  logic                        t2_replay;
  logic                        t2_cancel;
  logic                        t2_wait_wbb;
  logic                        mshr_freed;
  logic                        wbb_freed;
  logic                        replay_valid;
  logic                        replay_ready;
  logic      [     POOL_W-1:0] replay_idx;
  logic      [     MSHR_W-1:0] replay_mshr;
  logic                        replay_fill_err;
  logic                        wd_rd_en;
  logic      [     POOL_W-1:0] wd_rd_idx;
  logic      [     LINE_W-1:0] wd_data;
  logic      [LINE_STRB_W-1:0] wd_strb;
  logic                        done_valid;
  logic      [     POOL_W-1:0] done_idx;

  frb_op_pool u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .xbar_slc_req_valid       (req_valid),
      .slc_xbar_req_ready       (req_ready),
      .xbar_slc_req_flit        (req_flit),
      .xbar_slc_req_hint        (req_valid),
      .top_slc_issue_en         (issue_en),
      .pool_tp_t0_valid         (t0_valid),
      .tp_pool_t0_ready         (t0_ready),
      .pool_tp_t0_idx           (t0_idx),
      .pool_tp_t0_src           (t0_src),
      .pool_tp_t0_hdr           (t0_hdr),
      .pool_tp_t0_replay        (t0_replay),
      .pool_tp_t0_mshr          (t0_mshr),
      .pool_tp_t0_fill_err      (t0_fill_err),
      .tp_pool_t2_valid         (t2_valid),
      .tp_pool_t2_idx           (t2_idx),
      .tp_pool_t2_src           (t2_src),
      .tp_pool_t2_replay        (t2_replay),
      .tp_pool_t2_cancel        (t2_cancel),
      .tp_pool_t2_wait_wbb      (t2_wait_wbb),
      .mshr_pool_freed          (mshr_freed),
      .wbb_tp_freed             (wbb_freed),
      .mshr_pool_replay_valid   (replay_valid),
      .pool_mshr_replay_ready   (replay_ready),
      .mshr_pool_replay_idx     (replay_idx),
      .mshr_pool_replay_mshr    (replay_mshr),
      .mshr_pool_replay_fill_err(replay_fill_err),
      .da_pool_wd_rd_en         (wd_rd_en),
      .da_pool_wd_rd_idx        (wd_rd_idx),
      .pool_da_wd_data          (wd_data),
      .pool_da_wd_strb          (wd_strb),
      .da_pool_done_valid       (done_valid),
      .da_pool_done_idx         (done_idx)
  );

  // Ops are named by source and sequence number, carried in arg
  typedef struct {
    op_hdr_t                hdr;
    logic [LINE_W-1:0]      data;
    logic [LINE_STRB_W-1:0] strb;
    int                     half;
  } op_t;

  typedef struct packed {
    logic              valid;
    logic              replay;
    logic [POOL_W-1:0] idx;
    src_e              src;
    op_hdr_t           hdr;
  } stage_t;

  typedef struct {
    int idx;
    int src;
    int seq;
    int wait_cycles;
  } data_job_t;

  typedef struct {
    int src;
    int seq;
    int mshr;
    bit fill_err;
  } parked_t;

  op_t                     ops                   [  NUM_SRC] [OPS_PER_SRC];
  int                      send_seq              [  NUM_SRC];
  int                      send_half             [  NUM_SRC];
  int                      retire_seq            [  NUM_SRC];
  int                      live_src              [POOL_SIZE];
  int                      live_seq              [POOL_SIZE];
  bit                      live                  [POOL_SIZE];
  bit                      parked_entry          [POOL_SIZE];
  int                      park_mshr             [POOL_SIZE];
  bit                      park_fill_err         [POOL_SIZE];
  data_job_t               data_jobs             [        $];
  int                      parked                [        $];
  data_job_t               read_job;
  int                      read_stage;

  int                      errors = 0;
  int                      done_count = 0;
  int                      cancels = 0;
  int                      parks = 0;
  int                      replays = 0;
  int                      maint_forced = 0;
  int                      stale_loads = 0;
  int                      dual_accepts = 0;
  int                      park_percent = 20;
  int                      cancel_percent = 12;
  int                      hold_percent = 10;
  int                      replay_percent = 25;
  int                      replay_burst = 1;
  int                      bubble_percent = 0;
  int                      solo_src = -1;
  int                      active_srcs = NUM_SRC;
  logic      [NUM_SRC-1:0] active_mask = '1;
  int                      rate_test = 0;
  int                      data_pipe = 0;
  int                      data_wait_max = 6;
  int                      rate_warm = 0;
  int                      rate_cycles = 0;
  int                      rate_flits = 0;
  bit                      pipe_valid            [        2];
  data_job_t               pipe_job              [        2];
  int                      cycle = 0;
  int                      solo_flits = 0;
  int                      solo_taken = 0;
  int                      solo_first = -1;
  int                      solo_last = -1;
  logic                    advance;
  logic                    bubble;
  bit                      bursting;
  int                      quiet_cycles;
  int                      parked_before = 0;

  stage_t                  t1_q;
  stage_t                  t2_q;
  int                      t2_roll;
  logic      [NUM_SRC-1:0] want_q;

  task automatic fail(input string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endtask

  function automatic op_t make_op(input int src, input int seq);
    op_t op;
    op.hdr        = '0;
    op.hdr.la     = LA_W'({$urandom(), $urandom()});
    op.hdr.part   = 3'($urandom());
    op.hdr.rd_tag = 5'($urandom());
    op.hdr.wr_tag = 4'($urandom());
    op.hdr.arg    = {8'(src), 24'(seq)};
    op.hdr.kind   = ($urandom_range(0, 1) == 0) ? OP_READ : OP_WRITE;
    if (src == SRC_MAINT) begin
      op.hdr.kind = OP_MAINT;
    end
    if (rate_test != 0) begin
      op.hdr.kind = (src == SRC_SKETCH) ? OP_SKETCH : OP_WRITE;
    end
    op.hdr.full = (op.hdr.kind == OP_WRITE) && ($urandom_range(0, 1) == 0);
    for (int w = 0; w < LINE_W / 32; w++) begin
      op.data[w*32+:32] = $urandom();
    end
    op.strb = {$urandom(), $urandom()};
    op.half = (op.hdr.kind == OP_WRITE) ? 0 : $urandom_range(0, 1);
    return op;
  endfunction

  // Present flits, half 0 then half 1 for writes
  always @* begin
    for (int s = 0; s < NUM_SRC; s++) begin
      req_flit[s]  = '0;
      req_valid[s] = rst_n && want_q[s] && (send_seq[s] < OPS_PER_SRC);
      if (send_seq[s] < OPS_PER_SRC) begin
        req_flit[s].hdr  = ops[s][send_seq[s]].hdr;
        req_flit[s].half = 1'(send_half[s]);
        req_flit[s].last = (ops[s][send_seq[s]].hdr.kind != OP_WRITE) || (send_half[s] == 1);
        req_flit[s].data = ops[s][send_seq[s]].data[send_half[s]*DATA_W+:DATA_W];
        req_flit[s].strb = ops[s][send_seq[s]].strb[send_half[s]*STRB_W+:STRB_W];
      end
    end
  end

  // Advance sources, holding each flit until it is taken
  always @(posedge clk) begin
    for (int s = 0; s < NUM_SRC; s++) begin
      if (!req_valid[s] || req_ready[s]) begin
        want_q[s] <= active_mask[s] &&
            ((solo_src >= 0) || (rate_test != 0) || ($urandom_range(0, 3) != 0));
      end
      if (req_valid[s] && req_ready[s]) begin
        if (req_flit[s].last) begin
          send_seq[s]  <= send_seq[s] + 1;
          send_half[s] <= (send_seq[s] + 1 < OPS_PER_SRC) ? ops[s][send_seq[s]+1].half : 0;
        end else begin
          send_half[s] <= 1;
        end
      end
    end
  end

  // Model the tag pipeline: T2 retires, parks or cancels, and a cancel kills
  // the source's ops in T0 and T1. In a bubble the pipeline moves on without
  // taking the op at T0, as it does behind a tag write.
  always @* begin
    t0_ready    = advance && !bubble;
    t2_valid    = t2_q.valid && advance;
    t2_idx      = t2_q.idx;
    t2_src      = t2_q.src;
    t2_replay   = t2_q.replay;
    t2_cancel   = !t2_q.replay && (t2_roll < cancel_percent);
    t2_wait_wbb = (t2_roll % 2) == 1;
  end

  // Time a lone source's flits up to its per-source cap
  always @(posedge clk) begin
    cycle++;
    if (solo_src >= 0 && req_valid[solo_src] && req_ready[solo_src] &&
        send_seq[solo_src] < 16) begin
      if (solo_first < 0) begin
        solo_first = cycle;
      end
      solo_last = cycle;
      solo_taken++;
    end
  end

  // Count the flits taken while every streaming source still has ops to send
  always @(posedge clk) begin
    if (rate_test != 0 && issue_en && rst_n) begin
      bit streaming;
      streaming = 1'b1;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (active_mask[s] && send_seq[s] >= OPS_PER_SRC) begin
          streaming = 1'b0;
        end
      end
      if (streaming && rate_warm < RATE_WARMUP) begin
        rate_warm++;
      end else if (streaming) begin
        rate_cycles++;
        rate_flits += $countones(req_valid & req_ready);
      end
    end
  end

  always @(posedge clk) begin
    advance    <= ($urandom_range(0, 99) >= hold_percent);
    bubble     <= ($urandom_range(0, 99) < bubble_percent);
    t2_roll    <= $urandom_range(0, 99);
    mshr_freed <= ($urandom_range(0, 19) == 0);
    wbb_freed  <= ($urandom_range(0, 19) == 0);
    if (u_dut.maint_force) begin
      maint_forced++;
    end
    if (u_dut.load_stale) begin
      stale_loads++;
    end
    if (u_dut.first_fire && u_dut.cont_fire) begin
      dual_accepts++;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_q <= '0;
      t2_q <= '0;
    end else if (advance) begin
      bit kill;
      kill = t2_valid && t2_cancel;

      // Check the op taken at T0
      if (t0_valid && t0_ready) begin
        int src;
        int seq;
        src = int'(t0_hdr.arg[31:24]);
        seq = int'(t0_hdr.arg[23:0]);
        if (src >= NUM_SRC || seq >= OPS_PER_SRC) begin
          fail("T0 header garbled");
        end else if (t0_hdr != ops[src][seq].hdr || t0_src != src_e'(src)) begin
          fail($sformatf("T0 header of entry %0d does not match op %0d.%0d", t0_idx, src, seq));
        end
        if (t0_replay != parked_entry[t0_idx]) begin
          fail($sformatf(
               "entry %0d replay flag %0b, parked %0b", t0_idx, t0_replay, parked_entry[t0_idx]));
        end
        if (t0_replay && (t0_mshr != 4'(park_mshr[t0_idx]) ||
                          t0_fill_err != park_fill_err[t0_idx])) begin
          fail("replay MSHR or fill error not passed to T0");
        end
        if (!t0_replay && t0_fill_err) begin
          fail("fill error on a new op");
        end
      end

      t1_q <= '{
          valid: t0_valid && t0_ready && !(kill && !t0_replay && t0_src == t2_q.src),
          replay: t0_replay,
          idx: t0_idx,
          src: t0_src,
          hdr: t0_hdr
      };
      t2_q <= t1_q;
      if (kill && t1_q.valid && !t1_q.replay && t1_q.src == t2_q.src) begin
        t2_q.valid <= 1'b0;
      end

      // Decide at T2
      if (t2_valid) begin
        int src;
        int seq;
        src = int'(t2_q.hdr.arg[31:24]);
        seq = int'(t2_q.hdr.arg[23:0]);
        if (!t2_q.replay && seq != retire_seq[src]) begin
          fail($sformatf(
               "source %0d reached T2 with op %0d, expected %0d", src, seq, retire_seq[src]));
        end
        if (t2_cancel) begin
          cancels++;
        end else begin
          if (!t2_q.replay) begin
            retire_seq[src]++;
          end
          if (!t2_q.replay && t2_roll >= 100 - park_percent) begin
            parked.push_back(int'(t2_q.idx));
            parked_entry[t2_q.idx] = 1'b1;
            parks++;
          end else begin
            data_jobs.push_back('{int'(t2_q.idx), src, seq, $urandom_range(0, data_wait_max)});
            parked_entry[t2_q.idx] = 1'b0;
            if (t2_q.replay) begin
              replays++;
            end
          end
        end
      end
    end
  end

  // Model the MSHRs: replay parked ops in order, in bursts of at least
  // replay_burst ops once that many are parked, or after a quiet spell
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid <= 1'b0;
      bursting     <= 1'b0;
      quiet_cycles <= 0;
    end else begin
      quiet_cycles <= (parked.size() == parked_before) ? quiet_cycles + 1 : 0;
      parked_before = parked.size();
      if (parked.size() >= replay_burst || quiet_cycles > 40) begin
        bursting <= 1'b1;
      end else if (parked.size() == 0) begin
        bursting <= 1'b0;
      end
      if (replay_valid && replay_ready) begin
        replay_valid <= 1'b0;
      end
      if ((!replay_valid || replay_ready) && parked.size() > 0 && bursting && $urandom_range(
              0, 99
          ) < replay_percent) begin
        int idx;
        idx                = parked.pop_front();
        park_mshr[idx]     = $urandom_range(0, NUM_MSHRS - 1);
        park_fill_err[idx] = 1'($urandom());
        replay_valid    <= 1'b1;
        replay_idx      <= POOL_W'(idx);
        replay_mshr     <= MSHR_W'(park_mshr[idx]);
        replay_fill_err <= park_fill_err[idx];
      end
    end
  end

  // Check the write data that the pool returns for one op
  task automatic check_data(input data_job_t job);
    op_t op;
    op = ops[job.src][job.seq];
    if (op.hdr.kind == OP_WRITE) begin
      if (wd_data != op.data || wd_strb != op.strb) begin
        fail($sformatf("write data of op %0d.%0d", job.src, job.seq));
      end
    end else if (wd_data[op.half*DATA_W+:DATA_W] != op.data[op.half*DATA_W+:DATA_W] ||
                 wd_strb[op.half*STRB_W+:STRB_W] != op.strb[op.half*STRB_W+:STRB_W] ||
                 wd_strb[(1-op.half)*STRB_W+:STRB_W] != '0) begin
      fail($sformatf("one-flit data of op %0d.%0d", job.src, job.seq));
    end
  endtask

  // Model the data stage: read the write data, check it, free the entry. It
  // takes one op every three cycles, or one a cycle when pipelined.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_rd_en   <= 1'b0;
      done_valid <= 1'b0;
      read_stage <= 0;
      pipe_valid[0] = 1'b0;
      pipe_valid[1] = 1'b0;
    end else if (data_pipe != 0) begin
      wd_rd_en   <= 1'b0;
      done_valid <= 1'b0;
      if (pipe_valid[1]) begin
        check_data(pipe_job[1]);
        done_valid <= 1'b1;
        done_idx   <= POOL_W'(pipe_job[1].idx);
        done_count++;
      end
      pipe_valid[1] = pipe_valid[0];
      pipe_job[1]   = pipe_job[0];
      pipe_valid[0] = 1'b0;
      if (data_jobs.size() > 0) begin
        if (data_jobs[0].wait_cycles > 0) begin
          data_jobs[0].wait_cycles--;
        end else begin
          pipe_job[0]   = data_jobs.pop_front();
          pipe_valid[0] = 1'b1;
          wd_rd_en  <= 1'b1;
          wd_rd_idx <= POOL_W'(pipe_job[0].idx);
        end
      end
    end else begin
      wd_rd_en   <= 1'b0;
      done_valid <= 1'b0;
      if (read_stage == 2) begin
        check_data(read_job);
        done_valid <= 1'b1;
        done_idx   <= POOL_W'(read_job.idx);
        done_count++;
        read_stage <= 0;
      end else if (read_stage == 1) begin
        read_stage <= 2;
      end else if (data_jobs.size() > 0) begin
        if (data_jobs[0].wait_cycles > 0) begin
          data_jobs[0].wait_cycles--;
        end else begin
          read_job = data_jobs.pop_front();
          wd_rd_en   <= 1'b1;
          wd_rd_idx  <= POOL_W'(read_job.idx);
          read_stage <= 1;
        end
      end
    end
  end

  // Drive the test
  initial begin
    int cycles;
    void'($value$plusargs("park=%d", park_percent));
    void'($value$plusargs("cancel=%d", cancel_percent));
    void'($value$plusargs("hold=%d", hold_percent));
    void'($value$plusargs("replay=%d", replay_percent));
    void'($value$plusargs("burst=%d", replay_burst));
    void'($value$plusargs("bubble=%d", bubble_percent));
    void'($value$plusargs("solo=%d", solo_src));
    void'($value$plusargs("rate=%d", rate_test));
    void'($value$plusargs("pipe=%d", data_pipe));
    void'($value$plusargs("wait=%d", data_wait_max));
    if (solo_src >= 0) begin
      active_mask = NUM_SRC'(1) << solo_src;
    end else if (rate_test == 1) begin
      active_mask = (NUM_SRC'(1) << SRC_ING0) | (NUM_SRC'(1) << SRC_SKETCH) |
          (NUM_SRC'(1) << SRC_STASH);
    end else if (rate_test == 2) begin
      active_mask = (NUM_SRC'(1) << SRC_ING0) | (NUM_SRC'(1) << SRC_STASH);
    end
    active_srcs = $countones(active_mask);
    for (int s = 0; s < NUM_SRC; s++) begin
      for (int n = 0; n < OPS_PER_SRC; n++) begin
        ops[s][n] = make_op(s, n);
      end
      send_seq[s]   = 0;
      send_half[s]  = ops[s][0].half;
      retire_seq[s] = 0;
    end
    for (int i = 0; i < POOL_SIZE; i++) begin
      parked_entry[i] = 1'b0;
    end

    // Count the flits of a lone source's first 16 ops
    if (solo_src >= 0) begin
      for (int n = 0; n < 16; n++) begin
        solo_flits += (ops[solo_src][n].hdr.kind == OP_WRITE) ? 2 : 1;
      end
    end
    issue_en = 1'b0;
    want_q   = '0;
    $display("tb_op_pool: park %0d%%, cancel %0d%%, hold %0d%%, replay %0d%% in bursts of %0d",
             park_percent, cancel_percent, hold_percent, replay_percent, replay_burst);

    // Hold issue off after reset
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    want_q = active_mask;
    repeat (5) @(negedge clk);
    if (req_ready != '0 || t0_valid) begin
      fail("pool active before issue enable");
    end
    issue_en = 1'b1;

    // Run until every op has freed its entry
    cycles   = 0;
    while (done_count < active_srcs * OPS_PER_SRC && cycles < MAX_CYCLES) begin
      @(posedge clk);
      cycles++;
      if (cycles % 2000 == 0) begin
        $display("tb_op_pool: cycle %0d, %0d of %0d ops done", cycles, done_count,
                 active_srcs * OPS_PER_SRC);
      end
    end
    repeat (10) @(posedge clk);

    // Check the end state
    if (done_count != active_srcs * OPS_PER_SRC) begin
      fail($sformatf(
           "watchdog: %0d of %0d ops done after %0d cycles",
           done_count,
           active_srcs * OPS_PER_SRC,
           cycles
           ));
    end
    for (int s = 0; s < NUM_SRC; s++) begin
      if (active_mask[s] && retire_seq[s] != OPS_PER_SRC) begin
        fail($sformatf("source %0d retired %0d ops", s, retire_seq[s]));
      end
    end
    if (cancel_percent > 0 && cancels == 0) begin
      fail("no cancel reached T2");
    end
    if (park_percent > 0 && (parks == 0 || replays != parks)) begin
      fail($sformatf("%0d parks, %0d replays", parks, replays));
    end

    // A lone source streams one flit a cycle until its cap
    if (solo_src >= 0) begin
      $display("tb_op_pool: source %0d sent %0d flits of its first 16 ops in cycles %0d to %0d",
               solo_src, solo_taken, solo_first, solo_last);
      if (solo_taken != solo_flits || solo_last - solo_first != solo_flits - 1) begin
        fail($sformatf(
             "lone source took %0d cycles for %0d flits", solo_last - solo_first + 1, solo_flits));
      end
    end
    // Every op needs the one first-flit slot a cycle, and each second flit
    // rides beside another op's first flit. Two sources of two-flit ops
    // beside one of one-flit ops then give 5 flits every 3 cycles, and the
    // two sources alone give 2 flits a cycle. Allow one flit at the edges of
    // the window.
    if (rate_test != 0) begin
      int rate_num;
      int rate_den;
      rate_num = (rate_test == 1) ? 5 : 2;
      rate_den = (rate_test == 1) ? 3 : 1;
      $display("tb_op_pool: %0d flits in %0d cycles, %0d.%03d flits a cycle, %0d in %0d required",
               rate_flits, rate_cycles, rate_flits / rate_cycles,
               (rate_flits * 1000 / rate_cycles) % 1000, rate_num, rate_den);
      if (rate_cycles < RATE_MIN_WINDOW) begin
        fail($sformatf("rate window of %0d cycles is too short", rate_cycles));
      end else if (rate_den * rate_flits < rate_num * rate_cycles - rate_den) begin
        fail($sformatf(
             "%0d flits in %0d cycles, below %0d flits in %0d cycles",
             rate_flits,
             rate_cycles,
             rate_num,
             rate_den
             ));
      end
    end
    $display(
        "tb_op_pool: %0d cycles, %0d cancels, %0d parks, %0d replays, %0d forced maintenance slots, %0d discarded loads, %0d cycles with two flits accepted",
        cycles, cancels, parks, replays, maint_forced, stale_loads, dual_accepts);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
