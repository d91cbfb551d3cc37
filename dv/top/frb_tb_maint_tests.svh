// Maintenance, register and mixed tests

  bit maint_test_found;
  bit maint_traffic_stop;
  int maint_busy_seen;
  int maint_wb_open;

  // Slot clears, retires and ring zeroing also set STATUS.MAINT_BUSY
  bit maint_other_origins;
  longint maint_started_at;
  longint maint_done_at;
  string maint_op_name[4] = '{"CLEAN", "INVALIDATE", "CLEAN_INVALIDATE", "ZERO"};

  // ------------------------------------------------------------------
  // Maintenance helpers
  // ------------------------------------------------------------------

  // Write a maintenance register and compare PSLVERR with the model
  task maint_reg(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, string name,
                 logic [3:0] strb = 4'hf);
    bit slverr;
    int verdict;
    verdict = frb_maint_reg_write(int'(addr), int'(data), int'(strb), now());
    apb.write_strb(addr, data, strb, slverr);
    expect_true(slverr == (verdict == 1), $sformatf(
                "%s: PSLVERR %0d, expected %0d", name, slverr, verdict == 1));
    if (verdict == 2) maint_started_at = now();
  endtask

  // Name each maintenance register for the messages
  function string maint_reg_name(logic [APB_ADDR_W-1:0] addr);
    case (addr)
      REG_MAINT_CMD: return "MAINT_CMD";
      REG_MAINT_START_LO: return "MAINT_START_LO";
      REG_MAINT_START_HI: return "MAINT_START_HI";
      REG_MAINT_END_LO: return "MAINT_END_LO";
      REG_MAINT_END_HI: return "MAINT_END_HI";
      default: return "MAINT_STATUS";
    endcase
  endfunction

  // Walk the registers by address; a local array of strings with an
  // initializer crashed the Verilator build of this task at its return
  task maint_regs_check(string when);
    for (int i = 0; i < 6; i++) begin
      logic [APB_ADDR_W-1:0] addr;
      addr = REG_MAINT_CMD + APB_ADDR_W'(4 * i);
      expect_reg(addr, 32'(frb_maint_reg_read(int'(addr))), {maint_reg_name(addr), " ", when});
    end
  endtask

  // Program the range and start a command
  task maint_start_addr(int op, bit range, int part, longint start_addr, longint end_addr);
    if (range) begin
      maint_reg(REG_MAINT_START_LO, start_addr[31:0], "MAINT_START_LO");
      maint_reg(REG_MAINT_START_HI, 32'(start_addr[39:32]), "MAINT_START_HI");
      maint_reg(REG_MAINT_END_LO, end_addr[31:0], "MAINT_END_LO");
      maint_reg(REG_MAINT_END_HI, 32'(end_addr[39:32]), "MAINT_END_HI");
    end
    maint_reg(REG_MAINT_CMD, 32'h8000_0000 | 32'(part << 8) | 32'(range << 4) | 32'(op),
              "MAINT_CMD with START");
    $display("[%0d] %s by %s started, partition %0d%s", now(), maint_op_name[op],
             range ? "range" : "partition", part, range ? $sformatf(
             ", range %010h to %010h", start_addr, end_addr) : "");
  endtask

  task maint_start(int op, bit range, int part, longint first_la = 0, longint lines = 0);
    maint_start_addr(op, range, part, first_la * LINE_BYTES, (first_la + lines) * LINE_BYTES);
  endtask

  // Poll MAINT_STATUS until DONE, then close the command in the model and clear MAINT_DONE
  task maint_wait(int limit = 200000, bit irq_enabled = 0, bit keep_irq = 0);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] top_status;
    logic [APB_DATA_W-1:0] irq_status;
    longint start;
    bit done;
    int bad;
    start = now();
    done  = 0;
    forever begin
      apb.read_ok(REG_MAINT_STATUS, status);
      if (status[1]) begin
        done = 1;
        break;
      end
      if (!status[0]) begin
        expect_true(0, $sformatf("MAINT_STATUS %0h: neither BUSY nor DONE after START", status));
        break;
      end
      apb.read_ok(REG_STATUS, top_status);
      if (top_status[STATUS_MAINT_BUSY_BIT]) maint_busy_seen++;
      if (now() - start > limit) break;
    end
    maint_done_at = now();
    expect_true(done, $sformatf("MAINT_STATUS.DONE not set %0d cycles after START",
                                now() - maint_started_at));
    expect_true(!status[0], "MAINT_STATUS.BUSY still set with DONE");
    $display("[%0d] maintenance done after %0d cycles, MAINT_STATUS %0h", now(),
             now() - maint_started_at, status);
    bad = frb_maint_complete(now());
    expect_true(bad == 0, $sformatf("%0d lines in scope without their latest data in memory", bad));
    expect_true(status == 32'(frb_maint_reg_read(int'(REG_MAINT_STATUS))), $sformatf(
                "MAINT_STATUS %0h at completion, expected %0h", status,
                frb_maint_reg_read(int'(REG_MAINT_STATUS))));

    // The interrupt follows the status bit and its enable
    if (keep_irq) return;
    apb.read_ok(REG_IRQ_STATUS, irq_status);
    expect_true(irq_status[IRQ_MAINT_DONE], "IRQ_STATUS.MAINT_DONE not set at completion");
    if (irq_enabled) expect_true(stream.irq, "irq low with MAINT_DONE set and enabled");
    apb.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_MAINT_DONE);
    apb.read_ok(REG_IRQ_STATUS, irq_status);
    expect_true(!irq_status[IRQ_MAINT_DONE], "IRQ_STATUS.MAINT_DONE not cleared by W1C");
    if (!maint_other_origins) begin
      apb.read_ok(REG_STATUS, top_status);
      expect_true(!top_status[STATUS_MAINT_BUSY_BIT], "STATUS.MAINT_BUSY set after completion");
    end
  endtask

  // Keep a port busy with traffic until told to stop
  task maint_feed(int index, frb_tb_traffic traffic, frb_tb_traffic extra = null,
                  int extra_pct = 0);
    while (!maint_traffic_stop) begin
      if (extra != null && $urandom_range(99) < extra_pct) port[index].send(extra.make());
      else port[index].send(traffic.make());
    end
  endtask

  // Give an aligned block of fresh lines, one line in each slice and set it covers
  function longint fresh_block(int set_base, int lines);
    longint la;
    int tags;
    tags = lines > 2048 ? lines / 2048 : 1;
    next_tag = (next_tag / tags + 1) * tags - 1;
    la = fresh_la(0, set_base);
    next_tag += tags;
    return la & ~longint'(lines - 1);
  endfunction

  function longint conflict_la(longint la);
    return fresh_la(int'(slice_of(LA_W'(la))), int'(la[10:2]));
  endfunction

  // Write lines from both ports and wait; partial writes need a fill
  task write_lines(longint lines[$], int part, int full_pct = 100);
    foreach (lines[i]) begin
      port[i % 2].send(line_write(lines[i], part, $urandom_range(99) < full_pct, i % 16));
    end
    wait_idle();
  endtask

  // Read a line and tell whether it came from memory
  task read_missed(longint la, int part, output bit missed);
    int reads_earlier;
    reads_earlier = mem.reads_of(la);
    do_txn($urandom_range(1), line_read(la, part, $urandom_range(15)));
    missed = mem.reads_of(la) != reads_earlier;
  endtask

  // Wait until every write-back that memory has taken an AW for has its B
  task wait_writes_issued(int count_before, int expected, int limit = 400);
    longint start;
    start = now();
    while (mem.writes - count_before < expected && now() - start < limit) @(posedge ctrl.clk);
  endtask

  // Wait until memory has been idle for a while, so queued write-backs have gone out
  task wait_memory_quiet(int quiet = 200);
    int idle_for;
    idle_for = 0;
    while (idle_for < quiet) begin
      @(posedge ctrl.clk);
      idle_for = mem.idle() ? idle_for + 1 : 0;
    end
  endtask

  function void slow_memory(int lat_min, int lat_max);
    mem.lat_min = lat_min;
    mem.lat_max = lat_max;
    mem.interleave_pct = knob("mem_interleave_pct", 30);
    mem.exokay_pct = knob("mem_exokay_pct", 5);
    mem.arready_pct = 80;
    mem.awready_pct = 80;
    mem.wready_pct = 80;
  endfunction

  // ------------------------------------------------------------------
  // Every operation by range and by partition beside traffic
  // ------------------------------------------------------------------

  task maint_ops_phase(int op, bit range, frb_tb_traffic traffic, int round);
    int scope_part = 3;
    int evict_part = 5;
    int read_part = 1;
    longint block;
    longint in_range[$];
    longint outside[$];
    longint evictors[$];
    longint named[$];
    longint written[$];
    bit evicted[longint];
    bit missed;
    int writes_before;
    int misses;
    int owned_misses;
    frb_tb_traffic scope_reads;
    $display("[%0d] phase %0d: %s by %s", now(), round, maint_op_name[op],
             range ? "range" : "partition");

    // Dirty and clean lines of the scope partition, in range and outside it
    block = fresh_block(64 * (round % 8), 32);
    for (int i = 0; i < 32; i++) in_range.push_back(block + i);
    block = fresh_block(64 * (round % 8) + 32, 8);
    for (int i = 0; i < 8; i++) outside.push_back(block + i);
    foreach (in_range[i]) if (i % 8 != 7) written.push_back(in_range[i]);
    write_lines(written, scope_part, 70);
    write_lines(outside, scope_part, 70);
    for (int i = 7; i < 32; i += 8) do_txn(0, line_read(in_range[i], scope_part, 1));

    // Leave some scope lines in the write-back buffer with slow write responses
    writes_before = mem.writes;
    for (int i = 0; i < 32; i += 4) begin
      for (int j = 0; j < 5; j++) evictors.push_back(conflict_la(in_range[i]));
    end
    write_lines(evictors, evict_part);
    wait_writes_issued(writes_before, 16, 2000);
    foreach (in_range[i]) evicted[in_range[i]] = mem.writes_of(in_range[i]) > 0;
    foreach (outside[i]) evicted[outside[i]] = mem.writes_of(outside[i]) > 0;
    misses = 0;
    foreach (in_range[i]) misses += evicted[in_range[i]];
    $display("[%0d] %0d scope lines wait in the write-back buffer, %0d write-backs open", now(),
             misses, mem.writes - writes_before);

    // Traffic beside the command, reading the scope only where the operation allows it
    scope_reads = new();
    foreach (in_range[i]) scope_reads.add_line(in_range[i]);
    scope_reads.parts = '{read_part};
    scope_reads.write_pct = 0;
    scope_reads.long_pct = 0;
    scope_reads.exclusive_pct = 0;
    maint_traffic_stop = 0;
    fork
      maint_feed(0, traffic, scope_reads, op == MAINT_CLEAN || op == MAINT_ZERO ? 20 : 0);
      maint_feed(1, traffic, scope_reads, op == MAINT_CLEAN || op == MAINT_ZERO ? 20 : 0);
    join_none
    cycles($urandom_range(60, 20));

    // Name the lines in scope to the model
    maint_start(op, range, scope_part, in_range[0], 32);
    $display("[%0d] %0d write-backs wait for their B as the command starts", now(),
             mem.open_wr_la.num());
    if (mem.open_wr_la.num() > 0) maint_wb_open++;
    if (range) begin
      foreach (in_range[i]) named.push_back(in_range[i]);
    end else begin
      foreach (in_range[i]) begin
        if (op != MAINT_ZERO || !evicted[in_range[i]]) named.push_back(in_range[i]);
      end
      foreach (outside[i]) begin
        if (op != MAINT_ZERO || !evicted[outside[i]]) named.push_back(outside[i]);
      end
    end
    foreach (named[i]) frb_maint_line(named[i], !evicted.exists(named[i]) || !evicted[named[i]],
                                      16'h0f00);
    maint_wait();
    maint_traffic_stop = 1;
    wait_idle();

    // Dropped lines miss; lines out of scope and other owners' lines still hit
    if (op == MAINT_INVALIDATE || op == MAINT_CLEAN_INVALIDATE) begin
      misses = 0;
      foreach (named[i]) begin
        read_missed(named[i], read_part, missed);
        misses += missed;
      end
      expect_true(misses == named.size(), $sformatf(
                  "%0d of %0d lines in scope were still resident after %s", named.size() - misses,
                  named.size(), maint_op_name[op]));
    end
    owned_misses = 0;
    if (range) begin
      foreach (outside[i]) begin
        read_missed(outside[i], read_part, missed);
        owned_misses += missed;
      end
    end
    misses = 0;
    foreach (evictors[i]) begin
      if (mem.writes_of(evictors[i]) == 0) begin
        read_missed(evictors[i], read_part, missed);
        misses += missed;
      end
    end
    expect_true(owned_misses == 0 && misses == 0, $sformatf(
                "%s touched lines out of scope: %0d outside the range, %0d of another partition",
                maint_op_name[op], owned_misses, misses));
    if (op == MAINT_ZERO) begin
      foreach (named[i]) do_txn(i % 2, line_read(named[i], read_part, i % 8));
    end

    // Clean out both blocks by range, so no later partition command meets them
    maint_start(MAINT_CLEAN_INVALIDATE, 1, scope_part, in_range[0], 32);
    foreach (in_range[i]) frb_maint_line(in_range[i], 1, 16'h0f00);
    maint_wait();
    maint_start(MAINT_CLEAN_INVALIDATE, 1, scope_part, outside[0], 8);
    foreach (outside[i]) frb_maint_line(outside[i], 1, 16'h0f00);
    maint_wait();
  endtask

  task test_maint_ops();
    frb_tb_traffic traffic = new();
    int ops[$];
    slow_memory(40, knob("mem_lat_max", 600));
    set_part(0, 16'hffff);
    set_part(1, 16'h00ff);
    set_part(3, 16'h0f00);
    set_part(5, 16'h0f00);
    apb.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_MAINT_DONE);
    for (int i = 0; i < 64; i++) traffic.add_line(random_la());
    traffic.parts = '{1};
    traffic.max_len = 31;
    ops = '{MAINT_CLEAN, MAINT_INVALIDATE, MAINT_CLEAN_INVALIDATE, MAINT_ZERO};
    ops.shuffle();
    for (int i = 0; i < 8; i++) maint_ops_phase(ops[i % 4], i < 4, traffic, i);
    expect_true(maint_busy_seen > 0, "STATUS.MAINT_BUSY never seen during a command");
    expect_true(maint_wb_open > 0, "no command started with a write-back waiting for its B");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // ZERO: allocation without a read, DIRTY result, empty mask, empty range
  // ------------------------------------------------------------------

  task test_maint_zero();
    longint block;
    longint lines[$];
    longint evictors[$];
    bit missed;
    int reads_before;
    int writes_before;
    int bad;
    logic [APB_DATA_W-1:0] status;
    slow_memory(20, 200);
    set_part(0, 16'hfffc);
    set_part(2, 16'h0003);
    set_part(6, 16'h0000);

    // Half the range resident and dirty, half missing
    block = fresh_block(128, 16);
    for (int i = 0; i < 16; i++) lines.push_back(block + i);
    for (int i = 0; i < 16; i += 2) do_txn(i % 4 / 2, line_write(lines[i], 2, 0, i));
    reads_before = mem.reads;
    maint_start(MAINT_ZERO, 1, 2, block, 16);
    foreach (lines[i]) frb_maint_line(lines[i], i % 2 == 0, 16'h0003);
    maint_wait();
    expect_true(mem.reads == reads_before, $sformatf(
                "ZERO by range read %0d lines from memory", mem.reads - reads_before));

    // Zero lines hit, then leave DIRTY and come back zero from memory
    foreach (lines[i]) begin
      read_missed(lines[i], 2, missed);
      expect_true(!missed, $sformatf("line %09h missed after ZERO allocated it", lines[i]));
    end
    foreach (lines[i]) begin
      for (int j = 0; j < 6 && mem.writes_of(lines[i]) == 0; j++) begin
        writes_before = mem.writes;
        evictors.push_back(conflict_la(lines[i]));
        do_txn(j % 2, line_write(evictors[$], 2, 1, j));
        wait_writes_issued(writes_before, 1, 300);
      end
    end
    wait_memory_quiet();
    bad = 0;
    foreach (lines[i]) begin
      expect_true(mem.writes_of(lines[i]) > 0, $sformatf(
                  "zero line %09h evicted without a write-back", lines[i]));
      bad += frb_maint_mem_check(lines[i], 0, now()) != 0;
    end
    expect_true(bad == 0, $sformatf("%0d evicted zero lines not zero in memory", bad));
    foreach (lines[i]) begin
      read_missed(lines[i], 0, missed);
      expect_true(missed, $sformatf("line %09h still resident after its eviction", lines[i]));
    end

    // An empty mask leaves missing lines alone and sets ERR; resident lines are zeroed
    lines.delete();
    block = fresh_block(192, 8);
    for (int i = 0; i < 8; i++) lines.push_back(block + i);
    do_txn(0, line_write(lines[1], 0, 1, 1));
    do_txn(1, line_write(lines[4], 0, 0, 2));
    reads_before = mem.reads;
    maint_start(MAINT_ZERO, 1, 6, block, 8);
    foreach (lines[i]) frb_maint_line(lines[i], i == 1 || i == 4, 16'h0000);
    maint_wait();
    expect_reg(REG_MAINT_STATUS, 32'h6, "MAINT_STATUS after ZERO with an empty mask");
    expect_true(mem.reads == reads_before, "ZERO with an empty mask read memory");
    foreach (lines[i]) begin
      read_missed(lines[i], 0, missed);
      expect_true(missed == !(i == 1 || i == 4), $sformatf(
                  "line %0d of the range %s after ZERO with an empty mask", i,
                  missed ? "missing" : "resident"));
    end

    // Empty ranges complete at once, touch nothing and clear ERR
    reads_before = mem.reads;
    writes_before = mem.writes;
    maint_start_addr(MAINT_CLEAN_INVALIDATE, 1, 0, block * LINE_BYTES, block * LINE_BYTES);
    maint_wait(32);
    expect_reg(REG_MAINT_STATUS, 32'h2, "MAINT_STATUS after an empty range");
    maint_start_addr(MAINT_ZERO, 1, 0, (block + 8) * LINE_BYTES, block * LINE_BYTES);
    maint_wait(32);
    expect_true(mem.reads == reads_before && mem.writes == writes_before,
                "an empty range reached memory");
    foreach (lines[i]) do_txn(i % 2, line_read(lines[i], 0, i));
    apb.read_ok(REG_IRQ_STATUS, status);
    expect_true(status == 0, $sformatf("IRQ_STATUS %03h after the zero tests", status));
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Registers of maintenance, refusals while BUSY, DONE and the interrupt
  // ------------------------------------------------------------------

  task test_maint_busy();
    longint base;
    longint dirty[$];
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] irq_status;
    slow_memory(300, 600);
    frb_maint_reset();

    // Reset values, fields and reserved bits
    maint_regs_check("after reset");
    maint_reg(REG_MAINT_START_LO, 32'hffff_ffff, "MAINT_START_LO all ones");
    maint_reg(REG_MAINT_START_HI, 32'hffff_ffff, "MAINT_START_HI all ones");
    maint_reg(REG_MAINT_END_LO, 32'hffff_ffff, "MAINT_END_LO all ones");
    maint_reg(REG_MAINT_END_HI, 32'hffff_ffff, "MAINT_END_HI all ones");
    maint_reg(REG_MAINT_CMD, 32'h7fff_ffff, "MAINT_CMD all fields without START");
    maint_regs_check("with all bits written");
    maint_reg(REG_MAINT_START_LO, 32'h1234_5678, "MAINT_START_LO low byte", 4'b0001);
    maint_reg(REG_MAINT_CMD, 32'h0000_0000, "MAINT_CMD second byte", 4'b0010);
    maint_regs_check("after strobed writes");
    expect_refused(1, REG_MAINT_STATUS, 32'h7, "write to MAINT_STATUS");

    // A long CLEAN over 1 MiB with dirty lines in it
    base = fresh_block(0, 16384);
    for (int i = 0; i < 64; i++) dirty.push_back(base + 256 * i + $urandom_range(255));
    write_lines(dirty, 0, 50);
    apb.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_MAINT_DONE);
    maint_start(MAINT_CLEAN, 1, 4, base, 16384);
    foreach (dirty[i]) frb_maint_line(dirty[i], 1, 16'hffff);
    apb.read_ok(REG_STATUS, status);
    expect_true(status[STATUS_MAINT_BUSY_BIT], "STATUS.MAINT_BUSY clear after START");
    apb.read_ok(REG_MAINT_STATUS, status);
    expect_true(status == 32'h1, $sformatf("MAINT_STATUS %0h after START, expected BUSY", status));
    expect_true(!stream.irq, "irq high while the command runs");

    // Every write to the command registers is refused while BUSY
    maint_reg(REG_MAINT_CMD, 32'h8000_0013, "MAINT_CMD while BUSY");
    maint_reg(REG_MAINT_CMD, 32'h0000_0001, "MAINT_CMD without START while BUSY");
    maint_reg(REG_MAINT_START_LO, 32'h0000_1000, "MAINT_START_LO while BUSY");
    maint_reg(REG_MAINT_START_HI, 32'h0000_0001, "MAINT_START_HI while BUSY");
    maint_reg(REG_MAINT_END_LO, 32'h0000_2000, "MAINT_END_LO while BUSY");
    maint_reg(REG_MAINT_END_HI, 32'h0000_0002, "MAINT_END_HI while BUSY");
    maint_regs_check("after refused writes");
    apb.read_ok(REG_IRQ_STATUS, irq_status);
    expect_true(!irq_status[IRQ_MAINT_DONE], "IRQ_STATUS.MAINT_DONE set while BUSY");
    maint_wait(200000, 1);
    expect_true(!stream.irq, "irq high after MAINT_DONE was cleared");
    maint_regs_check("after completion");

    // DONE clears when the next command starts
    maint_start(MAINT_CLEAN, 0, 4);
    apb.read_ok(REG_MAINT_STATUS, status);
    expect_true(!status[1], $sformatf("MAINT_STATUS %0h: DONE not cleared by START", status));
    maint_wait();
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Commands written during the reset walk and a reset in mid-command
  // ------------------------------------------------------------------

  // Hold an APB read from the cycle in which reset ends
  task apb_read_at_reset_end(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                             output int wait_states, output bit slverr);
    ctrl.rst_n <= 1'b1;
    stream.psel <= 1'b1;
    stream.penable <= 1'b0;
    stream.pwrite <= 1'b0;
    stream.paddr <= addr;
    stream.pstrb <= 4'h0;
    @(posedge ctrl.clk);
    stream.penable <= 1'b1;
    wait_states = 0;
    forever begin
      @(posedge ctrl.clk);
      if (stream.pready) break;
      if (++wait_states > 100) break;
    end
    data = stream.prdata;
    slverr = stream.pslverr;
    stream.psel <= 1'b0;
    stream.penable <= 1'b0;
  endtask

  task reset_block(int low_cycles, logic [APB_ADDR_W-1:0] first_addr, string first_name,
                   logic [APB_DATA_W-1:0] first_value, output longint reset_end);
    logic [APB_DATA_W-1:0] data;
    int wait_states;
    bit slverr;
    #($urandom_range(CLK_PERIOD - 2, 1));
    ctrl.rst_n = 1'b0;
    frb_model_reset();
    reset_parts();
    frb_maint_drop();
    frb_sketch_reset();
    frb_stash_reset();
    stream_parts_reset();
    stream.dig_tvalid <= 1'b0;
    stream.stash_tvalid <= 1'b0;
    repeat (low_cycles) @(posedge ctrl.clk);
    reset_end = now() + 1;
    apb_read_at_reset_end(first_addr, data, wait_states, slverr);
    $display("[%0d] APB read of %s in the first cycle after reset: %08h, %0d wait states", now(),
             first_name, data, wait_states);
    expect_true(wait_states == 0 && !slverr && data == first_value, $sformatf(
                "%s read %08h with %0d wait states and PSLVERR %0d in the first cycle after reset",
                first_name, data, wait_states, slverr));
  endtask

  task test_maint_reset();
    longint reset_end;
    longint block;
    longint base;
    longint dirty[$];
    longint done_at;
    longint last_zero;
    logic [APB_DATA_W-1:0] status;
    int writes_before;
    bit missed;
    bit slverr;
    slow_memory(200, 400);

    // A command written during the walk waits for it
    reset_block(4, REG_MAINT_STATUS, "MAINT_STATUS", 0, reset_end);
    block = fresh_block(256, 16);
    maint_start(MAINT_ZERO, 1, 0, block, 16);
    for (int i = 0; i < 16; i++) frb_maint_line(block + i, 0, 16'hffff);
    apb.read(REG_MAINT_CMD, status, slverr);
    expect_true(apb.last_wait == 0 && !slverr, "MAINT_CMD read stalled during the walk");
    apb.read_ok(REG_STATUS, status);
    expect_true(!status[0], "STATUS.INIT_DONE set a few cycles after reset");
    expect_true(status[STATUS_MAINT_BUSY_BIT], "STATUS.MAINT_BUSY clear with a command waiting");
    apb.read_ok(REG_MAINT_STATUS, status);
    expect_true(status == 32'h1, $sformatf("MAINT_STATUS %0h during the walk, expected BUSY",
                                           status));

    // A slot ARM and a ring enable written during the walk wait too
    slot_program(0, 40'h48_0000_0000, 6, 0, 1);
    slot_arm(0, 1);
    apb.write_ok(STASH_BASE_LO_ADDR, 32'h0);
    apb.write_ok(STASH_BASE_HI_ADDR, 32'h5c);
    apb.write_ok(STASH_SIZE_ADDR, 32'h3);
    apb.write_ok(STASH_CTRL_ADDR, 32'h21);
    frb_stash_enable(40'h5c_0000_0000, 3);
    apb.read_ok(REG_STATUS, status);
    $display("[%0d] ZERO, ARM and ring enable written %0d cycles after reset, STATUS %0h", now(),
             now() - reset_end, status);
    expect_true(!status[0], "the walk ended before the commands were written");
    expect_reg(SLOT_STATUS_ADDR, 32'h1, "SLOT_STATUS with an ARM waiting for the walk");
    forever begin
      apb.read_ok(REG_STATUS, status);
      if (status[0] || now() - reset_end > 1100) break;
      apb.read_ok(REG_MAINT_STATUS, status);
      expect_true(status == 32'h1, $sformatf("MAINT_STATUS %0h during the walk", status));
    end
    wait_init_done(reset_end, done_at, last_zero);
    maint_other_origins = 1;
    maint_wait();
    maint_other_origins = 0;
    wait_slot(0, MODEL_SLOT_READY);
    for (int i = 0; i < 200; i++) begin
      apb.read_ok(REG_STATUS, status);
      if (status[STATUS_STASH_READY_BIT]) break;
      cycles(16);
    end
    expect_true(status[STATUS_STASH_READY_BIT], "ring enabled during the walk never became ready");
    for (int i = 0; i < 16; i++) do_txn(i % 2, line_read(block + i, 0, i));

    // Reset while a long CLEAN_INVALIDATE runs; the queue empties and nothing is written back
    base = fresh_block(0, 16384);
    for (int i = 0; i < 64; i++) dirty.push_back(base + 256 * i + $urandom_range(255));
    write_lines(dirty, 0, 50);
    maint_start(MAINT_CLEAN_INVALIDATE, 1, 0, base, 16384);
    cycles($urandom_range(600, 100));
    apb.read_ok(REG_MAINT_STATUS, status);
    expect_true(status == 32'h1, $sformatf("MAINT_STATUS %0h before the reset, expected BUSY",
                                           status));
    $display("[%0d] asserting reset in mid-command", now());
    reset_block($urandom_range(20, 1), REG_MAINT_STATUS, "MAINT_STATUS", 0, reset_end);
    writes_before = mem.writes;
    fork
      access_after_reset(reset_end);
      begin
        cycles(3000);
      end
    join
    expect_true(mem.writes == writes_before, $sformatf(
                "%0d write-backs after a reset", mem.writes - writes_before));
    maint_regs_check("after a reset in mid-command");
    apb.read_ok(REG_STATUS, status);
    expect_true(status == 32'h1, $sformatf("STATUS %0h after the walk, expected INIT_DONE only",
                                           status));
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after a reset in mid-command");

    // The lines come from memory again and a new command runs normally
    foreach (dirty[i]) if (i < 8) begin
      read_missed(dirty[i], 0, missed);
      expect_true(missed, "a line stayed resident through reset");
    end
    maint_start(MAINT_CLEAN_INVALIDATE, 1, 0, base, 16384);
    for (int i = 0; i < 8; i++) frb_maint_line(dirty[i], 1, 16'hffff);
    maint_wait();
    final_check();
  endtask

  // ------------------------------------------------------------------
  // A command over a line whose only copy waits in the write-back buffer
  // ------------------------------------------------------------------

  task test_maint_wb_wait();
    longint x;
    longint y;
    longint aw_at;
    longint start;
    int ops[2] = '{MAINT_CLEAN_INVALIDATE, MAINT_CLEAN};
    set_part(0, 16'hfffe);
    set_part(4, 16'h0001);
    mem.lat_min = 2000;
    mem.lat_max = 2000;
    apb.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_MAINT_DONE);
    for (int round = 0; round < 4; round++) begin
      x = fresh_la(round, 240 + round);
      y = fresh_la(round, 240 + round);
      do_txn(0, line_write(x, 4, 1, 1));
      do_txn(1, line_write(y, 4, 1, 2));
      start = now();
      while (mem.writes_of(x) == 0 && now() - start < 1000) @(posedge ctrl.clk);
      aw_at = now();
      expect_true(mem.writes_of(x) == 1, "the evicted line was not written back");

      // The B comes 2,000 cycles after the AW; DONE must wait for it
      maint_start(ops[round % 2], 1, 4, x, 1);
      frb_maint_line(x, 0, 16'h0001);
      maint_wait(20000, 1);
      $display("[%0d] DONE %0d cycles after the write-back's AW", now(), maint_done_at - aw_at);
      expect_true(maint_done_at - aw_at >= 2000, $sformatf(
                  "%s completed %0d cycles after the AW, before the write-back's B",
                  maint_op_name[ops[round % 2]], maint_done_at - aw_at));
      do_txn(0, line_read(x, 0, 3));
    end
    final_check(0);
  endtask

  // ------------------------------------------------------------------
  // Maintenance meeting a pending line, and a CLEAN in the write-back order
  // ------------------------------------------------------------------

  // Read miss, then INVALIDATE or CLEAN_INVALIDATE and two same-ID writes before the fill
  task test_maint_pending();
    longint la;
    frb_tb_txn read;
    frb_tb_txn first;
    frb_tb_txn second;
    longint start;
    int op;
    mem.lat_min = 300;
    mem.lat_max = 300;
    for (int round = 0; round < 8; round++) begin
      op = round % 2 ? MAINT_CLEAN_INVALIDATE : MAINT_INVALIDATE;
      la = fresh_la(round % NUM_SLICES, 300 + round);
      read = line_read(la, 0, 1);
      port[0].send(read);
      start = now();
      while (mem.reads_of(la) == 0 && now() - start < 200) @(posedge ctrl.clk);
      expect_true(mem.reads_of(la) == 1, "read miss did not reach memory");
      maint_start(op, 1, 0, la, 1);
      frb_maint_line(la, 1, 16'hffff);
      first = line_write(la, 0, 0, 7);
      second = burst(1, la * LINE_BYTES + 8 * $urandom_range(3), 3, 3, BURST_INCR, 0, 7);
      port[1].send(first);
      port[1].send(second);
      expect_true(mem.reads_of(la) == 1 && !read.done, "the fill returned before the writes");
      wait_idle();
      maint_wait();
      expect_true(first.bresp == RESP_OKAY && second.bresp == RESP_OKAY,
                  "a write beside maintenance on a pending line failed");
      do_txn(0, line_read(la, 0, 2));
      do_txn(1, burst(0, la * LINE_BYTES + 8, 3, 3, BURST_INCR, 0, 3));
    end
    final_check();
  endtask

  // CLEAN puts version 1 in the write-back buffer, version 2 is evicted behind it
  task test_maint_wb_order();
    longint x;
    longint y;
    int two_writes;
    int bad;
    set_part(0, 16'hfffe);
    set_part(4, 16'h0001);
    mem.lat_min = 1;
    mem.lat_max = 400;
    mem.interleave_pct = 30;
    two_writes = 0;
    bad = 0;
    for (int round = 0; round < 12; round++) begin
      x = fresh_la(round % NUM_SLICES, 220 + round);
      y = fresh_la(round % NUM_SLICES, 220 + round);
      do_txn(0, line_write(x, 4, round % 2, 1));
      maint_start(MAINT_CLEAN, 1, 4, x, 1);
      cycles(40);
      do_txn(1, line_write(x, 4, 1, 2));
      do_txn(1, line_write(y, 4, 1, 3));
      maint_wait();
      wait_memory_quiet();
      if (mem.writes_of(x) >= 2) two_writes++;
      bad += frb_maint_mem_check(x, 4, now()) != 0;
      do_txn(0, line_read(x, 0, 4));
    end
    $display("[%0d] %0d of 12 rounds had two write-backs of one line", now(), two_writes);
    expect_true(bad == 0, $sformatf("%0d lines ended with an old version in memory", bad));
    expect_true(two_writes > 0, "no round put two versions of a line in the write-back buffer");
    final_check(4);
  endtask

  // ------------------------------------------------------------------
  // A mask narrowed while the partition holds lines in the removed ways
  // ------------------------------------------------------------------

  task test_maint_mask_narrow();
    longint live[$];
    longint others[$];
    longint added[$];
    longint named[$];
    bit missed;
    int count;
    int writes_before;
    set_part(0, 16'h00ff);
    set_part(2, 16'hff00);
    set_part(7, 16'h3000);

    // Eight live lines fill ways 8 to 15; partition 0 holds four more in the set
    for (int i = 0; i < 8; i++) live.push_back(fresh_la(1, 33));
    for (int i = 0; i < 4; i++) others.push_back(fresh_la(1, 33));
    foreach (live[i]) do_txn(0, line_write(live[i], 2, i % 2, i));
    foreach (others[i]) do_txn(1, line_write(others[i], 0, 1, i));
    set_part(2, 16'h0300);

    // The lines keep hitting, and new allocations use ways 8 and 9 only
    count = 0;
    foreach (live[i]) begin
      read_missed(live[i], 2, missed);
      count += missed;
    end
    expect_true(count == 0, $sformatf("%0d live lines missed after the mask was narrowed", count));
    writes_before = mem.writes;
    for (int i = 0; i < 4; i++) added.push_back(fresh_la(1, 33));
    foreach (added[i]) do_txn(0, line_write(added[i], 2, 0, i));
    wait_writes_issued(writes_before, 4, 2000);
    wait_memory_quiet();
    // Four allocations into two full ways evict four dirty lines, at most two of them live
    count = 0;
    foreach (live[i]) count += mem.writes_of(live[i]) > 0;
    expect_true(count <= 2, $sformatf("%0d live lines evicted with two ways allowed", count));
    foreach (added[i]) count += mem.writes_of(added[i]) > 0;
    expect_true(count == 4, $sformatf("%0d lines evicted by four allocations", count));
    foreach (others[i]) begin
      expect_true(mem.writes_of(others[i]) == 0, "a line of partition 0 was evicted");
    end

    // CLEAN_INVALIDATE by partition reaches the lines in the removed ways
    maint_start(MAINT_CLEAN_INVALIDATE, 0, 2);
    foreach (live[i]) frb_maint_line(live[i], 1, 16'h0300);
    foreach (added[i]) frb_maint_line(added[i], 1, 16'h0300);
    maint_wait();
    count = 0;
    foreach (live[i]) begin
      read_missed(live[i], 7, missed);
      count += !missed;
    end
    foreach (added[i]) begin
      read_missed(added[i], 7, missed);
      count += !missed;
    end
    expect_true(count == 0, $sformatf("%0d lines of partition 2 resident after CLEAN_INVALIDATE",
                                      count));
    count = 0;
    foreach (others[i]) begin
      read_missed(others[i], 0, missed);
      count += missed;
    end
    expect_true(count == 0, "CLEAN_INVALIDATE by partition 2 removed lines of partition 0");

    // ZERO by partition reaches them too, after allocations under the narrow mask
    set_part(2, 16'hff00);
    live.delete();
    added.delete();
    for (int i = 0; i < 8; i++) live.push_back(fresh_la(2, 34));
    foreach (live[i]) do_txn(1, line_write(live[i], 2, 1, i));
    set_part(2, 16'h0300);
    writes_before = mem.writes;
    for (int i = 0; i < 2; i++) added.push_back(fresh_la(2, 34));
    foreach (added[i]) do_txn(0, line_write(added[i], 2, 1, i));
    wait_writes_issued(writes_before, 2, 2000);
    wait_memory_quiet();
    foreach (live[i]) if (mem.writes_of(live[i]) == 0) named.push_back(live[i]);
    foreach (added[i]) if (mem.writes_of(added[i]) == 0) named.push_back(added[i]);
    $display("[%0d] %0d lines evicted by two allocations", now(), 8 + 2 - named.size());
    expect_true(named.size() == 8, "two allocations did not evict exactly two lines");
    maint_start(MAINT_ZERO, 0, 2);
    foreach (named[i]) frb_maint_line(named[i], 1, 16'h0300);
    maint_wait();
    count = 0;
    foreach (named[i]) begin
      read_missed(named[i], 2, missed);
      count += missed;
    end
    expect_true(count == 0, "a zeroed line of partition 2 missed");
    final_check(0);
  endtask

  // ------------------------------------------------------------------
  // Register map
  // ------------------------------------------------------------------

  function bit mapped(logic [APB_ADDR_W-1:0] addr);
    if (addr inside {12'h000, 12'h004, 12'h008, 12'h00c}) return 1;
    if (addr >= 12'h020 && addr < 12'h060) return 1;
    if (addr >= 12'h080 && addr <= 12'h094) return 1;
    if (addr >= 12'h0c0 && addr <= 12'h0dc) return 1;
    if (addr >= 12'h100 && addr <= 12'h114) return 1;
    return addr >= 12'h180 && addr <= 12'h198;
  endfunction

  // Reset value of every register but SLOT_DATA, whose value depends on SLOT_INDEX
  function logic [APB_DATA_W-1:0] reset_value(logic [APB_ADDR_W-1:0] addr);
    if (addr == REG_ID) return BLOCK_ID;
    if (addr == REG_STATUS) return 32'h1;
    if (addr >= 12'h020 && addr < 12'h040) return 32'hffff;
    if (addr >= 12'h040 && addr < 12'h060) return 32'h2;
    if (addr == STASH_SIZE_ADDR) return 32'h1;
    return 32'h0;
  endfunction

  task test_regs_map();
    logic [APB_DATA_W-1:0] data;
    bit slverr;
    int unmapped;
    int worst_wait;
    int data_wait;
    int expected;
    stream_parts_reset();
    frb_maint_reset();

    // Reset values; only SLOT_DATA may take wait states
    worst_wait = 0;
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (!mapped(APB_ADDR_W'(addr)) || addr == SLOT_DATA_ADDR) continue;
      expect_reg(APB_ADDR_W'(addr), reset_value(APB_ADDR_W'(addr)), $sformatf(
                 "register %03h after reset", addr));
      if (apb.last_wait > worst_wait) worst_wait = apb.last_wait;
    end
    expect_true(worst_wait == 0, $sformatf("%0d wait states outside SLOT_DATA", worst_wait));

    // Unmapped addresses read zero with PSLVERR and take no write
    unmapped = 0;
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (mapped(APB_ADDR_W'(addr))) continue;
      apb.read(APB_ADDR_W'(addr), data, slverr);
      if (!slverr || data != 0) begin
        expect_true(0, $sformatf("unmapped %03h read %08h with PSLVERR %0d", addr, data, slverr));
      end
      apb.write(APB_ADDR_W'(addr), 32'hffff_ffff, slverr);
      if (!slverr) expect_true(0, $sformatf("write to unmapped %03h accepted", addr));
      unmapped++;
    end
    checks++;
    $display("[%0d] %0d unmapped addresses read and written", now(), unmapped);
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (!mapped(APB_ADDR_W'(addr)) || addr == SLOT_DATA_ADDR) continue;
      expect_reg(APB_ADDR_W'(addr), reset_value(APB_ADDR_W'(addr)), $sformatf(
                 "register %03h after the unmapped writes", addr));
    end

    // Read-only registers refuse writes and keep their value
    for (int addr = 12'h180; addr <= 12'h198; addr += 4) begin
      expect_refused(1, APB_ADDR_W'(addr), 32'h1234, $sformatf("write to counter %03h", addr));
    end
    expect_refused(1, REG_ID, 0, "write to ID");
    expect_refused(1, REG_STATUS, 32'h7, "write to STATUS");
    expect_refused(1, SLOT_STATUS_ADDR, 32'h33, "write to SLOT_STATUS");
    expect_refused(1, STASH_PROD_ADDR, 32'h5, "write to STASH_PROD");
    expect_refused(1, STASH_DROP_ADDR, 32'h5, "write to STASH_DROP");
    expect_refused(1, STASH_MALFORMED_ADDR, 32'h5, "write to STASH_MALFORMED");
    expect_refused(1, REG_MAINT_STATUS, 32'h7, "write to MAINT_STATUS");

    // Read-write fields and their reserved bits
    apb.write_ok(REG_IRQ_ENABLE, 32'hffff_ffff);
    expect_reg(REG_IRQ_ENABLE, 32'h1ff, "IRQ_ENABLE all ones");
    apb.write_strb(REG_IRQ_ENABLE, 32'h0000_0000, 4'b0010, slverr);
    expect_reg(REG_IRQ_ENABLE, 32'h0ff, "IRQ_ENABLE after a second-byte write");
    apb.write_ok(REG_IRQ_ENABLE, 0);
    for (int part = 0; part < NUM_PARTS; part++) begin
      stream_part(part, $urandom_range(16'hffff, 1), $urandom_range(2), $urandom_range(2));
      expect_reg(REG_PART_MASK0 + APB_ADDR_W'(4 * part), 32'(part_mask_now[part]),
                 $sformatf("PART_MASK%0d", part));
      expect_reg(REG_PART_MODE0 + APB_ADDR_W'(4 * part),
                 32'(part_add_now[part] << 2 | part_lane_now[part]), $sformatf(
                 "PART_MODE%0d", part));
      expect_refused(1, REG_PART_MODE0 + APB_ADDR_W'(4 * part), 32'h3, "PART_MODE with LANE 3");
      expect_refused(1, REG_PART_MODE0 + APB_ADDR_W'(4 * part), 32'hd, "PART_MODE with ADD 3");
      apb.write_ok(REG_PART_MODE0 + APB_ADDR_W'(4 * part), 32'hffff_fff0 |
                   32'(part_add_now[part] << 2 | part_lane_now[part]));
      expect_reg(REG_PART_MODE0 + APB_ADDR_W'(4 * part),
                 32'(part_add_now[part] << 2 | part_lane_now[part]), "PART_MODE reserved bits");
    end
    for (int part = 0; part < NUM_PARTS; part++) stream_part(part, 16'hffff);

    // Sketch registers
    apb.write_ok(SKETCH_CTRL_ADDR, 32'hffff_ffff);
    expect_reg(SKETCH_CTRL_ADDR, 32'h1, "SKETCH_CTRL all ones");
    frb_sketch_set_enable(1);
    sketch_epoch(16'h1234);
    expect_reg(SKETCH_EPOCH_ADDR, 32'h0, "SKETCH_EPOCH after a refused write");
    sketch_enable(0);
    apb.write_ok(SKETCH_EPOCH_ADDR, 32'hffff_abcd);
    void'(frb_sketch_set_epoch(16'habcd));
    expect_reg(SKETCH_EPOCH_ADDR, 32'habcd, "SKETCH_EPOCH");
    expect_refused(1, SLOT_CMD_ADDR, 32'h3, "SLOT_CMD with CMD 3");
    expect_refused(1, SLOT_CMD_ADDR, 32'h12, "RETIRE of an IDLE slot");
    apb.write_ok(SLOT_CMD_ADDR, 32'h10);
    expect_reg(SLOT_CMD_ADDR, 0, "SLOT_CMD");
    apb.write_ok(SLOT_INDEX_ADDR, 32'hffff_ffff);
    expect_reg(SLOT_INDEX_ADDR, 32'h13f, "SLOT_INDEX all ones");

    // SLOT_DATA reset words, fields, reserved words, wait states and WORD advance
    worst_wait = 0;
    for (int slot = 0; slot < 2; slot++) begin
      apb.write_ok(SLOT_INDEX_ADDR, 32'(slot << 8));
      for (int word = 0; word < 3; word++) begin
        apb.read(SLOT_DATA_ADDR, data, slverr);
        data_wait = apb.last_wait;
        if (data_wait > worst_wait) worst_wait = data_wait;
        void'(frb_sketch_slot_read(slot, word, expected));
        expect_true(!slverr && data == expected && data == (word == 2 ? 6 : 0), $sformatf(
                    "slot %0d word %0d reads %08h after reset", slot, word, data));
      end
      expect_reg(SLOT_INDEX_ADDR, 32'(slot << 8 | 3), "SLOT_INDEX after three reads");
      expect_refused(0, SLOT_DATA_ADDR, 0, "read of reserved word 3");
      expect_reg(SLOT_INDEX_ADDR, 32'(slot << 8 | 4), "SLOT_INDEX after a refused read");
      apb.write_ok(SLOT_INDEX_ADDR, 32'(slot << 8 | 8));
      expect_refused(1, SLOT_DATA_ADDR, 32'h1, "write to reserved word 8");
      expect_refused(0, SLOT_DATA_ADDR, 0, "read of reserved word 9");
      apb.write_ok(SLOT_INDEX_ADDR, 32'(slot << 8 | 0));
      reg_write(SLOT_DATA_ADDR, 32'hffff_ffff, 0, "BASE_LO all ones");
      void'(frb_sketch_slot_write(slot, 0, -1));
      reg_write(SLOT_DATA_ADDR, 32'hffff_ffff, 0, "BASE_HI all ones");
      void'(frb_sketch_slot_write(slot, 1, -1));
      reg_write(SLOT_DATA_ADDR, 32'h000f_0005, 1, "GEOMETRY with K 5");
      apb.write_ok(SLOT_INDEX_ADDR, 32'(slot << 8 | 2));
      reg_write(SLOT_DATA_ADDR, 32'h000f_000d, 1, "GEOMETRY with K 13");
      apb.write_ok(SLOT_INDEX_ADDR, 32'(slot << 8 | 2));
      reg_write(SLOT_DATA_ADDR, 32'hfff0_071c, 0, "GEOMETRY with K 12");
      void'(frb_sketch_slot_write(slot, 2, 32'hfff0_071c));
      apb.write_ok(SLOT_INDEX_ADDR, 32'(slot << 8));
      for (int word = 0; word < 3; word++) begin
        apb.read(SLOT_DATA_ADDR, data, slverr);
        if (apb.last_wait > worst_wait) worst_wait = apb.last_wait;
        void'(frb_sketch_slot_read(slot, word, expected));
        expect_true(!slverr && data == expected, $sformatf(
                    "slot %0d word %0d reads %08h, expected %08h", slot, word, data, expected));
      end
    end
    $display("[%0d] SLOT_DATA took at most %0d wait states", now(), worst_wait);

    // ARM refusals that start nothing
    stream_part(4, 16'h0000);
    slot_program(0, 40'h40_0000_0000, 6, 0, 4);
    slot_arm(0, 4);
    stream_part(4, 16'h00ff, LANE_16, ADD_USAT);
    slot_program(0, 40'h40_0000_0000, 6, 1, 4);
    slot_arm(0, 4);
    expect_reg(SLOT_STATUS_ADDR, 0, "SLOT_STATUS after refused ARMs");

    // Stash registers and their refusals
    apb.write_ok(STASH_BASE_LO_ADDR, 32'hffff_ffff);
    expect_reg(STASH_BASE_LO_ADDR, 32'hffff_ff80, "STASH_BASE_LO all ones");
    apb.write_ok(STASH_BASE_HI_ADDR, 32'hffff_ffff);
    expect_reg(STASH_BASE_HI_ADDR, 32'hff, "STASH_BASE_HI all ones");
    expect_refused(1, STASH_SIZE_ADDR, 32'h0, "STASH_SIZE of 0");
    expect_refused(1, STASH_SIZE_ADDR, 32'hf, "STASH_SIZE of 15");
    apb.write_ok(STASH_SIZE_ADDR, 32'hffff_fffe);
    expect_reg(STASH_SIZE_ADDR, 32'he, "STASH_SIZE of 14 with reserved bits");
    expect_refused(1, STASH_CTRL_ADDR, 32'h51, "ring enable past 2^40");
    apb.write_ok(STASH_CTRL_ADDR, 32'hffff_ff8e);
    expect_reg(STASH_CTRL_ADDR, 32'h0, "STASH_CTRL reserved bits with ENABLE clear");
    stream_part(5, 16'h0000);
    apb.write_ok(STASH_BASE_HI_ADDR, 32'h60);
    apb.write_ok(STASH_BASE_LO_ADDR, 32'h0);
    apb.write_ok(STASH_SIZE_ADDR, 32'h1);
    expect_refused(1, STASH_CTRL_ADDR, 32'h51, "ring enable on a partition with an empty mask");
    expect_refused(1, STASH_CONS_ADDR, 32'h1, "STASH_CONS ahead of STASH_PROD");
    apb.write_ok(STASH_CONS_ADDR, 32'h0);
    stream_part(5, 16'h0001);
    ring_enable(5, 40'h60_0000_0000, 1);
    expect_reg(STASH_CTRL_ADDR, 32'h51, "STASH_CTRL enabled");
    expect_refused(1, REG_PART_MASK0 + 20, 32'h0, "PART_MASK5 of zero with the ring on it");
    expect_reg(REG_PART_MASK0 + 20, 32'h1, "PART_MASK5 after a refused write");
    stream_part(5, 16'h0002);
    expect_refused(1, STASH_CTRL_ADDR, 32'h61, "STASH_CTRL PART change while enabled");
    expect_refused(1, STASH_BASE_LO_ADDR, 32'h100, "STASH_BASE_LO while enabled");
    expect_refused(1, STASH_BASE_HI_ADDR, 32'h61, "STASH_BASE_HI while enabled");
    expect_refused(1, STASH_SIZE_ADDR, 32'h2, "STASH_SIZE while enabled");
    apb.write_ok(STASH_CTRL_ADDR, 32'h50);
    frb_stash_disable();
    stream_part(5, 16'h0000);
    expect_reg(STASH_CTRL_ADDR, 32'h50, "STASH_CTRL disabled");
    expect_reg(STASH_BASE_HI_ADDR, 32'h60, "STASH_BASE_HI after refused writes");
    expect_reg(STASH_SIZE_ADDR, 32'h1, "STASH_SIZE after refused writes");
    expect_reg(REG_STATUS, 32'h1, "STATUS after the ring was disabled");
  endtask

  // ------------------------------------------------------------------
  // Interrupts
  // ------------------------------------------------------------------

  // Check that a status bit drives irq through its enable, and clear it
  task irq_bit_check(int bit_index, string name);
    logic [APB_DATA_W-1:0] status;
    apb.read_ok(REG_IRQ_STATUS, status);
    expect_true(status[bit_index], $sformatf("IRQ_STATUS.%s not set by its event", name));
    apb.write_ok(REG_IRQ_ENABLE, 32'h1ff & ~(32'h1 << bit_index));
    cycles(1);
    expect_true(stream.irq == |(status & 32'h1ff & ~(32'h1 << bit_index)), $sformatf(
                "irq with every enable but %s", name));
    apb.write_ok(REG_IRQ_ENABLE, 32'h1 << bit_index);
    cycles(1);
    expect_true(stream.irq, $sformatf("irq low with %s set and enabled", name));
    apb.write_ok(REG_IRQ_STATUS, ~(32'h1 << bit_index));
    apb.read_ok(REG_IRQ_STATUS, status);
    expect_true(status[bit_index], $sformatf("%s cleared by writing ones to the other bits", name));
    apb.write_ok(REG_IRQ_STATUS, 32'h1 << bit_index);
    cycles(1);
    expect_true(!stream.irq, $sformatf("irq high after %s was cleared", name));
    apb.read_ok(REG_IRQ_STATUS, status);
    expect_true(!status[bit_index], $sformatf("%s not cleared by W1C", name));
    apb.write_ok(REG_IRQ_ENABLE, 0);
    $display("[%0d] IRQ_STATUS.%s checked", now(), name);
  endtask

  // Wait until a line's write-back has been sent and answered
  task wait_write_back(longint la);
    longint start;
    start = now();
    while (mem.writes_of(la) == 0 && now() - start < 4000) @(posedge ctrl.clk);
    expect_true(mem.writes_of(la) > 0, $sformatf("line %09h never written back", la));
    wait_memory_idle();
    cycles(4);
  endtask

  // Wait for the read of a line at the memory port; its latency there is fixed
  task fill_request_edge(longint la, output longint beat_at);
    longint start;
    start = now();
    beat_at = -1;
    while (now() - start < 2000) begin
      @(posedge ctrl.clk);
      if (mem.vif.arvalid && mem.vif.arready && longint'(mem.vif.araddr >> LINE_OFF_W) == la) begin
        beat_at = now();
        break;
      end
    end
  endtask

  // FILL_ERR set by an event in the cycle of its clearing write stays set
  task test_irq_meet();
    longint la;
    longint beat_at;
    longint raised;
    longint target;
    int latency;
    logic [APB_DATA_W-1:0] status;
    bit slverr;
    int offset;
    int met;
    mem.lat_min = 60;
    mem.lat_max = 60;
    mem.rgap_pct = 0;
    mem.interleave_pct = 0;
    met = 0;
    apb.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_FILL_ERR);

    // Calibrate: read request at the memory port to irq
    la = random_la();
    mem.set_rd_err(la, 1);
    port[0].send(line_read(la, 0, 1));
    fill_request_edge(la, beat_at);
    raised = -1;
    for (int i = 0; i < 400 && raised < 0; i++) begin
      @(posedge ctrl.clk);
      if (stream.irq) raised = now();
    end
    wait_idle();
    expect_true(beat_at >= 0 && raised > beat_at, "no fill error reached irq");
    latency = int'(raised - beat_at);
    $display("[%0d] failing read at the memory port to irq: %0d cycles", now(), latency);

    // irq follows a clearing write in the next cycle
    apb.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_FILL_ERR);
    @(posedge ctrl.clk);
    expect_true(!stream.irq, "irq still high in the cycle after FILL_ERR was cleared");

    // Aim the clearing write's access phase around the event; irq shows where the event fell
    for (int trial = 0; trial < 10; trial++) begin
      la = random_la();
      mem.set_rd_err(la, 1);
      port[0].send(line_read(la, 0, 2));
      fill_request_edge(la, beat_at);
      target = beat_at + latency - 1 + (trial % 5) - 2;
      if (beat_at < 0 || target - 3 < now()) begin
        expect_true(0, $sformatf("fill error to irq latency of %0d cycles too short to aim at",
                                 latency));
        break;
      end
      raised = -1;
      fork
        begin
          for (int i = 0; i < 400 && raised < 0; i++) begin
            @(posedge ctrl.clk);
            if (stream.irq) raised = now();
          end
        end
        begin
          while (now() < target - 3) @(posedge ctrl.clk);
          apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_FILL_ERR, slverr);
        end
      join
      wait_idle();
      apb.read_ok(REG_IRQ_STATUS, status);
      if (raised < 0) begin
        expect_true(0, "fill error did not raise irq");
        continue;
      end

      // The event sets the flop at the beat_at before irq is first seen high
      offset = int'(target - (raised - 1));
      $display("[%0d] clear %0d cycles after the event: FILL_ERR reads %0d", now(), offset,
               status[IRQ_FILL_ERR]);
      if (offset == 0) met++;
      expect_true(status[IRQ_FILL_ERR] == (offset <= 0), $sformatf(
                  "clear %0d cycles after the event left FILL_ERR at %0d", offset,
                  status[IRQ_FILL_ERR]));
      apb.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_FILL_ERR);
    end
    expect_true(met > 0, "no clearing write met its event in the same cycle");

    // irq is the OR of the enabled bits
    la = random_la();
    mem.set_rd_err(la, 1);
    do_txn(0, line_read(la, 0, 3));
    set_part(0, 16'hfffe);
    set_part(1, 16'h0001);
    la = fresh_la(2, 77);
    mem.set_wr_err(la, 1);
    do_txn(0, line_write(la, 1, 1, 4));
    do_txn(0, line_write(fresh_la(2, 77), 1, 1, 5));
    wait_write_back(la);
    apb.write_ok(REG_IRQ_ENABLE, 32'h3);
    apb.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_FILL_ERR);
    cycles(1);
    expect_true(stream.irq, "irq low with WB_ERR still set and enabled");
    apb.write_ok(REG_IRQ_ENABLE, 32'h2);
    cycles(1);
    expect_true(!stream.irq, "irq high with only a disabled bit set");
    apb.write_ok(REG_IRQ_ENABLE, 32'h1);
    cycles(1);
    expect_true(stream.irq, "irq low with WB_ERR set and enabled");
    apb.write_ok(REG_IRQ_STATUS, 32'h1ff);
    cycles(1);
    expect_true(!stream.irq, "irq high after every bit was cleared");
    mem.clear_errors();
    final_check(0);
  endtask

  // Every cause of IRQ_STATUS from its event
  task test_irq_events();
    longint la;
    longint base;
    int lengths[$];
    logic [DIG_W-1:0] list[$];
    stream_parts_reset();
    apb.write_ok(REG_IRQ_ENABLE, 0);

    // Memory errors
    la = random_la();
    mem.set_rd_err(la, 1);
    do_txn(0, line_read(la, 0, 1));
    irq_bit_check(IRQ_FILL_ERR, "FILL_ERR");
    stream_part(0, 16'hfffe);
    stream_part(1, 16'h0001);
    la = fresh_la(1, 90);
    mem.set_wr_err(la, 1);
    do_txn(0, line_write(la, 1, 1, 2));
    do_txn(0, line_write(fresh_la(1, 90), 1, 1, 3));
    wait_write_back(la);
    irq_bit_check(IRQ_WB_ERR, "WB_ERR");
    mem.clear_errors();

    // Maintenance
    maint_start(MAINT_CLEAN, 0, 6);
    maint_wait(200000, 0, 1);
    irq_bit_check(IRQ_MAINT_DONE, "MAINT_DONE");

    // Digests and stash records with both engines off
    list = '{digest(1, 1, 0), digest(2, 1, 0)};
    send_digests(list);
    cycles(20);
    irq_bit_check(IRQ_DIGEST_DROP, "DIGEST_DROP");
    lengths = '{4};
    send_packets(lengths);
    cycles(20);
    irq_bit_check(IRQ_STASH_DROP, "STASH_DROP");

    // A short packet on an enabled ring
    stream_part(7, 16'h0f00);
    ring_enable(7, 40'h70_0000_0000, 2);
    lengths = '{3};
    send_packets(lengths);
    cycles(20);
    irq_bit_check(IRQ_STASH_MALFORMED, "STASH_MALFORMED");
    prod_follow(1);
    apb.write_ok(STASH_CTRL_ADDR, 32'h70);
    frb_stash_disable();

    // Slot clear, update drop on a bank removed by maintenance whose fills fail, and retire
    stream_part(2, 16'h000f);
    base = 40'h44_0000_0000;
    slot_program(0, base, 6, 0, 2);
    slot_arm(0, 2);
    wait_slot(0, MODEL_SLOT_READY);
    apb.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_SLOT_READY);
    slot_program(1, base + 40'h1_0000, 6, 0, 2);
    slot_arm(1, 2);
    cycles(2000);
    irq_bit_check(IRQ_SLOT_READY, "SLOT_READY");
    slots_sync();
    sketch_epoch(5);
    sketch_enable(1);
    list = '{digest(7, 3, 5), digest(8, 4, 5)};
    send_digests(list);
    cycles(200);
    maint_start(MAINT_CLEAN_INVALIDATE, 0, 2);
    maint_wait();
    // The mask of an ACTIVE slot's partition cannot be emptied, so the fills fail
    for (int line = 0; line < frb_sketch_bank_bytes(0) / LINE_BYTES; line++) begin
      mem.set_rd_err(base / LINE_BYTES + line, 1);
    end
    frb_sketch_hold_updates(1);
    list = '{digest(9, 5, 5)};
    send_digests(list);
    cycles(200);
    irq_bit_check(IRQ_UPDATE_DROP, "UPDATE_DROP");
    frb_sketch_hold_updates(0);
    expect_reg(UPDATE_DROP_ADDR, 32'(frb_sketch_update_drops()), "CNT_UPDATE_DROP");
    mem.clear_errors();
    sketch_enable(0);
    slot_retire(0);
    cycles(3000);
    irq_bit_check(IRQ_SLOT_IDLE, "SLOT_IDLE");
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after every cause was cleared");
  endtask

  // ------------------------------------------------------------------
  // APB across reset
  // ------------------------------------------------------------------

  task test_apb_reset();
    longint reset_end;
    longint done_at;
    longint last_zero;
    logic [APB_DATA_W-1:0] data;
    bit slverr;
    int worst_wait;
    for (int round = 0; round < 3; round++) begin
      do_txn(0, line_write(random_la(), 0, 1, 1));
      reset_block($urandom_range(8, 1), round == 1 ? REG_PART_MASK0 + 8 : REG_ID,
                  round == 1 ? "PART_MASK2" : "ID", round == 1 ? 32'hffff : BLOCK_ID, reset_end);

      // Every built register answers during the walk without wait states
      worst_wait = 0;
      for (int addr = 0; addr < 12'h060; addr += 4) begin
        if (!mapped(APB_ADDR_W'(addr))) continue;
        apb.read(APB_ADDR_W'(addr), data, slverr);
        if (apb.last_wait > worst_wait) worst_wait = apb.last_wait;
        if (addr != REG_STATUS) begin
          expect_true(!slverr && data == reset_value(APB_ADDR_W'(addr)), $sformatf(
                      "register %03h read %08h during the walk", addr, data));
        end else begin
          expect_true(!slverr && data[0] == 0, "STATUS.INIT_DONE set during the walk");
        end
      end
      set_part(3, 16'h0ff0);
      expect_reg(REG_PART_MASK0 + 12, 32'h0ff0, "PART_MASK3 written during the walk");
      expect_reg(REG_CNT_HIT, 0, "CNT_HIT during the walk");
      expect_true(worst_wait == 0, $sformatf("%0d wait states during the walk", worst_wait));
      apb.write_ok(REG_IRQ_ENABLE, 32'h2);
      expect_true(!stream.irq, "irq high during the walk");
      access_after_reset(reset_end);
    end
    test_smoke();
  endtask

  // ------------------------------------------------------------------
  // Long random test of every source together
  // ------------------------------------------------------------------

  int mixed_slot_part = 6;
  int mixed_ring_part = 7;
  int mixed_epoch;
  int mixed_active;
  bit mixed_fresh;
  int mixed_first_epoch;
  bit mixed_digests_done;
  bit mixed_packets_done;
  int mixed_rd_err_base;
  int mixed_wr_err_base;
  longint mixed_block;
  longint mixed_atomic_lines[2][$];

  function frb_tb_epoch_t mixed_epoch_config();
    frb_tb_epoch_t setting;
    setting.lane = 2'($urandom_range(2));
    setting.add = 2'($urandom_range(2));
    setting.k = 4'($urandom_range(8, 6));
    setting.count_sketch = setting.add != ADD_USAT && $urandom_range(1);
    return setting;
  endfunction

  task mixed_arm(int slot, int epoch);
    frb_tb_epoch_t setting;
    setting = mixed_epoch_config();
    stream_part(mixed_slot_part, 16'hf000, setting.lane, setting.add);
    slot_program(slot, bank_base(slot, epoch), setting.k, setting.count_sketch, mixed_slot_part);
    slot_arm(slot, mixed_slot_part);
    $display("[%0d] slot %0d armed for epoch %0d: K %0d, lane mode %0d, add mode %0d%s", now(),
             slot, epoch, setting.k, setting.lane, setting.add,
             setting.count_sketch ? ", count-sketch" : "");
  endtask

  // Partitions, both slots, the first epoch and the ring
  task mixed_setup();
    stream_part(1, 16'h00ff);
    stream_part(2, 16'h0ff0);
    stream_part(3, 16'hffff, LANE_32, ADD_WRAP);
    stream_part(mixed_ring_part, 16'h0f00);
    make_flows(16, 100);
    mixed_fresh = 1;
    mixed_active = 0;
    mixed_first_epoch = $urandom_range(60000);
    mixed_epoch = mixed_first_epoch;
    mixed_arm(0, mixed_epoch);
    mixed_arm(1, mixed_epoch + 1);
    wait_slot(0, MODEL_SLOT_READY);
    sketch_epoch(mixed_epoch);
    sketch_enable(1);
    ring_enable(mixed_ring_part, 40'h50_0000_0000 + 40'h10_0000 * $urandom_range(15),
                $urandom_range(6, 3));
    mixed_rd_err_base = mem.rd_err_count;
    mixed_wr_err_base = mem.wr_err_count;
  endtask

  // Change masks, modes and the ring while everything is idle
  task mixed_reconfigure(int phase);
    int masks[] = '{'h00ff, 'h0ff0, 'hf00f, 'h0003, 'h0c30, 'hffff, 'h0001};
    stream_part(1, phase % 3 == 2 ? 16'h0000 : masks[$urandom_range(masks.size() - 1)]);
    stream_part(2, masks[$urandom_range(masks.size() - 1)]);
    stream_part(3, masks[$urandom_range(masks.size() - 1)], $urandom_range(2), $urandom_range(2));
    if (phase % 2 == 1) begin
      prod_follow(frb_stash_issued());
      apb.write_ok(STASH_CTRL_ADDR, 32'(mixed_ring_part << 4));
      frb_stash_disable();
      stream_part(mixed_ring_part, masks[$urandom_range(masks.size() - 2)]);
      ring_enable(mixed_ring_part, 40'h50_0000_0000 + 40'h10_0000 * $urandom_range(15),
                  $urandom_range(6, 3));
    end
    $display("[%0d] phase %0d masks: %04h %04h %04h, ring %0d records", now(), phase,
             part_mask_now[1], part_mask_now[2], part_mask_now[3], 1 << ring_size_log2);
  endtask

  // One port's atomics, one at a time, on lines that only it touches
  task mixed_atomics(int index, int count);
    int atops[] = '{'h10, 'h14, 'h16, 'h20, 'h24, 'h26, 'h21};
    frb_tb_txn txn;
    for (int i = 0; i < count && !maint_traffic_stop; i++) begin
      txn = burst(1, mixed_atomic_lines[index][$urandom_range(3)] * LINE_BYTES +
                  8 * $urandom_range(7), 0, $urandom_range(3), BURST_INCR, 3,
                  8'h80 + $urandom_range(15));
      txn.atop = ATOP_W'(atops[$urandom_range(atops.size() - 1)]);
      do_txn(index, txn);
      cycles($urandom_range(40));
    end
  endtask

  task mixed_digests(int count);
    logic [DIG_W-1:0] list[$];
    epoch_digests(mixed_epoch, count, list);
    list.insert($urandom_range(count - 1, 1), digest(int'($urandom), 9, mixed_epoch - 1));
    send_digests(list);
    mixed_digests_done = 1;
  endtask

  task mixed_packets(int count);
    int lengths[$];
    for (int i = 0; i < count; i++) lengths.push_back($urandom_range(9) == 0 ?
                                                      $urandom_range(6, 1) : 4);
    send_packets(lengths);
    mixed_packets_done = 1;
  endtask

  // APB side of a phase: the retired bank, the next arm and one maintenance command
  task mixed_control(int phase, int op, bit range);
    int retiring;
    int mask;
    if (!mixed_fresh) begin
      retiring = mixed_active;
      mixed_active ^= 1;
      wait_slot(retiring, MODEL_SLOT_IDLE);
      mixed_arm(retiring, mixed_epoch + 1);
    end
    mixed_fresh = 0;
    cycles($urandom_range(500, 50));
    mask = part_mask_now[2];
    maint_start(op, range, 2, mixed_block, 64);
    for (int i = 0; i < 64; i++) frb_maint_line(mixed_block + i, 1, mask);
    maint_wait();
    while (!mixed_digests_done || !mixed_packets_done) @(posedge ctrl.clk);
    maint_traffic_stop = 1;
  endtask

  task mixed_phase(int phase, frb_tb_traffic traffic, frb_tb_traffic region);
    int op;
    bit range;
    int region_pct;
    op = $urandom_range(3);
    range = op == MAINT_ZERO || $urandom_range(1);
    region.write_pct = op == MAINT_ZERO ? 50 : 0;
    region_pct = op == MAINT_CLEAN || op == MAINT_ZERO ? 25 : 0;
    $display("[%0d] phase %0d: epoch %0d, %s by %s on the region", now(), phase, mixed_epoch,
             maint_op_name[op], range ? "range" : "partition");
    maint_traffic_stop = 0;
    mixed_digests_done = 0;
    mixed_packets_done = 0;
    fork
      maint_feed(0, traffic, region, region_pct);
      maint_feed(1, traffic, region, region_pct);
      mixed_atomics(0, 40);
      mixed_atomics(1, 40);
      mixed_digests(knob("digests", 300));
      mixed_packets(24);
      mixed_control(phase, op, range);
    join
    wait_idle();
  endtask

  // Check the counters that the model knows at the end of a phase
  task mixed_counters();
    digest_drop_check();
    expect_reg(UPDATE_DROP_ADDR, 32'(frb_sketch_update_drops()), "CNT_UPDATE_DROP");
    stash_counter_check();
    wait_memory_idle();
    cycles(20);
    expect_reg(REG_CNT_FILL_ERR, 32'(mem.rd_err_count - mixed_rd_err_base), "CNT_FILL_ERR");
    expect_reg(REG_CNT_WB_ERR, 32'(mem.wr_err_count - mixed_wr_err_base), "CNT_WB_ERR");
  endtask

  task test_mixed();
    frb_tb_traffic traffic = new();
    frb_tb_traffic region = new();
    longint errored[$];
    longint reset_end;
    int phases;
    int reset_phase;
    bit reset_done;
    int resets;
    phases = knob("phases", 6);
    resets = 0;
    reset_phase = $urandom_range(phases - 2, 1);
    dig_stall_limit = 40000;
    stash_gap_pct = 20;
    dig_gap_pct = 20;
    slow_memory(20, knob("mem_lat_max", 300));
    for (int i = 0; i < 96; i++) traffic.add_line(random_la());
    traffic.parts = '{1, 0, 3};
    traffic.max_len = 31;
    mixed_block = fresh_block(96, 64);
    for (int i = 8; i < 56; i++) region.add_line(mixed_block + i);
    region.parts = '{2};
    region.long_pct = 0;
    region.exclusive_pct = 0;
    for (int i = 0; i < 4; i++) begin
      mixed_atomic_lines[0].push_back(random_la());
      mixed_atomic_lines[1].push_back(random_la());
    end
    mixed_setup();

    for (int phase = 0; phase < phases; phase++) begin
      if (phase > 0) mixed_reconfigure(phase);

      // Memory errors on lines of the general pool only
      errored.delete();
      for (int i = 0; i < 3; i++) errored.push_back(traffic.lines[$urandom_range(95)]);
      mem.set_rd_err(errored[0], 1);
      mem.set_rd_err(errored[1], 1);
      mem.set_wr_err(errored[2], 1);

      // A reset lands in the middle of one phase
      reset_done = 0;
      fork
        begin
          fork
            mixed_phase(phase, traffic, region);
            begin
              if (phase == reset_phase) cycles($urandom_range(1200, 200));
              else forever @(posedge ctrl.clk);
            end
          join_any
          if (phase == reset_phase && !maint_traffic_stop) reset_done = 1;
          disable fork;
        end
      join
      mem.clear_errors();
      if (phase == reset_phase && !reset_done) reset_phase++;
      if (reset_done) begin
        resets++;
        if (resets < 2) reset_phase = phase + 2;
        $display("[%0d] asserting reset in mid-traffic of phase %0d", now(), phase);
        maint_traffic_stop = 1;
        apb.start();
        stream_reset($urandom_range(12, 1));
        frb_maint_drop();
        @(posedge ctrl.clk);
        reset_end = now();
        access_after_reset(reset_end);
        mixed_setup();
        continue;
      end
      mixed_counters();
      mixed_epoch++;
    end

    // Flush the last epoch and check its bank
    sketch_enable(0);
    for (int slot = 0; slot < 2; slot++) begin
      if (frb_sketch_state(slot) == MODEL_SLOT_ACTIVE) begin
        slot_retire(slot);
        wait_slot(slot, MODEL_SLOT_IDLE);
      end
    end
    prod_follow(frb_stash_issued());
    mixed_counters();
    expect_true(resets > 0, "no phase was reset in mid-traffic");
    final_check(0);
  endtask

  // ------------------------------------------------------------------
  // Dispatch
  // ------------------------------------------------------------------

  task run_maint_test(string name, output bit found);
    int start_checks;
    start_checks = checks;
    found = 1;
    stream_parts_reset();
    frb_maint_reset();
    frb_sketch_reset();
    frb_stash_reset();
    digest_counts_clear();
    stash_counts_clear();
    maint_busy_seen = 0;
    maint_wb_open = 0;
    maint_other_origins = name == "top_mixed";
    dig_stop = 0;
    stash_stop = 0;
    stash_pause = 0;
    case (name)
      "top_maint_ops": test_maint_ops();
      "top_maint_zero": test_maint_zero();
      "top_maint_busy": test_maint_busy();
      "top_maint_reset": test_maint_reset();
      "top_maint_pending": test_maint_pending();
      "top_maint_wb_order": test_maint_wb_order();
      "top_maint_wb_wait": test_maint_wb_wait();
      "top_maint_mask_narrow": test_maint_mask_narrow();
      "top_regs_map": test_regs_map();
      "top_irq_meet": test_irq_meet();
      "top_irq_events": test_irq_events();
      "top_apb_reset": test_apb_reset();
      "top_mixed": test_mixed();
      default: found = 0;
    endcase
    if (found && checks == start_checks) begin
      errors++;
      $error("%s made no checks", name);
    end
  endtask
