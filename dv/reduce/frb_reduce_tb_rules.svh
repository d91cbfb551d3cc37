// Directed tests of the slot and walk rules

class frb_reduce_tb_rules extends frb_reduce_tb_directed;
  int walk_slots[JOBS];

  function new(virtual frb_reduce_tb_if vif);
    super.new(vif);
  endfunction

  task read_counters(int accepted, int results, int resends, int duplicates, string what);
    wait_quiet();
    read_counter(0, accepted, {what, ": CNT_ACCEPTED"});
    read_counter(1, results, {what, ": CNT_RESULTS"});
    read_counter(2, resends, {what, ": CNT_RESENDS"});
    read_counter(3, duplicates, {what, ": CNT_DUPLICATES"});
    read_counter(4, 0, {what, ": CNT_MALFORMED"});
    read_counter(5, 0, {what, ": CNT_DISABLED"});
  endtask

  task expect_clean(int job, bit clean, string what);
    read_expect(job_reg(job, REG_JOB_STATUS), {30'd0, clean, 1'b0}, 32'h2, {what, ": CLEAN"});
  endtask

  // ------------------------------------------------------------------
  // CLEAN across overlapping jobs
  // ------------------------------------------------------------------

  task test_clean_overlap();
    chunk_t part[3], next[3], other, want, want_next;
    bit clamped;
    int beats = 2;

    // Share engine slot 5 between job 0 (slots 0 to 7) and job 1 (slots 4 to 11)
    for (int r = 0; r < 3; r++) begin
      make_chunk(1000 + r, 0, LANE_16, part[r]);
      make_chunk(1010 + r, 0, LANE_16, next[r]);
    end
    make_chunk(1020, 0, LANE_8, other);
    want = part[0];
    want_next = next[0];
    for (int r = 1; r < 3; r++) begin
      fold(OP_SUM, LANE_16, beats, part[r], want, clamped);
      fold(OP_SUM, LANE_16, beats, next[r], want_next, clamped);
    end
    write_expect(job_reg(0, REG_JOB_CFG), cfg_word(0, 8, 3, beats), 0, "job 0 JOB_CFG");
    write_expect(job_reg(0, REG_JOB_OP), op_word(OP_SUM, LANE_16), 0, "job 0 JOB_OP");
    write_expect(job_reg(1, REG_JOB_CFG), cfg_word(4, 8, 2, beats), 0, "job 1 JOB_CFG");
    write_expect(job_reg(1, REG_JOB_OP), op_word(OP_MAX_U, LANE_8), 0, "job 1 JOB_OP");

    // Clear job 0, then job 1, whose CLEAR takes CLEAN from job 0
    $display("[%0d] clean overlap: clear job 0, then job 1", now());
    write_expect(job_reg(0, REG_JOB_CTRL), 32'h2, 0, "CLEAR of job 0");
    wait_clear_done(0);
    expect_clean(0, 1, "job 0 after its walk");
    write_expect(job_reg(1, REG_JOB_CTRL), 32'h2, 0, "CLEAR of job 1");
    expect_clean(0, 0, "job 0 once the CLEAR of job 1 is taken");
    wait_clear_done(1);
    expect_clean(1, 1, "job 1 after its walk");
    expect_clean(0, 0, "job 0 after the walk of job 1");

    // Take one part of job 1 on the shared slot, then stop job 1
    $display("[%0d] clean overlap: job 1 takes a part on slot 5", now());
    write_expect(job_reg(1, REG_JOB_CTRL), 32'h1, 0, "enable of job 1");
    send_part(1, 1, 0, 0, other, beats);
    wait_in_idle();
    expect_no_output(30, "job 1's single part");
    write_expect(job_reg(1, REG_JOB_CTRL), 32'h0, 0, "disable of job 1");
    wait_not_busy(1);
    expect_clean(0, 0, "job 0 after job 1 used the shared slot");
    write_expect(job_reg(0, REG_JOB_CTRL), 32'h1, 1, "enable of job 0 while not CLEAN");

    // Clear job 0 so that it runs again, which takes CLEAN from job 1
    write_expect(job_reg(0, REG_JOB_CTRL), 32'h2, 0, "CLEAR of job 0 after job 1 stopped");
    expect_clean(1, 0, "job 1 once the CLEAR of job 0 is taken");
    wait_clear_done(0);
    write_expect(job_reg(1, REG_JOB_CTRL), 32'h1, 1, "enable of job 1 while not CLEAN");
    write_expect(job_reg(0, REG_JOB_CTRL), 32'h1, 0, "enable of job 0 after its CLEAR");
    for (int r = 0; r < 3; r++) send_part(0, 5, 0, r, part[r], beats);
    expect_output(KIND_RESULT, 0, 5, 0, 2, want, beats, "job 0 chunk on the shared slot");
    read_counters(4, 1, 0, 0, "clean overlap, first case");

    // Pause job 0 in mid-chunk, its RESULT to rank 2 lost
    $display("[%0d] clean overlap: job 0 paused in mid-chunk, job 1 cleared", now());
    send_part(0, 5, 1, 0, next[0], beats);
    wait_in_idle();
    expect_no_output(30, "first part of job 0's next chunk");
    write_expect(job_reg(0, REG_JOB_CTRL), 32'h0, 0, "pause of job 0");
    wait_not_busy(0);
    expect_clean(0, 1, "paused job 0");
    write_expect(job_reg(1, REG_JOB_CTRL), 32'h2, 0, "CLEAR of job 1 over paused job 0");
    expect_clean(0, 0, "paused job 0 once the CLEAR of job 1 is taken");
    wait_clear_done(1);
    expect_clean(0, 0, "paused job 0 after the walk of job 1");
    write_expect(job_reg(0, REG_JOB_CTRL), 32'h1, 1, "resume of job 0 while not CLEAN");
    write_expect(job_reg(0, REG_JOB_CTRL), 32'h2, 0, "CLEAR of job 0");
    wait_clear_done(0);
    write_expect(job_reg(0, REG_JOB_CTRL), 32'h1, 0, "enable of job 0 after its CLEAR");

    // Start both versions afresh, so rank 2's resend of chunk 0 is a first part again
    send_part(0, 5, 0, 2, part[2], beats);
    wait_in_idle();
    expect_no_output(30, "rank 2's resend after the CLEAR");
    send_part(0, 5, 0, 0, part[0], beats);
    send_part(0, 5, 0, 1, part[1], beats);
    expect_output(KIND_RESULT, 0, 5, 0, 1, want, beats, "job 0 chunk 0 again after the CLEAR");
    for (int r = 2; r >= 0; r--) send_part(0, 5, 1, r, next[r], beats);
    expect_output(KIND_RESULT, 0, 5, 1, 0, want_next, beats, "job 0 chunk 1 after the CLEAR");
    read_counters(11, 3, 0, 0, "clean overlap, paused case");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // A late copy past its sender's next part, without the order rule
  // ------------------------------------------------------------------

  task expect_slot(int slot, int version, int count, int seen, string what);
    expect_true(frb_reduce_model_slot_count(slot, version) == count && frb_reduce_model_slot_seen(
                slot, version) == seen, $sformatf(
                "%s: model has count %0d seen %0h on slot %0d version %0d, expected %0d and %0h",
                what,
                frb_reduce_model_slot_count(
                    slot, version
                ),
                frb_reduce_model_slot_seen(
                    slot, version
                ),
                slot,
                version,
                count,
                seen
                ));
  endtask

  task test_unordered_restart();
    chunk_t a0, b0, a1, b1, sum0, sum1;
    bit clamped;
    int job = 2;
    int beats = 3;
    int slot = 22;
    make_chunk(1100, 0, LANE_32, a0);
    make_chunk(1101, 0, LANE_32, b0);
    make_chunk(1102, 0, LANE_32, a1);
    make_chunk(1103, 0, LANE_32, b1);
    sum0 = a0;
    fold(OP_SUM, LANE_32, beats, b0, sum0, clamped);
    sum1 = a1;
    fold(OP_SUM, LANE_32, beats, b1, sum1, clamped);
    setup_job(job, 20, 4, 2, beats, OP_SUM, LANE_32);

    // Complete chunk 0 with worker 0's first copy and worker 1's part
    $display("[%0d] unordered: chunk 0 completes, worker 0's second copy held back", now());
    send_part(job, 2, 0, 0, a0, beats);
    send_part(job, 2, 0, 1, b0, beats);
    expect_output(KIND_RESULT, job, 2, 0, 1, sum0, beats, "RESULT of chunk 0");
    read_counters(2, 1, 0, 0, "after chunk 0");

    // Send worker 0's chunk 1 part ahead of its second chunk 0 copy
    send_part(job, 2, 1, 0, a1, beats);
    wait_in_idle();
    expect_no_output(30, "worker 0's chunk 1 part");
    read_counters(3, 1, 0, 0, "after worker 0's chunk 1 part");
    expect_slot(slot, 0, 0, 'h2, "after worker 0's chunk 1 part");

    // Deliver the late copy, which starts version 0 again instead of drawing a RESEND
    $display("[%0d] unordered: worker 0's late chunk 0 copy", now());
    send_part(job, 2, 0, 0, a0, beats);
    wait_in_idle();
    expect_no_output(30, "late copy of worker 0's chunk 0 part");
    read_counters(4, 1, 0, 0, "after the late copy");
    expect_slot(slot, 0, 1, 'h3, "after the late copy");
    expect_slot(slot, 1, 1, 'h0, "after the late copy");

    // Resend worker 1's chunk 0 part, now a duplicate
    send_part(job, 2, 0, 1, b0, beats);
    wait_in_idle();
    expect_no_output(30, "worker 1's resend of chunk 0");
    read_counters(5, 1, 0, 1, "after worker 1's resend");

    // Complete chunk 1, after which worker 0's resend starts version 1 again
    $display("[%0d] unordered: chunk 1, then worker 0 resends its chunk 1 part", now());
    send_part(job, 2, 1, 1, b1, beats);
    expect_output(KIND_RESULT, job, 2, 1, 1, sum1, beats, "RESULT of chunk 1");
    send_part(job, 2, 1, 0, a1, beats);
    wait_in_idle();
    expect_no_output(30, "worker 0's resend of chunk 1");
    read_counters(7, 2, 0, 1, "after worker 0's chunk 1 resend");
    expect_slot(slot, 1, 1, 'h3, "after worker 0's chunk 1 resend");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Order and length of queued CLEAR walks
  // ------------------------------------------------------------------

  // Give the CLEARs back to back, then poll until every walk has ended
  task clear_and_poll(int jobs[$], int order[$], bit together);
    longint given[JOBS];
    longint last_busy[JOBS];
    longint first_done[JOBS];
    bit done[JOBS];
    logic [31:0] status;
    longint start;
    int left;
    apb.back_to_back = 1;
    foreach (jobs[i]) begin
      write_expect(job_reg(jobs[i], REG_JOB_CTRL), 32'h2, 0, $sformatf("CLEAR of job %0d", jobs[i]
                   ));
      given[jobs[i]] = now();
      last_busy[jobs[i]] = -1;
      first_done[jobs[i]] = -1;
      done[jobs[i]] = 0;
    end

    // Poll every job still CLEARING, one read each in turn
    start = now();
    left  = jobs.size();
    while (left > 0 && now() - start < 2000) begin
      foreach (jobs[i]) begin
        int j = jobs[i];
        if (done[j]) continue;
        job_status(j, status);
        if (status[2]) begin
          last_busy[j] = now() - 1;
        end else begin
          first_done[j] = now() - 1;
          done[j] = 1;
          left--;
        end
      end
    end
    apb.back_to_back = 0;
    expect_true(left == 0, $sformatf("%0d walks still running after 2000 cycles", left));

    // Check that the later walks were all queued while the first one ran
    if (together)
      expect_true(last_busy[jobs[0]] >= given[jobs[$]], $sformatf(
                  "walk of job %0d not seen running after the last CLEAR at %0d, so the others did not wait together",
                  jobs[0],
                  given[jobs[$]]
                  ));

    // Check that each walk ran and ended before the next one in order
    foreach (order[i]) begin
      int j = order[i];
      longint begin_bound = i == 0 ? given[j] : first_done[order[i-1]];
      int slots = walk_slots[j];
      $display(
          "[%0d] walk of job %0d (%0d slots): CLEAR at %0d, CLEARING last seen %0d, ended by %0d",
          now(), j, slots, given[j], last_busy[j], first_done[j]);
      if (i > 0) begin
        expect_true(last_busy[j] >= 0, $sformatf("walk order: job %0d never read CLEARING", j));
        expect_true(last_busy[order[i-1]] < first_done[j], $sformatf(
                    "walk order: job %0d ended by %0d, but job %0d was CLEARING at %0d",
                    j,
                    first_done[j],
                    order[i-1],
                    last_busy[order[i-1]]
                    ));
      end
      expect_true(last_busy[j] <= begin_bound + slots + 16, $sformatf(
                  "walk of job %0d (%0d slots) still running at %0d, started by %0d",
                  j,
                  slots,
                  last_busy[j],
                  begin_bound
                  ));
    end
  endtask

  task configure_walk(int job, int base, int count);
    walk_slots[job] = count;
    write_expect(job_reg(job, REG_JOB_CFG), cfg_word(base, count, 2, 1), 0, $sformatf(
                 "JOB_CFG of job %0d", job));
  endtask

  task test_walk_order();
    logic [31:0] status;

    // Clear two jobs in job order
    $display("[%0d] walk order: jobs 3 and 5", now());
    configure_walk(3, 0, 16);
    configure_walk(5, 16, 12);
    clear_and_poll('{3, 5}, '{3, 5}, 0);
    wait_quiet();

    // Clear a long job, then three short ones in the reverse of job order
    $display("[%0d] walk order: job 7, then jobs 2, 1 and 0", now());
    configure_walk(7, 0, 40);
    configure_walk(0, 40, 8);
    configure_walk(1, 48, 8);
    configure_walk(2, 56, 8);
    clear_and_poll('{7, 2, 1, 0}, '{7, 0, 1, 2}, 1);
    wait_quiet();
    for (int j = 0; j < 3; j++) begin
      job_status(j, status);
      expect_true(status[2:0] == 3'b010, $sformatf("job %0d after its walk: status %08h", j, status
                  ));
    end
    read_expect(REG_IRQ_STATUS, 32'h4, 32'h4, "IRQ_STATUS.CLEAR_DONE after the walks");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // CLEAR walks beside another job's traffic at full rate
  // ------------------------------------------------------------------

  task test_walk_beside_traffic();
    int job_a = 0;
    int job_b = 1;
    int job_c = 2;
    int chunks = 32;
    int workers = 32;
    int b_slots = 40;
    int c_slots = 8;
    int b_chunks[6][3] = '{
        '{0, 0, 0},
        '{5, 1, 0},
        '{20, 0, 1},
        '{39, 0, 2},
        '{39, 1, 0},
        '{30, 1, 1}
    };
    chunk_t want[32];
    chunk_t part;
    chunk_t left;
    chunk_t b_part[3];
    chunk_t b_want;
    bit clamped;
    bit done_b, done_c;
    longint given_b, given_c, last_busy_b, last_busy_c, first_done_b, first_done_c;
    longint headers_at_start, headers_b, headers_c;
    bit stream_open_c;
    logic [31:0] status;

    // Leave parts taken on some slots of B and C, so their walks have state to clear
    $display("[%0d] walk beside traffic: partial chunks left on jobs %0d and %0d", now(), job_b,
             job_c);
    make_chunk(1200, 0, LANE_16, left);
    setup_job(job_b, 16, b_slots, 3, 2, OP_SUM, LANE_16);
    send_part(job_b, 0, 0, 0, left, 2);
    send_part(job_b, 20, 0, 1, left, 2);
    send_part(job_b, 39, 0, 2, left, 2);
    send_part(job_b, 5, 1, 0, left, 2);
    send_part(job_b, 5, 1, 1, left, 2);
    setup_job(job_c, 56, c_slots, 2, 1, OP_MAX_U, LANE_8);
    send_part(job_c, 7, 0, 0, left, 1);
    wait_in_idle();
    expect_no_output(30, "partial chunks of jobs B and C");
    write_expect(job_reg(job_b, REG_JOB_CTRL), 32'h0, 0, "disable of job B");
    write_expect(job_reg(job_c, REG_JOB_CTRL), 32'h0, 0, "disable of job C");
    wait_not_busy(job_b);
    wait_not_busy(job_c);

    // Queue job A's whole stream, every chunk on one slot version in turn
    setup_job(job_a, 0, 8, workers, 1, OP_SUM, LANE_32);
    out_mon.mode = 0;
    in_drv.gap_percent = 0;
    next_out = out_mon.received.size();
    headers_at_start = in_headers;
    for (int c = 0; c < chunks; c++) begin
      for (int i = 0; i < workers; i++) begin
        int rank = (i + c) % workers;
        make_chunk(2000 + c * workers + rank, 0, LANE_32, part);
        if (i == 0) want[c] = part;
        else fold(OP_SUM, LANE_32, 1, part, want[c], clamped);
        send_part(job_a, c % 8, (c / 8) % 2, rank, part, 1);
      end
    end
    perf_low = 0;
    perf_beats = 0;
    perf_window = 1;
    $display("[%0d] walk beside traffic: job %0d streams %0d parts, N %0d, P 1", now(), job_a,
             chunks * workers, workers);

    // Give both CLEARs once a few chunks of A have completed
    while (in_headers < headers_at_start + 3 * workers) @(posedge vif.clk);
    apb.back_to_back = 1;
    write_expect(job_reg(job_b, REG_JOB_CTRL), 32'h2, 0, "CLEAR of job B beside A's traffic");
    given_b = now();
    write_expect(job_reg(job_c, REG_JOB_CTRL), 32'h2, 0, "CLEAR of job C behind B");
    given_c = now();
    $display("[%0d] walk beside traffic: CLEAR of B at %0d, of C at %0d, %0d parts of A taken",
             now(), given_b, given_c, in_headers - headers_at_start);

    // Poll both jobs in turn until both walks have ended
    done_b = 0;
    done_c = 0;
    last_busy_b = -1;
    last_busy_c = -1;
    while (!(done_b && done_c) && now() - given_b < 10 * (b_slots + c_slots) + 200) begin
      if (!done_b) begin
        job_status(job_b, status);
        if (status[2]) last_busy_b = now() - 1;
        else begin
          done_b = 1;
          first_done_b = now() - 1;
          headers_b = in_headers - headers_at_start;
        end
      end
      if (!done_c) begin
        job_status(job_c, status);
        if (status[2]) last_busy_c = now() - 1;
        else begin
          done_c = 1;
          first_done_c = now() - 1;
          headers_c = in_headers - headers_at_start;
          stream_open_c = !in_drv.idle();
        end
      end
    end
    apb.back_to_back = 0;
    expect_true(done_b, $sformatf(
                "walk of job B (%0d slots) still CLEARING %0d cycles after its CLEAR",
                b_slots,
                now() - given_b
                ));
    expect_true(done_c, $sformatf(
                "walk of job C (%0d slots) still CLEARING %0d cycles after its CLEAR",
                c_slots,
                now() - given_c
                ));

    // Check each walk against ten cycles a slot, C counted from the read that showed B ended
    if (done_b && done_c) begin
      $display(
          "[%0d] walk of B: CLEAR at %0d, CLEARING last seen %0d, ended by %0d, %0d parts of A taken by then",
          now(), given_b, last_busy_b, first_done_b, headers_b);
      $display(
          "[%0d] walk of C: CLEAR at %0d, CLEARING last seen %0d, ended by %0d, %0d parts of A taken by then",
          now(), given_c, last_busy_c, first_done_c, headers_c);
      expect_true(last_busy_b <= given_b + 10 * b_slots, $sformatf(
                  "walk of job B still running at %0d, %0d cycles after its CLEAR (bound %0d)",
                  last_busy_b,
                  last_busy_b - given_b,
                  10 * b_slots
                  ));
      expect_true(last_busy_c <= first_done_b + 10 * c_slots, $sformatf(
                  "walk of job C still running at %0d, %0d cycles after B's walk ended (bound %0d)",
                  last_busy_c,
                  last_busy_c - first_done_b,
                  10 * c_slots
                  ));
      expect_true(
          last_busy_b < first_done_c, $sformatf(
          "walk of job C ended by %0d, but job B was CLEARING at %0d", first_done_c, last_busy_b));
      expect_true(stream_open_c, $sformatf(
                  "job A's stream ended before the walk of C, so the walks did not run beside it (%0d parts)",
                  headers_c
                  ));
    end

    // Let the stream finish and check that A never waited
    wait_in_idle();
    perf_window = 0;
    $display("[%0d] walk beside traffic: %0d beats of A taken, in_tready low in %0d cycles", now(),
             perf_beats, perf_low);
    expect_true(perf_low == 0, $sformatf("in_tready low in %0d cycles of A's stream", perf_low));
    expect_true(perf_beats == chunks * workers * 2, $sformatf(
                "%0d beats of A taken in the window, expected %0d", perf_beats, chunks * workers * 2
                ));

    // Check every RESULT of A
    for (int c = 0; c < chunks; c++)
      expect_output(KIND_RESULT, job_a, c % 8, (c / 8) % 2, (c + workers - 1) % workers, want[c], 1,
                    $sformatf("job A chunk %0d", c));

    // Check both jobs clean, idle and disabled
    job_status(job_b, status);
    expect_true(status[2:0] == 3'b010, $sformatf("job B after its walk: status %08h", status));
    job_status(job_c, status);
    expect_true(status[2:0] == 3'b010, $sformatf("job C after its walk: status %08h", status));
    read_expect(REG_IRQ_STATUS, 32'h4, 32'h4, "IRQ_STATUS.CLEAR_DONE after the walks");

    // Run chunks on B's slots, the partial ones included, with rank orders that expose stale state
    $display("[%0d] walk beside traffic: chunks on jobs B and C after their walks", now());
    write_expect(job_reg(job_b, REG_JOB_CTRL), 32'h1, 0, "enable of job B after its walk");
    write_expect(job_reg(job_c, REG_JOB_CTRL), 32'h1, 0, "enable of job C after its walk");
    foreach (b_chunks[k]) begin
      int slot = b_chunks[k][0];
      int version = b_chunks[k][1];
      int shift = b_chunks[k][2];
      int last_rank = 0;
      for (int r = 0; r < 3; r++) make_chunk(1300 + k * 8 + r, 0, LANE_16, b_part[r]);
      b_want = b_part[0];
      for (int r = 1; r < 3; r++) fold(OP_SUM, LANE_16, 2, b_part[r], b_want, clamped);
      for (int i = 0; i < 3; i++) begin
        last_rank = (i + shift) % 3;
        send_part(job_b, slot, version, last_rank, b_part[last_rank], 2);
      end
      expect_output(KIND_RESULT, job_b, slot, version, last_rank, b_want, 2, $sformatf(
                    "job B slot %0d version %0d after its walk", slot, version));
    end

    // Complete C's partial slot with the other rank first
    make_chunk(1400, 0, LANE_8, b_part[0]);
    make_chunk(1401, 0, LANE_8, b_part[1]);
    b_want = b_part[0];
    fold(OP_MAX_U, LANE_8, 1, b_part[1], b_want, clamped);
    send_part(job_c, 7, 0, 1, b_part[1], 1);
    send_part(job_c, 7, 0, 0, b_part[0], 1);
    expect_output(KIND_RESULT, job_c, 7, 0, 0, b_want, 1, "job C slot 7 after its walk");
    read_counters(6 + chunks * workers + 3 * $size(b_chunks) + 2, chunks + $size(b_chunks) + 1, 0,
                  0, "walk beside traffic");
    final_check();
  endtask

  // ------------------------------------------------------------------
  // A backlog of P=1 parts on consecutive slots drained after an output stall
  // ------------------------------------------------------------------

  // Bounds, counted from the first cycle T with out_tready high, for N = 8.
  // in_tready is low for at most 10 cycles. The four beats in the egress leave in T to T+3 (4),
  // the RESULT waiting at the accumulator's head takes its header and payload slots (2), its
  // buffer row is freed in the cycle after its last slot (1), the ingress writes the waiting
  // payload beat and raises its registered in_tready (2), and the first credit takes a cycle to
  // reach the accumulator (1). After that the accumulator frees N rows in N + 1 slots and the
  // input fills one row in two cycles, so in_tready must stay high.
  // The backlog is gone 95 cycles after T. At most 32 parts wait in the packet buffer and one
  // in the skid buffer, and at one slot a cycle they shrink by 8/9 - 1/2 = 7/18 parts a cycle,
  // which takes 85 cycles after the restart. A part that completes a chunk later meets an
  // engine with no backlog, so its RESULT header must follow its last beat within the 10-cycle
  // result latency.
  task test_backlog_drain();
    localparam int LOW_BOUND = 10;
    localparam int DRAIN_BOUND = 95;
    localparam int LATENCY_LIMIT = 10;
    localparam int STALL_RUN = 16;
    int job = 3;
    int workers = 8;
    int slots = 32;
    int chunks = 64;
    int parts = chunks * workers;
    chunk_t want[64];
    int completing[64];
    longint last_beat_at[$];
    chunk_t part;
    bit clamped;
    int low_run;
    int first_out;
    longint start;
    longint released;
    longint first_high;
    longint drained_at;
    longint headers_at_start;
    int results_held;
    int low_total;
    int low_late;
    int late_beats;
    int late_cycles;
    int judged;
    int worst;
    int over;

    setup_job(job, 16, slots, workers, 1, OP_SUM, LANE_16);
    out_mon.mode = 0;
    in_drv.gap_percent = 0;
    next_out = out_mon.received.size();
    first_out = next_out;
    headers_at_start = in_headers;

    // Worker r sends its part of chunk t - r in round t, chunk c on slot c mod 32
    out_mon.stall = 1;
    for (int t = 0, p = 0; t < chunks + workers - 1; t++) begin
      for (int r = 0; r < workers; r++) begin
        int c = t - r;
        if (c < 0 || c >= chunks) continue;
        make_chunk(3000 + c * workers + r, 0, LANE_16, part);
        if (r == 0) want[c] = part;
        else fold(OP_SUM, LANE_16, 1, part, want[c], clamped);
        if (r == workers - 1) completing[c] = p;
        send_part(job, c % slots, (c / slots) % 2, r, part, 1);
        p++;
      end
    end
    $display("[%0d] backlog drain: job %0d queues %0d parts, N %0d, P 1, output stalled", now(),
             job, parts, workers);

    // Hold the output until the input has stopped
    low_run = 0;
    start = now();
    while (low_run < STALL_RUN && now() - start < 5000) begin
      @(posedge vif.clk);
      if (vif.in_tvalid === 1'b1 && vif.in_tready === 1'b1 && vif.in_tlast === 1'b1)
        last_beat_at.push_back(now());
      low_run = (vif.in_tready !== 1'b1) ? low_run + 1 : 0;
    end
    results_held = out_mon.received.size() - first_out;
    expect_true(low_run >= STALL_RUN, $sformatf(
                "in_tready never stayed low for %0d cycles behind the stalled output", STALL_RUN));
    $display("[%0d] backlog drain: input stopped with %0d parts taken and %0d RESULTs out", now(),
             in_headers - headers_at_start, results_held);

    // Let the output go and count in_tready low from the first cycle with out_tready high
    out_mon.stall = 0;
    do begin
      @(posedge vif.clk);
      if (vif.in_tvalid === 1'b1 && vif.in_tready === 1'b1 && vif.in_tlast === 1'b1)
        last_beat_at.push_back(now());
    end while (vif.out_tready !== 1'b1);
    released = now();
    low_total = 0;
    low_late = 0;
    late_beats = 0;
    late_cycles = 0;
    first_high = -1;
    while (last_beat_at.size() < parts && now() - released < 20 * parts) begin
      if (vif.in_tready !== 1'b1) begin
        low_total++;
        if (first_high >= 0) low_late++;
      end else if (first_high < 0) begin
        first_high = now();
      end
      if (first_high >= 0 && vif.in_tvalid === 1'b1) begin
        late_cycles++;
        if (vif.in_tready === 1'b1) late_beats++;
      end
      if (vif.in_tvalid === 1'b1 && vif.in_tready === 1'b1 && vif.in_tlast === 1'b1)
        last_beat_at.push_back(now());
      @(posedge vif.clk);
    end
    expect_true(last_beat_at.size() == parts, $sformatf(
                "%0d of %0d parts taken", last_beat_at.size(), parts));
    $display(
        "[%0d] backlog drain: out_tready high at %0d, in_tready low in %0d cycles after it (bound %0d), first high at +%0d",
        now(), released, low_total, LOW_BOUND, first_high - released);
    $display("[%0d] backlog drain: then %0d beats taken in %0d cycles with in_tvalid high", now(),
             late_beats, late_cycles);
    expect_true(low_total <= LOW_BOUND, $sformatf(
                "in_tready low in %0d cycles after out_tready rose, bound %0d", low_total,
                LOW_BOUND));
    expect_true(low_late == 0 && late_beats == late_cycles, $sformatf(
                "in_tready low again in %0d cycles once it had risen, %0d beats in %0d cycles",
                low_late, late_beats, late_cycles));

    // Check every RESULT
    for (int c = 0; c < chunks; c++)
      expect_output(KIND_RESULT, job, c % slots, (c / slots) % 2, workers - 1, want[c], 1,
                    $sformatf("backlog chunk %0d", c));

    // Result latency of the chunks completed after the drain bound, and when it last ran over
    judged = 0;
    worst = 0;
    over = 0;
    drained_at = released;
    for (int c = 0; c < chunks && last_beat_at.size() == parts; c++) begin
      frb_reduce_tb_packet pkt = out_mon.received[first_out+c];
      longint taken = last_beat_at[completing[c]];
      int latency = int'(pkt.valid_at - taken);
      if (taken < released) continue;
      if (latency > LATENCY_LIMIT) drained_at = taken;
      if (taken <= released + DRAIN_BOUND) continue;
      judged++;
      if (latency > worst) worst = latency;
      if (latency > LATENCY_LIMIT) over++;
    end
    $display(
        "[%0d] backlog drain: RESULT latency within %0d cycles from +%0d on; after +%0d, %0d chunks, worst %0d cycles, %0d over",
        now(), LATENCY_LIMIT, drained_at - released, DRAIN_BOUND, judged, worst, over);
    expect_true(judged > chunks / 2 && over == 0, $sformatf(
                "%0d of %0d RESULTs completed more than %0d cycles after the release took over %0d cycles (worst %0d)",
                over, judged, DRAIN_BOUND, LATENCY_LIMIT, worst));
    read_counters(parts, chunks, 0, 0, "backlog drain");
    final_check();
  endtask
endclass
