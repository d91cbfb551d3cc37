// Ingress and order tracker testbench

module tb_ports;
  import frb_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int STALL_LIMIT = 20000;
  localparam longint unsigned ADDR_MASK = (64'd1 << ADDR_W) - 1;
  localparam int NUM_IDS = 1 << AXI_ID_W;

  // One AXI burst with everything the AXI rules say about it
  class burst_c;
    int                           serial;
    bit                           is_write;
    logic            [       7:0] id;
    longint unsigned              addr;
    int                           len;
    int                           size;
    int                           kind;
    int                           user;
    int                           atop;
    part_mode_t                   mode;
    bit                           lock;
    bit                           w_first;
    bit                           refused;
    bit                           amo;
    bit                           amo_load;
    amo_op_e                      amo_op;
    int                           rd_beats;
    longint unsigned              beat_addr [$];
    int                           beat_low  [$];
    int                           beat_high [$];
    int                           beat_visit[$];
    longint unsigned              visit_la  [$];
    logic            [DATA_W-1:0] wdata     [$];
    logic            [STRB_W-1:0] wstrb     [$];
    logic            [LINE_W-1:0] visit_data[$];
    logic            [      63:0] visit_strb[$];
    bit                           visit_err [$];
    int                           acks;
    bit                           ack_err;
    bit                           w_done;
    bit                           w_started;
    int                           r_next;
    int                           entry;

    // Work out beats, lanes and line visits from the AXI address rules
    function void build(int lane_w);
      longint unsigned bytes;
      longint unsigned aligned;
      longint unsigned wrap_bytes;
      longint unsigned wrap_low;
      longint unsigned a;
      int burst_len;
      bytes = 64'd1 << size;
      burst_len = len + 1;
      refused = (kind == 3) || (size > 5) ||
          ((kind == 2) && !((burst_len == 2) || (burst_len == 4) || (burst_len == 8) ||
          (burst_len == 16))) || ((kind == 2) && ((addr % bytes) != 0));
      rd_beats = is_write ? 0 : burst_len;
      if (is_write && (atop != 0)) begin
        amo = ((atop[5:4] == 2'b01) || (atop[5:4] == 2'b10)) && (atop[3] == 0) &&
            ((atop[2:0] == 3'b000) || (atop[2:0] == 3'b100) || (atop[2:0] == 3'b110)) &&
            (len == 0) && (size <= 3) && (kind == 1) && ((addr % bytes) == 0) && (size >= lane_w);
        amo_load = (atop[5:4] == 2'b10);
        amo_op = (atop[2:0] == 3'b100) ? AMO_SMAX : (atop[2:0] == 3'b110) ? AMO_UMAX : AMO_ADD;
        refused = !amo;
        if (atop[5:4] == 2'b10) begin
          rd_beats = burst_len;
        end else if (atop[5:4] == 2'b11) begin
          rd_beats = (atop == 6'h31) ? (burst_len + 1) / 2 : burst_len;
        end
      end
      if (refused) begin
        return;
      end
      aligned = (addr / bytes) * bytes;
      wrap_bytes = bytes * longint'(burst_len);
      wrap_low = (addr / wrap_bytes) * wrap_bytes;
      for (int n = 0; n < burst_len; n++) begin
        if (kind == 0) begin
          a = addr;
        end else if (kind == 1) begin
          a = (n == 0) ? addr : aligned + longint'(n) * bytes;
        end else begin
          a = addr + longint'(n) * bytes;
          if (a >= wrap_low + wrap_bytes) begin
            a = a - wrap_bytes;
          end
        end
        a = a & ADDR_MASK;
        beat_addr.push_back(a);
        if ((n == 0) || (kind == 0)) begin
          beat_low.push_back(int'(addr % 32));
          beat_high.push_back(int'(aligned % 32) + int'(bytes) - 1);
        end else begin
          beat_low.push_back(int'(a % 32));
          beat_high.push_back(int'(a % 32) + int'(bytes) - 1);
        end
        if ((n == 0) || ((a >> 6) != visit_la[visit_la.size()-1])) begin
          visit_la.push_back(a >> 6);
          visit_data.push_back('0);
          visit_strb.push_back('0);
          visit_err.push_back(0);
        end
        beat_visit.push_back(visit_la.size() - 1);
      end
    endfunction

    function string describe();
      return $sformatf(
          "burst %0d (%s ID %0h addr %h len %0d size %0d type %0d atop %h)",
          serial,
          is_write ? ((atop != 0) ? (amo ? "atomic" : "refused atomic") : "write") : "read",
          id,
          addr,
          len,
          size,
          kind,
          atop
      );
    endfunction

    // Gather the strobed bytes of each visit, later beats on top
    function void gather();
      int v;
      int byte_index;
      if (refused) begin
        return;
      end
      for (int n = 0; n <= len; n++) begin
        v = beat_visit[n];
        for (int k = beat_low[n]; k <= beat_high[n]; k++) begin
          if (wstrb[n][k] || amo) begin
            byte_index = int'(beat_addr[n] % 64) / 32 * 32 + k;
            visit_data[v][byte_index*8+:8] = wdata[n][k*8+:8];
            visit_strb[v][byte_index] = 1'b1;
          end
        end
      end
    endfunction
  endclass

  // Clock and reset
  logic clk;
  logic rst_n;
  logic top_ing_ready_en;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  // AXI side
  logic                       axi_ing_aw_valid;
  logic                       ing_axi_aw_ready;
  axi_aw_t                    axi_ing_aw;
  logic                       axi_ing_w_valid;
  logic                       ing_axi_w_ready;
  axi_w_t                     axi_ing_w;
  logic                       axi_ing_ar_valid;
  logic                       ing_axi_ar_ready;
  axi_ar_t                    axi_ing_ar;
  logic                       trk_axi_r_valid;
  logic                       axi_trk_r_ready;
  axi_r_t                     trk_axi_r;
  logic                       trk_axi_b_valid;
  logic                       axi_trk_b_ready;
  axi_b_t                     trk_axi_b;

  // Between the units and the slices
  logic                       ing_trk_rd_valid;
  logic                       trk_ing_rd_ready;
  logic       [ RD_TAG_W-1:0] trk_ing_rd_slot;
  rd_visit_t                  ing_trk_rd;
  logic                       ing_trk_wr_valid;
  logic                       trk_ing_wr_ready;
  logic       [ WR_TAG_W-1:0] trk_ing_wr_entry;
  wr_burst_t                  ing_trk_wr;
  logic                       ing_trk_wvisit_valid;
  wr_visit_t                  ing_trk_wvisit;
  logic                       ing_xbar_req_valid;
  logic                       xbar_ing_req_ready;
  logic       [  SLICE_W-1:0] ing_xbar_req_slice;
  req_flit_t                  ing_xbar_req_flit;
  logic                       xbar_trk_rsp_valid;
  rsp_t                       xbar_trk_rsp;
  part_mode_t [NUM_PARTS-1:0] regs_ing_part_mode;

  frb_axi_ingress #(
      .PORT(0)
  ) u_ing (
      .clk                 (clk),
      .rst_n               (rst_n),
      .top_ing_ready_en    (top_ing_ready_en),
      .axi_ing_aw_valid    (axi_ing_aw_valid),
      .ing_axi_aw_ready    (ing_axi_aw_ready),
      .axi_ing_aw          (axi_ing_aw),
      .axi_ing_w_valid     (axi_ing_w_valid),
      .ing_axi_w_ready     (ing_axi_w_ready),
      .axi_ing_w           (axi_ing_w),
      .axi_ing_ar_valid    (axi_ing_ar_valid),
      .ing_axi_ar_ready    (ing_axi_ar_ready),
      .axi_ing_ar          (axi_ing_ar),
      .ing_trk_rd_valid    (ing_trk_rd_valid),
      .trk_ing_rd_ready    (trk_ing_rd_ready),
      .trk_ing_rd_slot     (trk_ing_rd_slot),
      .ing_trk_rd          (ing_trk_rd),
      .ing_trk_wr_valid    (ing_trk_wr_valid),
      .trk_ing_wr_ready    (trk_ing_wr_ready),
      .trk_ing_wr_entry    (trk_ing_wr_entry),
      .ing_trk_wr          (ing_trk_wr),
      .ing_trk_wvisit_valid(ing_trk_wvisit_valid),
      .ing_trk_wvisit      (ing_trk_wvisit),
      .ing_xbar_req_valid  (ing_xbar_req_valid),
      .xbar_ing_req_ready  (xbar_ing_req_ready),
      .ing_xbar_req_slice  (ing_xbar_req_slice),
      .ing_xbar_req_flit   (ing_xbar_req_flit),
      .regs_ing_part_mode  (regs_ing_part_mode)
  );

  frb_order_tracker u_trk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ing_trk_rd_valid    (ing_trk_rd_valid),
      .trk_ing_rd_ready    (trk_ing_rd_ready),
      .trk_ing_rd_slot     (trk_ing_rd_slot),
      .ing_trk_rd          (ing_trk_rd),
      .ing_trk_wr_valid    (ing_trk_wr_valid),
      .trk_ing_wr_ready    (trk_ing_wr_ready),
      .trk_ing_wr_entry    (trk_ing_wr_entry),
      .ing_trk_wr          (ing_trk_wr),
      .ing_trk_wvisit_valid(ing_trk_wvisit_valid),
      .ing_trk_wvisit      (ing_trk_wvisit),
      .xbar_trk_rsp_valid  (xbar_trk_rsp_valid),
      .xbar_trk_rsp        (xbar_trk_rsp),
      .trk_axi_r_valid     (trk_axi_r_valid),
      .axi_trk_r_ready     (axi_trk_r_ready),
      .trk_axi_r           (trk_axi_r),
      .trk_axi_b_valid     (trk_axi_b_valid),
      .axi_trk_b_ready     (axi_trk_b_ready),
      .trk_axi_b           (trk_axi_b)
  );

  // Test settings
  string        test_name;
  int           num_bursts;
  int           req_stall_pct;
  int           resp_stall_pct;
  int           rsp_err_pct;
  int           max_delay;
  int           long_delay_pct;
  int           fixed_latency;
  int           mode_churn_pct;

  // Scoreboard state
  burst_c       bursts          [         $];
  burst_c       ar_order        [         $];
  burst_c       aw_order        [         $];
  burst_c       read_flits      [         $];
  int           read_flit_visit [         $];
  burst_c       write_flits     [         $];
  int           write_flit_visit[         $];
  burst_c       alloc_order     [         $];
  burst_c       r_expect        [   NUM_IDS] [$];
  burst_c       b_expect        [   NUM_IDS] [$];
  burst_c       entry_owner     [WR_ENTRIES];
  int           errors;
  int           done_count;
  int           expected_done;
  longint       cycle;
  longint       last_progress;
  bit           mid_visit;
  logic   [7:0] mid_visit_id;
  int           ar_serial;
  int           phase;
  logic         enabled_before;
  int           aw_serial;
  int           atomic_pct;
  int           amo_id_next;
  int           amo_flits;
  longint       w_first_cycle;
  longint       w_last_cycle;
  int           w_beats;
  longint       r_first_cycle;
  longint       r_last_cycle;
  int           r_beats;
  int           stream_rate;
  int           mode_changes;

  // Slice model state
  typedef struct {
    bit              is_read;
    bit              amo_load;
    int              amo_half;
    int              slot;
    int              entry;
    longint unsigned la;
    bit              err;
    int              half_next;
    longint          due;
    burst_c          owner;
  } slice_op_t;

  slice_op_t slice_ops          [       $];
  bit        slot_busy          [RD_SLOTS];
  bit        second_due;
  burst_c    second_owner;
  int        second_visit;
  op_hdr_t   second_hdr;

  // Latency probes
  longint    ar_fire_cycle;
  longint    read_flit_cycle;
  longint    first_rsp_cycle;
  longint    first_rvalid_cycle;

  function automatic logic [DATA_W-1:0] line_half(longint unsigned la, int half);
    logic [63:0] x;
    logic [DATA_W-1:0] value;
    for (int w = 0; w < 4; w++) begin
      x = la * 64'h9E3779B97F4A7C15 + longint'(half * 4 + w) * 64'hBF58476D1CE4E5B9;
      x = x ^ (x >> 31);
      x = x * 64'h94D049BB133111EB;
      x = x ^ (x >> 29);
      value[w*64+:64] = x;
    end
    return value;
  endfunction

  function automatic int chance(int pct);
    return ($urandom_range(99) < pct) ? 1 : 0;
  endfunction

  // Count a failure, and end a run that keeps failing
  task automatic fail(string msg);
    errors++;
    $error("tb_ports: %s", msg);
    if (errors > 20) begin
      $fatal(1, "tb_ports: stopping after %0d errors", errors);
    end
  endtask

  // Make a random burst
  function automatic burst_c random_burst(int serial);
    burst_c b;
    int pick;
    b = new();
    b.serial = serial;
    b.is_write = chance(50);
    b.id = 8'($urandom_range(7));
    b.user = $urandom_range(7);
    b.lock = chance(10);
    b.w_first = chance(15);
    b.size = (chance(40) != 0) ? 5 : $urandom_range(5);
    pick = $urandom_range(99);
    if (pick < 50) begin
      b.kind = 1;
      b.len  = (chance(10) != 0) ? $urandom_range(255) : $urandom_range(15);
      if (b.len * (1 << b.size) > 2048) begin
        b.len = 2048 / (1 << b.size);
      end
    end else if (pick < 78) begin
      b.kind = 2;
      b.len  = (1 << $urandom_range(1, 4)) - 1;
    end else if (pick < 95) begin
      b.kind = 0;
      b.len  = $urandom_range(15);
    end else begin
      b.kind = (chance(50) != 0) ? 3 : 2;
      b.len  = (b.kind == 2) ? 2 : $urandom_range(7);
      if (chance(30) != 0) begin
        b.kind = 1;
        b.size = 6 + $urandom_range(1);
      end
    end
    b.addr = {$urandom, $urandom} & ADDR_MASK;
    if (chance(70) != 0) begin
      b.addr = 40'h12_3400_0000 + longint'($urandom_range(16383));
    end else if (chance(20) != 0) begin
      b.addr = ADDR_MASK - longint'($urandom_range(255));
    end
    if ((b.kind == 2) && (chance(95) != 0)) begin
      b.addr = b.addr & ~((64'd1 << b.size) - 1);
    end
    if (b.is_write && (chance(atomic_pct) != 0)) begin
      random_atomic(b);
    end
    return b;
  endfunction

  // Turn a write into an atomic, mostly one that is performed. Atomic IDs
  // cycle through 128 values, more than can be outstanding, so that no two
  // outstanding atomics share an ID.
  function automatic void random_atomic(burst_c b);
    int pick;
    int supported[6] = '{'h10, 'h14, 'h16, 'h20, 'h24, 'h26};
    int refused[12] = '{
        'h11,
        'h15,
        'h17,
        'h18,
        'h1b,
        'h24 | 'h08,
        'h2f,
        'h30,
        'h31,
        'h35,
        'h3f,
        'h12
    };
    if (chance(75) != 0) begin
      b.atop = supported[$urandom_range(5)];
    end else begin
      b.atop = refused[$urandom_range(11)];
    end
    b.kind = (chance(95) != 0) ? 1 : $urandom_range(2);
    b.len  = (chance(85) != 0) ? 0 : $urandom_range(1, 3);
    b.size = (chance(90) != 0) ? $urandom_range(3) : $urandom_range(4, 5);
    if (chance(90) != 0) begin
      b.addr = b.addr & ~((64'd1 << b.size) - 1);
    end
    b.id = 8'(8'h80 + amo_id_next);
    amo_id_next = (amo_id_next + 1) % 128;
  endfunction

  // Fill in write data and strobes, sometimes outside the beat's lanes
  function automatic void random_data(burst_c b);
    logic [STRB_W-1:0] lanes;
    logic [STRB_W-1:0] strb;
    for (int n = 0; n <= b.len; n++) begin
      b.wdata.push_back(
          {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      lanes = '0;
      if (!b.refused) begin
        for (int k = b.beat_low[n]; k <= b.beat_high[n]; k++) begin
          lanes[k] = 1'b1;
        end
      end
      strb = (chance(60) != 0) ? lanes : (lanes & STRB_W'($urandom));
      if (chance(10) != 0) begin
        strb = strb | STRB_W'($urandom);
      end
      b.wstrb.push_back(strb);
    end
  endfunction

  function automatic burst_c make_burst(bit is_write, logic [7:0] id, longint unsigned addr,
                                        int len, int size, int kind, int atop = 0, bit w_first = 0,
                                        int user = 3);
    burst_c b;
    b = new();
    b.serial = bursts.size();
    b.is_write = is_write;
    b.id = id;
    b.addr = addr & ADDR_MASK;
    b.len = len;
    b.size = size;
    b.kind = kind;
    b.atop = atop;
    b.user = user;
    b.w_first = w_first;
    return b;
  endfunction

  function automatic part_mode_t random_mode();
    return '{add_mode: add_mode_e'($urandom_range(2)), lane_w: lane_w_e'($urandom_range(2))};
  endfunction

  // An atomic whose AW is accepted and not yet given a write entry, which is
  // when the ingress checks it against its partition's mode
  function automatic bit atomic_undecided(int part);
    foreach (alloc_order[i]) begin
      if ((alloc_order[i].atop != 0) && (alloc_order[i].user == part)) return 1;
    end
    return 0;
  endfunction

  // The mode of the burst's partition at its AW: fixed for the test, or one
  // for each burst when the modes change during traffic
  function automatic void add_burst(burst_c b);
    b.serial = bursts.size();
    b.mode = (mode_churn_pct > 0) ? random_mode() : regs_ing_part_mode[b.user];
    b.build(int'(b.mode.lane_w));
    if (b.is_write) begin
      random_data(b);
      b.gather();
    end
    bursts.push_back(b);
    if (b.is_write) begin
      aw_order.push_back(b);
      expected_done++;
    end else begin
      ar_order.push_back(b);
      expected_done++;
    end
    if (b.is_write && (b.rd_beats > 0)) begin
      expected_done++;
    end
  endfunction

  // Directed list: the review's WRAP revisit, narrow, unaligned, FIXED, refused and atomics
  task automatic directed_list();
    longint unsigned base;
    base = 40'h45_6780_0000;
    add_burst(make_burst(0, 8'd1, base, 1, 5, 1));
    add_burst(make_burst(0, 8'd1, base + 128 + 32, 3, 5, 2));
    add_burst(make_burst(1, 8'd2, base + 256 + 32, 3, 5, 2));
    add_burst(make_burst(0, 8'd3, base + 512 + 20, 15, 2, 2));
    add_burst(make_burst(1, 8'd3, base + 576 + 20, 15, 2, 2));
    add_burst(make_burst(0, 8'd4, base + 1024 + 60, 69, 0, 1));
    add_burst(make_burst(1, 8'd4, base + 1152 + 60, 69, 0, 1));
    add_burst(make_burst(0, 8'd5, base + 2048 + 7, 3, 5, 1));
    add_burst(make_burst(1, 8'd5, base + 2176 + 7, 3, 5, 1));
    add_burst(make_burst(0, 8'd6, base + 2560 + 13, 7, 2, 0));
    add_burst(make_burst(1, 8'd6, base + 2624 + 13, 7, 2, 0));
    add_burst(make_burst(1, 8'd7, base + 3072, 1, 5, 1, 0, 1));
    add_burst(make_burst(1, 8'd7, base + 3136, 7, 3, 1, 0, 1));
    add_burst(make_burst(0, 8'd2, base + 4096 - 64, 3, 5, 1));
    add_burst(make_burst(1, 8'd2, base + 4096 - 32, 3, 5, 1));
    add_burst(make_burst(0, 8'd1, ADDR_MASK - 63, 3, 5, 1));
    add_burst(make_burst(0, 8'd8, base + 4800, 2, 5, 2));
    add_burst(make_burst(0, 8'd8, base + 4864, 4, 6, 1));
    add_burst(make_burst(0, 8'd8, base + 4928, 4, 5, 3));
    add_burst(make_burst(1, 8'd9, base + 5000, 2, 5, 2));
    add_burst(make_burst(1, 8'd9, base + 5120, 1, 7, 1));
    add_burst(make_burst(1, 8'h90, base + 6000, 0, 3, 1, 'h20));
    add_burst(make_burst(1, 8'h91, base + 6008, 0, 3, 1, 'h10));
    add_burst(make_burst(1, 8'h92, base + 6016, 2, 3, 1, 'h31));
    add_burst(make_burst(1, 8'h93, base + 6032, 2, 2, 1, 'h30));
    add_burst(make_burst(1, 8'h94, base + 6048, 0, 2, 1, 'h3f));
    add_burst(make_burst(1, 8'h95, base + 6056, 1, 2, 1, 'h05));

    // Every performed atomic at every size, in both halves, with lane widths
    // of 8, 16 and 32 bits (partitions 0, 1 and 2)
    begin
      int atops  [6] = '{'h10, 'h14, 'h16, 'h20, 'h24, 'h26};
      int serial;
      serial = 0;
      foreach (atops[i]) begin
        for (int size = 0; size < 4; size++) begin
          for (int part = 0; part < 3; part++) begin
            add_burst(make_burst(
                      1,
                      8'(8'hA0 + serial % 64),
                      base + 12288 + 64 * serial + 8 * (serial % 8),
                      0,
                      size,
                      1,
                      atops[i],
                      0,
                      part
                      ));
            serial++;
          end
        end
      end
    end

    // Atomics that break a rule: length, size, burst, alignment, lane width,
    // big-endian and the operations that are not performed
    add_burst(make_burst(1, 8'hE0, base + 20000, 1, 2, 1, 'h10));
    add_burst(make_burst(1, 8'hE1, base + 20064, 1, 3, 1, 'h20));
    add_burst(make_burst(1, 8'hE2, base + 20128, 0, 4, 1, 'h24));
    add_burst(make_burst(1, 8'hE3, base + 20192, 0, 5, 1, 'h16));
    add_burst(make_burst(1, 8'hE4, base + 20256, 0, 2, 0, 'h20));
    add_burst(make_burst(1, 8'hE5, base + 20320, 0, 2, 2, 'h10));
    add_burst(make_burst(1, 8'hE6, base + 20384 + 2, 0, 2, 1, 'h26));
    add_burst(make_burst(1, 8'hE7, base + 20448 + 4, 0, 3, 1, 'h14));
    add_burst(make_burst(1, 8'hE8, base + 20512, 0, 0, 1, 'h20, 0, 1));
    add_burst(make_burst(1, 8'hE9, base + 20576, 0, 1, 1, 'h10, 0, 2));
    add_burst(make_burst(1, 8'hEA, base + 20640, 0, 0, 1, 'h16, 0, 5));
    add_burst(make_burst(1, 8'hEB, base + 20704, 0, 2, 1, 'h18));
    add_burst(make_burst(1, 8'hEC, base + 20768, 0, 2, 1, 'h28));
    add_burst(make_burst(1, 8'hED, base + 20832, 0, 2, 1, 'h21));
    add_burst(make_burst(1, 8'hEE, base + 20896, 0, 2, 1, 'h25));
    add_burst(make_burst(1, 8'hEF, base + 20960, 0, 2, 1, 'h17));
    add_burst(make_burst(1, 8'hF0, base + 21024, 0, 2, 1, 'h31));
    add_burst(make_burst(1, 8'hF1, base + 21088, 0, 2, 1, 'h30));

    // An AtomicLoad between reads of its own ID keeps its place
    add_burst(make_burst(0, 8'hF2, base + 22000, 7, 5, 1));
    add_burst(make_burst(1, 8'hF2, base + 22528 + 40, 0, 3, 1, 'h20));
    add_burst(make_burst(1, 8'hF2, base + 22592, 0, 2, 1, 'h10));
    for (int i = 0; i < 6; i++) begin
      add_burst(make_burst(0, 8'd10, base + 8192 + 64 * i, 1, 5, 1));
    end
    for (int i = 0; i < 6; i++) begin
      add_burst(make_burst(1, 8'd11, base + 8192 + 64 * i, 0, 4, 1));
    end
    begin
      burst_c b;
      b = make_burst(0, 8'd12, base + 9000, 3, 5, 1);
      b.lock = 1;
      add_burst(b);
      b = make_burst(1, 8'd12, base + 9100, 3, 5, 1);
      b.lock = 1;
      add_burst(b);
    end
  endtask

  // Wait for the rising edge that completes a handshake. Drivers change their
  // outputs at the falling edge, where the ready signals are settled.
  typedef enum int {
    CH_AW,
    CH_W,
    CH_AR
  } channel_e;

  task automatic wait_handshake(channel_e channel, int my_phase);
    bit ready;
    forever begin
      #1;
      if (phase != my_phase) begin
        break;
      end
      ready = (channel == CH_AW) ? ing_axi_aw_ready : (channel == CH_W) ? ing_axi_w_ready :
          ing_axi_ar_ready;
      @(negedge clk);
      if (ready) begin
        break;
      end
    end
  endtask

  // Drive the read addresses in order
  task automatic drive_ar();
    int my_phase;
    my_phase = phase;
    foreach (ar_order[i]) begin
      burst_c b;
      b = ar_order[i];
      repeat ($urandom_range(max_delay)) @(negedge clk);
      if (phase != my_phase) return;
      axi_ing_ar_valid = 1'b1;
      axi_ing_ar.id    = b.id;
      axi_ing_ar.addr  = b.addr[ADDR_W-1:0];
      axi_ing_ar.len   = 8'(b.len);
      axi_ing_ar.size  = 3'(b.size);
      axi_ing_ar.burst = 2'(b.kind);
      axi_ing_ar.lock  = b.lock;
      axi_ing_ar.cache = 4'($urandom);
      axi_ing_ar.prot  = 3'($urandom);
      axi_ing_ar.qos   = 4'($urandom);
      axi_ing_ar.user  = 3'(b.user);
      wait_handshake(CH_AR, my_phase);
      if (phase != my_phase) return;
      axi_ing_ar_valid = 1'b0;
    end
  endtask

  // Drive the write addresses in order, some after their data
  task automatic drive_aw();
    int my_phase;
    my_phase = phase;
    foreach (aw_order[i]) begin
      burst_c b;
      b = aw_order[i];
      if (b.w_first) begin
        while (!b.w_started && (phase == my_phase)) @(negedge clk);
        repeat (20) @(negedge clk);
      end else begin
        repeat ($urandom_range(max_delay)) @(negedge clk);
      end
      // Give an atomic its mode once the atomics before it in its partition are checked
      if ((mode_churn_pct > 0) && (b.atop != 0)) begin
        while (atomic_undecided(b.user) && (phase == my_phase)) @(negedge clk);
        if (regs_ing_part_mode[b.user] != b.mode) mode_changes++;
        regs_ing_part_mode[b.user] = b.mode;
      end
      if (phase != my_phase) return;
      axi_ing_aw_valid = 1'b1;
      axi_ing_aw.id    = b.id;
      axi_ing_aw.addr  = b.addr[ADDR_W-1:0];
      axi_ing_aw.len   = 8'(b.len);
      axi_ing_aw.size  = 3'(b.size);
      axi_ing_aw.burst = 2'(b.kind);
      axi_ing_aw.lock  = b.lock;
      axi_ing_aw.cache = 4'($urandom);
      axi_ing_aw.prot  = 3'($urandom);
      axi_ing_aw.qos   = 4'($urandom);
      axi_ing_aw.user  = 3'(b.user);
      axi_ing_aw.atop  = 6'(b.atop);
      wait_handshake(CH_AW, my_phase);
      if (phase != my_phase) return;
      axi_ing_aw_valid = 1'b0;
    end
  endtask

  // Drive the write data in AW order, free to run ahead of AW
  task automatic drive_w();
    int my_phase;
    my_phase = phase;
    foreach (aw_order[i]) begin
      burst_c b;
      b = aw_order[i];
      for (int n = 0; n <= b.len; n++) begin
        repeat ((chance(30) != 0) ? $urandom_range(max_delay) : 0) @(negedge clk);
        if (phase != my_phase) return;
        axi_ing_w_valid = 1'b1;
        axi_ing_w.data = b.wdata[n];
        axi_ing_w.strb = b.wstrb[n];
        axi_ing_w.last = (n == b.len);
        b.w_started = 1;
        wait_handshake(CH_W, my_phase);
        if (phase != my_phase) return;
        axi_ing_w_valid = 1'b0;
      end
      b.w_done = 1;
    end
  endtask

  // Record accepted addresses and the entries they take
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      enabled_before <= top_ing_ready_en;
      if (top_ing_ready_en && !enabled_before) begin
        if ((axi_ing_aw_valid && !ing_axi_aw_ready) || (axi_ing_w_valid && !ing_axi_w_ready) ||
            (axi_ing_ar_valid && !ing_axi_ar_ready)) begin
          fail("a transfer on offer is refused in the first enabled cycle");
        end
        $display("tb_ports: first enabled cycle takes AW %0d W %0d AR %0d", axi_ing_aw_valid,
                 axi_ing_w_valid, axi_ing_ar_valid);
      end
      if (!top_ing_ready_en && (ing_axi_aw_ready || ing_axi_w_ready || ing_axi_ar_ready)) begin
        fail("a ready is high before the slices are ready");
      end
      if (axi_ing_w_valid && ing_axi_w_ready) begin
        if (w_beats == 0) w_first_cycle = cycle;
        w_last_cycle = cycle;
        w_beats++;
      end
      if (axi_ing_ar_valid && ing_axi_ar_ready) begin
        burst_c b;
        b = ar_order[ar_serial];
        ar_serial++;
        ar_fire_cycle = cycle;
        if (!b.refused) begin
          foreach (b.visit_la[v]) begin
            read_flits.push_back(b);
            read_flit_visit.push_back(v);
          end
        end
        r_expect[b.id].push_back(b);
      end
      if (axi_ing_aw_valid && ing_axi_aw_ready) begin
        burst_c b;
        b = aw_order[aw_serial];
        aw_serial++;
        if (!b.refused) begin
          foreach (b.visit_la[v]) begin
            write_flits.push_back(b);
            write_flit_visit.push_back(v);
          end
        end
        alloc_order.push_back(b);
        b_expect[b.id].push_back(b);
        if (b.rd_beats > 0) begin
          r_expect[b.id].push_back(b);
        end
      end
      if (ing_trk_wr_valid && trk_ing_wr_ready) begin
        if (alloc_order.size() == 0) begin
          fail("write entry taken with no AW accepted");
        end else begin
          burst_c b;
          b = alloc_order.pop_front();
          b.entry = int'(trk_ing_wr_entry);
          entry_owner[trk_ing_wr_entry] = b;
          if (ing_trk_wr.id != b.id) begin
            fail($sformatf("write entry for ID %0h carries ID %0h", b.id, ing_trk_wr.id));
          end
        end
      end
    end
  end

  // Change the mode of a partition that no atomic waits on, none on offer on
  // AW and none accepted and not yet checked, between the clock edges
  always @(posedge clk) begin
    if (rst_n && (mode_churn_pct > 0)) begin
      int part;
      #2;
      part = $urandom_range(NUM_PARTS - 1);
      if ((chance(mode_churn_pct) != 0) && !atomic_undecided(part) &&
          !(axi_ing_aw_valid && (axi_ing_aw.atop != '0) && (int'(axi_ing_aw.user) == part))) begin
        regs_ing_part_mode[part] = random_mode();
        mode_changes++;
      end
    end
  end

  // Slice model: take flits and check them against the expected visits
  always @(posedge clk) begin
    if (rst_n) begin
      xbar_ing_req_ready <= (chance(req_stall_pct) == 0);
      if (ing_xbar_req_valid && xbar_ing_req_ready) begin
        req_flit_t f;
        f = ing_xbar_req_flit;
        if (ing_xbar_req_slice != slice_of(f.hdr.la)) begin
          fail("flit sent to the wrong slice");
        end
        if (f.hdr.kind == OP_READ) begin
          check_read_flit(f);
        end else if (f.hdr.kind == OP_WRITE) begin
          check_write_flit(f);
        end else if (f.hdr.kind == OP_ATOMIC) begin
          check_atomic_flit(f);
        end else begin
          fail($sformatf("unexpected op kind %0d", f.hdr.kind));
        end
      end
    end
  end

  function automatic longint op_delay();
    if (fixed_latency > 0) begin
      return longint'(fixed_latency);
    end
    if (chance(long_delay_pct) != 0) begin
      return longint'($urandom_range(60, 150));
    end
    return longint'($urandom_range(3, 30));
  endfunction

  task automatic check_read_flit(req_flit_t f);
    burst_c b;
    int v;
    slice_op_t op;
    if (second_due) begin
      fail("read flit between the halves of a write");
    end
    if (read_flits.size() == 0) begin
      fail($sformatf("unexpected read flit for line %0h", f.hdr.la));
      return;
    end
    b = read_flits.pop_front();
    v = read_flit_visit.pop_front();
    if (read_flit_cycle < 0) begin
      read_flit_cycle = cycle;
    end
    if ((longint'(f.hdr.la) != b.visit_la[v]) || (int'(f.hdr.part) != b.user) || f.half ||
        !f.last) begin
      fail($sformatf(
           "burst %0d visit %0d: read flit la %0h part %0d, expected la %0h part %0d",
           b.serial,
           v,
           f.hdr.la,
           f.hdr.part,
           b.visit_la[v],
           b.user
           ));
    end
    if (slot_busy[f.hdr.rd_tag]) begin
      fail($sformatf("read slot %0d used twice", f.hdr.rd_tag));
    end
    slot_busy[f.hdr.rd_tag] = 1;
    b.visit_err[v] = (chance(rsp_err_pct) != 0);
    op.is_read = 1;
    op.amo_load = 0;
    op.slot = int'(f.hdr.rd_tag);
    op.entry = 0;
    op.la = longint'(f.hdr.la);
    op.err = b.visit_err[v];
    op.half_next = 0;
    op.due = cycle + op_delay();
    op.owner = b;
    slice_ops.push_back(op);
  endtask

  task automatic check_write_flit(req_flit_t f);
    burst_c b;
    int v;
    logic [STRB_W-1:0] exp_strb;
    logic [DATA_W-1:0] exp_data;
    if (!second_due) begin
      if (f.half) begin
        fail("write flit starts with half 1");
      end
      if (write_flits.size() == 0) begin
        fail($sformatf("unexpected write flit for line %0h", f.hdr.la));
        return;
      end
      b = write_flits.pop_front();
      v = write_flit_visit.pop_front();
      second_due = 1;
      second_owner = b;
      second_visit = v;
      second_hdr = f.hdr;
    end else begin
      b = second_owner;
      v = second_visit;
      second_due = 0;
      if (!f.half || !f.last || (f.hdr != second_hdr)) begin
        fail("second write flit does not match its first");
      end
    end
    exp_strb = b.visit_strb[v][int'(f.half)*STRB_W+:STRB_W];
    exp_data = b.visit_data[v][int'(f.half)*DATA_W+:DATA_W];
    if ((longint'(f.hdr.la) != b.visit_la[v]) || (int'(f.hdr.part) != b.user) ||
        (int'(f.hdr.wr_tag) != b.entry) || (f.hdr.full != (b.visit_strb[v] == '1))) begin
      fail($sformatf(
           "burst %0d visit %0d: write header la %0h tag %0d full %0d",
           b.serial,
           v,
           f.hdr.la,
           f.hdr.wr_tag,
           f.hdr.full
           ));
    end
    if (f.strb != exp_strb) begin
      fail($sformatf(
           "%s visit %0d half %0d: strobes %h, expected %h",
           b.describe(),
           v,
           f.half,
           f.strb,
           exp_strb
           ));
    end
    for (int k = 0; k < STRB_W; k++) begin
      if (exp_strb[k] && (f.data[k*8+:8] !== exp_data[k*8+:8])) begin
        fail($sformatf(
             "burst %0d visit %0d half %0d byte %0d: %h, expected %h",
             b.serial,
             v,
             f.half,
             k,
             f.data[k*8+:8],
             exp_data[k*8+:8]
             ));
      end
    end
    if (f.half) begin
      slice_op_t op;
      op.is_read = 0;
      op.amo_load = 0;
      op.slot = 0;
      op.entry = int'(f.hdr.wr_tag);
      op.la = longint'(f.hdr.la);
      op.err = (chance(rsp_err_pct) != 0);
      op.half_next = 0;
      op.due = cycle + op_delay();
      op.owner = b;
      slice_ops.push_back(op);
    end
  endtask

  // Check an ATOMIC flit against its AW and W beat, and queue its answer
  task automatic check_atomic_flit(req_flit_t f);
    burst_c b;
    int v;
    int half;
    amo_arg_t arg;
    slice_op_t op;
    logic [STRB_W-1:0] exp_strb;
    logic [DATA_W-1:0] exp_data;
    if (second_due) begin
      fail("atomic flit between the halves of a write");
    end
    if (write_flits.size() == 0) begin
      fail($sformatf("unexpected atomic flit for line %0h", f.hdr.la));
      return;
    end
    b = write_flits.pop_front();
    v = write_flit_visit.pop_front();
    arg = amo_arg_t'(f.hdr.arg);
    half = int'(b.addr % 64) / 32;
    if (!b.amo) begin
      fail($sformatf("%s sent to a slice as an atomic", b.describe()));
      return;
    end
    if ((longint'(f.hdr.la) != b.visit_la[v]) || (int'(f.hdr.part) != b.user) ||
        (int'(f.hdr.wr_tag) != b.entry) || f.hdr.full || (int'(f.half) != half) || !f.last ||
        (arg.op != b.amo_op) || (int'(arg.size) != b.size) || (arg.load != b.amo_load) ||
        (int'(arg.offset) != int'(b.addr % 64)) || (arg.mode != b.mode)) begin
      fail($sformatf(
           "%s: atomic flit la %0h part %0d tag %0d half %0d last %0d argument %h, mode at AW %p",
           b.describe(),
           f.hdr.la,
           f.hdr.part,
           f.hdr.wr_tag,
           f.half,
           f.last,
           f.hdr.arg,
           b.mode
           ));
    end
    exp_strb = b.visit_strb[v][half*STRB_W+:STRB_W];
    exp_data = b.visit_data[v][half*DATA_W+:DATA_W];
    if (f.strb != exp_strb) begin
      fail($sformatf("%s: atomic strobes %h, expected %h", b.describe(), f.strb, exp_strb));
    end
    for (int k = 0; k < STRB_W; k++) begin
      if (exp_strb[k] && (f.data[k*8+:8] !== exp_data[k*8+:8])) begin
        fail($sformatf(
             "%s: operand byte %0d %h, expected %h",
             b.describe(),
             k,
             f.data[k*8+:8],
             exp_data[k*8+:8]
             ));
      end
    end
    amo_flits++;
    op.is_read = 0;
    op.amo_load = b.amo_load;
    op.amo_half = half;
    op.slot = 0;
    if (b.amo_load) begin
      if (slot_busy[f.hdr.rd_tag]) begin
        fail($sformatf("read slot %0d used twice", f.hdr.rd_tag));
      end
      slot_busy[f.hdr.rd_tag] = 1;
      op.slot = int'(f.hdr.rd_tag);
    end
    op.entry = int'(f.hdr.wr_tag);
    op.la = longint'(f.hdr.la);
    op.err = (chance(rsp_err_pct) != 0);
    b.visit_err[v] = op.err;
    op.half_next = 0;
    op.due = cycle + op_delay();
    op.owner = b;
    slice_ops.push_back(op);
  endtask

  // Slice model: answer one op beat a cycle, in any order
  always @(posedge clk) begin
    if (!rst_n) begin
      xbar_trk_rsp_valid <= 1'b0;
    end else begin
      int ready_ops[$];
      ready_ops = {};
      xbar_trk_rsp_valid <= 1'b0;
      foreach (slice_ops[i]) begin
        if (slice_ops[i].due <= cycle) begin
          ready_ops.push_back(i);
        end
      end
      if (ready_ops.size() > 0) begin
        int   i;
        rsp_t r;
        // Answer in order when a stream test measures the units' own rate
        if (test_name.substr(0, 5) == "stream") begin
          i = ready_ops[0];
        end else begin
          i = ready_ops[$urandom_range(ready_ops.size()-1)];
        end
        r = '0;
        r.dst = SRC_ING0;
        r.resp = slice_ops[i].err ? RESP_SLVERR : RESP_OKAY;
        if (slice_ops[i].is_read) begin
          r.is_data = 1'b1;
          r.half = slice_ops[i].half_next[0];
          r.last = (slice_ops[i].half_next == 1);
          r.rd_tag = RD_TAG_W'(slice_ops[i].slot);
          r.data = line_half(slice_ops[i].la, slice_ops[i].half_next);
          if (first_rsp_cycle < 0) begin
            first_rsp_cycle = cycle + 1;
          end
          if (slice_ops[i].half_next == 0) begin
            slice_ops[i].half_next = 1;
            slice_ops[i].due = cycle + ((fixed_latency > 0) ? 1 : $urandom_range(1, 4));
          end else begin
            slot_busy[slice_ops[i].slot] = 0;
            slice_ops.delete(i);
          end
        end else begin
          // An AtomicLoad answers with one beat, the old half of its operand
          r.is_data = slice_ops[i].amo_load;
          r.wr_tag = WR_TAG_W'(slice_ops[i].entry);
          r.last = 1'b1;
          if (slice_ops[i].amo_load) begin
            r.half = 1'(slice_ops[i].amo_half);
            r.rd_tag = RD_TAG_W'(slice_ops[i].slot);
            r.data = line_half(slice_ops[i].la, slice_ops[i].amo_half);
            slot_busy[slice_ops[i].slot] = 0;
          end
          slice_ops[i].owner.acks++;
          if (slice_ops[i].err) begin
            slice_ops[i].owner.ack_err = 1;
          end
          slice_ops.delete(i);
        end
        xbar_trk_rsp_valid <= 1'b1;
        xbar_trk_rsp <= r;
      end
    end
  end

  // Check R beats against the AXI rules and per-ID order
  always @(posedge clk) begin
    if (rst_n) begin
      axi_trk_r_ready <= (chance(resp_stall_pct) == 0);
      if (trk_axi_r_valid && (first_rvalid_cycle < 0)) begin
        first_rvalid_cycle = cycle;
      end
      if (trk_axi_r_valid && axi_trk_r_ready) begin
        if (r_beats == 0) r_first_cycle = cycle;
        r_last_cycle = cycle;
        r_beats++;
        check_r(trk_axi_r);
      end
    end
  end

  task automatic check_r(axi_r_t r);
    burst_c b;
    int n;
    int v;
    axi_resp_e expected_resp;
    logic [DATA_W-1:0] expected_data;
    if (r_expect[r.id].size() == 0) begin
      fail($sformatf("R beat for ID %0h with no burst outstanding", r.id));
      return;
    end
    if (mid_visit && (r.id != mid_visit_id)) begin
      fail($sformatf("R beat of ID %0h inside a visit of ID %0h", r.id, mid_visit_id));
    end
    b = r_expect[r.id][0];
    n = b.r_next;
    last_progress = cycle;
    if (b.refused) begin
      expected_resp = RESP_SLVERR;
      mid_visit = 0;
    end else begin
      v = b.beat_visit[n];
      expected_resp = b.visit_err[v] ? RESP_SLVERR : RESP_OKAY;
      mid_visit = (n + 1 < b.rd_beats) && (b.beat_visit[n+1] == v);
      mid_visit_id = r.id;
      if (expected_resp == RESP_OKAY) begin
        expected_data = line_half(b.beat_addr[n] >> 6, int'(b.beat_addr[n] % 64) / 32);
        for (int k = b.beat_low[n]; k <= b.beat_high[n]; k++) begin
          if (r.data[k*8+:8] !== expected_data[k*8+:8]) begin
            fail($sformatf(
                 "%s beat %0d lane %0d: %h, expected %h",
                 b.describe(),
                 n,
                 k,
                 r.data[k*8+:8],
                 expected_data[k*8+:8]
                 ));
          end
        end
      end
    end
    if (r.resp != expected_resp) begin
      fail($sformatf(
           "burst %0d beat %0d: RRESP %0d, expected %0d", b.serial, n, r.resp, expected_resp));
    end
    if (r.last != (n == b.rd_beats - 1)) begin
      fail($sformatf("%s beat %0d of %0d: RLAST %0d", b.describe(), n, b.rd_beats, r.last));
    end
    b.r_next++;
    if (b.r_next == b.rd_beats) begin
      void'(r_expect[r.id].pop_front());
      done_count++;
    end
  endtask

  // Check B against the acknowledgements and per-ID order
  always @(posedge clk) begin
    if (rst_n) begin
      axi_trk_b_ready <= (chance(resp_stall_pct) == 0);
      if (trk_axi_b_valid && axi_trk_b_ready) begin
        burst_c b;
        axi_resp_e expected_resp;
        last_progress = cycle;
        if (b_expect[trk_axi_b.id].size() == 0) begin
          fail($sformatf("B for ID %0h with no burst outstanding", trk_axi_b.id));
        end else begin
          b = b_expect[trk_axi_b.id].pop_front();
          expected_resp = (b.refused || b.ack_err) ? RESP_SLVERR : RESP_OKAY;
          if (trk_axi_b.resp != expected_resp) begin
            fail($sformatf(
                 "burst %0d: BRESP %0d, expected %0d", b.serial, trk_axi_b.resp, expected_resp));
          end
          if (!b.w_done) begin
            fail($sformatf("burst %0d: B before its last W", b.serial));
          end
          if (!b.refused && (b.acks != b.visit_la.size())) begin
            fail($sformatf(
                 "burst %0d: B after %0d of %0d visit acks", b.serial, b.acks, b.visit_la.size()));
          end
          done_count++;
        end
      end
    end
  end

  // Forget every outstanding transaction, as a reset does
  function automatic void clear_scoreboard();
    bursts.delete();
    ar_order.delete();
    aw_order.delete();
    read_flits.delete();
    read_flit_visit.delete();
    write_flits.delete();
    write_flit_visit.delete();
    alloc_order.delete();
    for (int i = 0; i < NUM_IDS; i++) begin
      r_expect[i].delete();
      b_expect[i].delete();
    end
    slice_ops.delete();
    foreach (slot_busy[i]) begin
      slot_busy[i] = 0;
    end
    second_due = 0;
    mid_visit = 0;
    ar_serial = 0;
    aw_serial = 0;
    done_count = 0;
    expected_done = 0;
  endfunction

  // Build the burst list of one phase
  task automatic build_phase();
    if (test_name == "latency") begin
      add_burst(make_burst(0, 8'd1, 40'h00_1000_0040, 1, 5, 1));
    end else if (test_name == "directed") begin
      directed_list();
    end else if (test_name == "stream_write") begin
      for (int i = 0; i < 64; i++) begin
        add_burst(make_burst(1, 8'(i % 4), 40'h20_0000_0000 + 256 * i, 7, 5, 1));
      end
    end else if (test_name == "stream_read") begin
      for (int i = 0; i < 64; i++) begin
        add_burst(make_burst(0, 8'(i % 4), 40'h20_0000_0000 + 256 * i, 7, 5, 1));
      end
    end else if (test_name == "stream_write_short") begin
      for (int i = 0; i < 256; i++) begin
        add_burst(make_burst(1, 8'(i % 4), 40'h20_0000_0000 + 32 * i, 0, 5, 1));
      end
    end else if (test_name == "stream_read_short") begin
      for (int i = 0; i < 256; i++) begin
        add_burst(make_burst(0, 8'(i % 4), 40'h20_0000_0000 + 32 * i, 0, 5, 1));
      end
    end else begin
      for (int i = 0; i < num_bursts; i++) begin
        add_burst(random_burst(i));
      end
    end
    $display("tb_ports: phase %0d of test %s, %0d bursts, %0d responses expected", phase,
             test_name, bursts.size(), expected_done);
  endtask

  // Leave reset with the ports closed while traffic is already offered
  task automatic start_phase();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      drive_ar();
      drive_aw();
      drive_w();
    join_none
    repeat (30) @(posedge clk);
    top_ing_ready_en <= 1'b1;
    $display("tb_ports: ports enabled at cycle %0d", cycle);
  endtask

  // Wait for every response, or for a cycle limit, with a stall watchdog
  task automatic wait_phase(longint stop_cycle);
    int next_report;
    next_report   = 100;
    last_progress = cycle;
    while ((done_count < expected_done) && (cycle < stop_cycle)) begin
      @(posedge clk);
      if (cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf(
             "watchdog: no response for %0d cycles, %0d of %0d done",
             STALL_LIMIT,
             done_count,
             expected_done
             ));
        break;
      end
      if (done_count >= next_report) begin
        $display("tb_ports: %0d of %0d responses at cycle %0d", done_count, expected_done, cycle);
        next_report = next_report + 100;
      end
    end
  endtask

  // Pull reset in mid-traffic and check every output stays quiet
  task automatic reset_now();
    $display("tb_ports: reset at cycle %0d with %0d of %0d responses done", cycle, done_count,
             expected_done);
    @(negedge clk);
    phase++;
    rst_n = 1'b0;
    top_ing_ready_en = 1'b0;
    axi_ing_aw_valid = 1'b0;
    axi_ing_w_valid = 1'b0;
    axi_ing_ar_valid = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (ing_axi_aw_ready || ing_axi_w_ready || ing_axi_ar_ready || trk_axi_r_valid ||
          trk_axi_b_valid || ing_xbar_req_valid) begin
        fail("an output is active during reset");
      end
    end
    clear_scoreboard();
  endtask

  // Run the test
  initial begin
    errors = 0;
    cycle = 0;
    last_progress = 0;
    phase = 0;
    enabled_before = 1'b0;
    ar_fire_cycle = -1;
    read_flit_cycle = -1;
    first_rsp_cycle = -1;
    first_rvalid_cycle = -1;
    clear_scoreboard();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("bursts=%d", num_bursts)) num_bursts = 400;
    if (!$value$plusargs("req_stall=%d", req_stall_pct)) req_stall_pct = 20;
    if (!$value$plusargs("resp_stall=%d", resp_stall_pct)) resp_stall_pct = 20;
    if (!$value$plusargs("rsp_err=%d", rsp_err_pct)) rsp_err_pct = 3;
    if (!$value$plusargs("max_delay=%d", max_delay)) max_delay = 4;
    if (!$value$plusargs("long_delay=%d", long_delay_pct)) long_delay_pct = 10;
    if (!$value$plusargs("latency=%d", fixed_latency)) fixed_latency = 0;
    if (!$value$plusargs("atomics=%d", atomic_pct)) atomic_pct = 6;
    if (!$value$plusargs("mode_churn=%d", mode_churn_pct)) mode_churn_pct = 0;
    mode_changes = 0;
    amo_id_next = 0;
    amo_flits   = 0;

    // Give each partition a lane width; the directed list relies on p mod 3
    for (int p = 0; p < NUM_PARTS; p++) begin
      regs_ing_part_mode[p].lane_w =
          lane_w_e'((test_name == "directed") ? p % 3 : $urandom_range(2));
      regs_ing_part_mode[p].add_mode = add_mode_e'($urandom_range(2));
    end
    w_beats = 0;
    r_beats = 0;
    if (test_name.substr(0, 5) == "stream") begin
      req_stall_pct = 0;
      resp_stall_pct = 0;
      rsp_err_pct = 0;
      max_delay = 0;
      long_delay_pct = 0;
    end
    if (test_name == "latency") begin
      req_stall_pct = 0;
      resp_stall_pct = 0;
      rsp_err_pct = 0;
      max_delay = 0;
      if (fixed_latency == 0) fixed_latency = 3;
    end

    rst_n = 1'b0;
    top_ing_ready_en = 1'b0;
    axi_ing_aw_valid = 1'b0;
    axi_ing_w_valid = 1'b0;
    axi_ing_ar_valid = 1'b0;
    axi_ing_aw = '0;
    axi_ing_w = '0;
    axi_ing_ar = '0;
    xbar_ing_req_ready = 1'b0;
    axi_trk_r_ready = 1'b0;
    axi_trk_b_ready = 1'b0;
    xbar_trk_rsp = '0;

    // A reset test abandons its first phase in mid-traffic
    if (test_name == "reset") begin
      build_phase();
      start_phase();
      wait_phase(cycle + 300 + longint'($urandom_range(300)));
      reset_now();
    end
    build_phase();
    start_phase();
    wait_phase(64'h7fff_ffff_ffff);
    repeat (50) @(posedge clk);

    // Nothing may be left over
    if (read_flits.size() != 0) fail($sformatf("%0d read visits never sent", read_flits.size()));
    if (write_flits.size() != 0) fail($sformatf("%0d write visits never sent", write_flits.size()));
    if (slice_ops.size() != 0) fail($sformatf("%0d slice ops never answered", slice_ops.size()));
    if (trk_axi_r_valid || trk_axi_b_valid) fail("response left after the last expected one");
    if (done_count != expected_done) fail("not every response came back");

    if (test_name == "latency") begin
      $display(
          "tb_ports: AR handshake to read flit %0d cycles, slice response to RVALID %0d cycles",
          read_flit_cycle - ar_fire_cycle, first_rvalid_cycle - first_rsp_cycle);
      if (read_flit_cycle - ar_fire_cycle > 2) fail("ingress takes more than its two cycles");
      if (first_rvalid_cycle - first_rsp_cycle > 1) fail("tracker takes more than its one cycle");
    end

    // Full-width bursts on an idle port move one beat a cycle. A one-beat
    // write needs two flits and a one-beat read brings two response beats,
    // so those go at half a beat a cycle.
    if ((test_name == "stream_write") || (test_name == "stream_write_short")) begin
      stream_rate = (test_name == "stream_write") ? 100 : 50;
      $display("tb_ports: %0d W beats in %0d cycles", w_beats, w_last_cycle - w_first_cycle + 1);
      if (w_beats * 100 * 100 < 95 * stream_rate * (w_last_cycle - w_first_cycle + 1)) begin
        fail($sformatf("W rate below 0.95 of %0d%% of a beat a cycle", stream_rate));
      end
    end
    if ((test_name == "stream_read") || (test_name == "stream_read_short")) begin
      stream_rate = (test_name == "stream_read") ? 100 : 50;
      $display("tb_ports: %0d R beats in %0d cycles", r_beats, r_last_cycle - r_first_cycle + 1);
      if (r_beats * 100 * 100 < 95 * stream_rate * (r_last_cycle - r_first_cycle + 1)) begin
        fail($sformatf("R rate below 0.95 of %0d%% of a beat a cycle", stream_rate));
      end
    end

    $display("tb_ports: %0d responses checked, %0d atomics sent to slices, %0d errors, %0d cycles",
             done_count, amo_flits, errors, cycle);
    if (mode_churn_pct > 0) begin
      $display("tb_ports: %0d partition mode changes", mode_changes);
      if (mode_changes == 0) fail("no partition mode changed");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
