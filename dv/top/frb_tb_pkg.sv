// Top-level testbench classes

package frb_tb_pkg;
  import frb_pkg::*;

  // Reference model
  `include "frb_model_dpi.svh"

  localparam int CLK_PERIOD = 10;
  localparam int WATCHDOG_CYCLES = 20000;

  // Time of the last response on any port, for the watchdog
  longint last_progress = 0;

  function automatic longint now();
    return longint'($time / CLK_PERIOD);
  endfunction

  // Give a line address in a chosen slice and set
  function automatic logic [LA_W-1:0] make_la(int slice, int set, longint tag);
    logic [LA_W-1:0] la;
    la = '0;
    la[33:11] = tag[22:0];
    la[10:2] = set[8:0];
    la[1:0] = slice_of(la) ^ slice[1:0];
    return la;
  endfunction

  // Active byte lanes of one beat, as the AXI address rules give them
  function automatic void beat_lanes(input logic [ADDR_W-1:0] addr, input int len, input int size,
                                     input int burst, input int beat, output int low,
                                     output int high);
    longint bytes;
    longint aligned;
    longint address;
    longint total;
    longint boundary;
    bytes   = longint'(1) << size;
    aligned = (longint'(addr) / bytes) * bytes;
    if (burst == 0 || beat == 0) begin
      low  = int'(longint'(addr) % (DATA_W / 8));
      high = int'(aligned % (DATA_W / 8) + bytes - 1);
    end else begin
      address = aligned + longint'(beat) * bytes;
      if (burst == 2) begin
        total = bytes * longint'(len + 1);
        boundary = (longint'(addr) / total) * total;
        if (address >= boundary + total) address -= total;
      end
      low  = int'(address % (DATA_W / 8));
      high = low + int'(bytes) - 1;
    end
  endfunction

  `include "frb_tb_stream_model.svh"
  `include "frb_tb_maint_model.svh"
  `include "frb_tb_txn.svh"
  `include "frb_tb_axi_manager.svh"
  `include "frb_tb_mem_model.svh"
  `include "frb_tb_apb_manager.svh"
  `include "frb_tb_traffic.svh"
  `include "frb_tb_env.svh"

endpackage
