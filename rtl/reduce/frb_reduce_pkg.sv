// Reduction engine types

package frb_reduce_pkg;

  // Sizes
  localparam int DATA_W = 256;
  localparam int JOBS = 8;
  localparam int JOB_W = 3;
  localparam int SLOTS = 64;
  localparam int SLOT_W = 6;
  localparam int RANKS = 32;
  localparam int RANK_W = 5;
  localparam int COUNT_W = 5;
  localparam int MAX_BEATS = 8;
  localparam int BEAT_W = 3;
  localparam int BEATS_W = 4;
  localparam int BUF_BEATS = 32;
  localparam int BUF_W = 5;
  localparam int DESC_DEPTH = 32;
  localparam int BANKS = 4;
  localparam int BANK_W = 2;
  localparam int BANK_ROWS = 256;
  localparam int BANK_ROW_W = 8;
  // The slot table counts its S1 op against the op FIFO before the FIFO sees
  // it, so the FIFO needs three entries or more to pass one op a cycle. Four
  // fill the store that three would take.
  localparam int OP_FIFO_DEPTH = 4;
  localparam int OUT_FIFO_DEPTH = 4;
  localparam int WQ_DEPTH = 2;
  localparam int INFLIGHT_W = 7;

  // Header fields of TDATA
  localparam int HDR_JOB_LSB = 0;
  localparam int HDR_SLOT_LSB = 8;
  localparam int HDR_VERSION_BIT = 16;
  localparam int HDR_RANK_LSB = 24;
  localparam int HDR_KIND_LSB = 32;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h00C;
  localparam logic [11:0] REG_CNT_ACCEPTED = 12'h010;
  localparam logic [11:0] REG_CNT_RESULTS = 12'h014;
  localparam logic [11:0] REG_CNT_RESENDS = 12'h018;
  localparam logic [11:0] REG_CNT_DUPLICATES = 12'h01C;
  localparam logic [11:0] REG_CNT_MALFORMED = 12'h020;
  localparam logic [11:0] REG_CNT_DISABLED = 12'h024;
  localparam logic [11:0] REG_JOB_BASE = 12'h100;
  localparam int REG_JOB_STRIDE = 16;
  localparam logic [3:0] REG_JOB_CFG = 4'h0;
  localparam logic [3:0] REG_JOB_OP = 4'h4;
  localparam logic [3:0] REG_JOB_CTRL = 4'h8;
  localparam logic [3:0] REG_JOB_STATUS = 4'hC;
  localparam logic [31:0] ID_VALUE = 32'h4652_5201;

  // Interrupt causes
  localparam int IRQ_MALFORMED = 0;
  localparam int IRQ_SATURATED = 1;
  localparam int IRQ_CLEAR_DONE = 2;
  localparam int IRQ_W = 3;

  typedef enum logic [2:0] {
    OP_SUM     = 3'd0,
    OP_SUM_SAT = 3'd1,
    OP_MAX_S   = 3'd2,
    OP_MAX_U   = 3'd3,
    OP_MIN_S   = 3'd4,
    OP_MIN_U   = 3'd5
  } op_e;

  typedef enum logic [1:0] {
    LANE_8  = 2'd0,
    LANE_16 = 2'd1,
    LANE_32 = 2'd2
  } lane_e;

  typedef enum logic [1:0] {
    KIND_NONE   = 2'd0,
    KIND_RESULT = 2'd1,
    KIND_RESEND = 2'd2
  } kind_e;

  // What a contribution does to its slot version
  typedef enum logic [1:0] {
    ACT_STORE  = 2'd0,
    ACT_ADD    = 2'd1,
    ACT_RESEND = 2'd2,
    ACT_DROP   = 2'd3
  } act_e;

  // Configuration of one job, valid while the job is enabled or busy
  typedef struct packed {
    logic [SLOT_W-1:0]  base;
    logic [SLOT_W:0]    count;
    logic [RANK_W:0]    workers;
    logic [BEATS_W-1:0] beats;
    op_e                op;
    lane_e              lane;
  } job_cfg_t;

  // Header fields as they travel with a packet
  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic [SLOT_W-1:0] slot;
    logic              version;
    logic [RANK_W-1:0] rank;
  } hdr_t;

  // Committed contribution, ingress to slot table
  typedef struct packed {
    hdr_t             hdr;
    logic [BUF_W-1:0] buf_addr;
  } desc_t;

  // Decided contribution, slot table to accumulator
  typedef struct packed {
    act_e               act;
    logic               result;
    hdr_t               hdr;
    logic [SLOT_W-1:0]  slot_index;
    logic [BUF_W-1:0]   buf_addr;
    logic [BEATS_W-1:0] beats;
    op_e                op;
    lane_e              lane;
  } slot_op_t;

  // Output beat, accumulator to egress
  typedef struct packed {
    logic              header;
    kind_e             kind;
    hdr_t              hdr;
    logic              last;
    logic [DATA_W-1:0] data;
  } out_beat_t;

  // State of one slot version
  typedef struct packed {
    logic [RANKS-1:0]   seen;
    logic [COUNT_W-1:0] count;
  } slot_version_t;

  // Slot table word: version 1 above version 0
  typedef struct packed {slot_version_t [1:0] version;} slot_state_t;

  localparam int SLOT_STATE_W = $bits(slot_state_t);

  // Clear walk request, registers to slot table
  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic [SLOT_W-1:0] base;
    logic [SLOT_W:0]   count;
  } clear_req_t;

  // Event of one job
  typedef struct packed {
    logic             valid;
    logic [JOB_W-1:0] job;
  } job_event_t;

  // Header word of a packet
  function automatic logic [DATA_W-1:0] header_word(input kind_e kind, input hdr_t hdr);
    logic [DATA_W-1:0] word;
    word                       = '0;
    word[HDR_JOB_LSB+:JOB_W]   = hdr.job;
    word[HDR_SLOT_LSB+:SLOT_W] = hdr.slot;
    word[HDR_VERSION_BIT]      = hdr.version;
    word[HDR_RANK_LSB+:RANK_W] = hdr.rank;
    word[HDR_KIND_LSB+:2]      = kind;
    return word;
  endfunction

  // Header fields of an input beat
  function automatic hdr_t header_fields(input logic [DATA_W-1:0] word);
    hdr_t hdr;
    hdr.job     = word[HDR_JOB_LSB+:JOB_W];
    hdr.slot    = word[HDR_SLOT_LSB+:SLOT_W];
    hdr.version = word[HDR_VERSION_BIT];
    hdr.rank    = word[HDR_RANK_LSB+:RANK_W];
    return hdr;
  endfunction

  // Bank of beat b of slot s: (s + b) mod 4
  // The slot index turns the bank sequence, so back-to-back parts of one
  // beat on consecutive slots read and write different banks.
  /* verilator lint_off UNUSEDSIGNAL */  // only the low bits of both turn the bank
  function automatic logic [BANK_W-1:0] bank_of(
      input logic [SLOT_W-1:0] slot_index, input logic [BEAT_W-1:0] beat);
    return slot_index[BANK_W-1:0] + beat[BANK_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bank row of beat b of a slot version, unique within the bank of bank_of
  function automatic logic [BANK_ROW_W-1:0] bank_row(
      input logic [SLOT_W-1:0] slot_index, input logic version, input logic [BEAT_W-1:0] beat);
    return {slot_index, version, beat[BEAT_W-1]};
  endfunction

endpackage
