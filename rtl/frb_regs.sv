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

    // Status and events
    input logic                        top_regs_init_done,
    /* verilator lint_off UNUSEDSIGNAL */  // drop events feed the sketch counters
    input slice_evt_t [NUM_SLICES-1:0] slc_regs_evt,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic irq
);

  localparam int WORD_W = APB_ADDR_W - 2;
  localparam int BYTES = APB_DATA_W / 8;
  localparam int PART_IDX_W = PART_W;
  localparam int EVT_SUM_W = $clog2(NUM_SLICES + 1);
  localparam part_mode_t PART_MODE_RESET = '{add_mode: ADD_WRAP, lane_w: LANE_32};

  typedef enum logic [2:0] {
    CNT_HIT      = 3'd0,
    CNT_MISS     = 3'd1,
    CNT_WB       = 3'd2,
    CNT_WB_ERR   = 3'd3,
    CNT_FILL_ERR = 3'd4
  } counter_e;

  localparam int NUM_COUNTERS = 5;

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_PART_MASK,
    SEL_PART_MODE,
    SEL_COUNTER
  } reg_sel_e;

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

  logic                                           access;
  logic                                           write;
  logic        [      WORD_W-1:0]                 word;
  reg_decode_t                                    decode_setup;
  reg_decode_t                                    decode;
  logic        [  APB_DATA_W-1:0]                 byte_mask;
  logic        [  APB_DATA_W-1:0]                 read_value;
  logic        [  APB_DATA_W-1:0]                 counter_value;
  /* verilator lint_off UNUSEDSIGNAL */  // no register built yet is wider than 16 bits
  logic        [  APB_DATA_W-1:0]                 merged;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // Eight-word groups of the per-partition registers
  localparam logic [WORD_W-4:0] PART_MASK_GROUP = REG_PART_MASK0[APB_ADDR_W-1:5];
  localparam logic [WORD_W-4:0] PART_MODE_GROUP = REG_PART_MODE0[APB_ADDR_W-1:5];

  // Decode the word address
  assign word = apb_paddr[APB_ADDR_W-1:2];

  always_comb begin
    decode_setup = '{sel: SEL_NONE, index: '0, read_only: 1'b0};
    if (word[WORD_W-1:3] == PART_MASK_GROUP) begin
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
        default: decode_setup = '{sel: SEL_NONE, index: '0, read_only: 1'b0};
      endcase
    end
  end

  // Hold the decode from the setup phase, so the access phase starts from a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode <= '{sel: SEL_NONE, index: '0, read_only: 1'b0};
    end else if (apb_psel && !apb_penable) begin
      decode <= decode_setup;
    end
  end

  // Access phase, byte lanes and write checks
  assign access = apb_psel && apb_penable && ready_q;
  assign write  = access && apb_pwrite;

  always_comb begin
    for (int b = 0; b < BYTES; b++) begin
      byte_mask[b*8+:8] = {8{apb_pstrb[b]}};
    end
  end

  assign merged = (read_value & ~byte_mask) | (apb_pwdata & byte_mask);
  assign mode_new = part_mode_t'(merged[$bits(part_mode_t)-1:0]);
  assign mode_reserved = (mode_new.lane_w == 2'd3) || (mode_new.add_mode == 2'd3);
  assign refused       = (decode.sel == SEL_NONE) || decode.read_only ||
    ((decode.sel == SEL_PART_MODE) && mode_reserved);
  assign write_ok = write && !refused;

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
      SEL_ID:         read_value = BLOCK_ID;
      SEL_STATUS:     read_value = APB_DATA_W'(top_regs_init_done);
      SEL_IRQ_STATUS: read_value = APB_DATA_W'(irq_status_q);
      SEL_IRQ_ENABLE: read_value = APB_DATA_W'(irq_enable_q);
      SEL_PART_MASK:  read_value = APB_DATA_W'(way_mask_q[decode.index]);
      SEL_PART_MODE:  read_value = APB_DATA_W'(part_mode_q[decode.index]);
      SEL_COUNTER:    read_value = counter_value;
      default:        read_value = '0;
    endcase
  end

  assign apb_pready  = ready_q;
  assign apb_prdata  = (access && !apb_pwrite) ? read_value : '0;
  assign apb_pslverr = access && ((decode.sel == SEL_NONE) || (apb_pwrite && refused));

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
    end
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

  // Register slice events once; the slices sit far from this block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else begin
      evt_q <= slc_regs_evt;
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
    end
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
