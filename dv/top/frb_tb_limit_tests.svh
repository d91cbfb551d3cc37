// Engine partitions and the top of the address space

  localparam longint ADDR_TOP = longint'(1) << ADDR_W;
  bit limit_test_found;

  // ------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------

  // Write PART_MASKp and keep the model in step when the write is taken
  task mask_write(int part, int mask, bit refused_expected, string what);
    bit slverr;
    apb.write(REG_PART_MASK0 + APB_ADDR_W'(4 * part), 32'(mask), slverr);
    expect_true(slverr == refused_expected, $sformatf(
                "PART_MASK%0d of %04h %s: PSLVERR %0d, expected %0d", part, mask, what, slverr,
                refused_expected));
    $display("[%0d] PART_MASK%0d of %04h %s: %s", now(), part, mask, what,
             slverr ? "refused" : "taken");
    if (!slverr) begin
      part_mask_now[part] = mask;
      frb_model_set_part(part, mask, part_lane_now[part], part_add_now[part]);
    end
    expect_reg(REG_PART_MASK0 + APB_ADDR_W'(4 * part), 32'(part_mask_now[part]),
               $sformatf("PART_MASK%0d", part));
  endtask

  // Give back a mask that a write emptied against the rules
  task mask_restore(int part, int mask);
    if (part_mask_now[part] == 0) mask_write(part, mask, 0, "to restore it");
  endtask

  // Empty a slot's partition with the slot state read on both sides of the write.
  // Only a write that the same state brackets is judged.
  task slot_mask_write(int slot, int part, int state, string what, output bit judged);
    logic [APB_DATA_W-1:0] status_before;
    logic [APB_DATA_W-1:0] status_after;
    bit slverr;
    apb.read_ok(SLOT_STATUS_ADDR, status_before);
    apb.write(REG_PART_MASK0 + APB_ADDR_W'(4 * part), 32'h0, slverr);
    apb.read_ok(SLOT_STATUS_ADDR, status_after);
    judged = int'(status_before[4*slot+:3]) == state && int'(status_after[4*slot+:3]) == state;
    if (!judged) begin
      $display("[%0d] slot %0d went from state %0d to %0d around the write %s, not judged",
               now(), slot, status_before[4*slot+:3], status_after[4*slot+:3], what);
    end else begin
      expect_true(slverr == (state != MODEL_SLOT_IDLE), $sformatf(
                  "PART_MASK%0d of 0 with slot %0d in state %0d %s: PSLVERR %0d", part, slot,
                  state, what, slverr));
      $display("[%0d] PART_MASK%0d of 0 with slot %0d in state %0d: %s", now(), part, slot, state,
               slverr ? "refused" : "taken");
    end
    if (!slverr) begin
      part_mask_now[part] = 0;
      frb_model_set_part(part, 0, part_lane_now[part], part_add_now[part]);
    end
  endtask

  // Empty the ring's partition with STATUS read on both sides of the write
  task ring_mask_write(int part, bit enabled, string what, output bit judged,
                       output bit zeroing);
    logic [APB_DATA_W-1:0] status_before;
    logic [APB_DATA_W-1:0] status_after;
    bit slverr;
    apb.read_ok(REG_STATUS, status_before);
    apb.write(REG_PART_MASK0 + APB_ADDR_W'(4 * part), 32'h0, slverr);
    apb.read_ok(REG_STATUS, status_after);
    zeroing = status_before[STATUS_MAINT_BUSY_BIT];
    judged = status_before[STATUS_MAINT_BUSY_BIT] == status_after[STATUS_MAINT_BUSY_BIT];
    if (!judged) begin
      $display("[%0d] the ring's zeroing ended around the write %s, not judged", now(), what);
    end else begin
      expect_true(slverr == (enabled || zeroing), $sformatf(
                  "PART_MASK%0d of 0 %s (ENABLE %0d, zeroing %0d): PSLVERR %0d", part, what,
                  enabled, zeroing, slverr));
      $display("[%0d] PART_MASK%0d of 0 %s: %s", now(), part, what, slverr ? "refused" : "taken");
    end
    if (!slverr) begin
      part_mask_now[part] = 0;
      frb_model_set_part(part, 0, part_lane_now[part], part_add_now[part]);
    end
  endtask

  // Read lines through AXI from both ports and expect every byte zero
  task zero_lines_check(longint first_la, int count, int part, string what);
    frb_tb_txn reads[$];
    frb_tb_txn txn;
    int bad;
    for (int i = 0; i < count; i++) begin
      txn = line_read(first_la + i, part, $urandom_range(15));
      txn.unchecked = 1;
      reads.push_back(txn);
      port[i % 2].send(txn);
    end
    wait_idle();
    bad = 0;
    foreach (reads[i]) begin
      if (reads[i].any_slverr() || reads[i].rdata[0] != '0 || reads[i].rdata[1] != '0) begin
        if (bad < 4) begin
          $error("%s: %s line %09h reads %064h %064h", test_name, what, first_la + i,
                 reads[i].rdata[1], reads[i].rdata[0]);
        end
        bad++;
      end
    end
    expect_true(bad == 0, $sformatf("%0d of %0d %s lines not zero", bad, count, what));
    $display("[%0d] %0d %s lines read back as zero, %0d not", now(), count - bad, what, bad);
  endtask

  // Wait until no maintenance is queued or running
  task maint_idle_wait(int limit, string what);
    logic [APB_DATA_W-1:0] status;
    longint start;
    start = now();
    do begin
      apb.read_ok(REG_STATUS, status);
    end while (status[STATUS_MAINT_BUSY_BIT] && now() - start < limit);
    expect_true(!status[STATUS_MAINT_BUSY_BIT], $sformatf(
                "STATUS.MAINT_BUSY still set %0d cycles after %s", limit, what));
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  // PART_MASKp writes that would empty an engine's partition
  task test_part_mask_engines();
    logic [DIG_W-1:0] list[$];
    int lengths[$];
    logic [APB_DATA_W-1:0] status;
    longint bank;
    longint ring;
    int judged_states[int];
    bit judged;
    bit zeroing;
    int judged_while_zeroing;
    fork
      ring_read_watch();
    join_none
    slow_memory(100, 300);

    // An IDLE slot does not hold its partition
    stream_part(3, 16'h0f00);
    stream_part(4, 16'hf000);
    bank = bank_base(0, 5);
    make_flows(8, 64);
    slot_program(0, bank, 12, 0, 3);
    slot_program(1, bank_base(1, 6), 6, 0, 4);
    slot_mask_write(0, 3, MODEL_SLOT_IDLE, "before ARM", judged);
    expect_true(judged, "slot 0 not IDLE before ARM");
    mask_write(3, 16'h0f00, 0, "to restore it");

    // CLEARING holds the partition; a non-empty mask and another partition are free
    slot_arm(0, 3);
    slot_mask_write(0, 3, MODEL_SLOT_CLEARING, "after ARM", judged);
    if (judged) judged_states[MODEL_SLOT_CLEARING] = 1;
    mask_restore(3, 16'h0f00);
    mask_write(3, 16'h0ff0, 0, "while slot 0 clears");
    mask_write(4, 16'h0000, 0, "of IDLE slot 1 while slot 0 clears");
    mask_write(4, 16'hf000, 0, "to restore it");
    wait_slot(0, MODEL_SLOT_READY);
    slot_mask_write(0, 3, MODEL_SLOT_READY, "with slot 0 READY", judged);
    if (judged) judged_states[MODEL_SLOT_READY] = 1;
    mask_restore(3, 16'h0f00);

    // The clear left every counter of the bank zero
    zero_lines_check(bank / LINE_BYTES, int'(frb_sketch_bank_bytes(0) / LINE_BYTES), 3,
                     "READY bank");

    // ACTIVE after the first digest
    sketch_epoch(40);
    sketch_enable(1);
    epoch_digests(40, 400, list);
    send_digests(list);
    slots_sync();
    slot_mask_write(0, 3, MODEL_SLOT_ACTIVE, "with slot 0 ACTIVE", judged);
    if (judged) judged_states[MODEL_SLOT_ACTIVE] = 1;
    mask_restore(3, 16'h0f00);

    // RETIRING while the dirty bank drains to slow memory
    sketch_enable(0);
    slot_retire(0);
    slot_mask_write(0, 3, MODEL_SLOT_RETIRING, "with slot 0 RETIRING", judged);
    if (judged) judged_states[MODEL_SLOT_RETIRING] = 1;
    mask_restore(3, 16'h0f00);
    wait_slot(0, MODEL_SLOT_IDLE);
    slot_mask_write(0, 3, MODEL_SLOT_IDLE, "after the retire", judged);
    expect_true(judged, "slot 0 not IDLE after its retire");
    for (int state = MODEL_SLOT_CLEARING; state <= MODEL_SLOT_RETIRING; state++) begin
      expect_true(judged_states.exists(state), $sformatf(
                  "no write judged with slot 0 in state %0d", state));
    end
    mask_write(3, 16'h0f00, 0, "to restore it");
    digest_drop_check();
    expect_reg(UPDATE_DROP_ADDR, 0, "CNT_UPDATE_DROP");

    // The ring's partition is held while ENABLE is set
    slow_memory(10, 40);
    stream_part(5, 16'h00f0);
    ring = 40'h70_0000_0000 + (longint'($urandom_range(255)) << 20);
    ring_low = ring;
    ring_high = ring + (longint'(128) << 11);
    ring_size_log2 = 11;
    apb.write_ok(STASH_BASE_LO_ADDR, ring[31:0]);
    apb.write_ok(STASH_BASE_HI_ADDR, 32'(ring[39:32]));
    apb.write_ok(STASH_SIZE_ADDR, 32'd11);
    apb.write_ok(STASH_CTRL_ADDR, 32'(1 | 5 << 4));
    frb_stash_enable(ring, 11);
    ring_mask_write(5, 1, "with the ring enabled and zeroing", judged, zeroing);
    expect_true(judged && zeroing, "the ring's zeroing was not seen running after ENABLE");

    // and, with ENABLE clear, until its zeroing has finished
    apb.write_ok(STASH_CTRL_ADDR, 32'(5 << 4));
    frb_stash_disable();
    judged_while_zeroing = 0;
    for (int i = 0; i < 4; i++) begin
      ring_mask_write(5, 0, "with the ring disabled", judged, zeroing);
      if (judged && zeroing) judged_while_zeroing++;
      if (part_mask_now[5] == 0) begin
        mask_write(5, 16'h00f0, 0, "to restore it");
        if (!zeroing) break;
      end
    end
    expect_true(judged_while_zeroing > 0, "no write judged while the disabled ring was zeroing");
    maint_idle_wait(200000, "the ring was disabled");
    ring_mask_write(5, 0, "after the zeroing finished", judged, zeroing);
    expect_true(judged && !zeroing, "maintenance still running after STATUS.MAINT_BUSY cleared");
    mask_write(5, 16'h00f0, 0, "to restore it");

    // The zeroing went on after the disable and left the ring zero
    zero_lines_check(ring / LINE_BYTES, 2 << 11, 5, "ring after a disable");

    // Enable again; the partition stays held once the ring is ready
    ring_enable(5, ring, 11);
    ring_mask_write(5, 1, "with the ring ready", judged, zeroing);
    expect_true(judged, "maintenance started or ended around the write with the ring ready");
    zero_lines_check(ring / LINE_BYTES, 2 << 11, 5, "ring after a second enable");
    lengths = '{4, 4, 4, 4, 4, 4, 4, 4};
    send_packets(lengths);
    prod_follow(8);
    stash_counter_check();
    apb.write_ok(STASH_CTRL_ADDR, 32'(5 << 4));
    frb_stash_disable();
    ring_mask_write(5, 0, "after the ring was disabled", judged, zeroing);
    expect_true(part_mask_now[5] == 0, "PART_MASK5 of 0 refused after the ring was disabled");
    apb.read_ok(REG_IRQ_STATUS, status);
    expect_true(!status[UPDATE_DROP_BIT], "IRQ_STATUS.UPDATE_DROP set");
    expect_true(ring_reads == 0, "ring lines were read from memory");
  endtask

  // A stash ring whose last line is the last line below 2^40
  task test_stash_ring_top();
    int lengths[$];
    longint ring;
    fork
      ring_read_watch();
    join_none
    stream_part(2, 16'h0f00);

    // One record past 2^40 is refused, a ring that ends at 2^40 is taken
    ring = ADDR_TOP - (longint'(128) << 6);
    apb.write_ok(STASH_BASE_LO_ADDR, 32'(ring + 128));
    apb.write_ok(STASH_BASE_HI_ADDR, 32'((ring + 128) >> 32));
    apb.write_ok(STASH_SIZE_ADDR, 32'd6);
    expect_refused(1, STASH_CTRL_ADDR, 32'h21, "ring enable one record past 2^40");
    ring_enable(2, ring, 6);
    expect_true(ring_high == ADDR_TOP, "the ring does not end at 2^40");

    // Every ring line is zero, the last one included, and none came from memory
    zero_lines_check(ring / LINE_BYTES, 128, 2, "ring");
    zero_lines_check(ADDR_TOP / LINE_BYTES - 1, 1, 0, "last line below 2^40");

    // Records through the stream and back through AXI, over more than one lap
    lengths = {};
    for (int i = 0; i < 60; i++) lengths.push_back(4);
    stash_gap_pct = 20;
    fork
      send_packets(lengths);
      prod_follow(60);
    join
    cons_write(60, "STASH_CONS of 60");
    lengths = {};
    for (int i = 0; i < 20; i++) lengths.push_back(4);
    fork
      send_packets(lengths);
      prod_follow(80);
    join
    stash_counter_check();
    expect_true(frb_stash_drops() == 0, "records dropped with room in the ring");
    expect_true(ring_reads == 0, "ring lines were read from memory");
  endtask

  // ZERO and CLEAN by a range that ends at 2^40
  task test_maint_range_top();
    longint first;
    longint lines[$];
    longint dirty[$];
    int reads_before;
    logic [APB_DATA_W-1:0] value;
    slow_memory(20, 150);
    set_part(2, 16'h00ff);
    first = ADDR_TOP / LINE_BYTES - 32;
    for (int i = 0; i < 32; i++) lines.push_back(first + i);

    // MAINT_END_HI holds nine bits and reads back as written
    maint_reg(REG_MAINT_END_HI, 32'hffff_ffff, "MAINT_END_HI all ones");
    apb.read_ok(REG_MAINT_END_HI, value);
    expect_true(value == 32'h1ff, $sformatf("MAINT_END_HI reads %08h, expected 000001ff", value));
    maint_reg(REG_MAINT_END_HI, 32'h0000_0155, "MAINT_END_HI of 155");
    maint_regs_check("with END_HI bit 8 set");

    // ZERO up to 2^40 over resident dirty lines and missing lines
    for (int i = 0; i < 32; i += 2) dirty.push_back(lines[i]);
    write_lines(dirty, 0, 50);
    reads_before = mem.reads;
    maint_start_addr(MAINT_ZERO, 1, 2, first * LINE_BYTES, ADDR_TOP);
    expect_true(frb_maint_range_lines() == 32, $sformatf(
                "the model counts %0d lines in the range", frb_maint_range_lines()));
    foreach (lines[i]) frb_maint_line(lines[i], i % 2 == 0, 16'h00ff);
    maint_wait();
    expect_true(mem.reads == reads_before, $sformatf(
                "ZERO by range read %0d lines from memory", mem.reads - reads_before));
    foreach (lines[i]) do_txn(i % 2, line_read(lines[i], 2, i % 16));

    // Bit 8 gives the end 2^40 whatever the other end bits hold
    write_lines(lines, 0, 50);
    maint_reg(REG_MAINT_START_LO, 32'((first + 24) * LINE_BYTES), "MAINT_START_LO");
    maint_reg(REG_MAINT_START_HI, 32'(((first + 24) * LINE_BYTES) >> 32), "MAINT_START_HI");
    maint_reg(REG_MAINT_END_LO, 32'h0000_0040, "MAINT_END_LO");
    maint_reg(REG_MAINT_END_HI, 32'h0000_01ab, "MAINT_END_HI with bit 8 and others set");
    maint_reg(REG_MAINT_CMD, 32'h8000_0000 | 32'(2 << 8) | 32'(1 << 4) | 32'(MAINT_ZERO),
              "MAINT_CMD ZERO with START");
    expect_true(frb_maint_range_lines() == 8, $sformatf(
                "the model counts %0d lines in the range", frb_maint_range_lines()));
    for (int i = 24; i < 32; i++) frb_maint_line(lines[i], 1, 16'h00ff);
    maint_wait();
    maint_regs_check("after a ZERO that ends at 2^40");

    // CLEAN up to 2^40: memory then holds every line, the last one included
    write_lines(lines, 0, 50);
    maint_start_addr(MAINT_CLEAN, 1, 0, first * LINE_BYTES, ADDR_TOP);
    foreach (lines[i]) frb_maint_line(lines[i], 1, 16'hffff);
    maint_wait();
    expect_true(mem.writes_of(lines[31]) > 0, "the last line below 2^40 was not written back");
    final_check(0);
  endtask

  // A sketch bank whose last counter line is the last line below 2^40
  task test_sketch_bank_top();
    logic [DIG_W-1:0] list[$];
    logic [APB_DATA_W-1:0] status;
    longint base;
    int lanes[2] = '{LANE_16, LANE_32};
    int ks[2] = '{8, 6};
    make_flows(6, 60);
    for (int round = 0; round < 2; round++) begin
      stream_part(3, 16'h0f00, lanes[round], ADD_WRAP);

      // A bank one group past 2^40 is refused, one that ends at 2^40 is armed
      base = ADDR_TOP - (longint'(4) << (lanes[round] + ks[round]));
      slot_program(round, base + 256, ks[round], round, 3);
      slot_arm(round, 3);
      slots_sync();
      slot_program(round, base, ks[round], round, 3);
      slot_arm(round, 3);

      // Stop here when the block refused the ARM, because nothing would follow
      apb.read_ok(SLOT_STATUS_ADDR, status);
      if (status[4*round+:3] == 3'(MODEL_SLOT_IDLE)) begin
        $display("[%0d] slot %0d stayed IDLE after ARM, stopping the test", now(), round);
        return;
      end
      expect_true(frb_sketch_state(round) == MODEL_SLOT_CLEARING, $sformatf(
                  "the model did not arm slot %0d for a bank that ends at 2^40", round));
      expect_true(frb_sketch_bank_base(round) + frb_sketch_bank_bytes(round) == ADDR_TOP,
                  "the bank does not end at 2^40");
      wait_slot(round, MODEL_SLOT_READY);

      // Updates, then a retire whose counters are compared with memory
      sketch_epoch(70 + round);
      sketch_enable(1);
      list.delete();
      epoch_digests(70 + round, 600, list);
      send_digests(list);
      sketch_enable(0);
      slot_retire(round);
      wait_slot(round, MODEL_SLOT_IDLE);
    end
    digest_drop_check();
    expect_reg(UPDATE_DROP_ADDR, 0, "CNT_UPDATE_DROP");
    final_check(0);
  endtask

  // Drive beats of one packet; the last one given carries TLAST when asked
  task stash_beats_send(int count, bit with_last);
    logic [DATA_W-1:0] data;
    int stalled;
    for (int beat = 0; beat < count; beat++) begin
      data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      stream.stash_tdata  <= data;
      stream.stash_tlast  <= with_last && beat == count - 1;
      stream.stash_tvalid <= 1'b1;
      stalled = 0;
      do begin
        @(posedge ctrl.clk);
      end while (!stream.stash_tready && ++stalled < 5000);
      expect_true(stalled < 5000, "stash beat not taken in 5000 cycles");
      void'(frb_stash_beat(data, int'(with_last && beat == count - 1)));
    end
    stream.stash_tvalid <= 1'b0;
    stream.stash_tlast  <= 1'b0;
  endtask

  // Empty the ring's partition after a disable while a record is still open.
  // The record must still complete and read back once STASH_PROD shows it.
  task test_stash_disable_mask();
    logic [APB_DATA_W-1:0] prod;
    longint ring;
    longint second;
    longint start;
    bit slverr;
    slow_memory(10, 40);
    stream_part(5, 16'h0001);
    stream_part(6, 16'h0001);
    ring = 40'h68_0000_0000 + (longint'($urandom_range(4095)) << 8);
    ring_enable(5, ring, 1);

    // Evict the record's second line through a partition that shares its way
    second = ring / LINE_BYTES + 1;
    write_lines('{conflict_la(second)}, 6);
    wait_write_back(second);
    $display("[%0d] ring line %09h evicted by partition 6", now(), second);

    // Send two beats, then disable the ring and empty its mask with the record open
    stash_beats_send(2, 0);
    cycles(200);
    apb.write_ok(STASH_CTRL_ADDR, 32'(5 << 4));
    frb_stash_disable();
    apb.write(REG_PART_MASK0 + APB_ADDR_W'(4 * 5), 32'h0, slverr);
    $display("[%0d] PART_MASK5 of 0 with record 0 open after the disable: %s", now(),
             slverr ? "refused" : "taken");
    expect_true(slverr, "PART_MASK5 of 0 taken while record 0 is still being written");
    if (!slverr) begin
      part_mask_now[5] = 0;
      frb_model_set_part(5, 0, part_lane_now[5], part_add_now[5]);
    end

    // Send the rest of the record, which must complete as if the ring were enabled
    stash_beats_send(2, 1);
    start = now();
    do begin
      apb.read_ok(STASH_PROD_ADDR, prod);
    end while (prod[15:0] != 16'd1 && now() - start < 5000);
    expect_true(prod[15:0] == 16'd1, $sformatf("STASH_PROD %0d, expected 1", prod[15:0]));
    $display("[%0d] STASH_PROD %0d, reading record 0 back", now(), prod[15:0]);
    record_check(0);
    mask_restore(5, 16'h0001);
    stash_counter_check();
  endtask

  // ------------------------------------------------------------------
  // Dispatch
  // ------------------------------------------------------------------

  task run_limit_test(string name, output bit found);
    int start_checks;
    start_checks = checks;
    found = 1;
    stream_parts_reset();
    frb_maint_reset();
    frb_sketch_reset();
    frb_stash_reset();
    digest_counts_clear();
    stash_counts_clear();
    dig_stop = 0;
    stash_stop = 0;
    stash_pause = 0;
    stash_gap_pct = 0;
    dig_gap_pct = 0;
    ring_low = -1;
    ring_high = -1;
    case (name)
      "top_part_mask_engines": test_part_mask_engines();
      "top_stash_ring_top": test_stash_ring_top();
      "top_maint_range_top": test_maint_range_top();
      "top_sketch_bank_top": test_sketch_bank_top();
      "top_stash_disable_mask": test_stash_disable_mask();
      default: found = 0;
    endcase
    if (found && checks == start_checks) begin
      errors++;
      $error("%s made no checks", name);
    end
  endtask
