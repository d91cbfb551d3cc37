// Congestion-control model self-test

module tb_cc_model;

  `include "frb_cc_model_dpi.svh"

  import "DPI-C" function int cc_model_cases();
  import "DPI-C" function int cc_model_emulation(
    input int unsigned seed,
    input int unsigned cycles
  );

  localparam int unsigned ID_VALUE = 32'h4652_4301;

  string test;
  int unsigned cycles;
  int unsigned seed;
  int failures;
  int errors_before;

  // Call the model once through the imports as a testbench does
  task automatic check_imports();
    $display("case dpi_imports");
    frb_cc_model_reset();
    errors_before = frb_cc_model_errors();
    frb_cc_model_apb(100, 101, 0, 12'h000, 0, 0, ID_VALUE, 0);
    frb_cc_model_apb(102, 103, 0, 12'h038, 0, 0, 0, 1);
    frb_cc_model_cycle(200);
    frb_cc_model_finish(300, 1);
    if (frb_cc_model_errors() != errors_before) begin
      failures++;
      $display("ERROR: the model counted %0d mismatches on a clean ID read",
               frb_cc_model_errors() - errors_before);
    end
    if (frb_cc_model_expected_rate(0, 0, 0) != 0) begin
      failures++;
      $display("ERROR: a flow never enabled has a rate of %0d", frb_cc_model_expected_rate(0, 0, 0));
    end
  endtask

  initial begin
    failures = 0;
    if (!$value$plusargs("test=%s", test)) test = "cases";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 1000000;

    if (test == "emulation") begin
      // A legal engine drawn at random: every model mismatch is a model fault
      seed = $urandom();
      $display("emulation of %0d cycles with seed %0d", cycles, seed);
      failures = cc_model_emulation(seed, cycles);
      if (failures != 0) $display("ERROR: the model counted %0d mismatches on a legal engine", failures);
    end else begin
      failures = cc_model_cases();
      check_imports();
    end

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d failures", failures);
    $finish;
  end

endmodule
