// Reduction engine testbench

module tb_reduce;
  import frb_reduce_pkg::*;
  import frb_reduce_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  frb_reduce_tb_if bus (.clk(clk));

`ifdef FRB_GLS
  frb_reduce_tb_gls dut (
`else
  frb_reduce dut (
`endif
      .clk        (clk),
      .rst_n      (bus.rst_n),
      .in_tvalid  (bus.in_tvalid),
      .in_tready  (bus.in_tready),
      .in_tdata   (bus.in_tdata),
      .in_tlast   (bus.in_tlast),
      .in_tuser   (bus.in_tuser),
      .out_tvalid (bus.out_tvalid),
      .out_tready (bus.out_tready),
      .out_tdata  (bus.out_tdata),
      .out_tlast  (bus.out_tlast),
      .apb_psel   (bus.psel),
      .apb_penable(bus.penable),
      .apb_pwrite (bus.pwrite),
      .apb_paddr  (bus.paddr),
      .apb_pwdata (bus.pwdata),
      .apb_pstrb  (bus.pstrb),
      .apb_pprot  (bus.pprot),
      .apb_prdata (bus.prdata),
      .apb_pready (bus.pready),
      .apb_pslverr(bus.pslverr),
      .irq        (bus.irq)
  );

  frb_reduce_tb_chk port_chk (
      .clk       (clk),
      .rst_n     (bus.rst_n),
      .in_tready (bus.in_tready),
      .out_tvalid(bus.out_tvalid),
      .out_tready(bus.out_tready),
      .out_tdata (bus.out_tdata),
      .out_tlast (bus.out_tlast),
      .psel      (bus.psel),
      .penable   (bus.penable),
      .pwrite    (bus.pwrite),
      .pready    (bus.pready),
      .pslverr   (bus.pslverr),
      .prdata    (bus.prdata),
      .irq       (bus.irq)
  );

  // Hand every transfer at the ports to the model, in a fixed order each cycle
  bit in_reset = 1'b0;
  bit in_payload = 1'b0;
  always @(posedge clk) begin
    if (bus.rst_n !== 1'b1) begin
      if (!in_reset) frb_reduce_model_reset(now());
      in_reset   <= 1'b1;
      in_payload <= 1'b0;
    end else begin
      in_reset <= 1'b0;
      if (bus.in_tvalid === 1'b1 && bus.in_tready === 1'b1) begin
        frb_reduce_model_in_beat(now(), bus.in_tdata, int'(bus.in_tlast), int'(bus.in_tuser));
        if (!in_payload) in_headers++;
        in_payload <= !bus.in_tlast;
        last_in_at = now();
        if (perf_window) perf_beats++;
      end
      if (perf_window && bus.in_tready !== 1'b1) perf_low++;
      if (bus.out_tvalid === 1'b1 && bus.out_tready === 1'b1)
        frb_reduce_model_out_beat(now(), bus.out_tdata, int'(bus.out_tlast));
      if (bus.psel === 1'b1 && bus.penable === 1'b1 && bus.pready === 1'b1)
        frb_reduce_model_apb(now(), int'(bus.pwrite), int'(bus.paddr), int'(bus.pwdata),
                             int'(bus.pstrb), int'(bus.prdata), int'(bus.pslverr));
      frb_reduce_model_irq(now(), int'(bus.irq));
    end
  end

  frb_reduce_tb_tests env;

  // Stop a test that makes no progress or runs too long
  localparam int ERROR_LIMIT = 30;
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 3000000;
    forever begin
      @(posedge clk);
      if (now() - last_progress > WATCHDOG_CYCLES) begin
        $error("watchdog: no output beat, chunk or register access for %0d cycles",
               WATCHDOG_CYCLES);
        $finish;
      end
      if (now() > limit) begin
        $error("watchdog: test ran past %0d cycles", limit);
        $finish;
      end
      if (env != null && env.total_errors() > ERROR_LIMIT) begin
        $error("stopping after %0d errors", env.total_errors());
        frb_reduce_model_report();
        $finish;
      end
    end
  end

  // Run the test named on the command line
  initial begin
    string name;
    int failures;
    int checks;
    if (!$value$plusargs("test=%s", name)) name = "reduce_smoke";
    env = new(bus);
    env.run(name);
    frb_reduce_model_report();
    failures = env.total_errors();
`ifdef FRB_GLS
    failures += dut.known_chk.failures();
`endif
    checks   = env.total_checks();
    $display(
        "[%0d] %s: %0d checks (floor %0d), %0d output packets, %0d input packets, %0d APB transfers",
        now(), name, checks, env.min_checks, env.out_mon.packets, env.in_drv.packets,
        env.apb.transfers);
    if (checks < env.min_checks) begin
      $error("%s made %0d checks, below its floor of %0d", name, checks, env.min_checks);
      failures++;
    end
    if (failures == 0) $display("TEST PASSED %s", name);
    else $error("TEST FAILED %s with %0d errors", name, failures);
    $finish;
  end

endmodule
