// Netlist shell of the congestion-control engine

// The shell takes the engine's name, so that the testbench instantiates it as it is.
// make gls-cc renames the top of the synthesized netlist to frb_cc_gates.
module frb_cc
  import frb_cc_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            db_tvalid,
    output logic            db_tready,
    input  logic [DB_W-1:0] db_tdata,
    input  logic            fb_tvalid,
    output logic            fb_tready,
    input  logic [FB_W-1:0] fb_tdata,
    output logic            gr_tvalid,
    input  logic            gr_tready,
    output logic [GR_W-1:0] gr_tdata,
    input  logic            apb_psel,
    input  logic            apb_penable,
    input  logic            apb_pwrite,
    input  logic [    11:0] apb_paddr,
    input  logic [    31:0] apb_pwdata,
    input  logic [     3:0] apb_pstrb,
    input  logic [     2:0] apb_pprot,
    output logic [    31:0] apb_prdata,
    output logic            apb_pready,
    output logic            apb_pslverr,
    output logic            irq
);

  wire            gates_db_tready;
  wire            gates_fb_tready;
  wire            gates_gr_tvalid;
  wire [GR_W-1:0] gates_gr_tdata;
  wire [    31:0] gates_prdata;
  wire            gates_pready;
  wire            gates_pslverr;
  wire            gates_irq;

  frb_cc_gates gates (
      .clk        (clk),
      .rst_n      (rst_n),
      .db_tvalid  (db_tvalid),
      .db_tready  (gates_db_tready),
      .db_tdata   (db_tdata),
      .fb_tvalid  (fb_tvalid),
      .fb_tready  (gates_fb_tready),
      .fb_tdata   (fb_tdata),
      .gr_tvalid  (gates_gr_tvalid),
      .gr_tready  (gr_tready),
      .gr_tdata   (gates_gr_tdata),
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

  // Delay the outputs by 100 ps. The netlist's flops change them in the time step
  // of the clock edge at which the testbench samples them, and the delay keeps that
  // sampling on the values from before the edge. It must stay below the 1 ns by which
  // the testbench keeps an asynchronous reset away from a rising edge, or the reset
  // checker sees the outputs still high.
  assign #0.1 db_tready = gates_db_tready;
  assign #0.1 fb_tready = gates_fb_tready;
  assign #0.1 gr_tvalid = gates_gr_tvalid;
  assign #0.1 gr_tdata = gates_gr_tdata;
  assign #0.1 apb_prdata = gates_prdata;
  assign #0.1 apb_pready = gates_pready;
  assign #0.1 apb_pslverr = gates_pslverr;
  assign #0.1 irq = gates_irq;

  frb_cc_tb_known_chk known_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .db_tready(gates_db_tready),
      .fb_tready(gates_fb_tready),
      .gr_tvalid(gates_gr_tvalid),
      .gr_tdata (gates_gr_tdata),
      .prdata   (gates_prdata),
      .pready   (gates_pready),
      .pslverr  (gates_pslverr),
      .irq      (gates_irq)
  );

endmodule
