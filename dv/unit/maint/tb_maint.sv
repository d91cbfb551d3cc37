// Maintenance controller unit testbench

module tb_maint;
  import frb_pkg::*;

  localparam int SETS = SETS_FULL;
  localparam int SET_W = $clog2(SETS);
  localparam int NUM_ORG = NUM_MNT_ORG + 1;
  localparam int ORG_SW = NUM_MNT_ORG;
  localparam int STALL_LIMIT = 20000;
  localparam longint MAX_CYCLES = 3_000_000;
  localparam longint LA_TOP = (64'd1 << LA_W) - 1;
  localparam int EMPTY_LIMIT = 4;

  // One command and what the specification says about it
  class cmd_c;
    int                       serial;
    int                       org;
    maint_cmd_t               cmd;
    longint                   offer;
    longint                   start_ref;
    bit                       empty;
    int                       expect_ops    [NUM_SLICES];
    int                       got_ops       [NUM_SLICES];
    bit                       seen[longint];
    bit                       had_err;
    logic       [NUM_WBB-1:0] snap          [NUM_SLICES];

    // Count the lines or ways each slice must see
    function void build();
      empty = cmd.by_range && (cmd.end_la <= cmd.start_la);
      for (int s = 0; s < NUM_SLICES; s++) begin
        expect_ops[s] = cmd.by_range ? 0 : SETS * NUM_WAYS;
        got_ops[s] = 0;
      end
      if (cmd.by_range && !empty) begin
        for (longint la = longint'(cmd.start_la); la < longint'(cmd.end_la); la++) begin
          expect_ops[slice_of(LA_W'(la))]++;
        end
      end
    endfunction

    function int total_expected();
      int sum = 0;
      foreach (expect_ops[s]) sum += expect_ops[s];
      return sum;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic top_mnt_en = 1'b0;
  always #5 clk = ~clk;

  logic       [NUM_MNT_ORG-1:0]              org_valid;
  logic       [NUM_MNT_ORG-1:0]              org_ready;
  maint_cmd_t [NUM_MNT_ORG-1:0]              org_cmd;
  logic       [NUM_MNT_ORG-1:0]              org_done;
  logic       [ NUM_SLICES-1:0]              req_valid;
  logic       [ NUM_SLICES-1:0]              req_ready;
  req_flit_t  [ NUM_SLICES-1:0]              req_flit;
  logic       [ NUM_SLICES-1:0]              rsp_valid;
  rsp_t       [ NUM_SLICES-1:0]              rsp;
  logic       [ NUM_SLICES-1:0][NUM_WBB-1:0] wbb_busy;
  logic                                      acc_valid;
  reg_acc_t                                  acc;
  logic                                      acc_ready;
  logic       [ APB_DATA_W-1:0]              acc_rdata;
  logic                                      acc_err;
  logic                                      busy;
  logic                                      regs_done;

  frb_maint #(
      .SETS(SETS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .top_mnt_en        (top_mnt_en),
      .org_mnt_cmd_valid (org_valid),
      .mnt_org_cmd_ready (org_ready),
      .org_mnt_cmd       (org_cmd),
      .mnt_org_cmd_done  (org_done),
      .mnt_slc_req_valid (req_valid),
      .slc_mnt_req_ready (req_ready),
      .mnt_slc_req_flit  (req_flit),
      .slc_mnt_rsp_valid (rsp_valid),
      .slc_mnt_rsp       (rsp),
      .slc_mnt_wbb_busy  (wbb_busy),
      .regs_mnt_acc_valid(acc_valid),
      .regs_mnt_acc      (acc),
      .mnt_regs_acc_ready(acc_ready),
      .mnt_regs_acc_rdata(acc_rdata),
      .mnt_regs_acc_err  (acc_err),
      .mnt_regs_busy     (busy),
      .mnt_regs_done     (regs_done)
  );

  // Knobs
  string  test_name;
  int     num_cmds;
  int     stall_pct;
  int     max_delay;
  int     err_pct;
  int     wbb_pct;
  int     wbb_hold;
  int     part_pct;

  // Scoreboard
  int     errors;
  longint cycle;
  longint last_progress;
  int     serial;
  int     issued_cmds;
  int     done_cmds;
  cmd_c   open_cmds         [         $];
  cmd_c   cur;
  cmd_c   org_open          [   NUM_ORG];
  longint last_done_cycle;
  longint enable_cycle;
  bit     sw_err_expect;
  bit     sw_open_at_access;

  // Slice stand-ins
  longint ack_at            [NUM_SLICES] [      $];
  bit     ack_err           [NUM_SLICES] [      $];
  longint last_ack          [NUM_SLICES];
  int     wbb_left          [NUM_SLICES] [NUM_WBB];
  longint first_issue       [NUM_SLICES];
  longint last_issue        [NUM_SLICES];
  int     issue_count       [NUM_SLICES];

  function automatic int chance(int pct);
    return ($urandom_range(99) < pct) ? 1 : 0;
  endfunction

  // Count a failure, and end a run that keeps failing
  task automatic fail(string msg);
    errors++;
    $error("tb_maint: cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "tb_maint: stopping after %0d errors", errors);
    end
  endtask

  // Forget everything in flight, as a reset does
  task automatic clear_scoreboard();
    open_cmds.delete();
    cur = null;
    for (int o = 0; o < NUM_ORG; o++) org_open[o] = null;
    for (int s = 0; s < NUM_SLICES; s++) begin
      ack_at[s].delete();
      ack_err[s].delete();
      last_ack[s] = 0;
      for (int e = 0; e < NUM_WBB; e++) wbb_left[s][e] = 0;
    end
    sw_err_expect = 1'b0;
  endtask

  // Queue a command under its origin's name
  function automatic cmd_c record_offer(int org, maint_cmd_t cmd);
    cmd_c c;
    c = new();
    c.serial = serial++;
    c.org = org;
    c.cmd = cmd;
    c.offer = cycle;
    c.build();
    for (int s = 0; s < NUM_SLICES; s++) c.snap[s] = wbb_busy[s];
    open_cmds.push_back(c);
    org_open[org] = c;
    issued_cmds++;
    return c;
  endfunction

  // The command now starting must be among the oldest open ones
  task automatic start_cmd(cmd_c c, string why);
    longint oldest = 64'h7fff_ffff_ffff_ffff;
    foreach (open_cmds[i]) begin
      if (open_cmds[i].offer < oldest) oldest = open_cmds[i].offer;
    end
    if (cur != null) begin
      fail($sformatf("command %0d starts (%s) while command %0d runs", c.serial, why, cur.serial));
    end
    if (c.offer != oldest) begin
      fail($sformatf(
           "command %0d of origin %0d offered at %0d starts before one offered at %0d",
           c.serial,
           c.org,
           c.offer,
           oldest
           ));
    end
    cur = c;
    c.start_ref = cycle;
  endtask

  // Check one op against the running command
  task automatic check_op(int s, req_flit_t flit);
    maint_arg_t arg;
    longint la;
    longint key;
    arg = maint_arg_t'(flit.hdr.arg);
    la  = longint'(flit.hdr.la);
    if (cur == null) begin
      if ((org_open[ORG_SW] != null) && (open_cmds.size() != 0)) begin
        start_cmd(org_open[ORG_SW], "first op");
      end else begin
        fail($sformatf("op on slice %0d with no command open", s));
        return;
      end
    end
    if (flit.hdr.kind != OP_MAINT || !flit.last || flit.half) fail("op is not a one-flit MAINT");
    if (flit.hdr.part != cur.cmd.part) fail("op carries the wrong partition");
    if (arg.op != cur.cmd.op) fail("op carries the wrong operation");
    if (arg.by_way != !cur.cmd.by_range) fail("op carries the wrong scope");
    if (slice_of(flit.hdr.la) != SLICE_W'(s)) fail($sformatf("line %h sent to slice %0d", la, s));
    if (cur.cmd.by_range) begin
      if ((la < longint'(cur.cmd.start_la)) || (la >= longint'(cur.cmd.end_la))) begin
        fail($sformatf("line %h outside [%h, %h)", la, cur.cmd.start_la, cur.cmd.end_la));
      end
      key = la;
    end else begin
      key = (longint'(s) << 40) | (longint'(flit.hdr.la[SET_W+1:2]) << WAY_W) | longint'(arg.way);
    end
    if (cur.seen.exists(key)) begin
      fail($sformatf("slice %0d op on key %h issued twice", s, key));
    end
    cur.seen[key] = 1'b1;
    cur.got_ops[s]++;
  endtask

  // Check a completion against the rule and the order
  task automatic complete(int org);
    cmd_c c;
    c = org_open[org];
    if (c == null) begin
      fail($sformatf("done for origin %0d with no command open", org));
      return;
    end
    if (cur == null) begin
      start_cmd(c, "done");
    end
    if (cur != c) begin
      fail($sformatf(
           "done for origin %0d while command %0d of origin %0d runs", org, cur.serial, cur.org));
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (c.got_ops[s] != c.expect_ops[s]) begin
        fail($sformatf(
             "command %0d done with %0d of %0d ops on slice %0d",
             c.serial,
             c.got_ops[s],
             c.expect_ops[s],
             s
             ));
      end
      if (ack_at[s].size() != 0) begin
        fail($sformatf(
             "command %0d done with %0d ops unacknowledged on slice %0d",
             c.serial,
             ack_at[s].size(),
             s
             ));
      end
      // An empty range touches no line and waits for nothing
      if (!c.empty && (c.snap[s] != '0)) begin
        fail($sformatf(
             "command %0d done before slice %0d write-back entries %b drained",
             c.serial,
             s,
             c.snap[s]
             ));
      end
    end
    // Software has no handshake, so an empty command is timed from when it is first in line
    if (c.empty) begin
      longint ref_cycle;
      ref_cycle = c.start_ref;
      if (org == ORG_SW) begin
        ref_cycle = c.offer;
        if (last_done_cycle > ref_cycle) ref_cycle = last_done_cycle;
        if (enable_cycle > ref_cycle) ref_cycle = enable_cycle;
      end
      if (cycle - ref_cycle > EMPTY_LIMIT) begin
        fail($sformatf("empty command %0d took %0d cycles", c.serial, cycle - ref_cycle));
      end
    end
    if (org == ORG_SW) sw_err_expect = c.had_err;
    foreach (open_cmds[i]) begin
      if (open_cmds[i] == c) begin
        open_cmds.delete(i);
        break;
      end
    end
    org_open[org] = null;
    cur = null;
    done_cmds++;
    if (done_cmds % 10 == 0) begin
      $display("tb_maint: %0d commands completed at cycle %0d, %0d ops", done_cmds, cycle,
               issue_count.sum());
    end
    last_done_cycle = cycle;
    last_progress   = cycle;
  endtask

  // Observe the ports at each edge
  always @(posedge clk) begin
    bit exp_busy;
    if (rst_n) begin
      // Busy while anything offered before this cycle is open
      exp_busy = 1'b0;
      foreach (open_cmds[i]) begin
        if (open_cmds[i].offer < cycle) exp_busy = 1'b1;
      end
      if (busy != exp_busy)
        fail($sformatf("STATUS.MAINT_BUSY is %0d, expected %0d", busy, exp_busy));

      for (int o = 0; o < NUM_MNT_ORG; o++) begin
        if (org_valid[o] && org_ready[o]) begin
          if (org_open[o] == null) fail($sformatf("origin %0d accepted with nothing offered", o));
          else start_cmd(org_open[o], "accepted");
        end
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (req_valid[s] && !top_mnt_en) fail("op before the reset walk ended");
        if (req_valid[s] && req_ready[s]) begin
          longint when;
          check_op(s, req_flit[s]);
          when = cycle + 1 + longint'($urandom_range(max_delay));
          if (when <= last_ack[s]) when = last_ack[s] + 1;
          ack_at[s].push_back(when);
          last_ack[s] = when;
          ack_err[s].push_back(
              (cur != null) && cur.cmd.by_range && (cur.cmd.op == MNT_ZERO) && chance(err_pct));
          if (issue_count[s] == 0) first_issue[s] = cycle;
          last_issue[s] = cycle;
          issue_count[s]++;
          last_progress = cycle;
        end
        // Snapshot the entries at each acknowledgement, and see them drain
        foreach (open_cmds[i]) begin
          open_cmds[i].snap[s] &= wbb_busy[s];
        end
        if (rsp_valid[s]) begin
          if (cur == null) begin
            fail($sformatf("acknowledgement on slice %0d with no command running", s));
          end else begin
            if (rsp[s].resp == RESP_SLVERR) cur.had_err = 1'b1;
            cur.snap[s] = wbb_busy[s];
          end
          last_progress = cycle;
        end
      end
      for (int o = 0; o < NUM_MNT_ORG; o++) begin
        if (org_done[o]) complete(o);
      end
      if (regs_done) complete(ORG_SW);
    end
    cycle++;
  end

  // Drive ready, acknowledgements and write-back entries
  always @(negedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      req_ready[s] = rst_n && !chance(stall_pct);
      rsp_valid[s] = 1'b0;
      rsp[s] = '0;
      if (rst_n && (ack_at[s].size() != 0) && (ack_at[s][0] <= cycle)) begin
        void'(ack_at[s].pop_front());
        rsp_valid[s] = 1'b1;
        rsp[s].dst   = SRC_MAINT;
        rsp[s].last  = 1'b1;
        rsp[s].resp  = ack_err[s].pop_front() ? RESP_SLVERR : RESP_OKAY;
      end
      for (int e = 0; e < NUM_WBB; e++) begin
        if (wbb_left[s][e] > 0) begin
          wbb_left[s][e]--;
        end else if (rst_n && chance(wbb_pct)) begin
          wbb_left[s][e] = 1 + $urandom_range(wbb_hold);
        end
        wbb_busy[s][e] = rst_n && (wbb_left[s][e] > 0);
      end
    end
  end

  // Register access in one access-phase cycle
  task automatic reg_acc(input bit write, input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    acc_valid = 1'b1;
    acc.write = write;
    acc.addr  = addr;
    acc.wdata = data;
    acc.strb  = write ? strb : 4'h0;
    #1;
    rdata = acc_rdata;
    err = acc_err;
    sw_open_at_access = (org_open[ORG_SW] != null);
    if (!acc_ready) fail("register window inserted a wait state");
    if (write && !err && (addr[11:2] == REG_MAINT_CMD[11:2]) && strb[3] && data[31]) begin
      void'(record_offer(ORG_SW, sw_cmd_of(sw_shadow_cmd(data, strb))));
    end
    if (write && !err) sw_shadow_write(addr, data, strb);
    @(posedge clk);
    @(negedge clk);
    acc_valid = 1'b0;
    acc = '0;
  endtask

  // Shadow of the software registers, kept from the register descriptions
  logic [31:0] shadow[6];

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] v;
    for (int b = 0; b < 4; b++) v[b*8+:8] = strb[b] ? data[b*8+:8] : old[b*8+:8];
    return v;
  endfunction

  function automatic logic [31:0] sw_shadow_cmd(logic [31:0] data, logic [3:0] strb);
    return merge(shadow[0], data, strb) & 32'h0000_0713;
  endfunction

  function automatic maint_cmd_t sw_cmd_of(logic [31:0] cmd_word);
    maint_cmd_t c;
    c.op = maint_op_e'(cmd_word[1:0]);
    c.by_range = cmd_word[4];
    c.part = cmd_word[10:8];
    c.start_la = {shadow[2][7:0], shadow[1][31:6]};
    // Bit 8 of MAINT_END_HI is address bit 40: the end is then 2^40
    c.end_la = shadow[4][8] ? END_LA_W'(LA_TOP + 1) : {1'b0, shadow[4][7:0], shadow[3][31:6]};
    return c;
  endfunction

  function automatic void sw_shadow_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    int idx = (int'(addr[11:2]) - int'(REG_MAINT_CMD[11:2]));
    logic [31:0] mask[5] = '{
        32'h0000_0713,
        32'hFFFF_FFC0,
        32'h0000_00FF,
        32'hFFFF_FFC0,
        32'h0000_01FF
    };
    if (idx >= 0 && idx < 5) shadow[idx] = merge(shadow[idx], data, strb) & mask[idx];
  endfunction

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                    input bit expect_err);
    logic [31:0] rdata;
    logic err;
    reg_acc(1'b1, addr, data, strb, rdata, err);
    if (err != expect_err) begin
      fail($sformatf("write of %h to %h answered err %0d, expected %0d", data, addr, err, expect_err
           ));
    end
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] value, input bit expect_err);
    logic err;
    reg_acc(1'b0, addr, '0, '0, value, err);
    if (err != expect_err) begin
      fail($sformatf("read of %h answered err %0d, expected %0d", addr, err, expect_err));
    end
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expect_value);
    logic [31:0] value;
    rd(addr, value, 1'b0);
    if (value != expect_value) begin
      fail($sformatf("register %h reads %h, expected %h", addr, value, expect_value));
    end
  endtask

  // Program and start a software command
  task automatic sw_command(maint_cmd_t cmd);
    logic [    LA_W-1:0] s;
    logic [END_LA_W-1:0] e;
    s = cmd.start_la;
    e = cmd.end_la;
    wr(REG_MAINT_START_LO, {s[25:0], 6'h2A}, 4'hF, 1'b0);
    wr(REG_MAINT_START_HI, {24'hABCDEF, s[33:26]}, 4'hF, 1'b0);
    wr(REG_MAINT_END_LO, {e[25:0], 6'h15}, 4'hF, 1'b0);
    wr(REG_MAINT_END_HI, {23'h091A2B, e[34:26]}, 4'hF, 1'b0);
    wr(REG_MAINT_CMD,
       32'h8000_0000 | (32'(cmd.part) << 8) | (32'(cmd.by_range) << 4) |
       32'(cmd.op) | 32'h7000_00E0,
       4'hF, 1'b0);
  endtask

  // Offer a command on an engine channel and hold it until it is taken
  task automatic engine_command(int o, maint_cmd_t cmd);
    @(negedge clk);
    org_valid[o] = 1'b1;
    org_cmd[o]   = cmd;
    void'(record_offer(o, cmd));
    do @(posedge clk); while (!(org_ready[o] && org_valid[o]) && rst_n);
    @(negedge clk);
    org_valid[o] = 1'b0;
    org_cmd[o]   = maint_cmd_t'({$urandom, $urandom, $urandom});
  endtask

  task automatic wait_origin_idle(int o);
    while (org_open[o] != null) @(posedge clk);
  endtask

  // Draw a command of any origin
  function automatic maint_cmd_t random_cmd();
    maint_cmd_t c;
    longint start;
    longint len;
    int pick;
    c.op = maint_op_e'($urandom_range(3));
    c.part = PART_W'($urandom_range(NUM_PARTS - 1));
    c.by_range = !chance(part_pct);
    pick = $urandom_range(99);
    start = {$urandom, $urandom} & LA_TOP;
    if (pick < 10) begin
      len = -longint'($urandom_range(5));
    end else if (pick < 20) begin
      len = $urandom_range(3000);
    end else if (pick < 25) begin
      start = LA_TOP - $urandom_range(40);
      len   = $urandom_range(40);
    end else begin
      len = $urandom_range(400);
    end
    if (pick >= 5 && pick < 10) start = start & ~64'h3;
    if (start + len > LA_TOP + 1) len = LA_TOP + 1 - start;
    if (start + len < 0) len = -start;
    c.start_la = LA_W'(start);
    c.end_la   = END_LA_W'(start + len);
    return c;
  endfunction

  // Wait for every open command, with a stall watchdog
  task automatic wait_all();
    last_progress = cycle;
    while (open_cmds.size() != 0) begin
      @(posedge clk);
      if (cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf(
             "watchdog: no progress for %0d cycles with %0d commands open",
             STALL_LIMIT,
             open_cmds.size()
             ));
        return;
      end
      if (cycle > MAX_CYCLES) begin
        fail("watchdog: cycle limit reached");
        return;
      end
    end
  endtask

  // Read MAINT_STATUS after a software command
  task automatic check_sw_status();
    rd_check(REG_MAINT_STATUS, {29'b0, sw_err_expect, 1'b1, 1'b0});
  endtask

  task automatic do_reset(int hold);
    @(negedge clk);
    rst_n = 1'b0;
    top_mnt_en = 1'b0;
    org_valid = '0;
    acc_valid = 1'b0;
    clear_scoreboard();
    for (int i = 0; i < 6; i++) shadow[i] = '0;
    repeat (hold) begin
      @(negedge clk);
      if (req_valid != '0 || org_ready != '0 || org_done != '0 || busy || regs_done) begin
        fail("an output is active during reset");
      end
    end
    rst_n = 1'b1;
  endtask

  task automatic enable_after(int cycles);
    repeat (cycles) @(negedge clk);
    top_mnt_en   = 1'b1;
    enable_cycle = cycle;
  endtask

  // Register map, refusals, order, empty ranges and errors
  task automatic directed();
    maint_cmd_t c;
    logic [31:0] value;

    $display("tb_maint: reset values and unmapped addresses");
    rd_check(REG_MAINT_CMD, 0);
    rd_check(REG_MAINT_START_LO, 0);
    rd_check(REG_MAINT_START_HI, 0);
    rd_check(REG_MAINT_END_LO, 0);
    rd_check(REG_MAINT_END_HI, 0);
    rd_check(REG_MAINT_STATUS, 0);
    for (logic [11:0] a = 12'h118; a < 12'h180; a += 12'h4) begin
      rd(a, value, 1'b1);
      if (value != 0) fail($sformatf("unmapped %h reads %h", a, value));
    end
    wr(12'h118, 32'hFFFF_FFFF, 4'hF, 1'b1);
    wr(12'h17C, 32'hFFFF_FFFF, 4'hF, 1'b1);
    wr(REG_MAINT_STATUS, 32'h7, 4'hF, 1'b1);
    rd_check(REG_MAINT_STATUS, 0);

    $display("tb_maint: byte strobes and reserved bits");
    wr(REG_MAINT_START_LO, 32'hFFFF_FFFF, 4'b0101, 1'b0);
    rd_check(REG_MAINT_START_LO, 32'h00FF_00C0);
    wr(REG_MAINT_START_HI + 12'h2, 32'hFFFF_FF5A, 4'hF, 1'b0);
    rd_check(REG_MAINT_START_HI, 32'h0000_005A);
    wr(REG_MAINT_CMD, 32'h7FFF_FFFF, 4'b0011, 1'b0);
    rd_check(REG_MAINT_CMD, 32'h0000_0713);
    wr(REG_MAINT_CMD, 32'h8000_0000, 4'b0111, 1'b0);
    rd_check(REG_MAINT_CMD, 32'h0);
    rd_check(REG_MAINT_STATUS, 0);
    if (open_cmds.size() != 0) fail("START without its strobe started a command");

    $display("tb_maint: commands written during the reset walk wait");
    c = '{
        op: MNT_CLEAN,
        by_range: 1'b1,
        part: 3'd2,
        start_la: 34'h1_0000_0003,
        end_la: 34'h1_0000_0040
    };
    sw_command(c);
    rd_check(REG_MAINT_STATUS, 32'h1);
    fork
      engine_command(
          ORG_STASH,
          '{op: MNT_ZERO, by_range: 1'b1, part: 3'd4, start_la: 34'h100, end_la: 34'h180});
      begin
        repeat (3) @(negedge clk);
        engine_command(
            ORG_SLOT0,
            '{op: MNT_INVAL, by_range: 1'b1, part: 3'd1, start_la: 34'h7, end_la: 34'h8});
      end
      begin
        repeat (60) @(negedge clk);
        if (issue_count.sum() != 0) fail("ops issued before top_mnt_en");
        $display("tb_maint: refusals while the software command waits");
        wr(REG_MAINT_CMD, 32'h8000_0003, 4'hF, 1'b1);
        wr(REG_MAINT_START_LO, 32'h0, 4'hF, 1'b1);
        wr(REG_MAINT_START_HI, 32'h0, 4'hF, 1'b1);
        wr(REG_MAINT_END_LO, 32'h0, 4'hF, 1'b1);
        wr(REG_MAINT_END_HI, 32'h0, 4'hF, 1'b1);
        wr(REG_MAINT_STATUS, 32'h0, 4'hF, 1'b1);
        rd_check(REG_MAINT_CMD, 32'h0000_0210);
        rd_check(REG_MAINT_START_LO, 32'h0000_00C0);
        rd_check(REG_MAINT_END_HI, 32'(c.end_la[34:26]));
        enable_after(1);
      end
    join
    wait_all();
    check_sw_status();

    $display("tb_maint: empty ranges complete at once");
    sw_command('{op: MNT_CLEAN_INVAL, by_range: 1'b1, part: 3'd0, start_la: 34'h55,
               end_la: 34'h55});
    wait_all();
    check_sw_status();
    engine_command(
        ORG_SLOT1,
        '{op: MNT_ZERO, by_range: 1'b1, part: 3'd3, start_la: 34'h90, end_la: 34'h10});
    wait_all();

    $display("tb_maint: ERR after a ZERO that cannot allocate, cleared by the next start");
    err_pct = 100;
    sw_command('{op: MNT_ZERO, by_range: 1'b1, part: 3'd6, start_la: 34'h3_0000_0001,
               end_la: 34'h3_0000_0031});
    rd_check(REG_MAINT_STATUS, 32'h1);
    wait_all();
    check_sw_status();
    if (!sw_err_expect) fail("no SLVERR was drawn for the ZERO");
    sw_command('{op: MNT_CLEAN, by_range: 1'b1, part: 3'd6, start_la: 34'h3_0000_0001,
               end_la: 34'h3_0000_0031});
    rd_check(REG_MAINT_STATUS, 32'h1);
    wait_all();
    check_sw_status();
    err_pct = 0;

    $display("tb_maint: four origins in one cycle");
    wr(REG_MAINT_START_LO, 32'h0000_1000, 4'hF, 1'b0);
    wr(REG_MAINT_START_HI, 32'h0, 4'hF, 1'b0);
    wr(REG_MAINT_END_LO, 32'h0000_1400, 4'hF, 1'b0);
    wr(REG_MAINT_END_HI, 32'h0, 4'hF, 1'b0);
    fork
      wr(REG_MAINT_CMD, 32'h8000_0012, 4'hF, 1'b0);
      engine_command(
          ORG_SLOT0,
          '{op: MNT_CLEAN, by_range: 1'b1, part: 3'd0, start_la: 34'h0, end_la: 34'h21});
      engine_command(
          ORG_SLOT1,
          '{op: MNT_ZERO, by_range: 1'b1, part: 3'd1, start_la: 34'h40, end_la: 34'h4B});
      engine_command(
          ORG_STASH,
          '{op: MNT_ZERO, by_range: 1'b1, part: 3'd2, start_la: 34'h2FF, end_la: 34'h301});
    join
    wait_all();

    $display("tb_maint: range at the top of the address space");
    engine_command(ORG_SLOT0,
                   '{
                       op: MNT_CLEAN_INVAL,
                       by_range: 1'b1,
                       part: 3'd7,
                       start_la: LA_W'(LA_TOP - 9),
                       end_la: END_LA_W'(LA_TOP)
                   });
    sw_command('{op: MNT_INVAL, by_range: 1'b1, part: 3'd7, start_la: LA_W'(LA_TOP - 70),
               end_la: END_LA_W'(LA_TOP)});
    wait_all();
    check_sw_status();

    $display("tb_maint: ranges that end at 2^40 reach the last line");
    engine_command(ORG_STASH, '{
                   op: MNT_ZERO,
                   by_range: 1'b1,
                   part: 3'd4,
                   start_la: LA_W'(LA_TOP - 13),
                   end_la: END_LA_W'(LA_TOP + 1)
                   });
    sw_command('{op: MNT_ZERO, by_range: 1'b1, part: 3'd5, start_la: LA_W'(LA_TOP - 30),
               end_la: END_LA_W'(LA_TOP + 1)});
    rd_check(REG_MAINT_END_HI, 32'h0000_0100);
    wait_all();
    check_sw_status();
    // With bit 8 set the end is 2^40 whatever the other end bits hold
    wr(REG_MAINT_START_LO, 32'hFFFF_F000, 4'hF, 1'b0);
    wr(REG_MAINT_START_HI, 32'h0000_00FF, 4'hF, 1'b0);
    wr(REG_MAINT_END_LO, 32'h1234_5640, 4'hF, 1'b0);
    wr(REG_MAINT_END_HI, 32'hFFFF_FFFF, 4'hF, 1'b0);
    rd_check(REG_MAINT_END_LO, 32'h1234_5640);
    rd_check(REG_MAINT_END_HI, 32'h0000_01FF);
    wr(REG_MAINT_CMD, 32'h8000_0313, 4'hF, 1'b0);
    wait_all();
    check_sw_status();

    $display("tb_maint: partition scope from software and an engine");
    sw_command('{op: MNT_CLEAN_INVAL, by_range: 1'b0, part: 3'd5, start_la: 34'h0,
               end_la: 34'h0});
    engine_command(
        ORG_SLOT1,
        '{op: MNT_INVAL, by_range: 1'b0, part: 3'd2, start_la: 34'h5, end_la: 34'h1});
    wait_all();
  endtask

  // Every origin issues commands at random
  task automatic random_traffic(int count);
    int per_origin;
    per_origin = (count + NUM_ORG - 1) / NUM_ORG;
    for (int o = 0; o < NUM_ORG; o++) begin
      automatic int org = o;
      fork
        begin
          for (int n = 0; n < per_origin; n++) begin
            repeat ($urandom_range(chance(30) ? 200 : 10)) @(negedge clk);
            if (org == ORG_SW) begin
              sw_command(random_cmd());
              // Writes are refused until the command completes
              if (chance(30)) begin
                logic [31:0] rdata;
                logic err;
                reg_acc(1'b1, REG_MAINT_END_LO, $urandom, 4'hF, rdata, err);
                if (err != sw_open_at_access) begin
                  fail($sformatf(
                       "END_LO write answered err %0d with the command open %0d",
                       err,
                       sw_open_at_access
                       ));
                end
              end
              wait_origin_idle(org);
              if (rst_n) check_sw_status();
            end else begin
              engine_command(org, random_cmd());
              wait_origin_idle(org);
            end
            if (!rst_n) break;
          end
        end
      join_none
    end
    wait fork;
  endtask

  // Issue rate of a range command with the slices always ready
  task automatic rate();
    real per_slice;
    stall_pct = 0;
    max_delay = 3;
    wbb_pct   = 0;
    for (int s = 0; s < NUM_SLICES; s++) issue_count[s] = 0;
    sw_command('{op: MNT_CLEAN, by_range: 1'b1, part: 3'd0, start_la: 34'h12_3457,
               end_la: 34'h12_3457 + 34'd4096});
    wait_all();
    for (int s = 0; s < NUM_SLICES; s++) begin
      per_slice = real'(issue_count[s]) / real'(last_issue[s] - first_issue[s] + 1);
      $display("tb_maint: slice %0d issued %0d ops in %0d cycles, %0.3f a cycle", s,
               issue_count[s], last_issue[s] - first_issue[s] + 1, per_slice);
      if (per_slice < 0.95)
        fail("a walker issues fewer than 0.95 ops a cycle with no backpressure");
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    serial = 0;
    issued_cmds = 0;
    done_cmds = 0;
    last_done_cycle = 0;
    enable_cycle = 0;
    org_valid = '0;
    org_cmd = '0;
    acc_valid = 1'b0;
    acc = '0;
    req_ready = '0;
    rsp_valid = '0;
    rsp = '0;
    wbb_busy = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      issue_count[s] = 0;
      first_issue[s] = 0;
      last_issue[s]  = 0;
    end
    for (int i = 0; i < 6; i++) shadow[i] = '0;
    clear_scoreboard();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cmds=%d", num_cmds)) num_cmds = 60;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 30;
    if (!$value$plusargs("max_delay=%d", max_delay)) max_delay = 12;
    if (!$value$plusargs("err=%d", err_pct)) err_pct = 10;
    if (!$value$plusargs("wbb=%d", wbb_pct)) wbb_pct = 5;
    if (!$value$plusargs("wbb_hold=%d", wbb_hold)) wbb_hold = 60;
    if (!$value$plusargs("part=%d", part_pct)) part_pct = 5;
    $display("tb_maint: test %s, %0d commands, stall %0d%%, delay up to %0d, wbb %0d%% for %0d",
             test_name, num_cmds, stall_pct, max_delay, wbb_pct, wbb_hold);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "directed": begin
        directed();
      end
      "rate": begin
        enable_after(5);
        rate();
      end
      "reset": begin
        // Abandon traffic in mid-command, then start again with a fresh walk
        enable_after(20);
        fork
          random_traffic(num_cmds);
          begin
            wait (issue_count.sum() > 300);
            repeat ($urandom_range(50)) @(negedge clk);
          end
        join_any
        disable fork;
        $display("tb_maint: reset at cycle %0d with %0d commands open", cycle, open_cmds.size());
        if (open_cmds.size() == 0) fail("reset came with no command open");
        do_reset(4);
        $display("tb_maint: after reset");
        rd_check(REG_MAINT_STATUS, 0);
        rd_check(REG_MAINT_CMD, 0);
        rd_check(REG_MAINT_END_LO, 0);
        fork
          random_traffic(num_cmds / 2);
          enable_after(100);
        join
        wait_all();
      end
      default: begin
        enable_after(10);
        random_traffic(num_cmds);
        wait_all();
      end
    endcase

    repeat (100) @(posedge clk);
    if (open_cmds.size() != 0) fail($sformatf("%0d commands never completed", open_cmds.size()));
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (ack_at[s].size() != 0) fail("acknowledgements left over");
    end
    if (req_valid != '0) fail("op offered after every command completed");
    $display("tb_maint: %0d commands offered, %0d completed, %0d ops, %0d errors, %0d cycles",
             issued_cmds, done_cmds, issue_count.sum(), errors, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
