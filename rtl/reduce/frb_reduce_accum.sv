// Reduction accumulator

module frb_reduce_accum
  import frb_reduce_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     slots_accum_op_valid,
    output logic                     slots_accum_op_ready,
    input  slot_op_t                 slots_accum_op,
    output logic                     accum_ingress_read_en,
    output logic       [  BUF_W-1:0] accum_ingress_read_addr,
    input  logic       [ DATA_W-1:0] ingress_accum_read_data,
    output logic                     accum_ingress_release_valid,
    output logic       [BEATS_W-1:0] accum_ingress_release_beats,
    output logic                     accum_egress_valid,
    output out_beat_t                accum_egress_beat,
    input  logic                     egress_accum_credit,
    output job_event_t               accum_regs_retire,
    output job_event_t               accum_regs_saturate,
    output logic       [   JOBS-1:0] accum_regs_write_jobs
);

  localparam int CREDIT_W = $clog2(OUT_FIFO_DEPTH + 1);

  // Operand sources, one-hot
  localparam int SOURCE_W = 0;
  localparam int SOURCE_QUEUE = 1;
  localparam int SOURCE_BANK = SOURCE_QUEUE + WQ_DEPTH;
  localparam int NUM_SOURCES = SOURCE_BANK + BANKS;

  // One slot of an op as it moves from R to X
  typedef struct packed {
    logic                  header;
    logic                  sends;
    logic                  uses_operand;
    logic                  writes;
    logic                  last_beat;
    logic                  last_slot;
    act_e                  act;
    kind_e                 kind;
    hdr_t                  hdr;
    op_e                   op;
    lane_e                 lane;
    logic [BEATS_W-1:0]    beats;
    logic [BANK_W-1:0]     bank;
    logic [BANK_ROW_W-1:0] row;
  } slot_t;

  // What W keeps of a slot besides its data
  typedef struct packed {
    logic                  header;
    logic                  sends;
    logic                  writes;
    logic                  last_beat;
    logic                  retires;
    logic                  saturated;
    kind_e                 kind;
    hdr_t                  hdr;
    logic [BANK_W-1:0]     bank;
    logic [BANK_ROW_W-1:0] row;
  } wslot_t;

  // Write queue entry
  typedef struct packed {
    logic [JOB_W-1:0]      job;
    logic [BANK_W-1:0]     bank;
    logic [BANK_ROW_W-1:0] row;
    logic [DATA_W-1:0]     data;
  } wq_entry_t;

  // Sequencer and credits
  logic                        seq_header_done_q;
  logic      [     BEAT_W-1:0] seq_beat_q;
  logic      [   CREDIT_W-1:0] credit_q;

  // R stage
  logic                        op_sends_r;
  logic                        op_is_drop_r;
  logic                        op_reads_r;
  logic                        op_writes_r;
  logic                        beat_slot_r;
  slot_t                       slot_r;
  logic                        skip_x_r;
  logic                        skip_w_r;
  logic      [   WQ_DEPTH-1:0] wq_match_r;
  logic      [NUM_SOURCES-1:0] source_r;
  logic                        bank_read_r;
  logic                        credit_stall_r;
  logic                        queue_stall_r;
  logic                        issue_r;

  // X stage
  logic                        valid_x_q;
  slot_t                       slot_x_q;
  logic      [NUM_SOURCES-1:0] source_x_q;
  logic                        hit_w_x;
  logic      [   WQ_DEPTH-1:0] hit_queue_x;
  logic      [     DATA_W-1:0] operand_x;
  logic      [     DATA_W-1:0] alu_result_x;
  logic                        alu_saturated_x;
  logic      [     DATA_W-1:0] result_x;
  wslot_t                      wslot_x;

  // W stage
  logic                        valid_w_q;
  wslot_t                      slot_w_q;
  logic      [     DATA_W-1:0] data_w_q;
  logic                        write_w;
  logic                        direct_w;
  logic                        push_w;
  logic                        hold_w;
  logic                        queued_bank_w;

  // Write queue, entry 0 oldest
  logic      [   WQ_DEPTH-1:0] wq_valid_q;
  wq_entry_t [   WQ_DEPTH-1:0] wq_entry_q;
  logic      [   WQ_DEPTH-1:0] wq_valid_next;
  wq_entry_t [   WQ_DEPTH-1:0] wq_entry_next;
  logic      [   WQ_DEPTH-1:0] wq_match_next;
  wq_entry_t                   wq_new;
  logic                        wq_pop;
  logic                        wq_overflow;
  int                          wq_slot;

  // Bank ports
  logic      [      BANKS-1:0] bank_ce;
  logic      [      BANKS-1:0] bank_we;
  logic      [ BANK_ROW_W-1:0] bank_addr         [BANKS];
  logic      [     DATA_W-1:0] bank_wdata        [BANKS];
  logic      [     DATA_W-1:0] bank_rdata        [BANKS];

  // Decode the op at the head
  assign op_is_drop_r = (slots_accum_op.act == ACT_DROP);
  assign op_reads_r = (slots_accum_op.act == ACT_ADD) || (slots_accum_op.act == ACT_RESEND);
  assign op_writes_r = (slots_accum_op.act == ACT_ADD) || (slots_accum_op.act == ACT_STORE);
  assign op_sends_r = (slots_accum_op.act == ACT_RESEND) || (op_writes_r && slots_accum_op.result);
  assign beat_slot_r = !op_is_drop_r && !(op_sends_r && !seq_header_done_q);

  // Build the slot that R issues
  always_comb begin
    slot_r = '0;
    slot_r.header = op_sends_r && !seq_header_done_q;
    slot_r.sends = op_sends_r;
    slot_r.uses_operand = beat_slot_r && op_reads_r;
    slot_r.writes = beat_slot_r && op_writes_r;
    slot_r.last_beat = beat_slot_r && ({1'b0, seq_beat_q} == slots_accum_op.beats - 1'b1);
    slot_r.last_slot = op_is_drop_r || slot_r.last_beat;
    slot_r.act = slots_accum_op.act;
    slot_r.kind = (slots_accum_op.act == ACT_RESEND) ? KIND_RESEND : KIND_RESULT;
    slot_r.hdr = slots_accum_op.hdr;
    slot_r.op = slots_accum_op.op;
    slot_r.lane = slots_accum_op.lane;
    slot_r.beats = slots_accum_op.beats;
    slot_r.bank = bank_of(slots_accum_op.slot_index, seq_beat_q);
    slot_r.row = bank_row(slots_accum_op.slot_index, slots_accum_op.hdr.version, seq_beat_q);
  end

  // Skip the bank read when X or W holds a writing beat of the same row,
  // since the operand is then forwarded. Back-to-back ops on one or two
  // rows of a bank leave it free for the writes this way.
  assign skip_x_r = valid_x_q && slot_x_q.writes && (slot_x_q.bank == slot_r.bank) &&
      (slot_x_q.row == slot_r.row);
  assign skip_w_r = write_w && (slot_w_q.bank == slot_r.bank) && (slot_w_q.row == slot_r.row);
  assign bank_read_r = slot_r.uses_operand && !skip_x_r && !skip_w_r;

  // Queue the W beat that a skipped read relies on, so that it is still
  // visible to the bypass when the reader reaches X
  assign hold_w = issue_r && slot_r.uses_operand && skip_w_r && !skip_x_r;

  // Decide the operand source in R, so that X starts its operand mux from
  // flops
  for (genvar e = 0; e < WQ_DEPTH; e++) begin : g_match
    assign wq_match_r[e] = wq_valid_q[e] && (wq_entry_q[e].bank == slot_r.bank) &&
        (wq_entry_q[e].row == slot_r.row);
  end

  // Pick the newest copy of the row as it will stand next cycle: W, then
  // the queue youngest first, then the bank
  always_comb begin
    source_r = '0;
    if (skip_x_r) begin
      source_r[SOURCE_W] = 1'b1;
    end else if (wq_match_next != '0) begin
      for (int e = 0; e < WQ_DEPTH; e++) begin
        if (wq_match_next[e]) begin
          source_r[SOURCE_QUEUE+:WQ_DEPTH] = '0;
          source_r[SOURCE_QUEUE+e] = 1'b1;
        end
      end
    end else begin
      source_r[SOURCE_BANK+int'(slot_r.bank)] = 1'b1;
    end
  end

  // Stall for an output credit, or when a read would keep the head of a
  // full queue in place while W pushes. This guard alone bounds the queue,
  // so writing beats issue back to back without reserving queue room.
  assign credit_stall_r = op_sends_r && (credit_q == '0);
  assign queue_stall_r = bank_read_r && wq_valid_q[WQ_DEPTH-1] && write_w &&
      (wq_entry_q[0].bank == slot_r.bank) && (queued_bank_w || (slot_w_q.bank == slot_r.bank));
  assign issue_r = slots_accum_op_valid && !credit_stall_r && !queue_stall_r;

  assign slots_accum_op_ready = issue_r && slot_r.last_slot;

  // Read the packet buffer
  assign accum_ingress_read_en = issue_r && slot_r.writes;
  assign accum_ingress_read_addr = slots_accum_op.buf_addr + BUF_W'(seq_beat_q);

  // Step the sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_header_done_q <= 1'b0;
      seq_beat_q        <= '0;
    end else if (issue_r) begin
      if (slot_r.last_slot) begin
        seq_header_done_q <= 1'b0;
        seq_beat_q        <= '0;
      end else if (slot_r.header) begin
        seq_header_done_q <= 1'b1;
      end else begin
        seq_beat_q <= seq_beat_q + 1'b1;
      end
    end
  end

  // Count output credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(OUT_FIFO_DEPTH);
    end else if ((issue_r && op_sends_r) != egress_accum_credit) begin
      credit_q <= egress_accum_credit ? credit_q + 1'b1 : credit_q - 1'b1;
    end
  end

  // Register the slot into X
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_x_q <= 1'b0;
    end else begin
      valid_x_q <= issue_r;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_r) begin
      slot_x_q   <= slot_r;
      source_x_q <= source_r;
    end
  end

  // Release the buffer rows after the op's last read
  assign accum_ingress_release_valid = valid_x_q && slot_x_q.last_slot;
  assign accum_ingress_release_beats = slot_x_q.beats;

  // Take the operand from its one source
  assign hit_w_x = source_x_q[SOURCE_W];
  assign hit_queue_x = source_x_q[SOURCE_QUEUE+:WQ_DEPTH];

  always_comb begin
    operand_x = {DATA_W{hit_w_x}} & data_w_q;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      operand_x = operand_x | ({DATA_W{hit_queue_x[e]}} & wq_entry_q[e].data);
    end
    for (int b = 0; b < BANKS; b++) begin
      operand_x = operand_x | ({DATA_W{source_x_q[SOURCE_BANK+b]}} & bank_rdata[b]);
    end
  end

  // Combine
  frb_reduce_alu u_alu (
      .alu_stored   (operand_x),
      .alu_payload  (ingress_accum_read_data),
      .alu_op       (slot_x_q.op),
      .alu_lane     (slot_x_q.lane),
      .alu_result   (alu_result_x),
      .alu_saturated(alu_saturated_x)
  );

  // Pick the beat's data
  always_comb begin
    if (slot_x_q.header) begin
      result_x = header_word(slot_x_q.kind, slot_x_q.hdr);
    end else begin
      case (slot_x_q.act)
        ACT_STORE: result_x = ingress_accum_read_data;
        ACT_ADD:   result_x = alu_result_x;
        default:   result_x = operand_x;
      endcase
    end
  end

  always_comb begin
    wslot_x           = '0;
    wslot_x.header    = slot_x_q.header;
    wslot_x.sends     = slot_x_q.sends;
    wslot_x.writes    = slot_x_q.writes;
    wslot_x.last_beat = slot_x_q.last_beat;
    wslot_x.retires   = slot_x_q.last_slot && !slot_x_q.sends;
    wslot_x.saturated = alu_saturated_x && slot_x_q.uses_operand && (slot_x_q.act == ACT_ADD);
    wslot_x.kind      = slot_x_q.kind;
    wslot_x.hdr       = slot_x_q.hdr;
    wslot_x.bank      = slot_x_q.bank;
    wslot_x.row       = slot_x_q.row;
  end

  // Register the result into W
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w_q <= 1'b0;
    end else begin
      valid_w_q <= valid_x_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_x_q) begin
      slot_w_q <= wslot_x;
      data_w_q <= result_x;
    end
  end

  // Push the output beat
  assign accum_egress_valid = valid_w_q && slot_w_q.sends;

  always_comb begin
    accum_egress_beat        = '0;
    accum_egress_beat.header = slot_w_q.header;
    accum_egress_beat.kind   = slot_w_q.kind;
    accum_egress_beat.hdr    = slot_w_q.hdr;
    accum_egress_beat.last   = slot_w_q.last_beat;
    accum_egress_beat.data   = data_w_q;
  end

  // Report retires and clamps
  assign accum_regs_retire.valid = valid_w_q && slot_w_q.retires;
  assign accum_regs_retire.job = slot_w_q.hdr.job;
  assign accum_regs_saturate.valid = valid_w_q && slot_w_q.saturated;
  assign accum_regs_saturate.job = slot_w_q.hdr.job;

  // Write W directly when R leaves its bank idle and no queued beat waits
  // for that bank. This keeps the writes of each bank in order without
  // making W wait behind a beat of another bank.
  assign write_w = valid_w_q && slot_w_q.writes;

  always_comb begin
    queued_bank_w = 1'b0;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (wq_valid_q[e] && (wq_entry_q[e].bank == slot_w_q.bank)) begin
        queued_bank_w = 1'b1;
      end
    end
  end

  assign wq_pop = wq_valid_q[0] && !(issue_r && bank_read_r && (wq_entry_q[0].bank == slot_r.bank));
  assign direct_w = write_w && !queued_bank_w && !hold_w && !(issue_r && bank_read_r &&
      (slot_w_q.bank == slot_r.bank));
  assign push_w = write_w && !direct_w;

  always_comb begin
    wq_new.job  = slot_w_q.hdr.job;
    wq_new.bank = slot_w_q.bank;
    wq_new.row  = slot_w_q.row;
    wq_new.data = data_w_q;
  end

  // Shift out the head, then append at the first free entry
  always_comb begin
    wq_valid_next = wq_valid_q;
    wq_entry_next = wq_entry_q;
    wq_overflow   = 1'b0;
    wq_slot       = 0;
    wq_match_next = wq_match_r;
    if (wq_pop) begin
      for (int e = 0; e < WQ_DEPTH - 1; e++) begin
        wq_valid_next[e] = wq_valid_q[e+1];
        wq_entry_next[e] = wq_entry_q[e+1];
        wq_match_next[e] = wq_match_r[e+1];
      end
      wq_valid_next[WQ_DEPTH-1] = 1'b0;
      wq_match_next[WQ_DEPTH-1] = 1'b0;
    end
    if (push_w) begin
      wq_overflow = 1'b1;
      for (int e = WQ_DEPTH - 1; e >= 0; e--) begin
        if (!wq_valid_next[e]) begin
          wq_slot = e;
          wq_overflow = 1'b0;
        end
      end
      if (!wq_overflow) begin
        wq_valid_next[wq_slot] = 1'b1;
        wq_entry_next[wq_slot] = wq_new;
        wq_match_next[wq_slot] = skip_w_r;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_valid_q <= '0;
    end else if (wq_pop || push_w) begin
      wq_valid_q <= wq_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (wq_pop || push_w) begin
      wq_entry_q <= wq_entry_next;
    end
  end

  // Flag the jobs with a queued beat
  always_comb begin
    accum_regs_write_jobs = '0;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (wq_valid_q[e]) begin
        accum_regs_write_jobs[wq_entry_q[e].job] = 1'b1;
      end
    end
  end

  // Drive the banks, never writing the bank that R reads
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic read;
    logic head_write;
    logic direct_write;

    assign read = issue_r && bank_read_r && (slot_r.bank == BANK_W'(b));
    assign head_write = wq_pop && (wq_entry_q[0].bank == BANK_W'(b));
    assign direct_write = direct_w && (slot_w_q.bank == BANK_W'(b));
    assign bank_ce[b] = read || head_write || direct_write;
    assign bank_we[b] = head_write || direct_write;
    assign bank_wdata[b] = head_write ? wq_entry_q[0].data : data_w_q;

    always_comb begin
      if (head_write) begin
        bank_addr[b] = wq_entry_q[0].row;
      end else if (direct_write) begin
        bank_addr[b] = slot_w_q.row;
      end else begin
        bank_addr[b] = slot_r.row;
      end
    end

    frb_ram_1p #(
        .DEPTH(BANK_ROWS),
        .WIDTH(DATA_W)
    ) u_bank (
        .clk  (clk),
        .ce   (bank_ce[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

endmodule
