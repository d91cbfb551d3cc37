// Known-output check for netlist runs

module frb_tb_known_chk
  import frb_pkg::*;
  import frb_tb_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
          frb_tb_axi_if  s0,
          frb_tb_axi_if  s1,
          frb_tb_maxi_if m,
          frb_tb_apb_if  apb
);

  longint reset_cycles;
  longint run_cycles;
  longint since_release;
  int     errors;
  bit     armed;
  bit     enforced;
  longint unknown_count [string];
  longint unknown_first [string];
  longint unknown_last  [string];

  // Count an unknown value, and name the signal the first time
  function automatic void check(logic [DATA_W-1:0] value, string name);
    string where;
    if (!$isunknown(value)) return;
    errors++;
    where = rst_n === 1'b1 ? $sformatf("%0d cycles after the release of reset", since_release) :
        "in reset";
    if (!unknown_count.exists(name)) begin
      unknown_count[name] = 0;
      unknown_first[name] = now();
      if (enforced) $error("[%0d] known outputs: %s is unknown %s", now(), name, where);
      else $display("[%0d] known outputs: %s is unknown %s", now(), name, where);
    end
    unknown_count[name]++;
    unknown_last[name] = now();
  endfunction

  // Fail on an unknown output only where the command line asks for it
  initial enforced = $test$plusargs("known_outputs");

  // List every signal seen unknown
  function automatic void report();
    foreach (unknown_count[name]) begin
      $display("known outputs: %s unknown in %0d cycles, first at cycle %0d, last at cycle %0d",
               name, unknown_count[name], unknown_first[name], unknown_last[name]);
    end
  endfunction

  // Check the control outputs of one subordinate port, and its response payload while valid
  function automatic void check_axi(virtual frb_tb_axi_if port, string name);
    check(DATA_W'(port.awready), {name, "_axi_awready"});
    check(DATA_W'(port.wready), {name, "_axi_wready"});
    check(DATA_W'(port.arready), {name, "_axi_arready"});
    check(DATA_W'(port.bvalid), {name, "_axi_bvalid"});
    check(DATA_W'(port.bresp), {name, "_axi_bresp"});
    check(DATA_W'(port.rvalid), {name, "_axi_rvalid"});
    check(DATA_W'(port.rresp), {name, "_axi_rresp"});
    check(DATA_W'(port.rlast), {name, "_axi_rlast"});
    if (port.bvalid === 1'b1) check(DATA_W'(port.bid), {name, "_axi_bid while BVALID"});
    if (port.rvalid === 1'b1) begin
      check(DATA_W'(port.rid), {name, "_axi_rid while RVALID"});
      if (port.rresp === RESP_OKAY || port.rresp === RESP_EXOKAY) begin
        check(port.rdata, {name, "_axi_rdata while RVALID with OKAY"});
      end
    end
  endfunction

  // Check the memory port's control outputs, and its request payload while valid
  function automatic void check_memory();
    check(DATA_W'(m.awvalid), "m_axi_awvalid");
    check(DATA_W'(m.wvalid), "m_axi_wvalid");
    check(DATA_W'(m.wlast), "m_axi_wlast");
    check(DATA_W'(m.arvalid), "m_axi_arvalid");
    check(DATA_W'(m.bready), "m_axi_bready");
    check(DATA_W'(m.rready), "m_axi_rready");
    if (m.awvalid === 1'b1) begin
      check(DATA_W'({m.awid, m.awaddr, m.awlen, m.awsize, m.awburst}),
            "m_axi_aw payload while AWVALID");
    end
    if (m.wvalid === 1'b1) begin
      check(m.wdata, "m_axi_wdata while WVALID");
      check(DATA_W'(m.wstrb), "m_axi_wstrb while WVALID");
    end
    if (m.arvalid === 1'b1) begin
      check(DATA_W'({m.arid, m.araddr, m.arlen, m.arsize, m.arburst}),
            "m_axi_ar payload while ARVALID");
    end
  endfunction

  function automatic void check_apb();
    check(DATA_W'(apb.dig_tready), "dig_tready");
    check(DATA_W'(apb.stash_tready), "stash_tready");
    check(DATA_W'(apb.pready), "apb_pready");
    check(DATA_W'(apb.pslverr), "apb_pslverr");
    check(DATA_W'(apb.irq), "irq");
    if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pwrite === 1'b0 && apb.pready === 1'b1 &&
        apb.pslverr === 1'b0) begin
      check(DATA_W'(apb.prdata), "apb_prdata on a read");
    end
  endfunction

  // Sample between clock edges, once reset has been asserted
  always @(negedge clk) begin
    if (rst_n === 1'b0) armed = 1'b1;
    if (armed) begin
      check(DATA_W'(rst_n), "rst_n");
      check_axi(s0, "s0");
      check_axi(s1, "s1");
      check_memory();
      check_apb();
      if (rst_n === 1'b1) begin
        run_cycles++;
        since_release++;
      end else begin
        reset_cycles++;
        since_release = 0;
      end
    end
  end

endmodule
