// Congestion-control model self-test

module tb_cc_model;

  `include "frb_cc_model_dpi.svh"

  import "DPI-C" function int cc_model_cases();

  localparam int unsigned ID_VALUE = 32'h4652_4301;

  int failures;
  int errors_before;

  initial begin
    // Run the hand-worked cases
    failures = cc_model_cases();

    // Call the model once through the imports as a testbench does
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

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d cases", failures);
    $finish;
  end

endmodule
