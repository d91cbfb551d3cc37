// Port protocol checks

module frb_cc_tb_chk
  import frb_cc_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            db_tvalid,
    input logic            db_tready,
    input logic [DB_W-1:0] db_tdata,
    input logic            fb_tvalid,
    input logic            fb_tready,
    input logic [FB_W-1:0] fb_tdata,
    input logic            gr_tvalid,
    input logic            gr_tready,
    input logic [GR_W-1:0] gr_tdata,
    input logic            psel,
    input logic            penable,
    input logic            pwrite,
    input logic [    11:0] paddr,
    input logic [    31:0] pwdata,
    input logic [     3:0] pstrb,
    input logic [    31:0] prdata,
    input logic            pready,
    input logic            pslverr,
    input logic            irq
);

  // Outputs low in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !db_tready && !fb_tready && !gr_tvalid && !pready && !irq)
  else $error("db_tready, fb_tready, gr_tvalid, apb_pready or irq high during reset");

  // Known outputs out of reset
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {db_tready, fb_tready, gr_tvalid, pready, irq}
  ))
  else $error("unknown control output");

  a_known_grant :
  assert property (@(posedge clk) disable iff (!rst_n) gr_tvalid |-> !$isunknown(gr_tdata))
  else $error("unknown gr_tdata while gr_tvalid is high");

  a_known_apb :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(
      {prdata, pslverr}
  ))
  else $error("unknown apb_prdata or apb_pslverr in an access phase");

  // Feedback never stalled
  a_fb_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fb_tready)
  else $error("fb_tready low out of reset");

  // Grant held until taken
  a_gr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gr_tvalid && !gr_tready |=> gr_tvalid && $stable(
      gr_tdata
  ))
  else $error("gr_tvalid dropped or gr_tdata changed before gr_tready");

  // Inputs from the testbench held until taken
  a_db_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   db_tvalid && !db_tready |=> db_tvalid && $stable(
      db_tdata
  ))
  else $error("testbench dropped db_tvalid before db_tready");

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ))
  else $error("testbench changed an APB access before apb_pready");

  // Read data and error only when an access completes
  a_apb_prdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(psel && penable && pready && !pwrite) |-> prdata == '0)
  else $error("apb_prdata nonzero outside the completing cycle of a read");

  a_apb_pslverr_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable && pready) |-> !pslverr)
  else $error("apb_pslverr high outside a completing cycle");

  // Reserved grant fields zero
  a_grant_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) gr_tvalid |-> gr_tdata[7:6] == '0 &&
                   gr_tdata[15:10] == '0 && gr_tdata[31:30] == '0 && gr_tdata[127:96] == '0)
  else $error("reserved gr_tdata bits set: %h", gr_tdata);

  // Grant fields in range
  a_grant_length :
  assert property (@(posedge clk) disable iff (!rst_n) gr_tvalid |->
                   gr_tdata[GR_LENGTH_LSB+:MSS_W] >= 1 && gr_tdata[GR_LENGTH_LSB+:MSS_W] <= MSS_MAX)
  else $error("grant LENGTH %0d out of range", gr_tdata[GR_LENGTH_LSB+:MSS_W]);

endmodule
