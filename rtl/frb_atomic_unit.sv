// Coalescing buffer and atomic unit

module frb_atomic_unit
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // T1 lookup by set, with the change T2 makes this cycle
    input  logic [ SET_W_MAX-1:0] tp_cb_t1_set,
    output logic [CB_ENTRIES-1:0] cb_tp_t1_set_match,

    // Entry state for T2
    output logic [CB_ENTRIES-1:0]            cb_tp_valid,
    output logic [CB_ENTRIES-1:0][WAY_W-1:0] cb_tp_way,
    output logic [CB_ENTRIES-1:0][SET_W_MAX-1:0] cb_tp_set,
    output logic [      CB_W-1:0]            cb_tp_take_idx,

    // Entry changes from T2
    input logic                 tp_cb_t2_touch_valid,
    input logic [     CB_W-1:0] tp_cb_t2_touch_idx,
    input logic                 tp_cb_t2_take_valid,
    input logic [SET_W_MAX-1:0] tp_cb_t2_set,
    input logic [    WAY_W-1:0] tp_cb_t2_way,
    input logic                 tp_cb_t2_free_valid,
    input logic [     CB_W-1:0] tp_cb_t2_free_idx,

    // Data of the entry that the data stage works on
    input  logic [     CB_W-1:0] da_cb_d2_idx,
    output logic [   LINE_W-1:0] cb_da_d2_line,
    output logic                 cb_da_d2_dirty,
    output logic [SET_W_MAX-1:0] cb_da_d2_set,
    output logic [    WAY_W-1:0] cb_da_d2_way,

    // Entry updates from the data stage
    input logic                 da_cb_d2_write,
    input logic                 da_cb_d2_take,
    input logic                 da_cb_d2_clean,
    input logic [SET_W_MAX-1:0] da_cb_d2_set,
    input logic [    WAY_W-1:0] da_cb_d2_way,
    input logic [   LINE_W-1:0] da_cb_d2_line,

    // Lane ALU on the line in the data stage
    input  logic                 da_cb_d2_alu_valid,
    input  op_kind_e             da_cb_d2_kind,
    input  logic     [ARG_W-1:0] da_cb_d2_arg,
    input  logic     [LINE_W-1:0] da_cb_d2_base,
    input  logic     [DATA_W-1:0] da_cb_d2_operand,
    output logic     [LINE_W-1:0] cb_da_d2_result,

    // Array reads in the data stage, read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                 da_cb_d1_read,
    input logic [SET_W_MAX-1:0] da_cb_d1_set,
    input logic [    WAY_W-1:0] da_cb_d1_way
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int WORD_W = 64;
  localparam int WORD_BYTES = WORD_W / 8;
  localparam int WORDS = LINE_W / WORD_W;
  localparam int WORD_SEL_W = $clog2(WORDS);
  localparam int HALF_WORD_SEL_W = WORD_SEL_W - 1;
  localparam int BYTE_SEL_W = $clog2(WORD_BYTES);

  // Tag side, owned by T2
  logic        [CB_ENTRIES-1:0]                 valid_q;
  logic        [CB_ENTRIES-1:0][ SET_W_MAX-1:0] set_q;
  logic        [CB_ENTRIES-1:0][     WAY_W-1:0] way_q;
  logic        [CB_ENTRIES-1:0][      CB_W-1:0] rank_q;

  // Data side, owned by the data stage
  logic        [CB_ENTRIES-1:0]                 data_dirty_q;
  logic        [CB_ENTRIES-1:0][ SET_W_MAX-1:0] data_set_q;
  logic        [CB_ENTRIES-1:0][     WAY_W-1:0] data_way_q;
  logic        [    LINE_W-1:0]                 line_q      [CB_ENTRIES];

  logic                                         touch;
  logic        [      CB_W-1:0]                 touch_idx;
  logic        [      CB_W-1:0]                 take_idx;

  // ALU operands; the padding and the load and bank flags are not read here
  /* verilator lint_off UNUSEDSIGNAL */
  amo_arg_t                                     amo_arg;
  sketch_arg_t                                  sketch_arg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         is_sketch;
  logic        [LINE_OFF_W-1:0]                 offset;
  logic        [WORD_SEL_W-1:0]                 word_sel;
  logic        [          63:0]                 old_word;
  logic        [          63:0]                 operand_word;
  logic        [    WORD_BYTES-1:0]             byte_en;
  part_mode_t                                   alu_mode;
  logic        [          63:0]                 new_word;

  // Match the T1 set, taking the entry that T2 changes from T2
  always_comb begin
    for (int e = 0; e < CB_ENTRIES; e++) begin
      cb_tp_t1_set_match[e] = valid_q[e] && (set_q[e] == tp_cb_t1_set);
      if (tp_cb_t2_take_valid && (take_idx == CB_W'(e))) begin
        cb_tp_t1_set_match[e] = (tp_cb_t2_set == tp_cb_t1_set);
      end
      if (tp_cb_t2_free_valid && (tp_cb_t2_free_idx == CB_W'(e))) begin
        cb_tp_t1_set_match[e] = 1'b0;
      end
    end
  end

  assign cb_tp_valid = valid_q;
  assign cb_tp_way   = way_q;
  assign cb_tp_set   = set_q;

  // Take the lowest free entry, otherwise the least recently used
  always_comb begin
    take_idx = '0;
    for (int e = CB_ENTRIES - 1; e >= 0; e--) begin
      if (rank_q[e] == CB_W'(CB_ENTRIES - 1)) begin
        take_idx = CB_W'(e);
      end
    end
    for (int e = CB_ENTRIES - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        take_idx = CB_W'(e);
      end
    end
  end

  assign cb_tp_take_idx = take_idx;
  assign touch          = tp_cb_t2_touch_valid || tp_cb_t2_take_valid;
  assign touch_idx      = tp_cb_t2_take_valid ? take_idx : tp_cb_t2_touch_idx;

  // Update the tag side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      for (int e = 0; e < CB_ENTRIES; e++) begin
        rank_q[e] <= CB_W'(e);
      end
    end else begin
      if (tp_cb_t2_take_valid) begin
        valid_q[take_idx] <= 1'b1;
      end
      if (tp_cb_t2_free_valid) begin
        valid_q[tp_cb_t2_free_idx] <= 1'b0;
      end
      if (touch) begin
        for (int e = 0; e < CB_ENTRIES; e++) begin
          if (CB_W'(e) == touch_idx) begin
            rank_q[e] <= '0;
          end else if (rank_q[e] < rank_q[touch_idx]) begin
            rank_q[e] <= rank_q[e] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tp_cb_t2_take_valid) begin
      set_q[take_idx] <= tp_cb_t2_set;
      way_q[take_idx] <= tp_cb_t2_way;
    end
  end

  // Entry of the data stage
  assign cb_da_d2_line  = line_q[da_cb_d2_idx];
  assign cb_da_d2_dirty = data_dirty_q[da_cb_d2_idx];
  assign cb_da_d2_set   = data_set_q[da_cb_d2_idx];
  assign cb_da_d2_way   = data_way_q[da_cb_d2_idx];

  // Update the data side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_dirty_q <= '0;
    end else if (da_cb_d2_write) begin
      data_dirty_q[da_cb_d2_idx] <= 1'b1;
    end else if (da_cb_d2_clean) begin
      data_dirty_q[da_cb_d2_idx] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (da_cb_d2_take) begin
      data_set_q[da_cb_d2_idx] <= da_cb_d2_set;
      data_way_q[da_cb_d2_idx] <= da_cb_d2_way;
    end
  end

  for (genvar e = 0; e < CB_ENTRIES; e++) begin : g_line
    always_ff @(posedge clk) begin
      if (da_cb_d2_write && (da_cb_d2_idx == CB_W'(e))) begin
        line_q[e] <= da_cb_d2_line;
      end
    end
  end

  // Pick the word, operand, lanes and mode of the op; an atomic brings the
  // mode of its ingress check, a sketch update the mode of its slot
  assign amo_arg      = amo_arg_t'(da_cb_d2_arg);
  assign sketch_arg   = sketch_arg_t'(da_cb_d2_arg);
  assign is_sketch    = (da_cb_d2_kind == OP_SKETCH);
  assign offset       = is_sketch ? sketch_arg.offset : amo_arg.offset;
  assign word_sel     = offset[LINE_OFF_W-1:BYTE_SEL_W];
  assign alu_mode     = is_sketch ? sketch_arg.mode : amo_arg.mode;
  assign old_word     = da_cb_d2_base[word_sel*WORD_W+:WORD_W];
  assign operand_word = da_cb_d2_operand[word_sel[HALF_WORD_SEL_W-1:0]*WORD_W+:WORD_W];

  always_comb begin
    logic [3:0] width;
    if (is_sketch) begin
      width = 4'd1 << alu_mode.lane_w;
    end else begin
      width = 4'd1 << amo_arg.size;
    end
    for (int b = 0; b < WORD_BYTES; b++) begin
      byte_en[b] = da_cb_d2_alu_valid && (BYTE_SEL_W'(b) >= offset[BYTE_SEL_W-1:0])
          && ((b - int'(offset[BYTE_SEL_W-1:0])) < int'(width));
    end
  end

  frb_atomic_alu u_alu (
      .alu_old_word (old_word),
      .alu_is_sketch(is_sketch),
      .alu_amo_op   (amo_arg.op),
      .alu_mode     (alu_mode),
      .alu_byte_en  (byte_en),
      .alu_operand  (operand_word),
      .alu_incr     (sketch_arg.incr),
      .alu_new_word (new_word)
  );

  // Put the result word back into the line
  always_comb begin
    cb_da_d2_result = da_cb_d2_base;
    cb_da_d2_result[word_sel*WORD_W+:WORD_W] = new_word;
  end

endmodule
