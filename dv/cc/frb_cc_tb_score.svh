// Own checks of every grant, byte and counter

// Grant TIMEs kept for each flow
localparam int RECENT_GRANTS = 16;

class frb_cc_tb_flow;
  int id;

  // Configuration as written
  logic [31:0] config_value;
  logic [31:0] max_value;

  // Configuration of the current enable
  int paths;
  bit fixed;
  int mss;
  longint max_rate;
  longint rate;
  bit enabled;
  longint enable_cycle;
  longint disable_cycle;
  int epochs;

  // Doorbells accepted since enable: take cycle and running sum
  longint door_cycle[$];
  longint door_sum[$];
  longint accepted;
  longint granted;
  int applied_low;
  bit lost_track;
  bit frozen;
  longint grants;
  longint last_grant_time;
  longint last_taken;
  longint recent_times[$];

  // Pacing: bytes granted on each path and the least prefix term seen
  longint path_bytes[PATHS];
  longint path_floor[PATHS];
  bit path_started[PATHS];
  longint restart_after[PATHS][$];
  longint worst_margin;
  longint window_bytes[PATHS];
  longint window_start[PATHS];
  longint path_grants[PATHS];

  // Tokens of each path as the grants leave them, for the time a fixed-rate
  // flow becomes ready, and the doorbell that last ended an empty spell
  longint own_tokens[PATHS];
  longint own_stamp[PATHS];
  longint refill_from;
  bit timed_out;

  function new(int id);
    this.id = id;
    reset();
  endfunction

  function void reset();
    config_value = {2'b00, CONFIG_MSS_RESET, 11'b0, 1'b0, 1'b0, CONFIG_PATHS_RESET};
    max_value = 32'(MAX_RATE_RESET);
    enabled = 0;
    enable_cycle = -1;
    disable_cycle = -1;
    epochs = 0;
    clear_bytes();
  endfunction

  function void clear_bytes();
    door_cycle.delete();
    door_sum.delete();
    door_cycle.push_back(-1);
    door_sum.push_back(0);
    accepted = 0;
    granted = 0;
    applied_low = 0;
    lost_track = 0;
    frozen = 0;
    refill_from = enable_cycle;
    timed_out = 0;
    grants = 0;
    last_grant_time = -1;
    last_taken = -1;
    recent_times.delete();
    worst_margin = -1;
    for (int p = 0; p < PATHS; p++) begin
      path_bytes[p] = 0;
      path_floor[p] = 0;
      path_started[p] = 0;
      restart_after[p].delete();
      window_bytes[p] = 0;
      window_start[p] = -1;
      path_grants[p] = 0;
      own_tokens[p] = 0;
      own_stamp[p] = enable_cycle;
    end
  endfunction

  function bit enabled_in(longint t);
    return enable_cycle >= 0 && t > enable_cycle && (enabled || t <= disable_cycle);
  endfunction

  function longint unsent();
    return accepted - granted;
  endfunction
endclass

typedef class frb_cc_tb_rates;

class frb_cc_tb_score;
  frb_cc_tb_flow flow[FLOWS];
  frb_cc_tb_rates rates;
  int errors;
  int checks;

  // Global registers as written
  logic [31:0] param[logic [11:0]];
  logic [31:0] irq_enable;
  logic [31:0] state_select;

  // Counters predicted from the ports
  longint count_doorbells;
  longint count_doorbell_drops;
  longint count_grants;
  longint count_granted_bytes;
  longint count_kind[4];
  longint count_feedback_drops;
  bit counters_open;

  // Grant order and timing
  longint last_time;
  longint grants_shown;
  longint grant_shown_at;
  longint window_choices;
  longint lateness_limit;
  longint lateness_worst;
  longint lateness_samples;
  int last_grant_flow;
  longint window_low;
  longint window_high;
  longint window_grants;
  longint path_window;
  longint latency_worst;
  longint latency_samples;
  longint latency_last;
  bit latency_armed[FLOWS];
  longint latency_from[FLOWS];

  // First grant of a flow that carries a given byte, found by SEQUENCE
  bit watch_armed[FLOWS];
  longint watch_byte[FLOWS];
  longint watch_shown[FLOWS];
  longint watch_time[FLOWS];

  int trace_flow = -1;

  // Every doorbell taken, with its fate: 0 accepted, 1 dropped at the
  // intake, 2 dropped for overflow
  longint door_log_cycle[$];
  int door_log_flow[$];
  int door_log_fate[$];

  // Grants as shown, kept only while a test sets log_grants
  bit log_grants;
  longint grant_log_time[$];
  int grant_log_flow[$];
  longint grant_log_length[$];
  longint grant_log_sequence[$];

  function new();
    for (int f = 0; f < FLOWS; f++) flow[f] = new(f);
    if (!$value$plusargs("trace_flow=%d", trace_flow)) trace_flow = -1;
    reset();
  endfunction

  function void expect_true(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("score: %s", message);
    end
  endfunction

  function void reset();
    foreach (flow[f]) flow[f].reset();
    param.delete();
    param[REG_PERIOD] = 32'(PERIOD_RESET);
    param[REG_RATE_MIN] = 32'(RATE_MIN_RESET);
    param[REG_LINE_RATE] = 32'(LINE_RATE_RESET);
    param[REG_BURST] = 32'(BURST_RESET);
    param[REG_RATE_AI] = 32'(RATE_AI_RESET);
    param[REG_RATE_HAI] = 32'(RATE_HAI_RESET);
    param[REG_RATE_INIT] = 32'(RATE_INIT_RESET);
    param[REG_ALPHA_SHIFT] = 32'(ALPHA_SHIFT_RESET);
    param[REG_RECOVERY_STEPS] = 32'(RECOVERY_RESET);
    param[REG_BYTE_SHIFT] = 32'(BYTE_SHIFT_RESET);
    param[REG_HOLD_TICKS] = 32'(HOLD_RESET);
    irq_enable = 0;
    state_select = 0;
    count_doorbells = 0;
    count_doorbell_drops = 0;
    count_grants = 0;
    count_granted_bytes = 0;
    foreach (count_kind[k]) count_kind[k] = 0;
    count_feedback_drops = 0;
    counters_open = 0;
    last_time = -1;
    door_log_cycle.delete();
    door_log_flow.delete();
    door_log_fate.delete();
    grant_log_time.delete();
    grant_log_flow.delete();
    grant_log_length.delete();
    grant_log_sequence.delete();
    foreach (latency_armed[f]) latency_armed[f] = 0;
    foreach (watch_armed[f]) watch_armed[f] = 0;
  endfunction

  function void watch(int f, longint byte_number);
    watch_armed[f] = 1;
    watch_byte[f] = byte_number & 64'hFFFF_FFFF;
    watch_shown[f] = -1;
  endfunction

  function longint get(logic [11:0] addr);
    return longint'(param[addr]);
  endfunction

  function int period_bits();
    return int'(param[REG_PERIOD]);
  endfunction

  function longint tick_offset(int f);
    return (longint'(1) << period_bits()) / FLOWS * f;
  endfunction

  // First tick of flow f at or after cycle t
  function longint next_tick(int f, longint t);
    longint period = longint'(1) << period_bits();
    longint base = t - (t % period) + tick_offset(f);
    if (base < t) base += period;
    return base;
  endfunction

  function bit is_tick(int f, longint t);
    longint period = longint'(1) << period_bits();
    return (t % period) == tick_offset(f);
  endfunction

  function bit any_enabled();
    foreach (flow[f]) if (flow[f].enabled) return 1;
    return 0;
  endfunction

  // Doorbell taken in cycle t
  function void doorbell(longint t, logic [63:0] data);
    int f = int'(data[DB_FLOW_LSB+:FLOW_W]);
    longint bytes = longint'(data[DB_BYTES_LSB+:32]);
    frb_cc_tb_flow fl = flow[f];
    count_doorbells++;
    door_log_cycle.push_back(t);
    door_log_flow.push_back(f);
    door_log_fate.push_back(0);
    if (bytes == 0 || !fl.enabled_in(t)) begin
      count_doorbell_drops++;
      door_log_fate[$] = 1;
      return;
    end

    // The overflow check is made at application, so grants still in flight
    // can make it open. A test sets frozen when its rate rules them out.
    if (fl.unsent() + bytes > 64'hFFFF_FFFF) begin
      if (!fl.frozen && fl.unsent() - longint'(GRANT_FIFO_DEPTH + DB_WINDOW) * fl.mss + bytes <= 64'hFFFF_FFFF
          && !fl.lost_track) begin
        $display("[%0d] score: flow %0d doorbell of %0d bytes may or may not overflow, byte checks of the flow stop",
                 t, f, bytes);
        fl.lost_track = 1;
        counters_open = 1;
      end
      count_doorbell_drops++;
      door_log_fate[$] = 2;
      return;
    end
    if (f == trace_flow || trace_flow == FLOWS) $display("[%0d] score: doorbell of flow %0d, %0d bytes", t, f, bytes);
    fl.accepted += bytes;
    fl.door_cycle.push_back(t);
    fl.door_sum.push_back(fl.accepted);
    if (fl.unsent() == bytes) fl.refill_from = t;
    if (!latency_armed[f] && fl.unsent() == bytes) begin
      latency_armed[f] = 1;
      latency_from[f] = t;
    end
  endfunction

  // Feedback taken in cycle t
  function void feedback(longint t, logic [15:0] data);
    int f = int'(data[FB_FLOW_LSB+:FLOW_W]);
    int p = int'(data[FB_PATH_LSB+:PATH_W]);
    int kind = int'(data[FB_KIND_LSB+:2]);
    frb_cc_tb_flow fl = flow[f];
    if (f == trace_flow || trace_flow == FLOWS)
      $display("[%0d] score: feedback %s for flow %0d path %0d", t, kind_name(kind), f, p);
    if (!fl.enabled_in(t) || p >= fl.paths || kind == 0) begin
      count_feedback_drops++;
    end else begin
      count_kind[kind]++;
      if (rates != null) rates.observe(t, f, p, kind);

      // A path that comes back from a time-out starts at zero tokens, which
      // forgives a debt, so its pacing is judged afresh after the tick that
      // takes it down
      if (kind == 3) begin
        fl.restart_after[p].push_back(next_tick(f, t + FB_LEAD));
        fl.timed_out = 1;
      end
    end
  endfunction

  // APB access completed in cycle done
  function void apb(longint setup, longint done, bit write, logic [11:0] addr, logic [31:0] wdata,
                    logic [3:0] strb, bit slverr);
    logic [11:0] word = {addr[11:2], 2'b00};
    logic [31:0] mask = strobe_mask(strb);
    int f;
    frb_cc_tb_flow fl;
    if (!write || slverr) return;
    if (param.exists(word)) begin
      param[word] = (param[word] & ~mask) | (wdata & mask);
      return;
    end
    if (word == REG_IRQ_ENABLE) irq_enable = (irq_enable & ~mask) | (wdata & mask);
    if (word == REG_STATE_SELECT) state_select = (state_select & ~mask) | (wdata & mask);
    if (word < REG_FLOW_BASE || word >= REG_FLOW_BASE + 12'(FLOWS * REG_FLOW_STRIDE)) return;
    f = int'((word - REG_FLOW_BASE) / REG_FLOW_STRIDE);
    fl = flow[f];
    case (word[3:0])
      REG_FLOW_CONFIG: fl.config_value = (fl.config_value & ~mask) | (wdata & mask);
      REG_FLOW_MAX_RATE: fl.max_value = (fl.max_value & ~mask) | (wdata & mask);
      REG_FLOW_CONTROL: begin
        bit enable = strb[0] ? wdata[0] : fl.enabled;
        if (enable && !fl.enabled) begin
          fl.enabled = 1;
          fl.enable_cycle = done;
          fl.disable_cycle = -1;
          fl.epochs++;
          fl.paths = int'(fl.config_value[CONFIG_PATHS_LSB+:PATHS_W]);
          fl.fixed = fl.config_value[CONFIG_FIXED_BIT];
          fl.mss = int'(fl.config_value[CONFIG_MSS_LSB+:MSS_W]);
          fl.max_rate = longint'(fl.max_value[RATE_W-1:0]);
          fl.rate = min2(share(fl.max_rate, fl.paths), get(REG_LINE_RATE));
          fl.clear_bytes();
          latency_armed[f] = 0;
          if (rates != null) rates.enable(f);
        end else if (!enable && fl.enabled) begin
          fl.enabled = 0;
          fl.disable_cycle = done;
          latency_armed[f] = 0;
        end
      end
      default: ;
    endcase
  endfunction

  // Grant first shown on gr_tvalid in cycle shown
  function void grant_shown(longint shown, logic [GR_W-1:0] data);
    int f = int'(data[GR_FLOW_LSB+:FLOW_W]);
    int p = int'(data[GR_PATH_LSB+:PATH_W]);
    longint length = longint'(data[GR_LENGTH_LSB+:MSS_W]);
    longint byte_sequence = longint'(data[GR_SEQUENCE_LSB+:32]);
    longint t = longint'(data[GR_TIME_LSB+:32]);
    frb_cc_tb_flow fl = flow[f];
    string what = $sformatf("grant of flow %0d path %0d length %0d sequence %0d time %0d shown in %0d",
                            f, p, length, byte_sequence, t, shown);
    if (f == trace_flow || trace_flow == FLOWS) $display("[%0d] score: %s", shown, what);
    grants_shown++;
    grant_shown_at = shown;
    last_grant_flow = f;
    if (log_grants) begin
      grant_log_time.push_back(t);
      grant_log_flow.push_back(f);
      grant_log_length.push_back(length);
      grant_log_sequence.push_back(byte_sequence);
    end

    // Order and timing of every grant
    expect_true(t < shown, {what, ": TIME not before the cycle it shows"});
    expect_true(t > last_time, $sformatf("%s: TIME not above the previous grant's %0d", what,
                                         last_time));
    last_time = t;
    expect_true(fl.enabled_in(t), $sformatf("%s: flow not enabled at TIME (enabled %0d, disabled %0d)",
                                            what, fl.enable_cycle, fl.disable_cycle));
    expect_true(!is_tick(f, t), {what, ": TIME is a tick of the flow"});
    expect_true(p < fl.paths, $sformatf("%s: path outside K = %0d", what, fl.paths));
    expect_true(length >= 1 && length <= fl.mss, $sformatf("%s: LENGTH outside 1 to MSS %0d", what,
                                                           fl.mss));
    if (latency_armed[f]) begin
      longint latency = shown - latency_from[f];
      latency_armed[f] = 0;
      latency_last = latency;
      if (latency > latency_worst) latency_worst = latency;
      latency_samples++;
    end
    if (watch_armed[f] && ((watch_byte[f] - byte_sequence) & 64'hFFFF_FFFF) < length) begin
      watch_armed[f] = 0;
      watch_shown[f] = shown;
      watch_time[f] = t;
    end
    if (t >= window_low && t < window_high) window_grants++;

    // Each path's window opens at its first grant from window_low on
    if (path_window > 0 && t >= window_low) begin
      if (fl.window_start[p] < 0) fl.window_start[p] = t;
      if (t < fl.window_start[p] + path_window) fl.window_bytes[p] += length;
    end
    if (fl.fixed && !fl.timed_out && lateness_limit > 0) check_lateness(fl, t, p, length);
    fl.grants++;
    fl.path_grants[p]++;
    fl.last_grant_time = t;
    fl.recent_times.push_back(t);
    if (fl.recent_times.size() > RECENT_GRANTS) void'(fl.recent_times.pop_front());
    if (fl.lost_track) return;

    // Byte accounting: the sequence, and a length that some set of applied
    // doorbells explains
    expect_true(byte_sequence == (fl.granted & 64'hFFFF_FFFF), $sformatf(
                "%s: SEQUENCE expected %0d", what, fl.granted & 64'hFFFF_FFFF));
    begin
      int low = fl.applied_low;
      int high = fl.door_sum.size() - 1;
      int found = -1;
      for (int k = 1; k <= high; k++) if (fl.door_cycle[k] <= t - DB_WINDOW && k > low) low = k;
      for (int k = low; k <= high; k++) begin
        longint available = fl.door_sum[k] - fl.granted;
        if ((length < fl.mss && available == length) || (length == fl.mss && available >= length)) begin
          found = k;
          break;
        end
      end
      expect_true(found >= 0, $sformatf(
                  "%s: no set of applied doorbells gives this LENGTH (MSS %0d, unsent %0d to %0d)",
                  what, fl.mss, fl.door_sum[low] - fl.granted, fl.door_sum[high] - fl.granted));
      if (found >= 0) begin
        if (found < high && fl.door_cycle[high] > t - DB_WINDOW) window_choices++;
        fl.applied_low = found;
      end
    end
    fl.granted += length;

    // Pacing bound in fixed-rate mode
    if (fl.fixed) begin
      longint rate = fl.rate;
      longint start_term = fl.path_bytes[p] * TOKEN_ONE - rate * t;
      longint after;
      longint bound;
      while (fl.restart_after[p].size() > 0 && t > fl.restart_after[p][0]) begin
        fl.path_started[p] = 0;
        void'(fl.restart_after[p].pop_front());
      end
      if (!fl.path_started[p] || start_term < fl.path_floor[p]) fl.path_floor[p] = start_term;
      fl.path_started[p] = 1;
      fl.path_bytes[p] += length;
      after = fl.path_bytes[p] * TOKEN_ONE - rate * t;
      bound = fl.path_floor[p] + rate + (get(REG_BURST) + fl.mss) * TOKEN_ONE;
      if (fl.worst_margin < 0 || bound - after < fl.worst_margin) fl.worst_margin = bound - after;
      expect_true(after < bound, $sformatf(
                  "%s: path bytes over an interval reach the pacing bound of rate %0d, burst %0d, MSS %0d by %0d bytes",
                  what, rate, get(REG_BURST), fl.mss, (after - bound) / TOKEN_ONE + 1));
    end
  endfunction

  // A fixed-rate flow is ready once a path's tokens reach zero, its bytes
  // are there and its previous grant is decided. Its own doorbells hold
  // the flow in the pipeline, so the flow counts as ready again only a
  // window D after its last one. Its grant may come later only by the time
  // the pipeline takes, because the eligibility estimate is never later
  // than the true time.
  function void check_lateness(frb_cc_tb_flow fl, longint t, int p, longint length);
    longint burst = get(REG_BURST) * TOKEN_ONE;
    longint ready = -1;
    longint lateness;
    for (int k = fl.door_cycle.size() - 1; k > 0; k--)
      if (fl.door_cycle[k] < t) begin
        ready = fl.door_cycle[k] + DB_WINDOW;
        break;
      end
    begin
      longint earliest = -1;
      for (int q = 0; q < fl.paths; q++) begin
        longint eligible = fl.own_tokens[q] >= 0 ? fl.own_stamp[q] :
            fl.own_stamp[q] + (-fl.own_tokens[q] + fl.rate - 1) / fl.rate;
        if (earliest < 0 || eligible < earliest) earliest = eligible;
      end
      ready = max2(ready, earliest);
    end
    ready = max2(ready, fl.refill_from);
    ready = max2(ready, fl.last_grant_time + 1);
    lateness = t - ready;
    if (lateness > lateness_worst) lateness_worst = lateness;
    lateness_samples++;
    expect_true(lateness <= lateness_limit, $sformatf(
                "grant of flow %0d at TIME %0d came %0d cycles after the flow was ready", fl.id, t,
                lateness));
    fl.own_tokens[p] = min2(burst, fl.own_tokens[p] + fl.rate * (t - fl.own_stamp[p]));
    fl.own_stamp[p] = t;
    fl.own_tokens[p] -= length * TOKEN_ONE;
  endfunction

  function void grant_taken(longint t, logic [GR_W-1:0] data);
    flow[int'(data[GR_FLOW_LSB+:FLOW_W])].last_taken = t;
    count_grants++;
    count_granted_bytes += longint'(data[GR_LENGTH_LSB+:MSS_W]);
  endfunction

  // Every enabled flow has had its doorbell bytes granted
  function bit drained();
    foreach (flow[f]) if (flow[f].enabled && !flow[f].lost_track && flow[f].unsent() != 0) return 0;
    return 1;
  endfunction

  function longint bytes_left();
    longint total = 0;
    foreach (flow[f]) if (flow[f].enabled) total += flow[f].unsent();
    return total;
  endfunction

  function longint counter(int index);
    case (index)
      0: return count_doorbells;
      1: return count_doorbell_drops;
      2: return count_grants;
      3: return count_granted_bytes;
      4: return count_kind[1];
      5: return count_kind[2];
      6: return count_kind[3];
      7: return count_feedback_drops;
      default: return -1;
    endcase
  endfunction
endclass
