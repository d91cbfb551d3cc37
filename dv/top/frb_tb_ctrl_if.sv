// Clock and reset of the testbench

interface frb_tb_ctrl_if (
    input logic clk
);

  logic rst_n;

endinterface
