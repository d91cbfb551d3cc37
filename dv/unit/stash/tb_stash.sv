// Stash engine testbench

module tb_stash;
  import frb_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int PTR_MOD = 1 << 16;
  // Cycles the producer pointer may trail the acknowledgement of a record's
  // last line, counted from the later of that and the previous record's turn
  localparam int PROD_LAG = 4;
  localparam int WATCHDOG = 400000;

  // Register window addresses
  localparam logic [11:0] A_CTRL = REG_STASH_CTRL;
  localparam logic [11:0] A_BASE_LO = REG_STASH_BASE_LO;
  localparam logic [11:0] A_BASE_HI = REG_STASH_BASE_HI;
  localparam logic [11:0] A_SIZE = REG_STASH_SIZE;
  localparam logic [11:0] A_PROD = REG_STASH_PROD;
  localparam logic [11:0] A_CONS = REG_STASH_CONS;
  localparam logic [11:0] A_DROP = REG_STASH_DROP;
  localparam logic [11:0] A_MALFORMED = REG_STASH_MALFORMED;

  // Expected flit of a record line
  typedef struct {
    longint unsigned   la;
    int                part;
    bit                half;
    logic [DATA_W-1:0] data;
    int                record;
  } exp_flit_t;

  // Acknowledgement waiting in a slice
  typedef struct {
    longint              due;
    logic [RD_TAG_W-1:0] rd_tag;
    logic [WR_TAG_W-1:0] wr_tag;
    int                  record;
    int                  line;
  } ack_job_t;

  logic                                      clk = 0;
  logic                                      rst_n = 0;
  logic                                      top_en = 0;
  logic                                      tvalid = 0;
  logic                                      tready;
  logic       [    DATA_W-1:0]               tdata = '0;
  logic                                      tlast = 0;
  logic                                      flit_valid;
  logic                                      flit_ready = 0;
  logic       [   SLICE_W-1:0]               flit_slice;
  // The hint is checked by the bound checker only
  logic                                      flit_hint;
  logic       [   SLICE_W-1:0]               flit_hint_slice;
  req_flit_t                                 flit;
  logic       [NUM_SLICES-1:0]               rsp_valid = '0;
  rsp_t       [NUM_SLICES-1:0]               rsp = '0;
  logic                                      cmd_valid;
  logic                                      cmd_ready = 0;
  maint_cmd_t                                cmd;
  logic                                      cmd_done = 0;
  logic                                      acc_valid = 0;
  reg_acc_t                                  acc = '0;
  logic                                      acc_ready;
  logic       [APB_DATA_W-1:0]               acc_rdata;
  logic                                      acc_err;
  logic       [ NUM_PARTS-1:0][NUM_WAYS-1:0] way_mask = '1;
  logic                                      ring_en;
  logic       [    PART_W-1:0]               ring_part;
  logic                                      ring_ready;
  logic                                      drop_pulse;
  logic                                      malformed_pulse;

  always #CLK_HALF clk = ~clk;

  frb_stash u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_stash_en             (top_en),
      .stash_tvalid             (tvalid),
      .stash_tready             (tready),
      .stash_tdata              (tdata),
      .stash_tlast              (tlast),
      .stash_xbar_req_valid     (flit_valid),
      .xbar_stash_req_ready     (flit_ready),
      .stash_xbar_req_slice     (flit_slice),
      .stash_xbar_req_flit      (flit),
      .stash_xbar_req_hint      (flit_hint),
      .stash_xbar_req_hint_slice(flit_hint_slice),
      .slc_stash_rsp_valid      (rsp_valid),
      .slc_stash_rsp            (rsp),
      .stash_mnt_cmd_valid      (cmd_valid),
      .mnt_stash_cmd_ready      (cmd_ready),
      .stash_mnt_cmd            (cmd),
      .mnt_stash_cmd_done       (cmd_done),
      .regs_stash_acc_valid     (acc_valid),
      .regs_stash_acc           (acc),
      .stash_regs_acc_ready     (acc_ready),
      .stash_regs_acc_rdata     (acc_rdata),
      .stash_regs_acc_err       (acc_err),
      .regs_stash_way_mask      (way_mask),
      .stash_regs_ring_en       (ring_en),
      .stash_regs_ring_part     (ring_part),
      .stash_regs_ready         (ring_ready),
      .stash_regs_drop          (drop_pulse),
      .stash_regs_malformed     (malformed_pulse)
  );

  // ------------------------------------------------------------------
  // Knobs
  // ------------------------------------------------------------------

  string test_name;
  int flit_stall_pct;
  int ack_min;
  int ack_max;
  int gap_pct;
  int cmd_stall_pct;
  int zero_delay;
  bit hold_zero = 0;
  bit hold_acks = 0;

  // ------------------------------------------------------------------
  // Reference model, written from the interface specification
  // ------------------------------------------------------------------

  bit ref_en;
  int ref_part;
  longint unsigned ref_base;  // address bits 39:7
  int ref_size;
  bit ref_zero_wait;
  int ref_issued;  // records accepted since the enable, not wrapped
  int ref_cons;  // 16-bit register value
  int ref_drop;
  int ref_malformed;
  bit ref_open;
  bit ref_keep;
  int ref_beats;
  int ref_record;
  longint unsigned ref_cmd_start;
  longint unsigned ref_cmd_end;
  int ref_cmd_part;
  exp_flit_t exp_q[$];
  ack_job_t ack_q[NUM_SLICES][$];

  // Per record of the current enable: line acknowledgement cycles
  longint ack_cycle0[int];
  longint ack_cycle1[int];
  longint turn_cycle[int];
  int done_count;  // records whose lines were all acknowledged, in order
  int prod_seen;
  int max_prod_lag;

  // Observed and checked
  int errors = 0;
  longint now = 0;
  int flits_seen = 0;
  int beats_in = 0;
  int beats_taken = 0;
  int drop_pulses = 0;
  int malformed_pulses = 0;
  int records_done_total = 0;
  longint first_beat_cycle;
  longint last_beat_cycle;
  int zero_cmds = 0;
  longint zero_done_cycle;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", now, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  function automatic int slice_ref(input longint unsigned la);
    int s;
    s = 0;
    for (int g = 0; g < 17; g++) begin
      s ^= int'((la >> (2 * g)) & 3);
    end
    return s;
  endfunction

  function automatic int mod16(input longint v);
    return int'(v & (PTR_MOD - 1));
  endfunction

  // Producer pointer bounds: at most every record acknowledged in order,
  // at least every record whose turn ended PROD_LAG cycles ago
  int floor_ptr;

  function automatic int prod_floor(input longint cycle);
    while (turn_cycle.exists(
        floor_ptr
    ) && (turn_cycle[floor_ptr] + PROD_LAG <= cycle)) begin
      floor_ptr++;
    end
    return floor_ptr;
  endfunction

  function automatic bit record_acked(input int k);
    return ack_cycle0.exists(k) && ack_cycle1.exists(k);
  endfunction

  // Is a record accepted into the ring still being written?
  function automatic int writing_state();
    // 1 busy, 0 idle, -1 either: acknowledged but PROD may not show it yet
    if ((ref_open && ref_keep) || exp_q.size() != 0 || done_count != ref_issued) return 1;
    if (prod_seen == ref_issued) return 0;
    return -1;
  endfunction

  function automatic void reset_ref();
    ref_en        = 0;
    ref_part      = 0;
    ref_base      = 0;
    ref_size      = 1;
    ref_zero_wait = 0;
    ref_issued    = 0;
    ref_cons      = 0;
    ref_drop      = 0;
    ref_malformed = 0;
    ref_open      = 0;
    ref_keep      = 0;
    ref_beats     = 0;
    exp_q.delete();
    for (int s = 0; s < NUM_SLICES; s++) ack_q[s].delete();
    ack_cycle0.delete();
    ack_cycle1.delete();
    turn_cycle.delete();
    done_count = 0;
    prod_seen = 0;
    floor_ptr = 0;
    drop_pulses = 0;
    malformed_pulses = 0;
  endfunction

  function automatic void new_epoch();
    ref_issued = 0;
    ref_cons   = 0;
    ack_cycle0.delete();
    ack_cycle1.delete();
    turn_cycle.delete();
    done_count = 0;
    prod_seen  = 0;
    floor_ptr  = 0;
  endfunction

  // Expected answer to a register access: result 1 refused, 0 accepted,
  // -1 either; rdata is checked only for reads
  function automatic void expect_access(input reg_acc_t a, output int refuse,
                                        output logic [31:0] value, output bit check_value);
    logic [31:0] mask;
    logic [31:0] old;
    logic [31:0] merged;
    int word;
    int busy;
    bit set;
    int new_part;
    int step;
    int room_hi;
    int room_lo;
    word = int'(a.addr[5:2]);
    for (int b = 0; b < 4; b++) mask[b*8+:8] = {8{a.strb[b]}};
    check_value = 1;
    refuse = 0;
    case (word)
      0: old = {25'd0, 3'(ref_part), 3'd0, ref_en};
      1: old = {ref_base[24:0], 7'd0};
      2: old = {24'd0, ref_base[32:25]};
      3: old = 32'(ref_size);
      4: begin
        old = 32'(prod_seen);
        check_value = 0;
      end
      5: old = 32'(ref_cons);
      6: old = 32'(ref_drop);
      7: old = 32'(ref_malformed);
      default: old = '0;
    endcase
    value  = old;
    merged = (old & ~mask) | (a.wdata & mask);
    if (word > 7) begin
      refuse = 1;
      value  = '0;
      return;
    end
    if (!a.write) return;
    case (word)
      0: begin
        set = !ref_en && merged[0];
        new_part = int'(merged[6:4]);
        busy = writing_state();
        if (ref_en && merged[0] && new_part != ref_part) refuse = 1;
        else if (set && (way_mask[new_part] == 0 || ref_zero_wait ||
                 (ref_base + (64'd1 << ref_size) > (64'd1 << 33))))
          refuse = 1;
        else if (set && busy == 1) refuse = 1;
        else if (set && busy == -1) refuse = -1;
      end
      1, 2: refuse = ref_en;
      3: refuse = ref_en || merged[3:0] < 1 || merged[3:0] > 14;
      4, 6, 7: refuse = 1;
      5: begin
        // PROD lies between what has been seen and what has been acknowledged
        step    = mod16(longint'(merged[15:0]) - ref_cons);
        room_lo = mod16(longint'(prod_seen) - ref_cons);
        room_hi = mod16(longint'(done_count) - ref_cons);
        if (step > room_hi) refuse = 1;
        else if (step > room_lo) refuse = -1;
      end
      default: refuse = 1;
    endcase
  endfunction

  // Apply an accepted write to the reference
  function automatic void apply_write(input reg_acc_t a);
    logic [31:0] mask;
    logic [31:0] merged;
    logic [31:0] old;
    int refuse;
    bit check_value;
    expect_access('{write: 1'b0, addr: a.addr, wdata: '0, strb: '0}, refuse, old, check_value);
    for (int b = 0; b < 4; b++) mask[b*8+:8] = {8{a.strb[b]}};
    merged = (old & ~mask) | (a.wdata & mask);
    case (int'(a.addr[5:2]))
      0: begin
        if (!ref_en && merged[0]) begin
          new_epoch();
          ref_zero_wait = 1;
          ref_cmd_start = ref_base << 1;
          ref_cmd_end   = (ref_base << 1) + (64'd2 << ref_size);
          ref_cmd_part = int'(merged[6:4]);
        end
        ref_en   = merged[0];
        ref_part = int'(merged[6:4]);
      end
      1: ref_base = {ref_base[32:25], merged[31:7]};
      2: ref_base = {merged[7:0], ref_base[24:0]};
      3: ref_size = int'(merged[3:0]);
      5: ref_cons = int'(merged[15:0]);
      default: ;
    endcase
  endfunction

  // Frame one accepted beat
  function automatic void frame_beat(input logic [DATA_W-1:0] data, input bit last);
    int b;
    longint unsigned rec_la;
    if (!ref_open) begin
      ref_keep = ref_en && !ref_zero_wait &&
          (mod16(longint'(ref_issued) - ref_cons) != (1 << ref_size));
      if (ref_keep) begin
        ref_record = ref_issued;
        ref_issued++;
      end else begin
        ref_drop++;
      end
      ref_beats = 0;
      ref_open  = 1;
    end
    b = ref_beats;
    if (ref_keep && b < 4) begin
      rec_la = (ref_base << 1) + 2 * longint'(ref_record % (1 << ref_size));
      exp_q.push_back('{la: rec_la + longint'(b / 2), part: ref_part, half: b[0], data: data,
                      record: ref_record});
    end
    if ((last && b < 3) || b == 4) ref_malformed++;
    if (last && ref_keep && b < 3) begin
      for (int p = b + 1; p < 4; p++) begin
        rec_la = (ref_base << 1) + 2 * longint'(ref_record % (1 << ref_size));
        exp_q.push_back('{la: rec_la + longint'(p / 2), part: ref_part, half: p[0], data: '0,
                        record: ref_record});
      end
    end
    ref_beats++;
    if (last) ref_open = 0;
  endfunction

  // ------------------------------------------------------------------
  // Bus: test accesses, otherwise a read of STASH_PROD every cycle
  // ------------------------------------------------------------------

  bit              req_pending = 0;
  reg_acc_t        req_acc;
  bit              req_done = 0;
  logic     [31:0] req_rdata;
  bit              req_err;
  bit              poll_cycle;

  always @(negedge clk) begin
    acc_valid  <= 1'b0;
    poll_cycle <= 1'b0;
    if (rst_n && req_pending && !req_done) begin
      acc_valid <= 1'b1;
      acc       <= req_acc;
    end else if (rst_n) begin
      acc_valid  <= 1'b1;
      acc        <= '{write: 1'b0, addr: A_PROD, wdata: '0, strb: '0};
      poll_cycle <= 1'b1;
    end
  end

  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    req_acc = '{write: write, addr: addr, wdata: data, strb: write ? strb : 4'h0};
    req_done = 0;
    req_pending = 1;
    wait (req_done);
    req_pending = 0;
    rdata = req_rdata;
    err = req_err;
    @(negedge clk);
    req_done = 0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] rdata;
    reg_access(1, addr, data, 4'hF, rdata, err);
  endtask

  task automatic reg_write_ok(input logic [11:0] addr, input logic [31:0] data);
    bit err;
    reg_write(addr, data, err);
    if (err) fail($sformatf("write of %08h to %03h refused", data, addr));
  endtask

  task automatic reg_write_refused(input logic [11:0] addr, input logic [31:0] data,
                                   input string what);
    bit err;
    reg_write(addr, data, err);
    if (!err) fail($sformatf("%s: write of %08h to %03h accepted", what, data, addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    reg_access(0, addr, '0, '0, rdata, err);
    if (err) fail($sformatf("read of %03h refused", addr));
  endtask

  // ------------------------------------------------------------------
  // Stand-ins for the crossbar, slices and maintenance controller
  // ------------------------------------------------------------------

  longint cmd_accept_cycle;
  bit     zero_running = 0;

  always @(negedge clk) begin
    flit_ready <= ($urandom_range(99) >= flit_stall_pct);
    cmd_ready  <= ($urandom_range(99) >= cmd_stall_pct);
    cmd_done   <= 1'b0;
    if (zero_running && !hold_zero && now >= cmd_accept_cycle + zero_delay) begin
      cmd_done     <= 1'b1;
      zero_running <= 1'b0;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      rsp_valid[s] <= 1'b0;
      rsp[s]       <= '0;
      if (!hold_acks && ack_q[s].size() != 0 && ack_q[s][0].due <= now + 1) begin
        rsp_valid[s]  <= 1'b1;
        rsp[s].dst    <= SRC_STASH;
        rsp[s].last   <= 1'b1;
        rsp[s].rd_tag <= ack_q[s][0].rd_tag;
        rsp[s].wr_tag <= ack_q[s][0].wr_tag;
        rsp[s].resp   <= RESP_OKAY;
      end
    end
  end

  // ------------------------------------------------------------------
  // Monitor: checks every handshake against the reference
  // ------------------------------------------------------------------

  req_flit_t first_half;
  bit        reset_seen = 0;

  always @(posedge clk) begin
    int refuse;
    logic [31:0] value;
    bit check_value;
    reg_acc_t write_acc;
    bit apply;
    bit zero_done_now;
    now++;
    apply = 0;
    zero_done_now = 0;
    if (!rst_n) begin
      // Flops start random and are reset at the first edge
      if (reset_seen && (tready || flit_valid || cmd_valid)) fail("ready or valid high in reset");
      reset_seen = 1;
    end else begin
      // Register accesses
      if (acc_valid) begin
        if (!acc_ready) fail("register window inserted a wait state");
        expect_access(acc, refuse, value, check_value);
        if (poll_cycle) begin
          if (acc_err) fail("STASH_PROD read refused");
          if (int'(acc_rdata) > mod16(done_count) && done_count < PTR_MOD) begin
            fail($sformatf("STASH_PROD %0d ahead of %0d acknowledged records", acc_rdata, done_count
                 ));
          end
          if (int'(acc_rdata) < prod_floor(now)) begin
            fail($sformatf("STASH_PROD %0d behind %0d records due", acc_rdata, prod_floor(now)));
          end
          if (int'(acc_rdata) < prod_seen) fail("STASH_PROD went back");
          if (int'(acc_rdata) != prod_seen && done_count > 0) begin
            for (int k = prod_seen; k < int'(acc_rdata); k++) begin
              if (now - turn_cycle[k] > max_prod_lag) max_prod_lag = int'(now - turn_cycle[k]);
            end
          end
          prod_seen = int'(acc_rdata);
        end else begin
          if (refuse != -1 && acc_err != refuse[0]) begin
            fail($sformatf(
                 "%s of %08h/%h at %03h: %s, expected %s",
                 acc.write ? "write" : "read",
                 acc.wdata,
                 acc.strb,
                 acc.addr,
                 acc_err ? "refused" : "accepted",
                 refuse ? "refused" : "accepted"
                 ));
          end
          if (!acc.write && check_value && acc_rdata != value) begin
            fail($sformatf("read of %03h gave %08h, expected %08h", acc.addr, acc_rdata, value));
          end
          if (acc.write && acc_err === 1'b0) begin
            write_acc = acc;
            apply = 1;
          end
          req_rdata = acc_rdata;
          req_err   = acc_err;
          req_done  = 1;
        end
      end

      // Stream
      if (tready && !top_en) fail("stash_tready high before top_stash_en");
      if (tready && ref_zero_wait) fail("stash_tready high while the ring is being zeroed");
      if (ring_ready != (ref_en && !ref_zero_wait)) fail("STATUS.STASH_READY wrong");
      if (ring_en != ref_en || int'(ring_part) != ref_part) fail("ring enable or part wrong");
      if (tvalid && tready) begin
        beats_taken++;
        if (beats_in == 0) first_beat_cycle = now;
        last_beat_cycle = now;
        beats_in++;
        frame_beat(tdata, tlast);
      end

      // Flits
      if (flit_valid && flit_ready) begin
        flits_seen++;
        if (exp_q.size() == 0) begin
          fail($sformatf("unexpected flit to line %h", flit.hdr.la));
        end else begin
          exp_flit_t e;
          ack_job_t  job;
          e = exp_q.pop_front();
          if (flit.hdr.kind != OP_STASH || flit.hdr.la != LA_W'(e.la) ||
              int'(flit.hdr.part) != e.part || flit.half != e.half || flit.last != e.half ||
              flit.data != e.data || flit.strb != '1 || !flit.hdr.full ||
              int'(flit_slice) != slice_ref(
                  e.la
              )) begin
            fail($sformatf(
                 "flit %0d: line %h half %0d part %0d slice %0d, expected line %h half %0d part %0d slice %0d%s",
                 flits_seen,
                 flit.hdr.la,
                 flit.half,
                 flit.hdr.part,
                 flit_slice,
                 e.la,
                 e.half,
                 e.part,
                 slice_ref(
                     e.la
                 ),
                 flit.data != e.data ? ", data differs" : ""
                 ));
          end
          if (!e.half) begin
            first_half = flit;
          end else begin
            if (flit.hdr != first_half.hdr) fail("second flit header differs from the first");
            job.due    = now + longint'($urandom_range(ack_max, ack_min));
            job.rd_tag = flit.hdr.rd_tag;
            job.wr_tag = flit.hdr.wr_tag;
            job.record = e.record;
            job.line   = int'(e.la & 1);
            ack_q[slice_ref(e.la)].push_back(job);
          end
        end
      end

      // Acknowledgements leave the slices
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (rsp_valid[s]) begin
          ack_job_t j;
          j = ack_q[s].pop_front();
          if (j.line == 0) ack_cycle0[j.record] = now;
          else ack_cycle1[j.record] = now;
        end
      end
      while (done_count < ref_issued && record_acked(
          done_count
      )) begin
        longint c;
        c = (ack_cycle0[done_count] > ack_cycle1[done_count]) ? ack_cycle0[done_count] :
            ack_cycle1[done_count];
        if (done_count > 0 && turn_cycle[done_count-1] + 1 > c) c = turn_cycle[done_count-1] + 1;
        turn_cycle[done_count] = c;
        done_count++;
        records_done_total++;
      end

      // Zeroing command
      if (cmd_valid && cmd_ready) begin
        zero_cmds++;
        if (!ref_zero_wait || zero_running) fail("zeroing command not expected");
        if (cmd.op != MNT_ZERO || !cmd.by_range || int'(cmd.part) != ref_cmd_part ||
            longint'(cmd.start_la) != ref_cmd_start || longint'(cmd.end_la) != ref_cmd_end) begin
          fail($sformatf(
               "zeroing command op %0d range %0d part %0d [%h, %h), expected part %0d [%h, %h)",
               cmd.op,
               cmd.by_range,
               cmd.part,
               cmd.start_la,
               cmd.end_la,
               ref_cmd_part,
               ref_cmd_start,
               ref_cmd_end
               ));
        end
        cmd_accept_cycle = now;
        zero_running = 1;
      end
      if (cmd_done) begin
        zero_done_now   = 1;
        zero_done_cycle = now;
      end

      // Interrupt pulses
      drop_pulses += drop_pulse;
      malformed_pulses += malformed_pulse;

      // Effects at the clock edge
      if (apply) apply_write(write_acc);
      if (zero_done_now) ref_zero_wait = 0;
    end
  end

  // ------------------------------------------------------------------
  // Stream driver
  // ------------------------------------------------------------------

  bit stream_stop = 0;
  int stream_epoch = 0;
  int packets_sent = 0;

  // Send one packet of the given length; gives up on reset or stop. Drive the
  // stream with blocking assignments at the falling edge, because two
  // nonblocking writes of one task in a time step land out of order in Verilator.
  task automatic send_packet(input int beats, input int gap);
    int taken;
    int epoch;
    epoch = stream_epoch;
    for (int b = 0; b < beats; b++) begin
      if (!rst_n || stream_stop) begin
        tvalid = 1'b0;
        return;
      end
      if (gap > 0) begin
        tvalid = 1'b0;
        repeat (gap) @(negedge clk);
      end
      // A reset during the gap ends the packet
      if (epoch != stream_epoch) return;
      tvalid = 1'b1;
      tdata  = {8{$urandom()}};
      tlast  = (b == beats - 1);
      // The monitor counts the handshake, so driver and reference agree on it
      taken  = beats_taken;
      wait (beats_taken != taken || !rst_n || stream_stop);
      @(negedge clk);
      if (epoch != stream_epoch) return;
      tvalid = 1'b0;
      tlast = 1'b0;
      gap = ($urandom_range(99) < gap_pct) ? $urandom_range(3, 1) : 0;
    end
    packets_sent++;
  endtask

  // Packets of random lengths: mostly four beats, some short and long
  task automatic send_packets(input int count, input int malformed_pct);
    int len;
    for (int i = 0; i < count && rst_n && !stream_stop; i++) begin
      len = 4;
      if ($urandom_range(99) < malformed_pct) begin
        len = ($urandom_range(1) == 0) ? $urandom_range(3, 1) : $urandom_range(9, 5);
      end
      send_packet(len, ($urandom_range(99) < gap_pct) ? $urandom_range(4, 1) : 0);
    end
  endtask

  // ------------------------------------------------------------------
  // Sequences
  // ------------------------------------------------------------------

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset();
    rst_n  = 1'b0;
    top_en = 1'b0;
    tvalid = 1'b0;
    tlast  = 1'b0;
    stream_epoch++;
    zero_running = 0;
    beats_in = 0;
    reset_ref();
    cycles(2);
    rst_n = 1'b1;
    cycles(1);
  endtask

  task automatic configure(input longint unsigned base_addr, input int size, input int part);
    reg_write_ok(A_BASE_LO, 32'(base_addr));
    reg_write_ok(A_BASE_HI, 32'(base_addr >> 32));
    reg_write_ok(A_SIZE, 32'(size));
    reg_write_ok(A_CTRL, 32'(part << 4));
  endtask

  task automatic enable(input int part);
    reg_write_ok(A_CTRL, 32'(part << 4) | 32'h1);
  endtask

  task automatic disable_ring();
    reg_write_ok(A_CTRL, 32'(ref_part << 4));
  endtask

  // Wait for the zeroing to end
  task automatic wait_ready();
    int n;
    n = 0;
    while (ref_zero_wait && n < 10000) begin
      cycles(1);
      n++;
    end
    if (ref_zero_wait) fail("ring zeroing never completed");
  endtask

  // Wait until every accepted record has reached STASH_PROD
  task automatic wait_drain();
    int n;
    n = 0;
    while ((exp_q.size() != 0 || prod_seen != ref_issued || ref_open) && n < 20000) begin
      cycles(1);
      n++;
    end
    if (exp_q.size() != 0 || prod_seen != ref_issued) begin
      fail($sformatf(
           "ring did not drain: %0d flits left, PROD %0d of %0d records",
           exp_q.size(),
           prod_seen,
           ref_issued
           ));
    end
    cycles(2);
  endtask

  // Consumer: free every record up to the producer pointer
  task automatic consume_all();
    logic [31:0] prod;
    reg_read(A_PROD, prod);
    reg_write_ok(A_CONS, prod);
  endtask

  task automatic check_counters();
    logic [31:0] value;
    cycles(3);
    reg_read(A_DROP, value);
    if (int'(value) != ref_drop) fail($sformatf("STASH_DROP %0d, expected %0d", value, ref_drop));
    reg_read(A_MALFORMED, value);
    if (int'(value) != ref_malformed) begin
      fail($sformatf("STASH_MALFORMED %0d, expected %0d", value, ref_malformed));
    end
    if (drop_pulses != ref_drop)
      fail($sformatf("%0d drop pulses for %0d drops", drop_pulses, ref_drop));
    if (malformed_pulses != ref_malformed) begin
      fail($sformatf("%0d malformed pulses for %0d packets", malformed_pulses, ref_malformed));
    end
  endtask

  // Bring the engine up with a ring ready to take records
  task automatic start_up(input longint unsigned base_addr, input int size, input int part);
    do_reset();
    top_en = 1'b1;
    configure(base_addr, size, part);
    enable(part);
    wait_ready();
    $display("[%0d] ring of %0d records at %h ready in partition %0d", now, 1 << size, base_addr,
             part);
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  // Four-beat records into a large ring
  task automatic test_basic();
    $display("[%0d] basic: 200 records into a ring of 256", now);
    start_up(64'h12_3456_7880, 8, 3);
    send_packets(200, 0);
    wait_drain();
    if (prod_seen != 200) fail($sformatf("PROD %0d after 200 records", prod_seen));
    check_counters();
  endtask

  // Short and long packets are padded and cut
  task automatic test_framing();
    int lengths[] = '{1, 2, 3, 4, 5, 6, 9, 4, 1, 4, 3, 7};
    $display("[%0d] framing: packets of 1 to 9 beats", now);
    start_up(64'h00_0000_1000, 6, 1);
    foreach (lengths[i]) send_packet(lengths[i], 0);
    gap_pct = 30;
    foreach (lengths[i]) send_packet(lengths[i], $urandom_range(2));
    wait_drain();
    check_counters();
    if (ref_malformed != 18)
      fail($sformatf("%0d malformed packets counted by the reference", ref_malformed));
  endtask

  // A small ring fills, drops, and takes records again once consumed
  task automatic test_full();
    logic [31:0] value;
    $display("[%0d] full: ring of 4 records with a stalled consumer", now);
    start_up(64'h80_0000_0000 - 64'd512, 2, 5);
    send_packets(10, 0);
    wait_drain();
    if (ref_drop != 6 || prod_seen != 4)
      fail($sformatf("%0d drops and PROD %0d, expected 6 and 4", ref_drop, prod_seen));
    consume_all();
    send_packets(6, 0);
    wait_drain();
    if (ref_drop != 8 || prod_seen != 8)
      fail($sformatf("%0d drops and PROD %0d, expected 8 and 8", ref_drop, prod_seen));
    // Free two entries only; two records fit, then drops again
    reg_write_ok(A_CONS, 32'd6);
    send_packets(4, 0);
    wait_drain();
    if (ref_drop != 10 || prod_seen != 10) fail("partial consume");
    reg_read(A_PROD, value);
    check_counters();
  endtask

  // Consumer pointer refusals (design review row 8)
  task automatic test_cons();
    $display("[%0d] cons: stale, future and wrapped consumer values", now);
    start_up(64'h01_0000_0000, 3, 2);
    send_packets(6, 0);
    wait_drain();
    reg_write_refused(A_CONS, 32'd7, "CONS beyond PROD");
    reg_write_refused(A_CONS, 32'hFFFF, "CONS behind itself");
    reg_write_ok(A_CONS, 32'd3);
    reg_write_refused(A_CONS, 32'd2, "stale CONS");
    reg_write_ok(A_CONS, 32'd3);
    reg_write_ok(A_CONS, 32'd6);
    reg_write_refused(A_CONS, 32'd0, "CONS written back to zero");
    // The ring holds 8: eight more records are taken, then two drop
    send_packets(10, 0);
    wait_drain();
    if (prod_seen != 14 || ref_drop != 2)
      fail($sformatf("PROD %0d and %0d drops, expected 14 and 2", prod_seen, ref_drop));
    // Strobes: only the low byte of CONS changes
    reg_access_strobed(A_CONS, 32'h0000_FF0E, 4'b0001);
    if (ref_cons != 14) fail("strobed CONS write");
    // Writes while the ring is disabled are checked the same way
    disable_ring();
    reg_write_refused(A_CONS, 32'd15, "CONS beyond PROD with the ring disabled");
    reg_write_ok(A_CONS, 32'd14);
    check_counters();
  endtask

  task automatic reg_access_strobed(input logic [11:0] addr, input logic [31:0] data,
                                    input logic [3:0] strb);
    logic [31:0] rdata;
    bit err;
    reg_access(1, addr, data, strb, rdata, err);
  endtask

  // Register refusals of STASH_CTRL, STASH_BASE and STASH_SIZE
  task automatic test_regs();
    logic [31:0] value;
    bit err;
    $display("[%0d] regs: reset values, strobes and refusals", now);
    do_reset();
    top_en = 1'b1;
    reg_read(A_CTRL, value);
    reg_read(A_SIZE, value);
    if (value != 1) fail("STASH_SIZE reset value");
    for (int w = 8; w < 16; w++) begin
      reg_access(0, 12'h0C0 + 12'(4 * w), '0, '0, value, err);
      if (!err || value != 0) fail($sformatf("unmapped word %0d answered", w));
      reg_access(1, 12'h0C0 + 12'(4 * w), 32'hFFFF_FFFF, 4'hF, value, err);
      if (!err) fail($sformatf("write to unmapped word %0d accepted", w));
    end
    reg_write_refused(A_PROD, 32'h1, "STASH_PROD");
    reg_write_refused(A_DROP, 32'h1, "STASH_DROP");
    reg_write_refused(A_MALFORMED, 32'h1, "STASH_MALFORMED");
    reg_write_refused(A_SIZE, 32'd0, "N of 0");
    reg_write_refused(A_SIZE, 32'd15, "N of 15");
    reg_write_ok(A_SIZE, 32'hFFFF_FFF4);
    reg_write_ok(A_BASE_LO, 32'hFFFF_FFFF);
    reg_write_ok(A_BASE_HI, 32'hFFFF_FFFF);
    reg_read(A_BASE_LO, value);
    reg_read(A_BASE_HI, value);
    // A ring that ends past 2^40 cannot be enabled
    reg_write_refused(A_CTRL, 32'h1, "ring past 2^40");
    reg_write_ok(A_BASE_LO, 32'hFFF8_0000);
    reg_write_ok(A_SIZE, 32'd12);
    reg_write_ok(A_CTRL, 32'h11);
    hold_zero = 1;
    wait_cmd();
    // The zeroing of a ring that ends at 2^40 reaches the ring's last line
    if (ref_cmd_end != (64'd1 << LA_W)) fail("ring ending at 2^40 has the wrong range");
    // Changes while enabled
    reg_write_refused(A_CTRL, 32'h21, "PART change while enabled");
    reg_write_refused(A_BASE_LO, 32'h0, "BASE_LO while enabled");
    reg_write_refused(A_BASE_HI, 32'h0, "BASE_HI while enabled");
    reg_write_refused(A_SIZE, 32'd3, "SIZE while enabled");
    reg_write_ok(A_CTRL, 32'h11);
    // Disable while zeroing; enable refused until the zeroing ends
    reg_write_ok(A_CTRL, 32'h20);
    reg_write_refused(A_CTRL, 32'h21, "enable while the last zeroing runs");
    hold_zero = 0;
    cycles(zero_delay + 5);
    if (ref_zero_wait) fail("zeroing did not end");
    // Empty mask of the ring's partition
    way_mask[2] = '0;
    reg_write_refused(A_CTRL, 32'h21, "enable on an empty mask");
    way_mask[3] = '0;
    way_mask[2] = 16'h0100;
    reg_write_refused(A_CTRL, 32'h31, "enable moving to an empty mask");
    way_mask[3] = '1;
    reg_access(1, A_CTRL, 32'h0000_0021, 4'b0010, value, err);
    if (err) fail("strobed write without ENABLE refused");
    reg_write_ok(A_CTRL, 32'h21);
    wait_ready();
    way_mask = '1;
    check_counters();
  endtask

  task automatic wait_cmd();
    int n;
    n = 0;
    while (!zero_running && n < 1000) begin
      cycles(1);
      n++;
    end
    if (!zero_running) fail("no zeroing command");
  endtask

  // Enable zeroing holds the stream; records start right after it
  task automatic test_zero();
    int beats_before;
    $display("[%0d] zero: stream held during the ring zeroing", now);
    do_reset();
    top_en = 1'b1;
    configure(64'h00_0100_0000, 5, 4);
    hold_zero = 1;
    enable(4);
    fork
      send_packets(20, 0);
    join_none
    cycles(200);
    beats_before = beats_in;
    if (beats_before != 0) fail("beats accepted while the ring was being zeroed");
    if (zero_cmds != 1) fail("zeroing command not sent once");
    // Enable again while zeroing: already set, so nothing new happens
    reg_write_ok(A_CTRL, 32'h41);
    hold_zero = 0;
    wait (packets_sent == 20);
    wait_drain();
    if (beats_in == 0 || first_beat_cycle > zero_done_cycle + 2) begin
      fail($sformatf("first beat at %0d, zeroing done at %0d", first_beat_cycle, zero_done_cycle));
    end
    check_counters();
  endtask

  // Disable in the middle of a record: it completes, later records drop
  task automatic test_disable();
    $display("[%0d] disable: ring disabled inside records", now);
    start_up(64'h00_0000_4000, 4, 0);
    for (int round = 0; round < 6; round++) begin
      fork
        send_packet(round == 3 ? 2 : 4, 0);
        begin
          wait (ref_open);
          cycles(round % 3);
          disable_ring();
        end
      join
      send_packets(3, 0);
      wait_drain();
      // Enabling again is refused while a record is being written
      if (round == 2) begin
        hold_acks = 1;
        enable(0);
        wait_ready();
        send_packet(4, 0);
        cycles(40);
        disable_ring();
        reg_write_refused(A_CTRL, 32'h01, "enable with a record in flight");
        hold_acks = 0;
        wait_drain();
      end
      consume_all();
      enable(0);
      wait_ready();
    end
    check_counters();
  endtask

  // Reset in the middle of the stream, then run on
  task automatic test_reset();
    $display("[%0d] reset: reset in mid-stream", now);
    for (int round = 0; round < 4; round++) begin
      start_up(64'h00_2000_0000 + 64'(round) * 64'h1_0000, 5, round);
      fork
        send_packets(1000, 10);
      join_none
      cycles($urandom_range(300, 30) + round);
      stream_stop = 1;
      stream_epoch++;
      rst_n  = 1'b0;
      top_en = 1'b0;
      cycles(1);
      stream_stop = 0;
    end
    start_up(64'h00_2000_0000, 5, 1);
    send_packets(100, 10);
    consume_all();
    wait_drain();
    check_counters();
  endtask

  // Hold a beat through the walk and expect it taken in the walk's first cycle
  task automatic beat_at_walk_end(logic [DATA_W-1:0] data, int wait_cycles, string message);
    tvalid = 1'b1;
    tdata  = data;
    tlast  = 1'b0;
    cycles(wait_cycles);
    if (beats_in != 0) fail("beat taken before top_stash_en");
    @(negedge clk);
    top_en = 1'b1;
    @(posedge clk);
    #1;
    if (beats_in != 1) fail(message);
    @(negedge clk);
    tvalid = 1'b0;
  endtask

  // A transfer in the first cycle after the walk is accepted
  task automatic test_first_cycle();
    $display("[%0d] first cycle: transfers at the end of the reset walk", now);
    // Ring disabled: the first packet is accepted and dropped
    do_reset();
    beat_at_walk_end({8{32'hABCD_0123}}, 20, "beat not taken in the first cycle of top_stash_en");
    send_packet(3, 0);
    if (ref_drop != 1) fail("first packet not dropped with the ring disabled");

    // Ring enabled during the walk and zeroed before it ends
    do_reset();
    configure(64'h00_0000_8000, 3, 6);
    enable(6);
    wait_ready();
    beat_at_walk_end({8{32'h5555_AAAA}}, 10, "beat of an enabled ring not taken in the first cycle");
    send_packet(3, 0);
    wait_drain();
    if (prod_seen != 1) fail("first record not written");
    check_counters();
  endtask

  // Random mix: lengths, gaps, backpressure, consumer, disables
  task automatic test_random(input int rounds);
    logic [31:0] value;
    $display("[%0d] random: %0d rounds", now, rounds);
    start_up(64'h3F_FFFF_0000, 3, 7);
    for (int round = 0; round < rounds; round++) begin
      fork
        send_packets($urandom_range(60, 5), 15);
        begin
          // Consumer frees records now and then
          repeat ($urandom_range(
              8, 1
          )) begin
            cycles($urandom_range(60, 5));
            reg_read(A_PROD, value);
            reg_write_ok(A_CONS, 32'(ref_cons + $urandom_range(mod16(longint'(value) - ref_cons))));
          end
        end
      join
      if ($urandom_range(3) == 0) begin
        disable_ring();
        send_packets($urandom_range(5), 15);
        wait_drain();
        consume_all();
        if ($urandom_range(1)) begin
          reg_write_ok(A_SIZE, 32'($urandom_range(6, 1)));
          reg_write_ok(A_BASE_LO, $urandom() & 32'hFFFF_FF80);
          reg_write_ok(A_BASE_HI, 32'($urandom_range(255)));
        end
        way_mask[round%8] = 16'h8000;
        reg_write_ok(A_CTRL, 32'((round % 8) << 4) | 32'h1);
        wait_ready();
      end
    end
    wait_drain();
    check_counters();
  endtask

  // Acknowledgements held back: the stream waits, and every record lands in order
  task automatic test_held_acks();
    int taken;
    $display("[%0d] held acknowledgements: 40 records while the slices answer nothing", now);
    start_up(64'h00_0000_0000, 7, 2);
    hold_acks = 1;
    fork
      send_packets(40, 0);
    join_none
    cycles(400);
    taken = ref_issued;
    $display("[%0d] %0d records taken with no acknowledgement", now, taken);
    if (taken == 0 || taken == 40) fail("the engine did not hold the stream");
    if (prod_seen != 0) fail("STASH_PROD moved with no acknowledgement");
    hold_acks = 0;
    wait (packets_sent == 40);
    wait_drain();
    if (prod_seen != 40) fail($sformatf("PROD %0d after 40 records", prod_seen));
    check_counters();
  endtask

  // Full rate: four-beat packets back to back with no backpressure
  task automatic test_rate();
    longint span;
    $display("[%0d] rate: back-to-back records, acknowledgements after %0d to %0d cycles", now,
             ack_min, ack_max);
    start_up(64'h00_4000_0000, 14, 0);
    beats_in = 0;
    for (int i = 0; i < 1500; i++) send_packet(4, 0);
    span = last_beat_cycle - first_beat_cycle + 1;
    $display("[%0d] rate: %0d beats in %0d cycles, %0.3f beats a cycle", now, beats_in, span,
             real'(beats_in) / real'(span));
    if (beats_in != 6000 || span != beats_in) fail("the stream did not run at one beat a cycle");
    wait_drain();
    if (ref_drop != 0) fail("records dropped with room in the ring");
    check_counters();
  endtask

  // ------------------------------------------------------------------
  // Main
  // ------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("flit_stall=%d", flit_stall_pct)) flit_stall_pct = 20;
    if (!$value$plusargs("ack_min=%d", ack_min)) ack_min = 10;
    if (!$value$plusargs("ack_max=%d", ack_max)) ack_max = 30;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 10;
    if (!$value$plusargs("cmd_stall=%d", cmd_stall_pct)) cmd_stall_pct = 30;
    if (!$value$plusargs("zero_delay=%d", zero_delay)) zero_delay = 40;
    max_prod_lag = 0;
    reset_ref();
    $display("tb_stash: test %s", test_name);
    case (test_name)
      "basic": test_basic();
      "framing": test_framing();
      "full": test_full();
      "cons": test_cons();
      "regs": test_regs();
      "zero": test_zero();
      "disable": test_disable();
      "reset": test_reset();
      "first_cycle": test_first_cycle();
      "random": test_random(40);
      "rate": test_rate();
      "held_acks": test_held_acks();
      default: fail($sformatf("no test named %s", test_name));
    endcase
    $display(
        "[%0d] %0d flits, %0d records through STASH_PROD, %0d drops, %0d malformed, PROD lag at most %0d cycles",
        now, flits_seen, records_done_total, ref_drop, ref_malformed, max_prod_lag);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

endmodule
