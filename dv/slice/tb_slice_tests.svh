// Slice directed tests, included in tb_slice

// Reads and writes on a few lines, with the values checked directly
task automatic test_smoke();
  frb_tb_op op[8];
  la_t a;
  la_t b;
  line_t value;
  line_t update;
  line_strb_t strb;
  a = make_la(3, 64'h10);
  b = make_la(3, 64'h11);

  // Read a line from memory
  rd(0, a, 0, op[0]);
  wait_op(op[0], 2000, "smoke");
  expect_resp(op[0], RESP_OKAY, "smoke read miss");
  expect_data(op[0], init_line(a), "smoke read miss");

  // Write the whole line, then read it from both sources
  value = random_line();
  wr(0, a, 0, value, '1, op[1]);
  rd(0, a, 0, op[2]);
  wait_op(op[2], 2000, "smoke");
  rd(1, a, 0, op[3]);
  wait_op(op[3], 2000, "smoke");
  expect_data(op[2], value, "smoke read after full write");
  expect_data(op[3], value, "smoke read from another source");

  // Partial write to a line that is not cached
  update = random_line();
  strb   = 64'h00ff_0000_f0f0_0001;
  wr(1, b, 0, update, strb, op[4]);
  rd(1, b, 0, op[5]);
  wait_op(op[5], 2000, "smoke");
  value = init_line(b);
  for (int i = 0; i < LINE_BYTES; i++) if (strb[i]) value[i*8+:8] = update[i*8+:8];
  expect_data(op[5], value, "smoke read after partial write miss");
  expect_resp(op[4], RESP_OKAY, "smoke partial write");
  drain();
endtask

// Hits to other lines of the set go on while a fill is held
task automatic test_hit_refill();
  frb_tb_op op;
  frb_tb_op hits[$];
  frb_tb_op parked[$];
  la_t x;
  int set;
  set = 5;
  x   = make_la(set, 64'h40);
  read_serial(0, set, 64'h20, 8, 0);
  for (int i = 0; i < 4; i++) begin
    wr(1, make_la(set, 64'h20 + 64'(i)), 0, random_line(), '1, op);
  end
  drain();

  mem.hold_r = 1;
  rd(0, x, 0, op);
  parked.push_back(op);
  while (ar_count(x) == 0) @(posedge clk);
  for (int i = 0; i < 8; i++) begin
    rd(1, make_la(set, 64'h20 + 64'(i)), 0, op);
    hits.push_back(op);
    wr(1, make_la(set, 64'h20 + 64'(i)), 0, random_line(), random_strb(), op);
    hits.push_back(op);
    rd(0, make_la(set, 64'h20 + 64'(i)), 0, op);
    hits.push_back(op);
  end
  wr(0, x, 0, random_line(), random_strb(), op);
  parked.push_back(op);
  rd(1, x, 0, op);
  parked.push_back(op);
  foreach (hits[i]) wait_op(hits[i], 2000, "hit while a fill is held");
  foreach (parked[i]) if (parked[i].done) fail("op on a pending line answered before its fill");

  // Release the fill with hits arriving on the same pair
  mem.hold_r = 0;
  for (int i = 0; i < 8; i++) begin
    rd(1, make_la(set, 64'h20 + 64'(i)), 0, op);
    rd(0, x, 0, op);
  end
  drain();
endtask

// Writes and reads to every line of a dirty set while misses evict them
task automatic test_write_evict();
  frb_tb_op op;
  int set;
  set = 9;
  for (int i = 0; i < NUM_WAYS; i++) wr(0, make_la(set, 64'h30 + 64'(i)), 0, random_line(), '1, op);
  drain();
  mem.lat_min = 20;
  mem.lat_max = 80;
  for (int round = 0; round < 4; round++) begin
    rd(0, make_la(set, 64'h50 + 64'(round)), 0, op);
    for (int i = 0; i < NUM_WAYS; i++)
    wr(1, make_la(set, 64'h30 + 64'(i)), 0, random_line(), random_strb(), op);
    for (int i = 0; i < NUM_WAYS; i++) rd(1, make_la(set, 64'h30 + 64'(i)), 0, op);
    wr(0, make_la(set, 64'h50 + 64'(round)), 0, random_line(), random_strb(), op);
  end
  drain();
  mem.lat_min = 1;
  mem.lat_max = 30;
endtask

// Two write-backs of one line must reach memory in order
task automatic test_wb_order();
  frb_tb_op op;
  la_t x;
  line_t first;
  line_t second;
  line_t third;
  line_strb_t strb;
  int set;
  int waited;
  set = 11;
  x = make_la(set, 64'h60);
  first = random_line();
  second = random_line();
  third = random_line();
  strb = {{STRB_W{1'b0}}, {STRB_W{1'b1}}};

  // First write-back, with its B held
  wr(0, x, 0, first, '1, op);
  drain();
  mem.hold_b_line[x] = 1;
  evict_set(set);
  waited = 0;
  while (waited < 500) begin
    if (mem.wb_busy_line(x)) break;
    @(posedge clk);
    waited++;
  end
  if (!mem.wb_busy_line(x)) fail("no write-back of the evicted dirty line");

  // Second write-back of the same line while the first is open
  wr(0, x, 0, second, '1, op);
  drain();
  if (ar_count(x) != 0) fail("memory read for a FULL write miss");
  evict_set(set);
  repeat (200) @(posedge clk);

  // A partial write misses and must wait for both write-backs
  wr(1, x, 0, third, strb, op);
  repeat (100) @(posedge clk);
  if (ar_count(x) != 0) fail("fill of a line whose write-backs are still open");
  mem.hold_b_line[x] = 0;
  drain();
  for (int i = 0; i < LINE_BYTES; i++) if (strb[i]) second[i*8+:8] = third[i*8+:8];
  rd(0, x, 0, op);
  wait_op(op, 2000, "wb_order");
  expect_data(op, second, "read after ordered write-backs");
endtask

// Same-source writes parked on one fill apply in order
task automatic test_parked_writes();
  frb_tb_op op[6];
  la_t x;
  line_t first;
  line_t second;
  line_t value;
  line_strb_t strb_first;
  line_strb_t strb_second;
  x = make_la(13, 64'h61);
  first = random_line();
  second = random_line();
  strb_first = {32'h0, 32'hffff_ffff};
  strb_second = {16'h0, 32'hffff_ffff, 16'h0};
  mem.hold_r = 1;
  rd(0, x, 0, op[0]);
  wr(0, x, 0, first, strb_first, op[1]);
  wr(0, x, 0, second, strb_second, op[2]);
  rd(1, x, 0, op[3]);
  rd(0, x, 0, op[4]);
  wr(0, x, 0, random_line(), '1, op[5]);
  repeat (100) @(posedge clk);
  foreach (op[i]) if (op[i].done) fail("op on a pending line answered before its fill");
  if (ar_count(x) != 1) fail($sformatf("%0d fills for one pending line", ar_count(x)));
  mem.hold_r = 0;
  drain();
  value = init_line(x);
  expect_data(op[0], value, "parked read before the writes");
  for (int i = 0; i < LINE_BYTES; i++) if (strb_first[i]) value[i*8+:8] = first[i*8+:8];
  for (int i = 0; i < LINE_BYTES; i++) if (strb_second[i]) value[i*8+:8] = second[i*8+:8];
  expect_data(op[4], value, "parked read after two writes");
  foreach (op[i]) expect_resp(op[i], RESP_OKAY, "parked op");
endtask

// Two misses in a two-way partition with one way pending
task automatic test_two_way_pending();
  frb_tb_op op;
  la_t a;
  la_t b;
  la_t c;
  int set;
  int fills;
  set = 17;
  set_mask(1, 16'h00ff);
  set_mask(3, 16'h0300);
  read_serial(0, set, 64'h70, 8, 1);
  fills = mem.n_ar;
  a = make_la(set, 64'h80);
  b = make_la(set, 64'h81);
  c = make_la(set, 64'h82);

  mem.hold_r = 1;
  rd(0, a, 3, op);
  while (ar_count(a) == 0) @(posedge clk);
  rd(1, b, 3, op);
  wr(1, c, 3, random_line(), random_strb(), op);
  rd(1, c, 3, op);
  repeat (150) @(posedge clk);
  if (ar_count(b) != 1) fail("second miss of the two-way partition did not take the free way");
  if (ar_count(c) != 0) fail("third miss allocated while both allowed ways were pending");
  mem.hold_r = 0;
  drain();

  // The other partition's lines still hit
  fills = mem.n_ar;
  for (int i = 0; i < 8; i++) rd(0, make_la(set, 64'h70 + 64'(i)), 1, op);
  drain();
  if (mem.n_ar != fills) fail("a two-way partition evicted another partition's ways");
endtask

// Every MSHR busy: the missing source waits, the other source keeps hitting
task automatic test_mshr_full();
  frb_tb_op op;
  frb_tb_op hits[$];
  int waited;
  for (int i = 0; i < 8; i++) rd(1, make_la(20 + i, 64'h90), 0, op);
  drain();
  mem.hold_r = 1;
  for (int i = 0; i < NUM_MSHRS + 2; i++) rd(0, make_la((30 + i) % SETS, 64'ha0 + 64'(i)), 0, op);
  waited = 0;
  while (mem.rds.size() < NUM_MSHRS && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  if (mem.rds.size() != NUM_MSHRS)
    fail($sformatf("%0d fills in flight, expected %0d", mem.rds.size(), NUM_MSHRS));
  for (int i = 0; i < 8; i++) begin
    rd(1, make_la(20 + i, 64'h90), 0, op);
    hits.push_back(op);
    wr(1, make_la(20 + i, 64'h90), 0, random_line(), random_strb(), op);
    hits.push_back(op);
  end
  foreach (hits[i]) wait_op(hits[i], 2000, "hit while every MSHR is busy");
  repeat (50) @(posedge clk);
  mem.hold_r = 0;
  drain();
  if (mem.max_rd_inflight > NUM_MSHRS) fail("more fills in flight than MSHRs");
endtask

// Every write-back entry busy: the evicting source waits, hits go on
task automatic test_wbb_full();
  frb_tb_op op;
  frb_tb_op hits[$];
  int waited;
  for (int s = 0; s < 3; s++) begin
    for (int i = 0; i < NUM_WAYS; i++)
    wr(0, make_la(24 + s, 64'hb0 + 64'(i)), 0, random_line(), '1, op);
  end
  read_serial(1, 27, 64'hc0, 8, 0);
  drain();
  mem.hold_b = 1;
  for (int i = 0; i < 16; i++) rd(0, make_la(24 + i % 3, 64'hd0 + 64'(i)), 0, op);
  waited = 0;
  while (mem.wb_inflight() < NUM_WBB && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  if (mem.wb_inflight() != NUM_WBB) begin
    fail($sformatf("%0d write-backs open, expected %0d", mem.wb_inflight(), NUM_WBB));
  end
  for (int i = 0; i < 8; i++) begin
    rd(1, make_la(27, 64'hc0 + 64'(i)), 0, op);
    hits.push_back(op);
  end
  foreach (hits[i]) wait_op(hits[i], 2000, "hit while every write-back entry is busy");
  repeat (50) @(posedge clk);
  mem.hold_b = 0;
  drain();
  if (mem.max_wb_inflight > NUM_WBB) fail("more write-backs open than entries");
endtask

// Pool full: with every fill held no op can finish, so exactly the pool's worth is taken
task automatic test_pool_full();
  frb_tb_op op;
  la_t la;
  mem.hold_r = 1;
  for (int i = 0; i < 16; i++) begin
    for (int s = 0; s < 2; s++) begin
      la = make_la((40 + 2 * i + s) % SETS, 64'he0);
      if (i % 3 == 2) wr(s, la, 0, random_line(), 64'h0000_0000_ffff_ffff, op);
      else rd(s, la, 0, op);
    end
  end
  repeat (300) @(posedge clk);
  if (open_ops != POOL_SIZE) begin
    fail($sformatf("%0d ops taken while every fill is held, the pool holds %0d", open_ops, POOL_SIZE
         ));
  end
  mem.hold_r = 0;
  drain();
endtask

// A partition with an empty mask hits but cannot allocate
task automatic test_empty_mask();
  frb_tb_op op[8];
  la_t hit;
  la_t miss;
  int fills;
  hit  = make_la(30, 64'h10);
  miss = make_la(30, 64'h11);
  rd(0, hit, 0, op[0]);
  drain();
  set_mask(5, '0);
  fills = mem.n_ar;
  rd(0, hit, 5, op[1]);
  wr(0, hit, 5, random_line(), random_strb(), op[2]);
  rd(0, miss, 5, op[3]);
  wr(0, miss, 5, random_line(), 64'h0000_ffff_0000_ffff, op[4]);
  wr(1, miss, 5, random_line(), '1, op[5]);
  drain();
  expect_resp(op[1], RESP_OKAY, "empty mask read hit");
  expect_resp(op[2], RESP_OKAY, "empty mask write hit");
  expect_resp(op[3], RESP_SLVERR, "empty mask read miss");
  expect_resp(op[4], RESP_SLVERR, "empty mask partial write miss");
  expect_resp(op[5], RESP_SLVERR, "empty mask full write miss");
  if (mem.n_ar != fills) fail("memory read for an empty mask miss");
  rd(1, miss, 0, op[6]);
  drain();
  expect_resp(op[6], RESP_OKAY, "read after empty mask misses");
  expect_data(op[6], init_line(miss), "read after empty mask misses");
endtask

// A failed fill answers its parked ops with SLVERR and installs nothing
task automatic test_fill_err();
  frb_tb_op op[6];
  la_t x;
  x = make_la(31, 64'h12);
  mem.fill_err_n[x] = 1;
  mem.hold_r = 1;
  rd(0, x, 0, op[0]);
  wr(0, x, 0, random_line(), random_strb(), op[1]);
  rd(1, x, 0, op[2]);
  wr(1, x, 0, random_line(), '1, op[3]);
  while (ar_count(x) == 0) @(posedge clk);
  repeat (50) @(posedge clk);
  mem.hold_r = 0;
  drain();
  for (int i = 0; i < 4; i++) expect_resp(op[i], RESP_SLVERR, "op parked on a failed fill");

  // The next access misses again and gets good data
  rd(0, x, 0, op[4]);
  drain();
  if (ar_count(x) != 2) fail($sformatf("%0d fills of the line, expected 2", ar_count(x)));
  expect_resp(op[4], RESP_OKAY, "read after a failed fill");
  expect_data(op[4], init_line(x), "read after a failed fill");
  repeat (10) @(posedge clk);
  if (evt_fill_err != 1) fail($sformatf("%0d fill error events, expected 1", evt_fill_err));
endtask

// A failed write-back is counted and its data is lost
task automatic test_wb_err();
  frb_tb_op op;
  la_t x;
  x = make_la(32, 64'h13);
  mem.wb_err_n[x] = 1;
  wr(0, x, 0, random_line(), '1, op);
  drain();
  evict_set(32);
  while (!mem.idle()) @(posedge clk);
  repeat (10) @(posedge clk);
  if (mem.n_wb_err != 1) fail("the write-back of the line was not sent");
  if (evt_wb_err != 1) fail($sformatf("%0d write-back error events, expected 1", evt_wb_err));
  rd(0, x, 0, op);
  wait_op(op, 2000, "wb_err");
  expect_resp(op, RESP_OKAY, "read after a failed write-back");
  expect_data(op, init_line(x), "read after a failed write-back");
endtask

// A narrowed mask: lines in removed ways keep hitting, new lines avoid them
task automatic test_mask_narrow();
  frb_tb_op op;
  int set;
  int fills;
  set = 40 % SETS;
  read_serial(0, set, 64'h100, NUM_WAYS, 1);
  set_mask(1, 16'h000f);
  read_serial(0, set, 64'h200, NUM_WAYS, 1);
  wr(1, make_la(set, 64'h10a), 1, random_line(), random_strb(), op);
  drain();
  fills = mem.n_ar;
  for (int i = 4; i < NUM_WAYS; i++) rd(i % 2, make_la(set, 64'h100 + 64'(i)), 1, op);
  for (int i = NUM_WAYS - 4; i < NUM_WAYS; i++) rd(0, make_la(set, 64'h200 + 64'(i)), 1, op);
  drain();
  if (mem.n_ar != fills) begin
    fail($sformatf(
         "%0d fills for lines that should be resident after the mask narrowed", mem.n_ar - fills));
  end
endtask

// A partition never evicts another partition's ways
task automatic test_part_isolate();
  frb_tb_op op;
  int set;
  int fills;
  set = 41 % SETS;
  set_mask(1, 16'h00ff);
  set_mask(2, 16'hff00);
  read_serial(1, set, 64'h300, 8, 2);
  for (int i = 0; i < 40; i++) begin
    if (i % 2 == 0) rd(0, make_la(set, 64'h400 + 64'(i)), 1, op);
    else wr(0, make_la(set, 64'h400 + 64'(i)), 1, random_line(), random_strb(), op);
  end
  drain();
  fills = mem.n_ar;
  for (int i = 0; i < 8; i++) rd(1, make_la(set, 64'h300 + 64'(i)), 2, op);
  drain();
  if (mem.n_ar != fills) fail("misses of one partition evicted another partition's lines");
endtask

// An op offered in the first cycle after the walk, and again after a reset
task automatic test_first_cycle_setup();
  frb_tb_op op;
  la_t a;
  a = make_la(7, 64'h20);
  wr(0, a, 0, random_line(), '1, first_op);
  rd(0, a, 0, op);
  rd(1, make_la(8, 64'h21), 0, op);
endtask

// The op offered with issue enable must be taken within a few cycles
task automatic check_first_op();
  if (first_op.first_time < 0 || first_op.first_time > release_cycle + 3) begin
    fail($sformatf(
         "op offered in the first cycle after the walk taken at %0d, offered at %0d",
         first_op.first_time,
         release_cycle + 1
         ));
  end
endtask

task automatic test_first_cycle();
  frb_tb_op op;
  drain();
  check_first_op();
  for (int i = 0; i < 6; i++) rd(i % 2, make_la(7, 64'h30 + 64'(i)), 0, op);
  repeat (5) @(posedge clk);
  src_hold[0] = 1;
  src_release_on_issue[0] = 1;
  apply_reset(3);
  test_first_cycle_setup();
  wait_issue();
  drain();
  check_first_op();
endtask


// Protocol model M1: a fill waits for the write response of its line's write-back
task automatic test_pm_m1();
  frb_tb_op op;
  la_t a;
  la_t b;
  line_t value;
  int set;
  set = 50 % SETS;
  a = make_la(set, 64'h500);
  b = make_la(set, 64'h501);
  value = random_line();
  set_mask(1, 16'h0020);
  wr(0, a, 1, value, '1, op);
  drain();
  mem.hold_b_line[a] = 1;
  rd(0, b, 1, op);
  wait_op(op, 2000, "M1");
  rd(0, a, 1, op);
  repeat (200) @(posedge clk);
  if (ar_count(a) != 0) fail("M1: fill sent while the write-back of its line waits for B");
  mem.hold_b_line[a] = 0;
  wait_op(op, 2000, "M1");
  expect_data(op, value, "M1 read after its write-back");
endtask

// Protocol model M2: a miss with every MSHR busy waits and completes after a free
task automatic test_pm_m2();
  frb_tb_op op;
  frb_tb_op extra;
  la_t x;
  longint released;
  mem.hold_r = 1;
  for (int i = 0; i < NUM_MSHRS; i++) rd(0, make_la(i % SETS, 64'h600 + 64'(i)), 0, op);
  while (mem.rds.size() < NUM_MSHRS) @(posedge clk);
  x = make_la(20 % SETS, 64'h6ff);
  rd(1, x, 0, extra);
  repeat (100) @(posedge clk);
  if (ar_count(x) != 0 || extra.done) fail("M2: miss served with every MSHR busy");
  released   = cycle;
  mem.hold_r = 0;
  wait_op(extra, 2000, "M2");
  drain();
  if (mem.ar_first_time[x] <= released) fail("M2: fill sent before an MSHR was freed");
endtask

// True when the first fill of b was sent while the first fill of a was in flight
function automatic bit overlap(input la_t a, input la_t b);
  return mem.ar_first_time[b] >= mem.ar_first_time[a] && mem.ar_first_time[b] <= mem.fill_last_time[a];
endfunction

// Protocol model P1, P4, P7: two misses in a one-way partition, then a read of the first
task automatic test_pm_p147();
  frb_tb_op op[3];
  la_t a;
  la_t b;
  int set;
  set_mask(1, 16'h0020);
  mem.lat_min = 20;
  mem.lat_max = 40;
  for (int round = 0; round < 4; round++) begin
    set = (52 + round) % SETS;
    a   = make_la(set, 64'h520);
    b   = make_la(set, 64'h521);
    rd(0, a, 1, op[0]);
    rd(1, b, 1, op[1]);
    rd(0, a, 1, op[2]);
    drain();
    if (overlap(a, b) || overlap(b, a)) begin
      fail("P1: two fills in flight for the partition's only way");
    end
    expect_data(op[1], init_line(b), "P1 read of the second line");
  end
  mem.lat_min = 1;
  mem.lat_max = 30;
endtask

// Protocol model P3: ops of a cancelled source stay behind it
task automatic test_pm_p3();
  frb_tb_op op;
  frb_tb_op miss;
  frb_tb_op hit;
  la_t h;
  longint released;
  int set;
  set = 54 % SETS;
  h   = make_la(55 % SETS, 64'h540);
  rd(1, h, 0, op);
  for (int i = 0; i < NUM_WAYS; i++)
    wr(0, make_la(set, 64'h550 + 64'(i)), 0, random_line(), '1, op);
  drain();
  mem.hold_b = 1;
  for (int i = 0; i < NUM_WBB; i++) wr(0, make_la(set, 64'h570 + 64'(i)), 0, random_line(), '1, op);
  while (mem.wb_inflight() < NUM_WBB) @(posedge clk);
  drain();
  rd(0, make_la(set, 64'h590), 0, miss);
  rd(0, h, 0, hit);
  wr(0, make_la(set, 64'h590), 0, random_line(), random_strb(), op);
  repeat (150) @(posedge clk);
  if (hit.done) fail("P3: a younger op of a cancelled source completed first");
  released   = cycle;
  mem.hold_b = 0;
  drain();
  if (hit.rsp_time <= released) fail("P3: hit answered while its source was blocked");
endtask

// Protocol model P9: a second read of a line just made pending parks on it
task automatic test_pm_p9();
  frb_tb_op op[2];
  la_t a;
  flit_gap_pct = 0;
  for (int round = 0; round < 4; round++) begin
    a = make_la((56 + round) % SETS, 64'h700);
    rd(0, a, 0, op[0]);
    repeat (round) @(posedge clk);
    rd(1, a, 0, op[1]);
    drain();
    if (ar_count(a) != 1) fail($sformatf("P9: %0d fills of one line", ar_count(a)));
    foreach (op[i]) expect_data(op[i], init_line(a), "P9 read");
  end
  flit_gap_pct = 10;
endtask

// Protocol model P2: reads that arrive just after the last replay hit
task automatic test_pm_p2();
  frb_tb_op op;
  frb_tb_op late[$];
  la_t a;
  flit_gap_pct = 0;
  for (int round = 0; round < 4; round++) begin
    a = make_la((60 + round) % SETS, 64'h710);
    mem.hold_r = 1;
    rd(0, a, 0, op);
    while (ar_count(a) == 0) @(posedge clk);
    mem.hold_r = 0;
    while (!mem.fill_last_time.exists(a)) @(posedge clk);
    repeat (round) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      rd(k + 1, a, 0, op);
      late.push_back(op);
      @(posedge clk);
    end
    drain();
    if (ar_count(a) != 1) fail($sformatf("P2: %0d fills of one line", ar_count(a)));
  end
  foreach (late[i]) expect_data(late[i], init_line(late[i].la), "P2 read after the replay");
  flit_gap_pct = 10;
endtask

// Protocol model P5: a miss right after the last replay takes the freed way at once
task automatic test_pm_p5();
  frb_tb_op op;
  frb_tb_op second;
  la_t a;
  int set;
  set_mask(1, 16'h0020);
  flit_gap_pct = 0;
  for (int offset = 0; offset < 12; offset++) begin
    set = (offset * 5 + 1) % SETS;
    a   = make_la(set, 64'h720);
    rd(0, a, 1, op);
    while (!mem.fill_last_time.exists(a)) @(posedge clk);
    repeat (offset) @(posedge clk);
    rd(1, make_la(set, 64'h721), 1, second);
    wait_op(second, 300, "P5 miss after the last replay");
    drain();
  end
  flit_gap_pct = 10;
endtask

// Protocol model P12: a write-back entry freed in the cycle of the cancel
task automatic test_pm_p12();
  frb_tb_op op;
  frb_tb_op miss;
  int set;
  set = 58 % SETS;
  for (int i = 0; i < NUM_WAYS; i++)
    wr(0, make_la(set, 64'h800 + 64'(i)), 0, random_line(), '1, op);
  drain();
  mem.hold_b = 1;
  for (int i = 0; i < NUM_WBB; i++) wr(0, make_la(set, 64'h820 + 64'(i)), 0, random_line(), '1, op);
  while (mem.wb_inflight() < NUM_WBB) @(posedge clk);
  drain();
  for (int offset = 0; offset < 12; offset++) begin
    wr(0, make_la(set, 64'h840 + 64'(offset)), 0, random_line(), '1, miss);
    repeat (offset) @(posedge clk);
    mem.release_b = 1;
    wait_op(miss, 500, "P12 miss with a dirty victim");
    while (mem.wb_inflight() < NUM_WBB) @(posedge clk);
  end
  mem.hold_b = 0;
  drain();
endtask
