// Known-output check for netlist runs

module frb_cc_tb_known_chk
  import frb_cc_pkg::*;
  import frb_cc_tb_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            db_tready,
    input logic            fb_tready,
    input logic            gr_tvalid,
    input logic [GR_W-1:0] gr_tdata,
    input logic [    31:0] prdata,
    input logic            pready,
    input logic            pslverr,
    input logic            irq
);

  // A run must see reset and the traffic that follows it
  localparam int MIN_CYCLES_AFTER_RELEASE = 100;

  longint reset_cycles;
  longint run_cycles;
  longint since_release;
  int     errors;
  bit     armed;
  bit     enforced;
  longint unknown_count [string];
  longint unknown_first [string];
  longint unknown_last  [string];

  // Fail on an unknown output only where the command line asks for it
  initial enforced = $test$plusargs("known_outputs");

  // Count an unknown value, and name the signal the first time
  function automatic void check(logic [GR_W-1:0] value, string name);
    string where;
    if (!$isunknown(value)) return;
    errors++;
    where = rst_n === 1'b1 ? $sformatf("%0d cycles after the release of reset", since_release) :
        "in reset";
    if (!unknown_count.exists(name)) begin
      unknown_count[name] = 0;
      unknown_first[name] = $time / CLK_PERIOD;
      if (enforced) $error("[%0t] known outputs: %s is unknown %s", $time, name, where);
      else $display("[%0t] known outputs: %s is unknown %s", $time, name, where);
    end
    unknown_count[name]++;
    unknown_last[name] = $time / CLK_PERIOD;
  endfunction

  // Sample between clock edges, once reset has been asserted
  always @(negedge clk) begin
    if (rst_n === 1'b0) armed = 1'b1;
    if (armed) begin
      check(GR_W'(rst_n), "rst_n");
      check(GR_W'(db_tready), "db_tready");
      check(GR_W'(fb_tready), "fb_tready");
      check(GR_W'(gr_tvalid), "gr_tvalid");
      if (gr_tvalid === 1'b1) check(gr_tdata, "gr_tdata while gr_tvalid");
      check(GR_W'(pready), "apb_pready");
      check(GR_W'(pslverr), "apb_pslverr");
      check(GR_W'(prdata), "apb_prdata");
      check(GR_W'(irq), "irq");
      if (rst_n === 1'b1) begin
        run_cycles++;
        since_release++;
      end else begin
        reset_cycles++;
        since_release = 0;
      end
    end
  end

  // Print the summary after the testbench's verdict, and fail a judged run here,
  // because the testbench does not ask this checker for its count
  final begin
    foreach (unknown_count[name]) begin
      $display("known outputs: %s unknown in %0d cycles, first at clock period %0d, last at %0d",
               name, unknown_count[name], unknown_first[name], unknown_last[name]);
    end
    $display(
        "known outputs: %0d cycles checked in reset, %0d out of it (%0d since the last release), %0d unknown values%s",
        reset_cycles, run_cycles, since_release, errors,
        enforced ? "" : ", not judged without +known_outputs");
    if (enforced) begin
      if (reset_cycles == 0 || since_release < MIN_CYCLES_AFTER_RELEASE)
        $error(
            "known outputs: checked for %0d cycles in reset and %0d after the release, at least 1 and %0d needed",
            reset_cycles, since_release, MIN_CYCLES_AFTER_RELEASE);
      if (errors > 0) $error("known outputs: %0d unknown values", errors);
    end
  end

endmodule
