// Top-level testbench classes

package frb_tb_pkg;
  import frb_pkg::*;

  // Reference model
  import "DPI-C" function void frb_model_init(input int seed);
  import "DPI-C" function void frb_model_reset();
  import "DPI-C" function void frb_model_set_part(
    input int part,
    input int mask,
    input int lane_w,
    input int add_mode
  );
  import "DPI-C" function void frb_model_set_rd_err(
    input longint la,
    input int on
  );
  import "DPI-C" function void frb_model_set_amo_built(input int on);
  import "DPI-C" function void frb_model_set_amo_strict(input int on);
  import "DPI-C" function void frb_model_set_part_unsettled(
    input int part,
    input int on
  );
  import "DPI-C" function void frb_model_allow_part_lane(
    input int part,
    input int lane_w
  );
  import "DPI-C" function void frb_model_mem_read(
    input longint la,
    input int half,
    output bit [DATA_W-1:0] data
  );
  import "DPI-C" function void frb_model_mem_write(
    input longint la,
    input int half,
    input bit [DATA_W-1:0] data,
    input bit [STRB_W-1:0] strb
  );
  import "DPI-C" function void frb_model_wb_lost(
    input longint la,
    input longint t_aw,
    input longint t_b
  );
  import "DPI-C" function int frb_model_rd_begin(
    input int port,
    input int id,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int part,
    input int lock,
    input longint t
  );
  import "DPI-C" function int frb_model_rd_beat(
    input int handle,
    input int beat,
    input bit [DATA_W-1:0] data,
    input int resp,
    input longint t
  );
  import "DPI-C" function void frb_model_rd_end(input int handle);
  import "DPI-C" function int frb_model_wr_begin(
    input int port,
    input int id,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int part,
    input int lock,
    input int atop
  );
  import "DPI-C" function void frb_model_wr_data(
    input int handle,
    input int beat,
    input bit [DATA_W-1:0] data,
    input bit [STRB_W-1:0] strb
  );
  import "DPI-C" function void frb_model_wr_issue(
    input int handle,
    input longint t
  );
  import "DPI-C" function int frb_model_wr_resp(
    input int handle,
    input int resp,
    input longint t
  );
  import "DPI-C" function int frb_model_amo_rdata(
    input int handle,
    input int beat,
    input bit [DATA_W-1:0] data,
    input int resp,
    input int last,
    input longint t
  );
  import "DPI-C" function int frb_model_outstanding();
  import "DPI-C" function void frb_model_report();
  import "DPI-C" function int frb_model_touched_count();
  import "DPI-C" function longint frb_model_touched_la(input int index);
  import "DPI-C" function int frb_model_amo_resp(
    input int atop,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int part
  );

  import "DPI-C" function longint unsigned frb_model_amo_alu(
    input longint unsigned old,
    input longint unsigned operand,
    input int bytes,
    input int op,
    input int lane_w,
    input int add_mode
  );
  import "DPI-C" function int frb_model_counter_open(
    input longint addr,
    input int size,
    input int part,
    input longint t
  );
  import "DPI-C" function longint frb_model_counter_init(input int id);
  import "DPI-C" function int frb_model_counter_check(
    input int id,
    input longint final_value
  );
  import "DPI-C" function int frb_model_counter_checks();
  import "DPI-C" function int frb_model_amo_old_checks();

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
