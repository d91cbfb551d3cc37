// Accumulator write queue and bypass proof

module frb_fv_reduce_wq
  import frb_reduce_pkg::*;
#(
    // Low bits of the watched row that are compared, and slots in use
    parameter int FV_DATA_W = 2,
    parameter int FV_SLOT_W = 2,
    localparam int OUT_W = $clog2(OUT_FIFO_DEPTH + 1),
    localparam int OWED_DEPTH = WQ_DEPTH + 1,
    localparam int OWED_W = $clog2(OWED_DEPTH + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 slots_accum_op_valid,
    input act_e                 op_act,
    input logic                 op_result,
    input logic [FV_SLOT_W-1:0] op_slot_low,
    input logic                 op_version,
    input logic [  BEATS_W-1:0] op_beats,
    input logic [   DATA_W-1:0] ingress_accum_read_data,
    input logic                 egress_accum_credit
);

  logic                     slots_accum_op_ready;
  logic                     accum_ingress_read_en;
  logic       [  BUF_W-1:0] accum_ingress_read_addr;
  logic                     accum_ingress_release_valid;
  logic       [BEATS_W-1:0] accum_ingress_release_beats;
  logic                     accum_egress_valid;
  out_beat_t                accum_egress_beat;
  job_event_t               accum_regs_retire;
  job_event_t               accum_regs_saturate;
  logic       [   JOBS-1:0] accum_regs_write_jobs;

  slot_op_t                 slots_accum_op;

  // Fields that steer no bank, queue or credit are held at zero
  always_comb begin
    slots_accum_op             = '0;
    slots_accum_op.act         = op_act;
    slots_accum_op.result      = op_result;
    slots_accum_op.hdr.version = op_version;
    slots_accum_op.slot_index  = SLOT_W'(op_slot_low);
    slots_accum_op.beats       = op_beats;
  end

  frb_reduce_accum dut (.*);

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);

  // Hold an op that was not taken, as the op FIFO does
  frb_fv_held_stream #(
      .T(slot_op_t)
  ) u_op_held (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(slots_accum_op_valid),
      .ready(slots_accum_op_ready),
      .data (slots_accum_op)
  );

  // Every op carries its job's P, from 1 to 8
  always_comb assume (slots_accum_op.beats != '0);
  always_comb assume (slots_accum_op.beats <= BEATS_W'(MAX_BEATS));

  // Return a credit only for a beat pushed in an earlier cycle
  logic [OUT_W-1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (accum_egress_valid != egress_accum_credit) begin
      outstanding_q <= egress_accum_credit ? outstanding_q - 1'b1 : outstanding_q + 1'b1;
    end
  end

  always_comb assume (!egress_accum_credit || (outstanding_q != '0));

  // Pick the watched bank row; the bank models each keep one row, and the
  // bank is a flop that only holds its start value
  logic [BANK_W-1:0] watch_bank;

  always_ff @(posedge clk) watch_bank <= watch_bank;

  logic [BANK_ROW_W-1:0] bank_watch_row [BANKS];
  logic [ FV_DATA_W-1:0] bank_watch_data[BANKS];
  logic [BANK_ROW_W-1:0] watch_row;
  logic [ FV_DATA_W-1:0] stored;

  for (genvar b = 0; b < BANKS; b++) begin : g_watch
    assign bank_watch_row[b] = dut.g_bank[b].u_bank.g_macros.g_row[0].g_col[0].g_256x256.u_macro.watch_row;
    assign bank_watch_data[b] =
        dut.g_bank[b].u_bank.g_macros.g_row[0].g_col[0].g_256x256.u_macro.watch_data[FV_DATA_W-1:0];
  end

  assign watch_row = bank_watch_row[watch_bank];
  assign stored = bank_watch_data[watch_bank];

  // Beats of the watched row that left W and are not yet in the bank, oldest first
  logic [OWED_W-1:0] owed_count_q;
  logic [OWED_DEPTH-1:0][FV_DATA_W-1:0] owed_q;
  logic [OWED_W-1:0] list_count;
  logic [OWED_DEPTH-1:0][FV_DATA_W-1:0] list;
  logic w_enters;
  logic bank_writes;
  logic [FV_DATA_W-1:0] newest;

  assign w_enters = dut.write_w && (dut.slot_w_q.bank == watch_bank) && (dut.slot_w_q.row == watch_row);
  assign bank_writes = dut.bank_ce[watch_bank] && dut.bank_we[watch_bank] &&
      (dut.bank_addr[watch_bank] == watch_row);

  always_comb begin
    list = owed_q;
    list_count = owed_count_q;
    if (w_enters && (owed_count_q < OWED_W'(OWED_DEPTH))) begin
      list[owed_count_q] = dut.data_w_q[FV_DATA_W-1:0];
      list_count = owed_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_count_q <= '0;
    end else if (bank_writes && (list_count != '0)) begin
      owed_count_q <= list_count - 1'b1;
    end else begin
      owed_count_q <= list_count;
    end
  end

  always_ff @(posedge clk) begin
    if (bank_writes && (list_count != '0)) begin
      for (int e = 0; e < OWED_DEPTH - 1; e++) begin
        owed_q[e] <= list[e+1];
      end
    end else begin
      owed_q <= list;
    end
  end

  // Newest value of the row: W, then the owed beats youngest first, then the bank
  always_comb begin
    newest = stored;
    for (int e = 0; e < OWED_DEPTH; e++) begin
      if (OWED_W'(e) < owed_count_q) begin
        newest = owed_q[e];
      end
    end
    if (w_enters) begin
      newest = dut.data_w_q[FV_DATA_W-1:0];
    end
  end

  // Queue entries that hold the watched row
  logic [OWED_W-1:0] queued;

  always_comb begin
    queued = '0;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (dut.wq_valid_q[e] && (dut.wq_entry_q[e].bank == watch_bank) &&
          (dut.wq_entry_q[e].row == watch_row)) begin
        queued = queued + 1'b1;
      end
    end
  end

  // The queue never overflows
  always @(posedge clk) if (rst_n) assert property (!dut.wq_overflow);
  // No bank takes two writes in one cycle
  always @(posedge clk)
    if (rst_n)
      assert property (!(dut.wq_pop && dut.direct_w &&
      (dut.wq_entry_q[0].bank == dut.slot_w_q.bank)));
  // Each bank write of the row is the oldest beat owed to it
  always @(posedge clk)
    if (rst_n)
      assert property (!bank_writes ||
      ((list_count != '0) && (dut.bank_wdata[watch_bank][FV_DATA_W-1:0] == list[0])));
  // Every owed beat of the row waits in the queue, so none is lost
  always @(posedge clk) if (rst_n) assert property (owed_count_q == queued);
  // X takes the newest value of the row
  always @(posedge clk)
    if (rst_n)
      assert property (!(dut.valid_x_q && dut.slot_x_q.uses_operand &&
      (dut.slot_x_q.bank == watch_bank) && (dut.slot_x_q.row == watch_row)) ||
      (dut.operand_x[FV_DATA_W-1:0] == newest));
  // The egress gets a push only with a free entry
  always @(posedge clk)
    if (rst_n)
      assert property (!accum_egress_valid || (outstanding_q < OUT_W'(OUT_FIFO_DEPTH)));

endmodule
