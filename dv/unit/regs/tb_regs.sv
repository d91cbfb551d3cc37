// Register block unit testbench

module tb_regs;
  import frb_pkg::*;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic                                      psel = 0;
  logic                                      penable = 0;
  logic                                      pwrite = 0;
  logic       [APB_ADDR_W-1:0]               paddr = 0;
  logic       [APB_DATA_W-1:0]               pwdata = 0;
  logic       [           3:0]               pstrb = 0;
  logic                                      pready;
  logic       [APB_DATA_W-1:0]               prdata;
  logic                                      pslverr;
  logic       [ NUM_PARTS-1:0][NUM_WAYS-1:0] way_mask;
  part_mode_t [ NUM_PARTS-1:0]               part_mode;
  logic                                      init_done = 0;
  slice_evt_t [NUM_SLICES-1:0]               evt = '0;
  logic                                      irq;

  frb_regs u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (psel),
      .apb_penable       (penable),
      .apb_pwrite        (pwrite),
      .apb_paddr         (paddr),
      .apb_pwdata        (pwdata),
      .apb_pstrb         (pstrb),
      .apb_pprot         (3'b000),
      .apb_pready        (pready),
      .apb_prdata        (prdata),
      .apb_pslverr       (pslverr),
      .regs_slc_way_mask (way_mask),
      .regs_slc_part_mode(part_mode),
      .top_regs_init_done(init_done),
      .slc_regs_evt      (evt),
      .irq               (irq)
  );

  int            errors = 0;
  logic   [31:0] value;
  longint        model_cnt  [5];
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
    end
  end

  // Drive the test
  initial begin
    logic error;
    for (int i = 0; i < 5; i++) begin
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
    rd_reg(REG_IRQ_STATUS, value, error);
    check(value == 32'h3, "IRQ_STATUS after errors");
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
