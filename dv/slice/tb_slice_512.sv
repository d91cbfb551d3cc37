// Slice testbench at full size

module tb_slice_512;

  tb_slice #(
      .SETS(512),
      .SLICE_ID(2)
  ) u_tb ();

endmodule
