// Sketch engine unit testbench

module tb_sketch;
  import frb_pkg::*;

  localparam int STALL_LIMIT = 20000;
  localparam int ST_IDLE = 0;
  localparam int ST_CLEARING = 1;
  localparam int ST_READY = 2;
  localparam int ST_ACTIVE = 3;
  localparam int ST_RETIRING = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                                      top_skt_en;
  logic                                      dig_tvalid;
  logic                                      dig_tready;
  logic       [     DIG_W-1:0]               dig_tdata;
  logic       [NUM_SLICES-1:0]               req_valid;
  logic       [NUM_SLICES-1:0]               req_ready;
  req_flit_t  [NUM_SLICES-1:0]               req_flit;
  logic       [NUM_SLICES-1:0]               rsp_valid;
  rsp_t       [NUM_SLICES-1:0]               rsp;
  logic       [           1:0]               mnt_valid;
  logic       [           1:0]               mnt_ready;
  maint_cmd_t [           1:0]               mnt_cmd;
  logic       [           1:0]               mnt_done;
  logic                                      acc_valid;
  reg_acc_t                                  acc;
  logic                                      acc_ready;
  logic       [APB_DATA_W-1:0]               acc_rdata;
  logic                                      acc_err;
  logic       [ NUM_PARTS-1:0][NUM_WAYS-1:0] way_mask;
  part_mode_t [ NUM_PARTS-1:0]               part_mode;
  logic                                      digest_drop;
  logic                                      slot_idle;
  logic                                      slot_ready;

  frb_sketch u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .top_skt_en          (top_skt_en),
      .dig_tvalid          (dig_tvalid),
      .dig_tready          (dig_tready),
      .dig_tdata           (dig_tdata),
      .skt_slc_req_valid   (req_valid),
      .slc_skt_req_ready   (req_ready),
      .skt_slc_req_flit    (req_flit),
      .slc_skt_rsp_valid   (rsp_valid),
      .slc_skt_rsp         (rsp),
      .skt_mnt_cmd_valid   (mnt_valid),
      .mnt_skt_cmd_ready   (mnt_ready),
      .skt_mnt_cmd         (mnt_cmd),
      .mnt_skt_cmd_done    (mnt_done),
      .regs_skt_acc_valid  (acc_valid),
      .regs_skt_acc        (acc),
      .skt_regs_acc_ready  (acc_ready),
      .skt_regs_acc_rdata  (acc_rdata),
      .skt_regs_acc_err    (acc_err),
      .regs_skt_way_mask   (way_mask),
      .regs_skt_part_mode  (part_mode),
      .skt_regs_digest_drop(digest_drop),
      .skt_regs_slot_idle  (slot_idle),
      .skt_regs_slot_ready (slot_ready)
  );

  // Reference model of the slots, written from the specification
  class sketch_ref;
    logic       [31:0] words        [2] [64];
    int                state        [2];
    part_mode_t        mode         [2];
    int                next_slot;
    int                markers_acked[2];
    logic              enable;
    logic       [15:0] epoch;

    function new();
      for (int slot = 0; slot < 2; slot++) begin
        for (int word = 0; word < 64; word++) words[slot][word] = $urandom();
      end
      reset();
    endfunction

    // Reset keeps the seeds and the H3 matrices
    function void reset();
      for (int slot = 0; slot < 2; slot++) begin
        words[slot][0] = 0;
        words[slot][1] = 0;
        words[slot][2] = 32'h6;
        state[slot] = ST_IDLE;
        mode[slot] = '0;
        markers_acked[slot] = 0;
      end
      next_slot = 0;
      enable = 1'b0;
      epoch = 0;
    endfunction

    function int k(int slot);
      return int'(words[slot][2][3:0]);
    endfunction

    function bit count_sketch(int slot);
      return words[slot][2][4];
    endfunction

    function int part(int slot);
      return int'(words[slot][2][10:8]);
    endfunction

    function longint unsigned base(int slot);
      return {words[slot][1][7:0], words[slot][0][31:8], 8'h00};
    endfunction

    function int lane_bytes(int slot);
      return 1 << int'(mode[slot].lane_w);
    endfunction

    function int active();
      for (int slot = 0; slot < 2; slot++) begin
        if (state[slot] == ST_ACTIVE) return slot;
      end
      return -1;
    endfunction

    function logic [11:0] row_hash(int slot, int row, logic [31:0] flow);
      logic [383:0] matrix;
      logic [ 11:0] h;
      for (int w = 0; w < 12; w++) matrix[32*w+:32] = words[slot][16+12*row+w];
      h = 0;
      for (int i = 0; i < 32; i++) begin
        if (flow[i]) h ^= matrix[12*i+:12];
      end
      return h;
    endfunction

    function bit row_negative(int slot, int row, logic [31:0] flow);
      return ^(flow & words[slot][4+row]);
    endfunction
  endclass

  function automatic logic [1:0] slice_fn(longint unsigned la);
    logic [1:0] s;
    s = 0;
    for (int g = 0; g < 17; g++) s ^= 2'((la >> (2 * g)) & 3);
    return s;
  endfunction

  typedef struct {
    op_kind_e        kind;
    longint unsigned la;
    int              offset;
    int              incr;
    int              part;
    part_mode_t      mode;
    int              bank;
    longint unsigned digest;
  } exp_op_t;

  typedef struct {
    int     slot;
    longint due;
  } mnt_job_t;

  typedef struct {
    logic [RD_TAG_W-1:0] rd_tag;
    logic [WR_TAG_W-1:0] wr_tag;
    longint              due;
  } ack_t;

  sketch_ref        model;
  exp_op_t          expected              [NUM_SLICES] [$];
  ack_t             acks                  [NUM_SLICES] [$];
  mnt_job_t         mnt_jobs              [         $];
  logic      [63:0] dig_queue             [         $];
  semaphore         reg_lock;

  string            test_name;
  int               errors;
  longint           cycle;
  longint           last_progress;
  int               req_stall_pct;
  int               ack_delay_max;
  int               mnt_delay;
  int               gap_pct;
  int               late_pct;
  int               digests_per_epoch;
  int               expected_drops;
  int               seen_drops;
  int               expected_ready_events;
  int               expected_idle_events;
  int               seen_ready_events;
  int               seen_idle_events;
  int               ops_checked;
  int               accepted;
  int               clears;
  int               retires;
  bit               quiet;
  bit               dig_busy;
  int               swap_wait_cycles;
  bit               waiting;
  logic      [63:0] waiting_data;

  task automatic fail(string msg);
    errors++;
    $error("tb_sketch: cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "tb_sketch: stopping after %0d errors", errors);
  endtask

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // Count cycles and watch for progress
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!quiet && (cycle - last_progress > STALL_LIMIT)) begin
      $fatal(1, "tb_sketch: watchdog, no progress for %0d cycles", STALL_LIMIT);
    end
  end

  // Register window, as the register block drives it: setup, then access until ready
  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                            output int waits);
    reg_lock.get();
    @(negedge clk);
    acc.write = write;
    acc.addr  = addr;
    acc.wdata = wdata;
    acc.strb  = write ? strb : 4'h0;
    acc_valid = 1'b0;
    @(negedge clk);
    acc_valid = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (acc_ready) break;
      waits++;
    end
    rdata = acc_rdata;
    err   = acc_err;
    @(negedge clk);
    acc_valid = 1'b0;
    reg_lock.put();
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input bit expect_err,
                           input string what);
    logic [31:0] rdata;
    bit err;
    int waits;
    reg_access(1'b1, addr, data, 4'hF, rdata, err, waits);
    if (err != expect_err)
      fail($sformatf("%s: write error %0d, expected %0d", what, err, expect_err));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] rdata, output bit err);
    int waits;
    reg_access(1'b0, addr, '0, '0, rdata, err, waits);
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] value, input bit expect_err,
                            input string what);
    logic [31:0] rdata;
    bit err;
    reg_read(addr, rdata, err);
    if (err != expect_err || rdata != value) begin
      fail($sformatf("%s: read %h err %0d, expected %h err %0d", what, rdata, err, value, expect_err
           ));
    end
  endtask

  // Write a slot's whole configuration, 64 words from word 0; reserved words are refused
  task automatic program_slot(int slot, longint unsigned base, int k, bit count_sketch, int part);
    logic [31:0] value;
    reg_write(REG_SLOT_INDEX, 32'(slot) << 8, 1'b0, "SLOT_INDEX");
    for (int word = 0; word < 64; word++) begin
      bit reserved;
      reserved = (word == 3) || (word >= 8 && word < 16);
      case (word)
        0: value = {base[31:8], 8'h5A};
        1: value = {24'hABCDEF, base[39:32]};
        2: value = {12'hFFF, 4'hF, 5'h0, 3'(part), 3'h0, count_sketch, 4'(k)};
        default: value = $urandom();
      endcase
      reg_write(REG_SLOT_DATA, value, reserved, $sformatf("SLOT_DATA word %0d", word));
      if (!reserved) begin
        if (word == 0) model.words[slot][0] = {base[31:8], 8'h00};
        else if (word == 1) model.words[slot][1] = {24'h0, base[39:32]};
        else if (word == 2) model.words[slot][2] = {27'h0, count_sketch, 4'(k)} | (32'(part) << 8);
        else model.words[slot][word] = value;
      end
    end
  endtask

  // Read a few words back; RAM words take wait states
  task automatic check_slot_words(int slot);
    logic [31:0] rdata;
    bit err;
    int waits;
    logic [31:0] geometry;
    reg_write(REG_SLOT_INDEX, (32'(slot) << 8) | 32'd0, 1'b0, "SLOT_INDEX");
    reg_expect(REG_SLOT_DATA, model.words[slot][0], 1'b0, "BASE_LO");
    reg_expect(REG_SLOT_DATA, model.words[slot][1], 1'b0, "BASE_HI");
    geometry = model.words[slot][2] | {12'h0, 2'(model.mode[slot].add_mode),
                                       2'(model.mode[slot].lane_w), 16'h0};
    reg_expect(REG_SLOT_DATA, geometry, 1'b0, "GEOMETRY");
    reg_expect(REG_SLOT_DATA, 32'h0, 1'b1, "reserved word 3");
    for (int word = 4; word < 8; word++) begin
      reg_access(1'b0, REG_SLOT_DATA, '0, '0, rdata, err, waits);
      if (err || rdata != model.words[slot][word] || waits == 0) begin
        fail($sformatf(
             "SIGN_SEED word %0d: %h err %0d waits %0d, expected %h",
             word,
             rdata,
             err,
             waits,
             model.words[slot][word]
             ));
      end
    end
    reg_write(REG_SLOT_INDEX, (32'(slot) << 8) | 32'd60, 1'b0, "SLOT_INDEX");
    for (int word = 60; word < 66; word++) begin
      int w;
      w = word % 64;
      reg_read(REG_SLOT_DATA, rdata, err);
      if (w == 3) begin
        if (!err || rdata != 0) fail("word 3 after wrap");
      end else if (rdata != ((w < 3) ? ((w == 2) ? geometry : model.words[slot][w])
                                     : model.words[slot][w])) begin
        fail($sformatf("word %0d read %h", w, rdata));
      end
    end
  endtask

  // Arm a slot and mirror it in the model
  task automatic arm(int slot);
    model.mode[slot]  = part_mode[model.part(slot)];
    model.state[slot] = ST_CLEARING;
    clears++;
    reg_write(REG_SLOT_CMD, 32'h1 | (32'(slot) << 4), 1'b0, $sformatf("ARM slot %0d", slot));
  endtask

  // Set ENABLE; clearing it drops a digest that waits for its swap
  task automatic set_enable(bit value);
    reg_write(REG_SKETCH_CTRL, 32'(value), 1'b0, "SKETCH_CTRL");
    model.enable = value;
    if (!value && waiting) begin
      waiting = 1'b0;
      expected_drops++;
    end
  endtask

  task automatic wait_state(int slot, int state);
    while (model.state[slot] != state) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // Move a slot to RETIRING and expect its EPOCH marker in every slice
  function automatic void start_retire(int slot, logic [63:0] digest);
    model.state[slot] = ST_RETIRING;
    model.markers_acked[slot] = 0;
    retires++;
    for (int row = 0; row < NUM_SLICES; row++) begin
      exp_op_t op;
      op = '{
          kind: OP_EPOCH,
          la: 0,
          offset: 0,
          incr: 0,
          part: model.part(slot),
          mode: model.mode[slot],
          bank: slot,
          digest: digest
      };
      expected[row].push_back(op);
    end
  endfunction

  // Turn an accepted digest into the expected ops; a swap to a slot that is not
  // READY holds the digest until the slot is ready or the engine is disabled
  task automatic digest_apply(logic [63:0] data);
    logic [31:0] flow;
    logic [15:0] bytes;
    logic [15:0] epoch;
    logic [15:0] delta;
    int slot;
    flow  = data[31:0];
    bytes = data[47:32];
    epoch = data[63:48];
    delta = epoch - model.epoch;
    if (!model.enable || delta[15]) begin
      expected_drops++;
      return;
    end
    if (delta != 0 || model.active() < 0) begin
      int old;
      if (model.state[model.next_slot] != ST_READY) begin
        if (waiting) fail("a second digest taken while one waits for its swap");
        waiting = 1'b1;
        waiting_data = data;
        return;
      end
      old = model.active();
      if (old >= 0) begin
        start_retire(old, data);
      end
      model.state[model.next_slot] = ST_ACTIVE;
      model.next_slot = 1 - model.next_slot;
      model.epoch = epoch;
    end
    slot = model.active();
    for (int row = 0; row < NUM_SLICES; row++) begin
      exp_op_t op;
      longint unsigned c;
      longint unsigned g;
      longint unsigned la0;
      longint unsigned addr;
      int lane;
      lane = model.lane_bytes(slot);
      c = longint'(model.row_hash(slot, row, flow)) & ((64'd1 << model.k(slot)) - 1);
      g = (c * lane) >> 6;
      la0 = (model.base(slot) >> 6) + 4 * g;
      addr = ((la0 | longint'(row ^ slice_fn(la0))) << 6) + ((c * lane) & 63);
      op.kind = OP_SKETCH;
      op.la = (addr >> 6) & ((64'd1 << LA_W) - 1);
      op.offset = int'(addr & 63);
      op.incr = (model.count_sketch(slot) && model.row_negative(slot, row, flow)) ? -int'(bytes) :
          int'(bytes);
      op.part = model.part(slot);
      op.mode = model.mode[slot];
      op.bank = slot;
      op.digest = data;
      expected[row].push_back(op);
    end
  endtask

  // Digest source
  always @(negedge clk) begin
    if (!rst_n) begin
      dig_tvalid = 1'b0;
    end else if (!dig_tvalid || dig_busy == 1'b0) begin
      if (dig_queue.size() > 0 && !chance(gap_pct)) begin
        dig_tdata  = dig_queue.pop_front();
        dig_tvalid = 1'b1;
        dig_busy   = 1'b1;
      end else begin
        dig_tvalid = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dig_tvalid && dig_tready) begin
      dig_busy = 1'b0;
      last_progress = cycle;
      accepted++;
      digest_apply(dig_tdata);
    end
    if (rst_n && digest_drop) seen_drops++;
    if (rst_n && u_dut.pipe_slot_swap_wait) swap_wait_cycles++;
    if (rst_n && slot_idle) seen_idle_events++;
    if (rst_n && slot_ready) seen_ready_events++;
  end

  // Slices: random backpressure, ops checked in order, acknowledged after a delay
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    longint last_due = 0;

    always @(negedge clk) begin
      req_ready[slice] = rst_n && !chance(req_stall_pct);
      rsp_valid[slice] = 1'b0;
      rsp[slice] = '0;
      if (rst_n && acks[slice].size() > 0 && acks[slice][0].due <= cycle) begin
        rsp_valid[slice]  = 1'b1;
        rsp[slice].dst    = SRC_SKETCH;
        rsp[slice].last   = 1'b1;
        rsp[slice].rd_tag = acks[slice][0].rd_tag;
        rsp[slice].wr_tag = acks[slice][0].wr_tag;
      end
    end

    always @(posedge clk) begin
      if (rst_n && rsp_valid[slice]) begin
        ack_t ack;
        ack = acks[slice].pop_front();
        if (ack.wr_tag[0]) model.markers_acked[ack.rd_tag[0]]++;
      end
      if (rst_n && req_valid[slice] && req_ready[slice]) begin
        req_flit_t flit;
        sketch_arg_t arg;
        exp_op_t op;
        ack_t ack;
        flit = req_flit[slice];
        arg = sketch_arg_t'(flit.hdr.arg[$bits(sketch_arg_t)-1:0]);
        last_progress = cycle;
        ops_checked++;
        if (expected[slice].size() == 0) begin
          fail($sformatf(
               "slice %0d: unexpected op kind %0d la %h", slice, flit.hdr.kind, flit.hdr.la));
        end else begin
          op = expected[slice].pop_front();
          if (flit.hdr.kind != op.kind) begin
            fail($sformatf("slice %0d: kind %0d, expected %0d", slice, flit.hdr.kind, op.kind));
          end else if (op.kind == OP_EPOCH) begin
            if (flit.hdr.part != PART_W'(op.part) || flit.hdr.rd_tag[0] != 1'(op.bank) || slice_fn(
                    flit.hdr.la
                ) != 2'(slice) || !flit.last) begin
              fail($sformatf(
                   "slice %0d: EPOCH marker part %0d tag %0d la %h",
                   slice,
                   flit.hdr.part,
                   flit.hdr.rd_tag,
                   flit.hdr.la
                   ));
            end
          end else if (flit.hdr.la != LA_W'(op.la) || arg.offset != 6'(op.offset)
              || arg.incr != 17'(op.incr) || flit.hdr.part != PART_W'(op.part)
              || arg.mode != op.mode || arg.bank != 1'(op.bank) || flit.half != arg.offset[5]
              || !flit.last || flit.hdr.full) begin
            fail($sformatf(
                 "slice %0d digest %h: la %h off %0d incr %0d part %0d mode %h bank %0d, expected la %h off %0d incr %0d part %0d mode %h bank %0d",
                 slice,
                 op.digest,
                 flit.hdr.la,
                 arg.offset,
                 $signed(
                     arg.incr
                 ),
                 flit.hdr.part,
                 arg.mode,
                 arg.bank,
                 op.la,
                 op.offset,
                 op.incr,
                 op.part,
                 op.mode,
                 op.bank
                 ));
          end
        end
        ack.rd_tag = flit.hdr.rd_tag;
        ack.wr_tag = flit.hdr.wr_tag;
        ack.due = cycle + $urandom_range(ack_delay_max) + 1;
        if (ack.due < last_due) ack.due = last_due;
        last_due = ack.due;
        acks[slice].push_back(ack);
      end
    end
  end

  // Maintenance controller: one command at a time in arrival order
  always @(negedge clk) begin
    mnt_ready = rst_n ? {chance(70), chance(70)} : 2'b00;
    mnt_done  = 2'b00;
    if (rst_n && mnt_jobs.size() > 0 && mnt_jobs[0].due <= cycle) begin
      mnt_done[mnt_jobs[0].slot] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (mnt_done[slot]) begin
          void'(mnt_jobs.pop_front());
          if (mnt_jobs.size() > 0) mnt_jobs[0].due = cycle + mnt_delay;
          last_progress = cycle;
          if (model.state[slot] == ST_CLEARING) begin
            model.state[slot] = ST_READY;
            expected_ready_events++;
            if (waiting && model.next_slot == slot) begin
              waiting = 1'b0;
              digest_apply(waiting_data);
            end
          end else if (model.state[slot] == ST_RETIRING) begin
            model.state[slot] = ST_IDLE;
            expected_idle_events++;
          end else begin
            fail($sformatf("done for slot %0d in state %0d", slot, model.state[slot]));
          end
        end
        if (mnt_valid[slot] && mnt_ready[slot]) check_command(slot);
      end
    end
  end

  task automatic check_command(int slot);
    maint_cmd_t cmd;
    longint unsigned start_la;
    longint unsigned end_la;
    mnt_job_t job;
    cmd = mnt_cmd[slot];
    start_la = model.base(slot) >> 6;
    end_la = start_la + ((4 * model.lane_bytes(slot)) << model.k(slot)) / 64;
    if (model.state[slot] == ST_CLEARING) begin
      if (cmd.op != MNT_ZERO) fail($sformatf("slot %0d: clear is op %0d", slot, cmd.op));
    end else if (model.state[slot] == ST_RETIRING) begin
      if (cmd.op != MNT_CLEAN_INVAL) fail($sformatf("slot %0d: retire is op %0d", slot, cmd.op));
      if (model.markers_acked[slot] != NUM_SLICES) begin
        fail($sformatf(
             "slot %0d: retire with %0d markers acknowledged", slot, model.markers_acked[slot]));
      end
    end else begin
      fail($sformatf("slot %0d: command in state %0d", slot, model.state[slot]));
    end
    if (!cmd.by_range || cmd.part != PART_W'(model.part(
            slot
        )) || cmd.start_la != LA_W'(start_la) || cmd.end_la != END_LA_W'(end_la)) begin
      fail($sformatf(
           "slot %0d: range %h to %h part %0d, expected %h to %h part %0d",
           slot,
           cmd.start_la,
           cmd.end_la,
           cmd.part,
           start_la,
           end_la,
           model.part(
               slot
           )
           ));
    end
    job.slot = slot;
    job.due  = cycle + mnt_delay;
    mnt_jobs.push_back(job);
  endtask

  // Wait until every sent digest has been accepted and every op and ack is through
  task automatic drain();
    int pending;
    do begin
      @(posedge clk);
      pending = dig_queue.size() + int'(dig_tvalid);
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        pending += expected[slice].size() + acks[slice].size();
      end
    end while (pending != 0);
    repeat (8) @(posedge clk);
  endtask

  // Queue n digests of one epoch, some of them late
  task automatic send_epoch(logic [15:0] epoch, int count);
    for (int n = 0; n < count; n++) begin
      logic [15:0] e;
      logic [15:0] bytes;
      e = (n > 0 && chance(late_pct)) ? epoch - 16'($urandom_range(1, 3000)) : epoch;
      case ($urandom_range(
          3
      ))
        0: bytes = 16'hFFFF;
        1: bytes = 16'($urandom_range(0, 3));
        default: bytes = 16'($urandom());
      endcase
      dig_queue.push_back({e, bytes, 32'($urandom())});
    end
  endtask

  // Pick a bank base aligned to 256 bytes, apart for the two slots and ending
  // at or below 2^40
  function automatic longint unsigned pick_base(int slot, int k, int lane_log);
    longint unsigned size;
    longint unsigned base;
    size = 64'd4 << (k + lane_log);
    case ($urandom_range(
        3
    ))
      0: base = (64'd1 << 40) - size - 64'(slot) * (64'd1 << 20);
      1: base = 64'(slot) << 24;
      default: base = ({$urandom(), $urandom()} & 64'h0000_00FF_FFF0_0000) | (64'(slot) << 19);
    endcase
    return base & ~64'hFF;
  endfunction

  // Configure and arm a slot for the next epoch
  task automatic setup_slot(int slot, int k, bit count_sketch, int lane_log, int add);
    int part;
    part = $urandom_range(NUM_PARTS - 1);
    way_mask[part] = way_mask[part] | 16'h1;
    if (count_sketch && add == ADD_USAT) add = ADD_SSAT;
    part_mode[part] = '{add_mode: add_mode_e'(add), lane_w: lane_w_e'(lane_log)};
    program_slot(slot, pick_base(slot, k, lane_log), k, count_sketch, part);
    arm(slot);
    // The copy taken at ARM must not follow later mode writes
    part_mode[part] = '{
        add_mode: add_mode_e'($urandom_range(2)),
        lane_w: lane_w_e'($urandom_range(2))
    };
  endtask

  // Run epochs back to back, arming the next slot while the current one takes updates
  task automatic run_epochs(int epochs, logic [15:0] first_epoch, bit sweep, int arm_delay);
    logic [15:0] epoch;
    int slot;
    epoch = first_epoch;
    slot  = model.next_slot;
    for (int i = 0; i < epochs; i++) begin
      int k;
      bit cs;
      int lane_log;
      k = sweep ? 6 + (i % 7) : $urandom_range(6, 12);
      lane_log = sweep ? (i / 7) % 3 : $urandom_range(2);
      cs = sweep ? (i / 21) % 2 : $urandom_range(1);
      wait_state(slot, ST_IDLE);
      if (arm_delay > 0) repeat ($urandom_range(arm_delay)) @(posedge clk);
      setup_slot(slot, k, cs, lane_log, i % 3);
      if (i == 0) begin
        reg_write(REG_SKETCH_EPOCH, 32'(epoch), 1'b0, "SKETCH_EPOCH");
        model.epoch = epoch;
        set_enable(1'b1);
      end
      $display("tb_sketch: epoch %h in slot %0d, K %0d, lane %0d bytes, %s, mode %h", epoch, slot,
               k, 1 << lane_log, cs ? "count-sketch" : "count-min", model.mode[slot]);
      send_epoch(epoch, digests_per_epoch);
      // Let the previous slot retire before it is programmed again
      while (dig_queue.size() > digests_per_epoch / 2) @(posedge clk);
      epoch = epoch + 16'($urandom_range(1, 4));
      slot  = 1 - slot;
    end
    drain();
  endtask

  // Flush: disable, retire the active slot, wait for it to go idle
  task automatic flush();
    int slot;
    drain();
    set_enable(1'b0);
    slot = model.active();
    if (slot >= 0) begin
      start_retire(slot, 0);
      reg_write(REG_SLOT_CMD, 32'h2 | (32'(slot) << 4), 1'b0, "RETIRE");
      wait_state(slot, ST_IDLE);
    end
    for (int s = 0; s < 2; s++) begin
      if (model.state[s] != ST_IDLE)
        wait_state(s, model.state[s] == ST_CLEARING ? ST_READY : ST_IDLE);
    end
    drain();
  endtask

  // Register map, refusals and strobes
  task automatic test_regs();
    logic [31:0] rdata;
    bit err;
    logic [3:0] strb;
    int waits;
    $display("tb_sketch: register reset values");
    reg_expect(REG_SKETCH_CTRL, 0, 1'b0, "SKETCH_CTRL reset");
    reg_expect(REG_SKETCH_EPOCH, 0, 1'b0, "SKETCH_EPOCH reset");
    reg_expect(REG_SLOT_CMD, 0, 1'b0, "SLOT_CMD reads zero");
    reg_expect(REG_SLOT_STATUS, 0, 1'b0, "SLOT_STATUS reset");
    reg_expect(REG_SLOT_INDEX, 0, 1'b0, "SLOT_INDEX reset");
    reg_expect(REG_SLOT_DATA, 0, 1'b0, "BASE_LO reset");
    reg_expect(REG_SLOT_DATA, 0, 1'b0, "BASE_HI reset");
    reg_expect(REG_SLOT_DATA, 6, 1'b0, "GEOMETRY reset");
    reg_expect(REG_SLOT_INDEX, 3, 1'b0, "WORD advanced by reads");

    $display("tb_sketch: unmapped and read-only");
    for (int a = 12'h098; a < 12'h0C0; a += 4) begin
      reg_expect(12'(a), 0, 1'b1, $sformatf("unmapped %h", a));
      reg_write(12'(a), 32'hFFFF_FFFF, 1'b1, $sformatf("unmapped write %h", a));
    end
    reg_write(REG_SLOT_STATUS, 32'h1, 1'b1, "SLOT_STATUS write");

    $display("tb_sketch: strobes and index");
    reg_access(1'b1, REG_SLOT_INDEX, 32'hFFFF_FF3F, 4'b0001, rdata, err, waits);
    reg_expect(REG_SLOT_INDEX, 32'h3F, 1'b0, "SLOT_INDEX low byte");
    reg_access(1'b1, REG_SLOT_INDEX, 32'h0000_0100, 4'b0010, rdata, err, waits);
    reg_expect(REG_SLOT_INDEX, 32'h13F, 1'b0, "SLOT_INDEX slot byte");
    reg_write(REG_SLOT_INDEX, 32'h102, 1'b0, "SLOT_INDEX");
    reg_write(REG_SLOT_DATA, 32'h5, 1'b1, "K of 5");
    reg_write(REG_SLOT_INDEX, 32'h102, 1'b0, "SLOT_INDEX");
    reg_write(REG_SLOT_DATA, 32'hD, 1'b1, "K of 13");
    reg_write(REG_SLOT_INDEX, 32'h102, 1'b0, "SLOT_INDEX");
    reg_write(REG_SLOT_DATA, 32'hF_071C, 1'b0, "GEOMETRY K 12, LANE and ADD ignored");
    reg_write(REG_SLOT_INDEX, 32'h102, 1'b0, "SLOT_INDEX");
    reg_expect(REG_SLOT_DATA, 32'h071C, 1'b0, "GEOMETRY read back");
    reg_write(REG_SLOT_INDEX, 32'h102, 1'b0, "SLOT_INDEX");
    reg_access(1'b1, REG_SLOT_DATA, 32'h0000_0009, 4'b0000, rdata, err, waits);
    if (err) fail("GEOMETRY write with no strobes refused");
    reg_write(REG_SLOT_INDEX, 32'h102, 1'b0, "SLOT_INDEX");
    reg_access(1'b1, REG_SLOT_DATA, 32'h0000_0009, 4'b0001, rdata, err, waits);
    if (err) fail("GEOMETRY K 9 refused");
    reg_expect(REG_SLOT_INDEX, 32'h103, 1'b0, "WORD advanced by a write");
    reg_write(REG_SLOT_INDEX, 32'h102, 1'b0, "SLOT_INDEX");
    reg_expect(REG_SLOT_DATA, 32'h0709, 1'b0, "GEOMETRY after byte write");
    reg_write(REG_SLOT_INDEX, 32'h108, 1'b0, "SLOT_INDEX");
    reg_write(REG_SLOT_DATA, 32'h1, 1'b1, "reserved word 8");
    reg_expect(REG_SLOT_INDEX, 32'h109, 1'b0, "WORD advanced by a refused write");
    reg_write(REG_SLOT_INDEX, 32'h13F, 1'b0, "SLOT_INDEX");
    reg_write(REG_SLOT_DATA, 32'hCAFE_F00D, 1'b0, "H3 word 63");
    model.words[1][63] = 32'hCAFE_F00D;
    reg_write(REG_SLOT_INDEX, 32'h13F, 1'b0, "SLOT_INDEX");
    reg_access(1'b1, REG_SLOT_DATA, 32'h1234_5678, 4'b0101, rdata, err, waits);
    reg_expect(REG_SLOT_INDEX, 32'h100, 1'b0, "WORD wraps at 64");
    model.words[1][63] = (model.words[1][63] & 32'hFF00_FF00) | 32'h0034_0078;
    reg_write(REG_SLOT_INDEX, 32'h13F, 1'b0, "SLOT_INDEX");
    reg_expect(REG_SLOT_DATA, model.words[1][63], 1'b0, "H3 word after a strobed write");

    $display("tb_sketch: slot programming");
    program_slot(0, 64'h12_3456_7800, 8, 1'b1, 3);
    program_slot(1, 64'hFF_FFFF_8000, 12, 1'b0, 5);
    check_slot_words(0);
    check_slot_words(1);

    $display("tb_sketch: SLOT_CMD refusals");
    reg_write(REG_SLOT_CMD, 32'h3, 1'b1, "CMD 3");
    reg_write(REG_SLOT_CMD, 32'h0, 1'b0, "CMD 0");
    reg_write(REG_SLOT_CMD, 32'h2, 1'b1, "RETIRE of an idle slot");
    part_mode[3] = '{add_mode: ADD_USAT, lane_w: LANE_16};
    reg_write(REG_SLOT_CMD, 32'h1, 1'b1, "ARM count-sketch on unsigned saturate");
    part_mode[3] = '{add_mode: ADD_SSAT, lane_w: LANE_16};
    way_mask[3]  = '0;
    reg_write(REG_SLOT_CMD, 32'h1, 1'b1, "ARM with an empty mask");
    way_mask[3]  = 16'h0100;
    // Slot 1 runs past 2^40 with 32-bit lanes, and ends exactly at 2^40 with
    // 16-bit ones, which it is armed with below
    way_mask[5]  = 16'hFFFF;
    part_mode[5] = '{add_mode: ADD_WRAP, lane_w: LANE_32};
    reg_write(REG_SLOT_CMD, 32'h11, 1'b1, "ARM of a bank past 2^40");
    reg_expect(REG_SLOT_STATUS, 0, 1'b0, "no slot armed by refused commands");
    arm(0);
    reg_expect(REG_SLOT_STATUS, 32'h1, 1'b0, "slot 0 CLEARING");
    reg_write(REG_SLOT_CMD, 32'h1, 1'b1, "ARM of a clearing slot");
    reg_write(REG_SLOT_INDEX, 32'h004, 1'b0, "SLOT_INDEX");
    reg_write(REG_SLOT_DATA, 32'h1, 1'b1, "SLOT_DATA write to a clearing slot");
    wait_state(0, ST_READY);
    reg_expect(REG_SLOT_STATUS, 32'h2, 1'b0, "slot 0 READY");
    reg_write(REG_SLOT_CMD, 32'h2, 1'b1, "RETIRE of a ready slot");
    check_slot_words(0);

    $display("tb_sketch: enable and epoch");
    reg_write(REG_SKETCH_EPOCH, 32'hABCD_0042, 1'b0, "SKETCH_EPOCH");
    model.epoch = 16'h0042;
    reg_expect(REG_SKETCH_EPOCH, 32'h42, 1'b0, "SKETCH_EPOCH 16 bits");
    reg_write(REG_SKETCH_CTRL, 32'hFFFF_FFFF, 1'b0, "SKETCH_CTRL");
    model.enable = 1'b1;
    reg_expect(REG_SKETCH_CTRL, 32'h1, 1'b0, "SKETCH_CTRL reserved bits");
    reg_write(REG_SKETCH_EPOCH, 32'h43, 1'b1, "SKETCH_EPOCH while enabled");
    send_epoch(16'h0042, 20);
    drain();
    reg_expect(REG_SLOT_STATUS, 32'h103, 1'b0, "slot 0 ACTIVE, NEXT 1");
    reg_write(REG_SLOT_CMD, 32'h2, 1'b1, "RETIRE while enabled");
    // The bank ends at 2^40, so its clear and retire reach the last line
    part_mode[5] = '{add_mode: ADD_USAT, lane_w: LANE_16};
    arm(1);
    wait_state(1, ST_READY);
    reg_expect(REG_SLOT_STATUS, 32'h123, 1'b0, "slot 1 READY");
    send_epoch(16'h0043, 20);
    drain();
    wait_state(0, ST_IDLE);
    reg_expect(REG_SLOT_STATUS, 32'h030, 1'b0, "slot 1 ACTIVE, slot 0 IDLE, NEXT 0");
    flush();
    reg_expect(REG_SLOT_STATUS, 32'h000, 1'b0, "both slots IDLE after the flush");
  endtask

  // Read SLOT_STATUS and compare the bits that are stable now
  task automatic status_swap_wait(bit expect_wait);
    logic [31:0] rdata;
    bit err;
    reg_read(REG_SLOT_STATUS, rdata, err);
    if (rdata[9] != expect_wait)
      fail($sformatf("SWAP_WAIT %0d, expected %0d", rdata[9], expect_wait));
  endtask

  // A swap that waits for its slot, and a disable while a digest waits
  task automatic test_swap_wait();
    setup_slot(0, 7, 1'b0, 2, 0);
    wait_state(0, ST_READY);
    reg_write(REG_SKETCH_EPOCH, 32'h10, 1'b0, "SKETCH_EPOCH");
    model.epoch = 16'h10;
    set_enable(1'b1);
    send_epoch(16'h10, 40);
    drain();
    $display("tb_sketch: newer digest with slot 1 idle waits");
    dig_queue.push_back({16'h11, 16'd100, 32'h1234_5678});
    repeat (50) @(posedge clk);
    if (dig_tready) fail("dig_tready high while the swap waits");
    status_swap_wait(1'b1);
    $display("tb_sketch: disable while it waits drops it");
    if (!waiting) fail("the model holds no waiting digest");
    set_enable(1'b0);
    repeat (4) @(posedge clk);
    status_swap_wait(1'b0);
    drain();
    set_enable(1'b1);
    $display("tb_sketch: waiting swap proceeds once slot 1 is armed");
    send_epoch(16'h12, 30);
    repeat (40) @(posedge clk);
    status_swap_wait(1'b1);
    setup_slot(1, 9, 1'b1, 1, 2);
    drain();
    status_swap_wait(1'b0);
    flush();
  endtask

  // One digest a cycle with no backpressure
  task automatic test_rate();
    longint first;
    int window;
    int count;
    window = 2000;
    setup_slot(0, 10, 1'b1, 1, 0);
    wait_state(0, ST_READY);
    reg_write(REG_SKETCH_EPOCH, 32'h7, 1'b0, "SKETCH_EPOCH");
    model.epoch = 16'h7;
    set_enable(1'b1);
    send_epoch(16'h7, window + 200);
    // Measure from the first digest of the READY bank, after the start's seed load
    while (accepted < 2) @(posedge clk);
    first = cycle;
    count = accepted;
    repeat (window) @(posedge clk);
    count = accepted - count;
    $display("tb_sketch: %0d digests accepted in %0d cycles (%0.3f a cycle)", count, window,
             real'(count) / real'(window));
    if (count < window) fail($sformatf("rate %0d of %0d cycles", count, window));
    drain();
    flush();
  endtask

  // Reset in mid-stream; the seeds stay in the RAM
  task automatic test_reset();
    int count;
    run_epochs(3, 16'hFFFE, 1'b0, 0);
    wait_state(model.next_slot, ST_IDLE);
    setup_slot(model.next_slot, 11, 1'b1, 2, 2);
    send_epoch(model.epoch + 1, 400);
    while (dig_queue.size() > 200) @(posedge clk);
    $display("tb_sketch: reset at cycle %0d", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    top_skt_en = 1'b0;
    quiet = 1'b1;
    repeat (5) begin
      @(negedge clk);
      if (dig_tready || req_valid != 0 || mnt_valid != 0 || digest_drop || slot_idle || slot_ready)
      begin
        fail("an output is active during reset");
      end
    end
    dig_queue.delete();
    dig_busy = 1'b0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      expected[slice].delete();
      acks[slice].delete();
    end
    mnt_jobs.delete();
    waiting = 1'b0;
    model.reset();
    expected_drops = 0;
    seen_drops = 0;
    expected_ready_events = 0;
    expected_idle_events = 0;
    seen_ready_events = 0;
    seen_idle_events = 0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    if (dig_tready) fail("dig_tready before the walk ends");
    top_skt_en = 1'b1;
    quiet = 1'b0;
    last_progress = cycle;
    reg_expect(REG_SLOT_STATUS, 0, 1'b0, "SLOT_STATUS after reset");
    reg_expect(REG_SKETCH_EPOCH, 0, 1'b0, "SKETCH_EPOCH after reset");
    reg_write(REG_SLOT_INDEX, 32'h2, 1'b0, "SLOT_INDEX");
    reg_expect(REG_SLOT_DATA, 32'h6, 1'b0, "GEOMETRY after reset");
    $display("tb_sketch: after reset, arm with the seeds left in the RAM");
    for (int slot = 0; slot < 2; slot++) begin
      int part;
      part = 1 + slot;
      way_mask[part] = 16'h00F0;
      part_mode[part] = '{add_mode: ADD_SSAT, lane_w: LANE_32};
      reg_write(REG_SLOT_INDEX, 32'(slot) << 8, 1'b0, "SLOT_INDEX");
      reg_write(REG_SLOT_DATA, 32'h0040_0000 * (slot + 1), 1'b0, "BASE_LO");
      reg_write(REG_SLOT_DATA, 32'h0, 1'b0, "BASE_HI");
      reg_write(REG_SLOT_DATA, 32'h10 | 32'(9 + slot) | (32'(part) << 8), 1'b0, "GEOMETRY");
      model.words[slot][0] = 32'h0040_0000 * (slot + 1);
      model.words[slot][2] = 32'h10 | 32'(9 + slot) | (32'(part) << 8);
      arm(slot);
    end
    reg_write(REG_SKETCH_EPOCH, 32'h20, 1'b0, "SKETCH_EPOCH");
    model.epoch = 16'h20;
    set_enable(1'b1);
    send_epoch(16'h20, 200);
    send_epoch(16'h21, 200);
    drain();
    flush();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    last_progress = 0;
    quiet = 1'b0;
    accepted = 0;
    ops_checked = 0;
    expected_drops = 0;
    seen_drops = 0;
    expected_ready_events = 0;
    expected_idle_events = 0;
    seen_ready_events = 0;
    seen_idle_events = 0;
    clears = 0;
    retires = 0;
    dig_busy = 1'b0;
    waiting = 1'b0;
    swap_wait_cycles = 0;
    reg_lock = new(1);
    model = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("req_stall=%d", req_stall_pct)) req_stall_pct = 0;
    if (!$value$plusargs("ack_delay=%d", ack_delay_max)) ack_delay_max = 0;
    if (!$value$plusargs("mnt_delay=%d", mnt_delay)) mnt_delay = 20;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("late=%d", late_pct)) late_pct = 0;
    if (!$value$plusargs("digests=%d", digests_per_epoch)) digests_per_epoch = 100;

    top_skt_en = 1'b0;
    dig_tvalid = 1'b0;
    dig_tdata = '0;
    acc_valid = 1'b0;
    acc = '0;
    req_ready = '0;
    rsp_valid = '0;
    rsp = '0;
    mnt_ready = '0;
    mnt_done = '0;
    for (int part = 0; part < NUM_PARTS; part++) begin
      way_mask[part]  = 16'hFFFF;
      part_mode[part] = '{add_mode: ADD_WRAP, lane_w: LANE_32};
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    if (dig_tready) fail("dig_tready high before the walk ends");
    top_skt_en = 1'b1;
    $display("tb_sketch: test %s", test_name);

    case (test_name)
      "regs": test_regs();
      "modes": begin
        run_epochs(42, 16'h0100, 1'b1, 0);
        flush();
      end
      "swap_wait": test_swap_wait();
      "swap_clear": begin
        run_epochs(8, 16'h0005, 1'b0, 0);
        flush();
        if (swap_wait_cycles == 0) fail("no swap waited for its clear");
      end
      "drops": begin
        $display("tb_sketch: digests while disabled are dropped");
        send_epoch(16'h0, 50);
        drain();
        run_epochs(6, 16'hFFF0, 1'b0, 0);
        flush();
        send_epoch(16'h1234, 30);
        drain();
      end
      "rate": test_rate();
      "reset": test_reset();
      default: begin
        run_epochs(12, 16'($urandom()), 1'b0, 200);
        flush();
      end
    endcase

    repeat (20) @(posedge clk);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (expected[slice].size() != 0)
        fail($sformatf("slice %0d: %0d ops never sent", slice, expected[slice].size()));
    end
    if (req_valid != 0) fail("an op is left over");
    if (seen_drops != expected_drops)
      fail($sformatf("%0d drops, expected %0d", seen_drops, expected_drops));
    if (seen_ready_events != expected_ready_events || seen_idle_events != expected_idle_events)
    begin
      fail($sformatf(
           "%0d SLOT_READY and %0d SLOT_IDLE events, expected %0d and %0d",
           seen_ready_events,
           seen_idle_events,
           expected_ready_events,
           expected_idle_events
           ));
    end
    $display(
        "tb_sketch: %0d digests, %0d ops checked, %0d drops, %0d clears, %0d retires, %0d cycles with a swap waiting, %0d cycles",
        accepted, ops_checked, seen_drops, clears, retires, swap_wait_cycles, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
