// Register header testbench

module tb_regs_header;

  import "DPI-C" function int frb_regs_h_check();

  initial begin
    int errors;
    errors = frb_regs_h_check();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
