// Slice data array and data stage

module frb_data_array
  import frb_pkg::*;
#(
    parameter int SETS = SETS_FULL
) (
    input logic clk,
    input logic rst_n,

    // Ops leaving T2
    input  logic tp_da_op_valid,
    output logic da_tp_op_ready,
    input  dop_t tp_da_op,

    // Fill beats, written ahead of every other access
    input logic     mshr_da_fill_valid,
    input fill_wr_t mshr_da_fill,

    // Write data and strobes from the op pool, one cycle after the read
    output logic                   da_pool_wd_rd_en,
    output logic [     POOL_W-1:0] da_pool_wd_rd_idx,
    input  logic [     LINE_W-1:0] pool_da_wd_data,
    input  logic [LINE_STRB_W-1:0] pool_da_wd_strb,

    // Lines to the write-back buffer
    output logic              da_wbb_line_valid,
    input  logic              wbb_da_line_ready,
    output logic [ WBB_W-1:0] da_wbb_line_id,
    output logic [LINE_W-1:0] da_wbb_line_data,

    // Victim read out, so the MSHR may send its read
    output logic              da_mshr_victim_valid,
    output logic [MSHR_W-1:0] da_mshr_victim_id,

    // Op finished with its pool entry
    output logic              da_pool_done_valid,
    output logic [POOL_W-1:0] da_pool_done_idx,

    // Responses
    output logic da_slc_rsp_valid,
    input  logic slc_da_rsp_ready,
    output rsp_t da_slc_rsp,

    // Coalescing buffer entry of the data stage
    output logic [     CB_W-1:0] da_cb_d2_idx,
    input  logic [   LINE_W-1:0] cb_da_d2_line,
    input  logic                 cb_da_d2_dirty,
    /* verilator lint_off UNUSEDSIGNAL */
    // Upper set bits are unused in a slice with fewer sets
    input  logic [SET_W_MAX-1:0] cb_da_d2_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [    WAY_W-1:0] cb_da_d2_way,
    output logic                 da_cb_d2_write,
    output logic                 da_cb_d2_take,
    output logic                 da_cb_d2_clean,
    output logic [SET_W_MAX-1:0] da_cb_d2_set,
    output logic [    WAY_W-1:0] da_cb_d2_way,
    output logic [   LINE_W-1:0] da_cb_d2_line,

    // Lane ALU
    output logic                  da_cb_d2_alu_valid,
    output op_kind_e              da_cb_d2_kind,
    output logic     [ ARG_W-1:0] da_cb_d2_arg,
    output logic     [LINE_W-1:0] da_cb_d2_base,
    output logic     [DATA_W-1:0] da_cb_d2_operand,
    input  logic     [LINE_W-1:0] cb_da_d2_result,

    // Array reads, for the buffer checker
    output logic                 da_cb_d1_read,
    output logic [SET_W_MAX-1:0] da_cb_d1_set,
    output logic [    WAY_W-1:0] da_cb_d1_way
);

  localparam int SET_W = $clog2(SETS);
  localparam int ROWS = SETS / 2;
  localparam int ROW_W = SET_W - 1;
  localparam int NUM_PAIRS = NUM_WAYS * 2;
  localparam int PAIR_W = WAY_W + 1;
  localparam int HALF_STRB_W = LINE_STRB_W / HALVES;
  localparam int RSP_DEPTH = 2;
  localparam int RSP_CNT_W = 2;

  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [ROW_W-1:0] row_t;

  // Spread the ways of neighbouring sets over the pairs. A sketch bank or a
  // ring fills one way of consecutive sets, and with the plain {way, set[0]}
  // select a displacement write and the next read would meet in one pair half
  // the time.
  function automatic pair_t pair_of(input logic [WAY_W-1:0] way, input logic [WAY_W:0] set_low);
    return {way ^ set_low[WAY_W:1], set_low[0]};
  endfunction

  // Op queue in front of the macros
  logic                  op_valid_d1;
  logic                  op_fire_d1;
  dop_t                  op_d1;
  pair_t                 pair_d1;
  row_t                  row_d1;
  logic                  read_d1;
  logic                  queue_valid;
  pair_t                 pair_in;
  pair_t                 pair_queue;
  logic                  fill_blocks_in;
  logic                  fill_blocks_queue;
  logic                  write_blocks_in;
  logic                  write_blocks_queue;
  logic                  fill_blocks_d1;
  logic                  write_blocks_d1;
  logic                  queue_push;
  logic                  queue_pop;
  dop_t                  queue_op;
  /* verilator lint_off UNUSEDSIGNAL */
  // The queue count is not needed, ready comes from the queue itself
  logic  [          1:0] op_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Data stage register
  logic                  op_valid_d2_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the offset of an atomic argument is read here
  dop_t                  op_d2_q;
  amo_arg_t              amo_arg_d2;
  /* verilator lint_on UNUSEDSIGNAL */
  pair_t                 pair_d2;
  row_t                  row_d2;
  logic                  op_fire_d2;
  logic                  write_d2;
  logic                  rsp_room_d2;
  logic                  wbb_ok_d2;
  logic                  write_ok_d2;

  // Coalescing buffer in the data stage
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the op field of a maintenance argument is read
  maint_arg_t            maint_arg_d2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  maint_d2;
  logic                  cb_copy_d2;
  logic                  cb_evict_d2;
  logic                  cb_drop_d2;
  logic                  cb_update_d2;
  logic                  cb_take_d2;
  logic                  displace_d2;
  logic                  array_write_d2;
  pair_t                 write_pair_d2;
  row_t                  write_row_d2;
  logic  [   LINE_W-1:0] base_line_d2;
  logic  [   LINE_W-1:0] merged_line_d2;
  logic  [   LINE_W-1:0] result_line_d2;
  logic  [   LINE_W-1:0] array_line_d2;
  logic                  one_beat_d2;

  // Read again a line whose macro was written while the data stage held it
  logic                  reread_q;
  logic                  fill_meets_d2;
  logic                  reread_issue;
  logic                  hold_d2;

  // Fill beat
  pair_t                 fill_pair;
  row_t                  fill_row;

  // Macro buses
  logic  [   DATA_W-1:0] macro_rdata        [NUM_PAIRS] [HALVES];
  logic  [   DATA_W-1:0] line_half_d2       [   HALVES];
  logic  [   DATA_W-1:0] write_bus          [   HALVES];

  // Response queue
  rsp_t                  rsp_queue_q        [RSP_DEPTH];
  logic  [RSP_CNT_W-1:0] rsp_count_q;
  logic                  rsp_rd_ptr_q;
  logic                  rsp_wr_ptr_q;
  rsp_t                  rsp_beat0_d2;
  rsp_t                  rsp_beat1_d2;
  logic                  rsp_has_beat_d2;
  logic                  rsp_pop;
  logic                  rsp_push0;
  logic                  rsp_push1;
  logic  [RSP_CNT_W-1:0] rsp_push_count;

  // Queue ops that cannot go to the macros at once, so that ready comes from the queue count
  assign queue_push  = tp_da_op_valid && (queue_valid || !op_fire_d1);
  assign queue_pop   = queue_valid && op_fire_d1;
  assign op_valid_d1 = queue_valid || tp_da_op_valid;
  assign op_d1       = queue_valid ? queue_op : tp_da_op;

  frb_fifo #(
      .T    (dop_t),
      .DEPTH(2)
  ) u_op_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(da_tp_op_ready),
      .push_data (tp_da_op),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_op),
      .count     (op_queue_count)
  );

  // Locate the accesses
  assign pair_d1   = pair_of(op_d1.way, op_d1.set[WAY_W:0]);
  assign row_d1    = op_d1.set[SET_W-1:1];
  assign read_d1   = op_d1.rd_line;
  assign pair_d2   = pair_of(op_d2_q.way, op_d2_q.set[WAY_W:0]);
  assign row_d2    = op_d2_q.set[SET_W-1:1];
  assign fill_pair = pair_of(mshr_da_fill.way, mshr_da_fill.set[WAY_W:0]);
  assign fill_row  = mshr_da_fill.set[SET_W-1:1];

  // Decode the coalescing buffer work of the data stage
  assign maint_arg_d2 = maint_arg_t'(op_d2_q.arg);
  assign amo_arg_d2 = amo_arg_t'(op_d2_q.arg);
  assign maint_d2 = (op_d2_q.kind == OP_MAINT);
  assign cb_copy_d2 = op_d2_q.cb_hit && maint_d2
      && ((maint_arg_d2.op == MNT_CLEAN) || (maint_arg_d2.op == MNT_CLEAN_INVAL));
  assign cb_evict_d2 = op_d2_q.cb_hit && op_d2_q.to_wbb && !cb_copy_d2;
  assign cb_drop_d2 = cb_evict_d2 || (op_d2_q.cb_hit && maint_d2
      && ((maint_arg_d2.op == MNT_INVAL) || (maint_arg_d2.op == MNT_CLEAN_INVAL)));
  assign cb_update_d2 = op_d2_q.cb_hit && op_d2_q.wr_line && !cb_evict_d2 && !cb_copy_d2;
  assign cb_take_d2 = op_d2_q.amo && !op_d2_q.cb_hit;
  assign displace_d2 = cb_take_d2 && cb_da_d2_dirty;
  assign array_write_d2 = (op_d2_q.wr_line && !cb_update_d2) || displace_d2;
  assign one_beat_d2 = (op_d2_q.kind == OP_ATOMIC);

  // Decide whether the data stage completes
  always_comb begin
    rsp_room_d2 = 1'b1;
    if (op_d2_q.rsp_data && !one_beat_d2) begin
      rsp_room_d2 = (rsp_count_q == '0);
    end else if (op_d2_q.rsp_data || op_d2_q.rsp_ack) begin
      rsp_room_d2 = (rsp_count_q < RSP_CNT_W'(RSP_DEPTH));
    end
  end

  assign wbb_ok_d2 = !op_d2_q.to_wbb || wbb_da_line_ready;
  assign write_ok_d2 = !array_write_d2 || !mshr_da_fill_valid;
  assign op_fire_d2 = op_valid_d2_q && !reread_q && rsp_room_d2 && wbb_ok_d2 && write_ok_d2;
  assign write_d2 = op_fire_d2 && array_write_d2;
  assign write_pair_d2 = displace_d2 ? pair_of(cb_da_d2_way, cb_da_d2_set[WAY_W:0]) : pair_d2;
  assign write_row_d2 = displace_d2 ? cb_da_d2_set[SET_W-1:1] : row_d2;

  // The macros keep read data for one cycle only, so read the row of an op
  // that stays in the data stage again in every cycle. A fill beat that
  // writes the pair takes the macro instead, and the op then waits a cycle
  // for the read that follows.
  assign hold_d2 = op_valid_d2_q && !op_fire_d2;
  assign fill_meets_d2 = mshr_da_fill_valid && (fill_pair == pair_d2);
  assign reread_issue = hold_d2 && op_d2_q.rd_line && !fill_meets_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reread_q <= 1'b0;
    end else begin
      reread_q <= hold_d2 && op_d2_q.rd_line && fill_meets_d2;
    end
  end

  // Check both candidates for a busy pair before choosing between them
  assign pair_in = pair_of(tp_da_op.way, tp_da_op.set[WAY_W:0]);
  assign pair_queue = pair_of(queue_op.way, queue_op.set[WAY_W:0]);
  assign fill_blocks_in = tp_da_op.rd_line && mshr_da_fill_valid && (fill_pair == pair_in);
  assign fill_blocks_queue = queue_op.rd_line && mshr_da_fill_valid && (fill_pair == pair_queue);
  assign write_blocks_in = tp_da_op.rd_line && array_write_d2 && (write_pair_d2 == pair_in);
  assign write_blocks_queue = queue_op.rd_line && array_write_d2 && (write_pair_d2 == pair_queue);
  assign fill_blocks_d1 = queue_valid ? fill_blocks_queue : fill_blocks_in;
  assign write_blocks_d1 = queue_valid ? write_blocks_queue : write_blocks_in;

  // Move the next op to the macros when the data stage frees and its pair is not written
  assign op_fire_d1 = op_valid_d1 && !fill_blocks_d1
      && (!op_valid_d2_q || (op_fire_d2 && !write_blocks_d1));

  // Read the write data, or the operand of an atomic, with the line, and
  // again in every cycle that the op stays in the data stage
  assign da_pool_wd_rd_en = hold_d2 ? (op_d2_q.use_wd || (op_d2_q.amo && (op_d2_q.kind == OP_ATOMIC)))
      : (op_fire_d1 && (op_d1.use_wd || (op_d1.amo && (op_d1.kind == OP_ATOMIC))));
  assign da_pool_wd_rd_idx = hold_d2 ? op_d2_q.pool_idx : op_d1.pool_idx;

  // Advance the data stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_d2_q <= 1'b0;
    end else if (op_fire_d1 || op_fire_d2) begin
      op_valid_d2_q <= op_fire_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (op_fire_d1) begin
      op_d2_q <= op_d1;
    end
  end

  // Take the line from the buffer entry or the macros, and merge write data into it
  for (genvar half = 0; half < HALVES; half++) begin : g_merge
    logic [DATA_W-1:0] select_half;
    logic [DATA_W-1:0] wd_half;
    logic [HALF_STRB_W-1:0] strb_half;

    assign select_half = op_d2_q.cb_hit ? cb_da_d2_line[half*DATA_W+:DATA_W]
        : macro_rdata[pair_d2][half];
    assign line_half_d2[half] = (op_d2_q.rd_line || op_d2_q.cb_hit) ? select_half : '0;
    assign base_line_d2[half*DATA_W+:DATA_W] = line_half_d2[half];
    assign wd_half = pool_da_wd_data[half*DATA_W+:DATA_W];
    assign strb_half = pool_da_wd_strb[half*HALF_STRB_W+:HALF_STRB_W];

    always_comb begin
      merged_line_d2[half*DATA_W+:DATA_W] = select_half;
      if (op_d2_q.wr_zero) begin
        merged_line_d2[half*DATA_W+:DATA_W] = '0;
      end else if (op_d2_q.use_wd) begin
        for (int byte_idx = 0; byte_idx < HALF_STRB_W; byte_idx++) begin
          if (strb_half[byte_idx]) begin
            merged_line_d2[half*DATA_W+byte_idx*8+:8] = wd_half[byte_idx*8+:8];
          end
        end
      end
    end

    // A fill and a data-stage write never share a cycle, so one bus per half
    assign write_bus[half] = mshr_da_fill_valid ? mshr_da_fill.data
        : array_line_d2[half*DATA_W+:DATA_W];
  end

  // Apply the lane ALU to updates; a displaced entry goes back to its own set and way
  assign result_line_d2 = op_d2_q.amo ? cb_da_d2_result : merged_line_d2;
  assign array_line_d2  = displace_d2 ? cb_da_d2_line : merged_line_d2;

  // Coalescing buffer entry of the data stage
  assign da_cb_d2_idx       = op_d2_q.cb_idx;
  assign da_cb_d2_write     = op_fire_d2 && (cb_update_d2 || cb_take_d2);
  assign da_cb_d2_take      = op_fire_d2 && cb_take_d2;
  assign da_cb_d2_clean     = op_fire_d2 && (cb_drop_d2 || cb_copy_d2);
  assign da_cb_d2_set       = op_d2_q.set;
  assign da_cb_d2_way       = op_d2_q.way;
  assign da_cb_d2_line      = result_line_d2;
  assign da_cb_d2_alu_valid = op_valid_d2_q && op_d2_q.amo;
  assign da_cb_d2_kind      = op_d2_q.kind;
  assign da_cb_d2_arg       = op_d2_q.arg;
  assign da_cb_d2_base      = base_line_d2;
  assign da_cb_d2_operand   = pool_da_wd_data[amo_arg_d2.offset[LINE_OFF_W-1]*DATA_W+:DATA_W];
  assign da_cb_d1_read      = op_fire_d1 && read_d1;
  assign da_cb_d1_set       = op_d1.set;
  assign da_cb_d1_way       = op_d1.way;

  // Macro pairs
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    for (genvar half = 0; half < HALVES; half++) begin : g_half
      logic fill_hit;
      logic read_hit;
      logic write_hit;
      logic macro_ce;
      logic macro_we;
      row_t macro_addr;

      assign fill_hit = mshr_da_fill_valid && (fill_pair == PAIR_W'(pair))
          && (mshr_da_fill.half == 1'(half));
      logic reread_hit;

      assign read_hit = op_fire_d1 && read_d1 && (pair_d1 == PAIR_W'(pair));
      assign reread_hit = reread_issue && (pair_d2 == PAIR_W'(pair));
      assign write_hit = write_d2 && (write_pair_d2 == PAIR_W'(pair));
      assign macro_ce = fill_hit || read_hit || reread_hit || write_hit;
      assign macro_we = fill_hit || write_hit;

      always_comb begin
        macro_addr = row_d1;
        if (fill_hit) begin
          macro_addr = fill_row;
        end else if (write_hit) begin
          macro_addr = write_row_d2;
        end else if (reread_hit) begin
          macro_addr = row_d2;
        end
      end

      frb_ram_1p #(
          .DEPTH(ROWS),
          .WIDTH(DATA_W)
      ) u_ram (
          .clk  (clk),
          .ce   (macro_ce),
          .we   (macro_we),
          .addr (macro_addr),
          .wdata(write_bus[half]),
          .rdata(macro_rdata[pair][half])
      );
    end
  end

  // Send the line read to the write-back buffer
  assign da_wbb_line_valid    = op_valid_d2_q && !reread_q && op_d2_q.to_wbb && rsp_room_d2
      && write_ok_d2;
  assign da_wbb_line_id       = op_d2_q.wbb_id;
  assign da_wbb_line_data     = {line_half_d2[1], line_half_d2[0]};

  // Release the victim, and the pool entry of every op that answers
  assign da_mshr_victim_valid = op_fire_d2 && op_d2_q.victim_done;
  assign da_mshr_victim_id    = op_d2_q.mshr_id;
  assign da_pool_done_valid   = op_fire_d2 && (op_d2_q.rsp_data || op_d2_q.rsp_ack);
  assign da_pool_done_idx     = op_d2_q.pool_idx;

  // Build the response beats
  always_comb begin
    rsp_beat0_d2         = '0;
    rsp_beat0_d2.dst     = op_d2_q.dst;
    rsp_beat0_d2.rd_tag  = op_d2_q.rd_tag;
    rsp_beat0_d2.wr_tag  = op_d2_q.wr_tag;
    rsp_beat0_d2.resp    = op_d2_q.resp;
    rsp_beat0_d2.is_data = op_d2_q.rsp_data;
    rsp_beat0_d2.last    = !op_d2_q.rsp_data || one_beat_d2;
    rsp_beat0_d2.data    = op_d2_q.rsp_data ? line_half_d2[0] : '0;
    // An AtomicLoad answers with the old half that holds its operand
    if (one_beat_d2) begin
      rsp_beat0_d2.half = amo_arg_d2.offset[LINE_OFF_W-1];
      rsp_beat0_d2.data = line_half_d2[amo_arg_d2.offset[LINE_OFF_W-1]];
    end
    rsp_beat1_d2         = rsp_beat0_d2;
    rsp_beat1_d2.half    = 1'b1;
    rsp_beat1_d2.last    = 1'b1;
    rsp_beat1_d2.data    = line_half_d2[1];
  end

  assign rsp_has_beat_d2  = op_fire_d2 && (op_d2_q.rsp_data || op_d2_q.rsp_ack);

  // Answer from the queue only, so that the response leaves the slice from a
  // flop and the fill and macro paths stop at the slice boundary
  assign da_slc_rsp_valid = (rsp_count_q != '0);
  assign da_slc_rsp       = rsp_queue_q[rsp_rd_ptr_q];
  assign rsp_pop          = (rsp_count_q != '0) && slc_da_rsp_ready;
  assign rsp_push0        = rsp_has_beat_d2;
  assign rsp_push1        = op_fire_d2 && op_d2_q.rsp_data && !one_beat_d2;
  assign rsp_push_count   = RSP_CNT_W'(rsp_push0) + RSP_CNT_W'(rsp_push1);

  // Track the response queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_count_q  <= '0;
      rsp_rd_ptr_q <= 1'b0;
      rsp_wr_ptr_q <= 1'b0;
    end else begin
      if (rsp_pop) begin
        rsp_rd_ptr_q <= !rsp_rd_ptr_q;
      end
      if (rsp_push0 != rsp_push1) begin
        rsp_wr_ptr_q <= !rsp_wr_ptr_q;
      end
      if (rsp_pop || (rsp_push_count != '0)) begin
        rsp_count_q <= rsp_count_q + rsp_push_count - RSP_CNT_W'(rsp_pop);
      end
    end
  end

  // Store the response beats
  always_ff @(posedge clk) begin
    if (rsp_push0) begin
      rsp_queue_q[rsp_wr_ptr_q] <= rsp_beat0_d2;
    end
    if (rsp_push1) begin
      rsp_queue_q[rsp_wr_ptr_q^rsp_push0] <= rsp_beat1_d2;
    end
  end

endmodule
