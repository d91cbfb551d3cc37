// Sketch flush right after the last digest

  localparam int FLUSH_OFFSETS = 13;
  localparam int FLUSH_ALIGN_TRIES = 4;
  localparam int FLUSH_FILL_DIGESTS = 48;

  bit flush_test_found;
  bit flush_reads_stop;
  longint flush_disable_done;
  longint flush_retire_done;
  int flush_rounds;
  int flush_bank_checks;
  int flush_drop_checks;
  int flush_failed_rounds;
  int flush_stalls;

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
      default: found = 0;
    endcase
    if (found && checks == start_checks) begin
      errors++;
      $error("%s made no checks", name);
    end
  endtask
