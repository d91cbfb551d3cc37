// Fribourg-LLC shared types

package frb_pkg;

  // External buses
  localparam int ADDR_W = 40;
  localparam int DATA_W = 256;
  localparam int STRB_W = DATA_W / 8;
  localparam int AXI_ID_W = 8;
  localparam int AXI_USER_W = 3;
  localparam int AXI_LEN_W = 8;
  localparam int ATOP_W = 6;
  localparam int MEM_ID_W = 6;
  localparam int DIG_W = 64;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Lines
  localparam int LINE_BYTES = 64;
  localparam int LINE_OFF_W = 6;
  localparam int LINE_W = LINE_BYTES * 8;
  localparam int LINE_STRB_W = LINE_BYTES;
  localparam int LA_W = ADDR_W - LINE_OFF_W;
  // An end line holds 2^LA_W, the end of the address space
  localparam int END_LA_W = LA_W + 1;
  localparam int HALVES = LINE_W / DATA_W;

  // Slices and their tables
  localparam int NUM_SLICES = 4;
  localparam int SLICE_W = 2;
  localparam int NUM_WAYS = 16;
  localparam int WAY_W = 4;
  localparam int SETS_FULL = 512;
  localparam int SET_W_MAX = 9;
  localparam int NUM_PARTS = 8;
  localparam int PART_W = 3;
  localparam int NUM_MSHRS = 16;
  localparam int MSHR_W = 4;
  localparam int NUM_WBB = 8;
  localparam int WBB_W = 3;
  localparam int POOL_SIZE = 24;
  localparam int POOL_W = 5;
  localparam int CB_ENTRIES = 8;
  localparam int CB_W = 3;

  // Order tracker
  localparam int RD_SLOTS = 32;
  localparam int RD_TAG_W = 5;
  localparam int WR_ENTRIES = 16;
  localparam int WR_TAG_W = 4;

  // AXI subordinate ports
  localparam int NUM_PORTS = 2;

  // Op sources, also the destinations of slice responses
  localparam int NUM_SRC = 5;
  localparam int SRC_W = 3;

  typedef enum logic [SRC_W-1:0] {
    SRC_ING0   = 3'd0,
    SRC_ING1   = 3'd1,
    SRC_SKETCH = 3'd2,
    SRC_STASH  = 3'd3,
    SRC_MAINT  = 3'd4
  } src_e;

  // Line operations
  typedef enum logic [2:0] {
    OP_READ   = 3'd0,
    OP_WRITE  = 3'd1,
    OP_ATOMIC = 3'd2,
    OP_SKETCH = 3'd3,
    OP_STASH  = 3'd4,
    OP_MAINT  = 3'd5,
    OP_EPOCH  = 3'd6
  } op_kind_e;

  typedef enum logic [1:0] {
    AMO_ADD  = 2'd0,
    AMO_SMAX = 2'd1,
    AMO_UMAX = 2'd2
  } amo_op_e;

  typedef enum logic [1:0] {
    MNT_CLEAN       = 2'd0,
    MNT_INVAL       = 2'd1,
    MNT_CLEAN_INVAL = 2'd2,
    MNT_ZERO        = 2'd3
  } maint_op_e;

  typedef enum logic [1:0] {
    LANE_8  = 2'd0,
    LANE_16 = 2'd1,
    LANE_32 = 2'd2
  } lane_w_e;

  typedef enum logic [1:0] {
    ADD_WRAP = 2'd0,
    ADD_USAT = 2'd1,
    ADD_SSAT = 2'd2
  } add_mode_e;

  typedef struct packed {
    add_mode_e add_mode;
    lane_w_e   lane_w;
  } part_mode_t;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  // Per-kind op arguments, carried in op_hdr_t.arg
  localparam int ARG_W = 32;

  typedef struct packed {
    logic [ARG_W-16:0]     pad;
    part_mode_t            mode;  // the mode of the ingress lane-width check
    amo_op_e               op;
    logic [1:0]            size;
    logic                  load;
    logic [LINE_OFF_W-1:0] offset;
  } amo_arg_t;

  typedef struct packed {
    logic [ARG_W-30:0]     pad;
    logic                  bank;
    part_mode_t            mode;
    logic [LINE_OFF_W-1:0] offset;
    logic signed [16:0]    incr;
  } sketch_arg_t;

  // Sketch slot configuration held in flops; base is address bits 39:8
  typedef struct packed {
    logic [ADDR_W-9:0] base;
    logic [3:0]        k;
    logic              count_sketch;
    logic [PART_W-1:0] part;
    part_mode_t        mode;
  } sketch_cfg_t;

  typedef struct packed {
    logic [ARG_W-8:0] pad;
    maint_op_e        op;
    logic             by_way;
    logic [WAY_W-1:0] way;
  } maint_arg_t;

  // Op header, identical on every flit of an op
  typedef struct packed {
    op_kind_e              kind;
    logic [LA_W-1:0]       la;
    logic [PART_W-1:0]     part;
    logic [RD_TAG_W-1:0]   rd_tag;
    logic [WR_TAG_W-1:0]   wr_tag;
    logic                  full;
    logic [ARG_W-1:0]      arg;
  } op_hdr_t;

  // Request flit from a source to a slice. WRITE and STASH send two flits,
  // half 0 then half 1; every other kind sends one.
  typedef struct packed {
    op_hdr_t           hdr;
    logic              half;
    logic              last;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
  } req_flit_t;

  // Response from a slice to the source of an op
  typedef struct packed {
    src_e                dst;
    logic                is_data;
    logic                half;
    logic                last;
    logic [RD_TAG_W-1:0] rd_tag;
    logic [WR_TAG_W-1:0] wr_tag;
    axi_resp_e           resp;
    logic [DATA_W-1:0]   data;
  } rsp_t;

  // Tag pipeline to data array
  typedef struct packed {
    logic                 rd_line;
    logic                 wr_line;
    logic                 wr_zero;
    logic                 use_wd;
    logic                 rsp_data;
    logic                 rsp_ack;
    logic                 to_wbb;
    logic                 victim_done;
    logic                 amo;
    logic                 cb_hit;
    logic [CB_W-1:0]      cb_idx;
    op_kind_e             kind;
    logic [SET_W_MAX-1:0] set;
    logic [WAY_W-1:0]     way;
    logic [POOL_W-1:0]    pool_idx;
    src_e                 dst;
    logic [RD_TAG_W-1:0]  rd_tag;
    logic [WR_TAG_W-1:0]  wr_tag;
    axi_resp_e            resp;
    logic [WBB_W-1:0]     wbb_id;
    logic [MSHR_W-1:0]    mshr_id;
    logic [ARG_W-1:0]     arg;
  } dop_t;

  // Ingress to order tracker: one read visit, given a slot. An AtomicLoad
  // sets amo, and its slice answers with one beat that also acknowledges
  // its write entry.
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [LINE_OFF_W-1:0] offset;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [LINE_OFF_W-1:0] wrap_mask;
    logic [6:0]            beats;
    logic                  last;
    logic                  err;
    logic                  amo;
  } rd_visit_t;

  // Ingress to order tracker: one write burst, given an entry
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic                err;
  } wr_burst_t;

  // Ingress to order tracker: a write visit sent to a slice
  typedef struct packed {
    logic [WR_TAG_W-1:0] entry;
    logic                last;
  } wr_visit_t;

  // Slice to memory interface
  typedef struct packed {
    logic [LA_W-1:0]   la;
    logic [MSHR_W-1:0] id;
  } fill_req_t;

  typedef struct packed {
    logic [MSHR_W-1:0] id;
    axi_resp_e         resp;
    logic              last;
    logic [DATA_W-1:0] data;
  } fill_beat_t;

  typedef struct packed {
    logic [LA_W-1:0]  la;
    logic [WBB_W-1:0] id;
  } wb_req_t;

  typedef struct packed {
    logic              last;
    logic [DATA_W-1:0] data;
  } wb_beat_t;

  typedef struct packed {
    logic [WBB_W-1:0] id;
    axi_resp_e        resp;
  } wb_rsp_t;

  // Data array fill write
  typedef struct packed {
    logic [SET_W_MAX-1:0] set;
    logic [WAY_W-1:0]     way;
    logic                 half;
    logic [DATA_W-1:0]    data;
  } fill_wr_t;

  // Maintenance commands from the engines; software commands come through
  // the maintenance registers and are served in the same arrival order
  localparam int NUM_MNT_ORG = 3;
  localparam int ORG_SLOT0 = 0;
  localparam int ORG_SLOT1 = 1;
  localparam int ORG_STASH = 2;

  // Maintenance command; the range is [start_la, end_la) in line addresses
  typedef struct packed {
    maint_op_e           op;
    logic                by_range;
    logic [PART_W-1:0]   part;
    logic [LA_W-1:0]     start_la;
    logic [END_LA_W-1:0] end_la;
  } maint_cmd_t;

  // Register access handed from the APB block to an engine in the access phase
  typedef struct packed {
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0]            strb;
  } reg_acc_t;

  // Slice events for the counters
  typedef struct packed {
    logic hit;
    logic miss;
    logic wb;
    logic wb_err;
    logic fill_err;
    logic drop;
  } slice_evt_t;

  // AXI5 subordinate channels
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [ADDR_W-1:0]     addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
    logic [AXI_USER_W-1:0] user;
    logic [ATOP_W-1:0]     atop;
  } axi_aw_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [ADDR_W-1:0]     addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
    logic [AXI_USER_W-1:0] user;
  } axi_ar_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [DATA_W-1:0]   data;
    axi_resp_e           resp;
    logic                last;
  } axi_r_t;

  // AXI4 manager channels on the memory side
  typedef struct packed {
    logic [MEM_ID_W-1:0]  id;
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [3:0]           cache;
    logic [2:0]           prot;
  } maxi_a_t;

  typedef struct packed {
    logic [MEM_ID_W-1:0] id;
    axi_resp_e           resp;
  } maxi_b_t;

  typedef struct packed {
    logic [MEM_ID_W-1:0] id;
    logic [DATA_W-1:0]   data;
    axi_resp_e           resp;
    logic                last;
  } maxi_r_t;

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;

  // AWATOP encodings
  localparam logic [1:0] ATOP_NONE = 2'b00;
  localparam logic [1:0] ATOP_STORE = 2'b01;
  localparam logic [1:0] ATOP_LOAD = 2'b10;
  localparam logic [2:0] ATOP_OP_ADD = 3'b000;
  localparam logic [2:0] ATOP_OP_SMAX = 3'b100;
  localparam logic [2:0] ATOP_OP_UMAX = 3'b110;

  // Register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_PART_MASK0 = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_PART_MODE0 = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_SKETCH_CTRL = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_SKETCH_EPOCH = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_CMD = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_STATUS = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_INDEX = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_DATA = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_CTRL = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_BASE_LO = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_BASE_HI = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_SIZE = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_PROD = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_CONS = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_DROP = 12'h0D8;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_MALFORMED = 12'h0DC;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_CMD = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_START_LO = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_START_HI = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_END_LO = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_END_HI = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_STATUS = 12'h114;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HIT = 12'h180;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_MISS = 12'h184;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_WB = 12'h188;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_WB_ERR = 12'h18C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_FILL_ERR = 12'h190;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DIGEST_DROP = 12'h194;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_UPDATE_DROP = 12'h198;

  localparam logic [31:0] BLOCK_ID = 32'h4652_4201;

  // Interrupt status bits
  localparam int IRQ_WB_ERR = 0;
  localparam int IRQ_FILL_ERR = 1;
  localparam int IRQ_MAINT_DONE = 2;
  localparam int IRQ_STASH_DROP = 3;
  localparam int IRQ_DIGEST_DROP = 4;
  localparam int IRQ_SLOT_IDLE = 5;
  localparam int IRQ_SLOT_READY = 6;
  localparam int IRQ_STASH_MALFORMED = 7;
  localparam int IRQ_UPDATE_DROP = 8;
  localparam int IRQ_W = 9;

  // Slice of a line: XOR of the seventeen 2-bit groups
  function automatic logic [SLICE_W-1:0] slice_of(input logic [LA_W-1:0] la);
    logic [SLICE_W-1:0] acc;
    acc = '0;
    for (int g = 0; g < LA_W / SLICE_W; g++) begin
      acc ^= la[g*SLICE_W+:SLICE_W];
    end
    return acc;
  endfunction

endpackage
