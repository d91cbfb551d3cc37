// Maintenance model imports

import "DPI-C" function void frb_maint_reset();
import "DPI-C" function int frb_maint_reg_write(
  input int addr,
  input int value,
  input int strb,
  input longint t
);
import "DPI-C" function int frb_maint_reg_read(input int addr);
import "DPI-C" function longint frb_maint_first_line();
import "DPI-C" function longint frb_maint_range_lines();
import "DPI-C" function void frb_maint_line(
  input longint la,
  input int resident,
  input int mask
);
import "DPI-C" function int frb_maint_mem_check(
  input longint la,
  input int part,
  input longint t
);
import "DPI-C" function int frb_maint_complete(input longint t);
import "DPI-C" function void frb_maint_drop();
import "DPI-C" function int frb_maint_busy();
import "DPI-C" function int frb_maint_lines();

// Maintenance operations, as in MAINT_CMD.OP
localparam int MAINT_CLEAN = 0;
localparam int MAINT_INVALIDATE = 1;
localparam int MAINT_CLEAN_INVALIDATE = 2;
localparam int MAINT_ZERO = 3;
localparam int STATUS_MAINT_BUSY_BIT = 1;
