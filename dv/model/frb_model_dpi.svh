// Reference model imports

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
