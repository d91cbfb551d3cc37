// Random and performance tests, and the test list

class frb_cc_tb_tests extends frb_cc_tb_corner;
  bit background_stop;
  int background_running;
  int active[$];
  longint unsent_cap;
  int disables;
  int refused_writes;
  int storms;
  int near_grant_doorbells;

  // Latency sweep: cycles the flow stays quiet after a grant, the step
  // between doorbells, and the offsets met so far
  localparam int LATENCY_QUIET = 32;
  localparam int LATENCY_STRIDE = 39;
  int sweep_high;
  int sweep_latency[];
  bit sweep_seen[];
  int sweep_left;
  int sweep_judged;
  int sweep_late;
  longint sweep_earliest;

  // Pairs of doorbells: bytes of each, offsets of the first from the tick,
  // gaps to the second, and tries at one offset and gap
  localparam int PAIR_BYTES = 100;
  localparam int PAIR_HIGH = 40;
  localparam int PAIR_LOW = -16;
  localparam int PAIR_OFFSETS = PAIR_HIGH - PAIR_LOW + 1;
  localparam int PAIR_GAPS = 3;
  localparam int PAIR_TRIES = 4;
  localparam int PAIR_FLOWS = 2;
  int pair_single;

  // Runs of doorbells of one flow: counts of 2 to 8 and one long run, gaps
  // s of 1 to 8 cycles, offsets d of the first doorbell from the tick, six
  // blocks of K and mode, tries at one combination, and the cycles a run
  // may take beyond its last doorbell
  localparam int RUNS_LONG = 64;
  localparam int RUNS_COUNTS = 8;
  localparam int RUNS_GAPS = 8;
  localparam int RUNS_HIGH = 12;
  localparam int RUNS_LOW = -8;
  localparam int RUNS_OFFSETS = RUNS_HIGH - RUNS_LOW + 1;
  localparam int RUNS_BLOCKS = 6;
  localparam int RUNS_TRIES = 3;
  localparam int RUNS_WAIT = 2000;
  localparam int RUNS_LIMIT = 24;
  int runs_latency[RUNS_BLOCKS][RUNS_COUNTS][RUNS_GAPS][RUNS_OFFSETS];
  bit runs_seen[RUNS_BLOCKS][RUNS_COUNTS][RUNS_GAPS][RUNS_OFFSETS];
  int runs_judged[RUNS_BLOCKS];
  int runs_mss[RUNS_BLOCKS];
  int runs_busy_reads;
  int runs_moved;
  int runs_stretched;

  // Age refresh of the disabled flows: single doorbells with the first x
  // cycles before a disabled flow's tick slot for x from 4 down to -5, runs
  // of six doorbells two cycles apart for x from 6 down to -4, the slots a
  // period that each kind takes, and the time within which every disabled
  // flow was seen to get an age refresh (2^17 cycles, at PERIOD 10 in the
  // periods whose number is a multiple of 128)
  localparam int AGE_BLOCKS = 2;
  localparam int AGE_SINGLE_HIGH = 4;
  localparam int AGE_SINGLES = 10;
  localparam int AGE_RUN_HIGH = 6;
  localparam int AGE_COMBOS = AGE_SINGLES + 11;
  localparam int AGE_RUN = 6;
  localparam int AGE_GAP = 2;
  localparam int AGE_SINGLE_SLOTS = 7;
  localparam int AGE_RUN_SLOTS = 3;
  localparam int AGE_SPAN_BITS = 17;
  int age_window[AGE_BLOCKS];
  int age_judged[AGE_BLOCKS][AGE_COMBOS];
  int age_low[AGE_BLOCKS][AGE_COMBOS];
  int age_high[AGE_BLOCKS][AGE_COMBOS];
  longint age_high_period[AGE_BLOCKS][AGE_COMBOS];
  int age_raised[AGE_BLOCKS][AGE_COMBOS];
  int age_flow[AGE_BLOCKS][AGE_COMBOS];
  int age_latencies[AGE_BLOCKS][AGE_COMBOS][$];

  // Doorbells behind a pass of their own flow: offsets d of the pass's
  // first event from the tick, gaps g of a pair, lags c from a read's setup
  // to its doorbell, kinds of sample (each doorbell of a pair, the doorbell
  // after a STATE_UNSENT or a FLOW_STATUS read), blocks of K and mode, and
  // tries at one combination. The lags start one cycle before the setup,
  // because the ports do not show when the engine takes a read.
  localparam int BEHIND_HIGH = 16;
  localparam int BEHIND_LOW = 6;
  localparam int BEHIND_OFFSETS = BEHIND_HIGH - BEHIND_LOW + 1;
  localparam int BEHIND_GAPS = 6;
  localparam int BEHIND_LAG_LOW = -1;
  localparam int BEHIND_LAGS = 6;
  localparam int BEHIND_STEPS = BEHIND_GAPS > BEHIND_LAGS ? BEHIND_GAPS : BEHIND_LAGS;
  localparam int BEHIND_KINDS = 4;
  localparam int BEHIND_PLANS = 3;
  localparam int BEHIND_BLOCKS = 8;
  localparam int BEHIND_TRIES = 3;
  localparam int BEHIND_WAIT = 2000;
  localparam int BEHIND_LIMIT = 24;
  int behind_latency[BEHIND_BLOCKS][BEHIND_KINDS][BEHIND_STEPS][BEHIND_OFFSETS];
  bit behind_seen[BEHIND_BLOCKS][BEHIND_KINDS][BEHIND_STEPS][BEHIND_OFFSETS];
  int behind_judged[BEHIND_BLOCKS];
  int behind_planned[BEHIND_BLOCKS];
  int behind_mss[BEHIND_BLOCKS];
  int behind_worst[BEHIND_BLOCKS][BEHIND_KINDS];
  string behind_worst_detail[BEHIND_BLOCKS][BEHIND_KINDS];
  int behind_shown[BEHIND_BLOCKS];
  int behind_single;
  int behind_moved;

  function new(virtual frb_cc_tb_if vif);
    super.new(vif);
  endfunction

  // Unsent bytes that a flow can clear in about 20,000 cycles at its maximum
  function longint cap(int f);
    frb_cc_tb_flow fl = score.flow[f];
    return min2(unsent_cap, fl.max_rate * 20000 / TOKEN_ONE + fl.mss);
  endfunction

  function int pick_active();
    return active[$urandom_range(active.size() - 1)];
  endfunction

  function int random_mss();
    case ($urandom_range(5))
      0: return 64;
      1: return 9216;
      2: return $urandom_range(256, 64);
      default: return $urandom_range(9216, 64);
    endcase
  endfunction

  // Global parameters, written while every flow is disabled
  task random_parameters();
    longint rate_min = $urandom_range(99) < 20 ? $urandom_range(16, 1) : $urandom_range('h400, 'h40);
    set_param(REG_PERIOD, $urandom_range(11, 10));
    set_param(REG_LINE_RATE, 'hFFFFF);
    set_param(REG_RATE_MIN, rate_min);
    set_param(REG_LINE_RATE, $urandom_range(99) < 30 ? $urandom_range('hFFFFF, 'h40000) : 'hFFFFF);
    set_param(REG_BURST, $urandom_range(99) < 30 ? $urandom_range(4096, 64) : $urandom_range(65535, 4096));
    set_param(REG_RATE_AI, $urandom_range('h4000));
    set_param(REG_RATE_HAI, $urandom_range('h10000));
    set_param(REG_RATE_INIT, $urandom_range('hFFFFF, 1));
    set_param(REG_ALPHA_SHIFT, $urandom_range(10, 1));
    set_param(REG_RECOVERY_STEPS, $urandom_range(6, 1));
    set_param(REG_BYTE_SHIFT, $urandom_range(18, 8));
    set_param(REG_HOLD_TICKS, $urandom_range(4, 1));
    set_param(REG_IRQ_ENABLE, $urandom_range(7));
  endtask

  task random_flow(int f);
    int paths = $urandom_range(4, 1);
    longint least = paths * score.get(REG_RATE_MIN);
    longint max_rate = $urandom_range(99) < 20 ? least + $urandom_range(2000) :
        $urandom_range('hFFFFF, 'h8000);
    bit fixed = $urandom_range(1);
    int mss = random_mss();

    // Keep a grant of each path within about 4,000 cycles of tokens
    longint slowest = longint'(paths) * mss * TOKEN_ONE / 4000;
    if (max_rate < least) max_rate = least;
    if (max_rate < slowest) max_rate = slowest;
    $display("[%0d] flow %0d: K = %0d, %s, MSS %0d, maximum %0d", now(), f, paths,
             fixed ? "fixed rate" : "DCQCN", mss, max_rate);
    start_flow(f, paths, fixed, mss, max_rate);
  endtask

  // ------------------------------------------------------------------
  // Background traffic
  // ------------------------------------------------------------------

  task doorbell_process();
    while (!background_stop) begin
      int f;
      frb_cc_tb_flow fl;
      longint bytes;
      cycles($urandom_range(40, 1));
      f = pick_active();
      fl = score.flow[f];
      if (!fl.enabled || fl.unsent() > cap(f)) continue;
      case ($urandom_range(9))
        0: bytes = $urandom_range(10, 1);
        1, 2: bytes = $urandom_range(60000, 1);
        default: bytes = $urandom_range(3 * fl.mss, 1);
      endcase
      doorbell(f, min2(bytes, cap(f) - fl.unsent() + fl.mss));
    end
    background_running--;
  endtask

  // Doorbells that land a few cycles after a grant of their flow
  task near_grant_process();
    longint seen = score.grants_shown;
    while (!background_stop) begin
      cycles(1);
      if (score.grants_shown == seen) continue;
      seen = score.grants_shown;
      if ($urandom_range(99) < 15 && db.queue.size() < 4) begin
        int f = score.last_grant_flow;
        if (score.flow[f].enabled && score.flow[f].unsent() < cap(f)) begin
          doorbell(f, $urandom_range(2 * score.flow[f].mss, 1), now() + $urandom_range(6));
          near_grant_doorbells++;
        end
      end
    end
    background_running--;
  endtask

  // Storms of feedback, some of them close to the flow's tick
  task feedback_process();
    while (!background_stop) begin
      int f = pick_active();
      int count = $urandom_range(20, 1);
      bit near_tick = $urandom_range(2) == 0;
      longint at;
      cycles($urandom_range(900, 50));
      if (background_stop) break;
      at = near_tick ? score.next_tick(f, now() + 10) - $urandom_range(4) : -1;
      storms++;
      for (int i = 0; i < count; i++) begin
        int roll = $urandom_range(99);
        int kind = roll < 55 ? 1 : roll < 80 ? 2 : roll < 92 ? 3 : 0;
        int p = $urandom_range(99) < 90 ? $urandom_range(score.flow[f].paths - 1) : $urandom_range(3);
        feedback(f, p, kind, i == 0 ? at : -1);
      end
    end
    background_running--;
  endtask

  task sink_process();
    while (!background_stop) begin
      cycles($urandom_range(3000, 400));
      sink.mode = $urandom_range(2);
      sink.ready_percent = $urandom_range(90, 10);
      if ($urandom_range(5) == 0) begin
        sink.stall = 1;
        cycles($urandom_range(600, 100));
        sink.stall = 0;
      end
    end
    background_running--;
  endtask

  // Reads, refused writes, parameter changes, and disable and enable
  task apb_process();
    while (!background_stop) begin
      int f = pick_active();
      logic [31:0] data;
      cycles($urandom_range(500, 50));
      if (background_stop) break;
      case ($urandom_range(7))
        0: begin
          read_state(f, $urandom_range(3), REG_STATE_UNSENT + 12'(4 * $urandom_range(7)), data);
        end
        1: begin
          if (score.flow[f].enabled) begin
            write_expect(flow_reg(f, REG_FLOW_CONFIG), config_word(1, 0, 64), 1,
                         "FLOW_CONFIG of an enabled flow");
            refused_writes++;
          end
        end
        2: begin
          if (score.any_enabled()) begin
            write_expect(REG_PERIOD, 12, 1, "PERIOD with flows enabled");
            refused_writes++;
          end
          write_expect(REG_HOLD_TICKS, 0, 1, "HOLD_TICKS of zero");
          write_expect(REG_BYTE_SHIFT, 25, 1, "BYTE_SHIFT of 25");
          refused_writes += 2;
        end
        3: begin
          write_expect(REG_RATE_AI, $urandom_range('h4000), 0, "RATE_AI in traffic");
          write_expect(REG_RATE_HAI, $urandom_range('h10000), 0, "RATE_HAI in traffic");
          write_expect(REG_ALPHA_SHIFT, $urandom_range(10, 1), 0, "ALPHA_SHIFT in traffic");
        end
        4: begin
          write_expect(REG_RECOVERY_STEPS, $urandom_range(14, 1), 0, "RECOVERY_STEPS in traffic");
          write_expect(REG_BYTE_SHIFT, $urandom_range(24, 6), 0, "BYTE_SHIFT in traffic");
          write_expect(REG_HOLD_TICKS, $urandom_range(4, 1), 0, "HOLD_TICKS in traffic");
          write_expect(REG_RATE_INIT, $urandom_range('hFFFFF, 1), 0, "RATE_INIT in traffic");
        end
        5: begin
          if (score.flow[f].enabled) begin
            disable_flow(f);
            disables++;
            cycles($urandom_range(300));
            wait_not_busy(f, 20000);
            if (background_stop) continue;
            if ($urandom_range(1)) random_flow(f);
            else enable(f);
          end
        end
        6: begin
          read_value(REG_IRQ_STATUS, data);
          write_expect(REG_IRQ_STATUS, data & 32'($urandom_range(7)), 0, "IRQ_STATUS clear");
        end
        default: begin
          for (int i = 0; i < 10; i++) read_value(REG_CNT_DOORBELLS + 12'(4 * i), data);
        end
      endcase
    end
    background_running--;
  endtask

  task start_background();
    background_stop = 0;
    background_running = 5;
    fork
      doorbell_process();
      near_grant_process();
      feedback_process();
      sink_process();
      apb_process();
    join_none
  endtask

  task stop_background();
    background_stop = 1;
    while (background_running > 0) cycles(1);
    sink.mode = 0;
    sink.stall = 0;
  endtask

  // Speed up recovery so that the slowest flows drain, then wait for it
  task drain_round();
    $display("[%0d] draining %0d bytes", now(), score.bytes_left());
    wait_streams_idle();
    set_param(REG_RATE_AI, 'h10000);
    set_param(REG_RATE_HAI, 'h40000);
    set_param(REG_RECOVERY_STEPS, 1);
    set_param(REG_HOLD_TICKS, 1);
    wait_drained(300000);
  endtask

  task test_random();
    int rounds = 3;
    int reset_round = $urandom_range(rounds - 1);
    db.gap_percent = 30;
    fb.gap_percent = 30;
    unsent_cap = 150000;
    for (int round = 0; round < rounds; round++) begin
      int count = $urandom_range(16, 4);
      int ids[$];
      for (int f = 0; f < FLOWS; f++) ids.push_back(f);
      ids.shuffle();
      active.delete();
      $display("[%0d] round %0d with %0d flows", now(), round, count);
      random_parameters();
      for (int i = 0; i < count; i++) begin
        active.push_back(ids[i]);
        random_flow(ids[i]);
      end
      start_background();
      cycles($urandom_range(25000, 15000));
      // Reset with doorbells, feedback and grants in flight, and a doorbell
      // and a read in its first cycle
      if (round == reset_round) begin
        stop_background();
        sink.stall = 1;
        cycles($urandom_range(60, 20));
        // Doorbells of one flow pass the pipeline one at a time, so these
        // back up in the engine's doorbell queue
        for (int i = 0; i < 12; i++) begin
          doorbell(active[0], $urandom_range(5000, 1));
          feedback(pick_active(), 0, $urandom_range(3, 1));
        end
        cycles($urandom_range(8, 4));
        $display("[%0d] reset under traffic, %0d bytes ungranted", now(), score.bytes_left());
        assert_reset();
        sink.stall = 0;
        doorbell(active[0], 100, 0);
        release_reset($urandom_range(5, 1));
        read_expect(REG_ID, ID_VALUE, '1, "ID read in cycle 0");
        cycles(16);
        read_expect(REG_CNT_DOORBELL_DROPS, 1, '1, "doorbell of cycle 0 dropped");
        read_expect(flow_reg(active[0], REG_FLOW_STATUS), 0, '1, "flow disabled after reset");
        sink.mode = 0;
        continue;
      end
      stop_background();
      drain_round();
      foreach (active[i]) if (score.flow[active[i]].enabled) disable_flow(active[i]);
      foreach (active[i]) wait_not_busy(active[i], 20000);
    end
    $display("[%0d] random: %0d storms, %0d disables, %0d refused writes, %0d doorbells near grants, %0d grants with a later doorbell inside the window D",
             now(), storms, disables, refused_writes, near_grant_doorbells, score.window_choices);
    final_check();
  endtask

  // ------------------------------------------------------------------
  // Performance
  // ------------------------------------------------------------------

  // Grants with TIME in a window of the given length from now on
  task measure(int length, output longint grants);
    score.window_low = now();
    score.window_high = now() + length;
    score.window_grants = 0;
    wait_until(score.window_high + 40);
    grants = score.window_grants;
  endtask

  // Sixteen ready flows at the top rate with MSS 64, doorbells and feedback
  // every eight cycles
  task test_perf_many();
    longint grants;
    int window = 8000;
    real rate;
    for (int f = 0; f < 16; f++) begin
      start_flow(f, f % 4 + 1, 1, 64, 'hFFFFF);
      doorbell(f, 16384);
    end
    wait_streams_idle();
    background_stop = 0;
    background_running = 1;
    fork
      begin
        for (int i = 0; !background_stop; i++) begin
          doorbell(i % 16, 512, now() + 8);
          feedback((i * 5) % 16, 0, 1 + i % 2, now() + 4);
          cycles(8);
        end
        background_running--;
      end
    join_none
    cycles(500);
    measure(window, grants);
    rate = real'(grants) / window;
    $display("[%0d] perf many flows: %0d grants in %0d cycles, %0.3f a cycle (limit 0.5)", now(),
             grants, window, rate);
    for (int f = 0; f < 16; f++)
      expect_true(score.flow[f].unsent() > 0, $sformatf("flow %0d ran out of bytes", f));
    expect_true(grants * 2 >= window, $sformatf(
                "%0d grants in %0d cycles, below one every two cycles", grants, window));
    stop_background();
    final_check();
  endtask

  // One flow alone at K = 4 and at K = 1
  task test_perf_one();
    longint grants;
    int window = 8000;
    for (int round = 0; round < 2; round++) begin
      int paths = round == 0 ? 4 : 1;
      // All bytes go in before the window, so that no doorbell pass of the
      // flow takes a slot while it is measured
      start_flow(0, paths, 1, 64, 'hFFFFF);
      doorbell(0, 64 * 2000);
      wait_streams_idle();
      cycles(100);
      measure(window, grants);
      expect_true(score.flow[0].unsent() > 0, "flow 0 ran out of bytes in the window");
      $display("[%0d] perf one flow, K = %0d: %0d grants in %0d cycles, one every %0.2f cycles (limit 8)",
               now(), paths, grants, window, real'(window) / grants);
      expect_true(grants * 8 >= window, $sformatf(
                  "K = %0d: %0d grants in %0d cycles, below one every eight cycles", paths, grants, window));
      wait_drained();
      disable_flow(0);
      wait_not_busy(0);
    end
    final_check();
  endtask

  // Keep every flow's unsent bytes above two segments and above what it
  // sends in 300 cycles, with doorbells of twice that. Each doorbell pass
  // takes one of the flow's own slots, so they are kept rare.
  task feeder_process();
    while (!background_stop) begin
      for (int f = 0; f < FLOWS && !background_stop; f++) begin
        frb_cc_tb_flow fl = score.flow[f];
        longint low = max2(2 * fl.mss, fl.max_rate * 300 / TOKEN_ONE);
        if (fl.enabled && fl.unsent() < low && db.queue.size() < 8) doorbell(f, 2 * low);
        if (f % 8 == 7) cycles(1);
      end
    end
    background_running--;
  endtask

  // Every flow with four paths at mixed rates, paced over 100,000 cycles
  task test_perf_pacing();
    int window = 100000;
    longint grants;
    real demand = 0;
    real worst_share = 2;
    real flow_peak = 0;
    int mss_choices[4] = '{1024, 2048, 4096, 9216};
    set_param(REG_BURST, 16384);
    for (int f = 0; f < FLOWS; f++) begin
      int mss = f < 2 ? 2048 : mss_choices[$urandom_range(3)];
      real need = f < 2 ? 0.12 : 0.0005 + 0.0035 * $urandom_range(1000) / 1000.0;
      longint max_rate = longint'(need * mss * 4096);
      real grants_per_cycle = real'(max_rate) / (mss * 4096.0);
      demand += grants_per_cycle;
      if (grants_per_cycle > flow_peak) flow_peak = grants_per_cycle;
      start_flow(f, 4, 1, mss, max_rate);
    end
    $display("[%0d] pacing: flows need %0.4f grants a cycle together (limit 0.5), at most %0.4f each (limit 0.125)",
             now(), demand, flow_peak);
    expect_true(demand < 0.5 && flow_peak <= 0.125, "pacing load outside its definition");
    background_stop = 0;
    background_running = 1;
    fork
      feeder_process();
    join_none
    cycles(2000);

    // The slowest path grants about every 8,000 cycles, so every path's
    // window has closed 10,000 cycles after the last one opened
    score.path_window = window;
    measure(window + 10000, grants);
    for (int f = 0; f < FLOWS; f++) begin
      frb_cc_tb_flow fl = score.flow[f];
      for (int p = 0; p < PATHS; p++) begin
        real expected = real'(fl.rate) * window / 4096.0;
        real got = real'(fl.window_bytes[p]);
        if (got / expected < worst_share) worst_share = got / expected;
        expect_true(got >= 0.99 * expected, $sformatf(
                    "flow %0d path %0d granted %0.0f bytes in %0d cycles, below 99%% of %0.0f",
                    f, p, got, window, expected));
      end
    end
    begin
      longint tightest = -1;
      int tight_flow = 0;
      for (int f = 0; f < FLOWS; f++)
        if (tightest < 0 || score.flow[f].worst_margin < tightest) begin
          tightest = score.flow[f].worst_margin;
          tight_flow = f;
        end
      $display("[%0d] pacing: %0d grants in %0d cycles, lowest path share %0.4f of rate x interval (limit 0.99), least room under the bound %0d bytes (flow %0d)",
               now(), grants, window + 10000, worst_share, tightest / TOKEN_ONE, tight_flow);
    end
    stop_background();
    final_check();
  endtask

  // Offset d of a doorbell taken in cycle t from the tick of flow f, from
  // the sweep's highest offset down to T less than it
  function int tick_distance(int f, longint t);
    int d = int'(score.next_tick(f, t) - t);
    return d > sweep_high ? d - (1 << score.period_bits()) : d;
  endfunction

  // One doorbell of flow f due in cycle at, with the engine idle: its
  // latency goes to the offset of the cycle in which it was taken
  task latency_sample(int f, longint at, output bit done);
    longint count = score.latency_samples;
    longint taken;
    int index;
    doorbell(f, $urandom_range(64, 1), at);
    while (score.latency_samples == count && now() < at + 2000) cycles(1);
    done = score.latency_samples != count;
    if (!done) begin
      expect_true(0, $sformatf("flow %0d: no grant within 2000 cycles of a doorbell due in cycle %0d",
                               f, at));
      return;
    end

    // The handshake cycle, not the planned one, gives the offset
    taken = score.latency_from[f];
    if (taken != at) sweep_late++;
    index = sweep_high - tick_distance(f, taken);
    if (!sweep_seen[index]) sweep_left--;
    if (!sweep_seen[index] || score.latency_last > sweep_latency[index])
      sweep_latency[index] = int'(score.latency_last);
    sweep_seen[index] = 1;
    sweep_judged++;

    // Let the grant leave and the flow go quiet
    while (vif.gr_tvalid === 1'b1) cycles(1);
    expect_true(score.flow[f].unsent() == 0, $sformatf(
                "flow %0d: %0d bytes left after the grant of a one-segment doorbell", f,
                score.flow[f].unsent()));
    sweep_earliest = now() + LATENCY_QUIET;
    if (sweep_judged % 1024 == 0)
      $display("[%0d] latency sweep: %0d doorbells, %0d offsets left", now(), sweep_judged,
               sweep_left);
  endtask

  // One flow alone with full tokens takes a doorbell at every offset from
  // its own tick over one period, each with the engine idle before it.
  // Offsets run from T - 65 down to -64, so every residue is met once.
  task latency_sweep(int f, int paths, bit fixed, output int over, output int worst,
                     output int worst_offset);
    int period = 1 << score.period_bits();
    string mode = fixed ? "fixed rate" : "DCQCN";
    longint origin;
    longint fill;
    bit done = 1;
    sweep_high = period - 65;
    sweep_latency = new[period];
    sweep_seen = new[period];
    sweep_left = period;
    sweep_judged = 0;
    sweep_late = 0;
    over = 0;
    worst = 0;
    worst_offset = 0;
    start_flow(f, paths, fixed, 64, 'hFFFFF);

    // Fill the tokens to BURST
    fill = (score.get(REG_BURST) * TOKEN_ONE + score.flow[f].rate - 1) / score.flow[f].rate;
    cycles(int'(fill) + 16);
    $display("[%0d] latency sweep: flow %0d alone, K = %0d, %s, %0d offsets from its tick",
             now(), f, paths, mode, period);

    // Step by an odd number of cycles, which meets every residue of the
    // period once, and skip the steps that a slow grant leaves too close
    origin = now() + 2;
    sweep_earliest = origin;
    for (int step = 0; step < period && done; step++) begin
      longint at = origin + longint'(LATENCY_STRIDE) * step;
      if (at < sweep_earliest || sweep_seen[sweep_high - tick_distance(f, at)]) continue;
      latency_sample(f, at, done);
    end

    // Take the skipped offsets at the first chance
    while (sweep_left > 0 && done) begin
      longint at = sweep_earliest;
      while (sweep_seen[sweep_high - tick_distance(f, at)]) at++;
      latency_sample(f, at, done);
    end

    // Runs of equal latency, from the highest offset down
    for (int i = 0; i < period;) begin
      int j = i;
      string note = sweep_latency[i] > 24 ? ", above 24" : "";
      string range = $sformatf("%0d", sweep_high - i);
      while (j + 1 < period && sweep_seen[j + 1] == sweep_seen[i] &&
             sweep_latency[j + 1] == sweep_latency[i])
        j++;
      if (j > i) range = $sformatf("%0d to %0d", sweep_high - i, sweep_high - j);
      if (sweep_seen[i])
        $display("[%0d] latency K = %0d, %s: d %s: %0d cycles%s", now(), paths, mode, range,
                 sweep_latency[i], note);
      else
        $display("[%0d] latency K = %0d, %s: d %s not met", now(), paths, mode, range);
      i = j + 1;
    end

    // Worst and misses of the sweep
    for (int i = 0; i < period; i++) begin
      if (!sweep_seen[i]) continue;
      if (sweep_latency[i] > 24) over++;
      if (sweep_latency[i] > worst) begin
        worst = sweep_latency[i];
        worst_offset = sweep_high - i;
      end
    end
    $display("[%0d] latency K = %0d, %s: worst %0d cycles at d = %0d over %0d doorbells, %0d offsets above 24, %0d doorbells taken after their planned cycle",
             now(), paths, mode, worst, worst_offset, sweep_judged, over, sweep_late);
    expect_true(sweep_left == 0, $sformatf("K = %0d, %s: %0d offsets from the tick not met", paths,
                                           mode, sweep_left));
    disable_flow(f);
    wait_not_busy(f);
  endtask

  // Doorbell taken to its first grant on gr_tvalid, engine idle
  task test_latency();
    int samples = 40;
    int sweeps = 5;
    int sweep_flow[5] = '{0, 21, 42, 63, 53};
    int sweep_paths[5] = '{1, 4, 2, 3, 4};
    bit sweep_fixed[5] = '{1, 1, 1, 1, 0};
    int sweep_over[5];
    int sweep_worst[5];
    int sweep_worst_offset[5];
    longint swept = 0;
    int worst = 0;
    score.lateness_limit = LATENESS_LIMIT;

    // Eight flows, doorbells kept 32 cycles away from their flow's tick
    for (int f = 0; f < 8; f++) start_flow(f * 8 + 1, f % 4 + 1, f % 2, 1024, 'hFFFFF);
    cycles(200);
    for (int i = 0; i < samples; i++) begin
      int f = ($urandom_range(7)) * 8 + 1;
      longint tick = score.next_tick(f, now());
      longint count = score.latency_samples;
      if (tick - now() < 40) wait_until(tick + 32);
      doorbell(f, $urandom_range(1024, 1));
      while (score.latency_samples == count) cycles(1);
      cycles(150);
    end
    $display("[%0d] latency: worst %0d cycles over %0d doorbells away from the tick (limit 24)",
             now(), score.latency_worst, score.latency_samples);
    expect_true(score.latency_samples == samples, $sformatf(
                "%0d latency samples from %0d doorbells", score.latency_samples, samples));
    expect_true(score.latency_worst <= 24, $sformatf(
                "grant latency %0d cycles away from the tick, above 24", score.latency_worst));
    for (int f = 0; f < 8; f++) disable_flow(f * 8 + 1);
    for (int f = 0; f < 8; f++) wait_not_busy(f * 8 + 1);

    // One flow alone at every offset from its tick
    for (int i = 0; i < sweeps; i++) begin
      latency_sweep(sweep_flow[i], sweep_paths[i], sweep_fixed[i], sweep_over[i], sweep_worst[i],
                    sweep_worst_offset[i]);
      swept += sweep_judged;
      if (sweep_worst[i] > worst) worst = sweep_worst[i];
    end
    $display("[%0d] latency: worst %0d cycles over %0d doorbells at every offset from the tick, %0d doorbells in all (limit 24)",
             now(), worst, swept, score.latency_samples);
    final_check();

    // Judge the sweeps after the final check, because a failed check stops
    // the run in Verilator
    expect_true(swept >= sweeps * (1 << score.period_bits()) &&
                score.latency_samples == samples + swept, $sformatf(
                "%0d latency samples, %0d of them from the sweeps, expected %0d and at least %0d",
                score.latency_samples, swept, samples + swept,
                sweeps * (1 << score.period_bits())));
    for (int i = 0; i < sweeps; i++)
      expect_true(sweep_over[i] == 0, $sformatf(
                  "K = %0d, %s: grant latency above 24 cycles at %0d offsets from the tick, worst %0d cycles at d = %0d",
                  sweep_paths[i], sweep_fixed[i] ? "fixed rate" : "DCQCN", sweep_over[i],
                  sweep_worst[i], sweep_worst_offset[i]));
  endtask

  function int pair_gap(int index);
    return index == 2 ? 4 : index + 1;
  endfunction

  function int pair_gap_index(longint gap);
    for (int i = 0; i < PAIR_GAPS; i++) if (pair_gap(i) == gap) return i;
    return -1;
  endfunction

  // Two doorbells of flow f, the first due in cycle at and the second gap
  // cycles after it, with the engine idle. Gives the handshake cycles of
  // both and the latency from the first to the flow's first grant.
  task pair_sample(int f, longint at, int gap, output bit done, output longint first,
                   output longint second, output int latency);
    frb_cc_tb_flow fl = score.flow[f];
    longint count = score.latency_samples;
    longint granted = fl.granted;
    longint grants = fl.grants;
    longint least;
    longint most;
    done = 0;
    first = -1;
    second = -1;
    latency = -1;
    doorbell(f, PAIR_BYTES, at);
    doorbell(f, PAIR_BYTES, at + gap);
    while (score.latency_samples == count && now() < at + 2000) cycles(1);
    if (score.latency_samples == count) begin
      expect_true(0, $sformatf("flow %0d: no grant within 2000 cycles of a doorbell pair due in cycle %0d",
                               f, at));
      return;
    end
    latency = int'(score.latency_last);
    first = score.latency_from[f];

    // Wait for both doorbells' bytes to be granted and the grants to leave
    while ((!db.idle() || fl.unsent() > 0 || vif.gr_tvalid === 1'b1) && now() < at + 4000) cycles(1);
    second = fl.door_cycle[fl.door_cycle.size() - 1];
    expect_true(fl.unsent() == 0 && fl.granted - granted == 2 * PAIR_BYTES, $sformatf(
                "flow %0d: pair due in cycle %0d granted %0d bytes, %0d left, expected %0d", f, at,
                fl.granted - granted, fl.unsent(), 2 * PAIR_BYTES));
    if (fl.grants - grants == 1) pair_single++;
    cycles(LATENCY_QUIET);

    // The model must leave no byte of the flow unsent in any history
    least = longint'(frb_cc_model_unsent(f, 32'(now()), 0));
    most = longint'(frb_cc_model_unsent(f, 32'(now()), 1));
    expect_true(least == 0 && most == 0, $sformatf(
                "flow %0d: model holds %0d to %0d bytes unsent after the grants of a pair due in cycle %0d",
                f, least, most, at));
    done = 1;
  endtask

  // Two doorbells of one flow alone, taken near its tick a few cycles
  // apart, at K = 1 and 4 with full tokens
  task test_latency_pair();
    int pair_flow[PAIR_FLOWS] = '{9, 46};
    int pair_paths[PAIR_FLOWS] = '{1, 4};
    int latency[PAIR_FLOWS][PAIR_GAPS][PAIR_OFFSETS];
    bit seen[PAIR_FLOWS][PAIR_GAPS][PAIR_OFFSETS];
    int tries[PAIR_GAPS][PAIR_OFFSETS];
    int worst[PAIR_FLOWS][PAIR_GAPS];
    int worst_offset[PAIR_FLOWS][PAIR_GAPS];
    int over[PAIR_FLOWS][PAIR_GAPS];
    int planned = PAIR_FLOWS * PAIR_GAPS * PAIR_OFFSETS;
    int judged = 0;
    int pairs = 0;
    int moved = 0;
    int overall = 0;
    bit done = 1;
    score.lateness_limit = LATENESS_LIMIT;
    pair_single = 0;
    foreach (seen[k, i, j]) begin
      seen[k][i][j] = 0;
      latency[k][i][j] = 0;
    end

    for (int k = 0; k < PAIR_FLOWS && done; k++) begin
      int f = pair_flow[k];
      int left = PAIR_GAPS * PAIR_OFFSETS;
      longint fill;
      foreach (tries[i, j]) tries[i][j] = 0;
      start_flow(f, pair_paths[k], 1, 1024, 'hFFFFF);

      // Fill the tokens to BURST
      fill = (score.get(REG_BURST) * TOKEN_ONE + score.flow[f].rate - 1) / score.flow[f].rate;
      cycles(int'(fill) + 16);
      $display("[%0d] latency pair: flow %0d alone, K = %0d, fixed rate, MSS 1024, %0d doorbell pairs of %0d bytes planned",
               now(), f, pair_paths[k], left, PAIR_BYTES);

      // Take in each period every pair that still fits after the last one
      while (left > 0 && done) begin
        longint tick = score.next_tick(f, now() + PAIR_HIGH + 2);
        for (int d = PAIR_HIGH; d >= PAIR_LOW && done; d--) begin
          for (int i = 0; i < PAIR_GAPS && done; i++) begin
            longint first;
            longint second;
            int value;
            int offset;
            int gap_index;
            if (seen[k][i][PAIR_HIGH - d] || tries[i][PAIR_HIGH - d] >= PAIR_TRIES ||
                tick - d <= now())
              continue;
            tries[i][PAIR_HIGH - d]++;
            pair_sample(f, tick - d, pair_gap(i), done, first, second, value);
            if (!done) break;
            pairs++;

            // Judge the pair at the offset and gap of its handshakes
            offset = int'(tick - first);
            gap_index = pair_gap_index(second - first);
            if (first != tick - d || second - first != pair_gap(i)) moved++;
            if (offset > PAIR_HIGH || offset < PAIR_LOW || gap_index < 0) continue;
            if (!seen[k][gap_index][PAIR_HIGH - offset]) judged++;
            if (!seen[k][gap_index][PAIR_HIGH - offset] ||
                value > latency[k][gap_index][PAIR_HIGH - offset])
              latency[k][gap_index][PAIR_HIGH - offset] = value;
            seen[k][gap_index][PAIR_HIGH - offset] = 1;
            if (pairs % 32 == 0)
              $display("[%0d] latency pair: %0d pairs, %0d of %0d offsets and gaps judged", now(),
                       pairs, judged, planned);
          end
        end

        // Count what is left to try
        left = 0;
        foreach (tries[i, j]) if (!seen[k][i][j] && tries[i][j] < PAIR_TRIES) left++;
      end

      // Runs of equal latency from the highest offset down, then the worst
      for (int i = 0; i < PAIR_GAPS; i++) begin
        worst[k][i] = 0;
        worst_offset[k][i] = 0;
        over[k][i] = 0;
        for (int j = 0; j < PAIR_OFFSETS;) begin
          int last = j;
          string note = latency[k][i][j] > 24 ? ", above 24" : "";
          string range = $sformatf("%0d", PAIR_HIGH - j);
          while (last + 1 < PAIR_OFFSETS && seen[k][i][last + 1] == seen[k][i][j] &&
                 latency[k][i][last + 1] == latency[k][i][j])
            last++;
          if (last > j) range = $sformatf("%0d to %0d", PAIR_HIGH - j, PAIR_HIGH - last);
          if (seen[k][i][j])
            $display("[%0d] latency pair K = %0d, g = %0d: d %s: %0d cycles%s", now(), pair_paths[k],
                     pair_gap(i), range, latency[k][i][j], note);
          else
            $display("[%0d] latency pair K = %0d, g = %0d: d %s not met", now(), pair_paths[k],
                     pair_gap(i), range);
          j = last + 1;
        end
        for (int j = 0; j < PAIR_OFFSETS; j++) begin
          if (!seen[k][i][j]) continue;
          if (latency[k][i][j] > 24) over[k][i]++;
          if (latency[k][i][j] > worst[k][i]) begin
            worst[k][i] = latency[k][i][j];
            worst_offset[k][i] = PAIR_HIGH - j;
          end
        end
        if (worst[k][i] > overall) overall = worst[k][i];
        $display("[%0d] latency pair K = %0d, g = %0d: worst %0d cycles at d = %0d, %0d offsets above 24",
                 now(), pair_paths[k], pair_gap(i), worst[k][i], worst_offset[k][i], over[k][i]);
      end
      disable_flow(f);
      wait_not_busy(f);
    end
    $display("[%0d] latency pair: worst %0d cycles, %0d of %0d offsets and gaps judged over %0d pairs, %0d pairs taken off their planned cycles, %0d pairs granted in one grant (limit 24)",
             now(), overall, judged, planned, pairs, moved, pair_single);
    final_check();

    // Judge after the final check, because a failed check stops the run in
    // Verilator
    expect_true(judged == planned, $sformatf("%0d of %0d offsets and gaps judged", judged, planned));
    for (int k = 0; k < PAIR_FLOWS; k++)
      for (int i = 0; i < PAIR_GAPS; i++)
        expect_true(over[k][i] == 0, $sformatf(
                    "K = %0d, g = %0d: grant latency above 24 cycles at %0d offsets from the tick, worst %0d cycles at d = %0d",
                    pair_paths[k], pair_gap(i), over[k][i], worst[k][i], worst_offset[k][i]));
  endtask

  // ------------------------------------------------------------------
  // Runs of doorbells of one flow beside its tick and beside the age
  // refresh of the disabled flows
  // ------------------------------------------------------------------

  // Count of doorbells of a run: 2 to 8, then the long run
  function int runs_count(int index);
    return index < RUNS_COUNTS - 1 ? index + 2 : RUNS_LONG;
  endfunction

  function string runs_count_name(int index);
    return index < RUNS_COUNTS - 1 ? $sformatf("n = %0d", index + 2) : $sformatf("run %0d", RUNS_LONG);
  endfunction

  // A string variable, because a choice between two literals is padded
  // to the longer one when printed
  function string runs_mode(bit fixed);
    string mode = "DCQCN";
    if (fixed) mode = "fixed rate";
    return mode;
  endfunction

  // Text padded with blanks to a width, for the summary table
  function string runs_pad(string text, int width);
    string padded = text;
    while (padded.len() < width) padded = {padded, " "};
    return padded;
  endfunction

  // Combination of the age refresh section: single doorbells for the first
  // AGE_SINGLES, runs of AGE_RUN after them, with the offset x of the first
  // doorbell from the disabled flow's tick slot (x cycles before it)
  function bit age_is_run(int combo);
    return combo >= AGE_SINGLES;
  endfunction

  function int age_offset(int combo);
    return age_is_run(combo) ? AGE_RUN_HIGH - (combo - AGE_SINGLES) :
        AGE_SINGLE_HIGH - combo;
  endfunction

  // Doorbells of 1 to 64 bytes of flow f, the first due in cycle at and
  // each next one gap cycles later, with the engine idle before them.
  // Gives the latency from the first doorbell's handshake to the flow's
  // first grant on gr_tvalid, that handshake, the bytes, and whether the
  // first doorbell was taken in its planned cycle. The engine holds
  // db_tready low while its doorbell queue is full, so the later doorbells
  // of a close run are taken as it allows, and a run is judged by its first
  // doorbell's handshake and its planned gap.
  task runs_sample(int f, longint at, int count, int gap, output bit done, output bit exact,
                   output int latency, output longint first, output longint bytes);
    frb_cc_tb_flow fl = score.flow[f];
    longint samples = score.latency_samples;
    longint granted = fl.granted;
    int base = fl.door_cycle.size();
    longint limit = at + longint'(count) * gap + RUNS_WAIT;
    longint least;
    longint most;
    done = 0;
    exact = 0;
    latency = -1;
    first = -1;
    bytes = 0;
    for (int i = 0; i < count; i++) begin
      int size = $urandom_range(64, 1);
      bytes += size;
      doorbell(f, size, at + longint'(i) * gap);
    end
    while (score.latency_samples == samples && now() < limit) cycles(1);
    if (score.latency_samples == samples) begin
      expect_true(0, $sformatf("flow %0d: no grant within %0d cycles of a run of %0d doorbells due in cycle %0d",
                               f, limit - at, count, at));
      return;
    end
    latency = int'(score.latency_last);
    first = score.latency_from[f];

    // Wait for every byte to be granted and the grants to leave
    while ((!db.idle() || fl.unsent() > 0 || vif.gr_tvalid === 1'b1) && now() < limit) cycles(1);
    expect_true(fl.unsent() == 0 && fl.granted - granted == bytes, $sformatf(
                "flow %0d: run of %0d doorbells due in cycle %0d granted %0d bytes, %0d left, expected %0d",
                f, count, at, fl.granted - granted, fl.unsent(), bytes));
    // The driver presents each doorbell in its planned cycle or, when the
    // engine held db_tready low for an earlier one, as soon as that one is
    // taken. The first must be taken in its planned cycle.
    exact = fl.door_cycle.size() == base + count && first == at;
    for (int i = 1; i < count && exact; i++)
      if (fl.door_cycle[base + i] != at + longint'(i) * gap) begin
        runs_stretched++;
        break;
      end
    cycles(LATENCY_QUIET);

    // The model must leave no byte of the flow unsent in any history
    least = longint'(frb_cc_model_unsent(f, 32'(now()), 0));
    most = longint'(frb_cc_model_unsent(f, 32'(now()), 1));
    expect_true(least == 0 && most == 0, $sformatf(
                "flow %0d: model holds %0d to %0d bytes unsent after the grants of a run due in cycle %0d",
                f, least, most, at));
    done = 1;
  endtask

  // After a sample: FLOW_STATUS must show that the engine holds no
  // doorbell, pass or grant of the flow, and the next first doorbell waits
  // until the flow has been quiet for a while and its tokens are back at
  // BURST. The tokens of each path are refilled at Rc, which is at least
  // the share in both modes without feedback.
  task runs_settle(int f, longint bytes, output longint earliest);
    frb_cc_tb_flow fl = score.flow[f];
    logic [31:0] status;
    longint start = now();
    flow_status(f, status);
    while (status[STATUS_BUSY_BIT] && now() - start < 2000) begin
      runs_busy_reads++;
      flow_status(f, status);
    end
    expect_true(!status[STATUS_BUSY_BIT], $sformatf("flow %0d still BUSY %0d cycles after a sample",
                                                    f, now() - start));
    earliest = max2(now() + LATENCY_QUIET,
                    fl.last_grant_time + (bytes * TOKEN_ONE + fl.rate - 1) / fl.rate + 2);
  endtask

  // One flow alone, with its tokens at BURST, takes every run of the plan
  // beside its own tick, one a period, in an order drawn from the seed
  task runs_block(int b, int f, int paths, bit fixed);
    int todo[$];
    int tries[RUNS_COUNTS][RUNS_GAPS][RUNS_OFFSETS];
    int mss = $urandom_range(2000, 256);
    int planned = RUNS_COUNTS * RUNS_GAPS * RUNS_OFFSETS;
    int judged = 0;
    int taken = 0;
    int moved = 0;
    int shown = 0;
    string mode = runs_mode(fixed);
    longint fill;
    longint earliest;
    bit done = 1;
    for (int c = 0; c < RUNS_COUNTS; c++)
      for (int g = 0; g < RUNS_GAPS; g++)
        for (int o = 0; o < RUNS_OFFSETS; o++) begin
          tries[c][g][o] = 0;
          runs_seen[b][c][g][o] = 0;
          runs_latency[b][c][g][o] = 0;
        end
    runs_mss[b] = mss;
    start_flow(f, paths, fixed, mss, 'hFFFFF);

    // Fill the tokens to BURST
    fill = (score.get(REG_BURST) * TOKEN_ONE + score.flow[f].rate - 1) / score.flow[f].rate;
    cycles(int'(fill) + 16);
    for (int i = 0; i < planned; i++) todo.push_back(i);
    todo.shuffle();
    $display("[%0d] latency runs: flow %0d alone, K = %0d, %s, MSS %0d, %0d runs planned, one a period",
             now(), f, paths, mode, mss, planned);
    earliest = now();
    while (todo.size() > 0 && done) begin
      int code = todo.pop_front();
      int o = code % RUNS_OFFSETS;
      int g = (code / RUNS_OFFSETS) % RUNS_GAPS;
      int c = code / (RUNS_OFFSETS * RUNS_GAPS);
      int d = RUNS_HIGH - o;
      longint at = score.next_tick(f, earliest + d) - d;
      longint first;
      longint bytes;
      int latency;
      bit exact;
      runs_sample(f, at, runs_count(c), g + 1, done, exact, latency, first, bytes);
      if (!done) break;
      taken++;
      if (exact) begin
        runs_seen[b][c][g][o] = 1;
        runs_latency[b][c][g][o] = latency;
        judged++;
        if (latency > RUNS_LIMIT && shown < 8) begin
          shown++;
          $display("[%0d] latency runs K = %0d, %s: %s, s = %0d, d = %0d: %0d cycles, above %0d",
                   now(), paths, mode, runs_count_name(c), g + 1, d, latency, RUNS_LIMIT);
        end
      end else begin
        // Judge only the planned cycles; try again in a later period
        moved++;
        tries[c][g][o]++;
        if (tries[c][g][o] < RUNS_TRIES) todo.push_back(code);
      end
      runs_settle(f, bytes, earliest);
      if (taken % 128 == 0)
        $display("[%0d] latency runs K = %0d, %s: %0d of %0d judged, %0d taken off their planned cycles",
                 now(), paths, mode, judged, planned, moved);
    end
    runs_judged[b] = judged;
    runs_moved += moved;
    $display("[%0d] latency runs K = %0d, %s: %0d of %0d judged over %0d runs, %0d taken off their planned cycles",
             now(), paths, mode, judged, planned, taken, moved);
    disable_flow(f);
    wait_not_busy(f);
  endtask

  // One flow alone takes single doorbells and runs of AGE_RUN doorbells
  // AGE_GAP cycles apart with the first x cycles before the tick slot of a
  // disabled flow. Each combination of kind and x keeps its own disabled
  // flow and is taken at that flow's slot in every period of a window
  // longer than 2^AGE_SPAN_BITS cycles, so it meets every age refresh that
  // the flow gets at least once in that time, in whichever period it falls.
  task age_block(int a, int f, int paths, bit fixed);
    int period = 1 << score.period_bits();
    int window = (1 << (AGE_SPAN_BITS - score.period_bits())) + 1;
    int windows = (AGE_SINGLES + AGE_SINGLE_SLOTS - 1) / AGE_SINGLE_SLOTS +
        (AGE_COMBOS - AGE_SINGLES + AGE_RUN_SLOTS - 1) / AGE_RUN_SLOTS;
    string mode = runs_mode(fixed);
    longint fill;
    longint earliest;
    bit done = 1;
    int combo = 0;
    for (int i = 0; i < AGE_COMBOS; i++) begin
      age_judged[a][i] = 0;
      age_low[a][i] = -1;
      age_high[a][i] = -1;
      age_raised[a][i] = 0;
      age_high_period[a][i] = -1;
      age_latencies[a][i].delete();
    end
    age_window[a] = window;
    start_flow(f, paths, fixed, 1024, 'hFFFFF);
    fill = (score.get(REG_BURST) * TOKEN_ONE + score.flow[f].rate - 1) / score.flow[f].rate;
    cycles(int'(fill) + 16);
    $display("[%0d] age refresh: flow %0d alone, K = %0d, %s, %0d combinations in %0d windows of %0d periods",
             now(), f, paths, mode, AGE_COMBOS, windows, window);
    earliest = now();

    // Singles in slots 2^(P - 3) cycles apart, runs twice as far apart
    while (combo < AGE_COMBOS && done) begin
      bit run = age_is_run(combo);
      int slots = run ? AGE_RUN_SLOTS : AGE_SINGLE_SLOTS;
      int step = run ? 16 : 8;
      int first_combo = combo;
      int last_combo = run ? AGE_COMBOS : AGE_SINGLES;
      longint tick = score.next_tick(f, earliest + period / 4);
      string kind = "single doorbells";
      if (run) kind = "runs";
      if (first_combo + slots < last_combo) last_combo = first_combo + slots;
      $display("[%0d] age refresh K = %0d, %s: %s with x from %0d down to %0d, %0d periods from cycle %0d",
               now(), paths, mode, kind, age_offset(first_combo),
               age_offset(last_combo - 1), window, tick);
      for (int p = 0; p < window && done; p++, tick += period) begin
        for (int i = first_combo; i < last_combo && done; i++) begin
          int g = (f + step * (i - first_combo + 1)) % FLOWS;
          longint slot = score.next_tick(g, tick);
          longint at = slot - age_offset(i);
          longint first;
          longint bytes;
          int latency;
          bit exact;
          if (at < earliest) begin
            $display("[%0d] age refresh K = %0d, %s: x = %0d at the slot of flow %0d due in cycle %0d, before the flow is settled in %0d, not judged in this period",
                     now(), paths, mode, age_offset(i), g, at, earliest);
            continue;
          end
          runs_sample(f, at, run ? AGE_RUN : 1, AGE_GAP, done, exact, latency, first, bytes);
          if (!done) break;
          if (exact) begin
            age_judged[a][i]++;
            if (age_low[a][i] < 0 || latency < age_low[a][i]) age_low[a][i] = latency;
            if (latency > age_high[a][i]) begin
              age_high[a][i] = latency;
              age_high_period[a][i] = slot >> score.period_bits();
            end
            age_flow[a][i] = g;
            age_latencies[a][i].push_back(latency);
          end
          runs_settle(f, bytes, earliest);
        end
        if (p % 32 == 31)
          $display("[%0d] age refresh K = %0d, %s: %0d of %0d periods of the window", now(),
                   paths, mode, p + 1, window);
      end
      combo = last_combo;
    end

    // A latency above the combination's least one shows that something
    // took the slot in that period
    for (int i = 0; i < AGE_COMBOS; i++) begin
      string note = "";
      if (age_high[a][i] > RUNS_LIMIT) note = $sformatf(", above %0d", RUNS_LIMIT);
      for (int k = 0; k < age_latencies[a][i].size(); k++)
        if (age_latencies[a][i][k] > age_low[a][i]) age_raised[a][i]++;
      $display("[%0d] age refresh K = %0d, %s: %s, x = %0d (slot of flow %0d): %0d of %0d periods judged, latency %0d to %0d, above its least in %0d periods, highest in period %0d%s",
               now(), paths, mode, age_is_run(i) ? $sformatf("run of %0d, s = %0d", AGE_RUN, AGE_GAP) :
               "single", age_offset(i), age_flow[a][i], age_judged[a][i], window, age_low[a][i],
               age_high[a][i], age_raised[a][i], age_high_period[a][i], note);
    end
    disable_flow(f);
    wait_not_busy(f);
  endtask

  // Runs of doorbells of one flow alone with its tokens at BURST: the first
  // doorbell to the first grant on gr_tvalid, judged against 24 cycles
  task test_latency_runs();
    int block_flow[RUNS_BLOCKS] = '{0, 21, 42, 63, 9, 46};
    int block_paths[RUNS_BLOCKS] = '{1, 2, 3, 4, 1, 4};
    bit block_fixed[RUNS_BLOCKS] = '{1, 1, 1, 1, 0, 0};
    int age_flow_of[AGE_BLOCKS] = '{30, 53};
    int age_paths[AGE_BLOCKS] = '{1, 4};
    int worst[RUNS_BLOCKS][RUNS_COUNTS];
    int worst_gap[RUNS_BLOCKS][RUNS_COUNTS];
    int worst_offset[RUNS_BLOCKS][RUNS_COUNTS];
    int seen_count[RUNS_BLOCKS][RUNS_COUNTS];
    int over[RUNS_BLOCKS][RUNS_COUNTS];
    int block_over[RUNS_BLOCKS];
    int block_worst[RUNS_BLOCKS];
    int age_over[AGE_BLOCKS];
    int age_missing[AGE_BLOCKS];
    int age_worst[AGE_BLOCKS];
    int age_seen_raised = 0;
    int overall = 0;
    score.lateness_limit = LATENESS_LIMIT;
    runs_busy_reads = 0;
    runs_moved = 0;
    runs_stretched = 0;
    set_param(REG_PERIOD, 10);

    // Beside the flow's own tick
    for (int b = 0; b < RUNS_BLOCKS; b++)
      runs_block(b, block_flow[b], block_paths[b], block_fixed[b]);

    // Beside the age refresh of a disabled flow
    for (int a = 0; a < AGE_BLOCKS; a++) age_block(a, age_flow_of[a], age_paths[a], 1);

    // Worst of each count and block
    for (int b = 0; b < RUNS_BLOCKS; b++) begin
      block_over[b] = 0;
      block_worst[b] = 0;
      for (int c = 0; c < RUNS_COUNTS; c++) begin
        worst[b][c] = -1;
        worst_gap[b][c] = 0;
        worst_offset[b][c] = 0;
        seen_count[b][c] = 0;
        over[b][c] = 0;
        for (int g = 0; g < RUNS_GAPS; g++)
          for (int o = 0; o < RUNS_OFFSETS; o++) begin
            if (!runs_seen[b][c][g][o]) continue;
            seen_count[b][c]++;
            if (runs_latency[b][c][g][o] > RUNS_LIMIT) over[b][c]++;
            if (runs_latency[b][c][g][o] > worst[b][c]) begin
              worst[b][c] = runs_latency[b][c][g][o];
              worst_gap[b][c] = g + 1;
              worst_offset[b][c] = RUNS_HIGH - o;
            end
          end
        block_over[b] += over[b][c];
        if (worst[b][c] > block_worst[b]) block_worst[b] = worst[b][c];
        if (worst[b][c] > overall) overall = worst[b][c];
      end
    end

    // Summary table: worst latency by count and K, with its gap s and
    // offset d, then the samples judged and above the limit
    $display("[%0d] latency runs summary: worst cycles from the first doorbell to the first grant (limit %0d), its gap s and offset d = tick - first doorbell, then runs above %0d / runs judged",
             now(), RUNS_LIMIT, RUNS_LIMIT);
    for (int fixed = 1; fixed >= 0; fixed--) begin
      string line = runs_pad("count", 8);
      for (int b = 0; b < RUNS_BLOCKS; b++)
        if (block_fixed[b] == fixed)
          line = {line, " | ", runs_pad($sformatf("K = %0d, %s", block_paths[b],
                                                  runs_mode(fixed)), 22)};
      $display("[%0d] %s", now(), line);
      for (int c = 0; c < RUNS_COUNTS; c++) begin
        line = runs_pad(runs_count_name(c), 8);
        for (int b = 0; b < RUNS_BLOCKS; b++) begin
          if (block_fixed[b] != fixed) continue;
          if (worst[b][c] < 0) line = {line, " | ", runs_pad("none judged", 22)};
          else
            line = {line, " | ", runs_pad($sformatf("%3d s %0d d %3d %3d/%3d", worst[b][c],
                                                    worst_gap[b][c], worst_offset[b][c],
                                                    over[b][c], seen_count[b][c]), 22)};
        end
        $display("[%0d] %s", now(), line);
      end
    end
    for (int b = 0; b < RUNS_BLOCKS; b++)
      for (int c = 0; c < RUNS_COUNTS; c++) begin
        string by_gap = "";
        for (int g = 0; g < RUNS_GAPS; g++) begin
          int most = -1;
          for (int o = 0; o < RUNS_OFFSETS; o++)
            if (runs_seen[b][c][g][o] && runs_latency[b][c][g][o] > most)
              most = runs_latency[b][c][g][o];
          by_gap = {by_gap, $sformatf(" %0d", most)};
        end
        $display("[%0d] latency runs K = %0d, %s, MSS %0d, %s: worst %0d cycles at s = %0d, d = %0d, %0d of %0d samples judged, %0d above %0d, worst for s = 1 to %0d:%s",
                 now(), block_paths[b], runs_mode(block_fixed[b]), runs_mss[b],
                 runs_count_name(c), worst[b][c], worst_gap[b][c], worst_offset[b][c],
                 seen_count[b][c], RUNS_GAPS * RUNS_OFFSETS, over[b][c], RUNS_LIMIT, RUNS_GAPS,
                 by_gap);
      end

    // Age refresh summary
    for (int a = 0; a < AGE_BLOCKS; a++) begin
      age_over[a] = 0;
      age_missing[a] = 0;
      age_worst[a] = 0;
      for (int i = 0; i < AGE_COMBOS; i++) begin
        if (age_judged[a][i] < age_window[a]) age_missing[a]++;
        for (int k = 0; k < age_latencies[a][i].size(); k++)
          if (age_latencies[a][i][k] > RUNS_LIMIT) age_over[a]++;
        if (age_high[a][i] > age_worst[a]) age_worst[a] = age_high[a][i];
        if (age_raised[a][i] > 0) age_seen_raised++;
      end
      if (age_worst[a] > overall) overall = age_worst[a];
      $display("[%0d] age refresh K = %0d, fixed rate: worst %0d cycles, %0d samples above %0d, %0d of %0d combinations judged in every period of their window",
               now(), age_paths[a], age_worst[a], age_over[a], RUNS_LIMIT, AGE_COMBOS - age_missing[a],
               AGE_COMBOS);
    end
    $display("[%0d] age refresh, at K = 1 and 4 in fixed-rate mode only: %0d of %0d combinations had a longer latency in some period than in the others",
             now(), age_seen_raised, AGE_BLOCKS * AGE_COMBOS);
    $display("[%0d] latency runs: worst %0d cycles (limit %0d), %0d samples with the first doorbell taken off its planned cycle, %0d with a later doorbell held by db_tready, %0d FLOW_STATUS reads showed BUSY after a sample",
             now(), overall, RUNS_LIMIT, runs_moved, runs_stretched, runs_busy_reads);
    final_check();

    // Judge after the final check, because a failed check stops the run in
    // Verilator
    for (int b = 0; b < RUNS_BLOCKS; b++) begin
      string worst_list = "";
      for (int c = 0; c < RUNS_COUNTS; c++)
        if (over[b][c] > 0)
          worst_list = {worst_list, $sformatf(" %s: %0d at s = %0d, d = %0d;", runs_count_name(c),
                                              worst[b][c], worst_gap[b][c], worst_offset[b][c])};
      expect_true(runs_judged[b] == RUNS_COUNTS * RUNS_GAPS * RUNS_OFFSETS, $sformatf(
                  "K = %0d, %s: %0d of %0d runs judged", block_paths[b],
                  runs_mode(block_fixed[b]), runs_judged[b],
                  RUNS_COUNTS * RUNS_GAPS * RUNS_OFFSETS));
      expect_true(block_over[b] == 0, $sformatf(
                  "K = %0d, %s: grant latency above %0d cycles in %0d runs, worst%s", block_paths[b],
                  runs_mode(block_fixed[b]), RUNS_LIMIT, block_over[b], worst_list));
    end
    for (int a = 0; a < AGE_BLOCKS; a++) begin
      expect_true(age_missing[a] == 0, $sformatf(
                  "age refresh K = %0d: %0d of %0d combinations not judged in every period of their window",
                  age_paths[a], age_missing[a], AGE_COMBOS));
      expect_true(age_over[a] == 0, $sformatf(
                  "age refresh K = %0d: grant latency above %0d cycles in %0d samples, worst %0d",
                  age_paths[a], RUNS_LIMIT, age_over[a], age_worst[a]));
    end
  endtask

  // ------------------------------------------------------------------
  // Doorbells behind a pass of their own flow near its tick
  // ------------------------------------------------------------------

  function string behind_kind_name(int kind);
    case (kind)
      0: return "D1 of pair";
      1: return "D2 of pair";
      2: return "D after STATE_UNSENT";
      default: return "D after FLOW_STATUS";
    endcase
  endfunction

  // Gaps g of a pair, or lags c of a doorbell behind a read
  function int behind_steps(int kind);
    return kind < 2 ? BEHIND_GAPS : BEHIND_LAGS;
  endfunction

  function int behind_step(int kind, int index);
    return kind < 2 ? index + 1 : index + BEHIND_LAG_LOW;
  endfunction

  function string behind_step_name(int kind);
    string name = "c";
    if (kind < 2) name = "g";
    return name;
  endfunction

  // Cycle t as an offset from the tick
  function string behind_from_tick(longint t, longint tick);
    if (t >= tick) return $sformatf("tick + %0d", t - tick);
    return $sformatf("tick - %0d", tick - t);
  endfunction

  // Keep the latency of a combination, and the stimulus of the block's
  // worst sample of each kind
  function void behind_record(int b, int kind, int step, int o, int latency, string detail);
    if (!behind_seen[b][kind][step][o] || latency > behind_latency[b][kind][step][o])
      behind_latency[b][kind][step][o] = latency;
    behind_seen[b][kind][step][o] = 1;
    if (latency > behind_worst[b][kind]) begin
      behind_worst[b][kind] = latency;
      behind_worst_detail[b][kind] = detail;
    end
    if (latency > BEHIND_LIMIT && behind_shown[b] < 4) begin
      behind_shown[b]++;
      $display("[%0d] latency behind a pass: %s: %s, %0d cycles, above %0d", now(),
               behind_kind_name(kind), detail, latency, BEHIND_LIMIT);
    end
  endfunction

  // Two doorbells of flow f, the first due in cycle at and the second gap
  // cycles after it, with the engine idle and MSS above both, so that each
  // grant takes every unsent byte. Gives the latency of each doorbell from
  // its handshake to the first grant on gr_tvalid that carries one of its
  // bytes, and whether both were taken in their planned cycles.
  task behind_pair(int f, longint at, int gap, longint tick, output bit done, output bit exact,
                   output int first_latency, output int second_latency, output string detail,
                   output longint bytes);
    frb_cc_tb_flow fl = score.flow[f];
    longint samples = score.latency_samples;
    longint granted = fl.granted;
    longint grants = fl.grants;
    longint first_shown;
    longint first_time;
    int base = fl.door_cycle.size();
    int first_bytes = $urandom_range(64, 1);
    int second_bytes = $urandom_range(64, 1);
    longint limit = at + gap + BEHIND_WAIT;
    longint least;
    longint most;
    done = 0;
    exact = 0;
    first_latency = -1;
    second_latency = -1;
    detail = "";
    bytes = first_bytes + second_bytes;

    // Second doorbell's bytes start at the sequence after the first's
    score.watch(f, fl.accepted + first_bytes);
    doorbell(f, first_bytes, at);
    doorbell(f, second_bytes, at + gap);

    // Take the first latency before a later sample of the flow replaces it
    while (score.latency_samples == samples && now() < limit) cycles(1);
    if (score.latency_samples == samples) begin
      expect_true(0, $sformatf("flow %0d: no grant within %0d cycles of a pair due in cycle %0d",
                               f, BEHIND_WAIT, at));
      return;
    end
    first_latency = int'(score.latency_last);
    first_shown = score.latency_from[f] + score.latency_last;
    first_time = fl.last_grant_time;
    exact = score.latency_from[f] == at;

    // Wait for every byte to be granted and the grants to leave
    while ((!db.idle() || fl.unsent() > 0 || score.watch_armed[f] || vif.gr_tvalid === 1'b1) &&
           now() < limit)
      cycles(1);
    expect_true(!score.watch_armed[f] && fl.unsent() == 0 && fl.granted - granted == bytes,
                $sformatf("flow %0d: pair due in cycle %0d granted %0d bytes, %0d left, expected %0d%s",
                          f, at, fl.granted - granted, fl.unsent(), bytes,
                          score.watch_armed[f] ? ", and no grant carried the second doorbell's first byte" : ""));
    exact = exact && fl.door_cycle.size() == base + 2 && fl.door_cycle[base] == at &&
        fl.door_cycle[base + 1] == at + gap && !score.watch_armed[f];
    if (exact) begin
      string split = "both in one grant";
      if (fl.grants - grants != 1) split = $sformatf("in %0d grants", fl.grants - grants);
      second_latency = int'(score.watch_shown[f] - fl.door_cycle[base + 1]);
      detail = $sformatf("D1 of %0d bytes taken in cycle %0d (%s), D2 of %0d bytes in cycle %0d (%s), D1's grant TIME %0d shown in cycle %0d, D2's first byte (SEQUENCE %0d) in the grant with TIME %0d shown in cycle %0d (%s), %s",
                         first_bytes, at, behind_from_tick(at, tick), second_bytes, at + gap,
                         behind_from_tick(at + gap, tick), first_time, first_shown,
                         score.watch_byte[f], score.watch_time[f], score.watch_shown[f],
                         behind_from_tick(score.watch_shown[f], tick), split);
    end
    if (fl.grants - grants == 1) behind_single++;
    cycles(LATENCY_QUIET);

    // The model must leave no byte of the flow unsent in any history
    least = longint'(frb_cc_model_unsent(f, 32'(now()), 0));
    most = longint'(frb_cc_model_unsent(f, 32'(now()), 1));
    expect_true(least == 0 && most == 0, $sformatf(
                "flow %0d: model holds %0d to %0d bytes unsent after the grants of a pair due in cycle %0d",
                f, least, most, at));
    done = 1;
  endtask

  // A read of addr set up in cycle setup and one doorbell of flow f due
  // lag cycles later, with the engine idle. Gives the doorbell's latency to
  // the flow's first grant on gr_tvalid, and whether the read and the
  // doorbell were placed in their planned cycles. The model checks the
  // data that the read returns.
  task behind_read(int f, longint setup, int lag, logic [11:0] addr, longint tick,
                   output bit done, output bit exact, output int latency, output string detail,
                   output longint bytes);
    frb_cc_tb_flow fl = score.flow[f];
    longint samples = score.latency_samples;
    longint granted = fl.granted;
    int base = fl.door_cycle.size();
    longint limit = setup + lag + BEHIND_WAIT;
    longint read_setup;
    longint read_complete;
    logic [31:0] data;
    bit slverr;
    bit completed;
    longint least;
    longint most;
    done = 0;
    exact = 0;
    latency = -1;
    detail = "";
    bytes = $urandom_range(64, 1);

    // Queue the doorbell, then start the read in its planned cycle
    doorbell(f, bytes, setup + lag);
    wait_until(setup);
    apb.transfer(0, addr, '0, 4'h0, data, slverr, completed, read_setup);
    read_complete = now() - 1;
    expect_true(completed && !slverr, $sformatf("flow %0d: read of %03h set up in cycle %0d refused",
                                                f, addr, read_setup));

    // Wait for the grant and for the flow to go quiet
    while ((score.latency_samples == samples || !db.idle() || fl.unsent() > 0 ||
            vif.gr_tvalid === 1'b1) && now() < limit)
      cycles(1);
    if (score.latency_samples == samples) begin
      expect_true(0, $sformatf("flow %0d: no grant within %0d cycles of a doorbell due in cycle %0d behind a read",
                               f, BEHIND_WAIT, setup + lag));
      return;
    end
    latency = int'(score.latency_last);
    expect_true(fl.unsent() == 0 && fl.granted - granted == bytes, $sformatf(
                "flow %0d: doorbell due in cycle %0d behind a read granted %0d bytes, %0d left, expected %0d",
                f, setup + lag, fl.granted - granted, fl.unsent(), bytes));
    exact = read_setup == setup && fl.door_cycle.size() == base + 1 &&
        fl.door_cycle[base] == setup + lag && score.latency_from[f] == setup + lag;
    if (exact)
      detail = $sformatf("read of %03h set up in cycle %0d (%s) and completed in cycle %0d with %08h, D of %0d bytes taken in cycle %0d (%s), its grant TIME %0d shown in cycle %0d (%s)",
                         addr, setup, behind_from_tick(setup, tick), read_complete, data, bytes,
                         setup + lag, behind_from_tick(setup + lag, tick), fl.last_grant_time,
                         setup + lag + latency, behind_from_tick(setup + lag + latency, tick));
    cycles(LATENCY_QUIET);

    // The model must leave no byte of the flow unsent in any history
    least = longint'(frb_cc_model_unsent(f, 32'(now()), 0));
    most = longint'(frb_cc_model_unsent(f, 32'(now()), 1));
    expect_true(least == 0 && most == 0, $sformatf(
                "flow %0d: model holds %0d to %0d bytes unsent after a doorbell due in cycle %0d behind a read",
                f, least, most, setup + lag));
    done = 1;
  endtask

  // One flow alone with its tokens at BURST takes every pair and every read
  // followed by a doorbell of the plan, one beside each of its ticks, in an
  // order drawn from the seed
  task behind_block(int b, int f, int paths, bit fixed);
    int todo[$];
    int tries[BEHIND_PLANS][BEHIND_STEPS][BEHIND_OFFSETS];
    int mss = $urandom_range(2000, 256);
    int judged = 0;
    int taken = 0;
    int moved = 0;
    string mode = runs_mode(fixed);
    longint fill;
    longint earliest;
    bit done = 1;
    foreach (tries[p, s, o]) tries[p][s][o] = 0;
    for (int k = 0; k < BEHIND_KINDS; k++) begin
      behind_worst[b][k] = -1;
      behind_worst_detail[b][k] = "";
      for (int s = 0; s < BEHIND_STEPS; s++)
        for (int o = 0; o < BEHIND_OFFSETS; o++) begin
          behind_seen[b][k][s][o] = 0;
          behind_latency[b][k][s][o] = 0;
        end
    end
    behind_shown[b] = 0;
    behind_mss[b] = mss;
    start_flow(f, paths, fixed, mss, 'hFFFFF);
    write_expect(REG_STATE_SELECT, 32'(f), 0, "STATE_SELECT");

    // Fill the tokens to BURST
    fill = (score.get(REG_BURST) * TOKEN_ONE + score.flow[f].rate - 1) / score.flow[f].rate;
    cycles(int'(fill) + 16);

    // Pairs by gap, then reads of each register by lag, at every offset
    for (int p = 0; p < BEHIND_PLANS; p++)
      for (int s = 0; s < (p == 0 ? BEHIND_GAPS : BEHIND_LAGS); s++)
        for (int o = 0; o < BEHIND_OFFSETS; o++)
          todo.push_back((p * BEHIND_STEPS + s) * BEHIND_OFFSETS + o);
    behind_planned[b] = todo.size();
    todo.shuffle();
    $display("[%0d] latency behind a pass: flow %0d alone, K = %0d, %s, MSS %0d, %0d samples planned, one a period",
             now(), f, paths, mode, mss, behind_planned[b]);
    earliest = now();

    while (todo.size() > 0 && done) begin
      int code = todo.pop_front();
      int o = code % BEHIND_OFFSETS;
      int s = (code / BEHIND_OFFSETS) % BEHIND_STEPS;
      int p = code / (BEHIND_OFFSETS * BEHIND_STEPS);
      int d = BEHIND_HIGH - o;
      longint tick = score.next_tick(f, earliest + d);
      string where = $sformatf("K = %0d, %s, ", paths, mode);
      string detail;
      longint bytes;
      bit exact;
      if (p == 0) begin
        int first_latency;
        int second_latency;
        behind_pair(f, tick - d, s + 1, tick, done, exact, first_latency, second_latency, detail,
                    bytes);
        if (done && exact) begin
          behind_record(b, 0, s, o, first_latency, {where, detail});
          behind_record(b, 1, s, o, second_latency, {where, detail});
        end
      end else begin
        int latency;
        logic [11:0] addr = p == 1 ? REG_STATE_UNSENT : flow_reg(f, REG_FLOW_STATUS);
        behind_read(f, tick - d, s + BEHIND_LAG_LOW, addr, tick, done, exact, latency, detail,
                    bytes);
        if (done && exact) behind_record(b, p + 1, s, o, latency, {where, detail});
      end
      if (!done) break;
      taken++;
      if (exact) begin
        judged++;
      end else begin
        // Judge only the planned cycles; try again at a later tick
        moved++;
        tries[p][s][o]++;
        if (tries[p][s][o] < BEHIND_TRIES) todo.push_back(code);
      end
      runs_settle(f, bytes, earliest);
      if (taken % 32 == 0)
        $display("[%0d] latency behind a pass K = %0d, %s: %0d of %0d judged, %0d taken off their planned cycles",
                 now(), paths, mode, judged, behind_planned[b], moved);
    end
    behind_judged[b] = judged;
    behind_moved += moved;

    // Latency by offset for each kind and gap or lag, from d = 16 down to 6
    for (int k = 0; k < BEHIND_KINDS; k++)
      for (int s = 0; s < behind_steps(k); s++) begin
        string line = "";
        for (int o = 0; o < BEHIND_OFFSETS; o++)
          line = {line, behind_seen[b][k][s][o] ? $sformatf(" %0d", behind_latency[b][k][s][o]) : " -"};
        $display("[%0d] latency behind a pass K = %0d, %s, %s, %s = %0d, d = %0d down to %0d:%s",
                 now(), paths, mode, behind_kind_name(k), behind_step_name(k), behind_step(k, s),
                 BEHIND_HIGH, BEHIND_LOW, line);
      end
    $display("[%0d] latency behind a pass K = %0d, %s: %0d of %0d judged over %0d samples, %0d taken off their planned cycles",
             now(), paths, mode, judged, behind_planned[b], taken, moved);
    disable_flow(f);
    wait_not_busy(f);
  endtask

  // Each doorbell of one flow alone, taken while a pass of the same flow is
  // in flight shortly before its tick, judged from its own handshake to the
  // first grant that carries its bytes
  task test_latency_behind_pass();
    int block_flow[BEHIND_BLOCKS] = '{0, 21, 42, 63, 9, 30, 46, 53};
    int block_paths[BEHIND_BLOCKS] = '{1, 2, 3, 4, 1, 2, 3, 4};
    bit block_fixed[BEHIND_BLOCKS] = '{1, 1, 1, 1, 0, 0, 0, 0};
    int worst_step[BEHIND_BLOCKS][BEHIND_KINDS];
    int worst_offset[BEHIND_BLOCKS][BEHIND_KINDS];
    int seen_count[BEHIND_BLOCKS][BEHIND_KINDS];
    int over[BEHIND_BLOCKS][BEHIND_KINDS];
    int overall = 0;
    int overall_block = 0;
    int overall_kind = 0;
    score.lateness_limit = LATENESS_LIMIT;
    behind_single = 0;
    behind_moved = 0;
    set_param(REG_PERIOD, 12);

    for (int b = 0; b < BEHIND_BLOCKS; b++)
      behind_block(b, block_flow[b], block_paths[b], block_fixed[b]);

    // Worst of each block and kind
    for (int b = 0; b < BEHIND_BLOCKS; b++)
      for (int k = 0; k < BEHIND_KINDS; k++) begin
        worst_step[b][k] = 0;
        worst_offset[b][k] = 0;
        seen_count[b][k] = 0;
        over[b][k] = 0;
        for (int s = 0; s < behind_steps(k); s++)
          for (int o = BEHIND_OFFSETS - 1; o >= 0; o--) begin
            if (!behind_seen[b][k][s][o]) continue;
            seen_count[b][k]++;
            if (behind_latency[b][k][s][o] > BEHIND_LIMIT) over[b][k]++;
            if (behind_latency[b][k][s][o] == behind_worst[b][k] && worst_step[b][k] == 0) begin
              worst_step[b][k] = behind_step(k, s);
              worst_offset[b][k] = BEHIND_HIGH - o;
            end
          end
        if (behind_worst[b][k] > overall) begin
          overall = behind_worst[b][k];
          overall_block = b;
          overall_kind = k;
        end
      end

    // Summary table: worst latency by K, mode and kind, with its gap g or
    // lag c and offset d, then samples above the limit and samples judged
    $display("[%0d] latency behind a pass summary: worst cycles from a doorbell to its first grant (limit %0d), at gap g from D1 or lag c from the read's setup and offset d = tick - D1 or tick - read setup, then samples above %0d / judged",
             now(), BEHIND_LIMIT, BEHIND_LIMIT);
    begin
      string line = runs_pad("block", 18);
      for (int k = 0; k < BEHIND_KINDS; k++) line = {line, " | ", runs_pad(behind_kind_name(k), 22)};
      $display("[%0d] %s", now(), line);
    end
    for (int b = 0; b < BEHIND_BLOCKS; b++) begin
      string line = runs_pad($sformatf("K = %0d, %s", block_paths[b], runs_mode(block_fixed[b])), 18);
      for (int k = 0; k < BEHIND_KINDS; k++) begin
        if (behind_worst[b][k] < 0) line = {line, " | ", runs_pad("none judged", 22)};
        else
          line = {line, " | ", runs_pad($sformatf("%3d %s %2d d %2d %3d/%3d", behind_worst[b][k],
                                                  behind_step_name(k), worst_step[b][k],
                                                  worst_offset[b][k], over[b][k], seen_count[b][k]),
                                        22)};
      end
      $display("[%0d] %s", now(), line);
    end

    // Every combination at each block's worst, and the stimulus of one
    for (int b = 0; b < BEHIND_BLOCKS; b++)
      for (int k = 0; k < BEHIND_KINDS; k++) begin
        string where = "";
        for (int s = 0; s < behind_steps(k); s++)
          for (int o = 0; o < BEHIND_OFFSETS; o++)
            if (behind_seen[b][k][s][o] && behind_latency[b][k][s][o] == behind_worst[b][k])
              where = {where, $sformatf(" %s = %0d, d = %0d;", behind_step_name(k),
                                        behind_step(k, s), BEHIND_HIGH - o)};
        $display("[%0d] latency behind a pass K = %0d, %s, MSS %0d, %s: worst %0d cycles at%s %0d of %0d above %0d",
                 now(), block_paths[b], runs_mode(block_fixed[b]), behind_mss[b],
                 behind_kind_name(k), behind_worst[b][k], where, over[b][k], seen_count[b][k],
                 BEHIND_LIMIT);
        $display("[%0d]   worst sample: %s", now(), behind_worst_detail[b][k]);
      end
    $display("[%0d] latency behind a pass: worst %0d cycles (%s at K = %0d, %s), limit %0d, %0d samples taken off their planned cycles, %0d pairs granted in one grant",
             now(), overall, behind_kind_name(overall_kind), block_paths[overall_block],
             runs_mode(block_fixed[overall_block]), BEHIND_LIMIT, behind_moved, behind_single);
    final_check();

    // Judge the plans complete, then the latencies, after the final check,
    // because a failed check stops the run in Verilator
    for (int b = 0; b < BEHIND_BLOCKS; b++) begin
      expect_true(behind_judged[b] == behind_planned[b], $sformatf(
                  "K = %0d, %s: %0d of %0d samples judged", block_paths[b], runs_mode(block_fixed[b]),
                  behind_judged[b], behind_planned[b]));
      for (int k = 0; k < BEHIND_KINDS; k++)
        expect_true(seen_count[b][k] == behind_steps(k) * BEHIND_OFFSETS, $sformatf(
                    "K = %0d, %s, %s: %0d of %0d combinations judged", block_paths[b],
                    runs_mode(block_fixed[b]), behind_kind_name(k), seen_count[b][k],
                    behind_steps(k) * BEHIND_OFFSETS));
    end
    for (int b = 0; b < BEHIND_BLOCKS; b++)
      for (int k = 0; k < BEHIND_KINDS; k++)
        expect_true(over[b][k] == 0, $sformatf(
                    "K = %0d, %s, %s: grant latency above %0d cycles in %0d of %0d samples, worst %0d cycles at %s = %0d, d = %0d",
                    block_paths[b], runs_mode(block_fixed[b]), behind_kind_name(k), BEHIND_LIMIT,
                    over[b][k], seen_count[b][k], behind_worst[b][k], behind_step_name(k),
                    worst_step[b][k], worst_offset[b][k]));
  endtask

  // ------------------------------------------------------------------
  // Test list
  // ------------------------------------------------------------------

  task run(string name);
    test_name = name;
    start_up();
    $display("[%0d] %s starts", now(), name);
    case (name)
      "cc_smoke": test_smoke();
      "cc_registers": begin
        min_checks = 300;
        test_registers();
      end
      "cc_reset": test_reset();
      "cc_reset_traffic": test_reset_traffic();
      "cc_errors": test_errors();
      "cc_rate_table": test_rate_table();
      "cc_increase": test_increase();
      "cc_feedback_timing": test_feedback_timing();
      "cc_paths_mss": test_paths_mss();
      "cc_last_path": test_last_path();
      "cc_doorbell_window": test_doorbell_window();
      "cc_coupled_limit": test_coupled_limit();
      "cc_disable_timeout": test_disable_timeout();
      "cc_disable_queued": test_disable_queued();
      "cc_disable_window": test_disable_window();
      "cc_queues": test_queues();
      "cc_slow_pacing": test_slow_pacing();
      "cc_param_writes": test_param_writes();
      "cc_disabled_tokens": test_disabled_tokens();
      "cc_long_idle": test_long_idle();
      "cc_random": begin
        min_checks = 2000;
        test_random();
      end
      "cc_perf_many": test_perf_many();
      "cc_perf_one": test_perf_one();
      "cc_perf_pacing": test_perf_pacing();
      "cc_latency": test_latency();
      "cc_latency_pair": test_latency_pair();
      "cc_latency_runs": test_latency_runs();
      "cc_latency_behind_pass": test_latency_behind_pass();
      default: expect_true(0, $sformatf("no test named %s", name));
    endcase
  endtask
endclass
