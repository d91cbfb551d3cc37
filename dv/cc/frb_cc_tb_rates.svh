// Rates of flows without traffic, worked out from the rate table

class frb_cc_tb_rate_path;
  bit up;
  longint hold;
  longint current;
  longint target;
  longint alpha;
  int step_i;
  int step_j;
endclass

typedef struct {
  longint taken;
  int path;
  int kind;
} frb_cc_tb_recorded_t;

class frb_cc_tb_rates;
  frb_cc_tb_score score;
  frb_cc_tb_rate_path path[FLOWS][PATHS];
  frb_cc_tb_recorded_t recorded[FLOWS][$];
  bit tracked[FLOWS];
  bit busy[FLOWS][PATHS];
  int cuts;
  int downs;
  int ticks;
  int limited_ticks;
  int negative_ticks;

  function new(frb_cc_tb_score score);
    this.score = score;
    for (int f = 0; f < FLOWS; f++)
      for (int p = 0; p < PATHS; p++) path[f][p] = new();
  endfunction

  function void enable(int f);
    frb_cc_tb_flow fl = score.flow[f];
    longint rate = min2(share(fl.max_rate, fl.paths), score.get(REG_LINE_RATE));
    if (!fl.fixed) rate = min2(max2(score.get(REG_RATE_INIT), score.get(REG_RATE_MIN)), rate);
    for (int p = 0; p < PATHS; p++) begin
      frb_cc_tb_rate_path st = path[f][p];
      bit used = p < fl.paths;
      st.up = used;
      st.hold = 0;
      st.current = used ? rate : 0;
      st.target = used ? rate : 0;
      st.alpha = used ? 65536 : 0;
      st.step_i = 0;
      st.step_j = 0;
      busy[f][p] = 0;
    end
    recorded[f].delete();
  endfunction

  // Feedback accepted in cycle t
  function void observe(longint t, int f, int p, int feedback_kind);
    frb_cc_tb_recorded_t entry;
    entry.taken = t;
    entry.path = p;
    entry.kind = feedback_kind;
    if (tracked[f]) recorded[f].push_back(entry);
  endfunction

  // Follow the ticks of the tracked flows at the end of every cycle
  function void cycle_end(longint t);
    bit limited, negative;
    for (int f = 0; f < FLOWS; f++) begin
      if (!tracked[f] || !score.flow[f].enabled_in(t) || !score.is_tick(f, t)) continue;
      tick(f, t, limited, negative);
      ticks++;
      if (limited) limited_ticks++;
      if (negative) negative_ticks++;
    end
  endfunction

  function longint up_sum(int f);
    longint sum = 0;
    for (int p = 0; p < score.flow[f].paths; p++) if (path[f][p].up) sum += path[f][p].current;
    return sum;
  endfunction

  // Tick of flow f at cycle tau. The byte counter is known only as far as
  // the test sets busy for a path that has had far more than 2^BYTE_SHIFT
  // bytes granted in every period.
  function void tick(int f, longint tau, output bit limited, output bit negative);
    int kind[PATHS] = '{0, 0, 0, 0};
    frb_cc_tb_recorded_t later[$];
    frb_cc_tb_flow fl = score.flow[f];
    int paths = fl.paths;
    int first = fl.fixed ? 0 : int'((tau >> score.period_bits()) % paths);
    longint rate_min = score.get(REG_RATE_MIN);
    longint line = score.get(REG_LINE_RATE);
    int shift = int'(score.get(REG_ALPHA_SHIFT));
    int steps = int'(score.get(REG_RECOVERY_STEPS));
    limited = 0;
    negative = 0;

    // Feedback taken two cycles before the tick or earlier
    foreach (recorded[f][i]) begin
      frb_cc_tb_recorded_t entry = recorded[f][i];
      if (entry.taken <= tau - FB_LEAD) begin
        if (entry.kind > kind[entry.path]) kind[entry.path] = entry.kind;
      end else later.push_back(entry);
    end
    recorded[f] = later;

    for (int n = 0; n < paths; n++) begin
      int p = (first + n) % paths;
      frb_cc_tb_rate_path st = path[f][p];
      int k = kind[p];

      // Time-out, hold-down and fixed-rate rows
      if (st.up && k == 3) begin
        st.up = 0;
        st.hold = score.get(REG_HOLD_TICKS);
        st.step_i = 0;
        st.step_j = 0;
        downs++;
        if (!fl.fixed) begin
          st.target = st.current;
          st.current = rate_min;
        end
        continue;
      end
      if (!st.up) begin
        st.hold--;
        if (st.hold == 0) st.up = 1;
        continue;
      end
      if (fl.fixed) continue;

      // Cut
      if (k == 1 || k == 2) begin
        if (k == 2) st.alpha = 65536;
        st.target = st.current;
        st.current = max2(rate_min, st.current - ((st.current * st.alpha) >> 17));
        st.alpha = st.alpha - (st.alpha >> shift) + (65536 >> shift);
        st.step_i = 0;
        st.step_j = 0;
        cuts++;
        continue;
      end

      // Quiet step and increase
      begin
        longint average;
        longint headroom;
        longint limit;
        st.alpha = st.alpha - (st.alpha >> shift);
        if (st.step_i < 15) st.step_i++;
        if (busy[f][p] && st.step_j < 15) st.step_j++;
        if (st.step_i > steps && st.step_j > steps)
          st.target = min2(st.target + score.get(REG_RATE_HAI), line);
        else if (st.step_i >= steps || st.step_j >= steps)
          st.target = min2(st.target + score.get(REG_RATE_AI), line);
        average = (st.current + st.target) >> 1;
        headroom = fl.max_rate - up_sum(f);
        if (headroom < 0) negative = 1;
        if (headroom < 0) headroom = 0;
        limit = max2(st.current, min2(average, st.current + headroom));
        if (limit < average) limited = 1;
        st.current = limit;
      end
    end
  endfunction
endclass
