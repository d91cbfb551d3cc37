// Slice directed tests of the coalescing buffer and the atomic unit, included in tb_slice

localparam part_mode_t MODES[9] = '{
    '{add_mode: ADD_WRAP, lane_w: LANE_8},
    '{add_mode: ADD_USAT, lane_w: LANE_8},
    '{add_mode: ADD_SSAT, lane_w: LANE_8},
    '{add_mode: ADD_WRAP, lane_w: LANE_16},
    '{add_mode: ADD_USAT, lane_w: LANE_16},
    '{add_mode: ADD_SSAT, lane_w: LANE_16},
    '{add_mode: ADD_WRAP, lane_w: LANE_32},
    '{add_mode: ADD_USAT, lane_w: LANE_32},
    '{add_mode: ADD_SSAT, lane_w: LANE_32}
};

// Line of lane values near the limits, so that saturation is reached
function automatic line_t edge_line();
  line_t value;
  logic [7:0] pick[8] = '{8'h00, 8'h01, 8'h7f, 8'h80, 8'hff, 8'hfe, 8'h81, 8'h7e};
  value = random_line();
  for (int b = 0; b < LINE_BYTES; b++) begin
    if ($urandom_range(2) != 0) value[b*8+:8] = pick[$urandom_range(7)];
  end
  return value;
endfunction

// Operand near a limit of its lanes, or random
function automatic longint edge_operand();
  case ($urandom_range(7))
    0: return 64'd0;
    1: return 64'd1;
    2: return -64'sd1;
    3: return 64'h7f7f_7f7f_7f7f_7f7f;
    4: return 64'h8080_8080_8080_8080;
    5: return 64'h7fff_8000_7fff_ffff;
    default: return {$urandom, $urandom};
  endcase
endfunction

function automatic int edge_incr();
  int pick[10] = '{1, -1, 127, -128, 40000, -40000, 65535, -65535, 32768, -32769};
  if ($urandom_range(3) == 0) return $urandom_range(131070) - 65535;
  return pick[$urandom_range(9)];
endfunction

// Lines that only one source touches, checked exactly
task automatic exact_lines(input int first_set, input int n_sets, input longint tag0, input int n,
                           ref la_t lines[$]);
  la_t la;
  for (int i = 0; i < n; i++) begin
    la = make_la((first_set + (i % n_sets)) % SETS, tag0 + 64'(i));
    exact.add(la);
    lines.push_back(la);
  end
endtask

// Every op, size and offset in every lane mode, store and load, back to back on one word
task automatic test_amo_lanes();
  frb_tb_op op;
  la_t lines[$];
  int sizes;
  int lane;
  int offset;
  int burst;
  exact_lines(6, 3, 64'h300, 12, lines);
  foreach (MODES[m]) begin
    lane = int'(MODES[m].lane_w);
    $display("tb_slice @%0d: atomics, lane %0d bits, mode %s", cycle, 8 << lane,
             MODES[m].add_mode.name());
    foreach (lines[i]) wr(1, lines[i], 1, edge_line(), '1, op);
    sizes = 0;
    for (int size = lane; size <= 3; size++) begin
      for (offset = 0; offset < LINE_BYTES; offset += (1 << size)) begin
        for (int o = 0; o < 3; o++) begin
          la_t la;
          la = lines[$urandom_range(lines.size() - 1)];
          burst = $urandom_range(3, 1);
          for (int k = 0; k < burst; k++) begin
            amo(1, la, 1, amo_op_e'(o), size, offset, 1'($urandom_range(1)), edge_operand(),
                MODES[m], op);
            sizes++;
          end
          if ($urandom_range(9) == 0) wr(1, la, 1, edge_line(), random_strb(), op);
          if ($urandom_range(4) == 0) rd(1, la, 1, op);
        end
        if (src_q[1].size() > 64) begin
          while (src_q[1].size() > 16) @(posedge clk);
        end
      end
    end
    foreach (lines[i]) rd(1, lines[i], 1, op);
    drain();
    $display("tb_slice @%0d: %0d atomics in this mode", cycle, sizes);
  end
endtask

// Sketch updates with mixed-sign increments in every lane mode, back to back on one counter
task automatic test_sketch_lanes();
  frb_tb_op op;
  la_t lines[$];
  int offset;
  int count;
  exact_lines(9, 3, 64'h400, 10, lines);
  count = 0;
  foreach (lines[i]) wr(2, lines[i], 2, edge_line(), '1, op);
  foreach (MODES[m]) begin
    for (offset = 0; offset < LINE_BYTES; offset += (1 << int'(MODES[m].lane_w))) begin
      la_t la;
      la = lines[$urandom_range(lines.size() - 1)];
      repeat ($urandom_range(4, 1)) begin
        sketch(2, la, 2, MODES[m], offset, edge_incr(), op);
        count++;
      end
      if ($urandom_range(7) == 0) wr(2, la, 2, edge_line(), random_strb(), op);
      if ($urandom_range(4) == 0) rd(2, la, 2, op);
      if (src_q[2].size() > 64) begin
        while (src_q[2].size() > 16) @(posedge clk);
      end
    end
  end
  foreach (lines[i]) rd(2, lines[i], 2, op);
  drain();
  $display("tb_slice @%0d: %0d sketch updates", cycle, count);
endtask

// Set one lane of a line by a partial write, apply an op, read the lane back
task automatic lane_case(input la_t la, input int width, input int offset, input longint old,
                         input bit use_sketch, input part_mode_t mode, input longint operand,
                         input longint expect_value, input string what);
  frb_tb_op op;
  line_t data;
  line_strb_t strb;
  longint got;
  data = random_line();
  strb = '0;
  for (int k = 0; k < width; k++) begin
    data[(offset+k)*8+:8] = 8'(old >> (8 * k));
    strb[offset+k] = 1'b1;
  end
  wr(1, la, 1, data, strb, op);
  if (use_sketch) sketch(1, la, 1, mode, offset, int'(operand), op);
  else amo(1, la, 1, AMO_ADD, $clog2(width), offset, 1'b0, operand, mode, op);
  rd(1, la, 1, op);
  wait_op(op, 4000, what);
  got = 0;
  for (int k = 0; k < width; k++) got |= longint'(op.rdata[(offset+k)*8+:8]) << (8 * k);
  if (got != (expect_value & ((64'sd1 <<< (8 * width)) - 1))) begin
    fail($sformatf("%s: lane holds %h, expected %h", what, got, expect_value));
  end else begin
    $display("tb_slice @%0d: %s gives %h", cycle, what, got);
  end
endtask

// The examples of the specification, with values written out, and a saturated lane beside a counting one
task automatic test_amo_examples();
  la_t lines[$];
  part_mode_t s16;
  part_mode_t u8;
  part_mode_t w8;
  part_mode_t w16;
  part_mode_t u16;
  s16 = '{add_mode: ADD_SSAT, lane_w: LANE_16};
  u8  = '{add_mode: ADD_USAT, lane_w: LANE_8};
  w8  = '{add_mode: ADD_WRAP, lane_w: LANE_8};
  w16 = '{add_mode: ADD_WRAP, lane_w: LANE_16};
  u16 = '{add_mode: ADD_USAT, lane_w: LANE_16};
  exact_lines(12, 2, 64'h500, 3, lines);
  lane_case(lines[0], 2, 6, -10000, 1, s16, 40000, 30000, "16-bit signed, -10000 + 40000");
  lane_case(lines[0], 2, 6, 0, 1, s16, 40000, 32767, "16-bit signed, 0 + 40000");
  lane_case(lines[0], 2, 6, 32767, 1, s16, -40000, 32767, "16-bit signed, 32767 - 40000");
  lane_case(lines[1], 1, 9, 0, 1, u8, 1500, 255, "8-bit unsigned, 0 + 1500");
  lane_case(lines[1], 1, 9, 0, 1, w8, 1500, 220, "8-bit wrap, 0 + 1500");
  lane_case(lines[1], 4, 36, 64'h0000_ffff, 1, w16, 1, 64'h0000_0000, "16-bit wrap, 65535 + 1");
  lane_case(lines[2], 4, 40, 64'h0000_00ff, 0, w8, 1, 0, "AtomicStore ADD on 8-bit wrap lanes");
  lane_case(lines[2], 4, 40, 64'h0000_ffff, 0, u16, 1, 64'h0000_ffff,
            "AtomicStore ADD on 16-bit unsigned lanes");
  lane_case(lines[2], 4, 48, 64'h0005_7fff, 1, s16, 3, 64'h0005_7fff,
            "saturated 16-bit lane, sketch to it");
  lane_case(lines[2], 4, 48, 64'h0005_7fff, 1, s16, -5, 64'h0005_7fff,
            "saturated 16-bit lane, negative sketch to it");
  lane_case(lines[2], 2, 50, 64'h0005, 1, s16, 3, 64'h0008, "counting lane beside a saturated one");
  lane_case(lines[2], 4, 48, 64'h0008_7fff, 1, s16, 0, 64'h0008_7fff, "both lanes after the updates");
  lane_case(lines[2], 2, 52, 64'h8000, 1, s16, 40000, 64'h8000, "16-bit signed minimum is sticky");
  lane_case(lines[2], 2, 54, 64'hffff, 1, u16, -1, 64'hffff, "16-bit unsigned maximum is sticky");
  lane_case(lines[2], 2, 56, 64'h0000, 1, u16, -1, 64'h0000, "16-bit unsigned clamps at zero");
  drain();
endtask

// Atomics of one partition back to back on one word, each carrying another
// mode, as when PART_MODE1 changes between their ingress checks. Each result
// follows the mode that its op carries. The values are worked out by hand from
// the lane rules of the specification. The first round runs on a missing line,
// whose atomics replay after the fill, the second on the resident line.
task automatic test_amo_carried_mode();
  part_mode_t modes[4];
  longint operands[4];
  longint values[5];
  frb_tb_op op[4];
  frb_tb_op final_rd;
  frb_tb_op setup;
  la_t lines[$];
  line_t data;
  line_strb_t strb;
  longint got;
  modes = '{
      '{add_mode: ADD_WRAP, lane_w: LANE_8},
      '{add_mode: ADD_SSAT, lane_w: LANE_16},
      '{add_mode: ADD_USAT, lane_w: LANE_8},
      '{add_mode: ADD_WRAP, lane_w: LANE_32}
  };
  // 8-bit wrap: ff+01, 00+00, ff+01, 7f+00
  // 16-bit signed: 0000-7fff, 7f00+0100 saturates at 7fff
  // 8-bit unsigned: 01+01, 80+ff saturates, ff is sticky, 7f+ff saturates
  // 32-bit wrap: ffffff02+00ff0100 drops the carry
  operands = '{64'h0001_0001, 64'h0100_8001, 64'hff01_ff01, 64'h00ff_0100};
  values = '{64'h7fff_00ff, 64'h7f00_0000, 64'h7fff_8001, 64'hffff_ff02, 64'h00ff_0002};
  exact_lines(14, 1, 64'h580, 1, lines);
  for (int round = 0; round < 2; round++) begin
    $display("tb_slice @%0d: four atomics in four modes on a %s line", cycle,
             (round == 0) ? "missing" : "resident");
    data = random_line();
    strb = '0;
    for (int k = 0; k < 4; k++) begin
      data[(40+k)*8+:8] = 8'(values[0] >> (8 * k));
      strb[40+k] = 1'b1;
    end
    wr(1, lines[0], 1, data, strb, setup);
    for (int i = 0; i < 4; i++) begin
      amo(1, lines[0], 1, AMO_ADD, 2, 40, 1'b1, operands[i], modes[i], op[i]);
    end
    rd(1, lines[0], 1, final_rd);
    wait_op(final_rd, 4000, "read after the atomics");
    for (int i = 0; i < 4; i++) begin
      expect_resp(op[i], RESP_OKAY, "atomic in a carried mode");
      got = 0;
      for (int k = 0; k < 4; k++) got |= longint'(op[i].rdata[(40+k)*8+:8]) << (8 * k);
      if (got != values[i]) begin
        fail($sformatf("atomic %0d in mode %p returned %h, expected %h", i, modes[i], got,
                       values[i]));
      end
    end
    got = 0;
    for (int k = 0; k < 4; k++) got |= longint'(final_rd.rdata[(40+k)*8+:8]) << (8 * k);
    if (got != values[4]) begin
      fail($sformatf("word after the atomics %h, expected %h", got, values[4]));
    end else begin
      $display("tb_slice @%0d: the word ends at %h", cycle, got);
    end
  end
  drain();
endtask

// Buffer full, then an update that displaces a line, followed at once by a READ, an ATOMIC and a CLEAN_INVALIDATE of it
task automatic test_cb_displace();
  frb_tb_op op;
  frb_tb_op after[$];
  la_t lines[$];
  la_t other;
  part_mode_t w32;
  w32 = '{add_mode: ADD_WRAP, lane_w: LANE_32};
  set_mask(6, 16'h0010);
  for (int round = 0; round < 4; round++) begin
    lines.delete();
    exact_lines(20 + 10 * round, 8, 64'h600 + 64'(round) * 16, 9, lines);
    // Even rounds put the new line in the pair of the displaced one; in one
    // way, sets that agree in their low five bits share a pair
    other = lines[8];
    if (round % 2 == 0) begin
      other = make_la((set_of(lines[0]) + 32) % SETS, 64'h6f0 + 64'(round));
      exact.add(other);
    end
    for (int i = 0; i < 8; i++) amo(1, lines[i], 6, AMO_ADD, 2, 4 * i, 1'b0, 64'(i + 1), w32, op);
    drain();
    $display("tb_slice @%0d: buffer full, displacing line %h by %h", cycle, lines[0], other);
    amo(1, other, 6, AMO_ADD, 2, 0, 1'b1, 64'd7, w32, op);
    rd(1, lines[0], 6, op);
    after.push_back(op);
    amo(1, lines[0], 6, AMO_ADD, 3, 8, 1'b1, 64'd3, w32, op);
    after.push_back(op);
    maint(4, lines[0], 6, MNT_CLEAN_INVAL, op);
    after.push_back(op);
    amo(1, lines[0], 6, AMO_UMAX, 2, 12, 1'b1, 64'hffff_0000, w32, op);
    rd(1, lines[0], 6, op);
    after.push_back(op);
    drain();
    foreach (after[i]) expect_resp(after[i], RESP_OKAY, "op on the displaced line");
    after.delete();
  end
  set_mask(6, ALL_WAYS);
endtask

// A buffered way chosen as a victim, clean after a CLEAN, and dirty
task automatic test_cb_victim();
  frb_tb_op op;
  la_t x;
  la_t y;
  la_t z;
  la_t w;
  la_t v;
  int set;
  part_mode_t s16;
  s16 = '{add_mode: ADD_SSAT, lane_w: LANE_16};
  set = 40;
  x = make_la(set, 64'h700);
  y = make_la(set, 64'h701);
  z = make_la(set, 64'h702);
  w = make_la(set, 64'h703);
  v = make_la(set, 64'h704);
  exact.add(x);
  exact.add(y);
  exact.add(z);
  exact.add(w);
  exact.add(v);
  set_mask(6, 16'h0004);

  // Clean buffered victim: the entry is dropped by T2 and the line misses again
  amo(1, x, 6, AMO_ADD, 3, 16, 1'b0, 64'h0001_0002_0003_0004, s16, op);
  maint(4, x, 6, MNT_CLEAN, op);
  drain();
  while (!mem.idle()) @(posedge clk);
  rd(0, y, 6, op);
  drain();
  rd(1, x, 6, op);
  amo(1, x, 6, AMO_ADD, 1, 2, 1'b1, 64'h0005, s16, op);
  drain();

  // Dirty buffered victim of a FULL WRITE, of a STASH and of a ZERO
  wr(0, y, 6, random_line(), '1, op);
  rd(1, x, 6, op);
  amo(1, x, 6, AMO_SMAX, 2, 20, 1'b1, 64'h7000_0000, s16, op);
  drain();
  stash(3, z, 6, random_line(), op);
  rd(1, x, 6, op);
  amo(1, x, 6, AMO_ADD, 2, 24, 1'b0, 64'h1, s16, op);
  drain();
  maint(0, w, 6, MNT_ZERO, op);
  drain();
  rd(1, x, 6, op);

  // Buffered line zeroed, then read
  amo(1, v, 6, AMO_ADD, 2, 0, 1'b0, 64'h1, s16, op);
  maint(0, v, 6, MNT_ZERO, op);
  rd(0, v, 6, op);
  drain();
  set_mask(6, ALL_WAYS);
endtask

// Ops parked on a failed fill: atomics answer SLVERR, sketch updates are dropped, a STASH still writes
task automatic test_cb_fill_err();
  frb_tb_op op[8];
  la_t x;
  part_mode_t mode;
  mode = '{add_mode: ADD_WRAP, lane_w: LANE_16};
  x = make_la(33, err_tag(64'h800));
  exact.add(x);
  mem.fill_err_n[x] = 1;
  mem.hold_r = 1;
  amo(1, x, 1, AMO_ADD, 2, 4, 1'b1, 64'h10, mode, op[0]);
  sketch(1, x, 1, mode, 6, 100, op[1]);
  amo(1, x, 1, AMO_UMAX, 3, 8, 1'b0, 64'h10, mode, op[2]);
  stash(1, x, 1, random_line(), op[3]);
  amo(1, x, 1, AMO_ADD, 2, 4, 1'b1, 64'h10, mode, op[4]);
  sketch(1, x, 1, mode, 6, -100, op[5]);
  rd(1, x, 1, op[6]);
  while (ar_count(x) == 0) @(posedge clk);
  repeat (50) @(posedge clk);
  mem.hold_r = 0;
  drain();
  for (int i = 0; i < 3; i++) expect_resp(op[i], RESP_SLVERR, "update parked on a failed fill");
  for (int i = 3; i < 7; i++) expect_resp(op[i], RESP_OKAY, "op behind the parked STASH");
  if (evt_drop != 1) fail($sformatf("%0d drop events, expected 1", evt_drop));
  if (ar_count(x) != 1) fail($sformatf("%0d fills of the line, expected 1", ar_count(x)));
endtask

// Count the macro accesses to one line while it is updated many times
int hot_pair;
int hot_row;
int hot_reads;
int hot_writes;
bit hot_count;

for (genvar pair = 0; pair < 2 * NUM_WAYS; pair++) begin : g_probe
  for (genvar half = 0; half < HALVES; half++) begin : g_probe_half
    always @(posedge clk) begin
      if (hot_count && pair == hot_pair
          && u_slice.u_data_array.g_pair[pair].g_half[half].macro_ce
          && int'(u_slice.u_data_array.g_pair[pair].g_half[half].macro_addr) == hot_row) begin
        if (u_slice.u_data_array.g_pair[pair].g_half[half].macro_we) hot_writes++;
        else hot_reads++;
      end
    end
  end
end

task automatic test_cb_hot_line();
  frb_tb_op op;
  la_t hot;
  la_t others[$];
  int set;
  part_mode_t w32;
  w32 = '{add_mode: ADD_WRAP, lane_w: LANE_32};
  set = 44;
  hot = make_la(set, 64'h900);
  exact.add(hot);
  exact_lines(46, 8, 64'h910, 8, others);
  set_mask(6, 16'h0100);
  hot_pair = 2 * (8 ^ ((set / 2) % NUM_WAYS)) + (set % 2);
  hot_row = set / 2;

  // Bring the line in, then count from its first update
  rd(1, hot, 6, op);
  drain();
  for (int round = 0; round < 3; round++) begin
    hot_reads = 0;
    hot_writes = 0;
    hot_count = 1;
    for (int i = 0; i < 100; i++) begin
      if (i % 2 == 0) amo(1, hot, 6, AMO_ADD, 2, 4 * (i % 16), i % 3 == 0, 64'(i), w32, op);
      else sketch(1, hot, 6, '{add_mode: ADD_WRAP, lane_w: LANE_16}, 2 * (i % 32), i - 50, op);
    end
    drain();
    // Displace it with updates to eight other lines
    foreach (others[i]) amo(1, others[i], 6, AMO_ADD, 2, 0, 1'b0, 64'd1, w32, op);
    drain();
    hot_count = 0;
    $display("tb_slice @%0d: hot line round %0d, %0d macro reads and %0d macro writes", cycle,
             round, hot_reads, hot_writes);
    if (hot_reads != HALVES || hot_writes != HALVES) begin
      fail($sformatf("hot line: %0d macro reads and %0d writes for one residence, expected %0d each",
                     hot_reads, hot_writes, HALVES));
    end
  end
  rd(1, hot, 6, op);
  drain();
  set_mask(6, ALL_WAYS);
endtask

// Random traffic: plain lines from source 0, atomics from source 1, sketch updates from the
// sketch source, cleans from maintenance, all in a few sets under small masks
task automatic run_cb_random(input int n_ops, input int n_sets, input int err_pct);
  la_t amo_lines[$];
  la_t sketch_lines[$];
  la_t la;
  frb_tb_op op;
  int made;
  int part;
  regs_slc_way_mask[1] <= 16'h000f;
  regs_slc_way_mask[2] <= 16'h0030;
  regs_slc_way_mask[3] <= 16'h0100;
  regs_slc_way_mask[4] <= 16'h0f0f;
  build_pool(n_sets, 12, err_pct);
  for (int i = 0; i < 4 * n_sets; i++) begin
    la = make_la(((i % n_sets) * (SETS / n_sets) + 3) % SETS, 64'ha00 + 64'(i));
    if (err_pct > 0 && i % 5 == 4) la = make_la(set_of(la), err_tag(64'ha00 + 64'(i)));
    exact.add(la);
    amo_lines.push_back(la);
    la = make_la(((i % n_sets) * (SETS / n_sets) + 3) % SETS, 64'hb00 + 64'(i));
    if (err_pct > 0 && i % 5 == 3) la = make_la(set_of(la), err_tag(64'hb00 + 64'(i)));
    exact.add(la);
    sketch_lines.push_back(la);
  end
  $display("tb_slice @%0d: buffer random traffic, %0d ops", cycle, n_ops);
  made = 0;
  while (made < n_ops) begin
    if (src_q[0].size() < 4 && $urandom_range(99) < op_rate_pct) begin
      src_q[0].push_back(random_op(0));
      made++;
    end
    if (src_q[1].size() < 4 && $urandom_range(99) < op_rate_pct) begin
      la = amo_lines[$urandom_range(amo_lines.size() - 1)];
      part = $urandom_range(4);
      case ($urandom_range(9))
        0: rd(1, la, part, op);
        1: wr(1, la, part, edge_line(), random_strb(), op);
        default: begin
          // Any mode whose lanes fit, as the ingress allows; each op carries its own
          part_mode_t mode;
          int size;
          mode = MODES[$urandom_range(8)];
          size = $urandom_range(3, int'(mode.lane_w));
          amo(1, la, part, amo_op_e'($urandom_range(2)), size,
              (1 << size) * $urandom_range(LINE_BYTES / (1 << size) - 1), 1'($urandom_range(1)),
              edge_operand(), mode, op);
        end
      endcase
      made++;
    end
    if (src_q[2].size() < 4 && $urandom_range(99) < op_rate_pct) begin
      part_mode_t mode;
      la = sketch_lines[$urandom_range(sketch_lines.size() - 1)];
      mode = MODES[$urandom_range(8)];
      part = $urandom_range(4);
      if ($urandom_range(19) == 0) rd(2, la, part, op);
      else begin
        sketch(2, la, part, mode,
               (1 << int'(mode.lane_w)) * $urandom_range(LINE_BYTES / (1 << int'(mode.lane_w)) - 1),
               edge_incr(), op);
      end
      made++;
    end
    if (src_q[4].size() < 2 && $urandom_range(99) < 3) begin
      la = ($urandom_range(1) == 0) ? amo_lines[$urandom_range(amo_lines.size() - 1)]
          : sketch_lines[$urandom_range(sketch_lines.size() - 1)];
      maint(4, la, 0, ($urandom_range(1) == 0) ? MNT_CLEAN : MNT_CLEAN_INVAL, op);
      made++;
    end
    if (made % 1000 < 3) $display("tb_slice @%0d: %0d ops issued, %0d answered", cycle, made, ops_done);
    if (reset_at > 0 && cycle >= reset_at) begin
      $display("tb_slice @%0d: reset in mid-traffic, %0d ops open", cycle, book.queued_ops);
      reset_at = 0;
      apply_reset($urandom_range(8, 1));
      wait_issue();
    end
    @(posedge clk);
  end
  drain();
endtask

// Protocol model PC1 and PC5: an INVALIDATE right behind the update that takes
// an entry for its line, at gaps of zero to three cycles, then a read and an
// update of the line
task automatic test_pm_cb_inval();
  frb_tb_op op;
  frb_tb_op inval;
  frb_tb_op after;
  la_t a;
  part_mode_t w32;
  w32 = '{add_mode: ADD_WRAP, lane_w: LANE_32};
  flit_gap_pct = 0;
  for (int gap = 0; gap < 4; gap++) begin
    a = make_la((24 + gap) % SETS, 64'ha00);
    exact.add(a);

    // Make the line resident and dirty, and leave it out of the buffer
    wr(1, a, 1, random_line(), '1, op);
    drain();
    $display("tb_slice @%0d: PC1 gap %0d, update then INVALIDATE of %h", cycle, gap, a);
    amo(1, a, 1, AMO_ADD, 2, 4, 1'b0, 64'd5, w32, op);
    repeat (gap) @(posedge clk);
    maint(1, a, 1, MNT_INVAL, inval);
    rd(1, a, 1, after);
    amo(1, a, 1, AMO_ADD, 2, 4, 1'b1, 64'd7, w32, op);
    rd(1, a, 1, op);
    drain();
    expect_resp(inval, RESP_OKAY, "PC1 INVALIDATE");
    expect_data(after, init_line(a), "PC1 read after the INVALIDATE");
    if (ar_count(a) != 1) fail($sformatf("PC1: %0d fills of the line, expected 1", ar_count(a)));
  end
  flit_gap_pct = 10;
endtask

// Protocol model PC4: a buffered line cleaned, then displaced from the buffer and read from the array
task automatic test_pm_cb_clean();
  frb_tb_op op;
  frb_tb_op clean;
  la_t a;
  la_t others[$];
  part_mode_t w16;
  w16 = '{add_mode: ADD_WRAP, lane_w: LANE_16};
  a = make_la(30 % SETS, 64'hb00);
  exact.add(a);
  exact_lines(31, 8, 64'hb10, CB_ENTRIES, others);
  rd(1, a, 1, op);
  drain();
  for (int round = 0; round < 3; round++) begin
    $display("tb_slice @%0d: PC4 round %0d, update and CLEAN of %h", cycle, round, a);
    amo(1, a, 1, AMO_ADD, 1, 2 * round, 1'b0, 64'h1234, w16, op);
    maint(1, a, 1, MNT_CLEAN, clean);
    drain();
    while (!mem.idle()) @(posedge clk);
    expect_resp(clean, RESP_OKAY, "PC4 CLEAN");
    if (mem.peek(a) !== exact.value[a]) fail("PC4: memory does not hold the cleaned line");

    // Displace the clean entry, then read the line from the array
    foreach (others[i]) amo(1, others[i], 1, AMO_ADD, 1, 0, 1'b0, 64'd1, w16, op);
    drain();
    rd(1, a, 1, op);
    drain();
  end
  if (ar_count(a) != 1) fail($sformatf("PC4: %0d fills of the line, expected 1", ar_count(a)));
endtask

// Protocol model PC6: maintenance meets a line whose fill is pending, with updates parked on it
task automatic test_pm_cb_maint_pending();
  frb_tb_op op[2];
  frb_tb_op mop;
  la_t a;
  maint_op_e mops[3] = '{MNT_CLEAN, MNT_CLEAN_INVAL, MNT_INVAL};
  part_mode_t u16;
  u16 = '{add_mode: ADD_USAT, lane_w: LANE_16};
  foreach (mops[i]) begin
    a = make_la((34 + i) % SETS, 64'hc00);
    exact.add(a);
    $display("tb_slice @%0d: PC6 %s of %h while its fill is pending", cycle, mops[i].name(), a);
    mem.hold_r = 1;
    amo(1, a, 1, AMO_ADD, 1, 6, 1'b0, 64'd9, u16, op[0]);
    while (ar_count(a) == 0) @(posedge clk);
    maint(4, a, 1, mops[i], mop);
    amo(1, a, 1, AMO_ADD, 1, 6, 1'b1, 64'd3, u16, op[1]);
    repeat (100) @(posedge clk);
    if (mop.done) fail("PC6: maintenance op answered while its line was pending");
    mem.hold_r = 0;
    drain();
    while (!mem.idle()) @(posedge clk);
    foreach (op[k]) expect_resp(op[k], RESP_OKAY, "PC6 update parked on the fill");
    expect_resp(mop, RESP_OKAY, "PC6 maintenance op");
    if (mop.rsp_time <= mem.fill_last_time[a]) fail("PC6: maintenance op answered before the fill");
    rd(1, a, 1, op[0]);
    drain();
  end
endtask

// Protocol model PC7: a dirty buffered line evicted by a read miss, then read again
task automatic test_pm_cb_evict();
  frb_tb_op op;
  frb_tb_op again;
  la_t a;
  la_t b;
  part_mode_t s32;
  s32 = '{add_mode: ADD_SSAT, lane_w: LANE_32};
  set_mask(6, 16'h0040);
  flit_gap_pct = 0;
  for (int gap = 0; gap < 3; gap++) begin
    a = make_la((38 + gap) % SETS, 64'hd00);
    b = make_la((38 + gap) % SETS, 64'hd01);
    exact.add(a);
    exact.add(b);
    rd(1, a, 6, op);
    drain();
    $display("tb_slice @%0d: PC7 gap %0d, update of %h then a miss that evicts it", cycle, gap, a);
    amo(1, a, 6, AMO_ADD, 2, 8, 1'b0, 64'h100, s32, op);
    repeat (gap) @(posedge clk);
    rd(1, b, 6, op);
    rd(1, a, 6, again);
    drain();
    if (ar_count(a) != 2) fail($sformatf("PC7: %0d fills of the evicted line, expected 2", ar_count(a)));
    expect_data(again, exact.value[a], "PC7 read after the eviction");
  end
  flit_gap_pct = 10;
  set_mask(6, ALL_WAYS);
endtask

// A clean buffered line evicted by a miss, then its freed entry taken by an
// update of another line. The take must not write the evicted line back over
// the new line of its way. Found by reasoning about PC8: it needs three lines
// and five ops, more than the models hold.
task automatic test_pm_cb_clean_victim();
  frb_tb_op op;
  frb_tb_op check;
  la_t a;
  la_t b;
  la_t c;
  part_mode_t w32;
  w32 = '{add_mode: ADD_WRAP, lane_w: LANE_32};
  set_mask(6, 16'h0200);
  for (int round = 0; round < 3; round++) begin
    a = make_la((42 + round) % SETS, 64'he00);
    b = make_la((42 + round) % SETS, 64'he01);
    c = make_la((45 + round) % SETS, 64'he02);
    exact.add(a);
    exact.add(b);
    exact.add(c);
    $display("tb_slice @%0d: PC8 round %0d, CLEAN of buffered %h, then its eviction", cycle, round, a);
    amo(1, a, 6, AMO_ADD, 2, 0, 1'b0, 64'h11, w32, op);
    maint(1, a, 6, MNT_CLEAN, op);
    drain();
    while (!mem.idle()) @(posedge clk);
    rd(1, b, 6, op);
    amo(1, c, 6, AMO_ADD, 2, 0, 1'b0, 64'h22, w32, op);
    rd(1, b, 6, check);
    drain();
    expect_data(check, init_line(b), "PC8 read of the line that took the evicted way");
  end
  set_mask(6, ALL_WAYS);
endtask
