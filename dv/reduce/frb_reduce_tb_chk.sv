// Port protocol checks

module frb_reduce_tb_chk
  import frb_reduce_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              in_tready,
    input logic              out_tvalid,
    input logic              out_tready,
    input logic [DATA_W-1:0] out_tdata,
    input logic              out_tlast,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic              pready,
    input logic              pslverr,
    input logic [      31:0] prdata,
    input logic              irq
);

  // Outputs low in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !in_tready && !out_tvalid && !pready && !irq)
  else $error("in_tready, out_tvalid, apb_pready or irq high during reset");

  // Still closed in the first cycle after reset
  a_first_cycle_closed :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !in_tready && !pready)
  else $error("in_tready or apb_pready high in the first cycle after reset");

  // Known outputs out of reset
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_tready, out_tvalid, out_tlast, pready, irq}
  ))
  else $error("unknown control output");

  a_known_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid |-> !$isunknown(out_tdata))
  else $error("unknown out_tdata while out_tvalid is high");

  a_known_apb :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(
      {prdata, pslverr}
  ))
  else $error("unknown apb_prdata or apb_pslverr in an access phase");

  // Output held until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_tvalid && !out_tready |=> out_tvalid && $stable(
      out_tdata
  ) && $stable(
      out_tlast
  ))
  else $error("out_tvalid dropped or out_tdata changed before out_tready");

  a_out_last_low :
  assert property (@(posedge clk) disable iff (!rst_n) !out_tvalid |-> !out_tlast)
  else $error("out_tlast high while out_tvalid is low");

  // Read data and error only in an access phase
  a_apb_prdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable && !pwrite) |-> prdata == '0)
  else $error("apb_prdata nonzero outside the access phase of a read");

  a_apb_pslverr_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable) |-> !pslverr)
  else $error("apb_pslverr high outside an access phase");

  // Accesses complete without wait states
  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready)
  else $error("APB access phase with apb_pready low");

endmodule
