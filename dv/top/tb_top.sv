// Top-level testbench

module tb_top;
  import frb_pkg::*;
  import frb_tb_pkg::*;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  frb_tb_ctrl_if ctrl (.clk(clk));
  assign rst_n = ctrl.rst_n;

  frb_tb_axi_if s0 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  frb_tb_axi_if s1 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  frb_tb_maxi_if m (
      .clk  (clk),
      .rst_n(rst_n)
  );
  frb_tb_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  frb_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s0_axi_awvalid(s0.awvalid),
      .s0_axi_awready(s0.awready),
      .s0_axi_awid(s0.awid),
      .s0_axi_awaddr(s0.awaddr),
      .s0_axi_awlen(s0.awlen),
      .s0_axi_awsize(s0.awsize),
      .s0_axi_awburst(s0.awburst),
      .s0_axi_awlock(s0.awlock),
      .s0_axi_awcache(s0.awcache),
      .s0_axi_awprot(s0.awprot),
      .s0_axi_awqos(s0.awqos),
      .s0_axi_awuser(s0.awuser),
      .s0_axi_awatop(s0.awatop),
      .s0_axi_wvalid(s0.wvalid),
      .s0_axi_wready(s0.wready),
      .s0_axi_wdata(s0.wdata),
      .s0_axi_wstrb(s0.wstrb),
      .s0_axi_wlast(s0.wlast),
      .s0_axi_bvalid(s0.bvalid),
      .s0_axi_bready(s0.bready),
      .s0_axi_bid(s0.bid),
      .s0_axi_bresp(s0.bresp),
      .s0_axi_arvalid(s0.arvalid),
      .s0_axi_arready(s0.arready),
      .s0_axi_arid(s0.arid),
      .s0_axi_araddr(s0.araddr),
      .s0_axi_arlen(s0.arlen),
      .s0_axi_arsize(s0.arsize),
      .s0_axi_arburst(s0.arburst),
      .s0_axi_arlock(s0.arlock),
      .s0_axi_arcache(s0.arcache),
      .s0_axi_arprot(s0.arprot),
      .s0_axi_arqos(s0.arqos),
      .s0_axi_aruser(s0.aruser),
      .s0_axi_rvalid(s0.rvalid),
      .s0_axi_rready(s0.rready),
      .s0_axi_rid(s0.rid),
      .s0_axi_rdata(s0.rdata),
      .s0_axi_rresp(s0.rresp),
      .s0_axi_rlast(s0.rlast),
      .s1_axi_awvalid(s1.awvalid),
      .s1_axi_awready(s1.awready),
      .s1_axi_awid(s1.awid),
      .s1_axi_awaddr(s1.awaddr),
      .s1_axi_awlen(s1.awlen),
      .s1_axi_awsize(s1.awsize),
      .s1_axi_awburst(s1.awburst),
      .s1_axi_awlock(s1.awlock),
      .s1_axi_awcache(s1.awcache),
      .s1_axi_awprot(s1.awprot),
      .s1_axi_awqos(s1.awqos),
      .s1_axi_awuser(s1.awuser),
      .s1_axi_awatop(s1.awatop),
      .s1_axi_wvalid(s1.wvalid),
      .s1_axi_wready(s1.wready),
      .s1_axi_wdata(s1.wdata),
      .s1_axi_wstrb(s1.wstrb),
      .s1_axi_wlast(s1.wlast),
      .s1_axi_bvalid(s1.bvalid),
      .s1_axi_bready(s1.bready),
      .s1_axi_bid(s1.bid),
      .s1_axi_bresp(s1.bresp),
      .s1_axi_arvalid(s1.arvalid),
      .s1_axi_arready(s1.arready),
      .s1_axi_arid(s1.arid),
      .s1_axi_araddr(s1.araddr),
      .s1_axi_arlen(s1.arlen),
      .s1_axi_arsize(s1.arsize),
      .s1_axi_arburst(s1.arburst),
      .s1_axi_arlock(s1.arlock),
      .s1_axi_arcache(s1.arcache),
      .s1_axi_arprot(s1.arprot),
      .s1_axi_arqos(s1.arqos),
      .s1_axi_aruser(s1.aruser),
      .s1_axi_rvalid(s1.rvalid),
      .s1_axi_rready(s1.rready),
      .s1_axi_rid(s1.rid),
      .s1_axi_rdata(s1.rdata),
      .s1_axi_rresp(s1.rresp),
      .s1_axi_rlast(s1.rlast),
      .m_axi_awvalid(m.awvalid),
      .m_axi_awready(m.awready),
      .m_axi_awid(m.awid),
      .m_axi_awaddr(m.awaddr),
      .m_axi_awlen(m.awlen),
      .m_axi_awsize(m.awsize),
      .m_axi_awburst(m.awburst),
      .m_axi_awcache(m.awcache),
      .m_axi_awprot(m.awprot),
      .m_axi_wvalid(m.wvalid),
      .m_axi_wready(m.wready),
      .m_axi_wdata(m.wdata),
      .m_axi_wstrb(m.wstrb),
      .m_axi_wlast(m.wlast),
      .m_axi_bvalid(m.bvalid),
      .m_axi_bready(m.bready),
      .m_axi_bid(m.bid),
      .m_axi_bresp(m.bresp),
      .m_axi_arvalid(m.arvalid),
      .m_axi_arready(m.arready),
      .m_axi_arid(m.arid),
      .m_axi_araddr(m.araddr),
      .m_axi_arlen(m.arlen),
      .m_axi_arsize(m.arsize),
      .m_axi_arburst(m.arburst),
      .m_axi_arcache(m.arcache),
      .m_axi_arprot(m.arprot),
      .m_axi_rvalid(m.rvalid),
      .m_axi_rready(m.rready),
      .m_axi_rid(m.rid),
      .m_axi_rdata(m.rdata),
      .m_axi_rresp(m.rresp),
      .m_axi_rlast(m.rlast),
      .dig_tvalid(apb.dig_tvalid),
      .dig_tready(apb.dig_tready),
      .dig_tdata(apb.dig_tdata),
      .stash_tvalid(apb.stash_tvalid),
      .stash_tready(apb.stash_tready),
      .stash_tdata(apb.stash_tdata),
      .stash_tlast(apb.stash_tlast),
      .apb_psel(apb.psel),
      .apb_penable(apb.penable),
      .apb_pwrite(apb.pwrite),
      .apb_paddr(apb.paddr),
      .apb_pwdata(apb.pwdata),
      .apb_pstrb(apb.pstrb),
      .apb_pprot(apb.pprot),
      .apb_pready(apb.pready),
      .apb_prdata(apb.prdata),
      .apb_pslverr(apb.pslverr),
      .irq(apb.irq)
  );

  // Protocol checks
  frb_tb_axi_chk s0_chk (
      .clk(clk),
      .rst_n(rst_n),
      .awready(s0.awready),
      .wready(s0.wready),
      .arready(s0.arready),
      .bvalid(s0.bvalid),
      .bready(s0.bready),
      .bid(s0.bid),
      .bresp(s0.bresp),
      .rvalid(s0.rvalid),
      .rready(s0.rready),
      .rid(s0.rid),
      .rdata(s0.rdata),
      .rresp(s0.rresp),
      .rlast(s0.rlast)
  );

  frb_tb_axi_chk s1_chk (
      .clk(clk),
      .rst_n(rst_n),
      .awready(s1.awready),
      .wready(s1.wready),
      .arready(s1.arready),
      .bvalid(s1.bvalid),
      .bready(s1.bready),
      .bid(s1.bid),
      .bresp(s1.bresp),
      .rvalid(s1.rvalid),
      .rready(s1.rready),
      .rid(s1.rid),
      .rdata(s1.rdata),
      .rresp(s1.rresp),
      .rlast(s1.rlast)
  );

  frb_tb_maxi_chk m_chk (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(m.awvalid),
      .awready(m.awready),
      .awid(m.awid),
      .awaddr(m.awaddr),
      .awlen(m.awlen),
      .wvalid(m.wvalid),
      .wready(m.wready),
      .wdata(m.wdata),
      .wstrb(m.wstrb),
      .wlast(m.wlast),
      .arvalid(m.arvalid),
      .arready(m.arready),
      .arid(m.arid),
      .araddr(m.araddr),
      .arlen(m.arlen),
      .bready(m.bready),
      .rready(m.rready)
  );

  frb_tb_apb_chk apb_chk (
      .clk(clk),
      .rst_n(rst_n),
      .pready(apb.pready),
      .irq(apb.irq),
      .dig_tready(apb.dig_tready),
      .stash_tready(apb.stash_tready)
  );

`ifdef FRB_GLS
  // Unknown outputs of the netlist
  frb_tb_known_chk known_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .s0   (s0),
      .s1   (s1),
      .m    (m),
      .apb  (apb)
  );

  // Cover the longest reset walk allowed and some accesses after it
  localparam int KNOWN_MIN_CYCLES = 1200;

  function automatic int known_failures();
    bit enforced;
    enforced = known_chk.enforced;
    known_chk.report();
    $display(
        "known outputs: %0d cycles checked in reset, %0d out of it (%0d since the last release), %0d unknown values%s",
        known_chk.reset_cycles, known_chk.run_cycles, known_chk.since_release, known_chk.errors,
        enforced ? "" : ", not judged without +known_outputs");
    if (!enforced) return 0;
    if (known_chk.reset_cycles == 0 || known_chk.since_release < KNOWN_MIN_CYCLES) begin
      $error(
          "known outputs: checked for %0d cycles in reset and %0d after the release, at least 1 and %0d needed",
          known_chk.reset_cycles, known_chk.since_release, KNOWN_MIN_CYCLES);
      return known_chk.errors + 1;
    end
    return known_chk.errors;
  endfunction
`endif

  frb_tb_env env;

  // Stop a test that makes no progress, or that keeps failing
  initial begin
    longint limit;
    int error_limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 400000;
    if (!$value$plusargs("error_limit=%d", error_limit)) error_limit = 20;
    forever begin
      @(posedge clk);
      if (env != null && (env.port[0].outstanding > 0 || env.port[1].outstanding > 0) &&
          now() - last_progress > WATCHDOG_CYCLES) begin
        $error("watchdog: no response for %0d cycles with %0d + %0d transactions open",
               WATCHDOG_CYCLES, env.port[0].outstanding, env.port[1].outstanding);
        $finish;
      end
      if (now() > limit) begin
        $error("watchdog: test ran past %0d cycles", limit);
        $finish;
      end
      if (env != null && env.total_errors() > error_limit) begin
        $error("stopping after %0d errors", env.total_errors());
        $finish;
      end
    end
  end

  // Run the test named on the command line
  initial begin
    string name;
    int failures;
    if (!$value$plusargs("test=%s", name)) name = "top_smoke";
    env = new(ctrl, s0, s1, m, apb);
    env.atomics_unbuilt = $test$plusargs("atomics_unbuilt");
    env.streams_unbuilt = $test$plusargs("streams_unbuilt");
    if (env.atomics_unbuilt)
      $display("atomics expected to complete with SLVERR (+atomics_unbuilt)");
    if (env.streams_unbuilt)
      $display("stream ports expected to hold TREADY low (+streams_unbuilt)");
    env.run(name);
    failures = env.total_errors();
`ifdef FRB_GLS
    failures += known_failures();
`endif
    frb_model_report();
    for (int i = 0; i < 2; i++) begin
      $display("port %0d: %0d FIXED, %0d INCR, %0d WRAP, %0d narrow, %0d writes with W ahead of AW",
               i, env.port[i].burst_count[0], env.port[i].burst_count[1],
               env.port[i].burst_count[2], env.port[i].narrow_count, env.port[i].w_ahead_count);
    end
    $display(
        "[%0d] %s: %0d checks, %0d + %0d transactions, %0d SLVERR responses, %0d memory reads, %0d memory writes",
        now(), name, env.checks, env.port[0].completed, env.port[1].completed,
        env.port[0].slverr_count + env.port[1].slverr_count, env.mem.reads, env.mem.writes);
    if (failures == 0) $display("TEST PASSED %s", name);
    else $error("TEST FAILED %s with %0d errors", name, failures);
    $finish;
  end

endmodule
