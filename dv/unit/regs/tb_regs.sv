// Register block unit testbench

module tb_regs;
  import frb_pkg::*;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic                                        psel = 0;
  logic                                        penable = 0;
  logic                                        pwrite = 0;
  logic       [APB_ADDR_W-1:0]                 paddr = 0;
  logic       [APB_DATA_W-1:0]                 pwdata = 0;
  logic       [           3:0]                 pstrb = 0;
  logic                                        pready;
  logic       [APB_DATA_W-1:0]                 prdata;
  logic                                        pslverr;
  logic       [ NUM_PARTS-1:0][  NUM_WAYS-1:0] way_mask;
  part_mode_t [ NUM_PARTS-1:0]                 part_mode;
  logic                                        init_done = 0;
  slice_evt_t [NUM_SLICES-1:0]                 evt = '0;
  logic                                        irq;

  // Engine windows, answered by the window models below
  logic       [           2:0]                 acc_valid;
  reg_acc_t   [           2:0]                 acc;
  logic       [           2:0]                 acc_ready;
  logic       [           2:0][APB_DATA_W-1:0] acc_rdata;
  logic       [           2:0]                 acc_err;
  logic                                        ring_en = 0;
  logic       [    PART_W-1:0]                 ring_part = 0;
  logic                                        zero_busy = 0;
  logic       [    PART_W-1:0]                 zero_part = 0;
  logic       [ NUM_PARTS-1:0]                 slot_part_busy = 0;
  logic                                        stash_ready = 0;
  logic                                        maint_busy = 0;
  logic       [           5:0]                 engine_evt = '0;

  frb_regs u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (psel),
      .apb_penable         (penable),
      .apb_pwrite          (pwrite),
      .apb_paddr           (paddr),
      .apb_pwdata          (pwdata),
      .apb_pstrb           (pstrb),
      .apb_pprot           (3'b000),
      .apb_pready          (pready),
      .apb_prdata          (prdata),
      .apb_pslverr         (pslverr),
      .regs_slc_way_mask   (way_mask),
      .regs_slc_part_mode  (part_mode),
      .regs_skt_acc_valid  (acc_valid[0]),
      .regs_skt_acc        (acc[0]),
      .skt_regs_acc_ready  (acc_ready[0]),
      .skt_regs_acc_rdata  (acc_rdata[0]),
      .skt_regs_acc_err    (acc_err[0]),
      .regs_stash_acc_valid(acc_valid[1]),
      .regs_stash_acc      (acc[1]),
      .stash_regs_acc_ready(acc_ready[1]),
      .stash_regs_acc_rdata(acc_rdata[1]),
      .stash_regs_acc_err  (acc_err[1]),
      .regs_mnt_acc_valid  (acc_valid[2]),
      .regs_mnt_acc        (acc[2]),
      .mnt_regs_acc_ready  (acc_ready[2]),
      .mnt_regs_acc_rdata  (acc_rdata[2]),
      .mnt_regs_acc_err    (acc_err[2]),
      .stash_regs_ring_en  (ring_en),
      .stash_regs_ring_part(ring_part),
      .stash_regs_work_busy(zero_busy),
      .stash_regs_work_part(zero_part),
      .skt_regs_part_busy  (slot_part_busy),
      .stash_regs_ready    (stash_ready),
      .mnt_regs_busy       (maint_busy),
      .skt_regs_digest_drop(engine_evt[0]),
      .skt_regs_slot_idle  (engine_evt[1]),
      .skt_regs_slot_ready (engine_evt[2]),
      .stash_regs_drop     (engine_evt[3]),
      .stash_regs_malformed(engine_evt[4]),
      .mnt_regs_done       (engine_evt[5]),
      .top_regs_init_done  (init_done),
      .slc_regs_evt        (evt),
      .irq                 (irq)
  );

  // Window models: each holds one register per word and answers the first
  // four words, refuses the rest; the sketch window waits on SLOT_DATA
  localparam logic [11:0] WINDOW_BASE[3] = '{12'h080, 12'h0C0, 12'h100};
  localparam logic [11:0] WINDOW_SIZE[3] = '{12'h040, 12'h040, 12'h080};
  logic [2:0][15:0][31:0] window_reg;
  int                     wait_left           [3];
  int                     wait_states = 0;
  int                     window_writes       [3];
  int                     window_reads        [3];
  int                     valid_cycles        [3];
  int                     protocol_errors = 0;

  always_comb begin
    for (int w = 0; w < 3; w++) begin
      acc_ready[w] = (wait_left[w] == 0);
      acc_err[w]   = acc[w].addr[5:2] >= 4'd4;
      acc_rdata[w] = acc_err[w] ? '0 : window_reg[w][acc[w].addr[5:2]];
    end
  end

  initial begin
    window_reg = '0;
    for (int w = 0; w < 3; w++) begin
      wait_left[w] = 0;
      window_writes[w] = 0;
      window_reads[w] = 0;
      valid_cycles[w] = 0;
    end
  end

  always @(posedge clk) begin
    for (int w = 0; w < 3; w++) begin
      if (acc_valid[w]) begin
        valid_cycles[w]++;
        if (!psel || !penable || (acc[w].addr != paddr) || (acc[w].write != pwrite) ||
            (acc[w].wdata != pwdata) || (acc[w].strb != pstrb) ||
            (paddr < WINDOW_BASE[w]) || (paddr >= WINDOW_BASE[w] + WINDOW_SIZE[w])) begin
          protocol_errors++;
        end
        if (acc_ready[w]) begin
          if (acc[w].write && !acc_err[w]) begin
            for (int b = 0; b < 4; b++) begin
              if (acc[w].strb[b]) window_reg[w][acc[w].addr[5:2]][b*8+:8] <= acc[w].wdata[b*8+:8];
            end
            window_writes[w]++;
          end else if (!acc[w].write) begin
            window_reads[w]++;
          end
        end
      end
    end
  end

  // Insert wait states on the sketch window's SLOT_DATA word
  always @(posedge clk) begin
    for (int w = 0; w < 3; w++) begin
      if (psel && !penable) begin
        wait_left[w] <= (w == 0 && paddr[11:2] == REG_SLOT_DATA[11:2]) ? wait_states : 0;
      end else if (acc_valid[w] && wait_left[w] > 0) begin
        wait_left[w] <= wait_left[w] - 1;
      end
    end
  end

  int            errors = 0;
  logic   [31:0] value;
  longint        model_cnt  [7];
  logic          evt_on = 0;
  logic          poke = 0;

  task automatic check(input bit cond, input string msg);
    if (!cond) begin
      errors++;
      $error("%0t: %s", $time, msg);
    end
  endtask

  task automatic apb(input bit is_write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobes, output logic [31:0] read_data, output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = is_write;
    paddr   = address;
    pwdata  = data;
    pstrb   = is_write ? strobes : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) begin
      @(negedge clk);
    end
    @(posedge clk);
    read_data = prdata;
    error     = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic rd_reg(input logic [11:0] address, output logic [31:0] read_data,
                        output logic error);
    apb(1'b0, address, '0, '0, read_data, error);
  endtask

  task automatic wr_reg(input logic [11:0] address, input logic [31:0] data,
                        input logic [3:0] strobes, output logic error);
    logic [31:0] read_data;
    apb(1'b1, address, data, strobes, read_data, error);
  endtask

  // Drive random events and sum them
  always @(negedge clk) begin
    if (evt_on) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        evt[s] = slice_evt_t'($urandom());
        evt[s].wb_err = ($urandom_range(0, 15) == 0);
        evt[s].fill_err = ($urandom_range(0, 15) == 0);
      end
    end else begin
      evt = '0;
      evt[1].fill_err = poke;
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      model_cnt[0] += evt[s].hit;
      model_cnt[1] += evt[s].miss;
      model_cnt[2] += evt[s].wb;
      model_cnt[3] += evt[s].wb_err;
      model_cnt[4] += evt[s].fill_err;
      model_cnt[6] += evt[s].drop;
    end
    model_cnt[5] += engine_evt[0];
  end

  // Drive the test
  initial begin
    logic error;
    for (int i = 0; i < 7; i++) begin
      model_cnt[i] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1;
    $display("tb_regs: reset values");
    rd_reg(REG_ID, value, error);
    check(value == 32'h4652_4201 && !error, "ID");
    rd_reg(REG_STATUS, value, error);
    check(value == 0 && !error, "STATUS before init");
    init_done = 1;
    rd_reg(REG_STATUS, value, error);
    check(value == 1 && !error, "STATUS after init");
    for (int p = 0; p < NUM_PARTS; p++) begin
      rd_reg(REG_PART_MASK0 + 12'(4 * p), value, error);
      check(value == 32'hFFFF && !error, "PART_MASK reset");
      rd_reg(REG_PART_MODE0 + 12'(4 * p), value, error);
      check(value == 32'h2 && !error, "PART_MODE reset");
    end

    $display("tb_regs: partition writes with strobes");
    wr_reg(REG_PART_MASK0 + 12'd8, 32'hDEAD_1234, 4'b0001, error);
    check(!error, "mask write error");
    rd_reg(REG_PART_MASK0 + 12'd8, value, error);
    check(value == 32'h0000_FF34, $sformatf("mask byte strobe: %h", value));
    check(way_mask[2] == 16'hFF34, "mask output");
    wr_reg(REG_PART_MASK0 + 12'd8 + 12'd3, 32'h0000_5600, 4'b0010, error);
    rd_reg(REG_PART_MASK0 + 12'd8, value, error);
    check(value == 32'h0000_5634, "mask high byte, low address bits ignored");
    wr_reg(REG_PART_MODE0 + 12'd4, 32'h0000_0005, 4'b1111, error);
    check(!error, "mode write error");
    check(part_mode[1] == part_mode_t'(4'h5), "mode output");
    wr_reg(REG_PART_MODE0 + 12'd4, 32'h0000_0003, 4'b1111, error);
    check(error, "reserved lane width accepted");
    wr_reg(REG_PART_MODE0 + 12'd4, 32'h0000_000C, 4'b1111, error);
    check(error, "reserved add mode accepted");
    wr_reg(REG_PART_MODE0 + 12'd4, 32'h0000_000F, 4'b1110, error);
    check(!error, "strobed-off mode write refused");
    rd_reg(REG_PART_MODE0 + 12'd4, value, error);
    check(value == 32'h5, "mode changed by refused write");

    $display("tb_regs: unmapped and read-only");
    rd_reg(12'h010, value, error);
    check(error && value == 0, "unmapped read");
    rd_reg(12'h060, value, error);
    check(error && value == 0, "read past PART_MODE7");
    wr_reg(12'hFFC, 32'h1, 4'hF, error);
    check(error, "unmapped write");
    wr_reg(REG_ID, 32'h1, 4'hF, error);
    check(error, "ID write");
    wr_reg(REG_CNT_HIT, 32'h1, 4'hF, error);
    check(error, "counter write");

    $display("tb_regs: counters and interrupts");
    wr_reg(REG_IRQ_ENABLE, 32'h3, 4'hF, error);
    check(!irq, "irq before events");
    evt_on = 1;
    repeat (500) @(negedge clk);
    evt_on = 0;
    repeat (4) @(negedge clk);
    rd_reg(REG_CNT_HIT, value, error);
    check(value == 32'(model_cnt[0]), $sformatf("CNT_HIT %0d exp %0d", value, model_cnt[0]));
    rd_reg(REG_CNT_MISS, value, error);
    check(value == 32'(model_cnt[1]), "CNT_MISS");
    rd_reg(REG_CNT_WB, value, error);
    check(value == 32'(model_cnt[2]), "CNT_WB");
    rd_reg(REG_CNT_WB_ERR, value, error);
    check(value == 32'(model_cnt[3]), "CNT_WB_ERR");
    rd_reg(REG_CNT_FILL_ERR, value, error);
    check(value == 32'(model_cnt[4]), "CNT_FILL_ERR");
    rd_reg(REG_CNT_UPDATE_DROP, value, error);
    check(value == 32'(model_cnt[6]) && !error, $sformatf(
          "CNT_UPDATE_DROP %0d exp %0d", value, model_cnt[6]));
    rd_reg(REG_CNT_DIGEST_DROP, value, error);
    check(value == 32'(model_cnt[5]) && !error, "CNT_DIGEST_DROP");
    rd_reg(REG_IRQ_STATUS, value, error);
    check(value == 32'h103, $sformatf("IRQ_STATUS after errors: %h", value));
    wr_reg(REG_IRQ_STATUS, 32'h100, 4'hF, error);
    check(irq, "irq level");
    wr_reg(REG_IRQ_STATUS, 32'h1, 4'hF, error);
    rd_reg(REG_IRQ_STATUS, value, error);
    check(value == 32'h2, "W1C");
    wr_reg(REG_IRQ_ENABLE, 32'h1, 4'hF, error);
    check(!irq, "irq masked");
    wr_reg(REG_IRQ_STATUS, 32'h2, 4'h0, error);
    rd_reg(REG_IRQ_STATUS, value, error);
    check(value == 32'h2, "W1C without strobe");

    // Event meets a clearing write
    fork
      wr_reg(REG_IRQ_STATUS, 32'h2, 4'hF, error);
      begin
        // The event must sit in the input register during the access phase
        poke = 1;
        @(negedge clk);
        #0 poke = 0;
      end
    join
    rd_reg(REG_IRQ_STATUS, value, error);
    check(value == 32'h2, $sformatf("event lost to a clear: %h", value));

    $display("tb_regs: status from the engines");
    maint_busy = 1;
    rd_reg(REG_STATUS, value, error);
    check(value == 32'h3 && !error, $sformatf("STATUS with maintenance busy: %h", value));
    maint_busy  = 0;
    stash_ready = 1;
    rd_reg(REG_STATUS, value, error);
    check(value == 32'h5 && !error, $sformatf("STATUS with the ring ready: %h", value));
    stash_ready = 0;

    $display("tb_regs: engine events");
    wr_reg(REG_IRQ_STATUS, 32'h1FF, 4'hF, error);
    wr_reg(REG_IRQ_ENABLE, 32'h1FF, 4'hF, error);
    rd_reg(REG_IRQ_STATUS, value, error);
    check(value == 0 && !irq, "IRQ_STATUS cleared");
    begin
      int irq_bit[6];
      irq_bit = '{
          IRQ_DIGEST_DROP,
          IRQ_SLOT_IDLE,
          IRQ_SLOT_READY,
          IRQ_STASH_DROP,
          IRQ_STASH_MALFORMED,
          IRQ_MAINT_DONE
      };
      for (int e = 0; e < 6; e++) begin
        @(negedge clk);
        engine_evt[e] = 1'b1;
        @(negedge clk);
        engine_evt[e] = 1'b0;
        repeat (3) @(negedge clk);
        check(irq, $sformatf("irq after engine event %0d", e));
        rd_reg(REG_IRQ_STATUS, value, error);
        check(value == (32'h1 << irq_bit[e]), $sformatf(
              "IRQ_STATUS after engine event %0d: %h", e, value));
        wr_reg(REG_IRQ_STATUS, value, 4'hF, error);
        check(!irq, "irq after clearing an engine event");
      end
    end
    // Digest drops on consecutive cycles count one each
    @(negedge clk);
    engine_evt[0] = 1'b1;
    repeat (5) @(negedge clk);
    engine_evt[0] = 1'b0;
    repeat (3) @(negedge clk);
    rd_reg(REG_CNT_DIGEST_DROP, value, error);
    check(value == 32'(model_cnt[5]) && value == 6, $sformatf(
          "CNT_DIGEST_DROP %0d exp %0d", value, model_cnt[5]));
    wr_reg(REG_IRQ_STATUS, 32'h1FF, 4'hF, error);
    wr_reg(REG_IRQ_ENABLE, 32'h0, 4'hF, error);

    $display("tb_regs: forwarded windows");
    for (int w = 0; w < 3; w++) begin
      int writes;
      int reads;
      logic [11:0] address;
      writes  = window_writes[w];
      reads   = window_reads[w];
      address = WINDOW_BASE[w] + 12'h8;
      wr_reg(address, 32'hA5A5_0000 + 32'(w), 4'hF, error);
      check(!error, $sformatf("window %0d write error", w));
      wr_reg(address, 32'h0000_7700, 4'b0010, error);
      rd_reg(address, value, error);
      check(!error && value == 32'hA5A5_7700 + 32'(w), $sformatf("window %0d read back %h", w, value
            ));
      check(window_writes[w] == writes + 2 && window_reads[w] == reads + 1, $sformatf(
            "window %0d saw %0d writes and %0d reads",
            w,
            window_writes[w] - writes,
            window_reads[w] - reads
            ));
      rd_reg(WINDOW_BASE[w] + WINDOW_SIZE[w] - 12'h4, value, error);
      check(error && value == 0, $sformatf("window %0d unmapped word read", w));
      wr_reg(WINDOW_BASE[w] + 12'h10, 32'h1, 4'hF, error);
      check(error && window_reg[w][4] == 0, $sformatf("window %0d unmapped word write", w));
    end
    check(
        window_reg[0][2] == 32'hA5A5_7700 && window_reg[1][2] == 32'hA5A5_7701 &&
          window_reg[2][2] == 32'hA5A5_7702,
        "a window write reached another window");
    rd_reg(12'h0BC, value, error);
    check(error && valid_cycles[0] > 0, "last sketch word not forwarded");
    rd_reg(12'h17C, value, error);
    check(error, "last maintenance word");
    rd_reg(REG_PART_MODE0 + 12'h3C, value, error);
    check(error && value == 0, "word below the sketch window");
    rd_reg(12'h19C, value, error);
    check(error && value == 0, "word after CNT_UPDATE_DROP");

    // Wait states: the access phase lasts one cycle more for each
    for (int n = 0; n < 5; n += 2) begin
      int start;
      wait_states = n;
      start = valid_cycles[0];
      wr_reg(REG_SLOT_DATA, 32'hC0DE_0000 + 32'(n), 4'hF, error);
      check(error && valid_cycles[0] == start + n + 1, $sformatf(
            "SLOT_DATA with %0d wait states: %0d valid cycles", n, valid_cycles[0] - start));
      start = valid_cycles[0];
      rd_reg(REG_SKETCH_CTRL, value, error);
      check(!error && valid_cycles[0] == start + 1, "wait states outside SLOT_DATA");
    end
    wait_states = 0;
    check(protocol_errors == 0, $sformatf(
          "%0d window cycles off the APB access phase", protocol_errors));

    $display("tb_regs: ring partition mask");
    ring_en   = 1;
    ring_part = 3'd3;
    wr_reg(REG_PART_MASK0 + 12'hC, 32'h0, 4'hF, error);
    check(error, "empty mask of the ring's partition accepted");
    rd_reg(REG_PART_MASK0 + 12'hC, value, error);
    check(value == 32'hFFFF, "refused mask write changed the mask");
    wr_reg(REG_PART_MASK0 + 12'hC, 32'h0, 4'b0001, error);
    check(!error && way_mask[3] == 16'hFF00, "low-byte clear with ways left refused");
    wr_reg(REG_PART_MASK0 + 12'hC, 32'h0, 4'b0010, error);
    check(error && way_mask[3] == 16'hFF00, "strobed write emptying the mask accepted");
    wr_reg(REG_PART_MASK0 + 12'h10, 32'h0, 4'hF, error);
    check(!error && way_mask[4] == 0, "empty mask of another partition refused");
    ring_en = 0;
    wr_reg(REG_PART_MASK0 + 12'hC, 32'h0, 4'hF, error);
    check(!error && way_mask[3] == 0, "empty mask refused with the ring disabled");

    $display("tb_regs: partition of a ring zeroing that has not finished");
    wr_reg(REG_PART_MASK0 + 12'h14, 32'h00F0, 4'hF, error);
    ring_part = 3'd1;
    zero_busy = 1;
    zero_part = 3'd5;
    wr_reg(REG_PART_MASK0 + 12'h14, 32'h0, 4'hF, error);
    check(error && way_mask[5] == 16'h00F0, "empty mask of the zeroing ring's partition accepted");
    wr_reg(REG_PART_MASK0 + 12'h14, 32'h0100, 4'hF, error);
    check(!error && way_mask[5] == 16'h0100, "mask with a way left refused while zeroing");
    wr_reg(REG_PART_MASK0 + 12'h4, 32'h0, 4'hF, error);
    check(!error && way_mask[1] == 0, "empty mask refused on the disabled ring's old partition");
    zero_busy = 0;
    wr_reg(REG_PART_MASK0 + 12'h14, 32'h0, 4'hF, error);
    check(!error && way_mask[5] == 0, "empty mask refused after the zeroing finished");

    $display("tb_regs: partitions of sketch slots that are not IDLE");
    for (int p = 0; p < NUM_PARTS; p++) begin
      wr_reg(REG_PART_MASK0 + 12'(4 * p), 32'h8001, 4'hF, error);
    end
    slot_part_busy = 8'b0100_0100;
    for (int p = 0; p < NUM_PARTS; p++) begin
      wr_reg(REG_PART_MASK0 + 12'(4 * p), 32'h0, 4'hF, error);
      if (slot_part_busy[p]) begin
        check(error && way_mask[p] == 16'h8001, $sformatf(
              "empty mask of busy slot partition %0d accepted", p));
      end else begin
        check(!error && way_mask[p] == 0, $sformatf(
              "empty mask of partition %0d refused with no busy slot on it", p));
      end
    end
    wr_reg(REG_PART_MASK0 + 12'h18, 32'h8000, 4'b0001, error);
    check(!error && way_mask[6] == 16'h8000, "strobed write leaving a way refused");
    wr_reg(REG_PART_MASK0 + 12'h18, 32'h0, 4'b0010, error);
    check(error && way_mask[6] == 16'h8000, "strobed write emptying a slot's mask accepted");
    // Every source at once, and none
    wr_reg(REG_PART_MASK0, 32'h0010, 4'hF, error);
    ring_en = 1;
    ring_part = 3'd0;
    zero_busy = 1;
    zero_part = 3'd0;
    slot_part_busy = 8'b0000_0001;
    wr_reg(REG_PART_MASK0, 32'h0, 4'hF, error);
    check(error && way_mask[0] == 16'h0010, "empty mask accepted with every source busy");
    ring_en = 0;
    zero_busy = 0;
    slot_part_busy = '0;
    wr_reg(REG_PART_MASK0 + 12'h8, 32'h0, 4'hF, error);
    wr_reg(REG_PART_MASK0 + 12'h18, 32'h0, 4'hF, error);
    check(!error && way_mask[6] == 0, "empty mask refused with every slot IDLE");

    $display("tb_regs: reset in mid-traffic");
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = REG_PART_MASK0;
    pwdata = '0;
    pstrb  = 4'hF;
    rst_n  = 1'b0;
    @(negedge clk);
    check(!pready, "pready during reset");
    psel = 0;
    @(negedge clk);
    rst_n = 1;
    rd_reg(REG_PART_MASK0, value, error);
    check(value == 32'hFFFF, "mask after reset");
    rd_reg(REG_CNT_HIT, value, error);
    check(value == 0, "counter after reset");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
