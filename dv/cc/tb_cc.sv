// Congestion-control engine testbench

module tb_cc;
  import frb_cc_pkg::*;
  import frb_cc_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  frb_cc_tb_if bus (.clk(clk));

  frb_cc dut (
      .clk        (clk),
      .rst_n      (bus.rst_n),
      .db_tvalid  (bus.db_tvalid),
      .db_tready  (bus.db_tready),
      .db_tdata   (bus.db_tdata),
      .fb_tvalid  (bus.fb_tvalid),
      .fb_tready  (bus.fb_tready),
      .fb_tdata   (bus.fb_tdata),
      .gr_tvalid  (bus.gr_tvalid),
      .gr_tready  (bus.gr_tready),
      .gr_tdata   (bus.gr_tdata),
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

  frb_cc_tb_chk port_chk (
      .clk      (clk),
      .rst_n    (bus.rst_n),
      .db_tvalid(bus.db_tvalid),
      .db_tready(bus.db_tready),
      .db_tdata (bus.db_tdata),
      .fb_tvalid(bus.fb_tvalid),
      .fb_tready(bus.fb_tready),
      .fb_tdata (bus.fb_tdata),
      .gr_tvalid(bus.gr_tvalid),
      .gr_tready(bus.gr_tready),
      .gr_tdata (bus.gr_tdata),
      .psel     (bus.psel),
      .penable  (bus.penable),
      .pwrite   (bus.pwrite),
      .paddr    (bus.paddr),
      .pwdata   (bus.pwdata),
      .pstrb    (bus.pstrb),
      .prdata   (bus.prdata),
      .pready   (bus.pready),
      .pslverr  (bus.pslverr),
      .irq      (bus.irq)
  );

  `include "frb_cc_tb_mutant.svh"
  `include "frb_cc_tb_runs.svh"
  `include "frb_cc_tb_window.svh"
  `include "frb_cc_tb_interleaved.svh"
  `include "frb_cc_tb_stream.svh"

  frb_cc_tb_stream env;

  // Hand every transfer at the ports to the model and the scoreboard, in a
  // fixed order each cycle: doorbell, feedback, APB, grant. The model takes
  // a grant when it leaves, with the cycle in which it first showed.
  bit in_reset = 1'b0;
  bit grant_pending = 1'b0;
  longint grant_shown = 0;
  longint apb_setup = 0;
  always @(posedge clk) begin
    if (bus.rst_n !== 1'b1) begin
      if (!in_reset) begin
        frb_cc_model_reset();
        if (env != null) env.score.reset();
      end
      in_reset = 1'b1;
      grant_pending = 1'b0;
      cycle_now = 0;
      last_progress = 0;
    end else if (env != null) begin
      in_reset = 1'b0;

      // A tick in this cycle sees the writes completed before it
      env.rates.cycle_end(cycle_now);
      if (bus.db_tvalid === 1'b1 && bus.db_tready === 1'b1) begin
        frb_cc_model_doorbell(32'(cycle_now), 32'(bus.db_tdata[DB_FLOW_LSB+:FLOW_W]),
                              bus.db_tdata[DB_BYTES_LSB+:32]);
        env.score.doorbell(cycle_now, bus.db_tdata);
        last_progress = cycle_now;
      end
      if (bus.fb_tvalid === 1'b1 && bus.fb_tready === 1'b1) begin
        frb_cc_model_feedback(32'(cycle_now), 32'(bus.fb_tdata));
        env.score.feedback(cycle_now, bus.fb_tdata);
        last_progress = cycle_now;
      end
      if (bus.psel === 1'b1 && bus.penable !== 1'b1) apb_setup = cycle_now;
      if (bus.psel === 1'b1 && bus.penable === 1'b1 && bus.pready === 1'b1) begin
        frb_cc_model_apb(32'(apb_setup), 32'(cycle_now), int'(bus.pwrite), 32'(bus.paddr),
                         bus.pwdata, 32'(bus.pstrb), bus.prdata, int'(bus.pslverr));
        env.score.apb(apb_setup, cycle_now, bus.pwrite, bus.paddr, bus.pwdata, bus.pstrb,
                      bus.pslverr);
      end
      if (bus.gr_tvalid === 1'b1 && !grant_pending) begin
        env.score.grant_shown(cycle_now, bus.gr_tdata);
        grant_shown = cycle_now;
        grant_pending = 1'b1;
      end
      if (bus.gr_tvalid === 1'b1 && bus.gr_tready === 1'b1) begin
        frb_cc_model_grant(32'(grant_shown), bus.gr_tdata[31:0], bus.gr_tdata[63:32],
                           bus.gr_tdata[95:64], bus.gr_tdata[127:96]);
        env.score.grant_taken(cycle_now, bus.gr_tdata);
        grant_pending = 1'b0;
        last_progress = cycle_now;
      end
      frb_cc_model_cycle(32'(cycle_now));
      cycle_now++;
    end
  end

  // Stop a test that makes no progress, runs too long or piles up errors
  initial begin
    longint limit;
    longint total = 0;
    int error_limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 1500000;
    if (!$value$plusargs("error_limit=%d", error_limit)) error_limit = ERROR_LIMIT;
    forever begin
      @(posedge clk);
      total++;
      if (bus.rst_n === 1'b1 && cycle_now - last_progress > WATCHDOG_CYCLES) begin
        $error("watchdog: no transfer at any port for %0d cycles", WATCHDOG_CYCLES);
        $finish;
      end
      if (total > limit) begin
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
    int checks;
    if (!$value$plusargs("test=%s", name)) name = "cc_smoke";
    env = new(bus);
    env.run(name);
    failures = env.total_errors();
    checks = env.total_checks();
    $display("[%0d] %s: %0d own checks (floor %0d), %0d model checks, %0d grants, %0d doorbells, %0d feedback, %0d APB transfers, %0d model errors",
             now(), name, checks, env.min_checks, frb_cc_model_checks(), env.score.grants_shown,
             env.db.sent, env.fb.sent, env.apb.transfers, frb_cc_model_errors());
    if (checks < env.min_checks) begin
      $error("%s made %0d checks, below its floor of %0d", name, checks, env.min_checks);
      failures++;
    end
    if (failures == 0) $display("TEST PASSED %s", name);
    else $error("TEST FAILED %s with %0d errors", name, failures);
    $finish;
  end

endmodule
