// Known-output check for netlist runs

module frb_reduce_tb_known_chk
  import frb_reduce_pkg::*;
  import frb_reduce_tb_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              in_tready,
    input logic              out_tvalid,
    input logic [DATA_W-1:0] out_tdata,
    input logic              out_tlast,
    input logic [      31:0] prdata,
    input logic              pready,
    input logic              pslverr,
    input logic              irq
);

  // A run must see reset and the accesses and packets that follow it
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

  // Sample between clock edges, once reset has been asserted
  always @(negedge clk) begin
    if (rst_n === 1'b0) armed = 1'b1;
    if (armed) begin
      check(DATA_W'(rst_n), "rst_n");
      check(DATA_W'(in_tready), "in_tready");
      check(DATA_W'(out_tvalid), "out_tvalid");
      check(DATA_W'(out_tlast), "out_tlast");
      if (out_tvalid === 1'b1) check(out_tdata, "out_tdata while out_tvalid");
      check(DATA_W'(pready), "apb_pready");
      check(DATA_W'(pslverr), "apb_pslverr");
      check(DATA_W'(prdata), "apb_prdata");
      check(DATA_W'(irq), "irq");
      if (rst_n === 1'b1) begin
        run_cycles++;
        since_release++;
      end else begin
        reset_cycles++;
        since_release = 0;
      end
    end
  end

  // Print the summary, and count the failures when judged
  function automatic int failures();
    foreach (unknown_count[name]) begin
      $display("known outputs: %s unknown in %0d cycles, first at cycle %0d, last at cycle %0d",
               name, unknown_count[name], unknown_first[name], unknown_last[name]);
    end
    $display(
        "known outputs: %0d cycles checked in reset, %0d out of it (%0d since the last release), %0d unknown values%s",
        reset_cycles, run_cycles, since_release, errors,
        enforced ? "" : ", not judged without +known_outputs");
    if (!enforced) return 0;
    if (reset_cycles == 0 || since_release < MIN_CYCLES_AFTER_RELEASE) begin
      $error(
          "known outputs: checked for %0d cycles in reset and %0d after the release, at least 1 and %0d needed",
          reset_cycles, since_release, MIN_CYCLES_AFTER_RELEASE);
      return errors + 1;
    end
    return errors;
  endfunction

endmodule
