// Top-level environment and tests

class frb_tb_env;
  virtual frb_tb_ctrl_if ctrl;
  virtual frb_tb_apb_if stream;
  frb_tb_axi_manager port[2];
  frb_tb_mem_model mem;
  frb_tb_apb_manager apb;

  string test_name;
  bit atomics_unbuilt;
  bit streams_unbuilt;
  int errors;
  int checks;
  longint next_tag;
  bit traffic_done;
  bit miss_stop;
  frb_tb_txn miss_bursts[$];

  function new(virtual frb_tb_ctrl_if ctrl, virtual frb_tb_axi_if s0, virtual frb_tb_axi_if s1,
               virtual frb_tb_maxi_if m, virtual frb_tb_apb_if apb_vif);
    this.ctrl = ctrl;
    this.stream = apb_vif;
    port[0] = new("s0", 0, s0);
    port[1] = new("s1", 1, s1);
    mem = new(m);
    apb = new(apb_vif);
    next_tag = 64'h1000 + $urandom_range(4095);
  endfunction

  // ------------------------------------------------------------------
  // Checks and helpers
  // ------------------------------------------------------------------

  function void expect_true(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s: %s", test_name, message);
    end
  endfunction

  // Take a knob from the command line when given there
  function int knob(string name, int value);
    int given;
    if ($value$plusargs({name, "=%d"}, given)) begin
      $display("knob %s = %0d from the command line", name, given);
      return given;
    end
    return value;
  endfunction

  function int total_errors();
    return errors + port[0].errors + port[1].errors + mem.errors + apb.errors;
  endfunction

  // Give a fresh line in a chosen slice and set, never used before in the test
  function longint fresh_la(int slice, int set);
    next_tag++;
    return longint'(make_la(slice, set, next_tag));
  endfunction

  function longint random_la();
    return fresh_la($urandom_range(NUM_SLICES - 1), $urandom_range(SETS_FULL - 1));
  endfunction

  task cycles(int count);
    repeat (count) @(posedge ctrl.clk);
  endtask

  task wait_idle();
    port[0].wait_idle();
    port[1].wait_idle();
  endtask

  task wait_memory_idle();
    while (!mem.idle()) @(posedge ctrl.clk);
  endtask

  // Program a partition and tell the model
  task set_part(int part, int mask, int lane = LANE_32, int add = ADD_WRAP);
    apb.write_ok(REG_PART_MASK0 + APB_ADDR_W'(4 * part), 32'(mask));
    apb.write_ok(REG_PART_MODE0 + APB_ADDR_W'(4 * part), 32'({add[1:0], lane[1:0]}));
    frb_model_set_part(part, mask, lane, add);
  endtask

  function void reset_parts();
    for (int part = 0; part < NUM_PARTS; part++) begin
      frb_model_set_part(part, 16'hffff, LANE_32, ADD_WRAP);
    end
  endfunction

  task expect_reg(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] value, string name);
    logic [APB_DATA_W-1:0] data;
    apb.read_ok(addr, data);
    $display("[%0d] %s = %0h (expected %0h)", now(), name, data, value);
    expect_true(data == value, $sformatf("%s reads %0d, expected %0d", name, data, value));
  endtask

  // Poll STATUS.INIT_DONE until the tag walk ends
  task wait_init_done(longint reset_end, output longint done_at, output longint last_zero);
    logic [APB_DATA_W-1:0] status;
    done_at   = -1;
    last_zero = -1;
    forever begin
      apb.read_ok(REG_STATUS, status);
      if (status[0]) begin
        done_at = now();
        break;
      end
      last_zero = now();
      if (now() - reset_end > 1100) break;
    end

    // Allow one poll past the limit of 1,024 cycles, because a poll takes three
    expect_true(done_at >= 0 && done_at - reset_end <= 1024 + 4, $sformatf(
                "STATUS.INIT_DONE not set %0d cycles after reset", now() - reset_end));
  endtask

  // Assert reset at a random point within a cycle and release it on an edge
  task pulse_reset(int low_cycles);
    #($urandom_range(CLK_PERIOD - 2, 1));
    ctrl.rst_n = 1'b0;
    frb_model_reset();
    reset_parts();
    repeat (low_cycles) @(posedge ctrl.clk);
    ctrl.rst_n <= 1'b1;
  endtask

  task start_up();
    longint done_at;
    longint last_zero;

    // Give reset a falling edge before the first clock edge
    ctrl.rst_n = 1'b1;
    #1;
    ctrl.rst_n = 1'b0;
    frb_model_init(int'($urandom));
    frb_model_set_amo_built(!atomics_unbuilt);
    reset_parts();
    port[0].start();
    port[1].start();
    mem.start();
    apb.start();
    stream.dig_tvalid   <= 1'b0;
    stream.stash_tvalid <= 1'b0;
    repeat (8) @(posedge ctrl.clk);
    ctrl.rst_n <= 1'b1;
    @(posedge ctrl.clk);
    wait_init_done(now(), done_at, last_zero);
    $display("[%0d] tag walk done", now());
  endtask

  // Send a list of transactions from one port and wait for them
  task run_port(int index, frb_tb_traffic traffic, int count);
    for (int i = 0; i < count; i++) port[index].send(traffic.make());
    port[index].wait_idle();
  endtask

  task run_both(frb_tb_traffic traffic, int count);
    fork
      run_port(0, traffic, count);
      run_port(1, traffic, count);
    join
    $display("[%0d] traffic done: %0d + %0d transactions", now(), port[0].completed,
             port[1].completed);
  endtask

  // Build single transactions
  function frb_tb_txn line_read(longint la, int part, int id = 0);
    frb_tb_txn txn = new();
    txn.is_write = 0;
    txn.id = AXI_ID_W'(id);
    txn.addr = ADDR_W'(la * LINE_BYTES);
    txn.len = 1;
    txn.size = 5;
    txn.burst = 1;
    txn.user = AXI_USER_W'(part);
    return txn;
  endfunction

  function frb_tb_txn line_write(longint la, int part, bit full, int id = 0);
    frb_tb_txn txn = new();
    txn.is_write = 1;
    txn.id = AXI_ID_W'(id);
    txn.addr = ADDR_W'(la * LINE_BYTES);
    txn.len = 1;
    txn.size = 5;
    txn.burst = 1;
    txn.user = AXI_USER_W'(part);
    txn.fill_write(1);
    if (!full) txn.wstrb[1] = txn.wstrb[1] & 32'h0fff_fff0;
    return txn;
  endfunction

  function frb_tb_txn burst(bit is_write, longint addr, int len, int size, int kind, int part,
                            int id = 0);
    frb_tb_txn txn = new();
    txn.is_write = is_write;
    txn.id = AXI_ID_W'(id);
    txn.addr = ADDR_W'(addr);
    txn.len = len;
    txn.size = size;
    txn.burst = kind;
    txn.user = AXI_USER_W'(part);
    if (is_write) txn.fill_write(0);
    return txn;
  endfunction

  // Send one transaction and wait for its responses
  task do_txn(int index, frb_tb_txn txn);
    port[index].send(txn);
    while (!txn.done) @(posedge ctrl.clk);
  endtask

  // Read every line that the model holds back through AXI
  task final_check(int part = 0);
    int count;
    int index;
    frb_tb_txn txn;
    mem.clear_errors();
    wait_idle();
    count = frb_model_touched_count();
    $display("[%0d] final check: reading back %0d lines", now(), count);
    for (int i = 0; i < count; i++) begin
      txn   = line_read(frb_model_touched_la(i), part, $urandom_range(15));
      index = i % 2;
      port[index].send(txn);
    end
    wait_idle();
    expect_true(frb_model_outstanding() == 0, $sformatf(
                "%0d transactions still open in the model", frb_model_outstanding()));
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  task test_smoke();
    longint lines[$];
    for (int i = 0; i < 8; i++) lines.push_back(random_la());
    foreach (lines[i]) do_txn(0, line_write(lines[i], 0, i % 2 == 0));
    foreach (lines[i]) do_txn(0, line_read(lines[i], 0));
    foreach (lines[i]) do_txn(1, line_read(lines[i], 0, 3));
    final_check();
  endtask

  // Count hits and misses of single-visit reads and writes
  task test_hit_miss();
    longint lines[$];
    frb_tb_traffic traffic = new();
    for (int i = 0; i < 32; i++) lines.push_back(random_la());
    foreach (lines[i]) do_txn(i % 2, line_read(lines[i], 0, i));
    expect_reg(REG_CNT_MISS, 32, "CNT_MISS after 32 cold reads");
    expect_reg(REG_CNT_HIT, 0, "CNT_HIT after 32 cold reads");
    foreach (lines[i]) do_txn(i % 2, line_read(lines[i], 0, i));
    expect_reg(REG_CNT_HIT, 32, "CNT_HIT after 32 warm reads");
    foreach (lines[i]) do_txn(i % 2, line_write(lines[i], 0, i % 2, i));
    expect_reg(REG_CNT_HIT, 64, "CNT_HIT after 32 warm writes");
    expect_reg(REG_CNT_MISS, 32, "CNT_MISS after warm traffic");
    foreach (lines[i]) begin
      expect_true(mem.reads_of(lines[i]) == 1, $sformatf(
                  "line %09h read %0d times from memory", lines[i], mem.reads_of(lines[i])));
    end

    // Random traffic over the same lines, all hits
    foreach (lines[i]) traffic.add_line(lines[i]);
    traffic.parts = '{0};
    traffic.long_pct = 0;
    run_both(traffic, 300);
    final_check();
  endtask

  // Both ports, every burst type, over lines spread across the cache
  task test_random(int lines_count, int count);
    frb_tb_traffic traffic = new();
    for (int i = 0; i < lines_count; i++) traffic.add_line(random_la());
    set_part(1, 16'h00f0);
    traffic.max_len = 255;
    mem.interleave_pct = knob("mem_interleave_pct", 30);
    mem.exokay_pct = knob("mem_exokay_pct", 5);
    traffic.parts = '{0, 1};
    run_both(traffic, count);
    final_check();
  endtask

  // Short random memory latency with evictions in a two-way partition
  task test_short_latency();
    frb_tb_traffic traffic = new();
    mem.lat_min = 1;
    mem.lat_max = 12;
    mem.arready_pct = 70;
    mem.awready_pct = 70;
    mem.wready_pct = 70;
    mem.rgap_pct = 20;
    mem.interleave_pct = knob("mem_interleave_pct", 30);
    mem.exokay_pct = knob("mem_exokay_pct", 5);
    set_part(1, 16'h0003);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int set = 0; set < 2; set++) begin
        for (int i = 0; i < 4; i++) traffic.add_line(fresh_la(slice, 7 + 290 * set));
      end
    end
    traffic.parts = '{1};
    traffic.write_pct = 70;
    run_both(traffic, 600);
    final_check(1);
  endtask

  // Random bursts over more lines than a four-way partition holds
  task test_random_evict();
    frb_tb_traffic traffic = new();
    mem.lat_min = knob("mem_lat_min", 20);
    mem.lat_max = knob("mem_lat_max", 150);
    mem.arready_pct = 80;
    mem.awready_pct = 80;
    mem.wready_pct = 80;
    mem.interleave_pct = knob("mem_interleave_pct", 30);
    mem.exokay_pct = knob("mem_exokay_pct", 5);
    set_part(0, 16'hfff0);
    set_part(2, 16'h000f);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int set = 0; set < 4; set++) begin
        for (int i = 0; i < 8; i++) traffic.add_line(fresh_la(slice, 60 + 100 * set));
      end
    end
    traffic.parts = '{2};
    traffic.write_pct = 60;
    fork
      begin
        run_both(traffic, 800);
        traffic_done = 1;
      end
      change_masks(2);
    join
    final_check(0);
  endtask

  // Move a partition's mask around while its traffic runs
  task change_masks(int part);
    int masks[] = '{'h000f, 'h0003, 'h00f0, 'hf00f, 'h0001, 'h0ff0};
    traffic_done = 0;
    while (!traffic_done) begin
      cycles($urandom_range(700, 300));
      if (!traffic_done) set_part(part, masks[$urandom_range(masks.size()-1)]);
    end
  endtask

  // Two ports hammering four lines
  task test_hammer();
    frb_tb_traffic traffic = new();
    for (int i = 0; i < 4; i++) traffic.add_line(random_la());
    traffic.parts = '{0};
    traffic.id_max = 3;
    traffic.long_pct = 0;
    traffic.write_pct = 60;
    port[0].max_outstanding = 16;
    port[1].max_outstanding = 16;
    run_both(traffic, 600);
    final_check();
  endtask

  // A two-way partition thrashes one set and never evicts another partition's ways
  task test_evict_small_part();
    longint owned[$];
    frb_tb_traffic traffic = new();
    set_part(0, 16'hfff0);
    set_part(1, 16'h0003);
    for (int i = 0; i < 8; i++) owned.push_back(fresh_la(0, 5));
    foreach (owned[i]) do_txn(0, line_write(owned[i], 0, 1, i));
    for (int i = 0; i < 10; i++) traffic.add_line(fresh_la(0, 5));
    traffic.parts = '{1};
    traffic.write_pct = 60;
    run_both(traffic, 400);
    foreach (owned[i]) do_txn(0, line_read(owned[i], 0, i));
    foreach (owned[i]) begin
      expect_true(mem.reads_of(owned[i]) == 0 && mem.writes_of(owned[i]) == 0, $sformatf(
                  "line %09h of partition 0 left the cache (%0d reads, %0d writes)",
                  owned[i],
                  mem.reads_of(
                      owned[i]
                  ),
                  mem.writes_of(
                      owned[i]
                  )
                  ));
    end
    final_check(0);
  endtask

  // Narrow a mask while the partition holds lines in the removed ways
  task test_mask_narrow();
    longint live[$];
    longint added[$];
    int moved;
    set_part(0, 16'h00ff);
    set_part(2, 16'hff00);
    for (int i = 0; i < 8; i++) live.push_back(fresh_la(1, 33));
    foreach (live[i]) do_txn(0, line_write(live[i], 2, 1, i));
    set_part(2, 16'h0300);
    foreach (live[i]) do_txn(1, line_read(live[i], 2, i));
    foreach (live[i]) begin
      expect_true(mem.reads_of(live[i]) == 0, $sformatf(
                  "live line %09h missed after the mask was narrowed", live[i]));
    end
    for (int i = 0; i < 4; i++) added.push_back(fresh_la(1, 33));
    foreach (added[i]) do_txn(0, line_write(added[i], 2, 0, i));
    foreach (live[i]) do_txn(1, line_read(live[i], 2, i));
    moved = 0;
    foreach (live[i]) if (mem.reads_of(live[i]) != 0 || mem.writes_of(live[i]) != 0) moved++;
    $display("[%0d] %0d of 8 live lines were evicted by the narrowed mask", now(), moved);
    expect_true(moved <= 2, $sformatf("%0d live lines evicted with two ways allowed", moved));
    final_check(0);
  endtask

  // Misses in a partition with an empty mask fail and never reach memory
  task test_empty_mask();
    longint fresh[$];
    longint resident;
    frb_tb_txn txn;
    set_part(3, 16'h0000);
    for (int i = 0; i < 6; i++) fresh.push_back(random_la());
    do_txn(0, line_read(fresh[0], 3));
    do_txn(0, line_write(fresh[1], 3, 0));
    do_txn(1, line_write(fresh[2], 3, 1));
    do_txn(1, burst(0, fresh[3] * LINE_BYTES + 8, 3, 3, BURST_INCR, 3));

    // A line of partition 0 hits from partition 3
    resident = random_la();
    do_txn(0, line_write(resident, 0, 1));
    txn = line_read(resident, 3, 5);
    do_txn(1, txn);
    expect_true(txn.rresp[0] == RESP_OKAY && txn.rresp[1] == RESP_OKAY,
                "hit from a partition with an empty mask did not answer OKAY");

    // Fail only the visits of a burst that miss
    resident = random_la() & ~longint'(1);
    do_txn(0, line_write(resident, 0, 1));
    txn = burst(0, resident * LINE_BYTES + 32, 3, 5, BURST_INCR, 3, 9);
    do_txn(0, txn);
    expect_true(
        txn.rresp[0] == RESP_OKAY && txn.rresp[1] == RESP_SLVERR &&
                txn.rresp[2] == RESP_SLVERR && txn.rresp[3] == RESP_SLVERR,
        "a burst over a resident line and two absent ones did not fail by visit");
    txn = burst(1, resident * LINE_BYTES + 32, 3, 5, BURST_INCR, 3, 9);
    do_txn(0, txn);
    foreach (fresh[i]) begin
      expect_true(mem.reads_of(fresh[i]) == 0, $sformatf(
                  "line %09h was read for a partition with no ways", fresh[i]));
    end
    expect_reg(REG_CNT_MISS, 10, "CNT_MISS after failed and cold visits");
    final_check(0);
  endtask

  // Fill errors fail the waiting visits and leave the line absent
  task test_mem_read_error();
    longint bad[$];
    frb_tb_txn first;
    frb_tb_txn second;
    int reads_before;
    logic [APB_DATA_W-1:0] status;
    for (int i = 0; i < 5; i++) begin
      bad.push_back(random_la());
      mem.set_rd_err(bad[i], 1);
    end
    apb.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_FILL_ERR);
    do_txn(0, line_read(bad[0], 0));
    do_txn(0, line_write(bad[1], 0, 0));
    do_txn(1, line_write(bad[2], 0, 1));
    do_txn(1, line_read(bad[2], 0));

    // Two ports wait on one failing fill
    first  = line_read(bad[3], 0, 1);
    second = burst(0, bad[3] * LINE_BYTES + 4, 0, 2, BURST_INCR, 0, 2);
    fork
      do_txn(0, first);
      do_txn(1, second);
    join
    cycles(4);
    expect_true(stream.irq == 1'b1, "irq low after a fill error with FILL_ERR enabled");
    expect_reg(REG_CNT_FILL_ERR, mem.rd_err_count, "CNT_FILL_ERR");
    apb.read_ok(REG_IRQ_STATUS, status);
    expect_true(status[IRQ_FILL_ERR], "IRQ_STATUS.FILL_ERR not set");
    apb.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_FILL_ERR);
    cycles(2);
    expect_true(stream.irq == 1'b0, "irq still high after FILL_ERR was cleared");

    // A later access misses again and reads memory
    mem.clear_errors();
    reads_before = mem.reads_of(bad[0]);
    do_txn(0, line_read(bad[0], 0));
    expect_true(mem.reads_of(bad[0]) == reads_before + 1,
                "a line whose fill failed was not read from memory again");
    final_check(0);
  endtask

  // Memory answering EXOKAY is taken as OKAY
  task test_mem_exokay();
    longint lines[$];
    mem.exokay_pct = 100;
    set_part(0, 16'hfffe);
    set_part(1, 16'h0001);
    for (int i = 0; i < 6; i++) lines.push_back(fresh_la(3, 77));
    foreach (lines[i]) do_txn(0, line_write(lines[i], 1, i % 2 == 0, i));
    foreach (lines[i]) do_txn(1, line_read(lines[i], 1, i));
    wait_memory_idle();
    cycles(4);
    expect_reg(REG_CNT_FILL_ERR, 0, "CNT_FILL_ERR with EXOKAY fills");
    expect_reg(REG_CNT_WB_ERR, 0, "CNT_WB_ERR with EXOKAY write-backs");
    final_check(0);
  endtask

  // Write-back errors lose the line, count and interrupt
  task test_mem_write_error();
    longint lines[$];
    logic [APB_DATA_W-1:0] status;
    set_part(0, 16'hfffe);
    set_part(1, 16'h0001);
    for (int i = 0; i < 6; i++) lines.push_back(fresh_la(2, 100));
    mem.set_wr_err(lines[0], 1);
    mem.set_wr_err(lines[2], 1);
    apb.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_WB_ERR);
    foreach (lines[i]) do_txn(0, line_write(lines[i], 1, i % 2 == 0, i));
    do_txn(0, line_read(fresh_la(2, 100), 1));
    wait_memory_idle();
    cycles(4);
    $display("[%0d] memory saw %0d write-backs, %0d failed", now(), mem.writes, mem.wr_err_count);
    expect_true(mem.wr_err_count == 2, $sformatf(
                "%0d failed write-backs, expected 2", mem.wr_err_count));
    expect_reg(REG_CNT_WB_ERR, mem.wr_err_count, "CNT_WB_ERR");
    expect_reg(REG_CNT_WB, mem.writes, "CNT_WB");
    expect_true(stream.irq == 1'b1, "irq low after a write-back error with WB_ERR enabled");
    apb.read_ok(REG_IRQ_STATUS, status);
    expect_true(status[IRQ_WB_ERR], "IRQ_STATUS.WB_ERR not set");
    apb.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_WB_ERR);
    cycles(2);
    expect_true(stream.irq == 1'b0, "irq still high after WB_ERR was cleared");
    final_check(0);
  endtask

  // Hold requests from the first cycle after reset and watch when they are taken
  task access_after_reset(longint reset_end);
    frb_tb_txn read;
    frb_tb_txn write;
    longint done_at;
    longint last_zero;
    read = line_read(random_la(), 0, 1);
    write = line_write(random_la(), 0, 1, 2);
    port[0].aw_gap_pct = 0;
    port[0].aw_hold_pct = 0;
    port[0].w_gap_pct = 0;
    port[0].ar_gap_pct = 0;
    fork
      begin
        port[0].send(read);
        port[0].send(write);
      end
      wait_init_done(reset_end, done_at, last_zero);
    join
    while (!read.done || !write.done) @(posedge ctrl.clk);
    $display(
        "[%0d] after reset: INIT_DONE read 0 at +%0d and 1 at +%0d, AR taken at +%0d, AW at +%0d",
        now(), last_zero - reset_end, done_at - reset_end, read.t_request - reset_end,
        write.t_request - reset_end);
    expect_true(read.t_request > last_zero && write.t_request > last_zero,
                "a request was taken while STATUS.INIT_DONE read zero");
    port[0].aw_gap_pct = 20;
    port[0].w_gap_pct  = 20;
    port[0].ar_gap_pct = 20;
  endtask

  task test_reset_access();
    longint reset_end;
    bit slverr;
    logic [APB_DATA_W-1:0] data;
    longint lines[$];

    // Leave lines dirty, then reset
    for (int i = 0; i < 6; i++) begin
      lines.push_back(random_la());
      do_txn(0, line_write(lines[i], 0, i % 2));
    end
    pulse_reset(5);
    @(posedge ctrl.clk);
    reset_end = now();

    // APB answers at once during the walk
    apb.read(REG_ID, data, slverr);
    expect_true(apb.last_wait == 0 && data == BLOCK_ID && !slverr,
                "ID not read without wait states during the tag walk");
    apb.write(REG_PART_MASK0 + 4, 32'h00ff, slverr);
    expect_true(apb.last_wait == 0 && !slverr, "PART_MASK1 write stalled during the tag walk");
    apb.read(REG_STATUS, data, slverr);
    expect_true(data[0] == 1'b0, "STATUS.INIT_DONE set a few cycles after reset");
    set_part(1, 16'h00ff);
    access_after_reset(reset_end);
    foreach (lines[i]) do_txn(1, line_read(lines[i], 0, i));
    final_check();
  endtask

  // Reset in mid-traffic, twice, then run on
  task test_reset_mid(int low_min, int low_max);
    frb_tb_traffic traffic = new();
    longint reset_end;
    for (int i = 0; i < 96; i++) traffic.add_line(random_la());
    traffic.parts = '{0};
    for (int round = 0; round < 2; round++) begin
      fork
        begin
          fork
            run_port(0, traffic, 100000);
            run_port(1, traffic, 100000);
          join_none
          cycles(600 + $urandom_range(1500));
          $display("[%0d] asserting reset with %0d + %0d transactions open", now(),
                   port[0].outstanding, port[1].outstanding);
          disable fork;
        end
      join
      pulse_reset($urandom_range(low_max, low_min));
      @(posedge ctrl.clk);
      reset_end = now();
      access_after_reset(reset_end);
    end
    run_both(traffic, 200);
    final_check();
  endtask

  task test_exclusive();
    frb_tb_traffic traffic = new();
    for (int i = 0; i < 16; i++) traffic.add_line(random_la());
    traffic.parts = '{0};
    traffic.exclusive_pct = 100;
    run_both(traffic, 200);
    final_check();
  endtask

  // Expect a write or read to be refused with PSLVERR
  task expect_refused(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                      string name);
    logic [APB_DATA_W-1:0] value;
    bit slverr;
    if (write) apb.write(addr, data, slverr);
    else apb.read(addr, value, slverr);
    expect_true(slverr, $sformatf("%s not refused with PSLVERR", name));
    if (!write) expect_true(value == 0, $sformatf("%s read %08h, not zero", name, value));
  endtask

  // Reset values, strobes, reserved encodings and refusals of the built registers
  task test_regs();
    bit slverr;
    expect_reg(REG_ID, BLOCK_ID, "ID");
    expect_reg(REG_STATUS, 32'h1, "STATUS after the tag walk");
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
    for (int part = 0; part < NUM_PARTS; part++) begin
      expect_reg(REG_PART_MASK0 + APB_ADDR_W'(4 * part), 32'hffff, $sformatf("PART_MASK%0d", part));
      expect_reg(REG_PART_MODE0 + APB_ADDR_W'(4 * part), 32'h2, $sformatf("PART_MODE%0d", part));
    end
    for (int i = 0; i < 7; i++) begin
      expect_reg(REG_CNT_HIT + APB_ADDR_W'(4 * i), 0, $sformatf(
                 "counter at %03h", REG_CNT_HIT + 4 * i));
    end

    // Byte strobes and reserved bits
    apb.write_strb(REG_PART_MASK0 + 12, 32'h1234_5678, 4'b0001, slverr);
    expect_reg(REG_PART_MASK0 + 12, 32'hff78, "PART_MASK3 after a low-byte write");
    apb.write_strb(REG_PART_MASK0 + 12, 32'h0000_ab00, 4'b0010, slverr);
    expect_reg(REG_PART_MASK0 + 12, 32'hab78, "PART_MASK3 after a second-byte write");
    apb.write_ok(REG_PART_MASK0 + 12, 32'hffff_ffff);
    expect_reg(REG_PART_MASK0 + 12, 32'hffff, "PART_MASK3 with reserved bits written");
    apb.write_ok(REG_IRQ_ENABLE, 32'hffff_ffff);
    expect_reg(REG_IRQ_ENABLE, 32'h1ff, "IRQ_ENABLE with reserved bits written");
    apb.write_ok(REG_IRQ_STATUS, 32'hffff_ffff);
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing nothing");
    expect_true(stream.irq == 1'b0, "irq high with no status bit set");
    apb.write_ok(REG_IRQ_ENABLE, 32'h0);

    // Reserved encodings change nothing
    expect_refused(1, REG_PART_MODE0 + 8, 32'h3, "PART_MODE2 with LANE 3");
    expect_refused(1, REG_PART_MODE0 + 8, 32'hc, "PART_MODE2 with ADD 3");
    expect_reg(REG_PART_MODE0 + 8, 32'h2, "PART_MODE2 after refused writes");
    apb.write_ok(REG_PART_MODE0 + 8, 32'h5);
    expect_reg(REG_PART_MODE0 + 8, 32'h5, "PART_MODE2 after a legal write");

    // Read-only and unmapped addresses
    expect_refused(1, REG_ID, 32'h0, "write to ID");
    expect_refused(1, REG_STATUS, 32'h0, "write to STATUS");
    expect_refused(1, REG_CNT_MISS, 32'h5, "write to CNT_MISS");
    expect_reg(REG_ID, BLOCK_ID, "ID after a refused write");
    expect_reg(REG_CNT_MISS, 0, "CNT_MISS after a refused write");
    expect_refused(0, 12'h010, 0, "read of unmapped 0x010");
    expect_refused(0, 12'h3fc, 0, "read of unmapped 0x3fc");
    expect_refused(0, 12'hffc, 0, "read of unmapped 0xffc");
    expect_refused(1, 12'h200, 32'h1, "write to unmapped 0x200");
    expect_refused(0, 12'h19c, 0, "read of unmapped 0x19c");
    expect_refused(1, REG_CNT_UPDATE_DROP, 32'h1, "write to CNT_UPDATE_DROP");

    // Leave the partitions as the model has them
    set_part(2, 16'hffff);
    set_part(3, 16'hffff);
    test_smoke();
  endtask

  // Bursts that AXI does not allow are refused whole
  task test_illegal_burst();
    longint la;
    la = random_la();
    do_txn(0, line_write(la, 0, 1));
    do_txn(0, burst(0, la * LINE_BYTES, 1, 5, 3, 0, 1));
    do_txn(0, burst(1, la * LINE_BYTES, 1, 5, 3, 0, 1));
    do_txn(1, burst(0, la * LINE_BYTES, 2, 3, BURST_WRAP, 0, 2));
    do_txn(1, burst(1, la * LINE_BYTES, 2, 3, BURST_WRAP, 0, 2));
    do_txn(0, burst(0, la * LINE_BYTES + 4, 3, 3, BURST_WRAP, 0, 3));
    do_txn(0, burst(1, la * LINE_BYTES + 4, 3, 3, BURST_WRAP, 0, 3));
    do_txn(1, burst(0, la * LINE_BYTES, 0, 6, BURST_INCR, 0, 4));

    // A 4 KiB crossing is performed on consecutive addresses
    la = random_la() | longint'(63);
    do_txn(0, burst(1, la * LINE_BYTES + 32, 3, 5, BURST_INCR, 0, 5));
    do_txn(1, burst(0, la * LINE_BYTES + 32, 3, 5, BURST_INCR, 0, 5));
    final_check();
  endtask

  // Send one atomic on its own and check its result through the model
  task atomic_case(longint addr, int atop, int size, int part, int len = 0, int kind = 1);
    frb_tb_txn txn;
    txn = burst(1, addr, len, size, kind, part, 8'h40 + $urandom_range(15));
    txn.atop = ATOP_W'(atop);
    do_txn($urandom_range(1), txn);
  endtask

  task test_atomic();
    longint la;
    int atops[] = '{'h10, 'h14, 'h16, 'h20, 'h24, 'h26};
    int refused[] = '{'h11, 'h12, 'h13, 'h15, 'h17, 'h18, 'h21, 'h25, 'h27, 'h28, 'h30, 'h31};
    set_part(1, 16'hffff, LANE_8, ADD_WRAP);
    set_part(2, 16'hffff, LANE_16, ADD_USAT);
    set_part(3, 16'hffff, LANE_32, ADD_SSAT);
    set_part(4, 16'hffff, LANE_8, ADD_SSAT);
    la = random_la();
    do_txn(0, line_write(la, 0, 1));

    // Every supported operation, size and lane mode
    for (int part = 0; part < 5; part++) begin
      foreach (atops[i]) begin
        for (int size = 0; size < 4; size++) begin
          atomic_case(la * LINE_BYTES + 8 * $urandom_range(7), atops[i], size, part);
        end
      end
    end

    // Refused encodings, shapes and lane widths
    foreach (refused[i]) atomic_case(la * LINE_BYTES + 16, refused[i], 2, 0);
    atomic_case(la * LINE_BYTES + 2, 'h10, 2, 0);
    atomic_case(la * LINE_BYTES + 16, 'h20, 0, 2);
    atomic_case(la * LINE_BYTES + 16, 'h10, 3, 0, 1);
    atomic_case(la * LINE_BYTES + 16, 'h20, 3, 0, 0, BURST_WRAP);
    atomic_case(la * LINE_BYTES + 32, 'h10, 4, 0);
    do_txn(0, line_read(la, 0));
    final_check();
  endtask

  // Write-back order with memory answering writes out of order
  task test_wb_order();
    longint x;
    longint y;
    set_part(0, 16'hfffe);
    set_part(4, 16'h0001);
    mem.lat_min = 1;
    mem.lat_max = 300;
    for (int round = 0; round < 8; round++) begin
      x = fresh_la(round % NUM_SLICES, 200 + round);
      y = fresh_la(round % NUM_SLICES, 200 + round);
      port[0].send(line_write(x, 4, 1, 1));
      port[0].send(line_write(y, 4, 1, 2));
      port[0].send(line_write(x, 4, 1, 3));
      port[0].send(line_write(y, 4, 1, 4));
      port[0].send(line_write(fresh_la(round % NUM_SLICES, 200 + round), 4, 1, 5));
    end
    wait_idle();
    wait_memory_idle();
    final_check(4);
  endtask

  // WRAP bursts that leave a line and come back to it
  task test_wrap_revisit();
    longint base;
    int lengths[] = '{1, 3, 7, 15};
    int total;
    frb_tb_traffic traffic = new();
    for (int size = 0; size < 6; size++) begin
      foreach (lengths[i]) begin
        total = (1 << size) * (lengths[i] + 1);
        if (total < 128) continue;
        for (int start = 1; start < lengths[i] + 1; start += 1 + lengths[i] / 4) begin
          base = random_la() * LINE_BYTES / total * total;
          do_txn(0, burst(1, base + start * (1 << size), lengths[i], size, BURST_WRAP, 0, 1));
          do_txn(1, burst(0, base + start * (1 << size), lengths[i], size, BURST_WRAP, 0, 2));
          traffic.add_line(base / LINE_BYTES);
        end
      end
    end
    traffic.parts = '{0};
    traffic.wrap_pct = 60;
    run_both(traffic, 200);
    final_check();
  endtask

  // Back-to-back misses in one set of a two-way partition with a pending way
  task test_two_miss_set();
    longint a;
    longint b;
    longint c;
    frb_tb_txn first;
    frb_tb_txn second;
    frb_tb_txn third;
    set_part(0, 16'hfffc);
    set_part(5, 16'h0003);
    for (int round = 0; round < 6; round++) begin
      a = fresh_la(round % NUM_SLICES, 400 + round);
      b = fresh_la(round % NUM_SLICES, 400 + round);
      c = fresh_la(round % NUM_SLICES, 400 + round);
      first = round % 2 ? line_write(a, 5, 0, 1) : line_read(a, 5, 1);
      second = line_read(b, 5, 2);
      third = round % 2 ? line_read(c, 5, 3) : line_write(c, 5, 0, 3);
      port[0].send(first);
      cycles(3);
      fork
        port[0].send(second);
        port[1].send(third);
      join
    end
    wait_idle();
    final_check(5);
  endtask

  // Misses beyond the MSHRs of one slice beside hits from the other port
  task test_retry_block();
    longint hot[$];
    frb_tb_traffic misses = new();
    frb_tb_traffic hits = new();
    longint start;
    for (int i = 0; i < 8; i++) hot.push_back(fresh_la(0, 3 + i));
    foreach (hot[i]) do_txn(1, line_write(hot[i], 0, 1, i));
    foreach (hot[i]) hits.add_line(hot[i]);
    hits.parts = '{0};
    hits.write_pct = 0;
    hits.long_pct = 0;
    for (int i = 0; i < 400; i++) misses.add_line(fresh_la(0, 20 + i % 400));
    misses.parts = '{0};
    misses.write_pct = 30;
    misses.wrap_pct = 0;
    misses.fixed_pct = 0;
    misses.long_pct = 0;
    port[0].max_outstanding = 32;
    start = now();
    fork
      run_port(0, misses, 400);
      begin
        run_port(1, hits, 300);
        $display("[%0d] port 1 finished 300 hits in %0d cycles beside the misses", now(),
                 now() - start);
      end
    join
    final_check();
  endtask

  // Read hit latency, idle cache, AR handshake to first RVALID
  task test_hit_latency();
    longint lines[$];
    frb_tb_txn txn;
    longint latency;
    longint worst;
    port[0].ar_gap_pct = 0;
    port[0].rready_pct = 100;
    worst = 0;
    for (int slice = 0; slice < NUM_SLICES; slice++) lines.push_back(fresh_la(slice, 9));
    foreach (lines[i]) do_txn(0, line_write(lines[i], 0, 1));
    foreach (lines[i]) begin
      wait_memory_idle();
      cycles(200);
      txn = line_read(lines[i], 0, 7);
      do_txn(0, txn);
      latency = txn.t_first - txn.t_request;
      $display("[%0d] read hit latency, slice %0d: %0d cycles", now(), i, latency);
      if (latency > worst) worst = latency;
    end
    $display("read hit latency: %0d cycles (limit 14)", worst);
    expect_true(worst <= 14, $sformatf("read hit latency %0d cycles exceeds the limit of 14", worst
                ));
  endtask

  // Give the first line of a fresh 4 KiB page, spread over the sets
  function longint fresh_page();
    return fresh_la(0, 16 * $urandom_range(SETS_FULL / 16 - 1)) & ~longint'(63);
  endfunction

  // Keep one port full of long reads to fresh pages until told to stop
  task feed_misses(int index);
    frb_tb_txn txn;
    int lines;
    for (int count = 0; !miss_stop; count++) begin
      lines = $urandom_range(64, 16);
      txn   = burst(0, fresh_page() * LINE_BYTES, 2 * lines - 1, 5, BURST_INCR, 0, count % 256);
      port[index].send(txn);
      miss_bursts.push_back(txn);
    end
  endtask

  // Count R bytes taken at the memory port over a window after the first fill
  task measure_fills(int warmup, int window, output longint bytes, output real in_flight_mean);
    longint first_fill;
    longint start;
    longint in_flight;
    longint in_flight_sum;
    bit beat;
    first_fill = -1;
    start = -1;
    in_flight = 0;
    in_flight_sum = 0;
    bytes = 0;
    forever begin
      @(posedge ctrl.clk);
      beat = mem.vif.rvalid && mem.vif.rready;
      if (mem.vif.arvalid && mem.vif.arready) in_flight++;
      if (beat && mem.vif.rlast) in_flight--;

      // Open the window once the first fills are back
      if (beat && first_fill < 0) begin
        first_fill = now();
        $display("[%0d] first fill beat at the memory port, %0d reads in flight", now(), in_flight);
      end
      if (first_fill >= 0 && start < 0 && now() >= first_fill + warmup) begin
        start = now();
        $display("[%0d] window of %0d cycles opens", now(), window);
      end

      // Sum beats and reads in flight
      if (start >= 0) begin
        if (now() >= start + window) break;
        if (beat) bytes += DATA_W / 8;
        in_flight_sum += in_flight;
        if (now() > start && (now() - start) % 2000 == 0) begin
          $display("[%0d] %0d bytes filled in %0d cycles", now(), bytes, now() - start);
        end
      end
    end
    in_flight_mean = real'(in_flight_sum) / real'(window);
  endtask

  // Fill bandwidth at the memory port with every slice missing
  task test_fill_bandwidth();
    real target_gbps = 16.0;
    real clock_mhz = 400.0;
    int warmup;
    int window;
    longint bytes;
    real in_flight_mean;
    real bytes_per_cycle;
    real gbps;
    longint la;
    int lines;
    int refetched;
    warmup = knob("fill_warmup", 200);
    window = knob("fill_window", 8000);

    // Take every R beat at once on both ports
    for (int i = 0; i < 2; i++) begin
      port[i].ar_gap_pct = 0;
      port[i].rready_pct = 100;
      port[i].max_outstanding = 16;
    end

    // Stream misses while the window runs
    miss_stop = 0;
    fork
      feed_misses(0);
      feed_misses(1);
      begin
        measure_fills(warmup, window, bytes, in_flight_mean);
        miss_stop = 1;
      end
    join
    wait_idle();
    wait_memory_idle();
    $display("[%0d] traffic done: %0d bursts, %0d + %0d transactions", now(), miss_bursts.size(),
             port[0].completed, port[1].completed);

    // Report the figure against the target
    bytes_per_cycle = real'(bytes) / real'(window);
    gbps = bytes_per_cycle * clock_mhz / 1000.0;
    $display(
        "fill bandwidth: %0.2f bytes/cycle, %0.2f GB/s at %0.0f MHz over %0d cycles (target %0.1f GB/s)",
        bytes_per_cycle, gbps, clock_mhz, window, target_gbps);
    $display("reads in flight at the memory port: %0.1f on average, %0d MSHRs in the block",
             in_flight_mean, NUM_SLICES * NUM_MSHRS);

    // Read every line from memory once and count each visit as a miss
    lines = 0;
    refetched = 0;
    foreach (miss_bursts[i]) begin
      for (int line = 0; line < (miss_bursts[i].len + 1) / 2; line++) begin
        la = longint'(miss_bursts[i].addr) / LINE_BYTES + line;
        if (mem.reads_of(la) != 1) refetched++;
        lines++;
      end
    end
    expect_true(refetched == 0 && mem.reads == lines, $sformatf(
                "%0d memory reads for %0d fresh lines, %0d lines not read exactly once",
                mem.reads,
                lines,
                refetched
                ));
    expect_true(port[0].slverr_count + port[1].slverr_count == 0, "SLVERR on a read miss");
    expect_reg(REG_CNT_MISS, lines, "CNT_MISS after the miss stream");
    expect_reg(REG_CNT_HIT, 0, "CNT_HIT after the miss stream");
    final_check();

    // Judge the figure last, because Verilator stops at the first failed check
    expect_true(gbps >= target_gbps, $sformatf(
                "fill bandwidth %0.2f GB/s is below the target of %0.1f GB/s", gbps, target_gbps));
  endtask

  // Digest and stash streams with the engines off
  task test_streams();
    int digests;
    int beats;
    int records;
    stream.dig_tdata <= 64'h0001_0040_1234_5678;
    stream.stash_tdata <= '0;
    stream.stash_tlast <= 1'b0;
    stream.dig_tvalid <= 1'b1;
    stream.stash_tvalid <= 1'b1;
    digests = 0;
    beats   = 0;
    records = 0;
    for (int i = 0; i < 2000; i++) begin
      @(posedge ctrl.clk);
      if (stream.dig_tvalid && stream.dig_tready) digests++;
      if (stream.stash_tvalid && stream.stash_tready) begin
        beats++;
        if (stream.stash_tlast) records++;
        stream.stash_tlast <= beats % 4 == 3;
      end
    end
    stream.dig_tvalid   <= 1'b0;
    stream.stash_tvalid <= 1'b0;
    cycles(50);
    $display("[%0d] streams: %0d digests and %0d records taken in 2000 cycles", now(), digests,
             records);
    if (streams_unbuilt) begin
      expect_true(digests == 0 && beats == 0,
                  "a stream port took data although the engines are not built");
    end else begin
      expect_true(digests > 1000, "the digest port did not take digests with the engine off");
      expect_reg(REG_CNT_DIGEST_DROP, digests, "CNT_DIGEST_DROP");
      expect_reg(REG_STASH_DROP, records, "STASH_DROP");
    end
  endtask

  // ------------------------------------------------------------------
  // Line versions
  // ------------------------------------------------------------------

  int pattern_next;
  int pattern_lines[longint][$];

  // Write the line with one pattern id in every byte, in one of four whole-line shapes
  function frb_tb_txn pattern_write(longint la, int part, int id);
    frb_tb_txn txn;
    int shape;
    shape = $urandom_range(3);
    case (shape)
      0: txn = burst(1, la * LINE_BYTES, 1, 5, BURST_INCR, part);
      1: txn = burst(1, la * LINE_BYTES, 3, 4, BURST_INCR, part);
      2: txn = burst(1, la * LINE_BYTES + 32, 1, 5, BURST_WRAP, part);
      default: txn = burst(1, la * LINE_BYTES, 7, 3, BURST_INCR, part);
    endcase
    txn.id = AXI_ID_W'(id);
    txn.fill_write(1);
    foreach (txn.wdata[beat]) txn.wdata[beat] = {(DATA_W / 8) {8'(pattern_next)}};
    pattern_lines[la].push_back(pattern_next);
    pattern_next++;
    return txn;
  endfunction

  // Read the line in one visit, mostly as a whole line
  function frb_tb_txn pattern_read(longint la, int part, int id);
    int draw;
    draw = $urandom_range(99);
    if (draw < 55) return burst(0, la * LINE_BYTES, 1, 5, BURST_INCR, part, id);
    if (draw < 70) return burst(0, la * LINE_BYTES + 32, 1, 5, BURST_WRAP, part, id);
    if (draw < 80) return burst(0, la * LINE_BYTES, 3, 4, BURST_INCR, part, id);
    if (draw < 90) return burst(0, la * LINE_BYTES + 8 * $urandom_range(7), 7, 3, BURST_FIXED,
                                part, id);
    return burst(0, la * LINE_BYTES + $urandom_range(56), 7 - $urandom_range(4), 0, BURST_INCR,
                 part, id);
  endfunction

  // A whole-line read must hold one pattern that was written to its line
  function void pattern_check(frb_tb_txn txn);
    longint la;
    logic [7:0] id;
    int ids[$];
    bit known;
    la = longint'(txn.addr) / LINE_BYTES;
    if (txn.len != 1 || txn.size != 5 || txn.burst != BURST_INCR || txn.any_slverr()) return;
    id = txn.rdata[0][7:0];
    expect_true(txn.rdata[0] == {(DATA_W / 8) {id}} && txn.rdata[1] == {(DATA_W / 8) {id}},
                $sformatf("line %09h read as %064h %064h, not one pattern", la, txn.rdata[1],
                          txn.rdata[0]));
    known = 0;
    ids = pattern_lines[la];
    foreach (ids[i]) if (8'(ids[i]) == id) known = 1;
    expect_true(known, $sformatf("line %09h holds pattern %02h, never written there", la, id));
  endfunction

  // One port writes whole-line patterns to a few lines while the other reads them
  task test_line_versions();
    longint lines[$];
    frb_tb_txn reads[$];
    frb_tb_txn txn;
    int writes;
    int slice;
    int set;
    writes = knob("writes", 240);
    pattern_next = 1;

    // Three lines share a set of a two-way partition, so lines leave and return
    set_part(1, 16'h0003);
    slice = $urandom_range(NUM_SLICES - 1);
    set = $urandom_range(SETS_FULL - 1);
    for (int i = 0; i < 3; i++) lines.push_back(fresh_la(slice, set));
    for (int i = 0; i < 3; i++) lines.push_back(random_la());
    mem.lat_min = $urandom_range(20, 1);
    mem.lat_max = mem.lat_min + $urandom_range(120);
    mem.arready_pct = $urandom_range(100, 50);
    mem.awready_pct = $urandom_range(100, 50);
    mem.wready_pct = $urandom_range(100, 50);
    mem.rgap_pct = $urandom_range(30);
    mem.interleave_pct = 30;
    port[0].bready_pct = $urandom_range(95, 30);
    port[0].w_gap_pct = $urandom_range(40);
    port[0].aw_gap_pct = $urandom_range(40);
    port[1].rready_pct = $urandom_range(95, 30);
    port[1].ar_gap_pct = $urandom_range(40);
    $display("[%0d] memory latency %0d to %0d, BREADY %0d%%, RREADY %0d%%", now(), mem.lat_min,
             mem.lat_max, port[0].bready_pct, port[1].rready_pct);

    // Give every line a pattern before the reads start
    foreach (lines[i]) do_txn(0, pattern_write(lines[i], 1, i));

    fork
      for (int i = 0; i < writes && pattern_next < 256; i++) begin
        port[0].send(pattern_write(lines[$urandom_range(lines.size() - 1)], 1,
                                   $urandom_range(15)));
        cycles($urandom_range(12));
      end
      for (int i = 0; i < 2 * writes; i++) begin
        txn = pattern_read(lines[$urandom_range(lines.size() - 1)], 1, $urandom_range(15));
        reads.push_back(txn);
        port[1].send(txn);
        cycles($urandom_range(8));
      end
    join
    wait_idle();
    $display("[%0d] %0d pattern writes and %0d reads done, %0d memory reads, %0d memory writes",
             now(), pattern_next - 1, reads.size(), mem.reads, mem.writes);
    foreach (reads[i]) pattern_check(reads[i]);
    final_check(1);
  endtask

  `include "frb_tb_stream_tests.svh"
  `include "frb_tb_flush_tests.svh"
  `include "frb_tb_atomic_tests.svh"
  `include "frb_tb_maint_tests.svh"
  `include "frb_tb_limit_tests.svh"

  // ------------------------------------------------------------------
  // Run one test by name
  // ------------------------------------------------------------------

  task run(string name);
    test_name = name;
    $display("[%0d] test %s starting", now(), name);
    start_up();
    case (name)
      "top_smoke": test_smoke();
      "top_hit_miss": test_hit_miss();
      "top_random": test_random(192, 1000);
      "top_random_small": test_random(24, 1000);
      "top_short_latency": test_short_latency();
      "top_random_evict": test_random_evict();
      "top_hammer": test_hammer();
      "top_evict_small_part": test_evict_small_part();
      "top_mask_narrow": test_mask_narrow();
      "top_empty_mask": test_empty_mask();
      "top_mem_read_error": test_mem_read_error();
      "top_mem_write_error": test_mem_write_error();
      "top_mem_exokay": test_mem_exokay();
      "top_reset_access": test_reset_access();
      "top_reset_mid": test_reset_mid(1, 20);
      "top_reset_short": test_reset_mid(1, 1);
      "top_exclusive": test_exclusive();
      "top_regs": test_regs();
      "top_illegal_burst": test_illegal_burst();
      "top_atomic": test_atomic();
      "top_wb_order": test_wb_order();
      "top_wrap_revisit": test_wrap_revisit();
      "top_two_miss_set": test_two_miss_set();
      "top_retry_block": test_retry_block();
      "top_hit_latency": test_hit_latency();
      "top_fill_bandwidth": test_fill_bandwidth();
      "top_streams": test_streams();
      "top_amo_ops": test_amo_ops();
      "top_amo_refused": test_amo_refused();
      "top_amo_arith": test_amo_arith();
      "top_amo_evict": test_amo_evict();
      "top_amo_hot": test_amo_hot();
      "top_amo_random": test_amo_random();
      "top_mix_short": test_mix_short();
      "top_amo_mode": test_amo_mode();
      "top_amo_mode_race": test_amo_mode_race();
      "top_amo_displace": test_amo_displace(0);
      "top_amo_displace_maint": test_amo_displace(1);
      "top_amo_victim": test_amo_victim(0);
      "top_amo_victim_maint": test_amo_victim(1);
      "top_line_versions": test_line_versions();
      default: begin
        run_stream_test(name, stream_test_found);
        flush_test_found = 0;
        maint_test_found = 0;
        limit_test_found = 0;
        if (!stream_test_found) run_flush_test(name, flush_test_found);
        if (!stream_test_found && !flush_test_found) run_maint_test(name, maint_test_found);
        if (!stream_test_found && !flush_test_found && !maint_test_found) begin
          run_limit_test(name, limit_test_found);
        end
        if (!(stream_test_found || flush_test_found || maint_test_found || limit_test_found)) begin
          expect_true(0, $sformatf("no test named %s", name));
        end
      end
    endcase
  endtask

endclass
