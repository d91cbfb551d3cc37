// APB4 registers

module frb_regs
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */  // byte offset within a word is ignored
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are not checked
    input  logic [           2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    // Partitions
    output logic       [NUM_PARTS-1:0][NUM_WAYS-1:0] regs_slc_way_mask,
    output part_mode_t [NUM_PARTS-1:0]               regs_slc_part_mode,

    // Sketch register window
    output logic                      regs_skt_acc_valid,
    output reg_acc_t                  regs_skt_acc,
    input  logic                      skt_regs_acc_ready,
    input  logic     [APB_DATA_W-1:0] skt_regs_acc_rdata,
    input  logic                      skt_regs_acc_err,

    // Stash register window
    output logic                      regs_stash_acc_valid,
    output reg_acc_t                  regs_stash_acc,
    input  logic                      stash_regs_acc_ready,
    input  logic     [APB_DATA_W-1:0] stash_regs_acc_rdata,
    input  logic                      stash_regs_acc_err,

    // Maintenance register window
    output logic                      regs_mnt_acc_valid,
    output reg_acc_t                  regs_mnt_acc,
    input  logic                      mnt_regs_acc_ready,
    input  logic     [APB_DATA_W-1:0] mnt_regs_acc_rdata,
    input  logic                      mnt_regs_acc_err,

    // Engine status
    input logic                 stash_regs_ring_en,
    input logic [   PART_W-1:0] stash_regs_ring_part,
    input logic                 stash_regs_work_busy,
    input logic [   PART_W-1:0] stash_regs_work_part,
    input logic [NUM_PARTS-1:0] skt_regs_part_busy,
    input logic                 stash_regs_ready,
    input logic                 mnt_regs_busy,

    // Engine events
    input logic skt_regs_digest_drop,
    input logic skt_regs_slot_idle,
    input logic skt_regs_slot_ready,
    input logic stash_regs_drop,
    input logic stash_regs_malformed,
    input logic mnt_regs_done,

    // Status and events
    input logic                        top_regs_init_done,
    input slice_evt_t [NUM_SLICES-1:0] slc_regs_evt,

    output logic irq
);

  localparam int WORD_W = APB_ADDR_W - 2;
  localparam int BYTES = APB_DATA_W / 8;
  localparam int PART_IDX_W = PART_W;
  localparam int EVT_SUM_W = $clog2(NUM_SLICES + 1);
  localparam part_mode_t PART_MODE_RESET = '{add_mode: ADD_WRAP, lane_w: LANE_32};

  typedef enum logic [2:0] {
    CNT_HIT         = 3'd0,
    CNT_MISS        = 3'd1,
    CNT_WB          = 3'd2,
    CNT_WB_ERR      = 3'd3,
    CNT_FILL_ERR    = 3'd4,
    CNT_DIGEST_DROP = 3'd5,
    CNT_UPDATE_DROP = 3'd6
  } counter_e;

  localparam int NUM_COUNTERS = 7;

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_PART_MASK,
    SEL_PART_MODE,
    SEL_COUNTER,
    SEL_SKETCH,
    SEL_STASH,
    SEL_MAINT
  } reg_sel_e;

  typedef struct packed {
    logic digest_drop;
    logic slot_idle;
    logic slot_ready;
    logic stash_drop;
    logic stash_malformed;
    logic maint_done;
  } engine_evt_t;

  typedef struct packed {
    reg_sel_e   sel;
    logic [2:0] index;
    logic       read_only;
  } reg_decode_t;

  logic                                           ready_q;
  logic        [   NUM_PARTS-1:0][  NUM_WAYS-1:0] way_mask_q;
  part_mode_t  [   NUM_PARTS-1:0]                 part_mode_q;
  logic        [       IRQ_W-1:0]                 irq_status_q;
  logic        [       IRQ_W-1:0]                 irq_enable_q;
  logic        [NUM_COUNTERS-1:0][APB_DATA_W-1:0] counter_q;
  slice_evt_t  [  NUM_SLICES-1:0]                 evt_q;
  engine_evt_t                                    engine_evt_q;
  reg_acc_t                                       acc_q;

  logic                                           access;
  logic                                           write;
  logic        [      WORD_W-1:0]                 word;
  reg_decode_t                                    decode_setup;
  reg_decode_t                                    decode;
  logic        [  APB_DATA_W-1:0]                 byte_mask;
  logic        [  APB_DATA_W-1:0]                 read_value;
  logic        [  APB_DATA_W-1:0]                 counter_value;
  /* verilator lint_off UNUSEDSIGNAL */  // no local register is wider than 16 bits
  logic        [  APB_DATA_W-1:0]                 merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           phase;
  logic                                           window_ready;
  logic        [  APB_DATA_W-1:0]                 window_rdata;
  logic                                           window_err;
  logic                                           local_sel;
  logic        [   NUM_PARTS-1:0]                 part_busy;
  logic                                           busy_mask_empty;
  part_mode_t                                     mode_new;
  logic                                           mode_reserved;
  logic                                           refused;
  logic                                           write_ok;
  logic        [NUM_COUNTERS-1:0][ EVT_SUM_W-1:0] evt_sum;
  logic        [       IRQ_W-1:0]                 irq_set;
  logic        [       IRQ_W-1:0]                 irq_clear;

  // Word addresses of the single registers
  localparam logic [WORD_W-1:0] WORD_ID = REG_ID[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_STATUS = REG_STATUS[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_IRQ_STATUS = REG_IRQ_STATUS[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CNT_HIT = REG_CNT_HIT[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CNT_MISS = REG_CNT_MISS[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CNT_WB = REG_CNT_WB[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CNT_WB_ERR = REG_CNT_WB_ERR[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CNT_FILL_ERR = REG_CNT_FILL_ERR[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CNT_DIGEST_DROP = REG_CNT_DIGEST_DROP[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CNT_UPDATE_DROP = REG_CNT_UPDATE_DROP[APB_ADDR_W-1:2];

  // Engine windows: 16 words of sketch, 16 of stash, 32 of maintenance
  localparam logic [WORD_W-5:0] SKETCH_WINDOW = REG_SKETCH_CTRL[APB_ADDR_W-1:6];
  localparam logic [WORD_W-5:0] STASH_WINDOW = REG_STASH_CTRL[APB_ADDR_W-1:6];
  localparam logic [WORD_W-6:0] MAINT_WINDOW = REG_MAINT_CMD[APB_ADDR_W-1:7];

  // Eight-word groups of the per-partition registers
  localparam logic [WORD_W-4:0] PART_MASK_GROUP = REG_PART_MASK0[APB_ADDR_W-1:5];
  localparam logic [WORD_W-4:0] PART_MODE_GROUP = REG_PART_MODE0[APB_ADDR_W-1:5];

  // Decode the word address
  assign word = apb_paddr[APB_ADDR_W-1:2];

  always_comb begin
    decode_setup = '{sel: SEL_NONE, index: '0, read_only: 1'b0};
    if (word[WORD_W-1:4] == SKETCH_WINDOW) begin
      decode_setup = '{sel: SEL_SKETCH, index: '0, read_only: 1'b0};
    end else if (word[WORD_W-1:4] == STASH_WINDOW) begin
      decode_setup = '{sel: SEL_STASH, index: '0, read_only: 1'b0};
    end else if (word[WORD_W-1:5] == MAINT_WINDOW) begin
      decode_setup = '{sel: SEL_MAINT, index: '0, read_only: 1'b0};
    end else if (word[WORD_W-1:3] == PART_MASK_GROUP) begin
      decode_setup = '{sel: SEL_PART_MASK, index: word[2:0], read_only: 1'b0};
    end else if (word[WORD_W-1:3] == PART_MODE_GROUP) begin
      decode_setup = '{sel: SEL_PART_MODE, index: word[2:0], read_only: 1'b0};
    end else begin
      case (word)
        WORD_ID: decode_setup = '{sel: SEL_ID, index: '0, read_only: 1'b1};
        WORD_STATUS: decode_setup = '{sel: SEL_STATUS, index: '0, read_only: 1'b1};
        WORD_IRQ_STATUS: decode_setup = '{sel: SEL_IRQ_STATUS, index: '0, read_only: 1'b0};
        WORD_IRQ_ENABLE: decode_setup = '{sel: SEL_IRQ_ENABLE, index: '0, read_only: 1'b0};
        WORD_CNT_HIT: decode_setup = '{sel: SEL_COUNTER, index: CNT_HIT, read_only: 1'b1};
        WORD_CNT_MISS: decode_setup = '{sel: SEL_COUNTER, index: CNT_MISS, read_only: 1'b1};
        WORD_CNT_WB: decode_setup = '{sel: SEL_COUNTER, index: CNT_WB, read_only: 1'b1};
        WORD_CNT_WB_ERR: decode_setup = '{sel: SEL_COUNTER, index: CNT_WB_ERR, read_only: 1'b1};
        WORD_CNT_FILL_ERR:
        decode_setup = '{sel: SEL_COUNTER, index: CNT_FILL_ERR, read_only: 1'b1};
        WORD_CNT_DIGEST_DROP:
        decode_setup = '{sel: SEL_COUNTER, index: CNT_DIGEST_DROP, read_only: 1'b1};
        WORD_CNT_UPDATE_DROP:
        decode_setup = '{sel: SEL_COUNTER, index: CNT_UPDATE_DROP, read_only: 1'b1};
        default: decode_setup = '{sel: SEL_NONE, index: '0, read_only: 1'b0};
      endcase
    end
  end

  // Hold the decode and the access from the setup phase, so the access phase
  // and the engine windows start from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode <= '{sel: SEL_NONE, index: '0, read_only: 1'b0};
      acc_q  <= '0;
    end else if (apb_psel && !apb_penable) begin
      decode <= decode_setup;
      acc_q  <= '{write: apb_pwrite, addr: apb_paddr, wdata: apb_pwdata, strb: apb_pstrb};
    end
  end

  // Forward the engine windows
  assign phase = apb_psel && apb_penable && ready_q;

  assign regs_skt_acc_valid = phase && (decode.sel == SEL_SKETCH);
  assign regs_stash_acc_valid = phase && (decode.sel == SEL_STASH);
  assign regs_mnt_acc_valid = phase && (decode.sel == SEL_MAINT);
  assign regs_skt_acc = acc_q;
  assign regs_stash_acc = acc_q;
  assign regs_mnt_acc = acc_q;

  always_comb begin
    window_ready = 1'b1;
    window_rdata = '0;
    window_err   = 1'b0;
    case (decode.sel)
      SEL_SKETCH: begin
        window_ready = skt_regs_acc_ready;
        window_rdata = skt_regs_acc_rdata;
        window_err   = skt_regs_acc_err;
      end
      SEL_STASH: begin
        window_ready = stash_regs_acc_ready;
        window_rdata = stash_regs_acc_rdata;
        window_err   = stash_regs_acc_err;
      end
      SEL_MAINT: begin
        window_ready = mnt_regs_acc_ready;
        window_rdata = mnt_regs_acc_rdata;
        window_err   = mnt_regs_acc_err;
      end
      default: begin
        window_ready = 1'b1;
        window_rdata = '0;
        window_err   = 1'b0;
      end
    endcase
  end

  assign local_sel = (decode.sel != SEL_SKETCH) && (decode.sel != SEL_STASH) &&
      (decode.sel != SEL_MAINT);

  // Access phase, byte lanes and write checks
  assign access = phase && window_ready;
  assign write = access && apb_pwrite;

  always_comb begin
    for (int b = 0; b < BYTES; b++) begin
      byte_mask[b*8+:8] = {8{apb_pstrb[b]}};
    end
  end

  assign merged = (read_value & ~byte_mask) | (apb_pwdata & byte_mask);
  assign mode_new = part_mode_t'(merged[$bits(part_mode_t)-1:0]);
  assign mode_reserved = (mode_new.lane_w == 2'd3) || (mode_new.add_mode == 2'd3);

  // Keep a way in every partition that an engine's commands or records may still need
  always_comb begin
    part_busy = skt_regs_part_busy;
    if (stash_regs_ring_en) begin
      part_busy[stash_regs_ring_part] = 1'b1;
    end
    if (stash_regs_work_busy) begin
      part_busy[stash_regs_work_part] = 1'b1;
    end
  end

  assign busy_mask_empty = (decode.sel == SEL_PART_MASK) && part_busy[decode.index] &&
      (merged[NUM_WAYS-1:0] == '0);
  assign refused = (decode.sel == SEL_NONE) || decode.read_only ||
      ((decode.sel == SEL_PART_MODE) && mode_reserved) || busy_mask_empty;
  assign write_ok = write && local_sel && !refused;

  // Read mux
  always_comb begin
    counter_value = '0;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      if (decode.index == 3'(c)) begin
        counter_value = counter_q[c];
      end
    end
  end

  always_comb begin
    read_value = '0;
    case (decode.sel)
      SEL_ID: read_value = BLOCK_ID;
      SEL_STATUS: read_value = APB_DATA_W'({stash_regs_ready, mnt_regs_busy, top_regs_init_done});
      SEL_IRQ_STATUS: read_value = APB_DATA_W'(irq_status_q);
      SEL_IRQ_ENABLE: read_value = APB_DATA_W'(irq_enable_q);
      SEL_PART_MASK: read_value = APB_DATA_W'(way_mask_q[decode.index]);
      SEL_PART_MODE: read_value = APB_DATA_W'(part_mode_q[decode.index]);
      SEL_COUNTER: read_value = counter_value;
      default: read_value = '0;
    endcase
  end

  // Answer from the window or from the local registers; PREADY waits for the window
  assign apb_pready = ready_q && window_ready;

  always_comb begin
    apb_prdata  = '0;
    apb_pslverr = 1'b0;
    if (access && local_sel) begin
      apb_prdata  = apb_pwrite ? '0 : read_value;
      apb_pslverr = (decode.sel == SEL_NONE) || (apb_pwrite && refused);
    end else if (access) begin
      apb_prdata  = (apb_pwrite || window_err) ? '0 : window_rdata;
      apb_pslverr = window_err;
    end
  end

  // Hold PREADY low until reset has ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Partition registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_mask_q  <= '1;
      part_mode_q <= {NUM_PARTS{PART_MODE_RESET}};
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (write_ok && (decode.sel == SEL_PART_MASK) && (decode.index == PART_IDX_W'(p))) begin
          way_mask_q[p] <= merged[NUM_WAYS-1:0];
        end
        if (write_ok && (decode.sel == SEL_PART_MODE) && (decode.index == PART_IDX_W'(p))) begin
          part_mode_q[p] <= mode_new;
        end
      end
    end
  end

  assign regs_slc_way_mask = way_mask_q;
  assign regs_slc_part_mode = part_mode_q;

  // Interrupt status and enable; an event wins over a clearing write
  assign irq_clear = (write_ok && (decode.sel == SEL_IRQ_STATUS)) ?
    (apb_pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]) : '0;

  always_comb begin
    irq_set = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      irq_set[IRQ_WB_ERR] |= evt_q[s].wb_err;
      irq_set[IRQ_FILL_ERR] |= evt_q[s].fill_err;
      irq_set[IRQ_UPDATE_DROP] |= evt_q[s].drop;
    end
    irq_set[IRQ_MAINT_DONE]      = engine_evt_q.maint_done;
    irq_set[IRQ_STASH_DROP]      = engine_evt_q.stash_drop;
    irq_set[IRQ_DIGEST_DROP]     = engine_evt_q.digest_drop;
    irq_set[IRQ_SLOT_IDLE]       = engine_evt_q.slot_idle;
    irq_set[IRQ_SLOT_READY]      = engine_evt_q.slot_ready;
    irq_set[IRQ_STASH_MALFORMED] = engine_evt_q.stash_malformed;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      if ((irq_set != '0) || (irq_clear != '0)) begin
        irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      end
      if (write_ok && (decode.sel == SEL_IRQ_ENABLE)) begin
        irq_enable_q <= merged[IRQ_W-1:0];
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Register slice and engine events once; their sources sit far from this block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q        <= '0;
      engine_evt_q <= '0;
    end else begin
      evt_q <= slc_regs_evt;
      engine_evt_q <= '{
          digest_drop: skt_regs_digest_drop,
          slot_idle: skt_regs_slot_idle,
          slot_ready: skt_regs_slot_ready,
          stash_drop: stash_regs_drop,
          stash_malformed: stash_regs_malformed,
          maint_done: mnt_regs_done
      };
    end
  end

  // Sum events over the slices
  always_comb begin
    evt_sum = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      evt_sum[CNT_HIT] += EVT_SUM_W'(evt_q[s].hit);
      evt_sum[CNT_MISS] += EVT_SUM_W'(evt_q[s].miss);
      evt_sum[CNT_WB] += EVT_SUM_W'(evt_q[s].wb);
      evt_sum[CNT_WB_ERR] += EVT_SUM_W'(evt_q[s].wb_err);
      evt_sum[CNT_FILL_ERR] += EVT_SUM_W'(evt_q[s].fill_err);
      evt_sum[CNT_UPDATE_DROP] += EVT_SUM_W'(evt_q[s].drop);
    end
    evt_sum[CNT_DIGEST_DROP] = EVT_SUM_W'(engine_evt_q.digest_drop);
  end

  // Event counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        if (evt_sum[c] != '0) begin
          counter_q[c] <= counter_q[c] + APB_DATA_W'(evt_sum[c]);
        end
      end
    end
  end

endmodule
