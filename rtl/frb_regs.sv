// APB4 registers

module frb_regs
  import frb_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,

  // APB4
  input  logic                                 apb_psel,
  input  logic                                 apb_penable,
  input  logic                                 apb_pwrite,
  input  logic [APB_ADDR_W-1:0]                apb_paddr,
  input  logic [APB_DATA_W-1:0]                apb_pwdata,
  input  logic [3:0]                           apb_pstrb,
  input  logic [2:0]                           apb_pprot,
  output logic                                 apb_pready,
  output logic [APB_DATA_W-1:0]                apb_prdata,
  output logic                                 apb_pslverr,

  // Partitions
  output logic       [NUM_PARTS-1:0][NUM_WAYS-1:0] regs_slc_way_mask,
  output part_mode_t [NUM_PARTS-1:0]           regs_slc_part_mode,

  // Status and events
  input  logic                                 top_regs_init_done,
  input  slice_evt_t [NUM_SLICES-1:0]          slc_regs_evt,

  output logic                                 irq
);

endmodule
