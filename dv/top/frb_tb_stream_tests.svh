// Digest and stash stream tests

  // Partition state as written, for the model's ARM rules
  int part_mask_now[NUM_PARTS];
  int part_lane_now[NUM_PARTS];
  int part_add_now[NUM_PARTS];

  // Digest port state
  longint dig_taken;
  longint dig_dropped;
  longint dig_first;
  longint dig_last;
  longint dig_swaps;
  longint last_swap_at = -100;
  longint last_held_at = -100;
  longint model_swaps_seen;
  longint model_starts_seen;
  bit dig_stop;
  int dig_gap_pct;
  int dig_stall_limit = 5000;

  // Stash port state
  longint stash_beats;
  longint stash_first;
  longint stash_last;
  bit stash_pause;
  bit stash_paused;
  bit stash_stop;
  int stash_gap_pct;
  longint ring_low;
  longint ring_high;
  int ring_size_log2;
  int ring_reads;
  int ring_lines;
  int ring_bad;
  int prod_seen;
  bit stream_test_found;

  int flow_heavy[$];
  int flow_light[$];
  real zipf_cdf[];

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------

  // Write a register and compare PSLVERR with the model's verdict
  task reg_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, bit refused,
                 string name);
    bit slverr;
    apb.write(addr, data, slverr);
    expect_true(slverr == refused, $sformatf(
                "%s: PSLVERR %0d, expected %0d", name, slverr, refused));
  endtask

  task stream_part(int part, int mask, int lane = LANE_32, int add = ADD_WRAP);
    set_part(part, mask, lane, add);
    part_mask_now[part] = mask;
    part_lane_now[part] = lane;
    part_add_now[part]  = add;
  endtask

  // Partitions return to their reset values with the block
  function void stream_parts_reset();
    for (int part = 0; part < NUM_PARTS; part++) begin
      part_mask_now[part] = 16'hffff;
      part_lane_now[part] = LANE_32;
      part_add_now[part]  = ADD_WRAP;
    end
  endfunction

  // Reset the block and both stream models
  task stream_reset(int low_cycles);
    stream.dig_tvalid   <= 1'b0;
    stream.stash_tvalid <= 1'b0;
    pulse_reset(low_cycles);
    frb_sketch_reset();
    frb_stash_reset();
    stream_parts_reset();
  endtask

  // Load a slot's configuration through SLOT_INDEX and SLOT_DATA
  task slot_program(int slot, longint base, int k, bit count_sketch, int part);
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] seen;
    int words[$];
    int data[$];
    int expected;
    bit refused;
    bit slverr;
    words = '{0, 1, 2};
    data = '{int'(base[31:0]), int'(base[39:32]), k | (int'(count_sketch) << 4) | (part << 8)};
    for (int row = 0; row < 4; row++) begin
      words.push_back(4 + row);
      data.push_back(int'($urandom));
    end
    for (int word = 16; word < 64; word++) begin
      words.push_back(word);
      data.push_back(int'($urandom));
    end
    foreach (words[i]) begin
      if (i == 0 || words[i] != words[i-1] + 1) begin
        apb.write_ok(SLOT_INDEX_ADDR, 32'(words[i] | (slot << 8)));
      end
      refused = frb_sketch_slot_write(slot, words[i], data[i]) != 0;
      reg_write(SLOT_DATA_ADDR, data[i], refused, $sformatf(
                "SLOT_DATA slot %0d word %02h", slot, words[i]));
    end

    // Read the words back; WORD advances after each access
    apb.write_ok(SLOT_INDEX_ADDR, 32'(slot << 8));
    for (int word = 0; word < 3; word++) begin
      apb.read(SLOT_DATA_ADDR, seen, slverr);
      void'(frb_sketch_slot_read(slot, word, expected));
      expect_true(!slverr && seen == expected, $sformatf(
                  "SLOT_DATA slot %0d word %0d reads %08h, expected %08h", slot, word, seen,
                  expected));
    end
    apb.read_ok(SLOT_INDEX_ADDR, value);
    expect_true(value == (slot << 8 | 3), $sformatf("SLOT_INDEX reads %03h after three reads",
                                                      value));
  endtask

  task slot_arm(int slot, int part);
    bit refused;
    refused = frb_sketch_arm(slot, part_mask_now[part], part_lane_now[part], part_add_now[part])
        != 0;
    reg_write(SLOT_CMD_ADDR, 32'(1 | (slot << 4)), refused, $sformatf("ARM of slot %0d", slot));
  endtask

  task slot_retire(int slot);
    bit refused;
    refused = frb_sketch_retire(slot) != 0;
    reg_write(SLOT_CMD_ADDR, 32'(2 | (slot << 4)), refused, $sformatf("RETIRE of slot %0d", slot));
  endtask

  // Tell the model on the falling edge after the write completes. A digest sees ENABLE
  // as it stood in the cycle of its handshake, so one taken in the completion cycle still
  // sees the old value.
  task sketch_enable(bit on);
    apb.write_ok(SKETCH_CTRL_ADDR, 32'(on));
    @(negedge ctrl.clk);
    frb_sketch_set_enable(int'(on));
  endtask

  task sketch_epoch(int epoch);
    bit refused;
    refused = frb_sketch_set_epoch(epoch) != 0;
    reg_write(SKETCH_EPOCH_ADDR, 32'(epoch), refused, "SKETCH_EPOCH");
  endtask

  // Count the model's swaps and starts since the last call; the model restarts at reset
  function bit note_swaps();
    longint swaps;
    longint starts;
    bit any;
    swaps  = frb_sketch_swaps();
    starts = frb_sketch_starts();
    if (swaps < model_swaps_seen || starts < model_starts_seen) begin
      model_swaps_seen  = 0;
      model_starts_seen = 0;
    end
    any = swaps != model_swaps_seen || starts != model_starts_seen;
    dig_swaps += swaps - model_swaps_seen;
    model_swaps_seen  = swaps;
    model_starts_seen = starts;
    return any;
  endfunction

  // Compare SLOT_STATUS with the model, taking READY and IDLE as they appear
  task slots_sync();
    logic [APB_DATA_W-1:0] status;
    int seen;
    int model_state;
    int counters;
    int saturated;
    int mismatches;
    apb.read_ok(SLOT_STATUS_ADDR, status);

    // READY first: it runs the swap of a held digest, which moves the other slot too
    for (int slot = 0; slot < 2; slot++) begin
      seen = int'(status[4*slot+:3]);
      if (frb_sketch_state(slot) == MODEL_SLOT_CLEARING && (seen == MODEL_SLOT_READY ||
          (seen == MODEL_SLOT_ACTIVE && frb_sketch_held()))) begin
        void'(frb_sketch_slot_ready(slot));
        $display("[%0d] slot %0d READY", now(), slot);

        // Seen READY, the read may come from before the swap's step
        if (note_swaps()) begin
          $display("[%0d] held digest applied to slot %0d", now(), slot);
          if (seen == MODEL_SLOT_READY) last_swap_at = now();
        end
      end
    end
    for (int slot = 0; slot < 2; slot++) begin
      seen = int'(status[4*slot+:3]);
      model_state = frb_sketch_state(slot);
      if (model_state == MODEL_SLOT_RETIRING && seen == MODEL_SLOT_IDLE) begin
        void'(frb_sketch_slot_idle(slot));
        $display("[%0d] slot %0d IDLE, checking its bank", now(), slot);
        mismatches = frb_sketch_check_bank(slot, counters, saturated);
        expect_true(mismatches == 0 && counters > 0, $sformatf(
                    "slot %0d: %0d of %0d counters differ from the model", slot, mismatches,
                    counters));
        $display("[%0d] slot %0d bank: %0d counters checked, %0d saturated", now(), slot,
                 counters, saturated);
      end else if (now() - last_swap_at > 8) begin
        expect_true(seen == model_state, $sformatf(
                    "slot %0d in state %0d, model has %0d", slot, seen, model_state));
      end
    end

    // A swap between the register read and now leaves the read one step behind
    if (now() - last_swap_at > 8) begin
      expect_true(status[8] == frb_sketch_next(), $sformatf(
                  "SLOT_STATUS.NEXT %0d, model has %0d", status[8], frb_sketch_next()));
    end
    if (now() - last_swap_at > 8 && now() - last_held_at > 8) begin
      expect_true(status[9] == frb_sketch_held(), $sformatf(
                  "SLOT_STATUS.SWAP_WAIT %0d, model holds %0d", status[9], frb_sketch_held()));
    end
  endtask

  // Wait for an interrupt cause, clear it and bring the slots up to date
  task wait_irq(int bit_index, int limit, string what, output bit seen);
    logic [APB_DATA_W-1:0] status;
    longint start;
    start = now();
    seen  = 0;
    while (now() - start < limit) begin
      apb.read_ok(REG_IRQ_STATUS, status);
      if (status[bit_index]) begin
        apb.write_ok(REG_IRQ_STATUS, 32'h1 << bit_index);
        seen = 1;
        break;
      end
      cycles(16);
    end
    expect_true(seen, $sformatf("%s not seen in %0d cycles", what, limit));
  endtask

  task wait_slot(int slot, int state, int limit = 60000);
    bit seen;
    longint start;
    int bit_index;
    bit_index = state == MODEL_SLOT_READY ? SLOT_READY_BIT : SLOT_IDLE_BIT;
    start = now();
    while (frb_sketch_state(slot) != state && now() - start < limit) begin
      wait_irq(bit_index, limit, $sformatf("IRQ_STATUS bit %0d for slot %0d", bit_index, slot),
               seen);
      if (!seen) break;
      slots_sync();
    end
    expect_true(frb_sketch_state(slot) == state, $sformatf(
                "slot %0d did not reach state %0d", slot, state));
  endtask

  task expect_irq_bit(int bit_index, string name);
    logic [APB_DATA_W-1:0] status;
    apb.read_ok(REG_IRQ_STATUS, status);
    expect_true(status[bit_index], $sformatf("IRQ_STATUS.%s not set", name));
    apb.write_ok(REG_IRQ_STATUS, 32'h1 << bit_index);
  endtask

  // ------------------------------------------------------------------
  // Digest port
  // ------------------------------------------------------------------

  function logic [DIG_W-1:0] digest(int flow, int bytes, int epoch);
    return {16'(epoch), 16'(bytes), 32'(flow)};
  endfunction

  function void digest_taken(logic [DIG_W-1:0] data);
    int fate;
    fate = frb_sketch_digest(longint'(data));
    if (dig_first < 0) dig_first = now();
    dig_last = now();
    dig_taken++;
    if (fate == MODEL_DIGEST_DROPPED) dig_dropped++;
    if (note_swaps()) last_swap_at = now();
    if (fate == MODEL_DIGEST_HELD) last_held_at = now();
    if (fate == MODEL_DIGEST_OVERTAKE) begin
      errors++;
      $error("%s: digest %016h taken while a digest was held for slot NEXT in state %0d",
             test_name, data, frb_sketch_state(frb_sketch_next()));
    end
  endfunction

  function void digest_counts_clear();
    dig_taken = 0;
    dig_dropped = 0;
    dig_swaps = 0;
    dig_first = -1;
    dig_last = -1;
  endfunction

  // Drive digests in order; TVALID stays up from each digest to its handshake
  task send_digests(logic [DIG_W-1:0] list[$]);
    int index;
    int stalled;
    index   = 0;
    stalled = 0;
    while (index < list.size() && !dig_stop) begin
      stream.dig_tdata  <= list[index];
      stream.dig_tvalid <= 1'b1;
      @(posedge ctrl.clk);
      if (stream.dig_tready) begin
        digest_taken(list[index]);
        index++;
        stalled = 0;
        if (dig_gap_pct > 0 && $urandom_range(99) < dig_gap_pct) begin
          stream.dig_tvalid <= 1'b0;
          cycles($urandom_range(4, 1));
        end
      end else if (++stalled > dig_stall_limit) begin
        expect_true(0, $sformatf("digest %0d of %0d not taken in %0d cycles", index, list.size(),
                                 dig_stall_limit));
        break;
      end
    end
    stream.dig_tvalid <= 1'b0;
  endtask

  // Split the flows into heavy ones and light ones that share their lines
  function void make_flows(int heavy, int light);
    flow_heavy.delete();
    flow_light.delete();
    for (int i = 0; i < heavy; i++) flow_heavy.push_back(int'($urandom));
    for (int i = 0; i < light; i++) flow_light.push_back(int'($urandom));
  endfunction

  function void epoch_digests(int epoch, int count, ref logic [DIG_W-1:0] list[$]);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(3) == 0) begin
        list.push_back(digest(flow_heavy[$urandom_range(flow_heavy.size() - 1)],
                              $urandom_range(65535, 30000), epoch));
      end else begin
        list.push_back(digest(flow_light[$urandom_range(flow_light.size() - 1)],
                              $urandom_range(9), epoch));
      end
    end
  endfunction

  function longint bank_base(int slot, int epoch);
    return 40'h40_0000_0000 + longint'(slot) * 40'h10_0000 + longint'(epoch % 8) * 40'h2_0000;
  endfunction

  // Compare the drop counters and their interrupt with the model
  task digest_drop_check();
    expect_reg(DIGEST_DROP_ADDR, 32'(frb_sketch_digest_drops()), "CNT_DIGEST_DROP");
  endtask

  // ------------------------------------------------------------------
  // Sketch setup and flush
  // ------------------------------------------------------------------

  // Run epochs through both slots and check every counter after each retire
  task sketch_flush(frb_tb_epoch_t epochs[$], int digests_per_epoch);
    logic [DIG_W-1:0] list[$];
    int part[2] = '{1, 2};
    int first_epoch;
    int slot;
    logic [APB_DATA_W-1:0] status;
    frb_tb_epoch_t setting;
    stream_part(0, 16'h00ff);
    first_epoch = $urandom_range(65000);
    make_flows(24, 200);

    // Count-sketch on an unsigned saturating partition is refused
    stream_part(part[0], 16'h0f00, LANE_16, ADD_USAT);
    slot_program(0, bank_base(0, 0), 6, 1, part[0]);
    slot_arm(0, part[0]);
    slots_sync();

    // Arm the first two slots and start
    for (int i = 0; i < 2 && i < epochs.size(); i++) begin
      setting = epochs[i];
      stream_part(part[i], i == 0 ? 16'h0f00 : 16'hf000, setting.lane, setting.add);
      slot_program(i, bank_base(i, first_epoch + i), setting.k, setting.count_sketch, part[i]);
      slot_arm(i, part[i]);
    end
    wait_slot(0, MODEL_SLOT_READY);
    sketch_epoch(first_epoch);
    sketch_enable(1);

    for (int i = 0; i < epochs.size(); i++) begin
      slot = i % 2;
      list.delete();
      epoch_digests(16'(first_epoch + i), digests_per_epoch, list);
      $display("[%0d] epoch %0d on slot %0d: K %0d, %s, lane mode %0d, add mode %0d", now(),
               16'(first_epoch + i), slot, epochs[i].k,
               epochs[i].count_sketch ? "count-sketch" : "count-min", epochs[i].lane,
               epochs[i].add);
      fork
        send_digests(list);

        // Check the retired bank, then arm its slot for the epoch after next
        if (i > 0) begin
          wait_slot(1 - slot, MODEL_SLOT_IDLE);
          if (i + 1 < epochs.size()) begin
            setting = epochs[i+1];
            stream_part(part[1-slot], slot ? 16'h0f00 : 16'hf000, setting.lane, setting.add);
            slot_program(1 - slot, bank_base(1 - slot, first_epoch + i + 1), setting.k,
                         setting.count_sketch, part[1-slot]);
            slot_arm(1 - slot, part[1-slot]);
          end
        end
      join
    end

    // Flush the last epoch
    sketch_enable(0);
    slot_retire((epochs.size() - 1) % 2);
    wait_slot((epochs.size() - 1) % 2, MODEL_SLOT_IDLE);
    slots_sync();
    digest_drop_check();
    expect_reg(UPDATE_DROP_ADDR, 0, "CNT_UPDATE_DROP");
    apb.read_ok(REG_IRQ_STATUS, status);
    expect_true(!status[DIGEST_DROP_BIT] && !status[UPDATE_DROP_BIT], $sformatf(
                "IRQ_STATUS %03h shows a drop in an epoch without drops", status));
    expect_true(dig_swaps == epochs.size() - 1, $sformatf(
                "%0d bank swaps for %0d epochs", dig_swaps, epochs.size()));
  endtask

  function frb_tb_epoch_t epoch_config(int lane, int add, int k, bit count_sketch);
    frb_tb_epoch_t setting;
    setting.lane = 2'(lane);
    setting.add = 2'(add);
    setting.k = 4'(k);
    setting.count_sketch = count_sketch;
    return setting;
  endfunction

  task test_sketch_flush(int variant);
    frb_tb_epoch_t epochs[$];
    case (variant)
      1: begin
        epochs.push_back(epoch_config(LANE_32, ADD_WRAP, 6, 0));
        epochs.push_back(epoch_config(LANE_16, ADD_SSAT, 7, 1));
        epochs.push_back(epoch_config(LANE_8, ADD_USAT, 8, 0));
        epochs.push_back(epoch_config(LANE_8, ADD_WRAP, 9, 1));
        epochs.push_back(epoch_config(LANE_32, ADD_SSAT, 10, 0));
      end
      2: begin
        epochs.push_back(epoch_config(LANE_8, ADD_SSAT, 11, 1));
        epochs.push_back(epoch_config(LANE_16, ADD_USAT, 12, 0));
        epochs.push_back(epoch_config(LANE_16, ADD_WRAP, 6, 1));
        epochs.push_back(epoch_config(LANE_32, ADD_USAT, 7, 0));
        epochs.push_back(epoch_config(LANE_8, ADD_WRAP, 8, 0));
      end
      default: begin
        epochs.push_back(epoch_config(LANE_32, ADD_WRAP, 9, 1));
        epochs.push_back(epoch_config(LANE_8, ADD_USAT, 10, 0));
        epochs.push_back(epoch_config(LANE_32, ADD_SSAT, 11, 1));
        epochs.push_back(epoch_config(LANE_16, ADD_SSAT, 12, 0));
        epochs.push_back(epoch_config(LANE_16, ADD_WRAP, 6, 0));
        epochs.push_back(epoch_config(LANE_8, ADD_SSAT, 7, 0));
      end
    endcase
    sketch_flush(epochs, knob("digests", 1200));
  endtask

  // ------------------------------------------------------------------
  // Sketch corner cases
  // ------------------------------------------------------------------

  // Watch that the digest port stays held while the test says so
  task expect_held(int count, string what);
    int taken;
    taken = 0;
    repeat (count) begin
      @(posedge ctrl.clk);
      if (stream.dig_tvalid && stream.dig_tready) taken++;
    end
    expect_true(taken == 0, $sformatf("digest port took %0d digests %s", taken, what));
  endtask

  task expect_swap_wait(bit on, string what);
    logic [APB_DATA_W-1:0] status;
    apb.read_ok(SLOT_STATUS_ADDR, status);
    expect_true(status[9] == on, $sformatf("SLOT_STATUS.SWAP_WAIT %0d %s", status[9], what));
  endtask

  // Poll SLOT_STATUS while a digest is held for slot NEXT: SWAP_WAIT reads 1 until the
  // slot is READY, and the port takes no digest behind the held one meanwhile
  task watch_swap_wait(int limit, string what);
    logic [APB_DATA_W-1:0] status;
    longint held_taken;
    longint taken_before;
    longint start;
    int slot;
    int state;
    int reads;
    held_taken = dig_taken;
    slot = frb_sketch_next();
    start = now();
    reads = 0;
    status = '0;
    while (now() - start < limit) begin
      taken_before = dig_taken;
      apb.read_ok(SLOT_STATUS_ADDR, status);
      state = int'(status[4*slot+:3]);
      reads++;
      if (state == MODEL_SLOT_IDLE || state == MODEL_SLOT_CLEARING) begin
        expect_true(status[9], $sformatf(
                    "SLOT_STATUS.SWAP_WAIT clear with slot %0d in state %0d %s", slot, state,
                    what));
      end
      if (!status[9]) break;
      expect_true(taken_before == held_taken, $sformatf(
                  "%0d digests taken behind the held one while SWAP_WAIT read 1 %s",
                  taken_before - held_taken, what));
    end
    expect_true(!status[9], $sformatf("SLOT_STATUS.SWAP_WAIT still 1 after %0d cycles %s",
                                      limit, what));
    $display("[%0d] SWAP_WAIT read 1 in %0d of %0d reads %s", now(), reads - 1, reads, what);
  endtask

  task test_sketch_epochs();
    logic [DIG_W-1:0] list[$];
    int epoch;
    longint drops_before;
    longint taken_before;
    longint wait_start;
    stream_part(1, 16'h000f, LANE_16, ADD_SSAT);
    stream_part(2, 16'h00f0, LANE_32, ADD_WRAP);
    make_flows(8, 40);
    epoch = 100;
    dig_stall_limit = 40000;

    // Digests while disabled are taken and dropped
    epoch_digests(epoch, 20, list);
    send_digests(list);
    expect_true(dig_dropped == 20, $sformatf("%0d of 20 digests dropped while disabled",
                                             dig_dropped));
    digest_drop_check();
    expect_irq_bit(DIGEST_DROP_BIT, "DIGEST_DROP");

    // Current digests with random gaps
    slot_program(0, bank_base(0, 0), 8, 1, 1);
    slot_arm(0, 1);
    wait_slot(0, MODEL_SLOT_READY);
    sketch_epoch(epoch);
    sketch_enable(1);

    // Refused while enabled or while the slot is busy
    sketch_epoch(epoch + 50);
    expect_reg(SKETCH_EPOCH_ADDR, 32'(epoch), "SKETCH_EPOCH after a refused write");
    apb.write_ok(SLOT_INDEX_ADDR, 32'h004);
    reg_write(SLOT_DATA_ADDR, 32'h1234, frb_sketch_slot_write(0, 4, 32'h1234) != 0,
              "SLOT_DATA write to a READY slot");
    expect_reg(SLOT_INDEX_ADDR, 32'h005, "SLOT_INDEX after a refused SLOT_DATA write");
    dig_gap_pct = 40;
    list.delete();
    epoch_digests(epoch, 300, list);

    // Older digests, the oldest just past the serial-arithmetic edge
    for (int i = 0; i < 40; i += 4) begin
      list.insert(i * 5, digest(flow_light[0], 7, epoch - 1));
      list.insert(i * 5 + 1, digest(flow_light[1], 7, 16'(epoch - 32768)));
    end
    send_digests(list);
    digest_drop_check();
    slots_sync();

    // A newer digest is taken and held with slot NEXT not armed; the port holds the rest
    list.delete();
    list.push_back(digest(flow_heavy[0], 500, epoch + 1));
    epoch_digests(epoch + 1, 200, list);
    taken_before = dig_taken;
    fork
      send_digests(list);
      begin
        cycles(20);
        expect_true(dig_taken == taken_before + 1 && frb_sketch_held(), $sformatf(
                    "%0d digests taken in 20 cycles, expected the one that starts the swap",
                    dig_taken - taken_before));
        expect_held(300, "behind a digest held with slot NEXT not armed");
        expect_swap_wait(1, "with slot NEXT not armed");
        slots_sync();

        // Arming slot 1 releases the swap once it is READY
        slot_program(1, bank_base(1, 0), 12, 0, 2);
        slot_arm(1, 2);
        watch_swap_wait(60000, "while slot 1 clears");
        wait_slot(0, MODEL_SLOT_IDLE);
      end
    join
    expect_true(frb_sketch_epoch() == epoch + 1, "the model did not swap");
    expect_reg(SKETCH_EPOCH_ADDR, 32'(epoch + 1), "SKETCH_EPOCH after the swap");

    // Swap while the retired bank's slot is being cleared again, with late digests behind
    slot_program(0, bank_base(0, 1), 12, 0, 1);
    slot_arm(0, 1);
    list.delete();
    epoch_digests(epoch + 2, 5, list);
    list.push_back(digest(flow_light[2], 3, epoch + 1));
    list.push_back(digest(flow_light[3], 3, epoch));
    epoch_digests(epoch + 2, 400, list);
    dig_gap_pct = 0;
    taken_before = dig_taken;
    fork
      send_digests(list);
      begin
        wait_start = now();
        while (dig_taken == taken_before && now() - wait_start < 2000) @(posedge ctrl.clk);
        if (frb_sketch_held()) watch_swap_wait(60000, "while slot 0 clears again");
        wait_slot(1, MODEL_SLOT_IDLE);
      end
    join
    expect_reg(SKETCH_EPOCH_ADDR, 32'(epoch + 2), "SKETCH_EPOCH after the second swap");

    // A held digest is dropped when the engine is disabled; the one behind it is then
    // taken and dropped too
    list.delete();
    list.push_back(digest(flow_light[4], 9, epoch + 3));
    list.push_back(digest(flow_light[5], 9, epoch + 3));
    drops_before = frb_sketch_digest_drops();
    taken_before = dig_taken;
    fork
      send_digests(list);
      begin
        cycles(20);
        expect_true(dig_taken == taken_before + 1 && frb_sketch_held(), $sformatf(
                    "%0d digests taken in 20 cycles with slot 1 IDLE, expected one",
                    dig_taken - taken_before));
        expect_held(180, "behind a digest held with slot 1 IDLE");
        expect_swap_wait(1, "with slot 1 IDLE");
        slots_sync();
        apb.write_ok(REG_IRQ_STATUS, 32'h1 << DIGEST_DROP_BIT);
        sketch_enable(0);
      end
    join
    expect_true(frb_sketch_digest_drops() == drops_before + 2 && !frb_sketch_held() &&
                    frb_sketch_state(0) == MODEL_SLOT_ACTIVE,
                "the held digest was not dropped on disable");
    expect_true(dig_taken == taken_before + 2, $sformatf(
                "%0d of 2 digests taken after the disable", dig_taken - taken_before));
    digest_drop_check();
    expect_irq_bit(DIGEST_DROP_BIT, "DIGEST_DROP");
    expect_swap_wait(0, "after the disable");
    expect_reg(SKETCH_EPOCH_ADDR, 32'(epoch + 2), "SKETCH_EPOCH after the dropped swap");

    // Flush slot 0
    slot_retire(0);
    wait_slot(0, MODEL_SLOT_IDLE);
    slots_sync();
    digest_drop_check();
    $display("[%0d] %0d digests taken, %0d dropped, %0d swaps", now(), dig_taken, dig_dropped,
             dig_swaps);
  endtask

  // Reset in mid-stream, then digests from the first cycle after reset
  task digest_after_reset(int low_cycles, logic [DIG_W-1:0] data, output longint taken_at,
                          output longint last_zero, output longint done_at);
    longint reset_end;
    stream_reset(low_cycles);
    @(posedge ctrl.clk);
    reset_end = now();
    stream.dig_tdata  <= data;
    stream.dig_tvalid <= 1'b1;
    taken_at = -1;
    fork
      begin
        while (taken_at < 0 && now() - reset_end < 3000) begin
          @(posedge ctrl.clk);
          if (stream.dig_tready) begin
            taken_at = now();
            digest_taken(data);
          end
        end
        stream.dig_tvalid <= 1'b0;
      end
      wait_init_done(reset_end, done_at, last_zero);
    join
    $display("[%0d] after reset: INIT_DONE read 0 at +%0d and 1 at +%0d, digest taken at +%0d",
             now(), last_zero - reset_end, done_at - reset_end, taken_at - reset_end);
    expect_true(taken_at > last_zero, "a digest was taken while STATUS.INIT_DONE read zero");
  endtask

  task test_sketch_reset();
    logic [DIG_W-1:0] list[$];
    longint taken_at;
    longint last_zero;
    longint done_at;
    stream_part(1, 16'h000f, LANE_32, ADD_WRAP);
    make_flows(6, 60);

    // Stream into an active bank and reset in the middle
    slot_program(0, bank_base(0, 0), 10, 0, 1);
    slot_arm(0, 1);
    wait_slot(0, MODEL_SLOT_READY);
    sketch_epoch(7);
    sketch_enable(1);
    epoch_digests(7, 100000, list);
    fork
      begin
        fork
          send_digests(list);
        join_none
        cycles(1500 + $urandom_range(1500));
        $display("[%0d] asserting reset after %0d digests", now(), dig_taken);
        disable fork;
      end
    join

    // The engine is off after reset, so the held digest is taken and dropped at once
    digest_after_reset(3, digest(flow_light[0], 1, 7), taken_at, last_zero, done_at);
    expect_true(taken_at >= 0 && taken_at <= done_at + 16, $sformatf(
                "digest presented from reset taken at %0d, INIT_DONE read at %0d", taken_at,
                done_at));
    expect_reg(DIGEST_DROP_ADDR, 1, "CNT_DIGEST_DROP after reset");
    expect_reg(SLOT_STATUS_ADDR, 0, "SLOT_STATUS after reset");
    expect_reg(SKETCH_EPOCH_ADDR, 0, "SKETCH_EPOCH after reset");
    expect_reg(SKETCH_CTRL_ADDR, 0, "SKETCH_CTRL after reset");
    stream_part(1, 16'h000f, LANE_32, ADD_WRAP);

    // Arm during the walk: the first digest is held until the bank is READY, then the epoch runs
    stream_reset(2);
    @(posedge ctrl.clk);
    stream_part(1, 16'h000f, LANE_32, ADD_WRAP);
    slot_program(0, bank_base(0, 1), 9, 0, 1);
    slot_arm(0, 1);
    sketch_epoch(9);
    sketch_enable(1);
    list.delete();
    epoch_digests(9, 600, list);
    send_digests(list);
    slots_sync();
    sketch_enable(0);
    slot_retire(0);
    wait_slot(0, MODEL_SLOT_IDLE);
    digest_drop_check();
  endtask

  // Sparse epochs on one bank range, with its lines evicted in the middle
  task test_sketch_zero();
    logic [DIG_W-1:0] list[$];
    longint base;
    longint la;
    base = bank_base(0, 3);
    stream_part(3, 16'h0001, LANE_32, ADD_WRAP);
    stream_part(4, 16'h0001);
    // Slot NEXT alternates, so the second epoch reuses the range through slot 1
    for (int round = 0; round < 2; round++) begin
      make_flows(1, 2);
      slot_program(round, base, 10, round, 3);
      slot_arm(round, 3);
      wait_slot(round, MODEL_SLOT_READY);
      sketch_epoch(20 + round);
      sketch_enable(1);
      list.delete();
      epoch_digests(20 + round, 40, list);
      send_digests(list);

      // Evict every bank line through the shared way, then update again
      for (int line = 0; line < frb_sketch_bank_bytes(round) / LINE_BYTES; line++) begin
        la = base / LINE_BYTES + line;
        port[line % 2].send(line_write(fresh_la(slice_of(LA_W'(la)), int'(la[10:2])), 4, 1,
                                       line % 16));
      end
      wait_idle();
      wait_memory_idle();
      list.delete();
      epoch_digests(20 + round, 40, list);
      send_digests(list);
      sketch_enable(0);
      slot_retire(round);
      wait_slot(round, MODEL_SLOT_IDLE);
    end
    digest_drop_check();
    final_check(0);
  endtask

  // Updates to a bank whose partition mask is emptied after its lines left the cache
  task test_sketch_drop();
    logic [DIG_W-1:0] list[$];
    longint base;
    longint la;
    longint drops;
    int counters;
    int saturated;
    int mismatches;
    bit idle;
    base = bank_base(1, 5);
    stream_part(5, 16'h0001, LANE_32, ADD_WRAP);
    stream_part(6, 16'h0001);
    make_flows(4, 20);
    slot_program(0, base, 6, 0, 5);
    slot_arm(0, 5);
    wait_slot(0, MODEL_SLOT_READY);
    sketch_epoch(300);
    sketch_enable(1);
    epoch_digests(300, 50, list);
    send_digests(list);
    for (int line = 0; line < frb_sketch_bank_bytes(0) / LINE_BYTES; line++) begin
      la = base / LINE_BYTES + line;
      port[line % 2].send(line_write(fresh_la(slice_of(LA_W'(la)), int'(la[10:2])), 6, 1,
                                     line % 16));
    end
    wait_idle();
    wait_memory_idle();

    // Every update of these digests misses and its fill fails. The mask of an
    // armed slot's partition cannot be emptied, so a failed fill is the way left.
    for (int line = 0; line < frb_sketch_bank_bytes(0) / LINE_BYTES; line++) begin
      mem.set_rd_err(base / LINE_BYTES + line, 1);
    end
    frb_sketch_hold_updates(1);
    list.delete();
    epoch_digests(300, 10, list);
    send_digests(list);
    frb_sketch_hold_updates(0);
    cycles(600);
    mem.clear_errors();
    drops = frb_sketch_update_drops();
    expect_true(drops == 40, $sformatf("model counts %0d update drops", drops));
    expect_reg(UPDATE_DROP_ADDR, 32'(drops), "CNT_UPDATE_DROP");
    expect_irq_bit(UPDATE_DROP_BIT, "UPDATE_DROP");
    expect_irq_bit(IRQ_FILL_ERR, "FILL_ERR");

    // Dropped updates reach no counter, so memory holds the sums of the first digests
    sketch_enable(0);
    slot_retire(0);
    wait_irq(SLOT_IDLE_BIT, 60000, "IRQ_STATUS.SLOT_IDLE", idle);
    void'(frb_sketch_slot_idle(0));
    expect_reg(SLOT_STATUS_ADDR, 32'h100, "SLOT_STATUS after the retire");
    mismatches = frb_sketch_check_bank(0, counters, saturated);
    expect_true(mismatches == 0 && counters > 0, $sformatf(
                "slot 0: %0d of %0d counters differ from the model", mismatches, counters));
    $display("[%0d] slot 0 bank: %0d counters checked after the drops", now(), counters);
    digest_drop_check();
    final_check(0);
  endtask

  // ------------------------------------------------------------------
  // Stash port
  // ------------------------------------------------------------------

  // Report every memory read that falls in the ring
  task ring_read_watch();
    longint addr;
    forever begin
      @(posedge ctrl.clk);
      if (mem.vif.arvalid && mem.vif.arready) begin
        addr = longint'(mem.vif.araddr);
        if (addr >= ring_low && addr < ring_high) begin
          ring_reads++;
          errors++;
          $error("%s: memory read of ring line %010h", test_name, addr);
        end
      end
    end
  endtask

  // Enable the ring and wait for its zeroing, with the port held meanwhile
  task ring_enable(int part, longint base, int size_log2, bit during_walk = 0);
    logic [APB_DATA_W-1:0] status;
    longint start;
    int early;
    bit ready;
    bit tready_before;
    ring_low = base;
    ring_high = base + (longint'(128) << size_log2);
    ring_size_log2 = size_log2;
    prod_seen = 0;
    apb.write_ok(STASH_BASE_LO_ADDR, base[31:0]);
    apb.write_ok(STASH_BASE_HI_ADDR, 32'(base[39:32]));
    apb.write_ok(STASH_SIZE_ADDR, 32'(size_log2));
    apb.write_ok(STASH_CTRL_ADDR, 32'(1 | part << 4));
    frb_stash_enable(base, size_log2);
    start = now();
    early = 0;
    ready = 0;
    // Only a large ring is sure to take longer to zero than one register read
    apb.read_ok(REG_STATUS, status);
    if (!during_walk && size_log2 >= 8) begin
      expect_true(!status[STATUS_STASH_READY_BIT], "STATUS.STASH_READY set before the zeroing");
    end
    while (now() - start < 40000) begin
      tready_before = stream.stash_tready;
      apb.read_ok(REG_STATUS, status);
      if (status[STATUS_STASH_READY_BIT]) begin
        ready = 1;
        break;
      end
      if (tready_before) early++;
    end
    expect_true(ready, "STATUS.STASH_READY not set after the ring was enabled");
    expect_true(early == 0, "stash_tready high while the ring was being zeroed");
    $display("[%0d] ring of %0d records at %010h ready after %0d cycles", now(), 1 << size_log2,
             base, now() - start);
    if (!during_walk) begin
      expect_reg(STASH_PROD_ADDR, 0, "STASH_PROD after enable");
      expect_reg(STASH_CONS_ADDR, 0, "STASH_CONS after enable");
    end
  endtask

  function void stash_counts_clear();
    stash_beats = 0;
    stash_first = -1;
    stash_last  = -1;
  endfunction

  // Drive packets of the given lengths; pauses only between packets
  task send_packets(int lengths[$]);
    logic [DATA_W-1:0] data;
    int stalled;
    foreach (lengths[p]) begin
      if (stash_stop) break;
      while (stash_pause) begin
        stash_paused = 1;
        stream.stash_tvalid <= 1'b0;
        @(posedge ctrl.clk);
      end
      stash_paused = 0;
      for (int beat = 0; beat < lengths[p]; beat++) begin
        data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        stream.stash_tdata  <= data;
        stream.stash_tlast  <= beat == lengths[p] - 1;
        stream.stash_tvalid <= 1'b1;
        stalled = 0;
        forever begin
          @(posedge ctrl.clk);
          if (stream.stash_tready) break;
          if (++stalled > 5000) break;
        end
        if (stalled > 5000) begin
          expect_true(0, $sformatf("stash beat not taken in 5000 cycles (packet %0d)", p));
          stream.stash_tvalid <= 1'b0;
          stash_stop = 1;
          return;
        end
        void'(frb_stash_beat(data, int'(beat == lengths[p] - 1)));
        if (stash_first < 0) stash_first = now();
        stash_last = now();
        stash_beats++;
        if (stash_gap_pct > 0 && $urandom_range(99) < stash_gap_pct) begin
          stream.stash_tvalid <= 1'b0;
          cycles($urandom_range(3, 1));
        end
      end
    end
    stream.stash_tvalid <= 1'b0;
    stream.stash_tlast  <= 1'b0;
  endtask

  // Read one record through AXI and compare it with the model
  task record_check(int record);
    frb_tb_txn txn;
    logic [DATA_W-1:0] expected;
    longint addr;
    addr = ring_low + 128 * (record % (1 << ring_size_log2));
    txn = burst(0, addr, 3, 5, BURST_INCR, 0, 32 + record % 16);
    txn.unchecked = 1;
    do_txn(record % 2, txn);
    for (int beat = 0; beat < 4; beat++) begin
      void'(frb_stash_record_beat(record, beat, expected));
      expect_true(txn.rresp[beat] == RESP_OKAY && txn.rdata[beat] == expected, $sformatf(
                  "record %0d beat %0d reads %064h, expected %064h", record, beat,
                  txn.rdata[beat], expected));
    end
  endtask

  // Read each record as soon as STASH_PROD shows it
  task prod_follow(int count);
    logic [APB_DATA_W-1:0] prod;
    longint start;
    start = now();
    while (prod_seen < count && now() - start < 60000) begin
      apb.read_ok(STASH_PROD_ADDR, prod);
      expect_true(frb_stash_prod_check(int'(prod[15:0])) == 0, $sformatf(
                  "STASH_PROD %0d with %0d records issued after %0d", prod[15:0],
                  frb_stash_issued(), prod_seen));
      while (prod_seen < int'(prod[15:0])) begin
        record_check(prod_seen);
        prod_seen++;
      end
    end
    expect_true(prod_seen >= count, $sformatf("STASH_PROD stayed at %0d, expected %0d", prod_seen,
                                              count));
  endtask

  task cons_write(int value, string what);
    logic [APB_DATA_W-1:0] prod;
    bit refused;
    apb.read_ok(STASH_PROD_ADDR, prod);
    refused = frb_stash_cons_write(value, int'(prod[15:0])) != 0;
    reg_write(STASH_CONS_ADDR, 32'(value), refused, what);
    expect_reg(STASH_CONS_ADDR, 32'(frb_stash_cons()), "STASH_CONS");
  endtask

  task stash_counter_check();
    expect_reg(STASH_DROP_ADDR, 32'(frb_stash_drops()), "STASH_DROP");
    expect_reg(STASH_MALFORMED_ADDR, 32'(frb_stash_malformed()), "STASH_MALFORMED");
  endtask

  task test_stash_ring();
    int lengths[$];
    longint beats_before;
    fork
      ring_read_watch();
    join_none
    stream_part(2, 16'h0f00);
    ring_enable(2, 40'h50_0000_0000 + 128 * 64 * $urandom_range(1000), 4);

    // Whole, short and long packets, each read once STASH_PROD shows it
    lengths = '{4, 1, 4, 2, 3, 5, 4, 9, 4, 6, 4, 4};
    stash_gap_pct = 30;
    fork
      send_packets(lengths);
      prod_follow(lengths.size());
    join
    stash_counter_check();
    expect_irq_bit(STASH_MALFORMED_BIT, "STASH_MALFORMED");

    // Fill the ring: four more fit, six are dropped
    lengths = '{4, 4, 4, 4, 4, 4, 4, 4, 4, 4};
    stash_gap_pct = 0;
    send_packets(lengths);
    prod_follow(16);
    stash_counter_check();
    expect_true(frb_stash_drops() == 6, "the model did not drop six records");
    expect_irq_bit(STASH_DROP_BIT, "STASH_DROP");

    // Free eight entries and refill
    cons_write(8, "STASH_CONS of 8");
    send_packets(lengths);
    prod_follow(24);
    stash_counter_check();
    cons_write(24, "STASH_CONS of 24");

    // A record started before the disable completes; later ones are dropped
    lengths = '{4};
    stash_gap_pct = 100;
    beats_before = stash_beats;
    fork
      send_packets(lengths);
      begin
        while (stash_beats == beats_before) @(posedge ctrl.clk);
        apb.write_ok(STASH_CTRL_ADDR, 32'h20);
        frb_stash_disable();
      end
    join
    lengths = '{4, 4};
    send_packets(lengths);
    prod_follow(25);
    stash_counter_check();
    expect_true(frb_stash_drops() == 10, "the model did not drop ten records");
    expect_true(ring_reads == 0, "ring lines were read from memory");
  endtask

  // Consumer pointers outside the range from STASH_CONS to STASH_PROD are refused
  task test_stash_cons();
    int lengths[$];
    fork
      ring_read_watch();
    join_none
    stream_part(3, 16'h00f0);
    ring_enable(3, 40'h58_0000_0000, 2);
    lengths = '{4, 4, 4, 4};
    send_packets(lengths);
    prod_follow(4);
    cons_write(16'hffff, "stale STASH_CONS of 0xffff");
    cons_write(5, "future STASH_CONS of 5");
    cons_write(2, "STASH_CONS of 2");
    cons_write(1, "stale STASH_CONS of 1");
    cons_write(16'h8002, "future STASH_CONS of 0x8002");
    cons_write(7, "future STASH_CONS of 7");

    // Two records fit, two are dropped, and no unread record is overwritten
    send_packets(lengths);
    prod_follow(6);
    stash_counter_check();
    for (int record = 2; record < 6; record++) record_check(record);
    cons_write(6, "STASH_CONS of 6");
    cons_write(6, "STASH_CONS of 6 again");
    send_packets(lengths);
    prod_follow(10);
    for (int record = 6; record < 10; record++) record_check(record);
    stash_counter_check();
    expect_true(ring_reads == 0, "ring lines were read from memory");
  endtask

  // Consume records as they arrive, pausing the stream for each pointer write
  task ring_consumer();
    logic [APB_DATA_W-1:0] prod;
    while (!stash_stop) begin
      cycles($urandom_range(60, 10));
      stash_pause = 1;
      while (!stash_paused && !stash_stop) @(posedge ctrl.clk);
      apb.read_ok(STASH_PROD_ADDR, prod);
      expect_true(frb_stash_prod_check(int'(prod[15:0])) == 0, "STASH_PROD out of order");
      prod_seen = int'(prod[15:0]);
      if (frb_stash_cons_write(int'(prod[15:0]), int'(prod[15:0])) == 0) begin
        apb.write_ok(STASH_CONS_ADDR, 32'(prod[15:0]));
      end
      stash_pause = 0;
    end
  endtask

  // Read ring lines, mostly the one being written, and accept only whole record lines
  task ring_reader(int index);
    frb_tb_txn txn;
    longint la;
    int entry;
    int prod_before;
    while (!stash_stop) begin
      entry = frb_stash_issued() % (1 << ring_size_log2);
      if ($urandom_range(1)) entry = $urandom_range((1 << ring_size_log2) - 1);
      la = ring_low / LINE_BYTES + 2 * entry + $urandom_range(1);
      prod_before = prod_seen;
      txn = line_read(la, 0, 48 + index);
      txn.unchecked = 1;
      do_txn(index, txn);
      ring_lines++;
      if (txn.rresp[0] != RESP_OKAY || txn.rresp[1] != RESP_OKAY ||
          frb_stash_line_check(la, txn.rdata[0], txn.rdata[1], prod_before) != 0) begin
        ring_bad++;
        errors++;
        if (ring_bad < 6) $error("%s: ring line %09h read a mix or a stale line", test_name, la);
      end
    end
  endtask

  task test_stash_meet();
    int lengths[$];
    int records;
    fork
      ring_read_watch();
    join_none
    stream_part(4, 16'h000f);
    ring_enable(4, 40'h60_0000_0000, 3);
    records = knob("records", 400);
    for (int i = 0; i < records; i++) lengths.push_back(4);
    ring_lines = 0;
    ring_bad = 0;
    stash_stop = 0;
    fork
      begin
        send_packets(lengths);
        stash_stop = 1;
      end
      ring_consumer();
      ring_reader(0);
      ring_reader(1);
    join
    wait_idle();
    $display("[%0d] %0d ring lines read during laps, %0d wrong, %0d records, %0d dropped",
             now(), ring_lines, ring_bad, frb_stash_issued(), frb_stash_drops());
    checks += ring_lines;
    expect_true(ring_lines > 100, $sformatf("only %0d ring lines read", ring_lines));
    expect_true(frb_stash_issued() > 4 << ring_size_log2, "the ring did not wrap several times");
    stash_counter_check();
    expect_true(ring_reads == 0, "ring lines were read from memory");
  endtask

  task test_stash_reset();
    int lengths[$];
    logic [DATA_W-1:0] data;
    longint reset_end;
    longint taken_at;
    longint done_at;
    longint last_zero;
    bit enable_done;
    stream_part(2, 16'h00f0);
    ring_enable(2, 40'h68_0000_0000, 5);
    for (int i = 0; i < 1000; i++) lengths.push_back(4);
    fork
      begin
        fork
          send_packets(lengths);
        join_none
        cycles(500 + $urandom_range(500));
        $display("[%0d] asserting reset after %0d beats", now(), stash_beats);
        disable fork;
      end
    join

    // The ring is off after reset, so a beat held from reset is taken and dropped
    for (int round = 0; round < 2; round++) begin
      stream_reset(3);
      @(posedge ctrl.clk);
      reset_end = now();
      enable_done = 1;

      // Then enable the ring during the walk: the beat waits for the zeroing
      if (round == 1) begin
        enable_done = 0;
        fork
          begin
            stream_part(2, 16'h00f0);
            ring_enable(2, 40'h68_0000_0000, 5, 1);
            enable_done = 1;
          end
        join_none
      end
      data = {8{$urandom}};
      stream.stash_tdata  <= data;
      stream.stash_tlast  <= 1'b0;
      stream.stash_tvalid <= 1'b1;
      taken_at = -1;
      fork
        begin
          while (taken_at < 0 && now() - reset_end < 40000) begin
            @(posedge ctrl.clk);
            if (stream.stash_tready) begin
              taken_at = now();
              void'(frb_stash_beat(data, 0));
            end
          end
          stream.stash_tvalid <= 1'b0;
        end
        if (round == 0) wait_init_done(reset_end, done_at, last_zero);
      join
      if (round == 0) begin
        $display("[%0d] after reset: INIT_DONE read 0 at +%0d and 1 at +%0d, beat taken at +%0d",
                 now(), last_zero - reset_end, done_at - reset_end, taken_at - reset_end);
        expect_true(taken_at > last_zero && taken_at <= done_at + 16, $sformatf(
                    "beat presented from reset taken at +%0d", taken_at - reset_end));
      end else begin
        expect_true(taken_at > 0, "beat held from reset never taken by the enabled ring");
      end
      while (!enable_done) @(posedge ctrl.clk);
      lengths = '{3};
      send_packets(lengths);
      stash_counter_check();
    end
    prod_follow(1);
    expect_reg(STASH_DROP_ADDR, 0, "STASH_DROP after the second reset");
  endtask

  // ------------------------------------------------------------------
  // Throughput
  // ------------------------------------------------------------------

  // Draw flow ranks from Zipf(1.1) over the population, by inverse transform
  function void zipf_setup(int population);
    real total;
    zipf_cdf = new[population];
    total = 0.0;
    for (int rank = 0; rank < population; rank++) begin
      total += 1.0 / $pow(real'(rank + 1), 1.1);
      zipf_cdf[rank] = total;
    end
    for (int rank = 0; rank < population; rank++) zipf_cdf[rank] /= total;
  endfunction

  function int zipf_flow();
    real draw;
    int low;
    int high;
    int middle;
    draw = real'($urandom) / 4294967296.0;
    low  = 0;
    high = zipf_cdf.size() - 1;
    while (low < high) begin
      middle = (low + high) / 2;
      if (zipf_cdf[middle] < draw) low = middle + 1;
      else high = middle;
    end
    return int'(32'(low + 1) * 32'h9e37_79b1);
  endfunction

  task perf_bank(int slot, int epoch, int k);
    stream_part(1 + slot, slot ? 16'hff00 : 16'h00ff, LANE_32, ADD_WRAP);
    slot_program(slot, bank_base(slot, epoch), k, 0, 1 + slot);
    slot_arm(slot, 1 + slot);
  endtask

  function real digest_rate();
    if (dig_taken < 2) return 0.0;
    return real'(dig_taken) / real'(dig_last - dig_first + 1);
  endfunction

  task test_perf_sketch(bit zipf);
    logic [DIG_W-1:0] list[$];
    int count;
    int population;
    real rate;
    real target;
    count = knob("digests", 20000);
    population = 100000;
    target = zipf ? 0.8 : 0.45;
    if (zipf) zipf_setup(population);
    for (int i = 0; i < count; i++) begin
      list.push_back(digest(zipf ? zipf_flow() : int'($urandom), $urandom_range(1500, 64), 40));
    end
    perf_bank(0, 0, 12);
    wait_slot(0, MODEL_SLOT_READY);
    sketch_epoch(40);
    sketch_enable(1);
    digest_counts_clear();
    send_digests(list);
    rate = digest_rate();
    $display("sketch rate, %s: %0.3f row updates a cycle per slice over %0d digests in %0d cycles (target %0.2f)",
             zipf ? $sformatf("Zipf 1.1 over %0d flows", population) : "uniform counters", rate,
             dig_taken, dig_last - dig_first + 1, target);
    sketch_enable(0);
    slot_retire(0);
    wait_slot(0, MODEL_SLOT_IDLE);
    digest_drop_check();

    // Judge the figure last, because Verilator stops at the first failed check
    expect_true(dig_taken == count && rate >= target, $sformatf(
                "sketch rate %0.3f below the target of %0.2f", rate, target));
  endtask

  // Stash at full rate beside Zipf digests
  task test_perf_stash();
    logic [DIG_W-1:0] list[$];
    int lengths[$];
    int records;
    real stash_rate;
    real sketch_rate;
    longint window;
    longint dig_in_window;
    longint dig_start;
    longint dig_wait;
    records = knob("records", 900);
    zipf_setup(100000);
    for (int i = 0; i < 8 * records; i++) list.push_back(digest(zipf_flow(), $urandom_range(1500,
                                                                                          64), 50));
    for (int i = 0; i < records; i++) lengths.push_back(4);
    perf_bank(0, 1, 12);
    stream_part(3, 16'hf000);
    fork
      ring_read_watch();
    join_none
    ring_enable(3, 40'h70_0000_0000, 10);
    wait_slot(0, MODEL_SLOT_READY);
    sketch_epoch(50);
    sketch_enable(1);
    digest_counts_clear();
    stash_counts_clear();
    dig_stop = 0;
    dig_wait = now();
    fork
      begin
        send_digests(list);
        dig_stop = 1;
      end
      begin
        // Start the records once the digests run
        while (dig_taken < 200 && !dig_stop && now() - dig_wait < 20000) @(posedge ctrl.clk);
        dig_start = dig_taken;
        send_packets(lengths);
        dig_in_window = dig_taken - dig_start;
        dig_stop = 1;
      end
    join
    window = stash_last - stash_first + 1;
    stash_rate = real'(stash_beats) / real'(window);
    sketch_rate = real'(dig_in_window) / real'(window);
    $display("stash rate: %0.3f beats a cycle over %0d beats, %0d records dropped (target 1 with no drops)",
             stash_rate, stash_beats, frb_stash_drops());
    $display("sketch rate beside the stash: %0.3f row updates a cycle per slice (target 0.8)",
             sketch_rate);
    prod_follow(records);
    stash_counter_check();
    sketch_enable(0);
    slot_retire(0);
    wait_slot(0, MODEL_SLOT_IDLE);
    expect_true(ring_reads == 0, "ring lines were read from memory");
    expect_true(stash_beats == 4 * records && frb_stash_drops() == 0 && stash_beats == window,
                $sformatf("stash stream reached %0.3f beats a cycle", stash_rate));
    expect_true(sketch_rate >= 0.8, $sformatf(
                "sketch rate beside the stash %0.3f below 0.8", sketch_rate));
  endtask

  // Update rate across a swap that retires a fully dirty bank
  task test_perf_swap();
    logic [DIG_W-1:0] first[$];
    logic [DIG_W-1:0] second[$];
    longint swap_at;
    longint idle_at;
    longint taken_at_swap;
    longint taken_at_idle;
    longint window_start;
    longint window_taken;
    for (int i = 0; i < 12000; i++) first.push_back(digest(int'($urandom), 100, 60));
    for (int i = 0; i < knob("digests", 30000); i++) second.push_back(digest(int'($urandom), 100,
                                                                             61));
    perf_bank(0, 2, 12);
    perf_bank(1, 2, 12);
    wait_slot(0, MODEL_SLOT_READY);
    sketch_epoch(60);
    sketch_enable(1);
    digest_counts_clear();
    send_digests(first);
    $display("update rate before the swap: %0.3f digests a cycle", digest_rate());
    wait_slot(1, MODEL_SLOT_READY);
    digest_counts_clear();
    swap_at = -1;
    idle_at = -1;
    dig_stop = 0;
    fork
      begin
        send_digests(second);
        dig_stop = 1;
      end
      begin
        while (dig_taken == 0 && !dig_stop) @(posedge ctrl.clk);
        swap_at = now();
        taken_at_swap = dig_taken;
        wait_slot(0, MODEL_SLOT_IDLE);
        idle_at = now();
        taken_at_idle = dig_taken;
      end
      begin
        // Print the rate in windows of 1000 cycles
        while (dig_taken == 0 && !dig_stop) @(posedge ctrl.clk);
        while (dig_taken < second.size() && dig_last >= 0) begin
          window_start = now();
          window_taken = dig_taken;
          cycles(1000);
          $display("[%0d] %0.3f digests a cycle", now(),
                   real'(dig_taken - window_taken) / 1000.0);
          if (dig_taken == window_taken) break;
        end
      end
    join
    if (idle_at > swap_at && swap_at >= 0) begin
      $display("update rate while the dirty bank retired: %0.3f over %0d cycles, %0.3f over the whole epoch",
               real'(taken_at_idle - taken_at_swap) / real'(idle_at - swap_at), idle_at - swap_at,
               digest_rate());
    end
    expect_true(dig_taken == second.size(), $sformatf(
                "%0d of %0d digests taken across the swap", dig_taken, second.size()));
    sketch_enable(0);
    slot_retire(1);
    wait_slot(1, MODEL_SLOT_IDLE);
    digest_drop_check();
  endtask

  // ------------------------------------------------------------------
  // Dispatch
  // ------------------------------------------------------------------

  task run_stream_test(string name, output bit found);
    int start_checks;
    start_checks = checks;
    found = 1;
    stream_parts_reset();
    dig_stall_limit = 5000;
    dig_stop = 0;
    frb_sketch_reset();
    frb_stash_reset();
    digest_counts_clear();
    stash_counts_clear();
    dig_gap_pct = 0;
    stash_gap_pct = 0;
    stash_pause = 0;
    stash_stop = 0;
    ring_low = -1;
    ring_high = -1;
    case (name)
      "top_sketch_flush_1": test_sketch_flush(1);
      "top_sketch_flush_2": test_sketch_flush(2);
      "top_sketch_flush_3": test_sketch_flush(3);
      "top_sketch_epochs": test_sketch_epochs();
      "top_sketch_reset": test_sketch_reset();
      "top_sketch_zero": test_sketch_zero();
      "top_sketch_drop": test_sketch_drop();
      "top_stash_ring": test_stash_ring();
      "top_stash_cons": test_stash_cons();
      "top_stash_meet": test_stash_meet();
      "top_stash_reset": test_stash_reset();
      "top_perf_uniform": test_perf_sketch(0);
      "top_perf_zipf": test_perf_sketch(1);
      "top_perf_stash": test_perf_stash();
      "top_perf_swap": test_perf_swap();
      default: found = 0;
    endcase
    if (found && checks == start_checks) begin
      errors++;
      $error("%s made no checks", name);
    end
  endtask
