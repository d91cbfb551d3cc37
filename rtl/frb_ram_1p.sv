// Single-port RAM wrapper

module frb_ram_1p #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 256,
  localparam int AW = $clog2(DEPTH)
) (
  input  logic             clk,
  input  logic             ce,
  input  logic             we,
  input  logic [AW-1:0]    addr,
  input  logic [WIDTH-1:0] wdata,
  output logic [WIDTH-1:0] rdata
);

endmodule
