// Doorbell streams, latency near the top and intake queue corners

typedef struct {
  int grants;
  longint unsent;
  int drops;
  bit after_drop;
  int fits_after_drop;
} frb_cc_tb_history_t;

class frb_cc_tb_stream extends frb_cc_tb_interleaved;
  localparam int HISTORY_LIMIT = 20000;
  localparam int GRANT_GAP = 8;
  localparam int GRANT_LATENCY = 24;
  localparam int BUSY_BOUND = 32;

  // Checks judged after the final check, because a failed check stops the
  // run in Verilator
  bit later_ok[$];
  string later_text[$];

  // Doorbells sent by a case, in the order the driver presents them
  int sent_flow[$];
  longint sent_bytes[$];
  int sent_from;
  int grant_from;

  // Doorbells of one flow taken in a case
  longint door_time[$];
  longint door_bytes[$];
  int door_intake_drops;

  // Histories left by a replay
  frb_cc_tb_history_t outcomes[$];
  frb_cc_tb_history_t next_list[$];
  int next_seen[bit [63:0]];
  int replay_stop;
  int replay_peak;

  function new(virtual frb_cc_tb_if vif);
    super.new(vif);
  endfunction

  function void judge_later(bit ok, string text);
    later_ok.push_back(ok);
    later_text.push_back(text);
    if (!ok) $display("[%0d] %s: check failed, judged at the end: %s", now(), test_name, text);
  endfunction

  function void judge_all();
    foreach (later_ok[i]) expect_true(later_ok[i], later_text[i]);
    later_ok.delete();
    later_text.delete();
  endfunction

  task read_counter(logic [11:0] addr, output longint value);
    logic [31:0] data;
    read_value(addr, data);
    value = longint'(data);
  endtask

  // ------------------------------------------------------------------
  // Doorbells of a case
  // ------------------------------------------------------------------

  function void open_case();
    sent_flow.delete();
    sent_bytes.delete();
    sent_from = score.door_log_cycle.size();
    grant_from = score.grant_log_time.size();
  endfunction

  function void send(int f, longint bytes, longint at = -1);
    sent_flow.push_back(f);
    sent_bytes.push_back(bytes);
    doorbell(f, bytes, at);
  endfunction

  function longint taken_at(int k);
    int index = sent_from + k;
    return index < score.door_log_cycle.size() ? score.door_log_cycle[index] : -1;
  endfunction

  // Every doorbell sent was taken, in the order sent
  function bit case_logged();
    if (score.door_log_cycle.size() != sent_from + sent_flow.size()) return 0;
    foreach (sent_flow[k]) if (score.door_log_flow[sent_from + k] != sent_flow[k]) return 0;
    return 1;
  endfunction

  // Collect the doorbells of flow f that passed the intake, with their bytes
  function void case_doorbells(int f);
    door_time.delete();
    door_bytes.delete();
    door_intake_drops = 0;
    foreach (sent_flow[k]) begin
      int index = sent_from + k;
      if (index >= score.door_log_cycle.size()) break;
      if (sent_flow[k] != f) continue;
      if (score.door_log_fate[index] == 1) begin
        door_intake_drops++;
        continue;
      end
      door_time.push_back(score.door_log_cycle[index]);
      door_bytes.push_back(sent_bytes[k]);
    end
  endfunction

  // ------------------------------------------------------------------
  // Replay of one flow's doorbells and grants
  // ------------------------------------------------------------------

  function bit grant_step(frb_cc_tb_history_t h, longint length, int mss,
                          output frb_cc_tb_history_t next);
    next = h;
    if (h.unsent <= 0 || length != min2(mss, h.unsent)) return 0;
    next.unsent = h.unsent - length;
    next.grants = h.grants + 1;
    return 1;
  endfunction

  // Count a doorbell applied right after a larger one of its flow that was
  // dropped, with or without grants between them
  function frb_cc_tb_history_t door_step(frb_cc_tb_history_t h, longint bytes, longint previous);
    frb_cc_tb_history_t next = h;
    if (bytes == 0 || h.unsent + bytes > TOP) begin
      next.drops++;
      next.after_drop = 1;
    end else begin
      next.unsent = h.unsent + bytes;
      if (h.after_drop && previous > bytes) next.fits_after_drop++;
      next.after_drop = 0;
    end
    return next;
  endfunction

  // Histories that agree on everything but their count of such fits are
  // merged, keeping the least count
  function void keep(frb_cc_tb_history_t h);
    bit [63:0] key = {32'(h.unsent), 16'(h.grants), 15'(h.drops), h.after_drop};
    if (next_seen.exists(key)) begin
      int k = next_seen[key];
      if (h.fits_after_drop < next_list[k].fits_after_drop)
        next_list[k].fits_after_drop = h.fits_after_drop;
      return;
    end
    next_seen[key] = next_list.size();
    next_list.push_back(h);
  endfunction

  // Apply door_time/door_bytes and the grants in seen_time/seen_length in
  // every order that the interface allows. A grant with a TIME at or before
  // a doorbell's take comes before it, one with a TIME of the take + 8 or
  // later comes after it, and one in between may come either side. Each
  // doorbell is checked against the unsent bytes at its place, and each
  // grant must take min(MSS, unsent).
  function void replay(longint start, int mss);
    frb_cc_tb_history_t current[$];
    frb_cc_tb_history_t first;
    int low = 0;
    int high = 0;
    first.grants = 0;
    first.unsent = start;
    first.drops = 0;
    first.after_drop = 0;
    first.fits_after_drop = 0;
    current.push_back(first);
    outcomes.delete();
    replay_stop = -1;
    replay_peak = 1;
    foreach (door_time[i]) begin
      while (low < seen_time.size() && seen_time[low] <= door_time[i]) low++;
      while (high < seen_time.size() && seen_time[high] < door_time[i] + DB_WINDOW) high++;
      next_list.delete();
      next_seen.delete();
      foreach (current[s]) begin
        frb_cc_tb_history_t h = current[s];
        bit ok = h.grants <= high;
        while (ok && h.grants < low) ok = grant_step(h, seen_length[h.grants], mss, h);
        while (ok) begin
          keep(door_step(h, door_bytes[i], i > 0 ? door_bytes[i - 1] : 0));
          if (h.grants >= high) break;
          ok = grant_step(h, seen_length[h.grants], mss, h);
        end
      end
      if (next_list.size() > replay_peak) replay_peak = next_list.size();
      if (next_list.size() == 0 || next_list.size() > HISTORY_LIMIT) begin
        replay_stop = i;
        return;
      end
      current = next_list;
    end

    // Let the remaining grants go
    next_list.delete();
    next_seen.delete();
    foreach (current[s]) begin
      frb_cc_tb_history_t h = current[s];
      bit ok = 1;
      while (ok && h.grants < seen_time.size()) ok = grant_step(h, seen_length[h.grants], mss, h);
      if (ok) keep(h);
    end
    outcomes = next_list;
    if (outcomes.size() == 0) replay_stop = door_time.size();
  endfunction

  function bit outcome_fits(longint unsent, longint drops);
    foreach (outcomes[k]) if (outcomes[k].unsent == unsent && outcomes[k].drops == drops) return 1;
    return 0;
  endfunction

  // Least count of fits right after a drop over every history, or -1
  function int least_fits_after_drop();
    int least = -1;
    foreach (outcomes[k])
      if (least < 0 || outcomes[k].fits_after_drop < least) least = outcomes[k].fits_after_drop;
    return least;
  endfunction

  function string outcome_text();
    longint unsent_low = -1, unsent_high = -1;
    int drops_low = -1, drops_high = -1;
    if (replay_peak > HISTORY_LIMIT) return $sformatf("more than %0d histories", HISTORY_LIMIT);
    if (replay_stop >= 0)
      return $sformatf("no history fits at doorbell %0d of %0d", replay_stop, door_time.size());
    foreach (outcomes[k]) begin
      if (unsent_low < 0 || outcomes[k].unsent < unsent_low) unsent_low = outcomes[k].unsent;
      if (outcomes[k].unsent > unsent_high) unsent_high = outcomes[k].unsent;
      if (drops_low < 0 || outcomes[k].drops < drops_low) drops_low = outcomes[k].drops;
      if (outcomes[k].drops > drops_high) drops_high = outcomes[k].drops;
    end
    return $sformatf("%0d histories, unsent %0d to %0d, drops %0d to %0d", outcomes.size(),
                     unsent_low, unsent_high, drops_low, drops_high);
  endfunction

  // Grants of the case keep their flow's sequence and take MSS or the rest
  function bit grants_in_sequence(longint first_sequence, output longint granted);
    bit ok = 1;
    granted = 0;
    foreach (seen_time[j]) begin
      if (seen_sequence[j] != ((first_sequence + granted) & TOP)) ok = 0;
      granted += seen_length[j];
    end
    return ok;
  endfunction

  // ------------------------------------------------------------------
  // cc_doorbell_overflow_stream
  // ------------------------------------------------------------------

  localparam int STREAM_FLOW = 3;
  localparam int STREAM_MSS = 1500;
  localparam int STREAM_CYCLES = 2400;
  localparam longint STREAM_START = 64'hFFFF_FFFF - 3000;
  localparam longint STREAM_BYTES = 1000;
  localparam int STREAM_BLOCK = 512;
  localparam int STREAM_CASES = 4;

  // Multiples of 500 bytes, like MSS, keep the replay's histories few
  longint mixed_sizes[4] = '{500, 1000, 1500, 2500};
  int stream_done;

  function longint stream_size(bit mixed);
    if (!mixed) return STREAM_BYTES;
    return mixed_sizes[$urandom_range(3)];
  endfunction

  // One flow alone with full tokens takes a doorbell that brings it to
  // 2^32 - 3,001 unsent bytes, then one doorbell in every cycle that
  // db_tready allows, and is disabled once the stream ends
  task stream_case(int paths, bit mixed);
    int f = STREAM_FLOW;
    frb_cc_tb_flow fl = score.flow[f];
    string kind = "1,000-byte";
    string name;
    longint fill, start, window_low, window_high, granted;
    longint doorbells_before, drops_before, doorbells_after, drops_after, drops;
    logic [31:0] status, unsent, sequence_word;
    int in_window = 0;
    int longest_gap = 0;
    int thinnest = -1;
    int thin_blocks = 0;
    bit ordered, fits;

    if (mixed) kind = "mixed";
    name = $sformatf("stream K = %0d, %s doorbells", paths, kind);

    // Start the flow and fill its tokens
    configure(f, paths, 1, STREAM_MSS, 'hFFFFF);
    enable(f);
    fill = (score.get(REG_BURST) * TOKEN_ONE + fl.rate - 1) / fl.rate;
    cycles(int'(fill) + 16);
    write_expect(REG_IRQ_STATUS, 32'h7, 0, "clear IRQ_STATUS");
    read_counter(REG_CNT_DOORBELLS, doorbells_before);
    read_counter(REG_CNT_DOORBELL_DROPS, drops_before);
    $display("[%0d] %s: flow %0d, %0d units a cycle a path, tokens full, stream starts", now(), name, f,
             fl.rate);

    // Offer a doorbell whenever the engine takes one
    open_case();
    send(f, STREAM_START);
    start = now();
    while (now() < start + STREAM_CYCLES) begin
      if (db.queue.size() < 2) send(f, stream_size(mixed));
      cycles(1);
      if ((now() - start) % 800 == 0)
        $display("[%0d] %s: %0d doorbells sent, %0d grants so far", now(), name, sent_flow.size(),
                 fl.grants);
    end
    while (!db.idle()) cycles(1);

    // Stop the flow and read its state
    disable_flow(f);
    wait_not_busy(f, 2000);
    cycles(64);
    read_counter(REG_CNT_DOORBELLS, doorbells_after);
    read_counter(REG_CNT_DOORBELL_DROPS, drops_after);
    read_value(REG_IRQ_STATUS, status);
    read_state(f, 0, REG_STATE_UNSENT, unsent);
    read_value(REG_STATE_SEQUENCE, sequence_word);
    drops = (drops_after - drops_before) & TOP;

    // Replay the stream against the grants seen
    collect_grants(f, grant_from);
    case_doorbells(f);
    if (door_time.size() == 0) begin
      judge_later(0, $sformatf("%s: no doorbell of the stream was taken", name));
      return;
    end
    ordered = grants_in_sequence(0, granted);
    foreach (seen_length[j]) if (seen_length[j] != STREAM_MSS) ordered = 0;
    replay(0, STREAM_MSS);
    fits = replay_stop < 0 && outcome_fits(longint'(unsent), drops);

    // Grant rate from the first doorbell's latency to the stream's end
    window_low = door_time[0] + GRANT_LATENCY;
    window_high = door_time[door_time.size() - 1];
    foreach (seen_time[j]) begin
      if (seen_time[j] >= window_low && seen_time[j] < window_high) in_window++;
      if (j > 0 && seen_time[j] <= window_high && seen_time[j] - seen_time[j - 1] > longest_gap)
        longest_gap = int'(seen_time[j] - seen_time[j - 1]);
    end
    for (longint b = window_low; b + STREAM_BLOCK <= window_high; b += STREAM_BLOCK) begin
      int count = 0;
      foreach (seen_time[j]) if (seen_time[j] >= b && seen_time[j] < b + STREAM_BLOCK) count++;
      if (thinnest < 0 || count < thinnest) thinnest = count;
      if (count * GRANT_GAP < STREAM_BLOCK) thin_blocks++;
    end

    judge_later(case_logged() && door_intake_drops == 0 &&
                doorbells_after - doorbells_before == sent_flow.size(), $sformatf(
                "%s: %0d doorbells sent, CNT_DOORBELLS moved by %0d, %0d dropped at the intake",
                name, sent_flow.size(), doorbells_after - doorbells_before, door_intake_drops));
    judge_later(ordered && longint'(sequence_word) == (granted & TOP), $sformatf(
                "%s: %0d grants, not every one a whole MSS in sequence, or STATE_SEQUENCE %0d against %0d bytes granted",
                name, seen_time.size(), sequence_word, granted));
    judge_later(fits, $sformatf(
                "%s: STATE_UNSENT %0d and %0d drops fit no in-order history of %0d doorbells and %0d grants (%s)",
                name, unsent, drops, door_time.size(), seen_time.size(), outcome_text()));
    judge_later(status[0] == (drops > 0), $sformatf("%s: IRQ_STATUS %08h after %0d drops", name,
                                                    status, drops));
    judge_later(in_window * GRANT_GAP >= window_high - window_low, $sformatf(
                "%s: %0d grants with TIME in the %0d cycles of the stream, below one every %0d cycles",
                name, in_window, window_high - window_low, GRANT_GAP));
    judge_later(thin_blocks == 0, $sformatf(
                "%s: %0d blocks of %0d cycles with fewer than one grant every %0d cycles, thinnest %0d grants",
                name, thin_blocks, STREAM_BLOCK, GRANT_GAP, thinnest));
    if (mixed)
      judge_later(least_fits_after_drop() > 0, $sformatf(
                  "%s: some history has no doorbell applied right after a larger one was dropped", name));
    $display("[%0d] %s: %0d doorbells, %0d dropped (CNT_DOORBELL_DROPS), replay %s, peak %0d histories%s",
             now(), name, door_time.size(), drops, outcome_text(), replay_peak,
             mixed ? $sformatf(", at least %0d doorbells applied right after a larger one was dropped in every history",
                               least_fits_after_drop()) : "");
    $display("[%0d] %s: %0d grants, %0d with TIME in %0d cycles of the stream (one every %0.2f cycles, limit %0d), longest gap %0d cycles, thinnest %0d-cycle block %0d grants, first grant TIME %0d after the first doorbell, STATE_UNSENT %0d, STATE_SEQUENCE %0d%s",
             now(), name, seen_time.size(), in_window, window_high - window_low,
             in_window > 0 ? real'(window_high - window_low) / in_window : 0.0, GRANT_GAP, longest_gap,
             STREAM_BLOCK, thinnest, seen_time.size() > 0 ? seen_time[0] - door_time[0] : -1, unsent,
             sequence_word, text_if(fits, "", ", no history fits"));
    stream_done++;
  endtask

  task test_overflow_stream();
    int paths[STREAM_CASES] = '{1, 4, 1, 4};
    bit mixed[STREAM_CASES] = '{0, 0, 1, 1};
    set_param(REG_PERIOD, 10);
    db.gap_percent = 0;
    score.log_grants = 1;
    foreach (paths[i]) stream_case(paths[i], mixed[i]);
    final_check();
    judge_all();
    expect_true(stream_done == STREAM_CASES, $sformatf("%0d of %0d stream cases ran", stream_done,
                                                       STREAM_CASES));
  endtask

  // ------------------------------------------------------------------
  // cc_latency_runs_overflow
  // ------------------------------------------------------------------

  localparam int EDGE_MSS = 1024;
  localparam longint EDGE_A = 64'h1_0000_0000 - 100;
  localparam longint EDGE_B = 200;
  localparam int EDGE_EARLY = 12;
  localparam int EDGE_LATE = 8;
  localparam int EDGE_OFFSETS = EDGE_EARLY + EDGE_LATE + 1;
  localparam int EDGE_GAPS = 4;
  localparam int EDGE_CONFIGS = 8;
  localparam int EDGE_TRIES = 3;
  localparam int EDGE_AWAY = 3;
  localparam int EDGE_WAIT = 200;

  int edge_latency[EDGE_CONFIGS][EDGE_OFFSETS][EDGE_GAPS];
  bit edge_seen[EDGE_CONFIGS][EDGE_OFFSETS][EDGE_GAPS];
  int edge_samples[EDGE_CONFIGS];
  int edge_moved[EDGE_CONFIGS];
  int edge_over[EDGE_CONFIGS];
  int edge_missing[EDGE_CONFIGS];
  int edge_unfit[EDGE_CONFIGS];
  int edge_forced[EDGE_CONFIGS];
  int edge_b_dropped[EDGE_CONFIGS];
  int edge_b_applied[EDGE_CONFIGS];
  int away_done[EDGE_CONFIGS];
  int away_over[EDGE_CONFIGS];
  int away_worst[EDGE_CONFIGS];
  int away_c_dropped[EDGE_CONFIGS];
  int away_unfit[EDGE_CONFIGS];

  // Enable the flow afresh and return the first cycle at which its tokens
  // are back at BURST
  task edge_enable(int f, output longint full);
    enable(f);
    full = now() + (score.get(REG_BURST) * TOKEN_ONE + score.flow[f].rate - 1) / score.flow[f].rate + 8;
  endtask

  // Disable the flow, let it go idle and judge its drops and state against
  // the replay of the case's doorbells and grants
  task edge_close(int f, string name, longint drops_before, int mss, output bit fits,
                  output longint drops, output bit forced);
    logic [31:0] status, unsent, sequence_word;
    longint granted;
    bit ordered;
    disable_flow(f);
    wait_not_busy(f, 2000);
    cycles(64);
    read_counter(REG_CNT_DOORBELL_DROPS, drops);
    drops = (drops - drops_before) & TOP;
    read_value(REG_IRQ_STATUS, status);
    read_state(f, 0, REG_STATE_UNSENT, unsent);
    read_value(REG_STATE_SEQUENCE, sequence_word);
    write_expect(REG_IRQ_STATUS, 32'h7, 0, "clear IRQ_STATUS");
    collect_grants(f, grant_from);
    case_doorbells(f);
    ordered = grants_in_sequence(0, granted);
    replay(0, mss);
    fits = replay_stop < 0 && outcome_fits(longint'(unsent), drops) && ordered &&
        longint'(sequence_word) == (granted & TOP) && status[0] == (drops > 0);
    forced = replay_stop < 0;
    foreach (outcomes[k]) if (outcomes[k].drops != door_time.size() - 1) forced = 0;
    judge_later(fits, $sformatf(
                "%s: STATE_UNSENT %0d, %0d drops, IRQ_STATUS %08h, STATE_SEQUENCE %0d after grants%s; replay %s",
                name, unsent, drops, status, sequence_word,
                times_text(door_time.size() > 0 ? door_time[0] : 0), outcome_text()));
  endtask

  // A of 2^32 - 100 bytes offset cycles from the tick and B of 200 bytes
  // gap cycles after it, flow idle with its tokens at BURST
  task edge_sample(int c, int f, int offset, int gap, output bit exact);
    longint full, tick, a_at, latency, drops_before, drops;
    string name;
    bit fits, b_forced;
    edge_enable(f, full);
    read_counter(REG_CNT_DOORBELL_DROPS, drops_before);
    tick = score.next_tick(f, max2(full, now() + 8) + EDGE_EARLY);
    a_at = tick + offset;
    open_case();
    score.watch(f, 0);
    send(f, EDGE_A, a_at);
    send(f, EDGE_B, a_at + gap);
    while (!db.idle()) cycles(1);
    exact = case_logged() && taken_at(0) == a_at && taken_at(1) == a_at + gap;
    while (score.watch_armed[f] && now() < a_at + EDGE_WAIT) cycles(1);
    latency = score.watch_armed[f] ? -1 : score.watch_shown[f] - taken_at(0);
    score.watch_armed[f] = 0;
    wait_until(a_at + 48);
    name = $sformatf("near the top, A at tick %s%0d, B %0d later", text_if(offset < 0, "- ", "+ "),
                     offset < 0 ? -offset : offset, gap);
    edge_close(f, name, drops_before, EDGE_MSS, fits, drops, b_forced);
    judge_later(latency >= 0 && latency <= GRANT_LATENCY, $sformatf(
                "%s, config %0d: first grant of A %0d cycles after A was taken, limit %0d", name, c,
                latency, GRANT_LATENCY));
    edge_samples[c]++;
    if (latency < 0 || latency > GRANT_LATENCY) edge_over[c]++;
    if (!fits) edge_unfit[c]++;
    if (b_forced) edge_forced[c]++;
    if (drops == 1) edge_b_dropped[c]++;
    else edge_b_applied[c]++;
    if (exact) begin
      int o = offset + EDGE_EARLY;
      if (!edge_seen[c][o][gap - 1] || latency > edge_latency[c][o][gap - 1])
        edge_latency[c][o][gap - 1] = int'(latency);
      edge_seen[c][o][gap - 1] = 1;
    end
    if (!exact || latency > GRANT_LATENCY || !fits)
      $display("[%0d] %s, config %0d: taken in %0d and %0d (planned %0d and %0d), latency %0d, %0d drops, grants%s%s",
               now(), name, c, taken_at(0), taken_at(1), a_at, a_at + gap, latency, drops,
               times_text(taken_at(0)), text_if(fits, "", ", no history fits"));
  endtask

  // Z, A, B and C one cycle apart, away from the tick
  task away_sample(int c, int f, int after_tick);
    longint full, at, drops_before, drops, samples, latency_z, latency_a;
    longint bytes[4] = '{64, 64'h1_0000_0000 - 200, 100, 150};
    bit fits, unused;
    edge_enable(f, full);
    read_counter(REG_CNT_DOORBELL_DROPS, drops_before);
    at = score.next_tick(f, max2(full, now() + 8)) + after_tick;
    open_case();
    samples = score.latency_samples;
    score.watch(f, 64);
    foreach (bytes[i]) send(f, bytes[i], at + i);
    while (!db.idle()) cycles(1);
    while ((score.watch_armed[f] || score.latency_samples == samples) && now() < at + EDGE_WAIT) cycles(1);
    latency_z = score.latency_samples != samples && score.latency_from[f] == taken_at(0) ?
        score.latency_last : -1;
    latency_a = score.watch_armed[f] ? -1 : score.watch_shown[f] - taken_at(1);
    score.watch_armed[f] = 0;
    wait_until(at + 48);
    edge_close(f, $sformatf("Z A B C %0d cycles after the tick, config %0d", after_tick, c), drops_before,
               EDGE_MSS, fits, drops, unused);
    judge_later(case_logged() && taken_at(3) == at + 3, $sformatf(
                "away from the tick, config %0d: Z, A, B, C taken in %0d %0d %0d %0d, planned from %0d",
                c, taken_at(0), taken_at(1), taken_at(2), taken_at(3), at));
    judge_later(latency_z >= 0 && latency_z <= GRANT_LATENCY && latency_a >= 0 &&
                latency_a <= GRANT_LATENCY, $sformatf(
                "away from the tick, config %0d: first grants of Z and A %0d and %0d cycles after their take, limit %0d",
                c, latency_z, latency_a, GRANT_LATENCY));
    away_done[c]++;
    if (latency_z < 0 || latency_z > GRANT_LATENCY || latency_a < 0 || latency_a > GRANT_LATENCY) away_over[c]++;
    if (latency_z > away_worst[c]) away_worst[c] = int'(latency_z);
    if (latency_a > away_worst[c]) away_worst[c] = int'(latency_a);
    if (drops > 0) away_c_dropped[c]++;
    if (!fits) away_unfit[c]++;
    $display("[%0d] away from the tick, config %0d: Z taken %0d cycles after the tick, latency Z %0d, A %0d, %0d drops, grants%s, replay %s",
             now(), c, after_tick, latency_z, latency_a, drops,
             times_text(taken_at(0)), outcome_text());
  endtask

  task test_latency_runs_overflow();
    int config_flow[EDGE_CONFIGS] = '{0, 21, 42, 63, 9, 30, 51, 12};
    int config_paths[EDGE_CONFIGS] = '{1, 2, 3, 4, 1, 2, 3, 4};
    bit config_fixed[EDGE_CONFIGS] = '{1, 1, 1, 1, 0, 0, 0, 0};
    int planned = EDGE_OFFSETS * EDGE_GAPS;
    int worst = 0;
    set_param(REG_PERIOD, 10);
    db.gap_percent = 0;
    score.log_grants = 1;
    for (int c = 0; c < EDGE_CONFIGS; c++) begin
      int f = config_flow[c];
      int todo[$];
      int tries[EDGE_OFFSETS * EDGE_GAPS];
      string mode = runs_mode(config_fixed[c]);
      for (int o = 0; o < EDGE_OFFSETS; o++)
        for (int g = 0; g < EDGE_GAPS; g++) edge_seen[c][o][g] = 0;
      foreach (tries[i]) tries[i] = 0;
      configure(f, config_paths[c], config_fixed[c], EDGE_MSS, 'hFFFFF);
      for (int i = 0; i < planned; i++) todo.push_back(i);
      todo.shuffle();
      $display("[%0d] config %0d: flow %0d alone, K = %0d, %s, MSS %0d, %0d samples planned", now(), c,
               f, config_paths[c], mode, EDGE_MSS, planned);

      // A beside the tick, each sample taken again when it missed its cycles
      while (todo.size() > 0) begin
        int code = todo.pop_front();
        bit exact;
        edge_sample(c, f, code % EDGE_OFFSETS - EDGE_EARLY, code / EDGE_OFFSETS + 1, exact);
        if (!exact) begin
          edge_moved[c]++;
          tries[code]++;
          if (tries[code] < EDGE_TRIES) todo.push_back(code);
        end
        if (edge_samples[c] % 32 == 0)
          $display("[%0d] config %0d: %0d samples taken, %0d left", now(), c, edge_samples[c],
                   todo.size());
      end

      // Z, A, B, C away from the tick
      for (int i = 0; i < EDGE_AWAY; i++) away_sample(c, f, 100 + 300 * i);

      // Worst latency by offset
      for (int o = 0; o < EDGE_OFFSETS; o++) begin
        string line = "";
        for (int g = 0; g < EDGE_GAPS; g++) begin
          if (!edge_seen[c][o][g]) begin
            edge_missing[c]++;
            line = {line, " -"};
          end else begin
            line = {line, $sformatf(" %0d", edge_latency[c][o][g])};
            if (edge_latency[c][o][g] > worst) worst = edge_latency[c][o][g];
          end
        end
        $display("[%0d] config %0d, A at tick %0d: latency for B 1 to 4 cycles later:%s", now(), c,
                 o - EDGE_EARLY, line);
      end
      $display("[%0d] latency near the top K = %0d, %s: %0d samples, %0d of %0d cells judged, %0d above %0d cycles, B dropped in %0d and applied in %0d (drop forced by the grants' TIME in %0d), %0d states unexplained; away: %0d samples, worst %0d cycles, C dropped in %0d, %0d unexplained",
               now(), config_paths[c], mode, edge_samples[c], planned - edge_missing[c], planned,
               edge_over[c], GRANT_LATENCY, edge_b_dropped[c], edge_b_applied[c], edge_forced[c],
               edge_unfit[c], away_done[c], away_worst[c], away_c_dropped[c], away_unfit[c]);
    end
    $display("[%0d] latency near the top: worst %0d cycles over all judged cells (limit %0d)", now(), worst,
             GRANT_LATENCY);
    final_check();
    judge_all();
    for (int c = 0; c < EDGE_CONFIGS; c++) begin
      expect_true(edge_missing[c] == 0, $sformatf("config %0d: %0d of %0d cells not taken in their planned cycles",
                                                  c, edge_missing[c], planned));
      expect_true(away_done[c] == EDGE_AWAY, $sformatf("config %0d: %0d of %0d away samples ran", c,
                                                       away_done[c], EDGE_AWAY));
    end
  endtask

  // ------------------------------------------------------------------
  // cc_doorbell_queue_corners
  // ------------------------------------------------------------------

  localparam int HELD_F = 10;
  localparam int HELD_G = 26;
  localparam int LIVE_F = 40;
  localparam int LIVE_G = 50;
  localparam int LIVE_H = 58;
  localparam int LIVE_MSS = 256;
  localparam int HELD_MSS = 64;

  // Flows of the current case and the start of the held ones
  int case_flows[$];
  bit case_held[$];
  longint case_start[$];
  int corner_planned;
  int corner_done;
  int corner_full;
  int corner_kind_full[string];
  int corner_kind_runs[string];
  int corner_failed[string];
  longint busy_worst = -1;

  task add_flow(int f, bit held, longint start = 0);
    case_flows.push_back(f);
    case_held.push_back(held);
    case_start.push_back(start);
    if (held) begin
      hold_flow(f);
      doorbell(f, start);
    end else begin
      start_flow(f, 2 + f % 2, 1, LIVE_MSS, 'hFFFFF);
    end
  endtask

  // Quiet the engine and start the case from known counters
  task begin_case(output longint drops_before);
    wait_streams_idle();
    cycles(80);
    write_expect(REG_IRQ_STATUS, 32'h7, 0, "clear IRQ_STATUS");
    read_counter(REG_CNT_DOORBELL_DROPS, drops_before);
    open_case();
  endtask

  // Send a pattern one doorbell a cycle from lead cycles before the head
  // flow's tick, or away from every tick when lead is 0. The driver keeps
  // the last ones offered while db_tready is low.
  task send_pattern(int head, int lead, int flows[$], longint bytes[$], output longint first,
                    output int stalled);
    int stall_before = db.stall_cycles;
    if (lead > 0) first = score.next_tick(head, now() + lead + 40) - lead;
    else first = quiet_start(now() + 10, flows.size() + 40);
    foreach (flows[i]) send(flows[i], bytes[i], first + i);
    while (!db.idle()) cycles(1);
    stalled = db.stall_cycles - stall_before;
  endtask

  // Let the live flows drain, then check every flow's unsent bytes against
  // the in-order sums, the drops and the interrupt, and disable the flows
  task end_case(string kind, string name, longint drops_before, int stalled);
    longint start = now();
    longint expected_drops = 0;
    longint drops;
    logic [31:0] status;
    string text = "";
    bit ok = 1;
    bit live_left = 1;
    while (live_left && now() - start < 20000) begin
      live_left = vif.gr_tvalid === 1'b1;
      foreach (case_flows[i])
        if (!case_held[i] && score.flow[case_flows[i]].enabled && score.flow[case_flows[i]].unsent() != 0)
          live_left = 1;
      cycles(4);
    end
    cycles(80);
    foreach (case_flows[i]) begin
      int f = case_flows[i];
      frb_cc_tb_flow fl = score.flow[f];
      logic [31:0] unsent;
      longint expected;
      read_state(f, 0, REG_STATE_UNSENT, unsent);
      case_doorbells(f);
      collect_grants(f, grant_from);
      if (case_held[i]) begin
        bit none = seen_time.size() == 0;
        replay(case_start[i], HELD_MSS);
        expected = outcomes.size() == 1 ? outcomes[0].unsent : -1;
        if (outcomes.size() == 1) expected_drops += outcomes[0].drops;
        if (!none || longint'(unsent) != expected || fl.unsent() != expected) ok = 0;
        text = {text, $sformatf(" held %0d: %0d doorbells, unsent top - %0d, expected top - %0d (%0d drops), %0d grants;",
                                f, door_time.size(), TOP - longint'(unsent), TOP - expected,
                                outcomes.size() == 1 ? outcomes[0].drops : -1, seen_time.size())};
      end else begin
        expected = fl.unsent();
        if (longint'(unsent) != expected || fl.lost_track) ok = 0;
        text = {text, $sformatf(" live %0d: %0d doorbells, unsent %0d, expected %0d, %0d grants;", f,
                                door_time.size(), unsent, expected, seen_time.size())};
      end
    end
    read_counter(REG_CNT_DOORBELL_DROPS, drops);
    drops = (drops - drops_before) & TOP;
    read_value(REG_IRQ_STATUS, status);
    if (drops != expected_drops || status[0] != (expected_drops > 0) || !case_logged()) ok = 0;
    judge_later(ok, $sformatf("%s: %0d drops (expected %0d), IRQ_STATUS %08h, all taken in order %0d;%s",
                              name, drops, expected_drops, status, case_logged(), text));
    corner_done++;
    if (!corner_kind_runs.exists(kind)) begin
      corner_kind_runs[kind] = 0;
      corner_kind_full[kind] = 0;
      corner_failed[kind] = 0;
    end
    corner_kind_runs[kind]++;
    if (stalled > 0) begin
      corner_kind_full[kind]++;
      corner_full++;
    end
    if (!ok) corner_failed[kind]++;
    $display("[%0d] %s: taken from cycle %0d, db_tready low for %0d cycles, %0d drops (expected %0d)%s;%s",
             now(), name, taken_at(0), stalled, drops, expected_drops, text_if(ok, "", ", mismatch"),
             text);
    foreach (case_flows[i]) disable_flow(case_flows[i]);
    foreach (case_flows[i]) wait_not_busy(case_flows[i], 2000);
    case_flows.delete();
    case_held.delete();
    case_start.delete();
  endtask

  // [f g f f] with a fifth doorbell offered while the queue is full
  task full_case(int variant, int lead);
    longint drops_before, first;
    int stalled;
    int flows[$];
    longint bytes[$];
    int g = variant == 2 ? LIVE_F : HELD_G;
    int fifth = variant == 1 ? g : HELD_F;
    string name = $sformatf("[f g f f] + %s, g %s, lead %0d", text_if(variant == 1, "g", "f"),
                            text_if(variant == 2, "live", "held"), lead);
    add_flow(HELD_F, 1, TOP - 1000);
    if (variant == 2) add_flow(g, 0);
    else add_flow(g, 1, TOP - 500);
    begin_case(drops_before);
    flows = '{HELD_F, g, HELD_F, HELD_F, fifth};
    bytes = '{300, variant == 2 ? 700 : 400, 800, 400, variant == 1 ? 150 : 350};
    send_pattern(HELD_F, lead, flows, bytes, first, stalled);
    end_case("full queue", name, drops_before, stalled);
  endtask

  // [f g f g] + h: two heads popped back to back, each taking its own
  // doorbell from behind the other flow's
  task pair_case(int variant, int lead);
    longint drops_before, first;
    int stalled;
    int flows[$];
    longint bytes[$];
    bit f_held = variant != 1;
    bit g_held = variant == 0;
    int f = f_held ? HELD_F : LIVE_F;
    int g = g_held ? HELD_G : LIVE_G;
    string name = $sformatf("[f g f g] + h, f %s, g %s, lead %0d", text_if(f_held, "held", "live"),
                            text_if(g_held, "held", "live"), lead);
    if (f_held) add_flow(f, 1, TOP - 1000);
    else add_flow(f, 0);
    if (g_held) add_flow(g, 1, TOP - 1000);
    else add_flow(g, 0);
    add_flow(LIVE_H, 0);
    begin_case(drops_before);
    flows = '{f, g, f, g, LIVE_H};
    bytes = '{f_held ? 900 : 700, g_held ? 950 : 900, f_held ? 200 : 300, g_held ? 60 : 500, 400};
    send_pattern(f, lead, flows, bytes, first, stalled);
    end_case("two heads", name, drops_before, stalled);
  endtask

  // [f g h k] full and f's next doorbell offered, so that it is taken in
  // the cycle that f's head leaves the queue
  task pop_case(int lead);
    longint drops_before, first;
    int stalled;
    int flows[$];
    longint bytes[$];
    string name = $sformatf("[f g h k] + f + f, lead %0d", lead);
    add_flow(HELD_F, 1, TOP - 500);
    add_flow(HELD_G, 1, TOP - 500);
    add_flow(LIVE_F, 0);
    add_flow(LIVE_G, 0);
    begin_case(drops_before);
    flows = '{HELD_F, HELD_G, LIVE_F, LIVE_G, HELD_F, HELD_F};
    bytes = '{400, 100, 500, 600, 150, 100};
    send_pattern(HELD_F, lead, flows, bytes, first, stalled);
    end_case("push in the pop", name, drops_before, stalled);
  endtask

  // f's second doorbell d cycles after its first, near the tick or away
  task pop_sweep_case(int d, int lead);
    longint drops_before, first;
    int stall_before;
    string name = $sformatf("f, f %0d later, f, %s", d,
                            lead > 0 ? $sformatf("lead %0d", lead) : "away from the tick");
    add_flow(HELD_F, 1, TOP - 500);
    begin_case(drops_before);
    stall_before = db.stall_cycles;
    if (lead > 0) first = score.next_tick(HELD_F, now() + lead + 40) - lead;
    else first = quiet_start(now() + 10, d + 40);
    send(HELD_F, 400, first);
    send(HELD_F, 150, first + d);
    send(HELD_F, 100, first + d + 1);
    while (!db.idle()) cycles(1);
    end_case("push sweep", name, drops_before, db.stall_cycles - stall_before);
  endtask

  // [g f f h] + h with g's head held by its tick, and f disabled by a write
  // that completes in the cycle after f's second doorbell, while the queue
  // is full. FLOW_STATUS of f is then polled until BUSY falls.
  task disable_case(int variant, int lead);
    longint drops_before, first, disabled, literal, window, last_busy, last_door;
    longint setups[$];
    logic [31:0] values[$];
    int stall_before;
    bit f_held = variant == 0;
    int f = f_held ? HELD_F : LIVE_F;
    string name = $sformatf("disable behind [g f f], f %s%s, lead %0d", text_if(f_held, "held", "live"),
                            text_if(variant == 2, " with grants waiting"), lead);
    frb_cc_tb_flow fl;
    add_flow(HELD_G, 1, TOP - 500);
    if (f_held) add_flow(f, 1, TOP - 500);
    else add_flow(f, 0);
    add_flow(LIVE_H, 0);
    fl = score.flow[f];
    if (variant == 2) begin
      sink.stall = 1;
      doorbell(f, 3000);
    end
    begin_case(drops_before);
    stall_before = db.stall_cycles;
    first = score.next_tick(HELD_G, now() + lead + 40) - lead;
    send(HELD_G, 100, first);
    send(f, f_held ? 400 : 800, first + 1);
    send(f, f_held ? 150 : 600, first + 2);
    send(LIVE_H, 300, first + 3);
    send(LIVE_H, 200, first + 4);
    wait_until(first + 2);
    disable_flow(f);
    disabled = fl.disable_cycle;
    while (!db.idle()) cycles(1);
    if (variant == 2) begin
      cycles(60);
      sink.stall = 0;
    end

    // Poll BUSY: the interface's bound runs from the disable and the flow's
    // last grant taken; the model's also waits for the window D after its
    // last doorbell
    poll_flow_status(f, disabled + 3000, setups, values);
    last_busy = last_busy_setup(setups, values);
    last_door = taken_at(2);
    literal = max2(disabled, fl.last_taken) + BUSY_BOUND;
    window = max2(literal, last_door + DB_WINDOW + BUSY_BOUND);
    if (last_busy - max2(disabled, fl.last_taken) > busy_worst)
      busy_worst = last_busy - max2(disabled, fl.last_taken);
    judge_later(!values[values.size() - 1][STATUS_BUSY_BIT] && last_busy <= literal, $sformatf(
                "%s: disable in cycle %0d, last grant of f taken in %0d, last doorbell of f taken in %0d, last BUSY read set up in %0d, bound %0d (with the window D %0d)",
                name, disabled, fl.last_taken, last_door, last_busy, literal, window));
    $display("[%0d] %s: disable in %0d, f's doorbells taken in %0d and %0d, last grant of f taken in %0d, %0d FLOW_STATUS reads from cycle %0d, %s (bound %0d, %0d with the window D)",
             now(), name, disabled, taken_at(1), taken_at(2), fl.last_taken, setups.size(), setups[0],
             last_busy < 0 ? "none showed BUSY" : $sformatf("the last BUSY one set up %0d cycles after the disable",
                                                             last_busy - disabled),
             literal - disabled, window - disabled);
    end_case("disable behind", name, drops_before, db.stall_cycles - stall_before);
  endtask

  // Reset while the queue holds doorbells of several flows, then check that
  // none of them survives
  task reset_case(int delay);
    longint drops_before, first, shown;
    logic [31:0] data;
    int flows[$] = '{HELD_F, LIVE_F, LIVE_G, HELD_F, LIVE_F};
    longint bytes[5] = '{300, 500, 700, 200, 400};
    bit full;
    bit ok = 1;
    string name = $sformatf("reset %0d cycles into [f g h f] + g", delay);
    string text = "";
    add_flow(HELD_F, 1, TOP - 1000);
    add_flow(LIVE_F, 0);
    add_flow(LIVE_G, 0);
    begin_case(drops_before);
    first = score.next_tick(HELD_F, now() + 45) - 5;
    foreach (flows[i]) send(flows[i], bytes[i], first + i);
    wait_until(first + delay);
    full = db.presenting && vif.db_tready === 1'b0;
    text = $sformatf("%0d doorbells taken, queue %s", score.door_log_cycle.size() - sent_from,
                     text_if(full, "full", "not known full"));
    assert_reset();
    release_reset(4);
    shown = score.grants_shown;

    // Nothing of the old traffic may come out or stay
    cycles(CLEAR_CYCLES + 200);
    if (score.grants_shown != shown || vif.gr_tvalid === 1'b1) ok = 0;
    for (int i = 0; i < 10; i++) begin
      read_value(REG_CNT_DOORBELLS + 12'(4 * i), data);
      if (data != 0) ok = 0;
    end
    read_value(REG_IRQ_STATUS, data);
    if (data != 0) ok = 0;
    foreach (case_flows[i]) begin
      int f = case_flows[i];
      flow_status(f, data);
      if (data != 0) ok = 0;
      read_state(f, 0, REG_STATE_UNSENT, data);
      if (data != 0) ok = 0;
      read_value(REG_STATE_SEQUENCE, data);
      if (data != 0) ok = 0;
    end
    judge_later(ok, $sformatf("%s: %s; after reset a grant showed, or a counter, IRQ_STATUS, FLOW_STATUS or flow state is not zero",
                              name, text));
    corner_done++;
    if (full) corner_full++;
    if (!corner_kind_runs.exists("reset")) begin
      corner_kind_runs["reset"] = 0;
      corner_kind_full["reset"] = 0;
      corner_failed["reset"] = 0;
    end
    corner_kind_runs["reset"]++;
    if (full) corner_kind_full["reset"]++;
    if (!ok) corner_failed["reset"]++;
    $display("[%0d] %s: %s, %0d grants shown after the reset, state and counters %s", now(), name, text,
             score.grants_shown - shown, text_if(ok, "zero", "not zero"));
    case_flows.delete();
    case_held.delete();
    case_start.delete();

    // Start again and take a fresh full queue
    corner_setup();
    full_case(0, 5);
  endtask

  task corner_setup();
    set_param(REG_PERIOD, 10);
    set_param(REG_RATE_MIN, 1);
    db.gap_percent = 0;
    score.log_grants = 1;
  endtask

  task test_queue_corners();
    string kinds[6] = '{"full queue", "two heads", "push in the pop", "push sweep", "disable behind", "reset"};
    corner_setup();
    corner_planned = 3 * 5 + 3 * 3 + 5 + 16 + 3 * 2 + 3 * 2;

    // [f g f f] + push in the pop cycle of f's head
    for (int variant = 0; variant < 3; variant++)
      for (int lead = 6; lead >= 2; lead--) full_case(variant, lead);
    $display("[%0d] full queue cases done, %0d of %0d runs with db_tready low", now(),
             corner_kind_full["full queue"], corner_kind_runs["full queue"]);

    // Two heads back to back
    for (int variant = 0; variant < 3; variant++)
      for (int lead = 6; lead >= 2; lead -= 2) pair_case(variant, lead);

    // A push in f's pop cycle
    for (int lead = 6; lead >= 2; lead--) pop_case(lead);
    for (int d = 1; d <= 8; d++) begin
      pop_sweep_case(d, 3);
      pop_sweep_case(d, 0);
    end

    // Disable behind another flow's doorbell
    for (int variant = 0; variant < 3; variant++) begin
      disable_case(variant, 5);
      disable_case(variant, 3);
    end

    // Reset with the queue holding doorbells; each is followed by a fresh case
    reset_case(2);
    reset_case(5);
    reset_case(8);

    foreach (kinds[k])
      if (corner_kind_runs.exists(kinds[k]))
        $display("[%0d] %s: %0d runs, %0d with the queue full, %0d with a mismatch", now(), kinds[k],
                 corner_kind_runs[kinds[k]], corner_kind_full[kinds[k]], corner_failed[kinds[k]]);
    $display("[%0d] queue corners: %0d of %0d runs, %0d with the queue full, last BUSY read %0d cycles after the later of the disable and the last grant taken (-1 none, bound 32)",
             now(), corner_done, corner_planned, corner_full, busy_worst);
    final_check();
    judge_all();
    expect_true(corner_done == corner_planned, $sformatf("%0d of %0d corner runs done", corner_done,
                                                         corner_planned));
    foreach (kinds[k])
      if (kinds[k] != "push sweep")
        expect_true(corner_kind_full.exists(kinds[k]) && corner_kind_full[kinds[k]] > 0, $sformatf(
                    "%s: the queue was never seen full", kinds[k]));
  endtask

  // ------------------------------------------------------------------
  // cc_doorbell_credit_share
  // ------------------------------------------------------------------

  localparam int SHARE_FLOWS = 16;
  localparam int SHARE_FLOW = 7;
  localparam int SHARE_CYCLES = 20000;
  localparam int SHARE_WARMUP = 1000;

  bit quarter_running;

  // Hold gr_tready low in three cycles of every four
  task start_quarter_sink();
    quarter_running = 1;
    fork
      begin
        int k = 0;
        while (quarter_running) begin
          @(posedge vif.clk);
          k++;
          sink.stall = k % 4 != 0;
        end
        sink.stall = 0;
      end
    join_none
  endtask

  // Results of one phase, by phase
  int share_total[2];
  int share_own[2];
  int share_least[2];
  int share_most[2];
  int share_gap[2];
  int share_own_between[2];
  int share_own_worst[2];
  int share_own_worst_flow[2];
  int share_broken[2];
  int share_worst[2];
  int share_worst_flow[2];
  int share_own_sent[2];
  int share_other_sent[2];
  real share_ratio[2];

  // Flow SHARE_FLOW takes a doorbell every five to seven cycles and the
  // other flows' doorbells go between, for SHARE_CYCLES cycles, with the
  // sink slowed to one cycle in four (phase 0) or always ready (phase 1)
  task share_phase(int phase, int others[$]);
    string sink_text = "gr_tready high one cycle in four";
    int count[SHARE_FLOWS];
    int between[SHARE_FLOWS][SHARE_FLOWS];
    int worst_between[SHARE_FLOWS];
    int worst_other[SHARE_FLOWS];
    longint last_time[SHARE_FLOWS];
    longint window_low, window_high, next_own;
    int next_other = 0;
    real other_mean;
    if (phase == 1) sink_text = "gr_tready always high";
    share_own_sent[phase] = 0;
    share_other_sent[phase] = 0;
    share_total[phase] = 0;
    share_gap[phase] = 0;
    share_own_between[phase] = 0;
    share_least[phase] = -1;
    share_most[phase] = 0;
    share_broken[phase] = 0;
    share_worst_flow[phase] = 0;
    if (phase == 0) start_quarter_sink();
    cycles(SHARE_WARMUP);
    if (phase == 0)
      judge_later(vif.gr_tvalid === 1'b1, "no grant waiting once the sink slowed down");

    // Send the doorbells
    window_low = now();
    window_high = window_low + SHARE_CYCLES;
    grant_from = score.grant_log_time.size();
    next_own = now();
    while (now() < window_high) begin
      if (db.queue.size() == 0) begin
        if (now() >= next_own) begin
          doorbell(SHARE_FLOW, 64);
          share_own_sent[phase]++;
          next_own = now() + $urandom_range(7, 5);
        end else begin
          doorbell(others[next_other], 64);
          next_other = (next_other + 1) % others.size();
          share_other_sent[phase]++;
        end
      end
      cycles(1);
      if ((now() - window_low) % 5000 == 0)
        $display("[%0d] credit share, %s: %0d of %0d cycles, %0d doorbells of flow %0d, %0d of the others",
                 now(), sink_text, now() - window_low, SHARE_CYCLES, share_own_sent[phase], SHARE_FLOW,
                 share_other_sent[phase]);
    end
    quarter_running = 0;
    wait_streams_idle();
    cycles(60);

    // Walk the grants decided in the window in order
    foreach (count[f]) begin
      count[f] = 0;
      worst_between[f] = 0;
      worst_other[f] = 0;
      last_time[f] = -1;
      for (int g = 0; g < SHARE_FLOWS; g++) between[f][g] = 0;
    end
    for (int i = grant_from; i < score.grant_log_time.size(); i++) begin
      int y = score.grant_log_flow[i];
      longint t = score.grant_log_time[i];
      if (t < window_low || t >= window_high || y >= SHARE_FLOWS) continue;
      share_total[phase]++;
      count[y]++;

      // Between two grants of a ready flow, round-robin order lets every
      // other ready flow in once
      if (last_time[y] >= 0) begin
        int others_between = 0;
        for (int g = 0; g < SHARE_FLOWS; g++) begin
          others_between += between[y][g];
          if (between[y][g] > worst_between[y]) begin
            worst_between[y] = between[y][g];
            worst_other[y] = g;
          end
        end
        if (y == SHARE_FLOW) begin
          if (t - last_time[y] > share_gap[phase]) share_gap[phase] = int'(t - last_time[y]);
          if (others_between > share_own_between[phase]) share_own_between[phase] = others_between;
        end
      end else if (y == SHARE_FLOW) begin
        share_gap[phase] = int'(t - window_low);
      end
      for (int g = 0; g < SHARE_FLOWS; g++) between[y][g] = 0;
      for (int x = 0; x < SHARE_FLOWS; x++) if (x != y) between[x][y]++;
      last_time[y] = t;
    end
    if (last_time[SHARE_FLOW] < 0) share_gap[phase] = SHARE_CYCLES;
    else if (window_high - last_time[SHARE_FLOW] > share_gap[phase])
      share_gap[phase] = int'(window_high - last_time[SHARE_FLOW]);

    // Shares and the worst order
    foreach (others[i]) begin
      if (share_least[phase] < 0 || count[others[i]] < share_least[phase]) share_least[phase] = count[others[i]];
      if (count[others[i]] > share_most[phase]) share_most[phase] = count[others[i]];
    end
    share_own[phase] = count[SHARE_FLOW];
    other_mean = real'(share_total[phase] - count[SHARE_FLOW]) / others.size();
    share_ratio[phase] = other_mean > 0 ? count[SHARE_FLOW] / other_mean : 0.0;
    share_own_worst[phase] = worst_between[SHARE_FLOW];
    share_own_worst_flow[phase] = worst_other[SHARE_FLOW];
    for (int f = 0; f < SHARE_FLOWS; f++) begin
      if (worst_between[f] > 1) share_broken[phase]++;
      if (worst_between[f] > worst_between[share_worst_flow[phase]]) share_worst_flow[phase] = f;
    end
    share_worst[phase] = worst_between[share_worst_flow[phase]];
    $display("[%0d] credit share, %s: %0d grants in %0d cycles (%0.3f a cycle), flow %0d took %0d doorbells and %0d grants, the others %0d to %0d grants (mean %0.1f), share %0.3f of the others' mean",
             now(), sink_text, share_total[phase], SHARE_CYCLES, real'(share_total[phase]) / SHARE_CYCLES,
             SHARE_FLOW, share_own_sent[phase], count[SHARE_FLOW], share_least[phase], share_most[phase],
             other_mean, share_ratio[phase]);
    $display("[%0d] credit share, %s: flow %0d longest gap %0d cycles between grant TIMEs, at most %0d grants of other flows between two of its own, at most %0d of one other flow (flow %0d)",
             now(), sink_text, SHARE_FLOW, share_gap[phase], share_own_between[phase],
             worst_between[SHARE_FLOW], worst_other[SHARE_FLOW]);
    for (int f = 0; f < SHARE_FLOWS; f++)
      $display("[%0d] credit share, %s: flow %0d K = %0d, %0d grants, at most %0d grants of flow %0d between two of its own",
               now(), sink_text, f, f % 4 + 1, count[f], worst_between[f], worst_other[f]);
  endtask

  task test_credit_share();
    int others[$];
    string sink_text[2] = '{"gr_tready high one cycle in four", "gr_tready always high"};
    set_param(REG_PERIOD, 12);
    db.gap_percent = 0;
    score.log_grants = 1;
    for (int f = 0; f < SHARE_FLOWS; f++) begin
      start_flow(f, f % 4 + 1, 1, 64, 'hFFFFF);
      doorbell(f, f == SHARE_FLOW ? 64 * 200 : 64 * 300);
      if (f != SHARE_FLOW) others.push_back(f);
    end
    wait_streams_idle();
    share_phase(0, others);
    share_phase(1, others);
    final_check();
    judge_all();

    // Round-robin order is the interface's only rule for this case
    for (int phase = 0; phase < 2; phase++) begin
      expect_true(share_total[phase] > 0 && share_own_sent[phase] >= SHARE_CYCLES / 8 &&
                  share_other_sent[phase] > share_own_sent[phase], $sformatf(
                  "%s: %0d grants, %0d doorbells of flow %0d and %0d of the others in the window",
                  sink_text[phase], share_total[phase], share_own_sent[phase], SHARE_FLOW,
                  share_other_sent[phase]));
      expect_true(share_own_worst[phase] <= 1, $sformatf(
                  "%s: flow %0d, ready throughout, made %0d grants in %0d cycles (others %0d to %0d), longest gap %0d cycles, and saw %0d grants of flow %0d between two of its own, so round-robin order was not kept",
                  sink_text[phase], SHARE_FLOW, share_own[phase], SHARE_CYCLES, share_least[phase],
                  share_most[phase], share_gap[phase], share_own_worst[phase],
                  share_own_worst_flow[phase]));
      expect_true(share_broken[phase] == 0, $sformatf(
                  "%s: %0d of %0d ready flows saw another flow granted twice between two of their own grants, worst flow %0d with %0d",
                  sink_text[phase], share_broken[phase], SHARE_FLOWS, share_worst_flow[phase],
                  share_worst[phase]));
    end
  endtask

  task run(string name);
    case (name)
      "cc_doorbell_overflow_stream", "cc_latency_runs_overflow", "cc_doorbell_queue_corners",
          "cc_doorbell_credit_share": begin
        test_name = name;
        start_up();
        $display("[%0d] %s starts", now(), name);
        if (name == "cc_doorbell_overflow_stream") test_overflow_stream();
        else if (name == "cc_latency_runs_overflow") test_latency_runs_overflow();
        else if (name == "cc_doorbell_queue_corners") test_queue_corners();
        else test_credit_share();
      end
      default: super.run(name);
    endcase
  endtask
endclass
