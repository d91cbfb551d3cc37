// Directed tests

class frb_reduce_tb_directed extends frb_reduce_tb_env;

  function new(virtual frb_reduce_tb_if vif);
    super.new(vif);
  endfunction

  function void make_chunk(int unsigned seed, int mode, int lane, output chunk_t data);
    for (int b = 0; b < MAX_BEATS; b++) data[b] = make_beat(mix32(seed * 16 + b), mode, lane);
  endfunction

  function void fold(int op, int lane, int beats, const ref chunk_t part, inout chunk_t acc,
                     inout bit clamped);
    for (int b = 0; b < beats; b++) acc[b] = beat_op(op, lane, acc[b], part[b], clamped);
  endfunction

  task read_counter(int index, int value, string what);
    read_expect(REG_CNT_ACCEPTED + 12'(4 * index), 32'(value), '1, what);
  endtask

  // Run every agent given until done, then drain the engine
  task run_agents(int jobs[$]);
    foreach (jobs[i]) agent[jobs[i]].start();
    foreach (jobs[i]) begin
      agent[jobs[i]].wait_done();
      $display("[%0d] %s done: %0d chunks, %0d resends, %0d stale results", now(),
               agent[jobs[i]].name, agent[jobs[i]].completed, agent[jobs[i]].resends,
               agent[jobs[i]].stale);
    end
    wait_in_idle();
  endtask

  // ------------------------------------------------------------------
  // Basic chunks
  // ------------------------------------------------------------------

  task test_smoke();
    agent[0].configure(0, 4, 2, 2, OP_SUM, LANE_8, 2, 4, 0);
    setup_agent(agent[0]);
    run_agents('{0});
    final_check();
  endtask

  // N = 1 and N = 32 at P = 1 and P = 8, with losses on both sides
  task test_workers(int workers);
    net.drop_in_percent = 8;
    net.drop_out_percent = 8;
    net.dup_percent = 3;
    net.header_noise = 1;
    out_mon.mode = 2;
    in_drv.gap_percent = 10;
    agent[0].configure(0, 8, workers, 1, OP_SUM, LANE_32, workers == 1 ? 6 : 2,
                       workers == 1 ? 8 : 3, 0);
    agent[1].configure(16, 4, workers, 8, workers == 1 ? OP_MIN_S : OP_SUM_SAT, LANE_8,
                       workers == 1 ? 4 : 2, workers == 1 ? 8 : 2, 1);
    agent[0].timeout_base = workers * 40 + 300;
    agent[1].timeout_base = workers * 60 + 300;
    setup_agent(agent[0]);
    setup_agent(agent[1]);
    run_agents('{0, 1});
    report_network();
    final_check();
  endtask

  // Every operation at every lane width, four jobs at a time
  task test_ops();
    int combos[$];
    net.drop_in_percent = 5;
    net.drop_out_percent = 5;
    net.header_noise = 1;
    out_mon.mode = 1;
    for (int op = 0; op < 6; op++)
      for (int lane = 0; lane < 3; lane++) combos.push_back(op * 3 + lane);
    while (combos.size() > 0) begin
      int batch[$];
      for (int j = 0; j < 4 && combos.size() > 0; j++) begin
        int combo = combos.pop_front();
        int op = combo / 3;
        int lane = combo % 3;
        agent[j].configure(j * 16 + j, 4, 3, 2, op, lane, 2, 3,
                           op == OP_SUM_SAT ? (combo % 2 ? 2 : 1) : (combo % 2 ? 3 : 0));
        setup_agent(agent[j]);
        batch.push_back(j);
      end
      run_agents(batch);
      foreach (batch[i]) write_expect(job_reg(batch[i], REG_JOB_CTRL), 32'h0, 0, "disable");
      wait_quiet();
    end
    final_check();
  endtask

  // ------------------------------------------------------------------
  // R1: a delayed resend that keeps the order rule
  // ------------------------------------------------------------------

  task test_r1();
    chunk_t part_a0, part_b0, part_a1, part_b1, part_a2, part_b2, sum0, sum1, sum2;
    bit clamped;
    int job = 2;
    int beats = 2;
    make_chunk(11, 0, LANE_16, part_a0);
    make_chunk(12, 0, LANE_16, part_b0);
    make_chunk(13, 0, LANE_16, part_a1);
    make_chunk(14, 0, LANE_16, part_b1);
    make_chunk(15, 0, LANE_16, part_a2);
    make_chunk(16, 0, LANE_16, part_b2);
    sum0 = part_a0;
    fold(OP_SUM, LANE_16, beats, part_b0, sum0, clamped);
    sum1 = part_a1;
    fold(OP_SUM, LANE_16, beats, part_b1, sum1, clamped);
    sum2 = part_a2;
    fold(OP_SUM, LANE_16, beats, part_b2, sum2, clamped);
    setup_job(job, 10, 2, 2, beats, OP_SUM, LANE_16);

    // A's part; its copy is delayed in the network
    $display("[%0d] R1: A sends v0, B completes v0", now());
    send_part(job, 1, 0, 0, part_a0, beats);
    send_part(job, 1, 0, 1, part_b0, beats);
    expect_output(KIND_RESULT, job, 1, 0, 1, sum0, beats, "R1 RESULT of v0 (lost on the way to B)");

    // The delayed copy arrives before A's next part
    $display("[%0d] R1: A's delayed v0 copy, then A's v1 part", now());
    send_part(job, 1, 0, 0, part_a0, beats);
    expect_output(KIND_RESEND, job, 1, 0, 0, sum0, beats, "R1 RESEND of v0 to A's delayed copy");
    send_part(job, 1, 1, 0, part_a1, beats);
    wait_in_idle();
    expect_no_output(40, "R1 A's v1 part");

    // B times out and sends v0 again
    $display("[%0d] R1: B resends v0", now());
    send_part(job, 1, 0, 1, part_b0, beats);
    expect_output(KIND_RESEND, job, 1, 0, 1, sum0, beats, "R1 RESEND of v0 to B");
    send_part(job, 1, 1, 1, part_b1, beats);
    expect_output(KIND_RESULT, job, 1, 1, 1, sum1, beats, "R1 RESULT of v1");

    // Version 0 starts again cleanly: nothing stranded
    send_part(job, 1, 0, 1, part_b2, beats);
    send_part(job, 1, 0, 0, part_a2, beats);
    expect_output(KIND_RESULT, job, 1, 0, 0, sum2, beats, "R1 RESULT of the next chunk on v0");
    wait_quiet();
    read_counter(0, 8, "R1 CNT_ACCEPTED");
    read_counter(1, 3, "R1 CNT_RESULTS");
    read_counter(2, 2, "R1 CNT_RESENDS");
    read_counter(3, 0, "R1 CNT_DUPLICATES");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // R2: a paused job holds its slots while its output is stalled
  // ------------------------------------------------------------------

  task test_r2();
    chunk_t data[8];
    logic [31:0] status;
    longint headers;
    int x = 1;
    int y = 2;
    int z = 3;

    // Y cleared first, X enabled beside it
    write_expect(job_reg(y, REG_JOB_CFG), cfg_word(4, 8, 2, 2), 0, "Y JOB_CFG");
    write_expect(job_reg(y, REG_JOB_OP), op_word(OP_MAX_U, LANE_16), 0, "Y JOB_OP");
    write_expect(job_reg(y, REG_JOB_CTRL), 32'h2, 0, "Y CLEAR");
    wait_clear_done(y);
    setup_job(x, 0, 8, 1, 4, OP_SUM, LANE_8);
    write_expect(job_reg(z, REG_JOB_CFG), cfg_word(16, 4, 1, 1), 0, "Z JOB_CFG");
    write_expect(job_reg(y, REG_JOB_CTRL), 32'h2, 1, "CLEAR of Y beside enabled X");

    // X's results queue behind a stalled output
    $display("[%0d] R2: stall the output with X's results queued", now());
    out_mon.stall = 1;
    headers = in_headers;
    for (int i = 0; i < 8; i++) begin
      make_chunk(100 + i, 0, LANE_8, data[i]);
      send_part(x, i, 0, 0, data[i], 4);
    end
    while (in_headers < headers + 8) @(posedge vif.clk);
    cycles(20);
    write_expect(job_reg(x, REG_JOB_CTRL), 32'h0, 0, "disable X");
    job_status(x, status);
    expect_true(status[3] && !status[0], $sformatf("X not BUSY and disabled: status %08h", status));

    // Refused while X is BUSY
    write_expect(job_reg(y, REG_JOB_CTRL), 32'h1, 1, "enable of Y overlapping BUSY X");
    write_expect(job_reg(y, REG_JOB_CTRL), 32'h2, 1, "CLEAR of Y overlapping BUSY X");
    write_expect(job_reg(x, REG_JOB_CTRL), 32'h2, 1, "CLEAR of BUSY X");
    write_expect(job_reg(x, REG_JOB_CFG), cfg_word(0, 8, 1, 4), 1, "JOB_CFG of BUSY X");
    write_expect(job_reg(x, REG_JOB_OP), op_word(OP_SUM, LANE_8), 1, "JOB_OP of BUSY X");

    // Z lies apart, so its CLEAR is taken
    write_expect(job_reg(z, REG_JOB_CTRL), 32'h2, 0, "CLEAR of Z beside BUSY X");
    cycles(60);
    job_status(x, status);
    expect_true(status[3], "X BUSY while its results are stalled");

    // Release the output and check X's results
    $display("[%0d] R2: release the output", now());
    out_mon.stall = 0;
    for (int i = 0; i < 8; i++) expect_output(KIND_RESULT, x, i, 0, 0, data[i], 4, "R2 X RESULT");
    wait_not_busy(x);
    wait_clear_done(z);

    // Taken now that X has drained
    write_expect(job_reg(y, REG_JOB_CTRL), 32'h2, 0, "CLEAR of Y after X drained");
    wait_clear_done(y);
    write_expect(job_reg(y, REG_JOB_CTRL), 32'h1, 0, "enable of Y after X drained");
    write_expect(job_reg(z, REG_JOB_CTRL), 32'h1, 0, "enable of Z");
    next_out = out_mon.received.size();

    // Full check of Y's and Z's chunks
    net.drop_in_percent = 5;
    net.drop_out_percent = 5;
    out_mon.mode = 1;
    agent[y].configure(4, 8, 2, 2, OP_MAX_U, LANE_16, 4, 4, 3);
    agent[z].configure(16, 4, 1, 1, OP_SUM, LANE_8, 4, 4, 0);
    run_agents('{y, z});
    final_check();
  endtask

  // ------------------------------------------------------------------
  // R3: pause and resume after a lost RESULT, then CLEAR and unclean
  // ------------------------------------------------------------------

  task test_r3();
    chunk_t part[3], part1[3], part2[3], want0, want1, want2;
    logic [31:0] status;
    bit clamped;
    int job = 4;
    int beats = 3;
    for (int r = 0; r < 3; r++) begin
      make_chunk(200 + r, 3, LANE_8, part[r]);
      make_chunk(210 + r, 3, LANE_8, part1[r]);
      make_chunk(220 + r, 3, LANE_8, part2[r]);
    end
    want0 = part[0];
    want1 = part1[0];
    want2 = part2[0];
    for (int r = 1; r < 3; r++) begin
      fold(OP_MAX_S, LANE_8, beats, part[r], want0, clamped);
      fold(OP_MAX_S, LANE_8, beats, part1[r], want1, clamped);
      fold(OP_MAX_S, LANE_8, beats, part2[r], want2, clamped);
    end
    setup_job(job, 32, 4, 3, beats, OP_MAX_S, LANE_8);

    // v0 completes; C's RESULT is lost
    for (int r = 0; r < 3; r++) send_part(job, 2, 0, r, part[r], beats);
    expect_output(KIND_RESULT, job, 2, 0, 2, want0, beats, "R3 RESULT of v0");

    // Pause: parts in mid-traffic are dropped as disabled
    $display("[%0d] R3: pause", now());
    send_part(job, 2, 1, 0, part1[0], beats);
    wait_in_idle();
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h0, 0, "pause");
    send_part(job, 2, 1, 1, part1[1], beats);
    send_part(job, 2, 0, 2, part[2], beats);
    wait_in_idle();
    expect_no_output(40, "R3 parts while paused");
    job_status(job, status);
    expect_true(status[1:0] == 2'b10, $sformatf(
                "R3 paused job: status %08h, expected CLEAN and disabled", status));
    wait_quiet();
    read_counter(5, 2, "R3 CNT_DISABLED");

    // Resume: the resends complete both chunks
    $display("[%0d] R3: resume", now());
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h1, 0, "resume");
    send_part(job, 2, 0, 2, part[2], beats);
    expect_output(KIND_RESEND, job, 2, 0, 2, want0, beats, "R3 RESEND of v0 to C");
    send_part(job, 2, 1, 1, part1[1], beats);
    send_part(job, 2, 1, 0, part1[0], beats);
    send_part(job, 2, 1, 2, part1[2], beats);
    expect_output(KIND_RESULT, job, 2, 1, 2, want1, beats, "R3 RESULT of v1");
    read_counter(3, 1, "R3 CNT_DUPLICATES");

    // Refused while enabled
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h2, 1, "CLEAR of an enabled job");
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h3, 1, "ENABLE and CLEAR together");
    write_expect(job_reg(job, REG_JOB_CFG), cfg_word(32, 4, 3, beats), 1, "JOB_CFG while enabled");
    write_expect(job_reg(job, REG_JOB_OP), op_word(OP_MAX_S, LANE_8), 1, "JOB_OP while enabled");
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h1, 0, "enable of an enabled job");

    // A configuration write makes the job unclean
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h0, 0, "disable");
    wait_not_busy(job);
    write_expect(job_reg(job, REG_JOB_CFG), cfg_word(32, 4, 3, beats), 0,
                 "JOB_CFG of the same value");
    job_status(job, status);
    expect_true(!status[1], "R3 CLEAN still set after a JOB_CFG write");
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h1, 1, "enable of an unclean job");
    write_expect(job_reg(job, REG_JOB_OP), op_word(OP_MAX_S, LANE_8), 0, "JOB_OP");
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h1, 1, "enable of an unclean job after JOB_OP");

    // CLEAR starts the chunks afresh: an old v1 part is a first part again
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h2, 0, "CLEAR");
    wait_clear_done(job);
    job_status(job, status);
    expect_true(status[2:0] == 3'b010, $sformatf("R3 after CLEAR: status %08h", status));
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h1, 0, "enable after CLEAR");
    for (int r = 0; r < 3; r++) send_part(job, 2, 1, r, part2[r], beats);
    expect_output(KIND_RESULT, job, 2, 1, 2, want2, beats, "R3 RESULT after CLEAR");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // R4: SUM_SAT gives one result and one flag in every order
  // ------------------------------------------------------------------

  task test_r4();
    int job = 5;
    int beats = 2;
    int workers = 4;
    int chunk_index = 0;
    logic [31:0] status;
    for (int lane = 0; lane < 3; lane++) begin
      int width = lane_width(lane);
      logic [31:0] top = 32'((longint'(1) << width) - 1);
      if (lane > 0) begin
        write_expect(job_reg(job, REG_JOB_CTRL), 32'h0, 0, "disable");
        wait_not_busy(job);
      end
      setup_job(job, 40, 2, workers, beats, OP_SUM_SAT, lane);
      chunk_index = 0;
      for (int set = 0; set < 4; set++) begin
        chunk_t part[4];
        chunk_t want;
        logic [DATA_W-1:0] lanes[$];
        bit clamped = 0;
        bit sat = 0;

        // Small lanes, then one lane summing to the maximum or one above it
        for (int r = 0; r < workers; r++)
        make_chunk(300 + set * 8 + r + lane * 64, set == 3 ? 2 : 1, lane, part[r]);
        if (set == 1 || set == 2) begin
          for (int r = 0; r < workers; r++) begin
            logic [31:0] value = r == 0 ? top - 2 : (r == 3 ? 32'(set == 2) : 1);
            part[r][1] &= ~DATA_W'(top);
            part[r][1] |= DATA_W'(value);
            part[r][0] &= ~(DATA_W'(top) << (DATA_W - width));
            part[r][0] |= DATA_W'(value) << (DATA_W - width);
          end
        end
        want = part[0];
        for (int r = 1; r < workers; r++) fold(OP_SUM_SAT, lane, beats, part[r], want, clamped);
        for (int b = 0; b < beats; b++) begin
          lanes.delete();
          for (int r = 0; r < workers; r++) lanes.push_back(part[r][b]);
          sat |= exact_sum_exceeds(lane, lanes);
        end
        if (set == 1) expect_true(!sat, "R4 data set 1 must not saturate");
        if (set == 2) expect_true(sat, "R4 data set 2 must saturate");

        // The same parts in three orders
        for (int order = 0; order < 3; order++) begin
          int ranks[$] = '{0, 1, 2, 3};
          ranks.shuffle();
          if (order == 0) ranks = '{3, 2, 1, 0};
          write_expect(job_reg(job, REG_JOB_STATUS), 32'h10, 0, "clear SATURATED");
          write_expect(REG_IRQ_STATUS, 32'h2, 0, "clear IRQ_STATUS.SATURATED");
          foreach (ranks[i]) send_part(job, 1, chunk_index % 2, ranks[i], part[ranks[i]], beats);
          expect_output(KIND_RESULT, job, 1, chunk_index % 2, ranks[3], want, beats, $sformatf(
                        "R4 lane %0d set %0d order %0d", width, set, order));
          wait_quiet();
          job_status(job, status);
          expect_true(status[4] == sat, $sformatf(
                      "R4 lane %0d set %0d order %0d: SATURATED %0d, exact sums give %0d",
                      width,
                      set,
                      order,
                      status[4],
                      sat
                      ));
          read_expect(REG_IRQ_STATUS, {30'd0, sat, 1'b0}, 32'h2, "R4 IRQ_STATUS.SATURATED");
          chunk_index++;
        end
        $display(
            "[%0d] R4: lanes of %0d bits, data set %0d: same result in three orders, SATURATED %0d",
            now(), width, set, sat);
      end
    end
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Malformed packets and the disabled drop
  // ------------------------------------------------------------------

  task send_raw(int job, int slot, int rank, int length, int last_at, int user_at,
                int beats_total = -1);
    frb_reduce_tb_packet pkt = new();
    int total = beats_total < 0 ? length : beats_total;
    pkt.add(in_header(job, slot, 0, rank, 1), last_at == 0, user_at == 0);
    for (int i = 1; i < total; i++) pkt.add(make_beat($urandom, 0, 2), i == last_at, i == user_at);
    in_drv.queue.push_back(pkt);
  endtask

  task test_malformed();
    chunk_t part0, part1, want;
    bit clamped;
    int job = 0;
    int beats = 3;
    int malformed = 0;
    int disabled = 0;
    setup_job(job, 8, 4, 2, beats, OP_SUM, LANE_32);
    write_expect(REG_IRQ_ENABLE, 32'h1, 0, "IRQ_ENABLE");

    // Range: SLOT of COUNT or more, RANK of N or more
    $display("[%0d] malformed: fields out of range", now());
    send_raw(job, 4, 0, beats + 1, beats, -1);
    send_raw(job, 63, 1, beats + 1, beats, -1);
    send_raw(job, 0, 2, beats + 1, beats, -1);
    send_raw(job, 0, 31, beats + 1, beats, -1);
    malformed += 4;

    // TLAST early: on the header and on each payload beat before P
    $display("[%0d] malformed: early TLAST", now());
    send_raw(job, 0, 0, 1, 0, -1);
    send_raw(job, 0, 0, 2, 1, -1);
    send_raw(job, 0, 0, 3, 2, -1);
    malformed += 3;

    // TLAST late: low on beat P, then one or three more beats
    $display("[%0d] malformed: late TLAST", now());
    send_raw(job, 0, 0, beats + 2, beats + 1, -1);
    send_raw(job, 0, 1, beats + 4, beats + 3, -1);
    malformed += 2;

    // TUSER on the header, a middle beat, the last beat, a beat past P
    $display("[%0d] malformed: TUSER", now());
    send_raw(job, 0, 0, beats + 1, beats, 0);
    send_raw(job, 0, 1, beats + 1, beats, 2);
    send_raw(job, 0, 0, beats + 1, beats, beats);
    send_raw(job, 0, 1, beats + 3, beats + 2, beats + 1);
    malformed += 4;

    // Several faults in one packet count once
    send_raw(job, 63, 31, 2, 1, 1);
    send_raw(job, 5, 0, beats + 3, beats + 2, 0);
    malformed += 2;
    wait_in_idle();
    wait_quiet();
    read_counter(4, malformed, "CNT_MALFORMED");
    read_counter(0, 0, "CNT_ACCEPTED after malformed packets");
    read_expect(REG_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.MALFORMED");
    expect_true(vif.irq === 1'b1, "irq low with MALFORMED set and enabled");
    write_expect(REG_IRQ_STATUS, 32'h1, 0, "clear MALFORMED");
    cycles(3);
    expect_true(vif.irq === 1'b0, "irq high after MALFORMED cleared");

    // Disabled drop, whatever the packet holds
    $display("[%0d] malformed: disabled drops", now());
    send_raw(6, 0, 0, 2, 1, -1);
    send_raw(6, 63, 31, 3, 2, 1);
    send_raw(6, 0, 0, 1, 0, -1);
    send_raw(6, 0, 0, 12, 11, -1);
    disabled += 4;
    wait_in_idle();
    wait_quiet();
    read_counter(5, disabled, "CNT_DISABLED");
    read_counter(4, malformed, "CNT_MALFORMED after disabled drops");
    read_expect(REG_IRQ_STATUS, 32'h0, 32'h1, "IRQ_STATUS.MALFORMED after disabled drops");

    // No dropped packet changed the slot: two good parts complete the chunk
    make_chunk(400, 0, LANE_32, part0);
    make_chunk(401, 0, LANE_32, part1);
    want = part0;
    fold(OP_SUM, LANE_32, beats, part1, want, clamped);
    send_part(job, 0, 0, 0, part0, beats);
    send_part(job, 0, 0, 1, part1, beats);
    expect_output(KIND_RESULT, job, 0, 0, 1, want, beats, "chunk after malformed packets");

    // A job disabled after use drops too
    write_expect(job_reg(job, REG_JOB_CTRL), 32'h0, 0, "disable");
    send_part(job, 0, 1, 0, part0, beats);
    disabled++;
    wait_in_idle();
    wait_quiet();
    read_counter(5, disabled, "CNT_DISABLED after disable");
    read_counter(0, 2, "CNT_ACCEPTED");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------

  task test_registers();
    logic [11:0] unmapped[$] = '{12'h004, 12'h028, 12'h0fc, 12'h180, 12'h1fc, 12'h7fc, 12'hffc};
    logic [31:0] bad_cfg[$];
    logic [31:0] data;
    bit slverr;

    // Reset values
    $display("[%0d] registers: reset values", now());
    read_expect(REG_ID, ID_VALUE, '1, "ID");
    read_expect(12'h003, ID_VALUE, '1, "ID with address bits 1:0 set");
    read_expect(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS");
    read_expect(REG_IRQ_ENABLE, 0, '1, "IRQ_ENABLE");
    for (int i = 0; i < 6; i++) read_counter(i, 0, "counter after reset");
    for (int j = 0; j < JOBS; j++) begin
      read_expect(job_reg(j, REG_JOB_CFG), 32'h0101_0100, '1, "JOB_CFG");
      read_expect(job_reg(j, REG_JOB_OP), 0, '1, "JOB_OP");
      read_expect(job_reg(j, REG_JOB_CTRL), 0, '1, "JOB_CTRL");
      read_expect(job_reg(j, REG_JOB_STATUS), 0, '1, "JOB_STATUS");
    end

    // Unmapped and read-only addresses
    $display("[%0d] registers: unmapped and read-only", now());
    foreach (unmapped[i]) begin
      apb.read(unmapped[i], data, slverr);
      expect_true(slverr && data == 0, $sformatf(
                  "unmapped %03h reads %08h, PSLVERR %0d", unmapped[i], data, slverr));
      write_expect(unmapped[i], 32'hffff_ffff, 1, "unmapped");
    end
    write_expect(REG_ID, 0, 1, "ID");
    for (int i = 0; i < 6; i++) write_expect(REG_CNT_ACCEPTED + 12'(4 * i), 32'h5, 1, "counter");

    // JOB_CFG values out of range
    $display("[%0d] registers: refused JOB_CFG and JOB_OP values", now());
    bad_cfg = '{
        cfg_word(0, 0, 1, 1),
        cfg_word(0, 65, 1, 1),
        cfg_word(0, 127, 1, 1),
        cfg_word(1, 64, 1, 1),
        cfg_word(63, 2, 1, 1),
        cfg_word(0, 4, 0, 1),
        cfg_word(0, 4, 33, 1),
        cfg_word(0, 4, 63, 1),
        cfg_word(0, 4, 2, 0),
        cfg_word(0, 4, 2, 9),
        cfg_word(0, 4, 2, 15)
    };
    foreach (bad_cfg[i])
      write_expect(job_reg(3, REG_JOB_CFG), bad_cfg[i], 1, "JOB_CFG out of range");
    read_expect(job_reg(3, REG_JOB_CFG), 32'h0101_0100, '1, "JOB_CFG after refused writes");
    write_expect(job_reg(3, REG_JOB_OP), op_word(6, 0), 1, "JOB_OP 6");
    write_expect(job_reg(3, REG_JOB_OP), op_word(7, 1), 1, "JOB_OP 7");
    write_expect(job_reg(3, REG_JOB_OP), op_word(0, 3), 1, "JOB_OP lane 3");
    read_expect(job_reg(3, REG_JOB_OP), 0, '1, "JOB_OP after refused writes");

    // Largest values, reserved bits and byte strobes
    $display("[%0d] registers: reserved bits and strobes", now());
    write_expect(job_reg(3, REG_JOB_CFG), cfg_word(0, 64, 32, 8) | 32'hf0c0_80c0, 0,
                 "JOB_CFG with reserved bits");
    read_expect(job_reg(3, REG_JOB_CFG), cfg_word(0, 64, 32, 8), '1, "JOB_CFG reserved bits");
    write_expect(job_reg(3, REG_JOB_OP), op_word(5, 2) | 32'hffff_ffc8, 0,
                 "JOB_OP with reserved bits");
    read_expect(job_reg(3, REG_JOB_OP), op_word(5, 2), '1, "JOB_OP reserved bits");
    write_expect(job_reg(3, REG_JOB_CFG), cfg_word(7, 8, 4, 2), 0, "JOB_CFG");
    write_expect(job_reg(3, REG_JOB_CFG), 32'h0000_0009, 0, "JOB_CFG base byte only", 4'b0001);
    read_expect(job_reg(3, REG_JOB_CFG), cfg_word(9, 8, 4, 2), '1, "JOB_CFG after byte write");
    write_expect(job_reg(3, REG_JOB_CFG), 32'h0000_0000, 1, "JOB_CFG COUNT byte 0", 4'b0010);
    write_expect(job_reg(3, REG_JOB_CFG), 32'h0900_0000, 1, "JOB_CFG BEATS byte 9", 4'b1000);
    write_expect(job_reg(3, REG_JOB_CFG), 32'h0900_0000, 0, "JOB_CFG with no strobe", 4'b0000);
    read_expect(job_reg(3, REG_JOB_CFG), cfg_word(9, 8, 4, 2), '1,
                "JOB_CFG after refused byte writes");
    write_expect(job_reg(3, REG_JOB_OP), 32'h0000_0600, 0, "JOB_OP upper byte only", 4'b0010);
    read_expect(job_reg(3, REG_JOB_OP), op_word(5, 2), '1, "JOB_OP after upper byte write");

    // Enable needs CLEAN, CLEAR needs the job idle
    $display("[%0d] registers: JOB_CTRL rules", now());
    write_expect(job_reg(3, REG_JOB_CTRL), 32'h1, 1, "enable after reset");
    write_expect(job_reg(3, REG_JOB_CTRL), 32'h3, 1, "ENABLE and CLEAR");
    write_expect(job_reg(3, REG_JOB_CTRL), 32'h0, 0, "disable of a disabled job");
    write_expect(job_reg(3, REG_JOB_CTRL), 32'h2, 0, "CLEAR");
    wait_clear_done(3);
    read_expect(job_reg(3, REG_JOB_STATUS), 32'h2, '1, "JOB_STATUS after CLEAR");
    read_expect(job_reg(3, REG_JOB_CTRL), 32'h0, '1, "JOB_CTRL reads CLEAR as zero");
    read_expect(REG_IRQ_STATUS, 32'h4, '1, "IRQ_STATUS.CLEAR_DONE");
    write_expect(job_reg(3, REG_JOB_CTRL), 32'h2, 0, "enable by a write with no strobe", 4'b0000);
    read_expect(job_reg(3, REG_JOB_CTRL), 32'h0, '1, "JOB_CTRL after a write with no strobe");
    write_expect(job_reg(3, REG_JOB_CTRL), 32'hffff_fff1, 0, "enable with reserved bits");
    read_expect(job_reg(3, REG_JOB_CTRL), 32'h1, '1, "JOB_CTRL enabled");
    write_expect(job_reg(3, REG_JOB_CTRL), 32'h1, 0, "enable of an enabled job");
    write_expect(job_reg(3, REG_JOB_CTRL), 32'h2, 1, "CLEAR of an enabled job");
    write_expect(job_reg(3, REG_JOB_CFG), cfg_word(9, 8, 4, 2), 1, "JOB_CFG while enabled");
    write_expect(job_reg(3, REG_JOB_OP), op_word(1, 1), 1, "JOB_OP while enabled");
    write_expect(job_reg(3, REG_JOB_STATUS), 32'hf, 0, "JOB_STATUS read-only bits");
    read_expect(job_reg(3, REG_JOB_STATUS), 32'h3, '1,
                "JOB_STATUS after a write to read-only bits");

    // Overlapping jobs
    $display("[%0d] registers: overlap", now());
    write_expect(job_reg(4, REG_JOB_CFG), cfg_word(16, 4, 1, 1), 0,
                 "JOB_CFG of job 4 overlapping job 3");
    write_expect(job_reg(4, REG_JOB_CTRL), 32'h2, 1, "CLEAR of job 4 beside enabled job 3");
    write_expect(job_reg(5, REG_JOB_CFG), cfg_word(24, 1, 1, 1), 0, "JOB_CFG of job 5 apart");
    write_expect(job_reg(5, REG_JOB_CTRL), 32'h2, 0, "CLEAR of job 5 apart");
    wait_clear_done(5);
    write_expect(job_reg(5, REG_JOB_CTRL), 32'h1, 0, "enable of job 5 apart");
    write_expect(job_reg(3, REG_JOB_CTRL), 32'h0, 0, "disable job 3");
    wait_not_busy(3);
    write_expect(job_reg(4, REG_JOB_CTRL), 32'h2, 0, "CLEAR of job 4 after job 3 disabled");
    wait_clear_done(4);
    read_expect(job_reg(3, REG_JOB_STATUS), 32'h0, 32'h2,
                "CLEAN of job 3 after a CLEAR of overlapping job 4");
    write_expect(job_reg(3, REG_JOB_CTRL), 32'h1, 1, "enable of job 3 made unclean by job 4");
    write_expect(job_reg(4, REG_JOB_CTRL), 32'h1, 0, "enable of job 4 after job 3 disabled");
    write_expect(job_reg(3, REG_JOB_CTRL), 32'h2, 1, "CLEAR of job 3 beside enabled job 4");
    write_expect(job_reg(3, REG_JOB_CTRL), 32'h1, 1, "enable of job 3 beside enabled job 4");

    // Walks queued together
    $display("[%0d] registers: queued walks", now());
    for (int j = 0; j < 3; j++)
      write_expect(job_reg(j, REG_JOB_CFG), cfg_word(32 + 8 * j, 8, 2, 1), 0, "JOB_CFG");
    write_expect(job_reg(2, REG_JOB_CTRL), 32'h2, 0, "CLEAR of job 2");
    write_expect(job_reg(0, REG_JOB_CTRL), 32'h2, 0, "CLEAR of job 0");
    write_expect(job_reg(1, REG_JOB_CTRL), 32'h2, 0, "CLEAR of job 1");
    for (int j = 0; j < 3; j++) wait_clear_done(j);
    write_expect(job_reg(6, REG_JOB_CFG), cfg_word(0, 64, 1, 1), 0, "JOB_CFG of a 64-slot job");
    write_expect(job_reg(6, REG_JOB_CTRL), 32'h2, 1, "CLEAR of a 64-slot job beside enabled job 4");
    write_expect(job_reg(4, REG_JOB_CTRL), 32'h0, 0, "disable job 4");
    write_expect(job_reg(5, REG_JOB_CTRL), 32'h0, 0, "disable job 5");
    wait_not_busy(4);
    write_expect(job_reg(6, REG_JOB_CTRL), 32'h2, 0, "CLEAR of a 64-slot job");
    apb.write(job_reg(6, REG_JOB_CFG), cfg_word(0, 64, 2, 1), slverr);
    $display("[%0d] JOB_CFG write just after a CLEAR: %s (either is allowed)", now(),
             slverr ? "refused" : "taken");
    wait_clear_done(6);

    // Interrupt pin
    $display("[%0d] registers: interrupt", now());
    write_expect(REG_IRQ_ENABLE, 32'hffff_ffff, 0, "IRQ_ENABLE");
    read_expect(REG_IRQ_ENABLE, 32'h7, '1, "IRQ_ENABLE reserved bits");
    cycles(2);
    expect_true(vif.irq === 1'b1, "irq low with CLEAR_DONE set and enabled");
    write_expect(REG_IRQ_ENABLE, 32'h3, 0, "IRQ_ENABLE without CLEAR_DONE");
    cycles(2);
    expect_true(vif.irq === 1'b0, "irq high with CLEAR_DONE not enabled");
    write_expect(REG_IRQ_ENABLE, 32'h4, 0, "IRQ_ENABLE of CLEAR_DONE");
    write_expect(REG_IRQ_STATUS, 32'hffff_fffb, 0, "IRQ_STATUS write of zero to CLEAR_DONE");
    read_expect(REG_IRQ_STATUS, 32'h4, '1, "IRQ_STATUS after a zero write");
    write_expect(REG_IRQ_STATUS, 32'h4, 0, "IRQ_STATUS clear", 4'b0000);
    read_expect(REG_IRQ_STATUS, 32'h4, '1, "IRQ_STATUS after a write with no strobe");
    write_expect(REG_IRQ_STATUS, 32'h4, 0, "IRQ_STATUS clear");
    read_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after clear");
    cycles(2);
    expect_true(vif.irq === 1'b0, "irq high after CLEAR_DONE cleared");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Reset
  // ------------------------------------------------------------------

  // Reset, then offer a header and start an APB access in the first cycle after it
  task reset_first_cycle(string what, bit write, logic [11:0] addr, logic [31:0] wdata,
                         logic [31:0] want);
    frb_reduce_tb_packet pkt;
    chunk_t data;
    bit first_in;
    bit first_ready;
    bit second_in;
    bit pready;
    bit slverr;
    logic [31:0] prdata;
    int waits;
    make_chunk(500 + in_headers, 0, LANE_8, data);
    pkt = make_part(0, 1, 0, 0, data, 2, 1);

    // Take the ports over from the drivers, and drop their valid signals in reset
    in_drv.manual = 1;
    apb.lock = 1;
    #($urandom_range(CLK_PERIOD - 2, 1));
    vif.rst_n = 1'b0;
    vif.in_tvalid <= 1'b0;
    vif.in_tlast  <= 1'b0;
    vif.in_tuser  <= 1'b0;
    vif.psel      <= 1'b0;
    vif.penable   <= 1'b0;
    in_drv.queue.delete();
    repeat ($urandom_range(6, 2)) @(posedge vif.clk);

    // Release reset with a header and an APB setup phase in the first cycle
    vif.rst_n     <= 1'b1;
    vif.in_tvalid <= 1'b1;
    vif.in_tdata  <= pkt.beat[0];
    vif.in_tlast  <= 1'b0;
    vif.psel      <= 1'b1;
    vif.penable   <= 1'b0;
    vif.pwrite    <= write;
    vif.paddr     <= addr;
    vif.pwdata    <= wdata;
    vif.pstrb     <= write ? 4'hf : 4'h0;
    @(posedge vif.clk);
    first_in    = vif.in_tready;
    first_ready = vif.pready;
    vif.penable <= 1'b1;

    // Access phase and the header's transfer in the second cycle
    @(posedge vif.clk);
    second_in = vif.in_tready;
    pready = vif.pready;
    prdata = vif.prdata;
    slverr = vif.pslverr;
    waits = 0;
    while (vif.pready !== 1'b1 && waits < 4) begin
      @(posedge vif.clk);
      waits++;
    end
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    expect_true(first_in === 1'b0 && first_ready === 1'b0, $sformatf(
                "reset %s: in_tready %0d, apb_pready %0d in the first cycle after reset",
                what,
                first_in,
                first_ready
                ));
    expect_true(pready === 1'b1, $sformatf(
                "reset %s: access with its setup phase in the first cycle after reset not done in the second",
                what
                ));
    expect_true(
        second_in === 1'b1, $sformatf(
        "reset %s: beat offered in the first cycle after reset not taken in the second", what));
    expect_true(slverr === 1'b0 && (write || prdata === want), $sformatf(
                "reset %s: %s of %03h in the first cycle after reset: data %08h, PSLVERR %0d",
                what,
                write ? "write" : "read",
                addr,
                prdata,
                slverr
                ));
    $display(
        "[%0d] reset %s: first cycle in_tready %0d apb_pready %0d, second cycle in_tready %0d apb_pready %0d",
        now(), what, first_in, first_ready, second_in, pready);

    // Rest of the packet
    if (second_in !== 1'b1) do @(posedge vif.clk); while (vif.in_tready !== 1'b1);
    for (int b = 1; b < pkt.beat.size(); b++) begin
      vif.in_tdata <= pkt.beat[b];
      vif.in_tlast <= pkt.last[b];
      do @(posedge vif.clk); while (vif.in_tready !== 1'b1);
    end
    vif.in_tvalid <= 1'b0;
    vif.in_tlast  <= 1'b0;
    in_drv.manual = 0;
    apb.lock = 0;
    next_out = out_mon.received.size();
  endtask

  // The only packet since reset was dropped as disabled, so it was taken as a header
  task expect_counters_after_reset(string what);
    wait_quiet();
    for (int i = 0; i < 6; i++)
      read_counter(i, i == 5, $sformatf("reset %s: counter %0d after the first packet", what, i));
  endtask

  task test_reset();
    chunk_t data;
    logic [31:0] status;
    int taken;

    // Reset alone
    reset_first_cycle("alone", 0, REG_ID, 0, ID_VALUE);
    expect_counters_after_reset("alone");

    // Reset in mid-traffic: a packet cut after its first payload beat
    $display("[%0d] reset: packet cut in mid-arrival", now());
    setup_job(0, 0, 4, 1, 3, OP_SUM, LANE_8);
    make_chunk(600, 0, LANE_8, data);
    taken = in_drv.beats;
    in_drv.queue.push_back(make_part(0, 2, 0, 0, data, 3));
    while (in_drv.beats < taken + 2) @(posedge vif.clk);
    reset_first_cycle("in mid-traffic", 1, job_reg(0, REG_JOB_CFG), cfg_word(4, 4, 2, 2), 0);
    read_expect(job_reg(0, REG_JOB_CFG), cfg_word(4, 4, 2, 2), '1,
                "JOB_CFG written in the first cycle after reset");
    expect_no_output(50, "packet cut by reset");
    expect_counters_after_reset("in mid-traffic");

    // Reset with results queued behind a stalled output and a packet cut short
    $display("[%0d] reset: results queued behind a stalled output", now());
    setup_job(0, 0, 4, 1, 3, OP_SUM, LANE_8);
    write_expect(REG_IRQ_ENABLE, 32'h7, 0, "IRQ_ENABLE");
    out_mon.stall = 1;
    for (int i = 0; i < 3; i++) begin
      make_chunk(610 + i, 0, LANE_8, data);
      send_part(0, i, 0, 0, data, 3);
    end
    make_chunk(620, 0, LANE_8, data);
    in_drv.queue.push_back(make_part(0, 3, 0, 0, data, 3));
    in_drv.queue[$].last[3] = 0;
    in_drv.queue[$].beat.delete(3);
    in_drv.queue[$].last.delete(3);
    in_drv.queue[$].user.delete(3);
    wait_in_idle();
    cycles(5);
    reset_first_cycle("with the output stalled", 0, job_reg(0, REG_JOB_STATUS), 0, 0);
    out_mon.stall = 0;
    expect_no_output(50, "outputs dropped by reset");
    expect_counters_after_reset("with the output stalled");

    // Registers are back to their reset values, and the slots need a CLEAR
    job_status(0, status);
    expect_true(status == 0, $sformatf("JOB_STATUS0 after reset: %08h", status));
    read_expect(job_reg(0, REG_JOB_CFG), 32'h0101_0100, '1, "JOB_CFG after reset");
    read_expect(REG_IRQ_ENABLE, 0, '1, "IRQ_ENABLE after reset");
    write_expect(job_reg(0, REG_JOB_CTRL), 32'h1, 1, "enable after reset");

    // A job works again once cleared
    setup_job(0, 0, 4, 1, 3, OP_SUM, LANE_8);
    make_chunk(630, 0, LANE_8, data);
    send_part(0, 3, 0, 0, data, 3);
    expect_output(KIND_RESULT, 0, 3, 0, 0, data, 3, "first packet after reset and CLEAR");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Performance
  // ------------------------------------------------------------------

  task measure_window(string what, int packets, output int low_cycles);
    longint start;
    while (in_drv.queue.size() > 0 && vif.in_tready !== 1'b1) @(posedge vif.clk);
    start = now();
    perf_window = 1;
    perf_low = 0;
    wait_in_idle();
    perf_window = 0;
    low_cycles  = perf_low;
    $display("[%0d] %s: %0d packets, %0d beats in %0d cycles, in_tready low in %0d cycles", now(),
             what, packets, perf_beats, now() - start, low_cycles);
  endtask

  task test_perf_n1();
    int worst = 0;
    out_mon.mode = 0;
    in_drv.gap_percent = 0;
    for (int beats = 1; beats <= MAX_BEATS; beats++) begin
      int low;
      int op = beats % 6;
      int lane = beats % 3;
      chunk_t data;
      if (beats > 1) begin
        write_expect(job_reg(0, REG_JOB_CTRL), 32'h0, 0, "disable");
        wait_quiet();
      end
      setup_job(0, 0, 16, 1, beats, op, lane);
      perf_beats = 0;
      for (int i = 0; i < 64; i++) begin
        make_chunk(700 + i, 0, lane, data);
        send_part(0, i < 32 ? 0 : i % 16, i % 2, 0, data, beats);
      end
      measure_window($sformatf("N=1 P=%0d op %0d lane %0d bits", beats, op, lane_width(lane)), 64,
                     low);
      expect_true(low == 0, $sformatf("N=1 P=%0d: in_tready low in %0d cycles", beats, low));
      if (low > worst) worst = low;
      wait_quiet();
    end
    $display("performance N=1: worst in_tready low count %0d cycles over P=1..8 (target 0)", worst);
    final_check();
  endtask

  task test_perf_n32();
    int worst = 0;
    out_mon.mode = 0;
    in_drv.gap_percent = 0;
    for (int beats = 1; beats <= MAX_BEATS; beats++) begin
      int low;
      int op = (beats + 2) % 6;
      int lane = (beats + 1) % 3;
      chunk_t data;
      if (beats > 1) begin
        write_expect(job_reg(1, REG_JOB_CTRL), 32'h0, 0, "disable");
        wait_quiet();
      end
      setup_job(1, 8, 4, 32, beats, op, lane);
      perf_beats = 0;
      for (int c = 0; c < 3; c++) begin
        for (int r = 0; r < 32; r++) begin
          make_chunk(800 + c * 32 + r, 0, lane, data);
          send_part(1, 2, c % 2, r, data, beats);
        end
      end
      measure_window(
          $sformatf("N=32 P=%0d op %0d lane %0d bits, one slot version", beats, op, lane_width(lane)
          ), 96, low);
      expect_true(low == 0, $sformatf("N=32 P=%0d: in_tready low in %0d cycles", beats, low));
      if (low > worst) worst = low;
      wait_quiet();
    end
    $display("performance N=32: worst in_tready low count %0d cycles over P=1..8 (target 0)",
             worst);
    final_check();
  endtask

  task test_latency();
    int worst = 0;
    out_mon.mode = 0;
    for (int beats = 1; beats <= MAX_BEATS; beats++) begin
      for (int workers = 1; workers <= 2; workers++) begin
        chunk_t data;
        frb_reduce_tb_packet pkt;
        int latency;
        int op = (beats + workers) % 6;
        if (beats > 1 || workers > 1) begin
          write_expect(job_reg(2, REG_JOB_CTRL), 32'h0, 0, "disable");
          wait_quiet();
        end
        setup_job(2, 20, 4, workers, beats, op, LANE_16);
        if (workers == 2) begin
          make_chunk(900 + beats, 0, LANE_16, data);
          send_part(2, 1, 0, 0, data, beats);
        end
        wait_in_idle();
        wait_quiet();
        make_chunk(910 + beats, 0, LANE_16, data);
        send_part(2, 1, 0, workers - 1, data, beats);
        wait_in_idle();
        next_output(pkt);
        if (pkt == null) continue;
        latency = int'(pkt.valid_at - last_in_at);
        $display(
            "[%0d] latency N=%0d P=%0d op %0d: last beat taken at %0d, RESULT header valid at %0d: %0d cycles",
            now(), workers, beats, op, last_in_at, pkt.valid_at, latency);
        expect_true(latency <= 10, $sformatf(
                    "result latency %0d cycles at N=%0d P=%0d, limit 10", latency, workers, beats));
        if (latency > worst) worst = latency;
      end
    end
    $display("performance: worst result latency %0d cycles (limit 10)", worst);
    final_check();
  endtask
endclass
