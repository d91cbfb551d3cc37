// Testbench macros

`ifndef FRB_TB_DEFS_SVH
`define FRB_TB_DEFS_SVH

// Delay the block's outputs on a netlist run. Its flops change outputs in the
// same time step as the testbench samples them at the clock edge, and the
// delay keeps that sampling on the values from before the edge.
`ifdef FRB_GLS
`define FRB_TB_OUT_DELAY #1
`else
`define FRB_TB_OUT_DELAY
`endif

`endif
