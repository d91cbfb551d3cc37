// Stream model imports and register map

import "DPI-C" function void frb_sketch_reset();
import "DPI-C" function int frb_sketch_slot_write(
  input int slot,
  input int word,
  input int value
);
import "DPI-C" function int frb_sketch_slot_read(
  input int slot,
  input int word,
  output int value
);
import "DPI-C" function int frb_sketch_arm(
  input int slot,
  input int mask,
  input int lane_w,
  input int add_mode
);
import "DPI-C" function int frb_sketch_retire(input int slot);
import "DPI-C" function void frb_sketch_set_enable(input int on);
import "DPI-C" function int frb_sketch_set_epoch(input int epoch);
import "DPI-C" function int frb_sketch_state(input int slot);
import "DPI-C" function int frb_sketch_next();
import "DPI-C" function int frb_sketch_epoch();
import "DPI-C" function int frb_sketch_slot_ready(input int slot);
import "DPI-C" function int frb_sketch_slot_idle(input int slot);
import "DPI-C" function int frb_sketch_digest(input longint tdata);
import "DPI-C" function int frb_sketch_held();
import "DPI-C" function longint frb_sketch_swaps();
import "DPI-C" function longint frb_sketch_starts();
import "DPI-C" function void frb_sketch_hold_updates(input int on);
import "DPI-C" function longint frb_sketch_digest_drops();
import "DPI-C" function longint frb_sketch_update_drops();
import "DPI-C" function longint frb_sketch_counter_addr(
  input longint base,
  input int k,
  input int lane_w,
  input int row,
  input int counter
);
import "DPI-C" function int frb_sketch_check_bank(
  input int slot,
  output int counters,
  output int saturated
);
import "DPI-C" function longint frb_sketch_bank_bytes(input int slot);
import "DPI-C" function longint frb_sketch_bank_base(input int slot);
import "DPI-C" function void frb_stash_reset();
import "DPI-C" function void frb_stash_enable(
  input longint base,
  input int size_log2
);
import "DPI-C" function void frb_stash_disable();
import "DPI-C" function int frb_stash_beat(
  input bit [DATA_W-1:0] data,
  input int last
);
import "DPI-C" function int frb_stash_cons_write(
  input int value,
  input int prod
);
import "DPI-C" function int frb_stash_prod_check(input int prod);
import "DPI-C" function int frb_stash_issued();
import "DPI-C" function int frb_stash_cons();
import "DPI-C" function longint frb_stash_drops();
import "DPI-C" function longint frb_stash_malformed();
import "DPI-C" function int frb_stash_record_beat(
  input int record,
  input int beat,
  output bit [DATA_W-1:0] data
);
import "DPI-C" function int frb_stash_line_check(
  input longint la,
  input bit [DATA_W-1:0] low,
  input bit [DATA_W-1:0] high,
  input int prod_before
);

// Sketch and stash registers
localparam logic [APB_ADDR_W-1:0] SKETCH_CTRL_ADDR = 12'h080;
localparam logic [APB_ADDR_W-1:0] SKETCH_EPOCH_ADDR = 12'h084;
localparam logic [APB_ADDR_W-1:0] SLOT_CMD_ADDR = 12'h088;
localparam logic [APB_ADDR_W-1:0] SLOT_STATUS_ADDR = 12'h08c;
localparam logic [APB_ADDR_W-1:0] SLOT_INDEX_ADDR = 12'h090;
localparam logic [APB_ADDR_W-1:0] SLOT_DATA_ADDR = 12'h094;
localparam logic [APB_ADDR_W-1:0] STASH_CTRL_ADDR = 12'h0c0;
localparam logic [APB_ADDR_W-1:0] STASH_BASE_LO_ADDR = 12'h0c4;
localparam logic [APB_ADDR_W-1:0] STASH_BASE_HI_ADDR = 12'h0c8;
localparam logic [APB_ADDR_W-1:0] STASH_SIZE_ADDR = 12'h0cc;
localparam logic [APB_ADDR_W-1:0] STASH_PROD_ADDR = 12'h0d0;
localparam logic [APB_ADDR_W-1:0] STASH_CONS_ADDR = 12'h0d4;
localparam logic [APB_ADDR_W-1:0] STASH_DROP_ADDR = 12'h0d8;
localparam logic [APB_ADDR_W-1:0] STASH_MALFORMED_ADDR = 12'h0dc;
localparam logic [APB_ADDR_W-1:0] DIGEST_DROP_ADDR = 12'h194;
localparam logic [APB_ADDR_W-1:0] UPDATE_DROP_ADDR = 12'h198;

// Bits of STATUS and IRQ_STATUS
localparam int STATUS_STASH_READY_BIT = 2;
localparam int STASH_DROP_BIT = 3;
localparam int DIGEST_DROP_BIT = 4;
localparam int SLOT_IDLE_BIT = 5;
localparam int SLOT_READY_BIT = 6;
localparam int STASH_MALFORMED_BIT = 7;
localparam int UPDATE_DROP_BIT = 8;

// Slot states and digest fates, as the model returns them
localparam int MODEL_SLOT_IDLE = 0;
localparam int MODEL_SLOT_CLEARING = 1;
localparam int MODEL_SLOT_READY = 2;
localparam int MODEL_SLOT_ACTIVE = 3;
localparam int MODEL_SLOT_RETIRING = 4;
localparam int MODEL_DIGEST_DROPPED = 1;
localparam int MODEL_DIGEST_HELD = 4;
localparam int MODEL_DIGEST_OVERTAKE = -1;
localparam int MODEL_STASH_DROPPED = 2;

// One epoch of a sketch test
typedef struct packed {
  logic [1:0] lane;
  logic [1:0] add;
  logic [3:0] k;
  logic       count_sketch;
} frb_tb_epoch_t;
