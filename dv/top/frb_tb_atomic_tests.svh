  // AXI atomic tests

  localparam logic [APB_ADDR_W-1:0] MAINT_CMD_ADDR = 12'h100;
  localparam logic [APB_ADDR_W-1:0] MAINT_START_LO_ADDR = 12'h104;
  localparam logic [APB_ADDR_W-1:0] MAINT_START_HI_ADDR = 12'h108;
  localparam logic [APB_ADDR_W-1:0] MAINT_END_LO_ADDR = 12'h10c;
  localparam logic [APB_ADDR_W-1:0] MAINT_END_HI_ADDR = 12'h110;
  localparam logic [APB_ADDR_W-1:0] MAINT_STATUS_ADDR = 12'h114;
  localparam int MAINT_CLEAN = 0;
  localparam int MAINT_CLEAN_INVALIDATE = 2;

  frb_tb_txn amo_inflight[2][$];
  int amo_next_id[2];
  int amo_counters[$];
  longint amo_counter_addr[$];
  int amo_counter_size[$];
  int amo_counter_part[$];
  int amo_counter_op[$];
  int amo_counter_pct[$];
  bit amo_stop;
  int amo_hot_counters;

  // ------------------------------------------------------------------
  // Atomic helpers
  // ------------------------------------------------------------------

  function int lane_bytes(int lane);
    return lane == LANE_8 ? 1 : lane == LANE_16 ? 2 : 4;
  endfunction

  // Draw a lane value that is often at or near a saturation point
  function longint unsigned edge_value(int width);
    longint unsigned mask;
    longint unsigned value;
    mask = (longint'(1) << width) - 1;
    case ($urandom_range(9))
      0: value = 0;
      1: value = 1;
      2: value = mask;
      3: value = mask >> 1;
      4: value = (mask >> 1) + 1;
      5: value = mask - $urandom_range(3);
      6: value = (mask >> 1) - $urandom_range(3);
      7: value = $urandom_range(15);
      default: value = {$urandom, $urandom};
    endcase
    return value & mask;
  endfunction

  function longint unsigned edge_word(int lane);
    longint unsigned word;
    int width;
    width = 8 * lane_bytes(lane);
    word  = 0;
    for (int shift = 0; shift < 64; shift += width) word |= edge_value(width) << shift;
    return word;
  endfunction

  // Build an atomic with its operand on the lanes that the address selects
  function frb_tb_txn amo_txn(longint addr, int atop, int size, int part,
                              longint unsigned operand, int len = 0, int kind = BURST_INCR);
    frb_tb_txn txn = new();
    int lane;
    txn.is_write = 1;
    txn.addr = ADDR_W'(addr);
    txn.len = len;
    txn.size = size;
    txn.burst = kind;
    txn.user = AXI_USER_W'(part);
    txn.atop = ATOP_W'(atop);
    txn.lock = $urandom_range(3) == 0;
    txn.fill_write(0);

    // WSTRB is ignored for atomics, so give it any value
    foreach (txn.wstrb[i]) txn.wstrb[i] = $urandom_range(2) == 0 ? '0 : STRB_W'({$urandom});
    lane = int'(addr % (DATA_W / 8));
    for (int b = 0; b < 8 && b < (1 << size) && lane + b < DATA_W / 8; b++) begin
      txn.wdata[0][8*(lane+b)+:8] = operand[8*b+:8];
    end
    return txn;
  endfunction

  // Whole-line write of edge values for the given lane width
  function frb_tb_txn edge_line(longint la, int part, int lane, int id = 0);
    frb_tb_txn txn = line_write(la, part, 1, id);
    for (int word = 0; word < LINE_BYTES / 8; word++) begin
      txn.wdata[word/4][64*(word%4)+:64] = edge_word(lane);
    end
    return txn;
  endfunction

  // Whole-line write of chosen data
  function frb_tb_txn data_line(longint la, int part, logic [DATA_W-1:0] low,
                                logic [DATA_W-1:0] high, int id = 0);
    frb_tb_txn txn = line_write(la, part, 1, id);
    txn.wdata[0] = low;
    txn.wdata[1] = high;
    return txn;
  endfunction

  // Send an atomic on a free ID of 0x80 to 0xff, so no two outstanding share one
  task amo_send(int index, frb_tb_txn txn);
    bit busy;
    int tries;
    tries = 0;
    forever begin
      for (int i = amo_inflight[index].size() - 1; i >= 0; i--) begin
        if (amo_inflight[index][i].done) amo_inflight[index].delete(i);
      end
      txn.id = AXI_ID_W'(8'h80 | amo_next_id[index]);
      amo_next_id[index] = (amo_next_id[index] + 1) % 128;
      busy = 0;
      for (int i = 0; i < amo_inflight[index].size(); i++) begin
        if (amo_inflight[index][i].id == txn.id) busy = 1;
      end
      if (!busy) break;
      tries++;
      if (tries % 128 == 0) @(posedge ctrl.clk);
    end
    amo_inflight[index].push_back(txn);
    port[index].send(txn);
  endtask

  task wait_done(frb_tb_txn list[$]);
    foreach (list[i]) while (!list[i].done) @(posedge ctrl.clk);
  endtask

  function int r_beats_expected(frb_tb_txn txn);
    if (txn.atop[5:4] < 2) return 0;
    if (txn.atop == 6'h31) return (txn.len + 2) / 2;
    return txn.len + 1;
  endfunction

  // Check the response shape of an atomic: SLVERR on B and every R beat when refused
  function void check_amo_shape(frb_tb_txn txn, bit performed);
    int beats;
    beats = r_beats_expected(txn);
    expect_true(txn.done && txn.got_b, $sformatf("no B for %s atop %02h", txn.describe(), txn.atop
                ));
    expect_true(txn.rdata.size() == beats, $sformatf(
                "%0d R beats, expected %0d, for %s atop %02h",
                txn.rdata.size(),
                beats,
                txn.describe(),
                txn.atop
                ));
    if (performed) begin
      expect_true(txn.bresp == RESP_OKAY, $sformatf(
                  "BRESP %0d for the supported %s atop %02h", txn.bresp, txn.describe(), txn.atop));
    end else begin
      expect_true(txn.bresp == RESP_SLVERR, $sformatf(
                  "BRESP %0d for the refused %s atop %02h", txn.bresp, txn.describe(), txn.atop));
    end
    foreach (txn.rresp[i]) begin
      expect_true(txn.rresp[i] == (performed ? RESP_OKAY : RESP_SLVERR), $sformatf(
                  "RRESP %0d on beat %0d of %s atop %02h", txn.rresp[i], i, txn.describe(), txn.atop
                  ));
    end
  endfunction

  function bit amo_supported(frb_tb_txn txn);
    return frb_model_amo_resp(
        txn.atop, txn.addr, txn.len, txn.size, txn.burst, txn.user
    ) == RESP_OKAY;
  endfunction

  // Read the bytes of a counter from a whole-line read
  function longint unsigned line_bytes(frb_tb_txn read, int offset, int bytes);
    longint unsigned value;
    value = 0;
    for (int b = 0; b < bytes; b++) begin
      value |= longint'(read.rdata[(offset+b)/32][8*((offset+b)%32)+:8]) << (8 * b);
    end
    return value;
  endfunction

  task read_counter(longint addr, int size, output longint unsigned value);
    frb_tb_txn read;
    read = line_read(addr / LINE_BYTES, 0, $urandom_range(15));
    do_txn($urandom_range(1), read);
    expect_true(read.rresp[0] == RESP_OKAY && read.rresp[1] == RESP_OKAY, $sformatf(
                "read-back of the counter at %010h failed", addr));
    value = line_bytes(read, int'(addr % LINE_BYTES), 1 << size);
  endtask

  // Register a counter with the model once its bytes hold a settled value
  function void add_counter(longint addr, int size, int part, int op, int store_pct = 50);
    int id;
    id = frb_model_counter_open(addr, size, part, now());
    expect_true(id >= 0, $sformatf("counter at %010h has no settled start value", addr));
    amo_counters.push_back(id);
    amo_counter_addr.push_back(addr);
    amo_counter_size.push_back(size);
    amo_counter_part.push_back(part);
    amo_counter_op.push_back(op);
    amo_counter_pct.push_back(store_pct);
  endfunction

  function void clear_counters();
    amo_hot_counters = 0;
    amo_counters.delete();
    amo_counter_addr.delete();
    amo_counter_size.delete();
    amo_counter_part.delete();
    amo_counter_op.delete();
    amo_counter_pct.delete();
  endfunction

  // Operand for a counter. Adds are mostly small, so that most sums stay exact and a lost or
  // doubled atomic shows, and now and then an edge value drives a lane to saturation.
  function longint unsigned counter_operand(int index, int lane, int add);
    longint unsigned operand;
    longint step;
    int width;
    width = 8 * lane_bytes(lane);
    if (amo_counter_op[index] != 0 || (add == ADD_WRAP && lane != LANE_32)) return edge_word(lane);
    operand = 0;
    for (int shift = 0; shift < 64; shift += width) begin
      step = width > 9 ? longint'(1) << (width - 9) : 2;
      if (add == ADD_WRAP) step = $urandom_range(999, 1);
      else if (add == ADD_USAT) step = $urandom_range(99) < 5 ? edge_value(width) : $urandom_range(step - 1);
      else if ($urandom_range(99) < 3) step = edge_value(width);
      else step = longint'($urandom_range(2 * step)) - step;
      operand |= (longint'(step) & ((longint'(1) << width) - 1)) << shift;
    end
    return operand;
  endfunction

  // One random atomic on a random counter
  function frb_tb_txn counter_txn(int lanes[NUM_PARTS], int adds[NUM_PARTS]);
    int index;
    int part;
    int atop;
    if (amo_hot_counters > 0 && $urandom_range(1) == 0) index = $urandom_range(amo_hot_counters - 1);
    else index = $urandom_range(amo_counters.size() - 1);
    part = amo_counter_part[index];
    atop = amo_counter_op[index] | ($urandom_range(99) < amo_counter_pct[index] ? 6'h10 : 6'h20);
    return amo_txn(amo_counter_addr[index], atop, amo_counter_size[index], part, counter_operand(
                   index, lanes[part], adds[part]));
  endfunction

  task counter_stream(int index, int count, int lanes[NUM_PARTS], int adds[NUM_PARTS]);
    for (int i = 0; i < count && !amo_stop; i++) amo_send(index, counter_txn(lanes, adds));
  endtask

  // Read every counter back and judge it against every order of its atomics
  task check_counters(int expected_min);
    longint unsigned value;
    int bad;
    int checks_before;
    wait_idle();
    checks_before = frb_model_counter_checks();
    bad = 0;
    foreach (amo_counters[i]) begin
      read_counter(amo_counter_addr[i], amo_counter_size[i], value);
      bad += frb_model_counter_check(amo_counters[i], value);
    end
    $display("[%0d] %0d counters read back, %0d counter checks made", now(), amo_counters.size(),
             frb_model_counter_checks() - checks_before);
    expect_true(bad == 0, $sformatf("%0d counter checks failed", bad));
    expect_true(frb_model_counter_checks() - checks_before >= expected_min, $sformatf(
                "only %0d counter checks made, at least %0d expected",
                frb_model_counter_checks() - checks_before,
                expected_min
                ));
  endtask

  // Start a maintenance command on a range of lines and wait for MAINT_STATUS.DONE
  task maint_range(int op, longint first_la, longint last_la, int part);
    logic [APB_DATA_W-1:0] status;
    longint start_addr;
    longint end_addr;
    bit slverr;
    longint begin_at;
    start_addr = first_la * LINE_BYTES;
    end_addr   = (last_la + 1) * LINE_BYTES;
    apb.write_ok(MAINT_START_LO_ADDR, 32'(start_addr));
    apb.write_ok(MAINT_START_HI_ADDR, 32'(start_addr >> 32));
    apb.write_ok(MAINT_END_LO_ADDR, 32'(end_addr));
    apb.write_ok(MAINT_END_HI_ADDR, 32'(end_addr >> 32));
    apb.write(MAINT_CMD_ADDR, 32'h8000_0000 | 32'(part << 8) | 32'h10 | 32'(op), slverr);
    expect_true(!slverr, $sformatf("MAINT_CMD start of operation %0d refused with PSLVERR", op));
    if (slverr) return;
    begin_at = now();
    do begin
      apb.read_ok(MAINT_STATUS_ADDR, status);
    end while (!(status[1] && !status[0]) && now() - begin_at < WATCHDOG_CYCLES);
    expect_true(status[1] && !status[0], $sformatf(
                "maintenance operation %0d not done after %0d cycles", op, now() - begin_at));
  endtask

  // ------------------------------------------------------------------
  // Supported operations in every lane mode, size and offset
  // ------------------------------------------------------------------

  task test_amo_ops();
    int atops[6] = '{'h10, 'h14, 'h16, 'h20, 'h24, 'h26};
    frb_tb_txn sent[$];
    frb_tb_txn group[$];
    frb_tb_txn txn;
    longint la;
    int part;
    int lane;
    int add;
    int performed;
    int old_before;
    int combos[int];
    old_before = frb_model_amo_old_checks();
    performed  = 0;

    for (int mode = 0; mode < 9; mode++) begin
      lane = mode / 3;
      add  = mode % 3;
      part = 1 + mode % 7;
      set_part(part, 16'hffff, lane, add);
      la = random_la();
      do_txn(mode % 2, edge_line(la, 0, lane));
      $display("[%0d] lane mode %0d: %0d-bit lanes, add mode %0d, partition %0d, line %09h", now(),
               mode, 8 * lane_bytes(lane), add, part, la);

      // Every aligned offset of every size, once from each port
      for (int pass = 0; pass < 2; pass++) begin
        for (int size = 0; size < 4; size++) begin
          group.delete();
          for (int offset = 0; offset < LINE_BYTES; offset += 1 << size) begin
            txn = amo_txn(la * LINE_BYTES + offset, atops[((offset>>size)+mode+size+pass)%6], size,
                          part, edge_word(lane));
            amo_send(((offset >> size) + pass) % 2, txn);
            group.push_back(txn);
            combos[{txn.atop, 4'(size), 4'(mode)}] = 1;
          end
          wait_done(group);
          foreach (group[i]) begin
            check_amo_shape(group[i], amo_supported(group[i]));
            if (amo_supported(group[i])) performed++;
            sent.push_back(group[i]);
          end
        end
      end
      do_txn(1, line_read(la, part, 3));
    end

    // Loads whose R data shares the port with reads of other IDs
    la = random_la();
    do_txn(0, edge_line(la, 0, LANE_32));
    group.delete();
    for (int i = 0; i < 16; i++) begin
      txn = burst(0, random_la() * LINE_BYTES, 7, 5, BURST_INCR, 0, i % 4);
      port[i%2].send(txn);
      txn = amo_txn(la * LINE_BYTES + 4 * i, 'h20 | (atops[i%3] & 7), 2, 0, edge_word(LANE_32));
      amo_send(i % 2, txn);
      group.push_back(txn);
    end
    wait_idle();

    // Check each group's shapes while its partition still has the mode it ran with
    foreach (group[i]) begin
      check_amo_shape(group[i], amo_supported(group[i]));
      if (amo_supported(group[i])) performed++;
      sent.push_back(group[i]);
    end
    $display("[%0d] %0d atomics, %0d performed, %0d combinations of operation, size and mode",
             now(), sent.size(), performed, combos.num());
    expect_true(combos.num() == 6 * 4 * 9, $sformatf(
                "%0d of %0d combinations of operation, size and lane mode sent", combos.num(), 6 * 4 * 9));
    expect_true(frb_model_amo_old_checks() - old_before >= performed / 3, $sformatf(
                "only %0d AtomicLoad old values checked by the model",
                frb_model_amo_old_checks() - old_before
                ));
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Refused encodings and shapes
  // ------------------------------------------------------------------

  task test_amo_refused();
    frb_tb_txn sent[$];
    frb_tb_txn shapes[$];
    frb_tb_txn txn;
    longint la;
    int supported[6] = '{'h10, 'h14, 'h16, 'h20, 'h24, 'h26};
    int refused;
    set_part(2, 16'hffff, LANE_16, ADD_USAT);
    set_part(3, 16'hffff, LANE_32, ADD_SSAT);
    la = random_la();
    do_txn(0, edge_line(la, 0, LANE_32));

    // Every encoding from 0x10 to 0x3f that is not performed
    for (int atop = 'h10; atop <= 'h3f; atop++) begin
      if (atop inside {supported}) continue;
      txn = amo_txn(la * LINE_BYTES + 8, atop, 2, 0, edge_word(LANE_32));
      do_txn(atop % 2, txn);
      sent.push_back(txn);
    end

    // Swap and Compare of several lengths, for the number of R beats
    foreach (supported[i]) begin
      for (int len = 1; len < 8; len = 2 * len + 1) begin
        txn = amo_txn(la * LINE_BYTES, 'h30 + i % 2, 2, 0, edge_word(LANE_32), len);
        do_txn(i % 2, txn);
        sent.push_back(txn);
      end
    end

    // Supported encodings with a length, size, burst, alignment or lane width that is not
    foreach (supported[i]) begin
      shapes.delete();
      for (int len = 1; len < 4; len += 2) begin
        shapes.push_back(amo_txn(la * LINE_BYTES + 16, supported[i], 2, 0, 0, len));
      end
      shapes.push_back(amo_txn(la * LINE_BYTES + 32, supported[i], 4, 0, 0));
      shapes.push_back(amo_txn(la * LINE_BYTES + 32, supported[i], 5, 0, 0));
      shapes.push_back(amo_txn(la * LINE_BYTES + 16, supported[i], 2, 0, 0, 0, 0));
      shapes.push_back(amo_txn(la * LINE_BYTES + 16, supported[i], 2, 0, 0, 1, BURST_WRAP));
      shapes.push_back(amo_txn(la * LINE_BYTES + 17, supported[i], 1, 0, 0));
      shapes.push_back(amo_txn(la * LINE_BYTES + 18, supported[i], 2, 0, 0));
      shapes.push_back(amo_txn(la * LINE_BYTES + 20, supported[i], 3, 0, 0));
      shapes.push_back(amo_txn(la * LINE_BYTES + 21, supported[i], 0, 2, 0));
      shapes.push_back(amo_txn(la * LINE_BYTES + 22, supported[i], 1, 3, 0));
      shapes.push_back(amo_txn(la * LINE_BYTES + 23, supported[i], 0, 3, 0));
      foreach (shapes[j]) begin
        do_txn((i + j) % 2, shapes[j]);
        sent.push_back(shapes[j]);
      end
    end

    // Nothing was written, and every refused atomic answered in full
    refused = 0;
    foreach (sent[i]) begin
      expect_true(!amo_supported(sent[i]), $sformatf(
                  "the model performs %s atop %02h", sent[i].describe(), sent[i].atop));
      check_amo_shape(sent[i], 0);
      refused++;
    end
    $display("[%0d] %0d refused atomics answered", now(), refused);
    expect_true(refused == 42 + 18 + 6 * 12, $sformatf("only %0d refused atomics sent", refused));
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Lane arithmetic: spec examples, full-precision sums, sticky saturation
  // ------------------------------------------------------------------

  typedef struct {
    longint unsigned old;
    longint unsigned operand;
    int size;
    int op;
    int lane;
    int add;
    longint unsigned result;
  } amo_case_t;

  amo_case_t cases[$];

  function void add_case(longint unsigned old, longint unsigned operand, int size, int op,
                         int lane, int add, longint unsigned result);
    amo_case_t entry;
    entry.old = old;
    entry.operand = operand;
    entry.size = size;
    entry.op = op;
    entry.lane = lane;
    entry.add = add;
    entry.result = result;
    cases.push_back(entry);
  endfunction

  task test_amo_arith();
    longint unsigned got;
    longint unsigned value;
    longint unsigned mask;
    longint la;
    frb_tb_txn txn;
    frb_tb_txn chain[$];
    int lanes[NUM_PARTS];
    int adds[NUM_PARTS];

    // Expected values worked out by hand from the lane rules
    add_case('h0000_00ff, 'h0000_0001, 2, 0, LANE_8, ADD_WRAP, 'h0000_0000);
    add_case('h0000_ffff, 'h0000_0001, 2, 0, LANE_16, ADD_USAT, 'h0000_ffff);
    add_case('h0005_ffff, 'h0000_0001, 2, 0, LANE_16, ADD_WRAP, 'h0005_0000);
    add_case('h0000_d8f0, 'h0000_7fff, 2, 0, LANE_16, ADD_SSAT, 'h0000_58ef);
    add_case('h0000_4e20, 'h0000_4e20, 2, 0, LANE_16, ADD_SSAT, 'h0000_7fff);
    add_case('h0000_b1e0, 'h0000_b1e0, 2, 0, LANE_16, ADD_SSAT, 'h0000_8000);
    add_case('h0000_f000, 'h0000_2000, 1, 0, LANE_16, ADD_USAT, 'h0000_ffff);
    add_case('h0000_00c8, 'h0000_0064, 0, 0, LANE_8, ADD_USAT, 'h0000_00ff);
    add_case('h0000_0064, 'h0000_0064, 0, 0, LANE_8, ADD_SSAT, 'h0000_007f);
    add_case('h0000_009c, 'h0000_009c, 0, 0, LANE_8, ADD_SSAT, 'h0000_0080);
    add_case('h7fff_fff0, 'h0000_0020, 2, 0, LANE_32, ADD_SSAT, 'h7fff_ffff);
    add_case('h0000_0005_ffff_ffff, 'h2, 3, 0, LANE_32, ADD_WRAP, 'h0000_0005_0000_0001);
    add_case('hffff_ffff_0000_0001, 'h1_ffff_ffff, 3, 0, LANE_32, ADD_USAT,
             'hffff_ffff_ffff_ffff);

    // Sticky saturation under operands of the other sign (review row R3)
    add_case('h0000_7fff, 'h0000_e3bf, 1, 0, LANE_16, ADD_SSAT, 'h0000_7fff);
    add_case('h0000_8000, 'h0000_0005, 1, 0, LANE_16, ADD_SSAT, 'h0000_8000);
    add_case('h0000_007f, 'h0000_0080, 0, 0, LANE_8, ADD_SSAT, 'h0000_007f);
    add_case('h0000_0080, 'h0000_007f, 0, 0, LANE_8, ADD_SSAT, 'h0000_0080);
    add_case('h8000_0000, 'h7fff_ffff, 2, 0, LANE_32, ADD_SSAT, 'h8000_0000);
    add_case('h7fff_ffff, 'hffff_ffff, 2, 0, LANE_32, ADD_SSAT, 'h7fff_ffff);
    add_case('h0000_00ff, 'h0000_00ff, 0, 0, LANE_8, ADD_USAT, 'h0000_00ff);
    add_case('h0000_0000, 'h0000_00ff, 0, 0, LANE_8, ADD_USAT, 'h0000_00ff);
    add_case('h7fff_0001, 'hffff_ffff, 2, 0, LANE_16, ADD_SSAT, 'h7fff_0000);
    add_case('h0000_ffff_0000_fffe, 'h0001_0001_0001_0001, 3, 0, LANE_16, ADD_USAT,
             'h0001_ffff_0001_ffff);

    // Maxima are not adds and ignore saturation
    add_case('h0000_7fff, 'h0000_8000, 1, 6, LANE_16, ADD_SSAT, 'h0000_8000);
    add_case('h0000_7fff, 'h0000_ffff, 1, 4, LANE_16, ADD_SSAT, 'h0000_7fff);
    add_case('h0000_ffff, 'h0000_0001, 1, 4, LANE_16, ADD_USAT, 'h0000_0001);
    add_case('h0080_7f00, 'h0081_8001, 2, 4, LANE_8, ADD_WRAP, 'h0081_7f01);
    add_case('h0080_7f00, 'h0081_8001, 2, 6, LANE_8, ADD_WRAP, 'h0081_8001);
    add_case('h8000_0000_0000_0001, 'h7fff_ffff_ffff_ffff, 3, 4, LANE_32, ADD_SSAT,
             'h7fff_ffff_0000_0001);

    // The model must agree with every hand-worked value
    foreach (cases[i]) begin
      got = frb_model_amo_alu(cases[i].old, cases[i].operand, 1 << cases[i].size, cases[i].op,
                              cases[i].lane, cases[i].add);
      expect_true(got == cases[i].result, $sformatf(
                  "model gives %0h for case %0d (old %0h, operand %0h), expected %0h",
                  got,
                  i,
                  cases[i].old,
                  cases[i].operand,
                  cases[i].result
                  ));
    end

    // The same cases through the block, each on a fresh line
    foreach (cases[i]) begin
      set_part(4, 16'hffff, cases[i].lane, cases[i].add);
      la = random_la();
      do_txn(0, data_line(la, 0, {192'h0, 64'(cases[i].old)}, {$urandom, $urandom}));
      txn = amo_txn(la * LINE_BYTES, 'h20 | cases[i].op, cases[i].size, 4, cases[i].operand);
      amo_send(i % 2, txn);
      while (!txn.done) @(posedge ctrl.clk);
      check_amo_shape(txn, 1);
      read_counter(la * LINE_BYTES, cases[i].size, value);
      mask = cases[i].size == 3 ? '1 : (longint'(1) << (8 << cases[i].size)) - 1;
      expect_true(value == (cases[i].result & mask), $sformatf(
                  "case %0d: the block left %0h, expected %0h", i, value, cases[i].result));
    end

    // A saturated 16-bit lane next to lanes still counting, from one port
    set_part(5, 16'hffff, LANE_16, ADD_SSAT);
    set_part(6, 16'hffff, LANE_16, ADD_USAT);
    la = random_la();
    do_txn(0, data_line(la, 0, {128'h0, 64'h7f00_8000_0000_7fff, 64'h0000_fff0_0000_ffff},
                        {$urandom, $urandom}));
    for (int i = 0; i < 300; i++) begin
      txn = amo_txn(la * LINE_BYTES + 8, i % 3 ? 'h20 : 'h10, 3, 5,
                    {16'h1, 16'($urandom_range(9)), 16'($urandom_range(200)) - 16'd100,
                     16'($urandom)});
      amo_send(0, txn);
      chain.push_back(txn);
      txn = amo_txn(la * LINE_BYTES, i % 3 ? 'h20 : 'h10, 3, 6,
                    {16'($urandom_range(255)), 16'h1, 16'($urandom_range(3)), 16'($urandom)});
      amo_send(0, txn);
      chain.push_back(txn);
    end
    wait_done(chain);
    foreach (chain[i]) check_amo_shape(chain[i], 1);
    read_counter(la * LINE_BYTES + 8, 3, value);
    $display("[%0d] signed lanes after 300 adds: %016h", now(), value);
    expect_true(value[15:0] == 16'h7fff && value[47:32] == 16'h8000,
                "a saturated signed 16-bit lane moved");
    expect_true(value[63:48] == 16'h7fff, "the counting lane did not saturate at 0x7fff");
    read_counter(la * LINE_BYTES, 3, value);
    $display("[%0d] unsigned lanes after 300 adds: %016h", now(), value);
    expect_true(value[15:0] == 16'hffff, "a saturated unsigned 16-bit lane moved");

    // The same lanes from both ports, judged against every order
    frb_model_set_amo_strict(0);
    la = random_la();
    do_txn(0, data_line(la, 0, {128'h0, 64'h7f00_8000_0000_7fff, 64'h0000_fff0_0000_ffff},
                        {$urandom, $urandom}));
    clear_counters();
    add_counter(la * LINE_BYTES + 8, 3, 5, 0);
    add_counter(la * LINE_BYTES, 3, 6, 0);
    for (int part = 0; part < NUM_PARTS; part++) begin
      lanes[part] = LANE_16;
      adds[part]  = part == 5 ? ADD_SSAT : ADD_USAT;
    end
    fork
      counter_stream(0, 300, lanes, adds);
      counter_stream(1, 300, lanes, adds);
    join
    check_counters(8);
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Atomics racing evictions and refills in a two-way partition
  // ------------------------------------------------------------------

  task set_counter_parts(output int lanes[NUM_PARTS], output int adds[NUM_PARTS], input int mask);
    int lane_of[NUM_PARTS] = '{LANE_32, LANE_32, LANE_32, LANE_16, LANE_8, LANE_16, LANE_8, LANE_32
                               };
    int add_of[NUM_PARTS] = '{ADD_WRAP, ADD_WRAP, ADD_WRAP, ADD_USAT, ADD_WRAP, ADD_SSAT, ADD_SSAT,
                              ADD_USAT};
    for (int part = 2; part < NUM_PARTS; part++) set_part(part, mask, lane_of[part], add_of[part]);
    for (int part = 0; part < NUM_PARTS; part++) begin
      lanes[part] = lane_of[part];
      adds[part]  = add_of[part];
    end
  endtask

  // Counters of one line: offset, size, partition and operation
  function void line_counters(longint la, int hot);
    add_counter(la * LINE_BYTES + 0, 2, 2, 0, hot ? 50 : 30);
    add_counter(la * LINE_BYTES + 8, 3, 2, 0);
    add_counter(la * LINE_BYTES + 16, 3, 3, 0);
    add_counter(la * LINE_BYTES + 24, 1, 4, 0);
    add_counter(la * LINE_BYTES + 28, 2, 5, 0);
    add_counter(la * LINE_BYTES + 32, 2, 2, 6);
    add_counter(la * LINE_BYTES + 40, 3, 6, 4);
    add_counter(la * LINE_BYTES + 48, 2, 7, 0);
    add_counter(la * LINE_BYTES + 56, 0, 6, 0);
  endfunction

  task test_amo_evict();
    longint counter_lines[$];
    frb_tb_traffic traffic = new();
    int lanes[NUM_PARTS];
    int adds[NUM_PARTS];
    frb_model_set_amo_strict(0);
    set_part(0, 16'hfffc);
    set_part(1, 16'h0003);
    set_counter_parts(lanes, adds, 16'h0003);
    for (int i = 0; i < 6; i++) counter_lines.push_back(fresh_la(2, 77));
    for (int i = 0; i < 6; i++) traffic.add_line(fresh_la(2, 77));
    foreach (counter_lines[i]) begin
      do_txn(i % 2, counter_line(counter_lines[i], 1, i));
      line_counters(counter_lines[i], 0);
    end
    traffic.parts = '{1};
    traffic.write_pct = 60;
    traffic.id_max = 127;
    traffic.long_pct = 0;

    // Short memory latency first, then long latency with slow write responses
    for (int phase = 0; phase < 2; phase++) begin
      mem.lat_min = phase == 0 ? 1 : 40;
      mem.lat_max = phase == 0 ? 12 : 200;
      mem.bgap_pct = phase == 0 ? 0 : 50;
      mem.rgap_pct = 20;
      mem.arready_pct = 70;
      mem.awready_pct = 70;
      mem.wready_pct = 70;
      mem.interleave_pct = 30;
      $display("[%0d] phase %0d: memory latency %0d to %0d cycles", now(), phase, mem.lat_min,
               mem.lat_max);
      fork
        counter_stream(0, 500, lanes, adds);
        counter_stream(1, 500, lanes, adds);
        run_port(0, traffic, 150);
        run_port(1, traffic, 150);
      join
      wait_idle();
      $display("[%0d] phase %0d done: %0d memory reads, %0d memory writes", now(), phase,
               mem.reads, mem.writes);
    end
    expect_true(mem.writes > 50 && mem.reads > 50, $sformatf(
                "only %0d reads and %0d writes at the memory port, too few evictions",
                mem.reads,
                mem.writes
                ));
    check_counters(counter_lines.size() * 9);
    final_check(0);
  endtask

  // ------------------------------------------------------------------
  // Thousands of atomics on one line from both ports
  // ------------------------------------------------------------------

  task test_amo_hot();
    longint la;
    longint cold;
    int lanes[NUM_PARTS];
    int adds[NUM_PARTS];
    int reads_before;
    logic [APB_DATA_W-1:0] hits;
    logic [APB_DATA_W-1:0] misses;
    int count;
    count = knob("amo_hot_count", 1500);
    frb_model_set_amo_strict(0);
    set_counter_parts(lanes, adds, 16'hffff);

    // One line made resident by a whole-line write, one that the first atomics must fill
    la = random_la();
    cold = random_la();
    do_txn(0, counter_line(la, 0, 1));
    line_counters(la, 1);
    line_counters(cold, 1);
    fork
      counter_stream(0, count, lanes, adds);
      counter_stream(1, count, lanes, adds);
    join
    wait_idle();
    $display("[%0d] %0d atomics on lines %09h and %09h: %0d memory reads, %0d memory writes",
             now(), 2 * count, la, cold, mem.reads, mem.writes);
    expect_true(mem.reads_of(la) == 0, $sformatf(
                "resident line %09h read %0d times from memory", la, mem.reads_of(la)));
    expect_true(mem.reads_of(cold) == 1, $sformatf(
                "line %09h read %0d times from memory, once expected", cold, mem.reads_of(cold)));
    expect_true(mem.reads == 1 && mem.writes == 0, $sformatf(
                "%0d reads and %0d writes at the memory port, expected one read",
                mem.reads,
                mem.writes
                ));
    apb.read_ok(REG_CNT_HIT, hits);
    apb.read_ok(REG_CNT_MISS, misses);
    $display("[%0d] CNT_HIT %0d, CNT_MISS %0d", now(), hits, misses);
    expect_true(hits + misses == 2 * count + 1, $sformatf(
                "CNT_HIT + CNT_MISS is %0d after a write and %0d atomics", hits + misses, 2 * count));
    reads_before = mem.reads;
    check_counters(18);
    expect_true(mem.reads == reads_before, "a resident hot line was read again from memory");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Random traffic with atomics, errors and a reset
  // ------------------------------------------------------------------

  // Edge values, with small starting sums in the wrapping 32-bit counters
  function frb_tb_txn counter_line(longint la, int part, int id);
    frb_tb_txn txn = edge_line(la, part, LANE_8, id);
    txn.wdata[0][127:0] = {32'($urandom_range(9999)), 32'($urandom_range(9999)), 32'($urandom),
                           32'($urandom_range(9999))};
    return txn;
  endfunction

  task setup_counters(longint counter_lines[$], int hot_count);
    foreach (counter_lines[i]) do_txn(i % 2, counter_line(counter_lines[i], 0, i));
    foreach (counter_lines[i]) line_counters(counter_lines[i], i < hot_count);
    amo_hot_counters = 9 * hot_count;
  endtask

  task mixed_round(frb_tb_traffic traffic, int plain, int atomics, int lanes[NUM_PARTS],
                   int adds[NUM_PARTS]);
    amo_stop = 0;
    fork
      counter_stream(0, atomics, lanes, adds);
      counter_stream(1, atomics, lanes, adds);
      run_port(0, traffic, plain);
      run_port(1, traffic, plain);
    join
  endtask

  task test_amo_random();
    longint counter_lines[$];
    longint bad_lines[$];
    frb_tb_traffic traffic = new();
    int lanes[NUM_PARTS];
    int adds[NUM_PARTS];
    longint reset_end;
    int hot;
    frb_model_set_amo_strict(0);
    set_part(0, 16'hffff);
    set_part(1, 16'h000f);
    set_counter_parts(lanes, adds, 16'h00ff);

    // Hot counter lines, cold ones spread out, and cold ones in crowded sets
    hot = 2;
    for (int i = 0; i < hot; i++) counter_lines.push_back(random_la());
    for (int i = 0; i < 16; i++) counter_lines.push_back(random_la());
    for (int i = 0; i < 8; i++) counter_lines.push_back(fresh_la(i % NUM_SLICES, 11));
    for (int i = 0; i < 48; i++) traffic.add_line(random_la());
    for (int i = 0; i < 32; i++) traffic.add_line(fresh_la(i % NUM_SLICES, 11));
    traffic.parts = '{0, 1};
    traffic.id_max = 127;
    traffic.max_len = 31;
    mem.lat_min = knob("mem_lat_min", 10);
    mem.lat_max = knob("mem_lat_max", 120);
    mem.interleave_pct = 30;
    mem.exokay_pct = 5;
    mem.arready_pct = 80;
    mem.awready_pct = 80;
    mem.wready_pct = 80;
    setup_counters(counter_lines, hot);

    // Fill errors on two cold counter lines and two plain ones, write-back errors on plain ones
    mem.set_rd_err(counter_lines[hot], 1);
    mem.set_rd_err(counter_lines[hot+1], 1);
    mem.set_rd_err(traffic.lines[0], 1);
    mem.set_rd_err(traffic.lines[1], 1);
    mem.set_wr_err(traffic.lines[2], 1);
    mem.set_wr_err(traffic.lines[3], 1);

    $display("[%0d] round 1: mixed traffic", now());
    mixed_round(traffic, 300, 600, lanes, adds);
    check_counters(counter_lines.size() * 9);
    final_check(0);

    // Reset in mid-traffic
    $display("[%0d] round 2: reset in mid-traffic", now());
    fork
      begin
        fork
          mixed_round(traffic, 100000, 100000, lanes, adds);
        join_none
        cycles(800 + $urandom_range(1500));
        $display("[%0d] asserting reset with %0d + %0d transactions open", now(),
                 port[0].outstanding, port[1].outstanding);
        disable fork;
      end
    join
    pulse_reset($urandom_range(20, 1));
    @(posedge ctrl.clk);
    reset_end = now();
    amo_inflight[0].delete();
    amo_inflight[1].delete();
    clear_counters();
    access_after_reset(reset_end);

    // Program the partitions again and start the counters from known data
    set_part(0, 16'hffff);
    set_part(1, 16'h000f);
    set_counter_parts(lanes, adds, 16'h00ff);
    setup_counters(counter_lines, hot);
    mem.set_rd_err(counter_lines[hot+2], 1);
    mem.set_rd_err(traffic.lines[4], 1);
    mem.set_wr_err(traffic.lines[5], 1);
    $display("[%0d] round 3: mixed traffic after the reset", now());
    mixed_round(traffic, 300, 600, lanes, adds);
    check_counters(counter_lines.size() * 9);
    final_check(0);
  endtask

  // ------------------------------------------------------------------
  // Short read, write and atomic mix
  // ------------------------------------------------------------------

  // Kept short so that it also runs on the netlist in reasonable time
  task test_mix_short();
    longint counter_lines[$];
    frb_tb_traffic traffic = new();
    int lanes[NUM_PARTS];
    int adds[NUM_PARTS];
    int plain;
    int atomics;
    plain   = knob("mix_plain", 60);
    atomics = knob("mix_atomics", 120);
    frb_model_set_amo_strict(0);
    set_part(0, 16'hffff);
    set_part(1, 16'h000f);
    set_counter_parts(lanes, adds, 16'h00ff);

    // Pick one hot counter line, cold ones, and a crowded set in every slice
    for (int i = 0; i < 4; i++) counter_lines.push_back(random_la());
    for (int i = 0; i < NUM_SLICES; i++) counter_lines.push_back(fresh_la(i, 11));
    for (int i = 0; i < 12; i++) traffic.add_line(random_la());
    for (int i = 0; i < 16; i++) traffic.add_line(fresh_la(i % NUM_SLICES, 11));
    traffic.parts = '{0, 1};
    traffic.id_max = 127;
    traffic.max_len = 15;
    mem.lat_min = 4;
    mem.lat_max = 60;
    mem.interleave_pct = 30;
    mem.exokay_pct = 5;
    mem.arready_pct = 80;
    mem.awready_pct = 80;
    mem.wready_pct = 80;
    setup_counters(counter_lines, 1);

    $display("[%0d] mix: %0d plain transactions and %0d atomics a port", now(), plain, atomics);
    mixed_round(traffic, plain, atomics, lanes, adds);
    $display("[%0d] mix done: %0d memory reads, %0d memory writes", now(), mem.reads, mem.writes);
    check_counters(counter_lines.size() * 9);
    final_check(0);
  endtask

  // ------------------------------------------------------------------
  // Lane mode changes between atomics and while they are in flight
  // ------------------------------------------------------------------

  task test_amo_mode();
    longint la;
    frb_tb_txn txn;
    frb_tb_txn group[$];
    longint unsigned init[$];
    longint unsigned value;
    longint unsigned old_result;
    longint unsigned new_result;
    int ops[4] = '{'h20, 'h10, 'h24, 'h26};
    int first;
    int second;
    int old_count;
    int new_count;

    // Every mode in turn on one counter, serially
    la = random_la();
    do_txn(0, edge_line(la, 0, LANE_8));
    for (int round = 0; round < 2; round++) begin
      for (int mode = 0; mode < 9; mode++) begin
        set_part(5, 16'hffff, mode / 3, mode % 3);
        foreach (ops[i]) begin
          txn = amo_txn(la * LINE_BYTES + 8, ops[i], 3, 5, edge_word(mode / 3));
          do_txn((mode + i) % 2, txn);
          check_amo_shape(txn, 1);
        end
      end
    end
    do_txn(1, line_read(la, 0));

    // A PART_MODE write while atomics of the partition are in flight
    old_count = 0;
    new_count = 0;
    for (int round = 0; round < 12; round++) begin
      first  = $urandom_range(8);
      second = (first + 1 + $urandom_range(7)) % 9;
      set_part(5, 16'hffff, first / 3, first % 3);
      la = random_la();
      do_txn(0, edge_line(la, 0, LANE_8));
      init.delete();
      for (int slot = 0; slot < 8; slot++) begin
        read_counter(la * LINE_BYTES + 8 * slot, 3, value);
        init.push_back(value);
      end
      group.delete();
      frb_model_set_part_unsettled(5, 1);
      fork
        for (int slot = 0; slot < 8; slot++) begin
          txn = amo_txn(la * LINE_BYTES + 8 * slot, 'h20, 3, 5, edge_word(LANE_8));
          amo_send(slot % 2, txn);
          group.push_back(txn);
        end
        begin
          cycles($urandom_range(6));
          set_part(5, 16'hffff, second / 3, second % 3);
        end
      join
      wait_done(group);
      frb_model_set_part_unsettled(5, 0);

      // Each atomic used the old mode or the new one
      foreach (group[i]) begin
        check_amo_shape(group[i], 1);
        read_counter(la * LINE_BYTES + 8 * i, 3, value);
        old_result = frb_model_amo_alu(init[i], group[i].wdata[0][64*(i%4)+:64], 8, 0, first / 3,
                                       first % 3);
        new_result = frb_model_amo_alu(init[i], group[i].wdata[0][64*(i%4)+:64], 8, 0, second / 3,
                                       second % 3);
        expect_true(group[i].rdata.size() == 1 && group[i].rdata[0][64*(i%4)+:64] == init[i],
                    $sformatf("slot %0d: AtomicLoad did not return the old value", i));
        expect_true(value == old_result || value == new_result, $sformatf(
                    "slot %0d: %016h is neither %016h (mode %0d) nor %016h (mode %0d)",
                    i,
                    value,
                    old_result,
                    first,
                    new_result,
                    second
                    ));
        if (value == old_result) old_count++;
        else if (value == new_result) new_count++;
      end
    end
    $display("[%0d] atomics beside a mode change: %0d took the old mode, %0d the new one", now(),
             old_count, new_count);
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Design review rows 1 and R2 at the top level
  // ------------------------------------------------------------------

  // Update many lines of one slice, then hit one of them right behind an update to a new line
  task displace_round(longint lines[$], longint target, bit maintain);
    frb_tb_txn group[$];
    frb_tb_txn txn;
    frb_tb_txn read;
    frb_tb_txn load;
    int reads_before;
    foreach (lines[i]) begin
      txn = amo_txn(lines[i] * LINE_BYTES + 8 * (i % 8), 'h10, 2, 0, $urandom_range(255, 1));
      amo_send(i % 2, txn);
      group.push_back(txn);
    end
    wait_done(group);
    txn  = amo_txn(fresh_la(1, $urandom_range(SETS_FULL - 1)) * LINE_BYTES, 'h10, 2, 0, 1);
    load = amo_txn(target * LINE_BYTES, 'h20, 3, 0, {$urandom, $urandom});
    read = line_read(target, 0, 5);
    fork
      begin
        amo_send(0, txn);
        amo_send(0, load);
      end
      port[1].send(read);
      if (maintain) maint_range(MAINT_CLEAN_INVALIDATE, target, target, 0);
    join
    wait_idle();
    check_amo_shape(load, 1);
    if (maintain) begin
      // The line must be gone from the cache and memory must hold its latest data
      reads_before = mem.reads_of(target);
      maint_range(MAINT_CLEAN_INVALIDATE, target, target, 0);
      do_txn(1, line_read(target, 0, 6));
      expect_true(mem.reads_of(target) == reads_before + 1, $sformatf(
                  "line %09h still resident after CLEAN_INVALIDATE", target));
    end
  endtask

  task test_amo_displace(bit maintain);
    longint lines[$];
    longint targets[$];
    for (int i = 0; i < 40; i++) lines.push_back(fresh_la(1, 100 + 3 * i));
    foreach (lines[i]) do_txn(i % 2, edge_line(lines[i], 0, LANE_32, i));
    targets = '{lines[0], lines[1], lines[39], lines[20], lines[2], lines[38], lines[10], lines[30]};
    foreach (targets[i]) begin
      $display("[%0d] round %0d: displacement aimed at line %09h", now(), i, targets[i]);
      displace_round(lines, targets[i], maintain);
    end
    final_check();
  endtask

  // A buffered line, clean or dirty, loses its only way to a miss and a full write
  task victim_round(int slice, int set, bit dirty, bit clean_first);
    longint x;
    longint z;
    longint w;
    frb_tb_txn txn;
    x = fresh_la(slice, set);
    z = fresh_la(slice, set);
    w = fresh_la(slice, set);
    do_txn(0, line_read(x, 6, 1));
    txn = amo_txn(x * LINE_BYTES + 16, dirty ? 'h20 : 'h26, 3, 6, dirty ? {$urandom, $urandom} : 0);
    do_txn(1, txn);
    check_amo_shape(txn, 1);
    if (clean_first) begin
      maint_range(MAINT_CLEAN, x, x, 6);
      expect_true(!dirty || mem.writes_of(x) >= 1, $sformatf(
                  "CLEAN did not write line %09h back", x));
    end
    do_txn(0, line_read(z, 6, 2));
    do_txn(1, line_read(x, 0, 3));
    do_txn(0, line_write(w, 6, 1, 4));
    do_txn(1, line_read(z, 0, 5));
    do_txn(0, line_read(w, 0, 6));
    txn = amo_txn(x * LINE_BYTES + 16, 'h20, 3, 6, {$urandom, $urandom});
    do_txn(1, txn);
    check_amo_shape(txn, 1);
    do_txn(0, line_read(x, 0, 7));
  endtask

  task test_amo_victim(bit maintain);
    set_part(0, 16'hfffe);
    set_part(6, 16'h0001);
    for (int round = 0; round < 8; round++) begin
      victim_round(round % NUM_SLICES, 20 + round, round % 2, 0);
      if (maintain) victim_round(round % NUM_SLICES, 40 + round, round % 2, 1);
    end
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Narrow atomics racing PART_MODE writes
  // ------------------------------------------------------------------

  localparam int RACE_CYCLES = 3;

  // Operand bytes of a one-beat atomic, from the lanes that its address selects
  function longint unsigned amo_operand(frb_tb_txn txn);
    longint unsigned operand;
    int lane;
    operand = 0;
    lane = int'(txn.addr % (DATA_W / 8));
    for (int b = 0; b < (1 << txn.size); b++) begin
      operand |= longint'(txn.wdata[0][8*(lane+b)+:8]) << (8 * b);
    end
    return operand;
  endfunction

  // Outcome of an atomic under one lane mode: performed with its result, or refused
  function void race_outcome(frb_tb_txn txn, longint unsigned old, int mode, output bit performed,
                             output longint unsigned value);
    int bytes;
    longint unsigned mask;
    bytes = 1 << txn.size;
    mask = bytes == 8 ? '1 : (longint'(1) << (8 * bytes)) - 1;
    performed = bytes >= lane_bytes(mode / 3);
    value = performed ? frb_model_amo_alu(old, amo_operand(txn), bytes, int'(txn.atop[2:0]),
                                          mode / 3, mode % 3) & mask : old;
  endfunction

  // Tell whether an atomic's responses and final bytes match one outcome
  function bit race_matches(frb_tb_txn txn, longint unsigned old, bit performed,
                            longint unsigned value, longint unsigned got);
    logic [1:0] resp;
    int lane;
    longint unsigned loaded;
    resp = performed ? RESP_OKAY : RESP_SLVERR;
    if (!txn.got_b || txn.bresp != resp || got != value) return 0;
    if (txn.atop[5:4] == 2'd1) return txn.rdata.size() == 0;
    if (txn.rdata.size() != 1 || txn.rresp[0] != resp) return 0;
    if (!performed) return 1;
    lane   = int'(txn.addr % (DATA_W / 8));
    loaded = 0;
    for (int b = 0; b < (1 << txn.size); b++) begin
      loaded |= longint'(txn.rdata[0][8*(lane+b)+:8]) << (8 * b);
    end
    return loaded == old;
  endfunction

  task test_amo_mode_race();
    int ops[3] = '{0, 4, 6};
    int rounds;
    int part;
    int first;
    int second;
    int mode_wait;
    int size;
    int slot_offset;
    longint la;
    logic [DATA_W-1:0] low;
    logic [DATA_W-1:0] high;
    byte unsigned init[LINE_BYTES];
    byte unsigned seen[LINE_BYTES];
    bit covered[LINE_BYTES];
    frb_tb_txn txn;
    frb_tb_txn read;
    frb_tb_txn group[$];
    longint unsigned old;
    longint unsigned got;
    longint unsigned old_value;
    longint unsigned new_value;
    bit old_performed;
    bit new_performed;
    bit is_old;
    bit is_new;
    bit slverr;
    longint t_start;
    longint t_end;
    longint gap;
    int checks_made;
    int races;
    int race_rounds;
    int round_races;
    int count_old;
    int count_new;
    int count_either;
    int count_refused;
    int count_bad;
    int count_stale;
    int count_stray;
    int count_before;
    int count_after;
    int count_flight;
    int by_size[4];

    rounds = knob("rounds", 480);
    checks_made = 0;
    races = 0;
    race_rounds = 0;
    count_old = 0;
    count_new = 0;
    count_either = 0;
    count_refused = 0;
    count_bad = 0;
    count_stale = 0;
    count_stray = 0;
    count_before = 0;
    count_after = 0;
    count_flight = 0;
    by_size = '{0, 0, 0, 0};

    // Quick turnaround on the address and response channels, so handshakes bunch up
    for (int i = 0; i < 2; i++) begin
      port[i].aw_gap_pct = 10;
      port[i].aw_hold_pct = 5;
      port[i].bready_pct = 90;
      port[i].rready_pct = 90;
    end

    for (int round = 0; round < rounds; round++) begin
      // Two modes, most often with different lane widths
      part  = 1 + $urandom_range(NUM_PARTS - 2);
      first = $urandom_range(8);
      if ($urandom_range(3) != 0) begin
        second = 3 * ((first / 3 + 1 + $urandom_range(1)) % 3) + $urandom_range(2);
      end else begin
        second = (first + 1 + $urandom_range(7)) % 9;
      end
      set_part(part, 16'hffff, first / 3, first % 3);

      // A resident line of values near the lane limits
      la = random_la();
      for (int w = 0; w < 4; w++) begin
        low[64*w+:64]  = edge_word($urandom_range(2));
        high[64*w+:64] = edge_word($urandom_range(2));
      end
      do_txn(round % 2, data_line(la, 0, low, high));
      for (int b = 0; b < LINE_BYTES; b++) begin
        init[b] = b < 32 ? low[8*b+:8] : high[8*(b-32)+:8];
        covered[b] = 0;
      end

      // One narrow atomic in each 8-byte slot, now and then an 8-byte one beside them
      group.delete();
      for (int slot = 0; slot < LINE_BYTES / 8; slot++) begin
        size = $urandom_range(7) == 0 ? 3 : $urandom_range(2);
        slot_offset = 8 * slot + (1 << size) * $urandom_range((8 >> size) - 1);
        txn = amo_txn(la * LINE_BYTES + slot_offset,
                      ($urandom_range(1) ? 'h10 : 'h20) | ops[$urandom_range(2)], size, part,
                      edge_word($urandom_range(2)));
        group.push_back(txn);
        for (int b = 0; b < (1 << size); b++) covered[slot_offset+b] = 1;
      end

      // Send the atomics from both ports while PART_MODE is rewritten
      mode_wait = $urandom_range(14);
      frb_model_set_part_unsettled(part, 1);
      fork
        foreach (group[i]) begin
          cycles($urandom_range(2));
          amo_send($urandom_range(1), group[i]);
        end
        begin
          cycles(mode_wait);
          frb_model_allow_part_lane(part, second / 3);
          t_start = now();
          apb.write(REG_PART_MODE0 + APB_ADDR_W'(4 * part), 32'({2'(second % 3), 2'(second / 3)}),
                    slverr);
          t_end = now();
          frb_model_set_part(part, 16'hffff, second / 3, second % 3);
          expect_true(!slverr, $sformatf("PART_MODE%0d write of mode %0d refused", part, second));
        end
      join
      wait_done(group);
      frb_model_set_part_unsettled(part, 0);

      // Read the line back
      read = line_read(la, 0, $urandom_range(15));
      do_txn($urandom_range(1), read);
      expect_true(read.rresp[0] == RESP_OKAY && read.rresp[1] == RESP_OKAY, $sformatf(
                  "read-back of line %09h failed", la));
      for (int b = 0; b < LINE_BYTES; b++) seen[b] = 8'(line_bytes(read, b, 1));

      // Bytes that no atomic covers keep their value
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (covered[b]) continue;
        checks_made++;
        if (seen[b] != init[b]) begin
          count_stray++;
          if (count_stray <= 5) $display(
              "round %0d: byte %0d of line %09h, outside every atomic, changed from %02h to %02h",
              round, b, la, init[b], seen[b]);
        end
      end

      // Each atomic: performed with the old mode, with the new one, or refused as too narrow
      round_races = 0;
      foreach (group[i]) begin
        txn = group[i];
        old = 0;
        got = 0;
        for (int b = 0; b < (1 << txn.size); b++) begin
          old |= longint'(init[txn.addr%LINE_BYTES+b]) << (8 * b);
          got |= longint'(seen[txn.addr%LINE_BYTES+b]) << (8 * b);
        end
        race_outcome(txn, old, first, old_performed, old_value);
        race_outcome(txn, old, second, new_performed, new_value);
        is_old = race_matches(txn, old, old_performed, old_value, got);
        is_new = race_matches(txn, old, new_performed, new_value, got);
        gap = txn.t_request - t_end;
        if (gap >= -RACE_CYCLES && gap <= RACE_CYCLES) round_races++;
        checks_made++;
        by_size[txn.size]++;

        // Complete before the write began: the old mode; handshake after it ended: the new one
        if (txn.t_done <= t_start) begin
          count_before++;
          if (!is_old) begin
            count_stale++;
            if (count_stale <= 5) $display(
                "round %0d: %s atop %02h, done before the PART_MODE write, did not use the old mode %0d",
                round, txn.describe(), txn.atop, first);
          end
        end else if (txn.t_request > t_end) begin
          count_after++;
          if (!is_new) begin
            count_stale++;
            if (count_stale <= 5) $display(
                "round %0d: %s atop %02h, sent after the PART_MODE write, did not use the new mode %0d",
                round, txn.describe(), txn.atop, second);
          end
        end else begin
          count_flight++;
        end

        if (!is_old && !is_new) begin
          count_bad++;
          if (count_bad <= 10) $display("%s", $sformatf(
                      {"round %0d: %s atop %02h operand %0h on old %0h, AW %0d cycles from the ",
                       "PART_MODE write of mode %0d over %0d: BRESP %0d, %0d R beats, final %0h; ",
                       "old mode gives %s %0h, new mode %s %0h"},
                      round, txn.describe(), txn.atop, amo_operand(txn), old, gap, second, first,
                      txn.bresp, txn.rdata.size(), got, old_performed ? "performed" : "refused",
                      old_value, new_performed ? "performed" : "refused", new_value));
        end else if (is_old && is_new) begin
          if (!old_performed) count_refused++;
          else count_either++;
        end else if (is_old) begin
          if (!old_performed) count_refused++;
          else count_old++;
        end else begin
          if (!new_performed) count_refused++;
          else count_new++;
        end
      end
      races += round_races;
      if (round_races > 0) race_rounds++;
    end

    $display("[%0d] %0d rounds, %0d with a race, %0d atomics within %0d cycles of a PART_MODE write",
             now(), rounds, race_rounds, races, RACE_CYCLES);
    $display("[%0d] atomics of 1, 2, 4 and 8 bytes: %0d, %0d, %0d, %0d", now(), by_size[0],
             by_size[1], by_size[2], by_size[3]);
    $display("[%0d] outcomes: %0d old mode, %0d new mode, %0d either mode, %0d refused, %0d neither",
             now(), count_old, count_new, count_either, count_refused, count_bad);
    $display("[%0d] timing: %0d done before the write, %0d sent after it, %0d in flight across it",
             now(), count_before, count_after, count_flight);
    expect_true(count_bad == 0, $sformatf(
                "%0d atomics beside a PART_MODE write matched neither the old nor the new mode",
                count_bad));
    expect_true(count_stale == 0, $sformatf(
                "%0d atomics clear of a PART_MODE write did not use the mode in force", count_stale));
    expect_true(count_stray == 0, $sformatf(
                "%0d bytes outside every atomic changed", count_stray));
    expect_true(checks_made > 0, "no atomic or byte checked");
    expect_true(races > 0, "no atomic raced a PART_MODE write");
    expect_true(count_refused > 0, "no atomic refused as narrower than its lane");
    expect_true(count_old > 0 && count_new > 0, "the old and the new mode were not both seen");
    final_check();
  endtask
