// Netlist shell of the reduction engine

module frb_reduce_tb_gls
  import frb_reduce_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_tvalid,
    output logic              in_tready,
    input  logic [DATA_W-1:0] in_tdata,
    input  logic              in_tlast,
    input  logic              in_tuser,
    output logic              out_tvalid,
    input  logic              out_tready,
    output logic [DATA_W-1:0] out_tdata,
    output logic              out_tlast,
    input  logic              apb_psel,
    input  logic              apb_penable,
    input  logic              apb_pwrite,
    input  logic [      11:0] apb_paddr,
    input  logic [      31:0] apb_pwdata,
    input  logic [       3:0] apb_pstrb,
    input  logic [       2:0] apb_pprot,
    output logic [      31:0] apb_prdata,
    output logic              apb_pready,
    output logic              apb_pslverr,
    output logic              irq
);

  wire              gates_in_tready;
  wire              gates_out_tvalid;
  wire [DATA_W-1:0] gates_out_tdata;
  wire              gates_out_tlast;
  wire [      31:0] gates_prdata;
  wire              gates_pready;
  wire              gates_pslverr;
  wire              gates_irq;

  frb_reduce gates (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_tvalid  (in_tvalid),
      .in_tready  (gates_in_tready),
      .in_tdata   (in_tdata),
      .in_tlast   (in_tlast),
      .in_tuser   (in_tuser),
      .out_tvalid (gates_out_tvalid),
      .out_tready (out_tready),
      .out_tdata  (gates_out_tdata),
      .out_tlast  (gates_out_tlast),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (gates_prdata),
      .apb_pready (gates_pready),
      .apb_pslverr(gates_pslverr),
      .irq        (gates_irq)
  );

  // Delay the outputs by a tenth of a cycle. The netlist's flops change them in
  // the time step of the clock edge at which the testbench samples them, and the
  // delay keeps that sampling on the values from before the edge.
  assign #1 in_tready = gates_in_tready;
  assign #1 out_tvalid = gates_out_tvalid;
  assign #1 out_tdata = gates_out_tdata;
  assign #1 out_tlast = gates_out_tlast;
  assign #1 apb_prdata = gates_prdata;
  assign #1 apb_pready = gates_pready;
  assign #1 apb_pslverr = gates_pslverr;
  assign #1 irq = gates_irq;

  frb_reduce_tb_known_chk known_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_tready (gates_in_tready),
      .out_tvalid(gates_out_tvalid),
      .out_tdata (gates_out_tdata),
      .out_tlast (gates_out_tlast),
      .prdata    (gates_prdata),
      .pready    (gates_pready),
      .pslverr   (gates_pslverr),
      .irq       (gates_irq)
  );

endmodule
