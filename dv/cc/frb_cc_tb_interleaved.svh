// Doorbells of several flows interleaved at the intake's full rate

typedef struct {
  int id;
  int paths;
  bit fixed;
  int mss;
  longint max_rate;
} frb_cc_tb_interleaved_plan_t;

class frb_cc_tb_interleaved extends frb_cc_tb_window;
  localparam int ROUNDS = 4;
  localparam int RATE_WINDOW = 100000;
  localparam int WINDOW_TAIL = 10000;
  localparam real RATE_SHARE = 0.99;
  localparam int SHOW_LIMIT = 7;
  localparam int TURN_CYCLES = 24;
  localparam int FEED_DEPTH = 4;
  localparam int BACKLOG_CYCLES = 30000;
  localparam int BURSTS = 40;
  localparam int PROGRESS_CYCLES = 10000;
  localparam int REPORT_LIMIT = 8;

  // Round plan
  frb_cc_tb_interleaved_plan_t plans[ROUNDS][$];
  int members[$];
  longint gap_bound;
  longint cap_bytes[FLOWS];

  // Feeder: the pattern of the current segment and the size classes used
  bit feeding;
  bit capped;
  bit feeder_stop;
  bit feeder_done;
  int pattern_kind;
  int pattern[$];
  int pattern_next;
  int last_fed = -1;
  longint size_class[FLOWS][3];

  // Grants of each flow as the monitor has taken them
  bit watched[FLOWS];
  bit monitor_stop;
  bit monitor_done;
  longint seen_grants[FLOWS];
  longint seen_path[FLOWS][PATHS];
  longint seen_bytes[FLOWS];
  longint previous_time[FLOWS];
  longint tokens[FLOWS][PATHS];
  longint stamp[FLOWS][PATHS];
  int door_next[FLOWS];
  bit stalled[FLOWS];

  // Gaps from ready to grant, short grants and the DCQCN pacing bound
  longint gap_samples[FLOWS];
  longint gap_sum[FLOWS];
  longint gap_worst[FLOWS];
  longint gap_worst_time[FLOWS];
  longint gap_over[FLOWS];
  longint stall_count[FLOWS];
  longint short_grants[FLOWS];
  longint pace_bytes[FLOWS][PATHS];
  longint pace_floor[FLOWS][PATHS];
  bit pace_started[FLOWS][PATHS];
  longint pace_over[FLOWS];
  int reported;

  // Backlog of applied bytes while the rate window is open
  bit judging;
  int applied_next[FLOWS];
  longint least_backlog[FLOWS];
  longint thin_cycles[FLOWS];

  // Results kept for the end of the test, so that every round reports
  string failures[$];
  string summary[$];
  longint storm_cycles;
  longint storm_doorbells;
  longint pause_count;
  int judged_paths;
  int unjudged_paths;

  function new(virtual frb_cc_tb_if vif);
    super.new(vif);
  endfunction

  // Record one check of this test; a failure is reported at the end
  function void judge(bit condition, string message);
    checks++;
    if (condition) return;
    failures.push_back(message);
    if (reported < 4 * REPORT_LIMIT) begin
      reported++;
      $display("[%0d] interleaved: check failed: %s", now(), message);
    end
  endfunction

  function string pattern_name(int kind);
    case (kind)
      0: return "f g f g";
      1: return "f g h f g h";
      2: return "every flow in turn";
      default: return "random, no flow twice in a row";
    endcase
  endfunction

  // Bytes a cycle of a flow over all its paths
  function real flow_rate(int f);
    frb_cc_tb_flow fl = score.flow[f];
    return real'(fl.rate) * fl.paths / TOKEN_ONE;
  endfunction

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------

  // Start a segment of one pattern over some or all of the round's flows.
  // A pattern of two or three flows takes those with the least backlog
  // against their cap, so that no flow is left out long enough to run dry.
  function void choose_pattern(int kind);
    int order[$] = members;
    order.shuffle();
    if (capped && kind < 2)
      order.sort() with (real'(score.flow[item].unsent()) / cap_bytes[item]);
    pattern_kind = kind;
    pattern.delete();
    case (kind)
      0: for (int i = 0; i < 2; i++) pattern.push_back(order[i]);
      1: for (int i = 0; i < 3; i++) pattern.push_back(order[i]);
      default: pattern = order;
    endcase
    pattern_next = 0;
  endfunction

  function int next_flow();
    int f;
    if (pattern_kind < 3) begin
      f = pattern[pattern_next];
      pattern_next = (pattern_next + 1) % pattern.size();
      return f;
    end
    do f = members[$urandom_range(members.size() - 1)]; while (f == last_fed);
    return f;
  endfunction

  // Sizes below, at and above the MSS. While the backlog is kept, a flow
  // above its cap takes only small doorbells and one below half of it only
  // whole or large ones, so that its unsent bytes stay between the two.
  function longint next_size(int f);
    frb_cc_tb_flow fl = score.flow[f];
    int kind = $urandom_range(2);
    longint bytes;
    if (capped && fl.unsent() > cap_bytes[f]) begin
      size_class[f][0]++;
      return $urandom_range(max2(1, fl.mss / 8), 1);
    end
    if (capped && fl.unsent() < cap_bytes[f] / 2) kind = $urandom_range(2, 1);
    case (kind)
      0: bytes = $urandom_range(fl.mss - 1, 1);
      1: bytes = fl.mss;
      default: bytes = $urandom_range(3 * fl.mss, fl.mss + 1);
    endcase
    size_class[f][kind]++;
    return bytes;
  endfunction

  // Keep the driver's queue topped up, so db_tvalid stays high while the
  // stream is on
  task feeder_process();
    while (!feeder_stop) begin
      while (feeding && db.queue.size() < FEED_DEPTH) begin
        int f = next_flow();
        doorbell(f, next_size(f));
        last_fed = f;
      end
      cycles(1);
    end
    feeder_done = 1;
  endtask

  // One segment of the stream at the full rate
  task storm(int length, int kind);
    longint start = now();
    int taken = db.sent;
    int stalls = db.stall_cycles;
    choose_pattern(kind);
    feeding = 1;
    cycles(length);
    feeding = 0;
    wait_streams_idle();
    storm_cycles += now() - start;
    storm_doorbells += db.sent - taken;
    $display("[%0d] interleaved: %s over %0d flows for %0d cycles, %0d doorbells taken (%0.3f a cycle), db_tready low in %0d of them",
             now(), pattern_name(kind), pattern.size(), now() - start, db.sent - taken,
             real'(db.sent - taken) / (now() - start), db.stall_cycles - stalls);
  endtask

  // ------------------------------------------------------------------
  // Monitor of every grant of the round's flows
  // ------------------------------------------------------------------

  // Earliest cycle at which the specification makes the flow ready: a
  // doorbell with bytes beyond those granted was taken 8 or more cycles
  // before, a path has tokens, and the previous grant is decided. Gives -1
  // while every accepted byte has been granted.
  function longint ready_time(int f);
    frb_cc_tb_flow fl = score.flow[f];
    longint ready = previous_time[f] + 1;
    longint eligible = -1;
    while (door_next[f] < fl.door_sum.size() && fl.door_sum[door_next[f]] <= seen_bytes[f])
      door_next[f]++;
    if (door_next[f] >= fl.door_sum.size()) return -1;
    ready = max2(ready, fl.door_cycle[door_next[f]] + DB_WINDOW);
    for (int p = 0; p < fl.paths; p++) begin
      longint at = tokens[f][p] >= 0 ? stamp[f][p] :
          stamp[f][p] + (-tokens[f][p] + fl.rate - 1) / fl.rate;
      if (eligible < 0 || at < eligible) eligible = at;
    end
    return max2(ready, eligible);
  endfunction

  function void start_watch(int f);
    frb_cc_tb_flow fl = score.flow[f];
    watched[f] = 1;
    seen_grants[f] = fl.grants;
    seen_bytes[f] = fl.granted;
    previous_time[f] = fl.enable_cycle;
    door_next[f] = 1;
    applied_next[f] = 0;
    stalled[f] = 0;
    gap_samples[f] = 0;
    gap_sum[f] = 0;
    gap_worst[f] = 0;
    gap_worst_time[f] = -1;
    gap_over[f] = 0;
    stall_count[f] = 0;
    short_grants[f] = 0;
    pace_over[f] = 0;
    least_backlog[f] = -1;
    thin_cycles[f] = 0;
    for (int k = 0; k < 3; k++) size_class[f][k] = 0;
    for (int p = 0; p < PATHS; p++) begin
      seen_path[f][p] = fl.path_grants[p];
      tokens[f][p] = 0;
      stamp[f][p] = fl.enable_cycle;
      pace_bytes[f][p] = 0;
      pace_floor[f][p] = 0;
      pace_started[f][p] = 0;
    end
  endfunction

  // The scoreboard checks the pacing bound of fixed-rate flows. A DCQCN
  // flow of this test keeps Rc at its share, so the same bound holds.
  function void pace_check(int f, int p, longint t, longint length);
    frb_cc_tb_flow fl = score.flow[f];
    longint prior = pace_bytes[f][p] * TOKEN_ONE - fl.rate * t;
    longint after;
    longint bound;
    if (!pace_started[f][p] || prior < pace_floor[f][p]) pace_floor[f][p] = prior;
    pace_started[f][p] = 1;
    pace_bytes[f][p] += length;
    after = pace_bytes[f][p] * TOKEN_ONE - fl.rate * t;
    bound = pace_floor[f][p] + fl.rate + (score.get(REG_BURST) + fl.mss) * TOKEN_ONE;
    checks++;
    if (after >= bound) begin
      pace_over[f]++;
      if (reported < 4 * REPORT_LIMIT) begin
        reported++;
        $display("[%0d] interleaved: flow %0d path %0d reaches the pacing bound at TIME %0d by %0d bytes",
                 now(), f, p, t, (after - bound) / TOKEN_ONE + 1);
      end
    end
  endfunction

  // Take a new grant of flow f: judge the time it waited, then follow its
  // tokens and bytes
  function void take_grant(int f);
    frb_cc_tb_flow fl = score.flow[f];
    longint t = fl.last_grant_time;
    longint length = fl.granted - seen_bytes[f];
    longint ready = ready_time(f);
    longint burst = score.get(REG_BURST) * TOKEN_ONE;
    int p = -1;
    for (int q = 0; q < PATHS; q++) if (fl.path_grants[q] != seen_path[f][q]) p = q;
    if (fl.grants != seen_grants[f] + 1 || p < 0 || fl.lost_track) begin
      judge(0, $sformatf("flow %0d: monitor lost count of the grants (%0d seen, %0d made)", f,
                         seen_grants[f], fl.grants));
      watched[f] = 0;
      return;
    end

    if (ready >= 0) begin
      longint gap = t - ready;
      if (gap < 0) gap = 0;
      gap_samples[f]++;
      gap_sum[f] += gap;
      if (gap > gap_worst[f]) begin
        gap_worst[f] = gap;
        gap_worst_time[f] = t;
      end
      checks++;
      if (gap > gap_bound) begin
        gap_over[f]++;
        if (reported < 4 * REPORT_LIMIT) begin
          reported++;
          $display("[%0d] interleaved: flow %0d ready from cycle %0d, granted at TIME %0d, %0d cycles later (bound %0d)",
                   now(), f, ready, t, gap, gap_bound);
        end
      end
    end

    tokens[f][p] = min2(burst, tokens[f][p] + fl.rate * (t - stamp[f][p])) - length * TOKEN_ONE;
    stamp[f][p] = t;
    seen_bytes[f] += length;
    seen_grants[f]++;
    seen_path[f][p]++;
    previous_time[f] = t;
    stalled[f] = 0;
    if (length < fl.mss) short_grants[f]++;
    if (!fl.fixed) pace_check(f, p, t, length);
  endfunction

  // Applied bytes not yet granted, counted from doorbells taken 8 or more
  // cycles ago
  function void follow_backlog(int f);
    frb_cc_tb_flow fl = score.flow[f];
    longint backlog;
    while (applied_next[f] + 1 < fl.door_cycle.size() &&
           fl.door_cycle[applied_next[f] + 1] <= now() - 1 - DB_WINDOW)
      applied_next[f]++;
    backlog = fl.door_sum[applied_next[f]] - fl.granted;
    if (least_backlog[f] < 0 || backlog < least_backlog[f]) least_backlog[f] = backlog;
    if (backlog < longint'(fl.paths + 1) * fl.mss) thin_cycles[f]++;
  endfunction

  // A grant with a TIME by the bound shows at most 7 cycles after it, so a
  // flow that has none by then has waited too long
  task monitor_process();
    while (!monitor_stop) begin
      cycles(1);
      foreach (members[i]) begin
        int f = members[i];
        if (!watched[f]) continue;
        if (score.flow[f].grants != seen_grants[f]) take_grant(f);
        else if (!stalled[f]) begin
          longint ready = ready_time(f);
          if (ready >= 0 && now() > ready + gap_bound + SHOW_LIMIT) begin
            stalled[f] = 1;
            stall_count[f]++;
            if (reported < 4 * REPORT_LIMIT) begin
              reported++;
              $display("[%0d] interleaved: flow %0d ready from cycle %0d has no grant with a TIME up to %0d",
                       now(), f, ready, ready + gap_bound);
            end
          end
        end
        if (judging) follow_backlog(f);
      end
    end
    monitor_done = 1;
  endtask

  // Print each flow's counts every 10,000 cycles
  task progress_process();
    longint next = now() + PROGRESS_CYCLES;
    while (!monitor_stop) begin
      string line = "";
      cycles(1);
      if (now() < next) continue;
      next += PROGRESS_CYCLES;
      foreach (members[i]) begin
        int f = members[i];
        line = {line, $sformatf(" flow %0d: %0d doorbells, %0d grants, worst wait %0d;", f,
                                score.flow[f].door_cycle.size() - 1, score.flow[f].grants,
                                gap_worst[f])};
      end
      $display("[%0d] interleaved:%s", now(), line);
    end
  endtask

  // ------------------------------------------------------------------
  // Rounds
  // ------------------------------------------------------------------

  // Flows of every round, drawn before any traffic so that a design with
  // other timing meets the same flows. Any K, both modes, MSS from 64 to
  // 9,216, each flow needing at most one grant every eight cycles and
  // together 0.35 a cycle at most. M is a multiple of K, so in DCQCN mode
  // the coupled limit leaves no headroom and Rc stays at the share without
  // feedback.
  function void draw_plans(int counts[ROUNDS]);
    int mss_choices[6] = '{64, 256, 1024, 1500, 4096, 9216};
    for (int round = 0; round < ROUNDS; round++) begin
      int ids[$];
      real load = 0.35 / counts[round];
      for (int f = 0; f < FLOWS; f++) ids.push_back(f);
      ids.shuffle();
      plans[round].delete();
      for (int i = 0; i < counts[round]; i++) begin
        frb_cc_tb_interleaved_plan_t plan;
        real grants = load * (0.3 + 0.7 * $urandom_range(1000) / 1000.0);
        plan.id = ids[i];
        plan.paths = $urandom_range(4, 1);
        plan.fixed = i == 0 ? 1 : (i == 1 ? 0 : $urandom_range(1));
        plan.mss = $urandom_range(3) == 0 ? $urandom_range(MSS_MAX, MSS_MIN) : mss_choices[$urandom_range(5)];
        if (grants * plan.mss > 255.0) grants = 255.0 / plan.mss;
        plan.max_rate = longint'(grants * plan.mss * TOKEN_ONE);
        plan.max_rate -= plan.max_rate % plan.paths;
        if (plan.max_rate < plan.paths * score.get(REG_RATE_MIN))
          plan.max_rate = plan.paths * score.get(REG_RATE_MIN);
        plans[round].push_back(plan);
      end
    end
  endfunction

  task start_round(int round);
    members.delete();
    foreach (plans[round][i]) begin
      frb_cc_tb_interleaved_plan_t plan = plans[round][i];
      int f = plan.id;
      members.push_back(f);
      start_flow(f, plan.paths, plan.fixed, plan.mss, plan.max_rate);
      cap_bytes[f] = longint'(flow_rate(f) * BACKLOG_CYCLES) + 4 * plan.mss;
      $display("[%0d] interleaved round %0d: flow %0d, K = %0d, %s, MSS %0d, maximum %0d, Rc %0d a path, %0.4f grants a cycle",
               now(), round, f, plan.paths, runs_mode(plan.fixed), plan.mss,
               plan.max_rate, score.flow[f].rate, flow_rate(f) / plan.mss);
    end
  endtask

  // Rc of every path read back against the share and the model
  task check_round_rates(int round);
    foreach (members[i]) begin
      int f = members[i];
      frb_cc_tb_flow fl = score.flow[f];
      clear_of_tick(f, 160);
      for (int p = 0; p < fl.paths; p++) begin
        logic [31:0] data;
        longint model = longint'(frb_cc_model_expected_rate(f, p, 0));
        read_state(f, p, REG_STATE_RATE_CURRENT, data);
        judge(longint'(data) == fl.rate && model == fl.rate, $sformatf(
              "round %0d: flow %0d path %0d Rc reads %0d, model %0d, share %0d", round, f, p, data,
              model, fl.rate));
      end
    end
  endtask

  // Bytes of each path over its window of 100,000 cycles against Rc
  task judge_windows(int round);
    longint burst = score.get(REG_BURST);
    foreach (members[i]) begin
      int f = members[i];
      frb_cc_tb_flow fl = score.flow[f];
      real expected = real'(fl.rate) * RATE_WINDOW / TOKEN_ONE;
      string line = "";
      judge(thin_cycles[f] == 0, $sformatf(
            "round %0d: flow %0d held under %0d applied bytes in %0d cycles of its window (least %0d), so the stimulus did not keep it backlogged",
            round, f, (fl.paths + 1) * fl.mss, thin_cycles[f], least_backlog[f]));
      for (int p = 0; p < fl.paths; p++) begin
        real got = real'(fl.window_bytes[p]);
        bit closed = fl.window_start[p] >= 0 && fl.window_start[p] + RATE_WINDOW + SHOW_LIMIT < now();
        judge(closed, $sformatf("round %0d: flow %0d path %0d window not closed (opened at %0d)",
                                round, f, p, fl.window_start[p]));

        // A bucket that holds less than the grant latency's worth of Rc
        // loses tokens to waits that the specification allows, so the 99%
        // of the pacing figure is not judged there
        if (fl.rate * TURN_CYCLES > burst * TOKEN_ONE) begin
          unjudged_paths++;
          line = {line, $sformatf(" path %0d %0.4f (not judged, BURST below %0d cycles of Rc);", p,
                                  got / expected, TURN_CYCLES)};
        end else begin
          judge(got >= RATE_SHARE * expected, $sformatf(
                "round %0d: flow %0d path %0d granted %0.0f bytes in %0d cycles, below %0.0f%% of %0.0f",
                round, f, p, got, RATE_WINDOW, 100 * RATE_SHARE, expected));
          judged_paths++;
          line = {line, $sformatf(" path %0d %0.4f;", p, got / expected)};
        end
        judge(got < expected + burst + fl.mss, $sformatf(
              "round %0d: flow %0d path %0d granted %0.0f bytes in %0d cycles, at or above %0.0f + BURST %0d + MSS %0d",
              round, f, p, got, RATE_WINDOW, expected, burst, fl.mss));
      end
      summary.push_back($sformatf("round %0d flow %0d (K = %0d, %s, MSS %0d): window share of Rc x I x 2^-12:%s least applied backlog %0d bytes",
                                  round, f, fl.paths, runs_mode(fl.fixed), fl.mss,
                                  line, least_backlog[f]));
      $display("[%0d] interleaved: %s", now(), summary[$]);
    end
  endtask

  // Wait for the round's flows to grant their bytes
  task drain(int round, string what, longint limit);
    longint start = now();
    bit left = 1;
    while (left && now() - start < limit) begin
      cycles(16);
      left = 0;
      foreach (members[i]) if (score.flow[members[i]].unsent() != 0) left = 1;
    end
    while (vif.gr_tvalid === 1'b1) cycles(1);
    foreach (members[i]) begin
      int f = members[i];
      judge(score.flow[f].unsent() == 0, $sformatf(
            "round %0d: flow %0d still holds %0d bytes %0d cycles after %s", round, f,
            score.flow[f].unsent(), limit, what));
    end
    $display("[%0d] interleaved: round %0d drained after %s in %0d cycles", now(), round, what,
             now() - start);
  endtask

  // Bursts of interleaved doorbells with every size class, each followed
  // by a pause that lets the flows run dry or stops short of it
  task burst_stretch(int round);
    capped = 0;
    for (int b = 0; b < BURSTS; b++) begin
      int count = $urandom_range(40, 8);
      int target = db.sent + count;
      choose_pattern($urandom_range(3));
      feeding = 1;
      while (db.sent + db.queue.size() < target) cycles(1);
      feeding = 0;
      wait_streams_idle();
      pause_count++;
      if (b % 2 == 0) begin
        bit left = 1;
        longint start = now();
        while (left && now() - start < 4 * BACKLOG_CYCLES) begin
          cycles(1);
          left = 0;
          foreach (members[i]) if (score.flow[members[i]].unsent() != 0) left = 1;
        end
        cycles($urandom_range(100));
      end else begin
        cycles($urandom_range(400, 20));
      end
      if (b % 10 == 9)
        $display("[%0d] interleaved round %0d: %0d of %0d bursts", now(), round, b + 1, BURSTS);
    end
  endtask

  task flow_summary(int round);
    foreach (members[i]) begin
      int f = members[i];
      frb_cc_tb_flow fl = score.flow[f];
      string text = $sformatf("round %0d flow %0d (K = %0d, %s, MSS %0d): %0d doorbells (%0d below, %0d at, %0d above MSS), %0d grants (%0d below MSS), %0d bytes, wait from ready to grant mean %0.1f and worst %0d cycles at TIME %0d (bound %0d), %0d grants over the bound, %0d stalls, %0d DCQCN pacing bound hits",
                              round, f, fl.paths, runs_mode(fl.fixed), fl.mss,
                              fl.door_cycle.size() - 1, size_class[f][0], size_class[f][1],
                              size_class[f][2], fl.grants, short_grants[f], fl.granted,
                              gap_samples[f] == 0 ? 0.0 : real'(gap_sum[f]) / gap_samples[f],
                              gap_worst[f], gap_worst_time[f], gap_bound, gap_over[f],
                              stall_count[f], pace_over[f]);
      summary.push_back(text);
      $display("[%0d] interleaved: %s", now(), text);
      judge(gap_over[f] == 0 && stall_count[f] == 0, $sformatf(
            "round %0d: flow %0d waited more than %0d cycles from ready to grant %0d times and stalled %0d times, worst %0d cycles at TIME %0d",
            round, f, gap_bound, gap_over[f], stall_count[f], gap_worst[f], gap_worst_time[f]));
      judge(pace_over[f] == 0, $sformatf("round %0d: flow %0d reached the pacing bound %0d times",
                                         round, f, pace_over[f]));
      judge(gap_samples[f] > 0 && size_class[f][0] > 0 && size_class[f][1] > 0 && size_class[f][2] > 0,
            $sformatf("round %0d: flow %0d judged %0d grants, sizes below, at and above MSS %0d, %0d and %0d times",
                      round, f, gap_samples[f], size_class[f][0], size_class[f][1], size_class[f][2]));
    end
  endtask

  task run_round(int round, int count, int period, int burst);
    longint window_low;
    longint end_at;
    set_param(REG_PERIOD, period);
    set_param(REG_BURST, burst);
    start_round(round);

    // Each other ready flow takes at most one turn before this one in
    // round-robin order, and no turn may take longer than the grant latency
    gap_bound = longint'(TURN_CYCLES) * count;
    $display("[%0d] interleaved round %0d: %0d flows, PERIOD %0d, BURST %0d, wait bound %0d cycles",
             now(), round, count, period, burst, gap_bound);
    foreach (members[i]) start_watch(members[i]);
    monitor_stop = 0;
    monitor_done = 0;
    fork
      monitor_process();
      progress_process();
    join_none

    // Fill every flow to its cap
    foreach (members[i]) begin
      int f = members[i];
      doorbell(f, cap_bytes[f]);
      size_class[f][2]++;
    end
    wait_streams_idle();
    cycles(100);

    // Stream at the full rate with pauses, judged over 100,000 cycles
    window_low = now();
    end_at = window_low + RATE_WINDOW + WINDOW_TAIL;
    score.window_low = window_low;
    score.path_window = RATE_WINDOW;
    judging = 1;
    capped = 1;
    while (now() < end_at) begin
      storm(int'(min2($urandom_range(8000, 2000), max2(end_at - now(), 200))), $urandom_range(3));
      if (now() >= end_at) break;
      pause_count++;
      cycles(int'(min2($urandom_range(3000, 100), max2(end_at - now(), 1))));
    end
    judging = 0;
    judge_windows(round);
    score.path_window = 0;
    check_round_rates(round);
    drain(round, "the rate stretch", 4 * BACKLOG_CYCLES);

    // Bursts with pauses, each flow running dry between some of them
    burst_stretch(round);
    drain(round, "the bursts", 4 * BACKLOG_CYCLES);

    monitor_stop = 1;
    while (!monitor_done) cycles(1);
    flow_summary(round);
    foreach (members[i]) begin
      watched[members[i]] = 0;
      disable_flow(members[i]);
    end
    foreach (members[i]) wait_not_busy(members[i], 2000);
  endtask

  task test_interleaved();
    int counts[ROUNDS] = '{3, 4, 6, 5};
    int periods[ROUNDS] = '{12, 12, 11, 10};
    int bursts[ROUNDS] = '{16384, 4096, 65535, 1024};
    draw_plans(counts);
    feeder_stop = 0;
    feeder_done = 0;
    fork
      feeder_process();
    join_none
    for (int round = 0; round < ROUNDS; round++) run_round(round, counts[round], periods[round], bursts[round]);
    feeder_stop = 1;
    while (!feeder_done) cycles(1);
    $display("[%0d] interleaved: %0d doorbells in %0d cycles of streaming (%0.3f a cycle), %0d pauses, %0d paths judged against 99%% of Rc x I x 2^-12 and %0d not judged",
             now(), storm_doorbells, storm_cycles, real'(storm_doorbells) / storm_cycles, pause_count,
             judged_paths, unjudged_paths);
    foreach (summary[i]) $display("[%0d] interleaved summary: %s", now(), summary[i]);
    final_check();

    // Judge after the final check, because a failed check stops the run in
    // Verilator
    $display("[%0d] interleaved: %0d checks of this test failed", now(), failures.size());
    foreach (failures[i]) expect_true(0, failures[i]);
  endtask

  task run(string name);
    case (name)
      "cc_doorbell_interleaved": begin
        test_name = name;
        start_up();
        $display("[%0d] %s starts", now(), name);
        min_checks = 2000;
        test_interleaved();
      end
      default: super.run(name);
    endcase
  endtask
endclass
