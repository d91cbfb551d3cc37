// Runs of doorbells of one flow

class frb_cc_tb_run;
  string name;

  // Boundary kind (0 exactly at the top, 1 one byte past, 2 well past, -1
  // none) and the position of the boundary doorbell among the run flow's
  int kind = -1;
  int position = -1;

  // Unsent bytes of the run flow before the run, and each doorbell: the
  // flow by letter (0 the run flow), its bytes and the cycles after the
  // doorbell before it. The run flow's first doorbell is due lead cycles
  // before its tick.
  longint start;
  int letter[$];
  longint bytes[$];
  int gap[$];
  int lead;

  // A read or a disable of the run flow aimed at a doorbell of the run
  bit read_set;
  logic [11:0] read_addr;
  bit cut;
  int action_index;
  int action_offset;

  // Expected: fate of each doorbell (0 applied, 1 dropped at the intake,
  // 2 dropped for overflow) and the run flow's unsent bytes after each of
  // its doorbells
  int fate[$];
  longint prefix[$];
  longint final_unsent;
  int drops;
  bit fit_after_drop;
  bit reached_top;

  // Seen at the ports
  int log_index;
  int stall_before;
  longint taken[$];
  int taken_fate[$];
  bit stalled;
  longint read_setup;
  longint read_complete;
  logic [31:0] read_data;
  longint cut_cycle = -1;
endclass

class frb_cc_tb_runs extends frb_cc_tb_mutant;
  localparam longint TOP = 64'hFFFF_FFFF;
  localparam int KINDS = 3;
  localparam int POSITIONS = 3;
  localparam int NEAR_LEAD = 7;
  localparam int GAP_MAX = 3;
  localparam int LENGTH_MAX = 8;

  // A flow's queued doorbells can be applied later than the window D after
  // they are taken, and keep the flow BUSY until then (cc_doorbell_runs_busy
  // shows it). Tests other than that one wait this long after a flow's last
  // doorbell before they read its state or poll its BUSY.
  localparam int QUEUE_DRAIN = 80;

  // Cases of cc_doorbell_runs_overflow
  int case_runs[KINDS][POSITIONS];
  int case_near[KINDS][POSITIONS];
  int length_near[LENGTH_MAX + 2];
  int fit_after_drop_runs[POSITIONS];
  int special_runs;
  int special_planned;
  int held_runs;
  int near_runs;
  int away_runs;
  int stalled_runs;
  int overflow_drops;

  // Cases of cc_doorbell_runs_mixed
  int pattern_near[$];
  int pattern_away[$];
  int cut_planned;
  int cut_mid;
  int cut_held;
  int read_inside[3];
  int read_partial;
  int busy_seen;
  int mixed_overflow;
  int mixed_fit_after_drop;

  // State of cc_doorbell_runs_random
  int burst_flow = -1;
  longint burst_first;
  longint burst_last;
  longint burst_end[FLOWS];
  bit toggling[FLOWS];
  bit reading[FLOWS];
  int held_flow = -1;
  longint held_plan;
  int burst_lengths[LENGTH_MAX + 1];
  int burst_near;
  int burst_stalled;
  int burst_cut;
  int burst_doorbells;
  int bursts;
  int held_bursts;
  int held_overflow;
  int held_fit_after_drop;
  int held_top;
  int aimed_disables;
  int other_disables;

  function new(virtual frb_cc_tb_if vif);
    super.new(vif);
  endfunction

  function string boundary_name(int kind);
    case (kind)
      0: return "exactly at the top";
      1: return "one byte past";
      2: return "well past";
      default: return "special";
    endcase
  endfunction

  function string position_name(int position);
    case (position)
      0: return "first";
      1: return "middle";
      2: return "last";
      default: return "-";
    endcase
  endfunction

  function string text_if(bit condition, string yes, string no = "");
    return condition ? yes : no;
  endfunction

  function longint period();
    return longint'(1) << score.period_bits();
  endfunction

  // ------------------------------------------------------------------
  // Planning
  // ------------------------------------------------------------------

  // Apply the run flow's doorbells in the order taken, as the engine must.
  // Doorbells of a cut run taken after the disable are dropped at the
  // intake.
  function void settle(frb_cc_tb_run run);
    longint unsent = run.start;
    bit dropped = 0;
    run.fate.delete();
    run.prefix.delete();
    run.drops = 0;
    run.fit_after_drop = 0;
    run.reached_top = 0;
    run.prefix.push_back(unsent);
    foreach (run.bytes[i]) begin
      int fate = 0;
      if (run.letter[i] == 0) begin
        if (run.bytes[i] == 0 || (run.cut_cycle >= 0 && run.taken.size() > i &&
                                  run.taken[i] > run.cut_cycle))
          fate = 1;
        else if (unsent + run.bytes[i] > TOP) fate = 2;
        else begin
          unsent += run.bytes[i];
          if (dropped) run.fit_after_drop = 1;
          if (unsent == TOP) run.reached_top = 1;
        end
        if (fate == 2) dropped = 1;
        if (fate != 0) run.drops++;
        run.prefix.push_back(unsent);
      end
      run.fate.push_back(fate);
    end
    run.final_unsent = unsent;
  endfunction

  function void add_doorbell(frb_cc_tb_run run, int letter, longint bytes, int gap);
    run.letter.push_back(letter);
    run.bytes.push_back(bytes);
    run.gap.push_back(run.bytes.size() == 1 ? 0 : gap);
  endfunction

  function int random_gap();
    return $urandom_range(GAP_MAX, 1);
  endfunction

  // A run of one flow whose boundary doorbell is the first, a middle or
  // the last one. Doorbells before it fit. A small backlog is lifted by a
  // large doorbell first when the boundary must go well past the top.
  function frb_cc_tb_run boundary_run(int kind, int position, int length, bit near_top);
    frb_cc_tb_run run = new();
    int k;
    longint s;
    longint room;
    longint b;
    bit tight = $urandom_range(3) == 0;
    if (position == 1 && length < 3) length = 3;
    k = position == 0 ? 0 : (position == 2 ? length - 1 : $urandom_range(length - 2, 1));
    run.kind = kind;
    run.position = position;
    if (near_top) run.start = TOP - longint'($urandom_range(200000, 50000));
    else if (kind == 2 && k == 0) run.start = longint'($urandom_range(1 << 28, 1 << 24));
    else run.start = longint'($urandom_range(4000, 1));
    s = run.start;
    for (int i = 0; i < length; i++) begin
      room = TOP - s;
      if (i < k) begin
        if (!near_top && kind == 2 && i == k - 1 && s < (longint'(1) << 24))
          b = longint'($urandom_range(32'hC000_0000, 32'h4000_0000));
        else b = longint'($urandom_range(4000, 1));
      end else if (i == k) begin
        case (kind)
          0: b = room;
          1: b = room + 1;
          default: b = room + longint'($urandom_range(32'(s), 1 << 20));
        endcase
      end else if (i == k + 1 && kind != 0) begin
        b = $urandom_range(2) == 0 ? room : longint'($urandom_range(32'(min2(room, 4000)), 1));
      end else begin
        case ($urandom_range(3))
          0, 1: b = longint'($urandom_range(4000, 1));
          2: b = room + 1;
          default: b = longint'($urandom_range(32'hFFFF_FFFF, 32'h8000_0000));
        endcase
      end
      if (s + b <= TOP) s += b;
      add_doorbell(run, 0, b, tight ? 1 : random_gap());
    end
    run.name = $sformatf("%s at the %s of %0d", boundary_name(kind), position_name(position), length);
    return run;
  endfunction

  // Runs whose sums wrap a narrow adder, and drops at the intake and for
  // overflow in one run
  function frb_cc_tb_run special_run(int index);
    frb_cc_tb_run run = new();
    longint half = longint'(1) << 31;
    longint quarter = longint'(1) << 30;
    case (index)
      0: begin
        run.start = 5;
        run.bytes = '{TOP, TOP, 2, 100};
      end
      1: begin
        run.start = 0;
        run.bytes = '{half, half};
      end
      2: begin
        run.start = 0;
        run.bytes = '{half, half - 1, 1};
      end
      3: begin
        run.start = 100;
        run.bytes = '{quarter, quarter, quarter, quarter};
      end
      4: begin
        run.start = TOP - 10;
        run.bytes = '{5, TOP, 5, 1};
      end
      5: begin
        run.start = 1;
        run.bytes = '{TOP, TOP, TOP, TOP, TOP, 1};
      end
      6: begin
        run.start = TOP - 8;
        run.bytes = '{1, 1, 1, 1, 1, 1, 1, 1, 1};
      end
      7: begin
        run.start = 3;
        run.bytes = '{TOP - 4, 0, 1, 1};
      end
      8: begin
        run.start = (longint'(1) << 32) - (longint'(1) << 20);
        run.bytes = '{longint'(1) << 19, longint'(1) << 19, longint'(1) << 19};
      end

      // Sums with the backlog that wrap 34 bits
      9: begin
        run.start = half;
        run.bytes = '{3 * quarter + quarter / 2, 3 * quarter + quarter / 2, 3 * quarter + quarter / 2,
                      3 * quarter + quarter / 2};
      end
      10: begin
        run.start = TOP - 3;
        run.bytes = '{TOP, TOP, TOP, TOP};
      end
      default: begin
        run.start = TOP - 1;
        run.bytes = '{1, 1, 1, 1};
      end
    endcase
    foreach (run.bytes[i]) begin
      run.letter.push_back(0);
      run.gap.push_back(i == 0 ? 0 : 1 + i % GAP_MAX);
    end
    run.name = $sformatf("special %0d", index);
    return run;
  endfunction

  // Spread the run flow's doorbells over a pattern of letters, the others
  // going to flows with bytes of their own
  function void interleave(frb_cc_tb_run run, string pattern, int other_bytes);
    longint own[$] = run.bytes;
    int next = 0;
    run.bytes.delete();
    run.letter.delete();
    run.gap.delete();
    for (int i = 0; i < pattern.len(); i++) begin
      int letter = pattern[i] - "A";
      longint b;
      if (letter == 0) begin
        b = own[next];
        next++;
      end else b = longint'($urandom_range(other_bytes, 1));
      add_doorbell(run, letter, b, random_gap());
    end
  endfunction

  function int count_letter(string pattern, byte letter);
    int n = 0;
    for (int i = 0; i < pattern.len(); i++) if (pattern[i] == letter) n++;
    return n;
  endfunction

  // Planned cycle of doorbell index when the first is due at first
  function longint planned_cycle(frb_cc_tb_run run, longint first, int index);
    longint at = first;
    for (int i = 1; i <= index; i++) at += run.gap[i];
    return at;
  endfunction

  function int first_own(frb_cc_tb_run run);
    foreach (run.letter[i]) if (run.letter[i] == 0) return i;
    return 0;
  endfunction

  // First cycle from which a span of cycles keeps 40 cycles clear of the
  // tick of every enabled flow
  function longint quiet_start(longint from, int span);
    longint t = from;
    bit moved = 1;
    while (moved) begin
      moved = 0;
      for (int f = 0; f < FLOWS; f++) begin
        longint tick;
        if (!score.flow[f].enabled) continue;
        tick = score.next_tick(f, t - 40);
        if (tick <= t + span + 40) begin
          t = tick + 41;
          moved = 1;
        end
      end
    end
    return t;
  endfunction

  // Cycles from a doorbell taken in cycle t to its flow's next tick
  function longint tick_lead(int f, longint t);
    return score.next_tick(f, t) - t;
  endfunction

  // ------------------------------------------------------------------
  // Sending a run
  // ------------------------------------------------------------------

  // Queue the run's doorbells from cycle first on, make the read or the
  // disable it asks for, and wait until every doorbell is taken
  task perform_run(frb_cc_tb_run run, int flows[3], longint first);
    longint action_at = -1;
    run.log_index = score.door_log_cycle.size();
    run.stall_before = db.stall_cycles;
    foreach (run.bytes[i]) begin
      doorbell(flows[run.letter[i]], run.bytes[i], planned_cycle(run, first, i));
      if (i == run.action_index) action_at = planned_cycle(run, first, i) + run.action_offset;
    end

    if (run.read_set) begin
      bit slverr, done;
      wait_until(action_at);
      apb.transfer(0, run.read_addr, '0, 4'h0, run.read_data, slverr, done, run.read_setup);
      run.read_complete = now() - 1;
      expect_true(done && !slverr, $sformatf("%s: read of %03h refused", run.name, run.read_addr));
    end
    if (run.cut) begin
      wait_until(action_at - 1);
      disable_flow(flows[0]);
      run.cut_cycle = score.flow[flows[0]].disable_cycle;
    end

    while (!db.idle()) cycles(1);
    run.taken.delete();
    run.taken_fate.delete();
    foreach (run.bytes[i]) begin
      int k = run.log_index + i;
      bit present = k < score.door_log_cycle.size();
      expect_true(present && score.door_log_flow[k] == flows[run.letter[i]], $sformatf(
                  "%s: doorbell %0d of the run missing from the log", run.name, i));
      run.taken.push_back(present ? score.door_log_cycle[k] : -1);
      run.taken_fate.push_back(present ? score.door_log_fate[k] : -1);
    end
    run.stalled = db.stall_cycles != run.stall_before;
  endtask

  function string run_text(frb_cc_tb_run run, longint tick);
    string text = "";
    foreach (run.bytes[i]) begin
      string mark = "";
      string other = text_if(run.letter[i] == 1, "B:", text_if(run.letter[i] == 2, "C:"));
      if (run.fate.size() > i) mark = text_if(run.fate[i] == 0, "+", text_if(run.fate[i] == 1, "x", "-"));
      text = {text, $sformatf(" %s%s%0d@%0d", other,
                               mark, run.bytes[i], run.taken[i] - tick)};
    end
    return text;
  endfunction

  // ------------------------------------------------------------------
  // One run of a flow held back near its top
  // ------------------------------------------------------------------

  // Enable the run flow so that no grant can pass while its run is
  // applied, bring its unsent bytes to the run's start, take the run and
  // check the drops, the interrupt and the unsent bytes. The flow is held
  // either by a time-out of every path (three ticks down, at a rate that
  // drains it afterwards) or by one rate unit a path, which leaves every
  // path a whole MSS in debt for at least 2^18 cycles after its first
  // grant. Doorbells of the other flows of a pattern go to flows[1] and
  // flows[2].
  task overflow_case(frb_cc_tb_run run, int flows[3], bit hold, int paths, int mss);
    int f = flows[0];
    frb_cc_tb_flow fl = score.flow[f];
    logic [31:0] data;
    logic [31:0] status;
    longint down = -1;
    longint tick;
    longint first;
    longint grants;
    longint drops_before;
    longint least, most;
    int own = first_own(run);
    bit by_tick;

    // Hold the flow
    configure(f, paths, 1, mss, hold ? 'h40000 : paths);
    enable(f);
    fl.frozen = 1;
    if (hold) begin
      for (int p = 0; p < paths; p++) feedback(f, p, 3);
      wait_streams_idle();
      down = score.next_tick(f, fb.taken_cycle + FB_LEAD);
      wait_until(down + 8);
      flow_status(f, status);
      expect_true(status[STATUS_PATHS_UP_LSB+:PATHS] == 0, $sformatf(
                  "%s: flow %0d PATHS_UP %b after its time-outs", run.name, f,
                  status[STATUS_PATHS_UP_LSB+:PATHS]));
    end else begin
      longint start = now();
      doorbell(f, longint'(paths) * mss);
      while (fl.grants < paths && now() - start < 2000) cycles(1);
      expect_true(fl.grants == paths, $sformatf("%s: flow %0d made %0d of its %0d first grants",
                                                run.name, f, fl.grants, paths));
    end
    if (run.start > 0) doorbell(f, run.start);
    wait_streams_idle();
    cycles(80);
    grants = fl.grants;

    // Start from a known state
    write_expect(REG_IRQ_STATUS, 32'h7, 0, "clear IRQ_STATUS");
    read_expect(REG_IRQ_STATUS, 0, '1, {run.name, ": IRQ_STATUS before the run"});
    read_state(f, 0, REG_STATE_UNSENT, data);
    expect_true(longint'(data) == run.start, $sformatf("%s: STATE_UNSENT %0d before the run, expected %0d",
                                                       run.name, data, run.start));
    drops_before = score.count_doorbell_drops;

    // Place the run's first own doorbell lead cycles before a tick
    if (hold) tick = down + period();
    else tick = score.next_tick(f, now() + max2(run.lead, 0) + 40);
    first = tick - run.lead - (planned_cycle(run, 0, own) - planned_cycle(run, 0, 0));
    expect_true(first > now() + 1, $sformatf("%s: run due in cycle %0d, too late", run.name, first));
    perform_run(run, flows, first);
    settle(run);
    cycles(100);

    // Drops, the interrupt and the unsent bytes against the plan
    read_expect(REG_CNT_DOORBELLS, 32'(score.count_doorbells), '1, {run.name, ": CNT_DOORBELLS"});
    read_value(REG_CNT_DOORBELL_DROPS, data);
    expect_true(longint'(data) == score.count_doorbell_drops && score.count_doorbell_drops -
                drops_before == run.drops, $sformatf(
                "%s: CNT_DOORBELL_DROPS %0d, scoreboard %0d, %0d drops planned in the run", run.name,
                data, score.count_doorbell_drops, run.drops));
    read_value(REG_IRQ_STATUS, status);
    expect_true(status == 32'(run.drops > 0) && vif.irq === status[0], $sformatf(
                "%s: IRQ_STATUS %08h and irq %b after %0d drops", run.name, status, vif.irq, run.drops));
    read_state(f, 0, REG_STATE_UNSENT, data);
    expect_true(longint'(data) == run.final_unsent && fl.unsent() == run.final_unsent, $sformatf(
                "%s: STATE_UNSENT %0d, scoreboard %0d, planned %0d", run.name, data, fl.unsent(),
                run.final_unsent));
    read_value(REG_STATE_SEQUENCE, data);
    expect_true(longint'(data) == (fl.granted & TOP), $sformatf("%s: STATE_SEQUENCE %0d, expected %0d",
                                                                run.name, data, fl.granted));
    least = longint'(frb_cc_model_unsent(f, 32'(now()), 0));
    most = longint'(frb_cc_model_unsent(f, 32'(now()), 1));
    expect_true(least == run.final_unsent && most == run.final_unsent, $sformatf(
                "%s: model holds %0d to %0d unsent bytes, planned %0d", run.name, least, most,
                run.final_unsent));
    foreach (run.fate[i])
      expect_true(run.taken_fate[i] == run.fate[i], $sformatf(
                  "%s: scoreboard gave doorbell %0d fate %0d, planned %0d", run.name, i,
                  run.taken_fate[i], run.fate[i]));
    expect_true(fl.grants == grants, $sformatf(
                "%s: flow %0d made a grant while its run was applied, so the overflow is not judged",
                run.name, f));
    write_expect(REG_IRQ_STATUS, 32'h7, 0, "clear IRQ_STATUS");

    by_tick = tick_lead(f, run.taken[own]) >= 1 && tick_lead(f, run.taken[own]) <= NEAR_LEAD;
    $display("[%0d] %s on flow %0d (%s, K = %0d, MSS %0d): start %0d, final %0d, %0d drops, tick %0d, lead %0d%s:%s",
             now(), run.name, f, text_if(hold, "paths down", "one rate unit"), paths, mss, run.start,
             run.final_unsent, run.drops, tick, tick - run.taken[own], text_if(run.stalled, ", db_tready low"),
             run_text(run, tick));
    overflow_drops += run.drops;
    if (by_tick) near_runs++;
    else if (tick - run.taken[own] > 64) away_runs++;
    if (run.stalled) stalled_runs++;
    if (by_tick || run.stalled) held_runs++;
    if (run.kind >= 0) begin
      case_runs[run.kind][run.position]++;
      if (by_tick) case_near[run.kind][run.position]++;
      if (run.fit_after_drop) fit_after_drop_runs[run.position]++;
    end
    if (by_tick && run.bytes.size() <= LENGTH_MAX + 1) length_near[run.bytes.size()]++;

    // Let the paths come back and grant from the new backlog, or disable
    if (hold) begin
      longint start;
      wait_until(down + 3 * period() + 8);
      start = now();
      if (fl.unsent() <= 400000) begin
        while ((fl.unsent() > 0 || vif.gr_tvalid === 1'b1) && now() - start < 40000) cycles(1);
        expect_true(fl.unsent() == 0, $sformatf("%s: flow %0d left %0d bytes ungranted", run.name,
                                                f, fl.unsent()));
      end else begin
        while (fl.grants < grants + 12 && now() - start < 40000) cycles(1);
        expect_true(fl.grants >= grants + 12, $sformatf("%s: flow %0d made %0d grants after its paths came back",
                                                        run.name, f, fl.grants - grants));
      end
    end
    disable_flow(f);
    wait_not_busy(f, 20000);
    read_state(f, 0, REG_STATE_UNSENT, data);
    expect_true(longint'(data) == fl.unsent(), $sformatf("%s: STATE_UNSENT %0d after the disable, expected %0d",
                                                         run.name, data, fl.unsent()));
    read_value(REG_STATE_SEQUENCE, data);
    expect_true(longint'(data) == (fl.granted & TOP), $sformatf(
                "%s: STATE_SEQUENCE %0d after the disable, expected %0d", run.name, data, fl.granted));
  endtask

  // Counters and the state of some flows with the engine idle
  task idle_check(string what, int flows[$]);
    logic [31:0] data;
    wait_streams_idle();
    wait_drained();
    while (vif.gr_tvalid === 1'b1) cycles(1);
    cycles(80);
    expect_true(!score.counters_open, {what, ": the scoreboard lost track of a flow's bytes"});
    for (int i = 0; i < 8; i++) begin
      read_value(REG_CNT_DOORBELLS + 12'(4 * i), data);
      expect_true(longint'(data) == (score.counter(i) & TOP), $sformatf(
                  "%s: counter %03h reads %0d, expected %0d", what, REG_CNT_DOORBELLS + 12'(4 * i),
                  data, score.counter(i)));
    end
    foreach (flows[i]) begin
      frb_cc_tb_flow fl = score.flow[flows[i]];
      longint least, most;
      read_state(flows[i], 0, REG_STATE_UNSENT, data);
      expect_true(longint'(data) == fl.unsent(), $sformatf("%s: flow %0d STATE_UNSENT %0d, expected %0d",
                                                           what, flows[i], data, fl.unsent()));
      read_value(REG_STATE_SEQUENCE, data);
      expect_true(longint'(data) == (fl.granted & TOP), $sformatf(
                  "%s: flow %0d STATE_SEQUENCE %0d, expected %0d", what, flows[i], data, fl.granted));
      least = longint'(frb_cc_model_unsent(flows[i], 32'(now()), 0));
      most = longint'(frb_cc_model_unsent(flows[i], 32'(now()), 1));
      expect_true(least == fl.unsent() && most == fl.unsent(), $sformatf(
                  "%s: model holds %0d to %0d unsent bytes of flow %0d, expected %0d", what, least,
                  most, flows[i], fl.unsent()));
    end
    $display("[%0d] %s: counters and state of %0d flows match, %0d doorbells, %0d drops, %0d grants",
             now(), what, flows.size(), score.count_doorbells, score.count_doorbell_drops,
             score.count_grants);
  endtask

  // ------------------------------------------------------------------
  // cc_doorbell_runs_overflow
  // ------------------------------------------------------------------

  task test_runs_overflow();
    int flows[4] = '{5, 22, 39, 56};
    int lengths[6] = '{2, 3, 4, 5, 6, 8};
    int mss_choices[3] = '{64, 1500, 9216};
    frb_cc_tb_run runs[$];
    bit missing = 0;
    set_param(REG_PERIOD, 10);
    set_param(REG_RATE_MIN, 1);
    set_param(REG_HOLD_TICKS, 3);
    set_param(REG_IRQ_ENABLE, 1);
    db.gap_percent = 0;

    // Every boundary kind at every position, near the top and from a
    // small backlog, each a few cycles before the flow's tick
    for (int near_top = 0; near_top < 2; near_top++)
      for (int kind = 0; kind < KINDS; kind++)
        for (int position = 0; position < POSITIONS; position++) begin
          frb_cc_tb_run run = boundary_run(kind, position, lengths[runs.size() % 6], near_top);
          run.lead = 1 + runs.size() % NEAR_LEAD;
          runs.push_back(run);
        end

    // Narrow sums and mixed drops, then random runs near, away from and
    // just after the tick
    special_planned = 12;
    for (int i = 0; i < special_planned; i++) begin
      frb_cc_tb_run run = special_run(i);
      run.lead = 1 + i % NEAR_LEAD;
      runs.push_back(run);
    end
    for (int i = 0; i < 10; i++) begin
      frb_cc_tb_run run = boundary_run($urandom_range(KINDS - 1), $urandom_range(POSITIONS - 1),
                                       $urandom_range(LENGTH_MAX, 2), $urandom_range(1));
      case (i % 4)
        0, 1: run.lead = $urandom_range(NEAR_LEAD, 1);
        2: run.lead = $urandom_range(600, 300);
        default: run.lead = -int'($urandom_range(3));
      endcase
      runs.push_back(run);
    end
    $display("[%0d] %0d runs planned", now(), runs.size());

    foreach (runs[i]) begin
      int run_flows[3] = '{flows[i % 4], -1, -1};
      bit hold = i % 2 == 0;
      int paths = hold ? 1 + (i / 2) % 2 : 1 + (i / 2) % 4;
      settle(runs[i]);
      overflow_case(runs[i], run_flows, hold, paths, mss_choices[i % 3]);
      if (runs[i].kind < 0) special_runs++;
      if (i % 8 == 7) $display("[%0d] %0d of %0d runs done, %0d overflow drops so far", now(), i + 1,
                               runs.size(), overflow_drops);
    end

    // Runs of each kind, and whether each planned case was met
    for (int kind = 0; kind < KINDS; kind++)
      for (int position = 0; position < POSITIONS; position++) begin
        $display("[%0d] %s at the %s: %0d runs, %0d of them 1 to %0d cycles before the tick", now(),
                 boundary_name(kind), position_name(position), case_runs[kind][position],
                 case_near[kind][position], NEAR_LEAD);
        if (case_near[kind][position] == 0) missing = 1;
      end
    foreach (lengths[i]) begin
      $display("[%0d] runs of %0d doorbells before the tick: %0d", now(), lengths[i],
               length_near[lengths[i]]);
      if (length_near[lengths[i]] == 0) missing = 1;
    end
    $display("[%0d] overflow runs: %0d held (%0d before the tick, %0d with db_tready low), %0d away from it, %0d specials, a fit after a drop in %0d first and %0d middle runs, %0d overflow drops",
             now(), held_runs, near_runs, stalled_runs, away_runs, special_runs,
             fit_after_drop_runs[0], fit_after_drop_runs[1], overflow_drops);
    final_check();

    // Judge the plan after the final check, because a failed check stops
    // the run in Verilator
    expect_true(!missing, "a boundary kind, position or run length was never taken before the tick");
    expect_true(stalled_runs > 0, "no run filled the doorbell queue");
    expect_true(away_runs > 0, "no run was taken away from the tick");
    expect_true(fit_after_drop_runs[0] > 0 && fit_after_drop_runs[1] > 0,
                "no run had a doorbell fit after a dropped one at the first and middle positions");
    expect_true(special_runs == special_planned, $sformatf("%0d of %0d special runs taken", special_runs,
                                                           special_planned));
  endtask

  // ------------------------------------------------------------------
  // cc_doorbell_runs_mixed
  // ------------------------------------------------------------------

  localparam int MIXED_PATTERNS = 11;

  function string mixed_pattern(int index);
    case (index)
      0: return "AABAA";
      1: return "ABAB";
      2: return "ABBA";
      3: return "AAABBB";
      4: return "BAAAA";
      5: return "AAAAB";
      6: return "ABACA";
      7: return "AABBAACC";
      8: return "ABABABAB";
      9: return "AAAAAA";
      default: return "ABCABC";
    endcase
  endfunction

  // Bytes for the run flow of an interleaved run. Small ones make every
  // grant shorter than MSS, so its LENGTH shows which doorbells it saw.
  function frb_cc_tb_run plain_run(string pattern, int mss, bit short_bytes = 0);
    frb_cc_tb_run run = new();
    int own = count_letter(pattern, "A");
    run.start = 0;
    for (int i = 0; i < own; i++)
      add_doorbell(run, 0, $urandom_range(short_bytes ? 200 : 2 * mss, 1), 1);
    interleave(run, pattern, 2000);
    foreach (run.gap[i]) if (i > 0 && $urandom_range(99) < 15) run.gap[i] = $urandom_range(10, 4);
    run.name = pattern;
    return run;
  endfunction

  // First cycle of a run whose first own doorbell lands lead cycles before
  // the flow's tick, or clear of every tick when away
  function longint place_run(frb_cc_tb_run run, int f, bit by_tick, int lead);
    int own = first_own(run);
    longint lead_in = planned_cycle(run, 0, own);
    longint span = planned_cycle(run, 0, run.bytes.size() - 1);
    longint tick;
    if (!by_tick) return quiet_start(now() + 10, int'(span));
    tick = score.next_tick(f, now() + lead_in + lead + 12);
    return tick - lead - lead_in;
  endfunction

  task random_sink();
    sink.mode = $urandom_range(2);
    sink.ready_percent = $urandom_range(90, 20);
  endtask

  task test_runs_mixed();
    int a_flows[3] = '{3, 20, 41};
    int a_mss[3] = '{1500, 700, 9216};
    int b_flow = 9;
    int c_flow = 52;
    int z_flow = 30;
    int busy_flows[$] = '{3, 20, 41, 9, 52};
    int runs = 0;
    bit missing = 0;
    set_param(REG_PERIOD, 11);
    set_param(REG_RATE_MIN, 1);
    set_param(REG_HOLD_TICKS, 3);
    set_param(REG_IRQ_ENABLE, 7);
    db.gap_percent = 0;
    for (int i = 0; i < MIXED_PATTERNS; i++) begin
      pattern_near.push_back(0);
      pattern_away.push_back(0);
    end
    start_flow(3, 1, 1, 1500, 'h10000);
    start_flow(20, 3, 0, 700, 'h60000);
    start_flow(41, 4, 1, 9216, 'hFFFFF);
    start_flow(9, 2, 1, 256, 'h20000);
    start_flow(52, 1, 0, 64, 'h8000);

    // Interleaved runs near and away from the run flow's tick
    $display("[%0d] interleaved runs", now());
    for (int i = 0; i < 3 * MIXED_PATTERNS; i++) begin
      int k = i % 3;
      int pattern = i % MIXED_PATTERNS;
      int run_flows[3] = '{a_flows[k], b_flow, c_flow};
      bit by_tick = i % 4 != 3;
      int lead = $urandom_range(NEAR_LEAD, 1);
      frb_cc_tb_run run = plain_run(mixed_pattern(pattern), a_mss[k], i % 2);
      longint first;
      longint tick;
      random_sink();
      first = place_run(run, a_flows[k], by_tick, lead);
      if (i % 5 == 4) fork
        begin
          sink.stall = 1;
          cycles($urandom_range(200, 50));
          sink.stall = 0;
        end
      join_none
      perform_run(run, run_flows, first);
      settle(run);
      tick = score.next_tick(a_flows[k], run.taken[first_own(run)]);
      if (tick - run.taken[first_own(run)] >= 1 && tick - run.taken[first_own(run)] <= NEAR_LEAD)
        pattern_near[pattern]++;
      else pattern_away[pattern]++;
      $display("[%0d] run %s of flow %0d, sink mode %0d, tick %0d%s:%s", now(), run.name,
               a_flows[k], sink.mode, tick, text_if(run.stalled, ", db_tready low"), run_text(run, tick));
      runs++;
      if (runs % 11 == 0) begin
        sink.stall = 0;
        idle_check($sformatf("after %0d interleaved runs", runs), busy_flows);
      end
    end

    // A disable that lands inside a run, then an enable
    $display("[%0d] runs cut by a disable", now());
    for (int i = 0; i < 12; i++) begin
      int k = i % 3;
      int offsets[4] = '{-1, 0, 1, 2};
      string patterns[4] = '{"AABAA", "AAAAA", "ABABA", "AAABAA"};
      int run_flows[3] = '{a_flows[k], b_flow, c_flow};
      frb_cc_tb_flow fl = score.flow[a_flows[k]];
      frb_cc_tb_run run = plain_run(patterns[i % 4], a_mss[k]);
      logic [31:0] data;
      longint first;
      longint drops_before = score.count_doorbell_drops;
      int own_seen = 0;
      int accepted = 0;
      int dropped = 0;
      bit late_accept = 0;
      random_sink();
      write_expect(REG_IRQ_STATUS, 32'h7, 0, "clear IRQ_STATUS");
      run.cut = 1;
      foreach (run.letter[j]) begin
        if (run.letter[j] == 0) own_seen++;
        if (run.letter[j] == 0 && own_seen == 2 + i % 2) begin
          run.action_index = j;
          break;
        end
      end
      run.action_offset = offsets[i / 3];
      first = place_run(run, a_flows[k], i % 4 != 3, $urandom_range(NEAR_LEAD, 1));
      perform_run(run, run_flows, first);
      settle(run);
      cut_planned++;
      cycles(QUEUE_DRAIN);
      wait_not_busy(a_flows[k], 20000);
      cycles(100);

      // Doorbells after the disable are dropped and the rest are kept
      foreach (run.letter[j]) begin
        if (run.letter[j] != 0) continue;
        if (run.fate[j] == 0) begin
          accepted++;
          if (run.taken[j] > run.cut_cycle - DB_WINDOW) late_accept = 1;
        end else dropped++;
        expect_true(run.taken_fate[j] == run.fate[j], $sformatf(
                    "cut run %s: scoreboard gave doorbell %0d fate %0d, expected %0d", run.name, j,
                    run.taken_fate[j], run.fate[j]));
      end
      read_value(REG_CNT_DOORBELL_DROPS, data);
      expect_true(longint'(data) == score.count_doorbell_drops &&
                  score.count_doorbell_drops - drops_before == dropped, $sformatf(
                  "cut run %s: CNT_DOORBELL_DROPS %0d, scoreboard %0d, %0d doorbells after the disable",
                  run.name, data, score.count_doorbell_drops, dropped));
      read_expect(REG_IRQ_STATUS, 32'(dropped > 0), '1, {"cut run ", run.name, ": IRQ_STATUS"});
      read_state(a_flows[k], 0, REG_STATE_UNSENT, data);
      expect_true(longint'(data) == fl.unsent(), $sformatf(
                  "cut run %s: STATE_UNSENT %0d after the disable, expected %0d", run.name, data,
                  fl.unsent()));
      read_value(REG_STATE_SEQUENCE, data);
      expect_true(longint'(data) == (fl.granted & TOP), $sformatf(
                  "cut run %s: STATE_SEQUENCE %0d after the disable, expected %0d", run.name, data,
                  fl.granted));
      if (accepted > 0 && dropped > 0) cut_mid++;
      if (accepted > 0 && dropped > 0 && late_accept) cut_held++;
      $display("[%0d] run %s of flow %0d cut by a disable completing in cycle %0d: %0d kept, %0d dropped, %0d bytes unsent, %0d granted:%s",
               now(), run.name, a_flows[k], run.cut_cycle, accepted, dropped, fl.unsent(), fl.granted,
               run_text(run, run.cut_cycle));

      // Enable again and take a doorbell at once
      enable(a_flows[k]);
      doorbell(a_flows[k], $urandom_range(3000, 1));
    end

    // Reads of the held flow's state set up inside a run. Reads of a ready
    // flow inside a run are in cc_doorbell_runs_order.
    $display("[%0d] reads inside runs", now());
    for (int i = 0; i < 18; i++) begin
      logic [11:0] regs[2] = '{REG_STATE_UNSENT, REG_STATE_SEQUENCE};
      int which = i % 3;
      int run_flows[3] = '{z_flow, b_flow, c_flow};
      int n = 3 + i % 4;
      int other_at = i % 2 ? $urandom_range(n - 1, 1) : -1;
      string pattern = "";
      frb_cc_tb_run run;
      logic [11:0] addr = which == 2 ? flow_reg(z_flow, REG_FLOW_STATUS) : regs[which];
      random_sink();
      for (int j = 0; j < n; j++) begin
        if (j == other_at) pattern = {pattern, "B"};
        pattern = {pattern, "A"};
      end
      run = boundary_run($urandom_range(KINDS - 1), $urandom_range(POSITIONS - 1), n,
                         $urandom_range(1));
      interleave(run, pattern, 2000);
      run.read_set = 1;
      run.read_addr = addr;
      run.action_index = 1 + i % 3;
      run.action_offset = i % 2;
      run.lead = $urandom_range(NEAR_LEAD, 1);
      run.name = $sformatf("%s in %s with a read of %03h", run.name, pattern, addr);
      settle(run);
      overflow_read_case(run, run_flows);
    end

    // Runs near the top with other flows' doorbells in between
    $display("[%0d] overflow runs mixed with other flows", now());
    for (int i = 0; i < 10; i++) begin
      string pattern = mixed_pattern(i % 8);
      int run_flows[3] = '{z_flow, b_flow, c_flow};
      int own = count_letter(pattern, "A");
      frb_cc_tb_run run = boundary_run(i % KINDS, (i / KINDS) % POSITIONS, own, i % 2);
      if (run.bytes.size() > own) begin
        // A middle boundary needs three doorbells of the run flow
        pattern = "AABAA";
        own = 4;
        run = boundary_run(i % KINDS, 1, own, i % 2);
      end
      interleave(run, pattern, 2000);
      run.name = $sformatf("%s in %s", run.name, pattern);
      run.lead = $urandom_range(NEAR_LEAD, 1);
      random_sink();
      settle(run);
      overflow_case(run, run_flows, 0, 1, 64);
      if (run.drops > 0) mixed_overflow++;
      if (run.fit_after_drop) mixed_fit_after_drop++;
    end

    // A disable inside a run near the top
    for (int i = 0; i < 3; i++) begin
      int run_flows[3] = '{z_flow, b_flow, c_flow};
      frb_cc_tb_run run = boundary_run(i, 0, 4, 1);
      run.cut = 1;
      run.action_index = 2;
      run.action_offset = i - 1;
      run.lead = $urandom_range(NEAR_LEAD, 1);
      run.name = $sformatf("%s cut by a disable", run.name);
      settle(run);
      overflow_cut_case(run, run_flows);
    end

    // Summary, then the end of the test
    sink.stall = 0;
    idle_check("after the mixed runs", busy_flows);
    for (int i = 0; i < MIXED_PATTERNS; i++) begin
      $display("[%0d] pattern %s: %0d runs before the tick, %0d away from it", now(),
               mixed_pattern(i), pattern_near[i], pattern_away[i]);
      if (pattern_near[i] == 0) missing = 1;
    end
    $display("[%0d] cut runs: %0d planned, %0d cut between kept and dropped doorbells, %0d of them with a kept doorbell taken within %0d cycles of the disable",
             now(), cut_planned, cut_mid, cut_held, DB_WINDOW);
    $display("[%0d] reads inside runs: STATE_UNSENT %0d, STATE_SEQUENCE %0d, FLOW_STATUS %0d, %0d unsent reads between the run's first and last value, BUSY seen %0d times",
             now(), read_inside[0], read_inside[1], read_inside[2], read_partial, busy_seen);
    $display("[%0d] mixed overflow runs: %0d with drops, %0d with a fit after a drop", now(),
             mixed_overflow, mixed_fit_after_drop);
    $display("[%0d] %0d grants met a doorbell of their flow inside the window D", now(),
             score.window_choices);
    final_check();

    expect_true(!missing, "an interleaving pattern was never taken before the tick");
    expect_true(cut_mid > 0 && cut_held > 0, "no disable landed between kept and dropped doorbells of a run");
    expect_true(read_inside[0] > 0 && read_inside[1] > 0 && read_inside[2] > 0,
                "a state register was never read inside a run");
    expect_true(busy_seen > 0, "no FLOW_STATUS read inside a run showed BUSY");
    expect_true(mixed_overflow > 0 && mixed_fit_after_drop > 0,
                "no mixed run dropped a doorbell for overflow and then took a smaller one");
  endtask

  // Judge a read of a held flow made inside a run. The unsent bytes must
  // be those after some prefix of the doorbells taken before the read
  // completed, and the sequence must not move.
  task judge_read(frb_cc_tb_run run, int f);
    logic [31:0] value = run.read_data;
    logic [11:0] word = {run.read_addr[11:2], 2'b00};
    int which = word == REG_STATE_UNSENT ? 0 : (word == REG_STATE_SEQUENCE ? 1 : 2);
    bit in_run = run.read_setup >= run.taken[0] && run.read_setup <= run.taken[$];
    if (in_run) read_inside[which]++;
    if (which == 2) begin
      expect_true(value[STATUS_ENABLED_BIT] && (value & ~32'h0000_0F03) == 0, $sformatf(
                  "%s: FLOW_STATUS%0d reads %08h inside the run", run.name, f, value));
      expect_true(value[STATUS_PATHS_UP_LSB+:PATHS] == 4'b0001, $sformatf(
                  "%s: FLOW_STATUS%0d reads %08h, path 0 alone must be up", run.name, f, value));
      if (in_run && value[STATUS_BUSY_BIT]) busy_seen++;
    end else if (which == 1) begin
      expect_true(longint'(value) == (score.flow[f].granted & TOP), $sformatf(
                  "%s: STATE_SEQUENCE %0d inside the run, expected %0d", run.name, value,
                  score.flow[f].granted));
    end else begin
      int taken_before = 0;
      bit found = 0;
      foreach (run.letter[i]) if (run.letter[i] == 0 && run.taken[i] < run.read_complete) taken_before++;
      for (int j = 0; j <= taken_before; j++) if (longint'(value) == run.prefix[j]) found = 1;
      expect_true(found, $sformatf("%s: STATE_UNSENT %0d in cycles %0d to %0d is no prefix of the run",
                                   run.name, value, run.read_setup, run.read_complete));
      if (longint'(value) != run.prefix[0] && longint'(value) != run.prefix[$]) read_partial++;
    end
    $display("[%0d] %s of flow %0d set up in %0d, completed in %0d, reads %08h%s:%s", now(),
             run.name, f, run.read_setup, run.read_complete, value, text_if(in_run, ", inside the run"),
             run_text(run, run.read_setup));
  endtask

  // Enable a flow at one rate unit and let it make its first grant, after
  // which it is held
  task hold_flow(int f);
    frb_cc_tb_flow fl = score.flow[f];
    longint start = now();
    configure(f, 1, 1, 64, 1);
    enable(f);
    fl.frozen = 1;
    doorbell(f, 64);
    while (fl.grants < 1 && now() - start < 2000) cycles(1);
    expect_true(fl.grants == 1, $sformatf("flow %0d made no first grant", f));
  endtask

  // A held flow near its top, read inside its run
  task overflow_read_case(frb_cc_tb_run run, int flows[3]);
    int f = flows[0];
    logic [31:0] data;
    frb_cc_tb_flow fl = score.flow[f];
    longint first;
    hold_flow(f);
    if (run.start > 0) doorbell(f, run.start);
    wait_streams_idle();
    cycles(40);
    read_state(f, 0, REG_STATE_UNSENT, data);
    expect_true(longint'(data) == run.start, $sformatf("%s: STATE_UNSENT %0d before the run, expected %0d",
                                                       run.name, data, run.start));
    first = place_run(run, f, 1, run.lead);
    perform_run(run, flows, first);
    judge_read(run, f);
    cycles(100);
    read_state(f, 0, REG_STATE_UNSENT, data);
    expect_true(longint'(data) == run.final_unsent && fl.unsent() == run.final_unsent, $sformatf(
                "%s: STATE_UNSENT %0d after the run, scoreboard %0d, planned %0d", run.name, data,
                fl.unsent(), run.final_unsent));
    expect_true(fl.grants == 1, $sformatf("%s: flow %0d made %0d grants, expected one", run.name, f,
                                          fl.grants));
    disable_flow(f);
    wait_not_busy(f, 20000);
  endtask

  // A held flow near its top, disabled inside its run
  task overflow_cut_case(frb_cc_tb_run run, int flows[3]);
    int f = flows[0];
    logic [31:0] data;
    frb_cc_tb_flow fl = score.flow[f];
    longint first;
    longint drops_before;
    hold_flow(f);
    if (run.start > 0) doorbell(f, run.start);
    wait_streams_idle();
    cycles(80);
    write_expect(REG_IRQ_STATUS, 32'h7, 0, "clear IRQ_STATUS");
    drops_before = score.count_doorbell_drops;
    first = place_run(run, f, 1, run.lead);
    perform_run(run, flows, first);
    settle(run);
    cycles(QUEUE_DRAIN);
    wait_not_busy(f, 20000);
    cycles(100);
    read_value(REG_CNT_DOORBELL_DROPS, data);
    expect_true(longint'(data) == score.count_doorbell_drops &&
                score.count_doorbell_drops - drops_before == run.drops, $sformatf(
                "%s: CNT_DOORBELL_DROPS %0d, scoreboard %0d, %0d drops expected", run.name, data,
                score.count_doorbell_drops, run.drops));
    read_expect(REG_IRQ_STATUS, 32'(run.drops > 0), '1, {run.name, ": IRQ_STATUS"});
    read_state(f, 0, REG_STATE_UNSENT, data);
    expect_true(longint'(data) == run.final_unsent && fl.unsent() == run.final_unsent, $sformatf(
                "%s: STATE_UNSENT %0d after the disable, scoreboard %0d, expected %0d", run.name, data,
                fl.unsent(), run.final_unsent));
    foreach (run.fate[i])
      expect_true(run.taken_fate[i] == run.fate[i], $sformatf(
                  "%s: scoreboard gave doorbell %0d fate %0d, expected %0d", run.name, i,
                  run.taken_fate[i], run.fate[i]));
    $display("[%0d] %s on flow %0d, disable completing in cycle %0d: start %0d, final %0d, %0d drops:%s",
             now(), run.name, f, run.cut_cycle, run.start, run.final_unsent, run.drops,
             run_text(run, run.cut_cycle));
  endtask

  // ------------------------------------------------------------------
  // cc_doorbell_runs_random
  // ------------------------------------------------------------------

  // Bytes of the held flow, some of them aimed at its top
  function longint held_bytes();
    longint room = TOP - held_plan;
    longint b;
    case ($urandom_range(9))
      0, 1, 2: b = longint'($urandom_range(5000, 1));
      3: b = max2(room, 1);
      4: b = min2(room + 1, TOP);
      5, 6: b = longint'($urandom_range(32'hFFFF_FFFF, 32'h8000_0000));
      7: b = max2(room - longint'($urandom_range(3000)), 1);
      default: b = longint'($urandom_range(1 << 20, 1));
    endcase
    if (held_plan + b <= TOP) held_plan += b;
    return b;
  endfunction

  // Enable the held flow at RATE_MIN, which leaves it in debt for millions
  // of cycles after its first grant, and give it a backlog near the top
  task start_held(int f);
    frb_cc_tb_flow fl = score.flow[f];
    longint start = now();
    configure(f, 1, 1, MSS_MAX, score.get(REG_RATE_MIN));
    enable(f);
    fl.frozen = 1;
    doorbell(f, MSS_MAX);
    while (fl.grants < 1 && now() - start < 20000) cycles(1);
    expect_true(fl.grants == 1, $sformatf("held flow %0d made no first grant", f));
    held_plan = TOP - longint'($urandom_range(3000000, 10000));
    doorbell(f, held_plan);
    while (!db.idle()) cycles(1);
    $display("[%0d] held flow %0d at %0d units a cycle, %0d bytes unsent", now(), f,
             score.get(REG_RATE_MIN), held_plan);
  endtask

  // Disable the held flow once its queue has drained and check its bytes
  task stop_held();
    logic [31:0] data;
    frb_cc_tb_flow fl = score.flow[held_flow];
    wait_until(burst_end[held_flow] + QUEUE_DRAIN);
    disable_flow(held_flow);
    $display("[%0d] held flow %0d disabled in cycle %0d", now(), held_flow,
             score.flow[held_flow].disable_cycle);
    wait_not_busy(held_flow, 20000);
    read_state(held_flow, 0, REG_STATE_UNSENT, data);
    expect_true(longint'(data) == fl.unsent() && fl.unsent() == held_plan, $sformatf(
                "held flow %0d: STATE_UNSENT %0d, scoreboard %0d, planned %0d", held_flow, data,
                fl.unsent(), held_plan));
    expect_true(fl.grants == 1, $sformatf("held flow %0d made %0d grants, expected one", held_flow,
                                          fl.grants));
  endtask

  // A flow for the next burst: the one with the nearest tick when the
  // burst goes before a tick, any other time at random
  function int pick_burst_flow(bit by_tick, int length);
    int candidates[$];
    int best = -1;
    longint best_tick = 0;
    foreach (active[i]) begin
      int f = active[i];
      if (score.flow[f].enabled && !toggling[f] && !reading[f] &&
          cap(f) + score.flow[f].mss - score.flow[f].unsent() >= length)
        candidates.push_back(f);
    end
    if (held_flow >= 0 && score.flow[held_flow].enabled && score.flow[held_flow].grants == 1 &&
        !reading[held_flow] &&
        (candidates.size() == 0 || $urandom_range(4) == 0))
      candidates.push_back(held_flow);
    if (candidates.size() == 0) return -1;
    if (!by_tick) return candidates[$urandom_range(candidates.size() - 1)];
    foreach (candidates[i]) begin
      longint tick = score.next_tick(candidates[i], now() + 3 * LENGTH_MAX + 20);
      if (best < 0 || tick < best_tick) begin
        best = candidates[i];
        best_tick = tick;
      end
    end
    return best;
  endfunction

  task burst_process();
    while (!background_stop) begin
      int length = $urandom_range(LENGTH_MAX, 2);
      bit by_tick = $urandom_range(99) < 35;
      int f;
      int run_flows[3];
      longint first;
      longint tick;
      frb_cc_tb_run run = new();
      int kept = 0;
      int cut = 0;
      cycles($urandom_range(40, 1));
      if (background_stop) break;
      f = pick_burst_flow(by_tick, length);
      if (f < 0) continue;
      run_flows = '{f, f, f};

      // Bytes within the flow's cap, or aimed at the held flow's top
      if (f == held_flow) begin
        run.start = held_plan;
        for (int i = 0; i < length; i++) add_doorbell(run, 0, held_bytes(), random_gap());
      end else begin
        frb_cc_tb_flow fl = score.flow[f];
        longint share_bytes = (cap(f) + fl.mss - fl.unsent()) / length;
        for (int i = 0; i < length; i++) begin
          longint b;
          case ($urandom_range(9))
            0: b = $urandom_range(10, 1);
            1, 2: b = $urandom_range(60000, 1);
            default: b = $urandom_range(3 * fl.mss, 1);
          endcase
          add_doorbell(run, 0, max2(1, min2(b, share_bytes)), random_gap());
        end
      end
      run.name = $sformatf("burst of %0d on flow %0d", length, f);

      // Place the burst a few cycles before the flow's tick, or at once
      if (by_tick) begin
        tick = score.next_tick(f, now() + 3 * LENGTH_MAX + 20);
        first = tick - $urandom_range(NEAR_LEAD, 1);
      end else first = now() + 1;
      burst_flow = f;
      burst_first = first;
      burst_last = planned_cycle(run, first, length - 1);
      perform_run(run, run_flows, first);
      burst_flow = -1;
      burst_end[f] = run.taken[length - 1];

      // Classify the burst as taken
      burst_doorbells += length;
      bursts++;
      burst_lengths[length]++;
      tick = tick_lead(f, run.taken[0]);
      if (tick >= 1 && tick <= NEAR_LEAD) burst_near++;
      if (run.stalled) burst_stalled++;
      foreach (run.taken_fate[i]) begin
        if (run.taken_fate[i] == 0) kept++;
        if (run.taken_fate[i] == 1) cut++;
      end
      if (kept > 0 && cut > 0) burst_cut++;
      if (f == held_flow) begin
        settle(run);
        held_bursts++;
        if (run.drops > 0) held_overflow++;
        if (run.fit_after_drop) held_fit_after_drop++;
        if (run.reached_top) held_top++;
        foreach (run.fate[i])
          expect_true(run.taken_fate[i] == run.fate[i], $sformatf(
                      "held flow %0d: scoreboard gave doorbell %0d of a burst fate %0d, planned %0d", f,
                      i, run.taken_fate[i], run.fate[i]));
        expect_true(score.flow[f].grants == 1, $sformatf(
                    "held flow %0d made another grant, so its overflow is not judged", f));
        $display("[%0d] held flow %0d: burst from %0d unsent to %0d, %0d drops, first taken %0d cycles before its tick:%s",
                 now(), f, run.start, run.final_unsent, run.drops, tick, run_text(run, run.taken[0]));
        if (held_plan == TOP && $urandom_range(1)) begin
          stop_held();
          start_held(f);
        end
      end
      if (burst_doorbells / 500 != (burst_doorbells - length) / 500)
        $display("[%0d] %0d doorbells in %0d bursts, %0d before a tick, %0d with db_tready low, %0d cut by a disable, %0d on the held flow (%0d with overflow drops)",
                 now(), burst_doorbells, bursts, burst_near, burst_stalled, burst_cut, held_bursts,
                 held_overflow);
    end
    background_running--;
  endtask

  // Disable a flow and enable it again, the disable aimed inside a burst
  // of the flow when one is on its way
  task toggle_flow(int f, longint at);
    toggling[f] = 1;
    if (at > now() + 1) wait_until(at - 1);
    if (score.flow[f].enabled) begin
      disable_flow(f);
      cycles($urandom_range(300, QUEUE_DRAIN));
      wait_not_busy(f, 20000);
      if ($urandom_range(1)) random_flow(f);
      else enable(f);
    end
    toggling[f] = 0;
  endtask

  // Reads, interrupt clears, parameter writes, refused writes, and
  // disables and enables
  task control_process();
    while (!background_stop) begin
      int f = pick_active();
      logic [31:0] data;
      cycles($urandom_range(400, 40));
      if (background_stop) break;
      case ($urandom_range(9))
        0, 1: begin
          int g = held_flow >= 0 && $urandom_range(3) == 0 ? held_flow : f;
          if (burst_flow != g && now() > burst_end[g] + QUEUE_DRAIN) begin
            reading[g] = 1;
            if ($urandom_range(1))
              read_state(g, $urandom_range(3), REG_STATE_UNSENT + 12'(4 * $urandom_range(7)), data);
            else flow_status(g, data);
            reading[g] = 0;
          end
        end
        2: begin
          read_value(REG_IRQ_STATUS, data);
          write_expect(REG_IRQ_STATUS, data & 32'($urandom_range(7)), 0, "IRQ_STATUS clear");
        end
        3: for (int i = 0; i < 10; i++) read_value(REG_CNT_DOORBELLS + 12'(4 * i), data);
        4: begin
          write_expect(REG_RATE_AI, $urandom_range('h4000), 0, "RATE_AI in traffic");
          write_expect(REG_RATE_HAI, $urandom_range('h10000), 0, "RATE_HAI in traffic");
          write_expect(REG_ALPHA_SHIFT, $urandom_range(10, 1), 0, "ALPHA_SHIFT in traffic");
          write_expect(REG_RECOVERY_STEPS, $urandom_range(14, 1), 0, "RECOVERY_STEPS in traffic");
          write_expect(REG_HOLD_TICKS, $urandom_range(4, 1), 0, "HOLD_TICKS in traffic");
        end
        5: begin
          if (score.flow[f].enabled && !toggling[f]) begin
            write_expect(flow_reg(f, REG_FLOW_CONFIG), config_word(1, 0, 64), 1,
                         "FLOW_CONFIG of an enabled flow");
            refused_writes++;
          end
          write_expect(REG_PERIOD, 12, 1, "PERIOD with flows enabled");
          refused_writes++;
        end
        6: begin
          int target = burst_flow;
          if (target >= 0 && target != held_flow && !toggling[target] && burst_last > now() + 2) begin
            aimed_disables++;
            toggle_flow(target, $urandom_range(32'(burst_last), 32'(max2(now() + 2, burst_first + 1))));
          end else if (!toggling[f]) begin
            other_disables++;
            toggle_flow(f, now());
          end
        end
        default: ;
      endcase
    end
    background_running--;
  endtask

  task test_runs_random();
    int rounds = 2;
    int target = 1800;
    bit missing = 0;
    db.gap_percent = 0;
    fb.gap_percent = 30;
    unsent_cap = 150000;
    for (int round = 0; round < rounds; round++) begin
      int count = $urandom_range(8, 4);
      int ids[$];
      int start_doorbells = burst_doorbells;
      for (int f = 0; f < FLOWS; f++) ids.push_back(f);
      ids.shuffle();
      active.delete();
      random_parameters();
      set_param(REG_RATE_MIN, $urandom_range(16, 1));
      $display("[%0d] round %0d with %0d flows and a held flow, PERIOD %0d, RATE_MIN %0d", now(), round,
               count, score.get(REG_PERIOD), score.get(REG_RATE_MIN));
      for (int i = 0; i < count; i++) begin
        active.push_back(ids[i]);
        random_flow(ids[i]);
      end
      held_flow = ids[count];
      start_held(held_flow);

      // Bursts with feedback, backpressure, reads and disables beside them
      background_stop = 0;
      background_running = 4;
      fork
        burst_process();
        feedback_process();
        sink_process();
        control_process();
      join_none
      while (burst_doorbells - start_doorbells < target) cycles(100);
      stop_background();

      // Drain and check
      stop_held();
      drain_round();
      foreach (active[i]) if (score.flow[active[i]].enabled) disable_flow(active[i]);
      foreach (active[i]) wait_not_busy(active[i], 20000);
      begin
        int round_flows[$] = active;
        round_flows.push_back(held_flow);
        idle_check($sformatf("round %0d", round), round_flows);
      end
      held_flow = -1;
    end

    for (int n = 2; n <= LENGTH_MAX; n++) begin
      $display("[%0d] bursts of %0d: %0d", now(), n, burst_lengths[n]);
      if (burst_lengths[n] == 0) missing = 1;
    end
    $display("[%0d] bursts: %0d doorbells, %0d bursts before a tick, %0d with db_tready low, %0d cut by a disable (%0d disables aimed inside a burst, %0d others)",
             now(), burst_doorbells, burst_near, burst_stalled, burst_cut, aimed_disables,
             other_disables);
    $display("[%0d] held flow: %0d bursts, %0d with overflow drops, %0d with a fit after a drop, %0d reaching the top",
             now(), held_bursts, held_overflow, held_fit_after_drop, held_top);
    final_check();

    expect_true(!missing, "a burst length from 2 to 8 was never taken");
    expect_true(burst_near > 0 && burst_stalled > 0, "no burst was taken before a tick or filled the doorbell queue");
    expect_true(burst_cut > 0, "no disable landed inside a burst");
    expect_true(held_overflow > 0 && held_fit_after_drop > 0 && held_top > 0,
                "the held flow never dropped a doorbell, took a smaller one after it and reached the top");
    expect_true(burst_doorbells >= rounds * target, $sformatf("%0d doorbells in bursts", burst_doorbells));
  endtask

  // ------------------------------------------------------------------
  // cc_doorbell_runs_busy
  // ------------------------------------------------------------------

  // A held flow takes a run of 1 to 8 doorbells one cycle apart, away from
  // its tick or 3 cycles before it, and is disabled in the cycle its last
  // doorbell is due or right after that doorbell is taken. FLOW_STATUS is
  // then polled until BUSY falls. No read set up more than 32 cycles after
  // both the disable and the window D after the last doorbell accepted may
  // show BUSY, which is also the bound of the model.
  task test_runs_busy();
    int f = 12;
    int run_flows[3] = '{12, 12, 12};
    longint worst[2][2][LENGTH_MAX + 1];
    bit over[2][2][LENGTH_MAX + 1];
    int judged = 0;
    int planned = 2 * 2 * LENGTH_MAX;
    int failed = 0;
    set_param(REG_PERIOD, 10);
    set_param(REG_RATE_MIN, 1);
    configure(f, 1, 1, 64, 1);

    for (int placement = 0; placement < 2; placement++)
      for (int after = 0; after < 2; after++)
        for (int n = 1; n <= LENGTH_MAX; n++) begin
          frb_cc_tb_run run = new();
          frb_cc_tb_flow fl = score.flow[f];
          logic [31:0] status;
          logic [31:0] values[$];
          longint setups[$];
          longint first, bound, disabled;
          longint last_kept = -1;
          longint last_busy;
          longint start = now();

          // Hold the flow after its first grant
          enable(f);
          fl.frozen = 1;
          doorbell(f, 64);
          while (fl.grants < 1 && now() - start < 2000) cycles(1);
          expect_true(fl.grants == 1, $sformatf("flow %0d made no first grant", f));
          cycles(20);

          // Take the run and disable the flow
          for (int i = 0; i < n; i++) add_doorbell(run, 0, 1000 + i, 1);
          run.name = $sformatf("run of %0d", n);
          if (!after) begin
            run.cut = 1;
            run.action_index = n - 1;
            run.action_offset = 0;
          end
          if (placement == 1) first = score.next_tick(f, now() + 40) - 3;
          else first = quiet_start(now() + 10, n + 80);
          perform_run(run, run_flows, first);
          if (after) begin
            disable_flow(f);
            run.cut_cycle = fl.disable_cycle;
          end
          disabled = run.cut_cycle;
          foreach (run.taken[i]) if (run.taken_fate[i] == 0) last_kept = run.taken[i];
          bound = max2(disabled, last_kept + DB_WINDOW) + 32;

          // Poll BUSY until it falls
          poll_flow_status(f, disabled + 2000, setups, values);
          status = values[$];
          last_busy = last_busy_setup(setups, values);
          expect_true(!status[STATUS_BUSY_BIT], $sformatf("%s: flow %0d still BUSY 2000 cycles after its disable",
                                                          run.name, f));
          judged++;
          worst[placement][after][n] = last_busy < 0 ? -1 : last_busy - disabled;
          over[placement][after][n] = last_busy > bound;
          if (last_busy > bound) failed++;
          $display("[%0d] %s %s: disable in cycle %0d, %0d cycles after the last doorbell accepted, last BUSY read set up %0d cycles after the disable (bound %0d)%s:%s",
                   now(), run.name, text_if(placement == 1, "before the tick", "away from the tick"),
                   disabled, disabled - last_kept, worst[placement][after][n], bound - disabled,
                   text_if(last_busy > bound, ", over"), run_text(run, run.taken[0]));
        end

    for (int placement = 0; placement < 2; placement++)
      for (int after = 0; after < 2; after++)
        for (int n = 1; n <= LENGTH_MAX; n++)
          $display("[%0d] run of %0d %s, disabled %s: last BUSY read set up %0d cycles after the disable%s",
                   now(), n, text_if(placement == 1, "before the tick", "away from the tick"),
                   text_if(after == 1, "after the last doorbell", "with the last doorbell due"),
                   worst[placement][after][n], text_if(over[placement][after][n], ", over the bound"));
    final_check();

    expect_true(judged == planned, $sformatf("%0d of %0d runs judged", judged, planned));
    expect_true(failed == 0, $sformatf(
                "BUSY read set up later than 32 cycles after the disable and the window D after the last doorbell in %0d of %0d runs",
                failed, judged));
  endtask

  // ------------------------------------------------------------------
  // cc_doorbell_runs_order
  // ------------------------------------------------------------------

  // A ready flow with full buckets takes two doorbells a few cycles apart,
  // away from its tick and just before it, with a read of its unsent bytes
  // set up from one cycle before the first doorbell to four after it, or
  // with no read. The first doorbell is 100 bytes or, in the large pairs,
  // more than MSS. The state that the read returns and the grants' LENGTH
  // must show the second doorbell applied before every grant with a TIME
  // of its take plus 8 or later. The model checks both, so each case is
  // judged by the mismatches that it adds.
  task test_runs_order();
    int f = 7;
    int run_flows[3] = '{7, 7, 7};
    int offsets[7] = '{-99, -1, 0, 1, 2, 3, 4};
    int mismatched[2][2][GAP_MAX + 1];
    int cases = 0;
    int planned = 2 * 2 * GAP_MAX * 7;
    int failed_cases = 0;
    set_param(REG_PERIOD, 12);
    start_flow(f, 1, 1, 1500, 'hFFFFF);
    write_expect(REG_STATE_SELECT, 32'(f), 0, "STATE_SELECT");
    foreach (mismatched[i, j, k]) mismatched[i][j][k] = 0;

    for (int placement = 0; placement < 2; placement++)
      for (int big = 0; big < 2; big++)
        for (int gap = 1; gap <= GAP_MAX; gap++)
          foreach (offsets[k]) begin
            frb_cc_tb_run run = new();
            frb_cc_tb_flow fl = score.flow[f];
            longint first;
            longint grants = fl.grants;
            longint first_time = -1;
            int errors_before;
            bit mismatch;
            cycles(300);
            errors_before = frb_cc_model_errors() + score.errors;
            add_doorbell(run, 0, big ? 2129 : 100, 0);
            add_doorbell(run, 0, big ? 1323 : 100, gap);
            run.name = $sformatf("%s pair %0d apart", text_if(big, "large", "small"), gap);
            if (offsets[k] > -99) begin
              run.read_set = 1;
              run.read_addr = REG_STATE_UNSENT;
              run.action_index = 0;
              run.action_offset = offsets[k];
            end
            if (placement == 1) first = score.next_tick(f, now() + 40) - 1 - gap;
            else first = quiet_start(now() + 10, 60);
            perform_run(run, run_flows, first);
            while ((fl.unsent() > 0 || vif.gr_tvalid === 1'b1) && now() < first + 2000) cycles(1);
            if (fl.grants > grants) first_time = fl.recent_times[fl.recent_times.size() - (fl.grants - grants)];

            // Let the model reach the grants and the read
            cycles(300);
            mismatch = frb_cc_model_errors() + score.errors != errors_before;
            cases++;
            if (mismatch) begin
              failed_cases++;
              mismatched[placement][big][gap]++;
            end
            $display("[%0d] %s %s, %s: doorbells taken in %0d and %0d, %0d grants, the first at TIME %0d (second doorbell plus %0d)%s%s",
                     now(), run.name, text_if(placement == 1, "before the tick", "away from the tick"),
                     run.read_set ? $sformatf("read set up at %0d", offsets[k]) : "no read",
                     run.taken[0], run.taken[1], fl.grants - grants, first_time,
                     first_time - run.taken[1],
                     run.read_set ? $sformatf(", read in cycles %0d to %0d returned %0d",
                                              run.read_setup, run.read_complete, run.read_data) : "",
                     text_if(mismatch, ", mismatch"));
          end

    for (int placement = 0; placement < 2; placement++)
      for (int big = 0; big < 2; big++)
        for (int gap = 1; gap <= GAP_MAX; gap++)
          $display("[%0d] %s pairs %0d apart %s: %0d of 7 cases with a mismatch", now(),
                   text_if(big, "large", "small"), gap,
                   text_if(placement == 1, "before the tick", "away from the tick"),
                   mismatched[placement][big][gap]);
    $display("[%0d] order: %0d of %0d cases with a mismatch", now(), failed_cases, cases);
    final_check();

    expect_true(cases == planned, $sformatf("%0d of %0d cases run", cases, planned));
    expect_true(failed_cases == 0, $sformatf("%0d of %0d cases with a mismatch", failed_cases, cases));
  endtask

  // ------------------------------------------------------------------
  // cc_doorbell_runs_split
  // ------------------------------------------------------------------

  localparam longint SPLIT_BASE = 64'hFFFF_F000;
  localparam int SPLIT_MSS = 1024;
  localparam int SPLIT_BURST = 64;
  localparam longint SPLIT_RATE = 'h10000;
  localparam int SPLIT_DELTA_MAX = 10;
  localparam int SPLIT_LEAD_MAX = 9;
  localparam int SPLIT_LEADS = 5;
  localparam int SPLIT_PAIRS = 4;
  localparam longint SPLIT_A = 2129;
  localparam longint SPLIT_B = 1323;
  localparam int SPLIT_READ_MSS = 1500;
  localparam int SPLIT_ROOM = 3000;
  localparam int SPLIT_POLL_LIMIT = 2000;

  // Grants of one flow picked from the scoreboard's log
  longint seen_time[$];
  longint seen_length[$];
  longint seen_sequence[$];

  // Case 1: A and B near the top before the tick
  longint top_a_sizes[SPLIT_PAIRS] = '{'h800, 'h800, 'h800, 'hC00};
  longint top_b_sizes[SPLIT_PAIRS] = '{'h9F4, 'h800, 'hBFF, 'h7FF};
  longint top_lag = 2;
  longint top_drops;
  int top_samples;
  int top_misplaced;
  int top_violations;
  int top_placed[SPLIT_LEADS][3];
  int top_hits[SPLIT_LEADS][3];
  int top_hit_delta_low = 99;
  int top_hit_delta_high = -99;
  int top_first_low = 99;
  int top_first_high = -99;
  int top_pair_hits[SPLIT_PAIRS];

  // Case 2: A, X and B with a read in flight, away from the tick and with
  // B 1 or 3 cycles before it
  int read_samples[3];
  int read_between[3];
  int read_exposed[3];
  int read_violations[3];
  int read_grant_violations[3];
  int read_mismatched[3];
  int read_unexplained[3];
  longint read_worst[3];

  // Case 3: BUSY after a disable behind a run applied doorbell by doorbell,
  // by layout and poll mode
  int busy_samples[3][2];
  int busy_judged[3][2];
  int busy_violations[3][2];
  longint busy_worst[3][2];
  string busy_worst_text[3][2];
  string busy_last_text;

  // Case 3 with the flow's tick inside the drain, by K
  int drain_samples[2];
  int drain_judged[2];
  int drain_violations[2];
  longint drain_worst[2];
  string drain_worst_text[2];

  function void collect_grants(int f, int from);
    seen_time.delete();
    seen_length.delete();
    seen_sequence.delete();
    for (int i = from; i < score.grant_log_time.size(); i++) begin
      if (score.grant_log_flow[i] != f) continue;
      seen_time.push_back(score.grant_log_time[i]);
      seen_length.push_back(score.grant_log_length[i]);
      seen_sequence.push_back(score.grant_log_sequence[i]);
    end
  endfunction

  function string times_text(longint origin);
    string text = "";
    foreach (seen_time[i]) text = {text, $sformatf(" %0d@%0d", seen_length[i], seen_time[i] - origin)};
    return text == "" ? " none" : text;
  endfunction

  // One sample of case 1. The flow is enabled afresh with its bucket at
  // BURST and grants one doorbell at once, which leaves it MSS - BURST in
  // debt, so it is eligible again exactly debt / rate cycles after that
  // grant. That cycle is placed delta cycles after the tick and never
  // before B's take + 8, so no grant can fall inside B's window and the
  // interface fixes B's fate. Placed stays low when the eligible cycle
  // missed its place, and the caller takes the sample again.
  task top_sample(int f, int lead, int gap, int delta, int pair, longint a_bytes, longint b_bytes,
                  output bit placed);
    frb_cc_tb_flow fl = score.flow[f];
    frb_cc_tb_run run = new();
    int run_flows[3] = '{f, f, f};
    longint debt = longint'(SPLIT_MSS - SPLIT_BURST) * TOKEN_ONE;
    longint owed = (debt + SPLIT_RATE - 1) / SPLIT_RATE;
    longint tau, g0, eligible, a_at, b_at, z_taken;
    longint drops_before;
    longint u_a, expect_unsent, expect_drops, drops_seen;
    logic [31:0] data, status, unsent, sequence_word;
    int log_from;
    bit b_fits, b_applied, bad;
    placed = 0;

    // Start from a fresh flow with a full bucket
    enable(f);
    fl.frozen = 1;
    write_expect(REG_IRQ_STATUS, 32'h7, 0, "clear IRQ_STATUS");
    drops_before = top_drops;
    cycles(20);

    // Grant the base at once and owe the bucket until tau + delta
    tau = score.next_tick(f, now() + owed + 100);
    log_from = score.grant_log_time.size();
    doorbell(f, SPLIT_BASE + SPLIT_MSS, tau + delta - owed - top_lag);
    next_grant(f, g0);
    z_taken = score.door_log_cycle[$];
    collect_grants(f, log_from);
    expect_true(seen_time.size() == 1 && seen_length[0] == SPLIT_MSS && seen_sequence[0] == 0, $sformatf(
                "near the top: first grant%s, expected one of %0d bytes at sequence 0",
                times_text(z_taken), SPLIT_MSS));
    top_lag = g0 - z_taken;
    eligible = g0 + owed;
    a_at = tau - lead;
    b_at = a_at + gap;
    if (eligible != tau + delta || a_at <= now() + 1) begin
      $display("[%0d] near the top: eligible in cycle %0d, tick %0d, planned tick + %0d, sample taken again",
               now(), eligible, tau, delta);
      top_misplaced++;
      disable_flow(f);
      wait_not_busy(f, 2000);
      read_value(REG_CNT_DOORBELL_DROPS, data);
      top_drops = longint'(data);
      return;
    end
    placed = 1;

    // Take A and B before the tick
    run.start = SPLIT_BASE;
    add_doorbell(run, 0, a_bytes, 0);
    add_doorbell(run, 0, b_bytes, gap);
    run.name = $sformatf("A %0h B %0h", a_bytes, b_bytes);
    log_from = score.grant_log_time.size();
    perform_run(run, run_flows, a_at);
    expect_true(run.taken[0] == a_at && run.taken[1] == b_at && eligible >= run.taken[1] + DB_WINDOW,
                $sformatf("near the top: A taken in %0d and B in %0d, planned %0d and %0d, eligible %0d",
                          run.taken[0], run.taken[1], a_at, b_at, eligible));

    // Stop the flow well before its next grant can be due
    wait_until(tau + 40);
    disable_flow(f);
    wait_not_busy(f, 2000);
    read_value(REG_CNT_DOORBELL_DROPS, data);
    top_drops = longint'(data);
    read_value(REG_IRQ_STATUS, status);
    read_state(f, 0, REG_STATE_UNSENT, unsent);
    read_value(REG_STATE_SEQUENCE, sequence_word);
    collect_grants(f, log_from);

    // Judge B, which every grant must follow because each has a TIME of
    // B's take + 8 or later
    u_a = SPLIT_BASE + a_bytes;
    b_fits = u_a + b_bytes <= TOP;
    expect_unsent = u_a + (b_fits ? b_bytes : 0) - longint'(SPLIT_MSS) * seen_time.size();
    expect_drops = b_fits ? 0 : 1;
    drops_seen = longint'(data) - drops_before;
    foreach (seen_time[i])
      expect_true(seen_length[i] == SPLIT_MSS && seen_sequence[i] == longint'(SPLIT_MSS) * (i + 1) &&
                  seen_time[i] >= eligible, $sformatf(
                  "near the top: grant %0d of the sample has LENGTH %0d, SEQUENCE %0d, TIME tick + %0d, expected %0d, %0d, tick + %0d or later",
                  i, seen_length[i], seen_sequence[i], seen_time[i] - tau, SPLIT_MSS,
                  SPLIT_MSS * (i + 1), eligible - tau));
    expect_true(longint'(sequence_word) == longint'(SPLIT_MSS) * (seen_time.size() + 1), $sformatf(
                "near the top: STATE_SEQUENCE %0d after %0d grants", sequence_word, seen_time.size() + 1));
    expect_true(run.taken_fate[0] == 0 && run.taken_fate[1] == (b_fits ? 0 : 2), $sformatf(
                "near the top: scoreboard gave A fate %0d and B fate %0d", run.taken_fate[0],
                run.taken_fate[1]));
    b_applied = drops_seen == 0 && longint'(unsent) == u_a + b_bytes - longint'(SPLIT_MSS) * seen_time.size();
    bad = longint'(unsent) != expect_unsent || drops_seen != expect_drops || status[0] != expect_drops;
    expect_true(!bad, $sformatf(
                "near the top: A %0h taken at tick - %0d and B %0h at tick - %0d, grants%s (LENGTH@TIME from the tick), so B must be checked with %0h unsent and %s, but STATE_UNSENT reads %0h (expected %0h), %0d drops, IRQ_STATUS %0h%s",
                a_bytes, tau - run.taken[0], b_bytes, tau - run.taken[1], times_text(tau), u_a,
                text_if(b_fits, "applied", "dropped"), unsent, expect_unsent, drops_seen, status,
                text_if(b_applied && !b_fits, ", so B was applied after a grant")));

    // Count the sample
    top_samples++;
    top_placed[SPLIT_LEAD_MAX - lead][gap]++;
    if (bad) top_violations++;
    if (b_applied && !b_fits) begin
      int first = seen_time.size() > 0 ? int'(seen_time[0] - tau) : 99;
      top_hits[SPLIT_LEAD_MAX - lead][gap]++;
      top_pair_hits[pair]++;
      if (delta < top_hit_delta_low) top_hit_delta_low = delta;
      if (delta > top_hit_delta_high) top_hit_delta_high = delta;
      if (first < top_first_low) top_first_low = first;
      if (first > top_first_high) top_first_high = first;
    end
    $display("[%0d] near the top: A %0h at tick - %0d, B %0h at tick - %0d, eligible at tick + %0d, grants%s, STATE_UNSENT %0h, %0d drops, B %s%s",
             now(), a_bytes, tau - run.taken[0], b_bytes, tau - run.taken[1], delta, times_text(tau),
             unsent, drops_seen, text_if(b_applied, "applied", "dropped"), text_if(bad, ", violation"));
  endtask

  // Run every sample of case 1 on flow f
  task top_case(int f, inout int planned, inout bit unplaced);
    logic [31:0] data;
    $display("[%0d] case 1: A and B taken before the tick of flow %0d with %0h unsent, K = 1, MSS %0d",
             now(), f, SPLIT_BASE, SPLIT_MSS);
    set_param(REG_BURST, SPLIT_BURST);
    configure(f, 1, 1, SPLIT_MSS, SPLIT_RATE);
    read_value(REG_CNT_DOORBELL_DROPS, data);
    top_drops = longint'(data);
    for (int l = 0; l < SPLIT_LEADS; l++)
      for (int gap = 1; gap <= 2; gap++)
        for (int pair = 0; pair < SPLIT_PAIRS; pair++) begin
          int lead = SPLIT_LEAD_MAX - l;
          int delta_low = gap - lead + DB_WINDOW;
          for (int delta = delta_low; delta <= SPLIT_DELTA_MAX; delta++) begin
            bit placed = 0;
            if (pair > 0 && delta != delta_low && delta != 8) continue;
            planned++;
            for (int attempt = 0; attempt < 2 && !placed; attempt++)
              top_sample(f, lead, gap, delta, pair, top_a_sizes[pair], top_b_sizes[pair], placed);
            if (!placed) unplaced = 1;
          end
          if (pair == SPLIT_PAIRS - 1)
            $display("[%0d] case 1: A at tick - %0d, B %0d later done, %0d samples, %0d violations so far",
                     now(), lead, gap, top_samples, top_violations);
        end
    set_param(REG_BURST, BURST_RESET);
  endtask

  // One sample of case 2: A of more than MSS, X of the other flow and B,
  // with a read of STATE_UNSENT set up offset cycles after A (none for
  // -99). Each grant and the read are judged against B's take + 8, and the
  // model judges them too.
  task read_sample(int f, int g, int placement, int gap_x, int gap_b, int offset);
    frb_cc_tb_flow fl = score.flow[f];
    frb_cc_tb_run run = new();
    int run_flows[3] = '{f, g, g};
    longint first, tau, t_b;
    longint base_sequence;
    longint sum = 0;
    longint value;
    int log_from;
    int errors_before;
    int between = -1;
    bit explained = 0;
    bit late_between = 0;
    bit grant_bad = 0;
    bit mismatch;

    // Start idle with the read aimed at the flow
    while ((fl.unsent() > 0 || score.flow[g].unsent() > 0 || vif.gr_tvalid === 1'b1)) cycles(1);
    write_expect(REG_STATE_SELECT, 32'(f), 0, "STATE_SELECT");
    cycles(40);
    errors_before = frb_cc_model_errors() + score.errors;
    base_sequence = fl.granted;

    // Take A, X and B with the read and wait for the grants
    add_doorbell(run, 0, SPLIT_A, 0);
    add_doorbell(run, 1, 100, gap_x);
    add_doorbell(run, 0, SPLIT_B, gap_b);
    run.name = $sformatf("A X B %0d and %0d apart", gap_x, gap_b);
    if (offset > -99) begin
      run.read_set = 1;
      run.read_addr = REG_STATE_UNSENT;
      run.action_index = 0;
      run.action_offset = offset;
    end
    if (placement == 0) begin
      first = quiet_start(now() + 10, 60);
      tau = score.next_tick(f, first);
    end else begin
      tau = score.next_tick(f, now() + 40);
      first = tau - (placement == 1 ? 1 : 3) - gap_x - gap_b;
    end
    log_from = score.grant_log_time.size();
    perform_run(run, run_flows, first);
    t_b = run.taken[2];
    while ((fl.unsent() > 0 || vif.gr_tvalid === 1'b1) && now() < first + 2000) cycles(1);
    cycles(300);
    collect_grants(f, log_from);

    // Judge the grants, each of which sees B when its TIME is B's take + 8
    // or later
    foreach (seen_time[i]) begin
      longint with_b = SPLIT_A + SPLIT_B - sum;
      longint without_b = SPLIT_A - sum;
      bit fits_with = seen_length[i] == min2(SPLIT_READ_MSS, with_b);
      bit fits_without = without_b > 0 && seen_length[i] == min2(SPLIT_READ_MSS, without_b);
      bit ok = fits_with || (fits_without && seen_time[i] < t_b + DB_WINDOW);
      expect_true(seen_sequence[i] == ((base_sequence + sum) & TOP), $sformatf(
                  "split read: %s grant %0d SEQUENCE %0d, expected %0d", run.name, i, seen_sequence[i],
                  (base_sequence + sum) & TOP));
      expect_true(ok, $sformatf(
                  "split read: %s grant %0d at TIME B + %0d has LENGTH %0d, expected %0d%s", run.name, i,
                  seen_time[i] - t_b, seen_length[i], min2(SPLIT_READ_MSS, with_b),
                  text_if(seen_time[i] < t_b + DB_WINDOW, $sformatf(" or %0d", min2(SPLIT_READ_MSS, without_b)))));
      if (!ok) grant_bad = 1;
      sum += seen_length[i];
    end
    expect_true(sum == SPLIT_A + SPLIT_B, $sformatf("split read: %s granted %0d bytes, expected %0d",
                                                     run.name, sum, SPLIT_A + SPLIT_B));

    // Judge the read, which may show A without B after k grants only while
    // the k-th grant has a TIME before B's take + 8
    if (run.read_set) begin
      longint granted_k = 0;
      value = longint'(run.read_data);
      if (value == 0 || value == SPLIT_A + SPLIT_B) explained = 1;
      for (int k = 0; k <= seen_time.size(); k++) begin
        if (k > 0) granted_k += seen_length[k - 1];
        if (value == SPLIT_A + SPLIT_B - granted_k) explained = 1;
        else if (value == SPLIT_A - granted_k && granted_k > 0) begin
          between = k;
          if (seen_time[k - 1] >= t_b + DB_WINDOW) begin
            late_between = 1;
            read_worst[placement] = max2(read_worst[placement], seen_time[k - 1] - (t_b + DB_WINDOW));
          end else explained = 1;
        end else if (value == SPLIT_A && k == 0) explained = 1;
      end
      expect_true(explained || late_between, $sformatf(
                  "split read: %s, STATE_UNSENT read in cycles %0d to %0d returned %0d, which no order of A, B and the grants%s gives",
                  run.name, run.read_setup, run.read_complete, value, times_text(t_b)));
      expect_true(!late_between, $sformatf(
                  "split read: %s, STATE_UNSENT read in cycles %0d to %0d returned %0d, A less %0d grants without B, though grant %0d has TIME B's take + %0d (grants%s, LENGTH@TIME from B's take)",
                  run.name, run.read_setup, run.read_complete, value, between, between,
                  between > 0 ? seen_time[between - 1] - t_b : 0, times_text(t_b)));
      if (!explained && !late_between) read_unexplained[placement]++;
    end

    // Count the sample with the model's verdict
    mismatch = frb_cc_model_errors() + score.errors != errors_before;
    read_samples[placement]++;
    if (between > 0) read_between[placement]++;
    if (run.read_set && seen_time.size() > 0 && run.read_complete > seen_time[0])
      read_exposed[placement]++;
    if (late_between) read_violations[placement]++;
    if (grant_bad) read_grant_violations[placement]++;
    if (mismatch) read_mismatched[placement]++;
    $display("[%0d] split read %s %s, %s: A at B - %0d, B at tick - %0d, grants%s (from B's take)%s%s%s",
             now(), run.name, text_if(placement == 0, "away from the tick", "before the tick"),
             run.read_set ? $sformatf("read set up at A + %0d", offset) : "no read",
             t_b - run.taken[0], tau - t_b, times_text(t_b),
             run.read_set ? $sformatf(", read in B + %0d to B + %0d returned %0d", run.read_setup - t_b,
                                      run.read_complete - t_b, run.read_data) : "",
             text_if(late_between, ", B missing after a grant at or after B + 8"),
             text_if(mismatch, ", model mismatch"));
  endtask

  // One sample of case 3: a held flow near its top takes n doorbells one
  // cycle apart, each of which is checked on its own because every tail of
  // the run would overflow, or because the other flow's doorbells sit
  // between them (layout 1 after each, layout 2 after every third). Bytes:
  // pattern 0 small ones and a last that overflows, 1 all overflowing, 2
  // one that reaches the top and one-byte ones after it. The first doorbell
  // is due lead cycles before the flow's tick, or away from every tick when
  // lead is negative. BUSY is polled from the disable on, or first read
  // just past the bound so that no earlier read takes a slot of the flow.
  // Margin is how far past the bound the last read that showed BUSY was
  // set up.
  task busy_sample(int f, int g, int paths, int lead, bit after, int n, int pattern, int layout, bit late,
                   output longint margin, output bit judged);
    frb_cc_tb_flow fl = score.flow[f];
    frb_cc_tb_run run = new();
    int run_flows[3] = '{f, g, g};
    logic [31:0] data, status;
    logic [31:0] values[$];
    longint setups[$];
    longint first, bound, span;
    longint drops_before;
    longint last_queued = -1;
    longint last_busy;
    longint first_setup;
    int last_own = 0;
    string pattern_text = "";
    string place_text = lead < 0 ? "away from the tick" : $sformatf("%0d cycles before the tick", lead);

    // Hold the flow near its top, each path an MSS in debt at one rate unit
    begin
      longint start = now();
      configure(f, paths, 1, 64, paths);
      enable(f);
      fl.frozen = 1;
      doorbell(f, 64 * paths);
      while (fl.grants < paths && now() - start < 2000) cycles(1);
      expect_true(fl.grants == paths, $sformatf("split BUSY: flow %0d made %0d of its %0d first grants", f,
                                                fl.grants, paths));
    end
    run.start = TOP - SPLIT_ROOM;
    doorbell(f, run.start);
    wait_streams_idle();
    cycles(40);
    read_state(f, 0, REG_STATE_UNSENT, data);
    expect_true(longint'(data) == run.start, $sformatf("split BUSY: STATE_UNSENT %0d before the run, expected %0d",
                                                       data, run.start));
    write_expect(REG_IRQ_STATUS, 32'h7, 0, "clear IRQ_STATUS");
    read_value(REG_CNT_DOORBELL_DROPS, data);
    drops_before = longint'(data);

    // Build the run, split by the other flow when asked
    for (int i = 0; i < n; i++) begin
      longint b;
      case (pattern)
        0: b = i == n - 1 ? TOP : 100 + i;
        1: b = 32'h8000_0000;
        default: b = i == 0 ? SPLIT_ROOM : 1;
      endcase
      add_doorbell(run, 0, b, 1);
      if (i < n - 1 && (layout == 1 || (layout == 2 && i % 3 == 2))) pattern_text = {pattern_text, "AB"};
      else pattern_text = {pattern_text, "A"};
    end
    if (layout > 0) begin
      interleave(run, pattern_text, 2000);
      foreach (run.gap[i]) if (i > 0) run.gap[i] = 1;
    end
    foreach (run.letter[i]) if (run.letter[i] == 0) last_own = i;
    run.name = $sformatf("%s, pattern %0d, K = %0d", pattern_text, pattern, paths);
    if (!after) begin
      run.cut = 1;
      run.action_index = last_own;
      run.action_offset = 0;
    end
    span = planned_cycle(run, 0, run.bytes.size() - 1);
    if (lead >= 0) first = score.next_tick(f, now() + 40 + lead) - lead;
    else first = quiet_start(now() + 10, int'(span) + 80);
    perform_run(run, run_flows, first);
    if (after) begin
      disable_flow(f);
      run.cut_cycle = fl.disable_cycle;
    end
    settle(run);
    foreach (run.letter[i]) if (run.letter[i] == 0 && run.taken_fate[i] != 1) last_queued = run.taken[i];
    bound = max2(run.cut_cycle, last_queued + DB_WINDOW) + 32;

    // Poll BUSY until it falls
    if (late) wait_until(bound + 1);
    poll_flow_status(f, run.cut_cycle + SPLIT_POLL_LIMIT, setups, values);
    status = values[$];
    last_busy = last_busy_setup(setups, values);
    first_setup = setups[0];
    expect_true(!status[STATUS_BUSY_BIT], $sformatf("split BUSY: %s, flow %0d still BUSY %0d cycles after its disable",
                                                    run.name, f, SPLIT_POLL_LIMIT));
    expect_true(!late || first_setup == bound + 1, $sformatf(
                "split BUSY: %s, first FLOW_STATUS read set up in %0d, planned %0d", run.name, first_setup,
                bound + 1));
    judged = !status[STATUS_BUSY_BIT] && (!late || first_setup == bound + 1);
    margin = last_busy < 0 ? -999 : last_busy - bound;
    expect_true(last_busy <= bound, $sformatf(
                "split BUSY: %s %s, disabled in cycle %0d, last doorbell queued in %0d: FLOW_STATUS set up in %0d, %0d cycles after the disable and %0d after the bound (disable and window D, plus 32), reads BUSY:%s",
                run.name, place_text, run.cut_cycle, last_queued, last_busy, last_busy - run.cut_cycle,
                last_busy - bound, run_text(run, run.taken[0])));
    busy_last_text = $sformatf("%s %s, disabled %s, BUSY read %0d cycles after the disable", run.name, place_text,
                               text_if(after, "after the last doorbell", "with the last doorbell due"),
                               last_busy - run.cut_cycle);

    // Check the drops, the interrupt and the unsent bytes in order
    read_value(REG_CNT_DOORBELL_DROPS, data);
    expect_true(longint'(data) - drops_before == run.drops, $sformatf(
                "split BUSY: %s, CNT_DOORBELL_DROPS rose by %0d, %0d drops planned", run.name,
                longint'(data) - drops_before, run.drops));
    read_expect(REG_IRQ_STATUS, 32'(run.drops > 0), 32'h1, {"split BUSY: ", run.name, ": IRQ_STATUS"});
    read_state(f, 0, REG_STATE_UNSENT, data);
    expect_true(longint'(data) == run.final_unsent && fl.unsent() == run.final_unsent, $sformatf(
                "split BUSY: %s, STATE_UNSENT %0d after the disable, scoreboard %0d, planned %0d", run.name,
                data, fl.unsent(), run.final_unsent));
    foreach (run.fate[i])
      if (run.letter[i] == 0)
        expect_true(run.taken_fate[i] == run.fate[i], $sformatf(
                    "split BUSY: %s, scoreboard gave doorbell %0d fate %0d, planned %0d", run.name, i,
                    run.taken_fate[i], run.fate[i]));
    $display("[%0d] split BUSY: %s %s, disabled %s in cycle %0d, last doorbell queued %0d cycles before, %s BUSY read set up %0d cycles after the disable (bound %0d)%s:%s",
             now(), run.name, place_text,
             text_if(after, "after the last doorbell", "with the last doorbell due"), run.cut_cycle,
             run.cut_cycle - last_queued, text_if(late, "first read past the bound, last", "polled, last"),
             last_busy < 0 ? -1 : last_busy - run.cut_cycle, bound - run.cut_cycle,
             text_if(last_busy > bound, ", over"), run_text(run, run.taken[0]));
  endtask

  task test_runs_split();
    int top_flow = 17;
    int read_flow = 7;
    int read_other = 40;
    int busy_flow = 12;
    int busy_other = 45;
    int offsets[13] = '{-99, -1, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10};
    string placements[3] = '{"away from the tick", "B 1 cycle before the tick", "B 3 cycles before the tick"};
    int top_planned = 0;
    int read_planned = 0;
    int busy_planned = 0;
    string layouts[3] = '{"one flow", "the other flow after each", "the other flow after every third"};
    bit unplaced = 0;
    score.log_grants = 1;
    set_param(REG_PERIOD, 10);
    set_param(REG_RATE_MIN, 1);

    // Case 1: A and B near the top with a whole-MSS grant beside them
    top_case(top_flow, top_planned, unplaced);

    // Case 2: a run split by another flow, read in flight
    $display("[%0d] case 2: A(%0d) X(%0d) B(%0d) with a read of STATE_UNSENT", now(), read_flow,
             read_other, read_flow);
    start_flow(read_flow, 1, 1, SPLIT_READ_MSS, 'hFFFFF);
    start_flow(read_other, 1, 1, SPLIT_READ_MSS, 'hFFFFF);

    // Let the model report case 1 before case 2 counts its mismatches. It
    // holds its checks until a later grant, so one grant is made here.
    begin
      longint t;
      doorbell(read_other, 100);
      next_grant(read_other, t);
      cycles(300);
    end
    for (int placement = 0; placement < 3; placement++) begin
      for (int gap_x = 1; gap_x <= GAP_MAX; gap_x++)
        for (int gap_b = 1; gap_b <= GAP_MAX; gap_b++)
          foreach (offsets[k]) begin
            read_planned++;
            read_sample(read_flow, read_other, placement, gap_x, gap_b, offsets[k]);
          end
      $display("[%0d] case 2, %s: %0d samples, %0d reads between a grant and B, %0d with that grant at or after B's take + 8",
               now(), placements[placement], read_samples[placement], read_between[placement],
               read_violations[placement]);
    end
    disable_flow(read_flow);
    disable_flow(read_other);
    wait_not_busy(read_flow, 2000);
    wait_not_busy(read_other, 2000);

    // Case 3: BUSY after a disable behind doorbells applied one by one
    $display("[%0d] case 3: held flow %0d near its top, other flow %0d", now(), busy_flow, busy_other);
    start_flow(busy_other, 1, 1, SPLIT_READ_MSS, 'hFFFFF);
    for (int layout = 0; layout < 3; layout++)
      for (int late = 0; late < 2; late++) begin
        for (int placement = 0; placement < 2; placement++)
          for (int after = 0; after < 2; after++)
            for (int n = 4; n <= LENGTH_MAX; n++)
              for (int pattern = 0; pattern < 3; pattern++) begin
                longint margin;
                bit judged;
                busy_planned++;
                busy_sample(busy_flow, busy_other, 1, placement == 1 ? 3 : -1, after, n, pattern, layout, late,
                            margin, judged);
                busy_samples[layout][late]++;
                if (judged) busy_judged[layout][late]++;
                if (margin > 0) busy_violations[layout][late]++;
                if (margin > busy_worst[layout][late]) begin
                  busy_worst[layout][late] = margin;
                  busy_worst_text[layout][late] = busy_last_text;
                end
              end
        $display("[%0d] case 3, %s, %s: %0d samples, %0d over the bound", now(), layouts[layout],
                 text_if(late, "first read past the bound", "polled from the disable"), busy_samples[layout][late],
                 busy_violations[layout][late]);
      end

    // Sweep the flow's tick through the drain of a full queue
    for (int k = 0; k < 2; k++) begin
      for (int after = 0; after < 2; after++)
        for (int lead = 3; lead <= 36; lead++) begin
          longint margin;
          bit judged;
          busy_planned++;
          busy_sample(busy_flow, busy_other, k == 0 ? 1 : 4, lead, after, LENGTH_MAX, 1, 0, 1, margin, judged);
          drain_samples[k]++;
          if (judged) drain_judged[k]++;
          if (margin > 0) drain_violations[k]++;
          if (margin > drain_worst[k]) begin
            drain_worst[k] = margin;
            drain_worst_text[k] = busy_last_text;
          end
        end
      $display("[%0d] case 3, tick inside the drain, K = %0d: %0d samples, %0d over the bound", now(),
               k == 0 ? 1 : 4, drain_samples[k], drain_violations[k]);
    end
    disable_flow(busy_other);
    wait_not_busy(busy_other, 2000);

    // Print the figures of each case
    $display("[%0d] case 1, near the top: %0d samples (%0d retaken after a missed eligible cycle), %0d violations",
             now(), top_samples, top_misplaced, top_violations);
    for (int l = 0; l < SPLIT_LEADS; l++)
      for (int gap = 1; gap <= 2; gap++)
        $display("[%0d] case 1, A at tick - %0d, B %0d later: %0d samples, %0d with B applied after a grant", now(),
                 SPLIT_LEAD_MAX - l, gap, top_placed[l][gap], top_hits[l][gap]);
    for (int pair = 0; pair < SPLIT_PAIRS; pair++)
      $display("[%0d] case 1, A %0h and B %0h: %0d samples with B applied after a grant", now(), top_a_sizes[pair],
               top_b_sizes[pair], top_pair_hits[pair]);
    if (top_violations > 0)
      $display("[%0d] case 1: B applied after a grant with the eligible cycle from tick + %0d to tick + %0d, that grant at TIME tick + %0d to tick + %0d",
               now(), top_hit_delta_low, top_hit_delta_high, top_first_low, top_first_high);
    for (int placement = 0; placement < 3; placement++)
      $display("[%0d] case 2, %s: %0d samples, %0d reads completed after the first grant's TIME, %0d reads between a grant and B, %0d of them after a grant at or after B's take + 8 (latest %0d cycles past it), %0d grant LENGTH violations, %0d unexplained reads, %0d samples with a model mismatch",
               now(), placements[placement], read_samples[placement], read_exposed[placement],
               read_between[placement], read_violations[placement], read_worst[placement], read_grant_violations[placement],
               read_unexplained[placement], read_mismatched[placement]);
    for (int layout = 0; layout < 3; layout++)
      for (int late = 0; late < 2; late++)
        $display("[%0d] case 3, %s, %s: %0d samples, %0d judged, %0d with BUSY read after the bound%s",
                 now(), layouts[layout], text_if(late, "first read past the bound", "polled from the disable"),
                 busy_samples[layout][late], busy_judged[layout][late], busy_violations[layout][late],
                 busy_violations[layout][late] == 0 ? "" :
                 $sformatf(", worst %0d cycles past it (%s)", busy_worst[layout][late], busy_worst_text[layout][late]));
    for (int k = 0; k < 2; k++)
      $display("[%0d] case 3, tick inside the drain, K = %0d, first read past the bound: %0d samples, %0d judged, %0d with BUSY read after the bound%s",
               now(), k == 0 ? 1 : 4, drain_samples[k], drain_judged[k], drain_violations[k],
               drain_violations[k] == 0 ? "" :
               $sformatf(", worst %0d cycles past it (%s)", drain_worst[k], drain_worst_text[k]));
    score.log_grants = 0;
    final_check();

    // Fail a plan that did not run
    expect_true(!unplaced && top_samples == top_planned, $sformatf(
                "case 1: %0d of %0d samples placed", top_samples, top_planned));
    expect_true(read_samples[0] + read_samples[1] + read_samples[2] == read_planned, $sformatf(
                "case 2: %0d of %0d samples run", read_samples[0] + read_samples[1] + read_samples[2],
                read_planned));
    // A read that completes after the first grant's TIME passes the pipeline
    // where a grant without B would show
    expect_true(read_exposed[1] + read_exposed[2] > 0,
                "case 2: no read before the tick completed after the first grant's TIME");
    begin
      int judged = 0;
      foreach (busy_judged[i, j]) judged += busy_judged[i][j];
      foreach (drain_judged[k]) judged += drain_judged[k];
      expect_true(judged == busy_planned, $sformatf("case 3: %0d of %0d samples judged", judged, busy_planned));
    end
  endtask

  // ------------------------------------------------------------------
  // cc_doorbell_runs_window
  // ------------------------------------------------------------------

  localparam longint WINDOW_V = 64'hFFFF_E000;
  localparam longint WINDOW_SMALL = 'h100;
  localparam longint WINDOW_TAILS[3] = '{'h2600, 'h2800, 'h29FF};
  localparam longint WINDOW_REST = 100;
  localparam int WINDOW_DELTAS[3] = '{1, 4, 8};
  localparam int WINDOW_A_SIZES[2] = '{1, 500};
  localparam int WINDOW_READ_LAGS[6] = '{-2, -1, 0, 1, 2, 3};

  int held_samples;
  int held_violations;
  int other_samples;
  int other_retaken;
  int other_violations;
  longint window_lag = 2;

  // A doorbell pass whose run does not fit. V, W, A and B of one flow are
  // taken one cycle apart away from every tick. V's pass grants, W's pass
  // takes A and B as its run and A's pass takes B, and neither run fits.
  // B then overflows, but it would fit after a grant of A's pass, whose
  // TIME is B's take + 13.
  task held_run_sample(int f, longint b_bytes);
    frb_cc_tb_flow fl = score.flow[f];
    frb_cc_tb_run run = new();
    int run_flows[3] = '{f, f, f};
    longint first, drops_seen, expect_unsent;
    logic [31:0] data, status, unsent;
    longint drops_before;
    int log_from;
    bit bad;

    // Start from a fresh flow whose bucket holds four MSS or more, enough
    // for a grant in each of the four passes
    enable(f);
    fl.frozen = 1;
    write_expect(REG_IRQ_STATUS, 32'h7, 0, "clear IRQ_STATUS");
    read_value(REG_CNT_DOORBELL_DROPS, data);
    drops_before = longint'(data);
    cycles(int'(4 * SPLIT_MSS * TOKEN_ONE / SPLIT_RATE) + 20);

    // Take V, W, A and B
    run.start = 0;
    add_doorbell(run, 0, WINDOW_V, 0);
    add_doorbell(run, 0, WINDOW_SMALL, 1);
    add_doorbell(run, 0, WINDOW_SMALL, 1);
    add_doorbell(run, 0, b_bytes, 1);
    run.name = $sformatf("V W A B %0h", b_bytes);
    first = quiet_start(now() + 10, 120);
    log_from = score.grant_log_time.size();
    perform_run(run, run_flows, first);
    expect_true(run.taken[0] == first && run.taken[3] == first + 3, $sformatf(
                "held run: %s taken from %0d to %0d, planned %0d to %0d", run.name, run.taken[0],
                run.taken[3], first, first + 3));

    // Stop the flow and read what it kept
    wait_until(first + 100);
    disable_flow(f);
    wait_not_busy(f, 2000);
    read_value(REG_CNT_DOORBELL_DROPS, data);
    drops_seen = longint'(data) - drops_before;
    read_value(REG_IRQ_STATUS, status);
    read_state(f, 0, REG_STATE_UNSENT, unsent);
    collect_grants(f, log_from);

    // Judge B, which must overflow
    expect_unsent = WINDOW_V + 2 * WINDOW_SMALL - longint'(SPLIT_MSS) * seen_time.size();
    foreach (seen_time[i])
      expect_true(seen_length[i] == SPLIT_MSS, $sformatf("held run: %s grant %0d has LENGTH %0d, expected %0d",
                                                        run.name, i, seen_length[i], SPLIT_MSS));
    expect_true(run.taken_fate[3] == 2, $sformatf("held run: %s, scoreboard gave B fate %0d", run.name,
                                                  run.taken_fate[3]));
    bad = longint'(unsent) != expect_unsent || drops_seen != 1 || status[0] != 1'b1;
    expect_true(!bad, $sformatf(
                "held run: %s, grants%s (LENGTH@TIME from V), so B must be dropped, but STATE_UNSENT reads %0h (expected %0h), %0d drops, IRQ_STATUS %0h",
                run.name, times_text(run.taken[0]), unsent, expect_unsent, drops_seen, status));
    held_samples++;
    if (bad) held_violations++;
    $display("[%0d] held run: %s, grants%s, STATE_UNSENT %0h, %0d drops%s", now(), run.name,
             times_text(run.taken[0]), unsent, drops_seen, text_if(bad, ", violation"));
  endtask

  // A refresh pass that takes no doorbell. Flow f owes its bucket until
  // tick + delta with WINDOW_REST bytes unsent. G of flow g is taken in the
  // cycle before f's tick and A of f in the tick's cycle, and a read of g's
  // state is set up near the tick. A read that enters the pipeline in the
  // first free slot after the tick's path holds g there, so G heads the
  // queue through f's refresh pass with A behind it. The refresh pass's TIME
  // is A's take + 8, so every grant of f after the first carries A.
  task behind_other_sample(int f, int g, int delta, int read_lag, longint a_bytes, output bit placed);
    frb_cc_tb_flow fl = score.flow[f];
    frb_cc_tb_run run = new();
    int run_flows[3] = '{g, f, f};
    longint debt = longint'(SPLIT_MSS - SPLIT_BURST) * TOKEN_ONE;
    longint owed = (debt + SPLIT_RATE - 1) / SPLIT_RATE;
    longint tau, g0, eligible, z_taken, a_taken, sum;
    int log_from;
    bit bad;
    placed = 0;

    // Start from fresh flows, f with a full bucket, and aim the read at g
    enable(f);
    enable(g);
    fl.frozen = 1;
    score.flow[g].frozen = 1;
    write_expect(REG_STATE_SELECT, 32'(g), 0, "STATE_SELECT");
    cycles(20);

    // Grant an MSS of f at once and owe the bucket until tau + delta
    tau = score.next_tick(f, now() + owed + 100);
    log_from = score.grant_log_time.size();
    doorbell(f, SPLIT_MSS + WINDOW_REST, tau + delta - owed - window_lag);
    next_grant(f, g0);
    z_taken = score.door_log_cycle[$];
    window_lag = g0 - z_taken;
    eligible = g0 + owed;
    if (eligible != tau + delta) begin
      $display("[%0d] behind another flow: eligible in cycle %0d, tick %0d, planned tick + %0d, sample taken again",
               now(), eligible, tau, delta);
      other_retaken++;
      disable_flow(f);
      disable_flow(g);
      wait_not_busy(f, 2000);
      wait_not_busy(g, 2000);
      return;
    end
    placed = 1;

    // Take G and A around the tick, with the read of g
    run.start = 0;
    add_doorbell(run, 0, 100, 0);
    add_doorbell(run, 1, a_bytes, 1);
    run.read_set = 1;
    run.read_addr = REG_STATE_UNSENT;
    run.action_index = 0;
    run.action_offset = read_lag;
    run.name = $sformatf("G A %0d, read set up at G + %0d, eligible at tick + %0d", a_bytes, read_lag, delta);
    perform_run(run, run_flows, tau - 1);
    a_taken = run.taken[1];
    expect_true(run.taken[0] == tau - 1 && a_taken == tau, $sformatf(
                "behind another flow: %s taken in %0d and %0d, planned %0d and %0d", run.name, run.taken[0],
                a_taken, tau - 1, tau));

    // Stop both flows once A is granted
    wait_until(tau + 80);
    disable_flow(f);
    disable_flow(g);
    wait_not_busy(f, 2000);
    wait_not_busy(g, 2000);
    collect_grants(f, log_from);

    // Judge f's grants after the first. One with A's take + 8 or later as
    // its TIME carries A, and an earlier one may carry it or not.
    bad = seen_time.size() < 2;
    sum = 0;
    for (int i = 1; i < seen_time.size(); i++) begin
      longint with_a = min2(SPLIT_MSS, WINDOW_REST + a_bytes - sum);
      longint without_a = min2(SPLIT_MSS, WINDOW_REST - sum);
      if (seen_time[i] >= a_taken + DB_WINDOW) bad = bad || (seen_length[i] != with_a);
      else bad = bad || !(seen_length[i] == with_a || (without_a > 0 && seen_length[i] == without_a));
      sum += seen_length[i];
    end
    bad = bad || (sum != WINDOW_REST + a_bytes);
    expect_true(!bad, $sformatf(
                "behind another flow: %s, grants%s (LENGTH@TIME from f's tick), A taken at tick + %0d must be in every grant from tick + %0d",
                run.name, times_text(tau), a_taken - tau, a_taken + DB_WINDOW - tau));
    other_samples++;
    if (bad) other_violations++;
    $display("[%0d] behind another flow: %s, read set up at tick + %0d, grants%s%s", now(), run.name,
             run.read_setup - tau, times_text(tau), text_if(bad, ", violation"));
  endtask

  task test_runs_window();
    int top_flow = 17;
    int held_flow = 20;
    int other_f = 30;
    int other_g = 31;
    int top_planned = 0;
    int other_planned = 0;
    bit unplaced = 0;
    score.log_grants = 1;
    set_param(REG_PERIOD, 10);
    set_param(REG_RATE_MIN, 1);

    // Case 1 of cc_doorbell_runs_split: a refresh pass that takes the head
    top_case(top_flow, top_planned, unplaced);

    // A doorbell pass whose run does not fit
    $display("[%0d] held run: V W A B of flow %0d near the top, MSS %0d", now(), held_flow, SPLIT_MSS);
    configure(held_flow, 1, 1, SPLIT_MSS, SPLIT_RATE);
    foreach (WINDOW_TAILS[i]) held_run_sample(held_flow, WINDOW_TAILS[i]);

    // A refresh pass behind another flow's doorbells
    $display("[%0d] behind another flow: A of flow %0d behind G of flow %0d held by a read", now(), other_f,
             other_g);
    set_param(REG_BURST, SPLIT_BURST);
    configure(other_f, 1, 1, SPLIT_MSS, SPLIT_RATE);
    configure(other_g, 1, 1, SPLIT_MSS, SPLIT_RATE);
    foreach (WINDOW_DELTAS[d])
      foreach (WINDOW_READ_LAGS[r])
        foreach (WINDOW_A_SIZES[k]) begin
          bit placed = 0;
          other_planned++;
          for (int attempt = 0; attempt < 2 && !placed; attempt++)
            behind_other_sample(other_f, other_g, WINDOW_DELTAS[d], WINDOW_READ_LAGS[r], WINDOW_A_SIZES[k],
                                placed);
          if (!placed) unplaced = 1;
        end
    set_param(REG_BURST, BURST_RESET);

    // Print the figures of each part
    $display("[%0d] refresh pass with the head: %0d samples (%0d retaken), %0d violations", now(), top_samples,
             top_misplaced, top_violations);
    $display("[%0d] doorbell pass with a run that does not fit: %0d samples, %0d violations", now(),
             held_samples, held_violations);
    $display("[%0d] refresh pass behind another flow: %0d samples (%0d retaken), %0d violations", now(),
             other_samples, other_retaken, other_violations);
    score.log_grants = 0;
    final_check();

    // Fail a plan that did not run
    expect_true(!unplaced && top_samples == top_planned && other_samples == other_planned, $sformatf(
                "%0d of %0d samples with the head and %0d of %0d behind another flow placed", top_samples,
                top_planned, other_samples, other_planned));
    expect_true(held_samples == $size(WINDOW_TAILS), $sformatf("%0d of %0d held runs", held_samples,
                                                              $size(WINDOW_TAILS)));
  endtask

  task run(string name);
    case (name)
      "cc_doorbell_runs_overflow", "cc_doorbell_runs_mixed", "cc_doorbell_runs_random",
          "cc_doorbell_runs_busy", "cc_doorbell_runs_order", "cc_doorbell_runs_split",
          "cc_doorbell_runs_window": begin
        test_name = name;
        start_up();
        $display("[%0d] %s starts", now(), name);
        if (name == "cc_doorbell_runs_overflow") test_runs_overflow();
        else if (name == "cc_doorbell_runs_mixed") test_runs_mixed();
        else if (name == "cc_doorbell_runs_busy") test_runs_busy();
        else if (name == "cc_doorbell_runs_order") test_runs_order();
        else if (name == "cc_doorbell_runs_split") test_runs_split();
        else if (name == "cc_doorbell_runs_window") test_runs_window();
        else begin
          min_checks = 2000;
          test_runs_random();
        end
      end
      default: super.run(name);
    endcase
  endtask
endclass
