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
endclass
