// Doorbell window near the top and across flows

class frb_cc_tb_window extends frb_cc_tb_runs;
  localparam int DOOR_FLOW = 9;
  localparam int DOOR_OTHER = 50;
  localparam int DOOR_MSS = 1024;
  localparam int DOOR_BURST = 64;
  localparam longint DOOR_RATE = 'h8000;
  localparam int DOOR_ATTEMPTS = 3;
  localparam int DOOR_LEAD_MAX = 12;
  localparam int DOOR_OFFSET_MAX = 16;
  localparam int DOOR_READ_LIMIT = 400;

  // Bytes of case 1, near the top
  localparam longint NEAR_BASE = (longint'(1) << 32) - 4096 + DOOR_MSS;
  localparam longint NEAR_A = 3000;
  localparam longint NEAR_B = 1500;

  // Bytes of case 2, another flow's doorbell between A and B
  localparam longint BETWEEN_BASE = 11264;
  localparam longint BETWEEN_A = 2000;
  localparam longint BETWEEN_X = 100;
  localparam longint BETWEEN_B = 1100;

  // Cycles from the base doorbell's take to its grant's TIME, learned
  longint base_lag = 2;
  int attempts_missed;

  // Case 1 figures
  int near_planned;
  int near_cases;
  int near_unplaced;
  int near_bad;
  int near_cases_lead[DOOR_LEAD_MAX + 1];
  int near_bad_lead[DOOR_LEAD_MAX + 1];
  int near_applied;
  longint near_time_low = 999;
  longint near_time_high = -999;

  // Case 2 figures
  int between_planned;
  int between_cases;
  int between_unplaced;
  int between_bad;
  int between_cases_lead[DOOR_LEAD_MAX + 1];
  int between_bad_lead[DOOR_LEAD_MAX + 1];
  int between_reads;
  int between_bad_reads;
  longint between_time_low = 999;
  longint between_time_high = -999;

  // Reads of case 2
  longint read_setups[$];
  longint read_completes[$];
  longint read_values[$];

  function new(virtual frb_cc_tb_if vif);
    super.new(vif);
  endfunction

  function longint base_owed();
    return (longint'(DOOR_MSS - DOOR_BURST) * TOKEN_ONE + DOOR_RATE - 1) / DOOR_RATE;
  endfunction

  // Enable the flow afresh, check that it starts empty and let its bucket
  // fill to BURST
  task restore_flow(int f, output longint drops);
    logic [31:0] data;
    if (score.flow[f].enabled) disable_flow(f);
    wait_not_busy(f, 2000);
    enable(f);
    write_expect(REG_IRQ_STATUS, 32'h1, 0, "clear IRQ_STATUS");
    read_state(f, 0, REG_STATE_UNSENT, data);
    expect_true(data == 0, $sformatf("flow %0d STATE_UNSENT %0d after its enable", f, data));
    read_value(REG_CNT_DOORBELL_DROPS, data);
    drops = longint'(data);
    cycles(20);
  endtask

  // Send the base doorbell so that its whole-MSS grant leaves the bucket
  // short until cycle eligible. Placed stays low when the grant's TIME
  // missed, and the caller restores the flow and tries again.
  task place_base(int f, longint bytes, longint eligible, output longint base_time, output bit placed);
    longint at = eligible - base_owed() - base_lag;
    longint taken;
    int log_from = score.grant_log_time.size();
    placed = 0;
    base_time = -1;
    if (at <= now() + 1) begin
      $display("[%0d] base doorbell due in cycle %0d, already past", now(), at);
      return;
    end
    doorbell(f, bytes, at);
    next_grant(f, base_time);
    taken = score.door_log_cycle[$];
    collect_grants(f, log_from);
    expect_true(seen_time.size() == 1 && seen_length[0] == DOOR_MSS && seen_sequence[0] == 0, $sformatf(
                "base doorbell of %0d bytes taken in %0d: grants%s, expected one of %0d bytes at sequence 0",
                bytes, taken, times_text(taken), DOOR_MSS));
    base_lag = base_time - taken;
    placed = taken == at && base_time + base_owed() == eligible;
    if (!placed)
      $display("[%0d] base doorbell taken in %0d, planned %0d, granted at %0d: bucket back in %0d, planned %0d",
               now(), taken, at, base_time, base_time + base_owed(), eligible);
  endtask

  // ------------------------------------------------------------------
  // Case 1: A and B near the top, B dropped
  // ------------------------------------------------------------------

  task near_sample(int f, int lead, int gap, int offset, output bit placed);
    frb_cc_tb_run run = new();
    int run_flows[3] = '{f, f, f};
    longint drops_before, tau, a_at, b_at, eligible, base_time, first_time;
    longint drops_seen, expect_unsent;
    logic [31:0] unsent, drops, status;
    int log_from;
    bit early = 0;
    bit applied, bad;

    // Leave the bucket short until B + offset
    restore_flow(f, drops_before);
    score.flow[f].frozen = 1;
    tau = score.next_tick(f, now() + 160);
    a_at = tau - lead;
    b_at = a_at + gap;
    eligible = b_at + offset;
    place_base(f, NEAR_BASE, eligible, base_time, placed);
    if (!placed) return;

    // Take A and B before the tick
    run.start = NEAR_BASE - DOOR_MSS;
    add_doorbell(run, 0, NEAR_A, 0);
    add_doorbell(run, 0, NEAR_B, gap);
    run.name = $sformatf("A at tick - %0d, B at A + %0d, bucket back at B + %0d", lead, gap, offset);
    settle(run);
    log_from = score.grant_log_time.size();
    perform_run(run, run_flows, a_at);
    if (run.taken[0] != a_at || run.taken[1] != b_at) begin
      $display("[%0d] case 1, %s: A taken in %0d and B in %0d, planned %0d and %0d", now(), run.name,
               run.taken[0], run.taken[1], a_at, b_at);
      placed = 0;
      return;
    end

    // Read the unsent bytes after the next grant, then stop the flow
    next_grant(f, first_time, 2000);
    read_state(f, 0, REG_STATE_UNSENT, unsent);
    disable_flow(f);
    wait_not_busy(f, 2000);
    read_value(REG_CNT_DOORBELL_DROPS, drops);
    read_value(REG_IRQ_STATUS, status);
    collect_grants(f, log_from);

    // Judge B's drop against the grant that it must precede
    drops_seen = longint'(drops) - drops_before;
    expect_unsent = run.final_unsent - DOOR_MSS;
    foreach (seen_time[i]) if (seen_time[i] < eligible || seen_time[i] < b_at + DB_WINDOW) early = 1;
    applied = drops_seen == 0 && longint'(unsent) == run.prefix[1] + NEAR_B - DOOR_MSS;
    bad = seen_time.size() != 1 || early || longint'(unsent) != expect_unsent || drops_seen != run.drops ||
          status[0] != (run.drops > 0);
    expect_true(run.taken_fate[0] == run.fate[0] && run.taken_fate[1] == run.fate[1], $sformatf(
                "case 1, %s: scoreboard gave A fate %0d and B fate %0d, planned %0d and %0d", run.name,
                run.taken_fate[0], run.taken_fate[1], run.fate[0], run.fate[1]));
    expect_true(!bad, $sformatf(
                "case 1, %s: grants%s (LENGTH@TIME from B's take), so B must be dropped against %0d unsent bytes, but STATE_UNSENT reads %0d after the grant (expected %0d), CNT_DOORBELL_DROPS rose by %0d (expected %0d), IRQ_STATUS.DOORBELL_DROP %0d%s",
                run.name, times_text(b_at), run.prefix[1], unsent, expect_unsent, drops_seen, run.drops,
                status[0], text_if(applied, ", so B was applied after the grant")));

    // Count the sample
    near_cases++;
    near_cases_lead[lead]++;
    if (bad) begin
      near_bad++;
      near_bad_lead[lead]++;
      if (applied) near_applied++;
      if (seen_time.size() > 0) begin
        near_time_low = min2(near_time_low, seen_time[0] - b_at);
        near_time_high = max2(near_time_high, seen_time[0] - b_at);
      end
    end
    $display("[%0d] case 1, %s: grants%s from B, STATE_UNSENT %0d, %0d drops, IRQ bit %0d%s", now(), run.name,
             times_text(b_at), unsent, drops_seen, status[0], text_if(bad, ", violation"));
  endtask

  // ------------------------------------------------------------------
  // Case 2: A, another flow's X and B, read back to back
  // ------------------------------------------------------------------

  // Read STATE_UNSENT back to back from setup cycle start until a read set
  // up after the flow's first new grant has completed
  task read_through(int f, longint start, longint grants_before);
    logic [31:0] data;
    bit slverr, done;
    longint setup;
    longint first_time = -1;
    read_setups.delete();
    read_completes.delete();
    read_values.delete();
    wait_until(start);
    do begin
      apb.transfer(0, REG_STATE_UNSENT, '0, 4'h0, data, slverr, done, setup);
      expect_true(done && !slverr, $sformatf("read of STATE_UNSENT set up in %0d refused", setup));
      read_setups.push_back(setup);
      read_completes.push_back(now() - 1);
      read_values.push_back(longint'(data));
      if (first_time < 0 && score.flow[f].grants > grants_before) begin
        frb_cc_tb_flow fl = score.flow[f];
        int back = int'(fl.grants - grants_before);
        int index = fl.recent_times.size() - back;
        first_time = fl.recent_times[index];
      end
    end while ((first_time < 0 || setup <= first_time) && now() < start + DOOR_READ_LIMIT);
  endtask

  // Judge each read against the order start, A, B, then the grants. A
  // read may show grant k only when its TIME is no later than the read's
  // completing cycle, and must show it when its TIME is before the read's
  // setup cycle. Reads pass through the pipeline in order, so the state
  // they show never goes back.
  function int judge_reads(frb_cc_tb_run run, longint b_at, output string text);
    longint with_b = run.final_unsent;
    longint without_b = run.prefix[1];
    int last_position = 0;
    int failures = 0;
    text = "";
    foreach (read_values[r]) begin
      int low = 0;
      int high = 0;
      int position = -1;
      longint value = read_values[r];
      string why = "";
      foreach (seen_time[i]) begin
        if (seen_time[i] < read_setups[r]) low++;
        if (seen_time[i] <= read_completes[r]) high++;
      end
      if (low == 0 && value == run.prefix[0]) position = 0;
      else if (low == 0 && value == without_b) position = 1;
      else if (low == 0 && value == with_b) position = 2;
      for (int k = low > 1 ? low : 1; k <= high; k++)
        if (value == with_b - longint'(DOOR_MSS) * k) position = 2 + k;
      if (position < 0) begin
        for (int k = 1; k <= high; k++)
          if (value == without_b - longint'(DOOR_MSS) * k) why = $sformatf(", A and %0d grants without B", k);
        if (why == "") why = $sformatf(", allowed with %0d to %0d grants seen", low, high);
      end else if (position < last_position) why = ", behind an earlier read";
      if (position < 0 || position < last_position) begin
        failures++;
        text = {text, $sformatf(" [read B + %0d to B + %0d returned %0d%s]", read_setups[r] - b_at,
                                read_completes[r] - b_at, value, why)};
      end
      if (position > last_position) last_position = position;
    end
    return failures;
  endfunction

  task between_sample(int f, int g, int lead, int gap, int offset, output bit placed);
    frb_cc_tb_run run = new();
    int run_flows[3] = '{f, g, g};
    longint drops_before, tau, a_at, b_at, eligible, base_time, grants_before, drops_seen;
    logic [31:0] unsent, drops, status;
    int log_from, failures;
    string read_text, values_text;
    bit early = 0;
    bit bad;

    // Leave the bucket short until B + offset
    while (score.flow[g].unsent() > 0 || vif.gr_tvalid === 1'b1) cycles(1);
    restore_flow(f, drops_before);
    tau = score.next_tick(f, now() + 160);
    a_at = tau - lead;
    b_at = a_at + gap;
    eligible = b_at + offset;
    place_base(f, BETWEEN_BASE, eligible, base_time, placed);
    if (!placed) return;

    // Take A, X and B while reading from B + 1
    run.start = BETWEEN_BASE - DOOR_MSS;
    add_doorbell(run, 0, BETWEEN_A, 0);
    add_doorbell(run, 1, BETWEEN_X, 1);
    add_doorbell(run, 0, BETWEEN_B, gap - 1);
    run.name = $sformatf("A at tick - %0d, X at A + 1, B at A + %0d, bucket back at B + %0d", lead, gap, offset);
    settle(run);
    log_from = score.grant_log_time.size();
    grants_before = score.flow[f].grants;
    fork
      perform_run(run, run_flows, a_at);
      read_through(f, b_at + 1, grants_before);
    join
    if (run.taken[0] != a_at || run.taken[2] != b_at || read_setups[0] != b_at + 1) begin
      $display("[%0d] case 2, %s: A taken in %0d, B in %0d, first read set up in %0d, planned %0d, %0d and %0d",
               now(), run.name, run.taken[0], run.taken[2], read_setups[0], a_at, b_at, b_at + 1);
      placed = 0;
      return;
    end

    // Stop the flow and read its final state
    disable_flow(f);
    wait_not_busy(f, 2000);
    read_state(f, 0, REG_STATE_UNSENT, unsent);
    read_value(REG_CNT_DOORBELL_DROPS, drops);
    read_value(REG_IRQ_STATUS, status);
    collect_grants(f, log_from);

    // Judge the grants, the reads and the final state
    drops_seen = longint'(drops) - drops_before;
    foreach (seen_time[i])
      if (seen_time[i] < eligible || seen_time[i] < b_at + DB_WINDOW || seen_length[i] != DOOR_MSS ||
          seen_sequence[i] != longint'(DOOR_MSS) * (i + 1))
        early = 1;
    failures = judge_reads(run, b_at, read_text);
    values_text = "";
    foreach (read_values[r])
      values_text = {values_text, $sformatf(" %0d@%0d", read_values[r], read_completes[r] - b_at)};
    bad = failures > 0 || early || seen_time.size() == 0 || drops_seen != 0 || status[0] ||
          longint'(unsent) != run.final_unsent - longint'(DOOR_MSS) * seen_time.size();
    expect_true(failures == 0, $sformatf(
                "case 2, %s: grants%s (LENGTH@TIME from B's take), %0d of %0d reads of STATE_UNSENT break the order%s",
                run.name, times_text(b_at), failures, read_values.size(), read_text));
    expect_true(!early && seen_time.size() > 0, $sformatf(
                "case 2, %s: grants%s (LENGTH@TIME from B's take), expected whole-MSS grants in sequence from B + %0d",
                run.name, times_text(b_at), offset));
    expect_true(drops_seen == 0 && !status[0] &&
                longint'(unsent) == run.final_unsent - longint'(DOOR_MSS) * seen_time.size(), $sformatf(
                "case 2, %s: after %0d grants STATE_UNSENT reads %0d (expected %0d), CNT_DOORBELL_DROPS rose by %0d, IRQ_STATUS %0h",
                run.name, seen_time.size(), unsent, run.final_unsent - longint'(DOOR_MSS) * seen_time.size(),
                drops_seen, status));

    // Count the sample
    between_cases++;
    between_cases_lead[lead]++;
    between_reads += read_values.size();
    between_bad_reads += failures;
    if (bad) begin
      between_bad++;
      between_bad_lead[lead]++;
      if (seen_time.size() > 0) begin
        between_time_low = min2(between_time_low, seen_time[0] - b_at);
        between_time_high = max2(between_time_high, seen_time[0] - b_at);
      end
    end
    $display("[%0d] case 2, %s: grants%s, reads (value@completion from B)%s%s", now(), run.name,
             times_text(b_at), values_text, text_if(bad, ", violation"));
  endtask

  // ------------------------------------------------------------------
  // cc_doorbell_window_split
  // ------------------------------------------------------------------

  task test_window_split();
    int f = DOOR_FLOW;
    int g = DOOR_OTHER;
    int missed_before;
    score.log_grants = 1;
    set_param(REG_PERIOD, 10);
    set_param(REG_BURST, DOOR_BURST);
    configure(f, 1, 1, DOOR_MSS, DOOR_RATE);

    // Run case 1
    $display("[%0d] case 1: flow %0d alone, base %0d, A %0d, B %0d", now(), f, NEAR_BASE, NEAR_A, NEAR_B);
    for (int lead = DOOR_LEAD_MAX; lead >= 1; lead--) begin
      for (int gap = 1; gap <= 4; gap++)
        for (int offset = DB_WINDOW; offset <= DOOR_OFFSET_MAX; offset++) begin
          bit placed = 0;
          near_planned++;
          for (int attempt = 0; attempt < DOOR_ATTEMPTS && !placed; attempt++) begin
            near_sample(f, lead, gap, offset, placed);
            if (!placed) attempts_missed++;
          end
          if (!placed) begin
            near_unplaced++;
            expect_true(0, $sformatf("case 1: A at tick - %0d, B at A + %0d, bucket back at B + %0d not placed in %0d attempts",
                                     lead, gap, offset, DOOR_ATTEMPTS));
          end
        end
      $display("[%0d] case 1, A at tick - %0d done: %0d cases run, %0d violating so far", now(), lead, near_cases,
               near_bad);
    end
    if (score.flow[f].enabled) disable_flow(f);
    wait_not_busy(f, 2000);
    $display("[%0d] case 1 summary: %0d of %0d cases run, %0d violating (%0d with B applied after the grant), %0d attempts missed their placement",
             now(), near_cases, near_planned, near_bad, near_applied, attempts_missed);

    // Run case 2
    $display("[%0d] case 2: flow %0d, other flow %0d, base %0d, A %0d, X %0d, B %0d", now(), f, g, BETWEEN_BASE,
             BETWEEN_A, BETWEEN_X, BETWEEN_B);
    start_flow(g, 1, 1, DOOR_MSS, 'hFFFFF);
    missed_before = attempts_missed;
    for (int lead = DOOR_LEAD_MAX; lead >= 1; lead--) begin
      for (int gap = 2; gap <= 3; gap++)
        for (int offset = DB_WINDOW; offset <= DOOR_OFFSET_MAX; offset++) begin
          bit placed = 0;
          between_planned++;
          for (int attempt = 0; attempt < DOOR_ATTEMPTS && !placed; attempt++) begin
            between_sample(f, g, lead, gap, offset, placed);
            if (!placed) attempts_missed++;
          end
          if (!placed) begin
            between_unplaced++;
            expect_true(0, $sformatf("case 2: A at tick - %0d, B at A + %0d, bucket back at B + %0d not placed in %0d attempts",
                                     lead, gap, offset, DOOR_ATTEMPTS));
          end
        end
      $display("[%0d] case 2, A at tick - %0d done: %0d cases run, %0d violating so far", now(), lead,
               between_cases, between_bad);
    end
    $display("[%0d] case 2 summary: %0d of %0d cases run, %0d violating, %0d of %0d reads breaking the order, %0d attempts missed their placement",
             now(), between_cases, between_planned, between_bad, between_bad_reads, between_reads,
             attempts_missed - missed_before);

    // Print the violations by lead
    for (int lead = DOOR_LEAD_MAX; lead >= 1; lead--)
      $display("[%0d] A at tick - %0d: case 1 %0d of %0d violating, case 2 %0d of %0d violating", now(), lead,
               near_bad_lead[lead], near_cases_lead[lead], between_bad_lead[lead], between_cases_lead[lead]);
    if (near_bad > 0)
      $display("[%0d] case 1: first grant of the violating cases at B + %0d to B + %0d", now(), near_time_low,
               near_time_high);
    if (between_bad > 0)
      $display("[%0d] case 2: first grant of the violating cases at B + %0d to B + %0d", now(), between_time_low,
               between_time_high);
    score.log_grants = 0;
    final_check();

    // Fail a plan that did not run
    expect_true(near_unplaced == 0 && near_cases == near_planned && near_planned == 432, $sformatf(
                "case 1: %0d of %0d planned cases run, 432 in the plan", near_cases, near_planned));
    expect_true(between_unplaced == 0 && between_cases == between_planned && between_planned == 216, $sformatf(
                "case 2: %0d of %0d planned cases run, 216 in the plan", between_cases, between_planned));
  endtask

  task run(string name);
    case (name)
      "cc_doorbell_window_split": begin
        test_name = name;
        start_up();
        $display("[%0d] %s starts", now(), name);
        test_window_split();
      end
      default: super.run(name);
    endcase
  endtask
endclass
