// Sketch flush right after the last digest

  localparam int FLUSH_OFFSETS = 13;
  localparam int FLUSH_ALIGN_TRIES = 4;
  localparam int FLUSH_FILL_DIGESTS = 48;
  localparam int EPOCH_FLUSH_CASES = 3;
  localparam int EPOCH_BANK_DIGESTS = 8;
  localparam int EPOCH_RETIRE_LIMIT = 60000;
  localparam int EPOCH_FLUSH_TRIES = 6;

  bit flush_test_found;
  bit flush_reads_stop;
  longint flush_disable_done;
  longint flush_retire_done;
  int flush_rounds;
  int flush_bank_checks;
  int flush_drop_checks;
  int flush_failed_rounds;
  int flush_stalls;
  longint epoch_write_done;
  bit epoch_port_held;
  int epoch_rounds_reached;
  int epoch_bank_checks;
  int epoch_reg_checks;
  int epoch_failed_rounds;
  bit epoch_round_bad;

  // ------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------

  // APB transfer started right away, so its setup phase is in the next cycle and two
  // calls run back to back with no idle cycle between them
  task flush_apb(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                 output logic [APB_DATA_W-1:0] rdata, output bit slverr);
    apb.vif.psel <= 1'b1;
    apb.vif.penable <= 1'b0;
    apb.vif.pwrite <= write;
    apb.vif.paddr <= addr;
    apb.vif.pwdata <= wdata;
    apb.vif.pstrb <= write ? 4'hf : 4'h0;
    @(posedge ctrl.clk);
    apb.vif.penable <= 1'b1;
    do @(posedge ctrl.clk); while (!apb.vif.pready);
    rdata  = apb.vif.prdata;
    slverr = apb.vif.pslverr;
    apb.vif.psel <= 1'b0;
    apb.vif.penable <= 1'b0;
    last_progress = now();
  endtask

  // Clear ENABLE, then write RETIRE of slot 0 in the next transfer. The model takes the
  // disable on the falling edge after its completion, so a digest taken in the completion
  // cycle still counts as enabled.
  task flush_disable_retire(output bit retire_refused);
    logic [APB_DATA_W-1:0] unused;
    bit slverr;
    flush_apb(1, SKETCH_CTRL_ADDR, 32'h0, unused, slverr);
    flush_disable_done = now();
    expect_true(!slverr, "SKETCH_CTRL write of 0 refused");
    @(negedge ctrl.clk);
    frb_sketch_set_enable(0);
    flush_apb(1, SLOT_CMD_ADDR, 32'h2, unused, retire_refused);
    flush_retire_done = now();
  endtask

  // Reset the block, program slot 0 and start an epoch with the engine enabled
  task flush_setup(int part, int mask, int latency, longint base, output int epoch);
    longint reset_end;
    longint done_at;
    longint last_zero;
    wait_idle();
    wait_memory_idle();
    stream_reset(3);
    @(posedge ctrl.clk);
    reset_end = now();
    wait_init_done(reset_end, done_at, last_zero);
    mem.lat_min = latency;
    mem.lat_max = latency;
    stream_part(part, mask, LANE_32, ADD_WRAP);
    slot_program(0, base, 7, 0, part);
    slot_arm(0, part);
    wait_slot(0, MODEL_SLOT_READY);
    epoch = $urandom_range(65535);
    sketch_epoch(epoch);
    sketch_enable(1);
  endtask

  // Offer one digest once TREADY reads high with TVALID low, with the disable's setup
  // phase in the same cycle as the offer, then retire. Aligned when the handshake falls
  // in that setup cycle.
  task flush_send_aligned(logic [DIG_W-1:0] data, output longint taken_at, output bit aligned,
                          output bit retire_refused);
    longint offered_at;
    int stalled;
    stream.dig_tvalid <= 1'b0;
    stalled = 0;
    do @(posedge ctrl.clk); while (!stream.dig_tready && ++stalled < dig_stall_limit);
    offered_at = now() + 1;
    taken_at = -1;
    fork
      begin
        stream.dig_tdata  <= data;
        stream.dig_tvalid <= 1'b1;
        stalled = 0;
        do @(posedge ctrl.clk); while (!stream.dig_tready && ++stalled < dig_stall_limit);
        if (stream.dig_tready) begin
          taken_at = now();
          digest_taken(data);
        end
        stream.dig_tvalid <= 1'b0;
      end
      flush_disable_retire(retire_refused);
    join
    aligned = taken_at == offered_at;
    expect_true(taken_at >= 0, "the last digest was not taken");
  endtask

  // Count the cycles in which the port holds a digest back
  task flush_watch_stalls();
    while (!flush_reads_stop) begin
      @(posedge ctrl.clk);
      if (stream.dig_tvalid && !stream.dig_tready) flush_stalls++;
    end
  endtask

  // Keep reading other lines of the bank's slices and sets in the bank's partition, so
  // that its one way keeps changing hands and the row updates wait for fills
  task flush_push_out(int index, longint base, int part);
    longint others[$];
    longint la;
    for (int line = 0; line < 32; line++) begin
      la = base / LINE_BYTES + line;
      for (int copy = 0; copy < 2; copy++) begin
        others.push_back(fresh_la(slice_of(LA_W'(la)), int'(la[10:2])));
      end
    end
    for (int count = 0; !flush_reads_stop; count++) begin
      port[index].send(line_read(others[(2 * count + index) % others.size()], part, count % 16));
    end
  endtask

  // After the retire: wait for IDLE, compare every counter with the model, then the
  // digest drop counter. An aligned round expects no drop at all.
  task flush_check(string label, int offset, bit aligned);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] drops;
    int counters;
    int saturated;
    int mismatches;
    bit idle;
    bit bank_checked;
    mismatches = -1;
    counters = 0;
    bank_checked = 0;
    if (frb_sketch_state(0) == MODEL_SLOT_RETIRING) begin
      wait_irq(SLOT_IDLE_BIT, 60000, "IRQ_STATUS.SLOT_IDLE after the retire", idle);
      apb.read_ok(SLOT_STATUS_ADDR, status);
      expect_true(status[2:0] == 3'(MODEL_SLOT_IDLE), $sformatf(
                  "slot 0 in state %0d after SLOT_IDLE", status[2:0]));
      void'(frb_sketch_slot_idle(0));
      mismatches = frb_sketch_check_bank(0, counters, saturated);
      expect_true(mismatches == 0 && counters == 512, $sformatf(
                  "%s offset %0d: %0d of %0d counters of the retired bank differ from the exact sums",
                  label, offset, mismatches, counters));
      bank_checked = 1;
    end
    apb.read_ok(DIGEST_DROP_ADDR, drops);
    expect_true(drops == frb_sketch_digest_drops() && (!aligned || drops == 0), $sformatf(
                "%s offset %0d: CNT_DIGEST_DROP rose by %0d, the model by %0d", label, offset,
                drops, frb_sketch_digest_drops()));
    if (aligned) begin
      flush_bank_checks += bank_checked;
      flush_drop_checks++;
      if (mismatches != 0 || drops != 0) flush_failed_rounds++;
    end
    $display("[%0d] %s offset %0d: disable done at +%0d, RETIRE at +%0d, CNT_DIGEST_DROP +%0d, %s",
             now(), label, offset, flush_disable_done, flush_retire_done, drops,
             mismatches < 0 ? "bank not retired" : $sformatf(
             "%0d of %0d counters differ", mismatches, counters));
  endtask

  // Judge the RETIRE answer. Until SLOT_STATUS has shown the new bank ACTIVE, or a later
  // digest has been taken, the slot may still be READY at the write, which refuses it. Write
  // it again once the slot reads ACTIVE.
  task flush_retire_judge(bit refused, bit active_seen, string label, int offset);
    logic [APB_DATA_W-1:0] status;
    longint start;
    bit expected_refused;
    expected_refused = frb_sketch_state(0) != MODEL_SLOT_ACTIVE;
    if (refused == expected_refused) begin
      if (!refused) void'(frb_sketch_retire(0));
      checks++;
      return;
    end
    if (!refused || active_seen) begin
      expect_true(0, $sformatf("%s offset %0d: RETIRE PSLVERR %0d, slot 0 %s", label, offset,
                               refused, active_seen ? "read ACTIVE before the write" :
                               "not ACTIVE in the model"));
      return;
    end
    start = now();
    do apb.read_ok(SLOT_STATUS_ADDR, status);
    while (status[2:0] == 3'(MODEL_SLOT_READY) && now() - start < 400);
    $display("[%0d] %s offset %0d: RETIRE refused, slot 0 read in state %0d afterwards", now(),
             label, offset, status[2:0]);
    expect_true(status[2:0] == 3'(MODEL_SLOT_ACTIVE), $sformatf(
                "%s offset %0d: RETIRE refused and slot 0 in state %0d, not ACTIVE", label, offset,
                status[2:0]));
    if (status[2:0] == 3'(MODEL_SLOT_ACTIVE)) slot_retire(0);
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  // Send the digests and flush at the offset from the last handshake or from the ACTIVE read
  task flush_digests(logic [DIG_W-1:0] list[$], bit from_status, int offset,
                     output longint taken_at, output longint reference, output bit aligned,
                     output bit refused);
    logic [DIG_W-1:0] last[$];
    logic [APB_DATA_W-1:0] status;
    longint start;
    bit slverr;
    aligned = 1;
    if (!from_status && offset == 0) begin
      last.push_back(list.pop_back());
      if (list.size() > 0) send_digests(list);
      flush_send_aligned(last[0], taken_at, aligned, refused);
      reference = taken_at;
      return;
    end
    send_digests(list);
    taken_at  = now();
    reference = taken_at;
    if (from_status) begin
      start = now();
      do flush_apb(0, SLOT_STATUS_ADDR, 0, status, slverr);
      while (status[2:0] != 3'(MODEL_SLOT_ACTIVE) && now() - start < 400);
      expect_true(status[2:0] == 3'(MODEL_SLOT_ACTIVE), $sformatf(
                  "slot 0 in state %0d after its bank start", status[2:0]));
      reference = now();
      repeat (offset) @(posedge ctrl.clk);
    end else begin
      repeat (offset - 1) @(posedge ctrl.clk);
    end
    flush_disable_retire(refused);
  endtask

  // One round: set up, start the bank, flush at the offset and check
  task flush_round(bit fills, bit from_status, int offset, int round, output bit aligned);
    logic [DIG_W-1:0] list[$];
    logic [DIG_W-1:0] first[$];
    string label;
    longint base;
    longint taken_at;
    longint reference;
    int epoch;
    int part;
    bit refused;
    label = fills ? "fills, handshake" : from_status ? "start, ACTIVE read" : "start, handshake";
    part = fills ? 2 : 1;
    base = 40'h48_0000_0000 + longint'(round) * 40'h1000;
    flush_setup(part, fills ? 16'h0001 : 16'h00ff, fills ? 300 : 40, base, epoch);
    flush_disable_done = -1;
    flush_retire_done = -1;
    flush_stalls = 0;
    for (int i = 0; i < (fills ? FLUSH_FILL_DIGESTS : 1); i++) begin
      list.push_back(digest(int'($urandom), $urandom_range(65535, 1), epoch));
    end

    if (!fills) begin
      flush_digests(list, from_status, offset, taken_at, reference, aligned, refused);
    end else begin
      // Start the bank, then read other lines of its sets while the digests run
      first.push_back(digest(int'($urandom), $urandom_range(65535, 1), epoch));
      send_digests(first);
      flush_reads_stop = 0;
      fork
        begin
          cycles(600);
          flush_digests(list, from_status, offset, taken_at, reference, aligned, refused);
          flush_reads_stop = 1;
        end
        flush_push_out(0, base, part);
        flush_push_out(1, base, part);
        flush_watch_stalls();
      join
      $display("[%0d] %0d digests held back for %0d cycles in all", now(), list.size(),
               flush_stalls);
      expect_true(flush_stalls > 0, "the port never held a digest back, so no update waited");
    end
    flush_disable_done -= reference;
    flush_retire_done -= reference;
    if (from_status) begin
      $display("[%0d] %s offset %0d: ACTIVE read done %0d cycles after the handshake", now(),
               label, offset, reference - taken_at);
    end
    flush_retire_judge(refused, from_status || fills, label, offset);
    if (!aligned) begin
      $display("[%0d] %s offset %0d: handshake not in the setup cycle of the disable, repeating",
               now(), label, offset);
    end
    wait_idle();
    flush_check(label, offset, aligned);
    flush_rounds++;
  endtask

  // Sweep the offsets from one reference point
  task flush_sweep(bit fills, bit from_status, ref int round);
    bit aligned;
    for (int offset = 0; offset < FLUSH_OFFSETS; offset++) begin
      for (int attempt = 0; attempt < FLUSH_ALIGN_TRIES; attempt++) begin
        flush_round(fills, from_status, offset, round++, aligned);
        if (aligned) break;
      end
      expect_true(aligned, $sformatf("offset %0d never reached in %0d tries", offset,
                                     FLUSH_ALIGN_TRIES));
    end
  endtask

  // Every offset reached must have had its bank and drop checks
  task flush_summary(int offsets);
    $display("[%0d] %0d rounds for %0d offsets: %0d bank checks, %0d drop checks, %0d rounds with a loss",
             now(), flush_rounds, offsets, flush_bank_checks, flush_drop_checks,
             flush_failed_rounds);
    expect_true(flush_bank_checks == offsets && flush_drop_checks == offsets, $sformatf(
                "%0d bank checks and %0d drop checks at the offsets reached, %0d needed",
                flush_bank_checks, flush_drop_checks, offsets));
  endtask

  // The digest that starts a bank, flushed from its handshake and from the ACTIVE read
  task test_sketch_flush_start();
    int round;
    round = 0;
    flush_sweep(0, 0, round);
    flush_sweep(0, 1, round);
    flush_summary(2 * FLUSH_OFFSETS);
  endtask

  // Digests whose row updates wait for fills, flushed from the last handshake
  task test_sketch_flush_fills();
    int round;
    round = 0;
    dig_stall_limit = 40000;
    flush_sweep(1, 0, round);
    flush_summary(FLUSH_OFFSETS);
  endtask

  // ------------------------------------------------------------------
  // SKETCH_EPOCH written behind an accepted digest
  // ------------------------------------------------------------------

  // Clear ENABLE, write SKETCH_EPOCH after the offset, then RETIRE the slot, with no idle
  // cycle between the transfers at offset 0. The SKETCH_EPOCH write completes offset + 2
  // cycles after the clear. The port state is sampled in the cycle that ends with that
  // completion, so a low dig_tready means the digest was still in the engine when the
  // epoch changed.
  task epoch_flush_writes(int written, int offset, int slot, output bit retire_refused);
    logic [APB_DATA_W-1:0] unused;
    bit refused;
    bit slverr;
    flush_apb(1, SKETCH_CTRL_ADDR, 32'h0, unused, slverr);
    flush_disable_done = now();
    expect_true(!slverr, "SKETCH_CTRL write of 0 refused");
    @(negedge ctrl.clk);
    frb_sketch_set_enable(0);
    repeat (offset) @(posedge ctrl.clk);

    flush_apb(1, SKETCH_EPOCH_ADDR, 32'(written), unused, slverr);
    epoch_write_done = now();
    epoch_port_held = !stream.dig_tready;
    refused = frb_sketch_set_epoch(written) != 0;
    expect_true(slverr == refused, $sformatf("SKETCH_EPOCH write of %04h: PSLVERR %0d, model %0d",
                                             written, slverr, refused));

    flush_apb(1, SLOT_CMD_ADDR, 32'(2 | (slot << 4)), unused, retire_refused);
    flush_retire_done = now();
  endtask

  // Offer the digest with the clear's setup phase in the same cycle, as in the flush
  // tests, then write the epoch and retire
  task epoch_send_flush(logic [DIG_W-1:0] data, int written, int offset, int slot,
                        output longint taken_at, output bit retire_refused);
    int stalled;
    stream.dig_tvalid <= 1'b0;
    stalled = 0;
    do @(posedge ctrl.clk); while (!stream.dig_tready && ++stalled < dig_stall_limit);
    taken_at = -1;
    fork
      begin
        stream.dig_tdata  <= data;
        stream.dig_tvalid <= 1'b1;
        stalled = 0;
        do @(posedge ctrl.clk); while (!stream.dig_tready && ++stalled < dig_stall_limit);
        if (stream.dig_tready) begin
          taken_at = now();
          digest_taken(data);
        end
        stream.dig_tvalid <= 1'b0;
      end
      epoch_flush_writes(written, offset, slot, retire_refused);
    join
    expect_true(taken_at >= 0, "the last digest was not taken");
  endtask

  function logic [APB_DATA_W-1:0] epoch_status_model();
    return APB_DATA_W'({frb_sketch_held() != 0, frb_sketch_next() != 0, 1'b0,
                        3'(frb_sketch_state(1)), 1'b0, 3'(frb_sketch_state(0))});
  endfunction

  // Compare SLOT_STATUS and SKETCH_EPOCH with the model right after the RETIRE. A slot
  // that the model has RETIRING may already read IDLE.
  task epoch_regs_check(string label, int offset, bit counted, output string seen);
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] expected;
    logic [APB_DATA_W-1:0] epoch;
    bit match;
    apb.read_ok(SLOT_STATUS_ADDR, status);
    apb.read_ok(SKETCH_EPOCH_ADDR, epoch);
    expected = epoch_status_model();
    match = status[9:8] == expected[9:8];
    for (int slot = 0; slot < 2; slot++) begin
      match &= status[4*slot+:3] == expected[4*slot+:3] ||
          (expected[4*slot+:3] == 3'(MODEL_SLOT_RETIRING) &&
           status[4*slot+:3] == 3'(MODEL_SLOT_IDLE));
    end
    expect_true(match, $sformatf("%s offset %0d: SLOT_STATUS reads %03h, the model has %03h",
                                 label, offset, status, expected));
    expect_true(epoch == frb_sketch_epoch(), $sformatf(
                "%s offset %0d: SKETCH_EPOCH reads %04h, the model has %04h", label, offset,
                epoch, frb_sketch_epoch()));
    if (counted) epoch_reg_checks += 2;
    if (!match || epoch != frb_sketch_epoch()) epoch_round_bad = 1;
    seen = $sformatf("SLOT_STATUS %03h (model %03h), SKETCH_EPOCH %04h (model %04h)", status,
                     expected, epoch, frb_sketch_epoch());
  endtask

  // Wait until every slot that the model has RETIRING reads IDLE, then compare each of
  // those banks in memory with the exact sums
  task epoch_banks_check(string label, int offset, bit counted, output string seen);
    logic [APB_DATA_W-1:0] status;
    longint start;
    int counters;
    int saturated;
    int mismatches;
    bit waiting;
    bit [1:0] retiring;
    seen = "";
    for (int slot = 0; slot < 2; slot++) begin
      retiring[slot] = frb_sketch_state(slot) == MODEL_SLOT_RETIRING;
    end
    start = now();
    do begin
      apb.read_ok(SLOT_STATUS_ADDR, status);
      waiting = 0;
      for (int slot = 0; slot < 2; slot++) begin
        waiting |= retiring[slot] && status[4*slot+:3] != 3'(MODEL_SLOT_IDLE);
      end
      if (waiting) cycles(16);
    end while (waiting && now() - start < EPOCH_RETIRE_LIMIT);

    for (int slot = 0; slot < 2; slot++) begin
      if (!retiring[slot]) continue;
      if (status[4*slot+:3] != 3'(MODEL_SLOT_IDLE)) begin
        expect_true(0, $sformatf("%s offset %0d: slot %0d in state %0d %0d cycles after the RETIRE",
                                 label, offset, slot, status[4*slot+:3], EPOCH_RETIRE_LIMIT));
        seen = {seen, $sformatf(", bank %0d not retired", slot)};
        epoch_round_bad = 1;
        continue;
      end
      void'(frb_sketch_slot_idle(slot));
      mismatches = frb_sketch_check_bank(slot, counters, saturated);
      expect_true(mismatches == 0 && counters == 512, $sformatf(
                  "%s offset %0d: %0d of %0d counters of bank %0d differ from the exact sums",
                  label, offset, mismatches, counters, slot));
      seen = {seen, $sformatf(", bank %0d %0d of %0d counters differ", slot, mismatches,
                              counters)};
      if (counted) epoch_bank_checks++;
      if (mismatches != 0) epoch_round_bad = 1;
    end
  endtask

  // One round: bank 0 ACTIVE at epoch E, slot 1 READY, then the case at the offset.
  // Case A sends a digest of E + 1 and writes E + 2, case B sends E + 1 and writes E, and
  // case C sends 48 digests of E behind full row queues and writes E - 1.
  task epoch_round(int kind, int offset, int round, output bit reached);
    logic [DIG_W-1:0] list[$];
    logic [DIG_W-1:0] first[$];
    logic [DIG_W-1:0] last;
    logic [APB_DATA_W-1:0] drops;
    string label;
    string regs_seen;
    string banks_seen;
    longint base;
    longint taken_at;
    int epoch;
    int written;
    int part;
    int slot;
    bit fills;
    bit refused;
    bit expected_refused;
    bit counted;
    fills = kind == 2;
    label = kind == 0 ? "A, written higher" : kind == 1 ? "B, written lower" : "C, queues full";
    part = fills ? 2 : 1;
    base = 40'h50_0000_0000 + longint'(round) * 40'h2000;
    flush_setup(part, fills ? 16'h0001 : 16'h00ff, fills ? 300 : 40, base, epoch);
    flush_stalls = 0;
    epoch_round_bad = 0;

    // Start bank 0 and arm slot 1 behind it
    for (int i = 0; i < (fills ? 1 : EPOCH_BANK_DIGESTS); i++) begin
      first.push_back(digest(int'($urandom), $urandom_range(65535, 1), epoch));
    end
    send_digests(first);
    slot_program(1, base + 40'h1000, 7, 0, part);
    slot_arm(1, part);
    wait_slot(1, MODEL_SLOT_READY);

    // Send the last digest with the flush
    if (!fills) begin
      written = kind == 0 ? epoch + 2 : epoch;
      slot = 1;
      epoch_send_flush(digest(int'($urandom), $urandom_range(65535, 1), epoch + 1),
                       16'(written), offset, slot, taken_at, refused);
    end else begin
      written = epoch - 1;
      slot = 0;
      for (int i = 0; i < FLUSH_FILL_DIGESTS; i++) begin
        list.push_back(digest(int'($urandom), $urandom_range(65535, 1), epoch));
      end
      last = list.pop_back();
      flush_reads_stop = 0;
      fork
        begin
          cycles(600);
          send_digests(list);
          epoch_send_flush(last, 16'(written), offset, slot, taken_at, refused);
          flush_reads_stop = 1;
        end
        flush_push_out(0, base, part);
        flush_push_out(1, base, part);
        flush_watch_stalls();
      join
      $display("[%0d] %0d digests held back for %0d cycles in all", now(), list.size() + 1,
               flush_stalls);
      expect_true(flush_stalls > 0, "the port never held a digest back, so no update waited");
    end

    // Judge the RETIRE against the model
    expected_refused = frb_sketch_retire(slot) != 0;
    expect_true(refused == expected_refused, $sformatf(
                "%s offset %0d: RETIRE of slot %0d PSLVERR %0d, the model %0d", label, offset, slot,
                refused, expected_refused));
    if (refused != expected_refused) epoch_round_bad = 1;

    // The case is reached when the digest was taken before the clear completed and the
    // port still held it when the epoch changed
    reached = taken_at >= 0 && taken_at < flush_disable_done && epoch_port_held;
    counted = reached;
    epoch_regs_check(label, offset, counted, regs_seen);
    wait_idle();
    epoch_banks_check(label, offset, counted, banks_seen);
    apb.read_ok(DIGEST_DROP_ADDR, drops);
    expect_true(drops == frb_sketch_digest_drops() && (!reached || drops == 0), $sformatf(
                "%s offset %0d: CNT_DIGEST_DROP rose by %0d, the model by %0d", label, offset,
                drops, frb_sketch_digest_drops()));
    if (drops != frb_sketch_digest_drops() || drops != 0) epoch_round_bad = 1;
    if (counted) begin
      epoch_reg_checks++;
      epoch_rounds_reached++;
      epoch_failed_rounds += epoch_round_bad;
    end
    $display("[%0d] %s offset %0d: clear done +%0d, SKETCH_EPOCH %04h written +%0d with the port %s, RETIRE of slot %0d +%0d PSLVERR %0d, CNT_DIGEST_DROP +%0d, %s%s",
             now(), label, offset, flush_disable_done - taken_at, 16'(written),
             epoch_write_done - taken_at, epoch_port_held ? "held" : "free", slot,
             flush_retire_done - taken_at, refused, drops, regs_seen, banks_seen);
    if (!reached) begin
      $display("[%0d] %s offset %0d: the digest was no longer held when the epoch changed, repeating",
               now(), label, offset);
    end
    flush_rounds++;
  endtask

  // Sweep each case over the offsets and require every check at every offset
  task test_sketch_flush_epoch();
    int round;
    int bank_planned;
    bit reached;
    round = 0;
    bank_planned = 0;
    dig_stall_limit = 40000;
    epoch_rounds_reached = 0;
    epoch_bank_checks = 0;
    epoch_reg_checks = 0;
    epoch_failed_rounds = 0;
    for (int kind = 0; kind < EPOCH_FLUSH_CASES; kind++) begin
      for (int offset = 0; offset < FLUSH_OFFSETS; offset++) begin
        for (int attempt = 0; attempt < EPOCH_FLUSH_TRIES; attempt++) begin
          epoch_round(kind, offset, round++, reached);
          if (reached) break;
        end
        expect_true(reached, $sformatf("case %0d offset %0d never reached in %0d tries", kind,
                                       offset, EPOCH_FLUSH_TRIES));
        bank_planned += kind == 2 ? 1 : 2;
      end
    end
    $display("[%0d] %0d rounds, %0d of %0d offsets reached: %0d of %0d bank checks, %0d of %0d register checks, %0d offsets failed",
             now(), flush_rounds, epoch_rounds_reached, EPOCH_FLUSH_CASES * FLUSH_OFFSETS,
             epoch_bank_checks, bank_planned, epoch_reg_checks,
             3 * EPOCH_FLUSH_CASES * FLUSH_OFFSETS, epoch_failed_rounds);
    expect_true(epoch_rounds_reached == EPOCH_FLUSH_CASES * FLUSH_OFFSETS &&
                epoch_bank_checks == bank_planned &&
                epoch_reg_checks == 3 * EPOCH_FLUSH_CASES * FLUSH_OFFSETS, $sformatf(
                "%0d bank checks and %0d register checks made, %0d and %0d planned",
                epoch_bank_checks, epoch_reg_checks, bank_planned,
                3 * EPOCH_FLUSH_CASES * FLUSH_OFFSETS));
  endtask

  // ------------------------------------------------------------------
  // Dispatch
  // ------------------------------------------------------------------

  task run_flush_test(string name, output bit found);
    int start_checks;
    start_checks = checks;
    found = 1;
    stream_parts_reset();
    frb_sketch_reset();
    frb_stash_reset();
    digest_counts_clear();
    dig_stall_limit = 5000;
    dig_stop = 0;
    dig_gap_pct = 0;
    flush_rounds = 0;
    flush_bank_checks = 0;
    flush_drop_checks = 0;
    flush_failed_rounds = 0;
    case (name)
      "top_sketch_flush_start": test_sketch_flush_start();
      "top_sketch_flush_fills": test_sketch_flush_fills();
      "top_sketch_flush_epoch": test_sketch_flush_epoch();
      default: found = 0;
    endcase
    if (found && checks == start_checks) begin
      errors++;
      $error("%s made no checks", name);
    end
  endtask
