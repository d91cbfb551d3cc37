// Sketch engine

module frb_sketch
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic top_skt_en,

    // Digest stream
    input  logic             dig_tvalid,
    output logic             dig_tready,
    input  logic [DIG_W-1:0] dig_tdata,

    // Row updates and epoch markers, one channel per slice
    output logic      [NUM_SLICES-1:0] skt_slc_req_valid,
    input  logic      [NUM_SLICES-1:0] slc_skt_req_ready,
    output req_flit_t [NUM_SLICES-1:0] skt_slc_req_flit,

    // Acknowledgements, one per op
    input logic [NUM_SLICES-1:0] slc_skt_rsp_valid,
    input rsp_t [NUM_SLICES-1:0] slc_skt_rsp,

    // Slot clear and retire, one maintenance origin per slot
    output logic       [1:0] skt_mnt_cmd_valid,
    input  logic       [1:0] mnt_skt_cmd_ready,
    output maint_cmd_t [1:0] skt_mnt_cmd,
    input  logic       [1:0] mnt_skt_cmd_done,

    // Register window 0x080 to 0x0BF
    input  logic                      regs_skt_acc_valid,
    input  reg_acc_t                  regs_skt_acc,
    output logic                      skt_regs_acc_ready,
    output logic     [APB_DATA_W-1:0] skt_regs_acc_rdata,
    output logic                      skt_regs_acc_err,

    // Partition configuration
    input logic       [NUM_PARTS-1:0][NUM_WAYS-1:0] regs_skt_way_mask,
    input part_mode_t [NUM_PARTS-1:0]               regs_skt_part_mode,

    // Partitions of the slots that are not IDLE
    output logic [NUM_PARTS-1:0] skt_regs_part_busy,

    // Events
    output logic skt_regs_digest_drop,
    output logic skt_regs_slot_idle,
    output logic skt_regs_slot_ready
);

  localparam int ROWS = NUM_SLICES;
  localparam int NUM_SLOTS = 2;
  localparam int FLOW_W = 32;
  localparam int BYTES_W = 16;
  localparam int EPOCH_W = 16;
  localparam int INDEX_W = 12;
  localparam int INCR_W = 17;
  localparam int GROUP_W = 8;
  localparam int LOAD_W = 64;
  localparam int ROW_ADDR_W = 5;
  // One update a cycle needs three entries (the one leaving, the hashed digest
  // and the digest being hashed). The queue store is a power of two anyway, so
  // the fourth entry costs nothing and absorbs a one-cycle slice stall.
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_CW = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [BYTES_W-1:0] bytes;
    logic [FLOW_W-1:0] flow;
  } digest_t;

  // The bank's base rides along, so the placement stage needs no slot mux
  typedef struct packed {
    logic                            marker;
    logic                            bank;
    logic [ADDR_W-9:0]               base;
    logic [BYTES_W-1:0]              bytes;
    logic [ROWS-1:0]                 negate;
    logic [ROWS-1:0][GROUP_W-1:0]    group;
    logic [ROWS-1:0][LINE_OFF_W-1:0] offset;
  } hashed_t;

  typedef struct packed {
    logic                  marker;
    logic                  bank;
    logic [LA_W-1:0]       la;
    logic [LINE_OFF_W-1:0] offset;
    logic [INCR_W-1:0]     incr;
  } update_t;

  // Slot control to the pipeline
  logic                                       slot_pipe_enable;
  logic        [   EPOCH_W-1:0]               slot_pipe_epoch;
  logic                                       slot_pipe_active_valid;
  logic                                       slot_pipe_active_slot;
  logic                                       slot_pipe_next_ready;
  logic                                       slot_pipe_loading;
  logic                                       slot_pipe_retire;
  logic                                       slot_pipe_epoch_write;
  logic                                       slot_pipe_next_slot;
  logic        [ NUM_SLOTS-1:0]               slot_pipe_marker_req;
  sketch_cfg_t [ NUM_SLOTS-1:0]               slot_pipe_cfg;
  logic        [ NUM_SLOTS-1:0]               pipe_slot_marker_take;
  logic                                       pipe_slot_swap_go;
  logic                                       pipe_slot_swap_wait;
  logic        [ NUM_SLOTS-1:0][    ROWS-1:0] pipe_slot_marker_ack;
  logic                                       slot_hash_load_valid;
  logic        [ROW_ADDR_W-1:0]               slot_hash_load_row;
  logic        [    LOAD_W-1:0]               slot_hash_load_data;
  logic        [      ROWS-1:0][ INDEX_W-1:0] hash_pipe_index;
  logic        [      ROWS-1:0]               hash_pipe_negate;

  // Input stage
  logic                                       in_valid_q;
  logic                                       in_enable_q;
  logic                                       in_closed_q;
  logic                                       in_closed_slot_q;
  digest_t                                    in_digest_q;
  logic        [   EPOCH_W-1:0]               in_delta;
  logic                                       in_open;
  logic                                       in_late;
  logic                                       in_new_bank;
  logic                                       in_wait;
  logic                                       in_drop;
  logic                                       in_start;
  logic                                       in_current;
  logic                                       in_advance;
  logic                                       in_close;
  logic                                       in_close_slot;
  logic                                       bank_slot;
  logic                                       room;
  logic        [ NUM_SLOTS-1:0]               marker_held;
  logic        [ NUM_SLOTS-1:0]               marker_open;
  logic                                       marker_go;
  logic                                       marker_bank;

  // Hash stage
  logic                                       hash_valid_q;
  hashed_t                                    hash_q;
  hashed_t                                    hash_next;
  logic        [    ADDR_W-9:0]               active_base;
  logic        [           3:0]               active_k;
  lane_w_e                                    active_lane;
  logic                                       active_count_sketch;
  logic        [      ROWS-1:0][ INDEX_W-1:0] active_counter;
  logic        [      ROWS-1:0][ INDEX_W+1:0] active_counter_byte;

  // Queues
  update_t     [      ROWS-1:0]               queue_push_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the input stage checks room, so only the checker reads it
  logic        [      ROWS-1:0]               queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  update_t     [      ROWS-1:0]               queue_head;
  logic        [      ROWS-1:0][QUEUE_CW-1:0] queue_count;
  logic        [      ROWS-1:0]               queue_room;

  frb_sketch_slots u_slots (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_skt_acc_valid    (regs_skt_acc_valid),
      .regs_skt_acc          (regs_skt_acc),
      .skt_regs_acc_ready    (skt_regs_acc_ready),
      .skt_regs_acc_rdata    (skt_regs_acc_rdata),
      .skt_regs_acc_err      (skt_regs_acc_err),
      .regs_skt_way_mask     (regs_skt_way_mask),
      .regs_skt_part_mode    (regs_skt_part_mode),
      .skt_mnt_cmd_valid     (skt_mnt_cmd_valid),
      .mnt_skt_cmd_ready     (mnt_skt_cmd_ready),
      .skt_mnt_cmd           (skt_mnt_cmd),
      .mnt_skt_cmd_done      (mnt_skt_cmd_done),
      .slot_pipe_enable      (slot_pipe_enable),
      .slot_pipe_epoch       (slot_pipe_epoch),
      .slot_pipe_active_valid(slot_pipe_active_valid),
      .slot_pipe_active_slot (slot_pipe_active_slot),
      .slot_pipe_next_ready  (slot_pipe_next_ready),
      .slot_pipe_loading     (slot_pipe_loading),
      .slot_pipe_retire      (slot_pipe_retire),
      .slot_pipe_epoch_write (slot_pipe_epoch_write),
      .slot_pipe_next_slot   (slot_pipe_next_slot),
      .slot_pipe_marker_req  (slot_pipe_marker_req),
      .slot_pipe_cfg         (slot_pipe_cfg),
      .pipe_slot_marker_take (pipe_slot_marker_take),
      .pipe_slot_swap_go     (pipe_slot_swap_go),
      .pipe_slot_swap_epoch  (in_digest_q.epoch),
      .pipe_slot_swap_wait   (pipe_slot_swap_wait),
      .pipe_slot_marker_ack  (pipe_slot_marker_ack),
      .slot_hash_load_valid  (slot_hash_load_valid),
      .slot_hash_load_row    (slot_hash_load_row),
      .slot_hash_load_data   (slot_hash_load_data),
      .skt_regs_part_busy    (skt_regs_part_busy),
      .skt_regs_slot_idle    (skt_regs_slot_idle),
      .skt_regs_slot_ready   (skt_regs_slot_ready)
  );

  frb_sketch_hash u_hash (
      .clk                 (clk),
      .slot_hash_load_valid(slot_hash_load_valid),
      .slot_hash_load_row  (slot_hash_load_row),
      .slot_hash_load_data (slot_hash_load_data),
      .pipe_hash_flow      (in_digest_q.flow),
      .hash_pipe_index     (hash_pipe_index),
      .hash_pipe_negate    (hash_pipe_negate)
  );

  // Classify the digest in the input register by serial epoch arithmetic. Its
  // first cycle here still sees the epoch and the slots of its handshake, and a
  // digest that has its bank is closed when a RETIRE or an epoch write lands.
  assign in_delta = in_digest_q.epoch - slot_pipe_epoch;
  assign in_open = in_valid_q && in_enable_q && !in_closed_q;
  assign in_late = in_delta[EPOCH_W-1];
  assign in_new_bank = (in_delta != '0) || !slot_pipe_active_valid;
  assign in_wait = in_open && !in_late && in_new_bank && !slot_pipe_next_ready;

  // ENABLE counts as it was at the handshake. A later clear drops only a digest
  // that waits for slot NEXT, because that wait may never end.
  assign in_drop = in_valid_q && !in_closed_q
      && (!in_enable_q || in_late || (in_wait && !slot_pipe_enable));
  assign in_start = in_open && !in_late && in_new_bank && !in_drop;
  assign in_current = in_open && !in_late && !in_new_bank;

  // Count the hashed digest against every queue, so the hash stage never stalls
  for (genvar row = 0; row < ROWS; row++) begin : g_room
    assign queue_room[row] = (queue_count[row] + QUEUE_CW'(hash_valid_q)) < QUEUE_CW'(QUEUE_DEPTH);
  end

  assign room = &queue_room;

  // Close the digest of the active bank that a RETIRE or a SKETCH_EPOCH write
  // finds still waiting here. It keeps its bank, whatever the epoch and the slot
  // states become, and holds that bank's marker until it has left, so the retire
  // never starts before its update is applied. An epoch write in the cycle of the
  // digest's own swap wins over the swap's epoch, so it closes the digest on the
  // incoming slot.
  assign in_close = ((slot_pipe_retire || slot_pipe_epoch_write) && in_current && !in_advance)
      || (slot_pipe_epoch_write && pipe_slot_swap_go);
  assign in_close_slot = pipe_slot_swap_go ? slot_pipe_next_slot : slot_pipe_active_slot;
  assign bank_slot = in_closed_q ? in_closed_slot_q : slot_pipe_active_slot;
  assign marker_held = in_closed_q ? (NUM_SLOTS'(1) << in_closed_slot_q) : '0;

  // Send a pending marker ahead of any digest of the new epoch
  assign marker_open = slot_pipe_marker_req & ~marker_held;
  assign marker_go = (marker_open != '0) && room;
  assign marker_bank = !marker_open[0];
  assign pipe_slot_marker_take = marker_go ? (marker_bank ? 2'b10 : 2'b01) : 2'b00;

  assign in_advance = (in_current || in_closed_q) && !slot_pipe_loading && (marker_open == '0)
      && room;
  assign pipe_slot_swap_go = in_start && slot_pipe_next_ready && !slot_pipe_loading;
  assign pipe_slot_swap_wait = in_start && !slot_pipe_next_ready;

  // Take a digest whenever the input register empties
  assign dig_tready = top_skt_en && (!in_valid_q || in_drop || in_advance);
  assign skt_regs_digest_drop = in_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q  <= 1'b0;
      in_enable_q <= 1'b0;
    end else if (dig_tready || in_drop || in_advance) begin
      in_valid_q  <= dig_tvalid && dig_tready;
      in_enable_q <= slot_pipe_enable;
    end
  end

  // Keep a closed digest on its bank until it leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_closed_q      <= 1'b0;
      in_closed_slot_q <= 1'b0;
    end else if (in_close) begin
      in_closed_q      <= 1'b1;
      in_closed_slot_q <= in_close_slot;
    end else if (in_advance) begin
      in_closed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dig_tvalid && dig_tready) begin
      in_digest_q <= digest_t'(dig_tdata);
    end
  end

  // Hash the digest, mask the counter to K bits and scale it by the lane, or pass a marker
  assign active_base         = slot_pipe_cfg[bank_slot].base;
  assign active_k            = slot_pipe_cfg[bank_slot].k;
  assign active_lane         = slot_pipe_cfg[bank_slot].mode.lane_w;
  assign active_count_sketch = slot_pipe_cfg[bank_slot].count_sketch;

  always_comb begin
    hash_next.marker = marker_go;
    hash_next.bank   = marker_go ? marker_bank : bank_slot;
    hash_next.base   = active_base;
    hash_next.bytes  = in_digest_q.bytes;
    for (int row = 0; row < ROWS; row++) begin
      for (int bit_index = 0; bit_index < INDEX_W; bit_index++) begin
        active_counter[row][bit_index] = hash_pipe_index[row][bit_index]
            && (4'(bit_index) < active_k);
      end
      active_counter_byte[row] = {2'b00, active_counter[row]} << active_lane;
      hash_next.group[row] = active_counter_byte[row][INDEX_W+1:LINE_OFF_W];
      hash_next.offset[row] = active_counter_byte[row][LINE_OFF_W-1:0];
      hash_next.negate[row] = hash_pipe_negate[row] && active_count_sketch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_valid_q <= 1'b0;
    end else begin
      hash_valid_q <= marker_go || in_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (marker_go || in_advance) begin
      hash_q <= hash_next;
    end
  end

  // Place each row's counter: its group's first line, then the line of slice r

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic [LA_W-3:0]    group_line;
    logic [SLICE_W-1:0] group_slice;
    logic [ INCR_W-1:0] magnitude;

    assign group_line  = hash_q.base + (LA_W - 2)'(hash_q.group[row]);
    assign group_slice = slice_of({group_line, 2'b00});
    assign magnitude   = {1'b0, hash_q.bytes};

    always_comb begin
      queue_push_data[row].marker = hash_q.marker;
      queue_push_data[row].bank   = hash_q.bank;
      if (hash_q.marker) begin
        queue_push_data[row].la     = LA_W'(row);
        queue_push_data[row].offset = '0;
        queue_push_data[row].incr   = '0;
      end else begin
        queue_push_data[row].la     = {group_line, SLICE_W'(row) ^ group_slice};
        queue_push_data[row].offset = hash_q.offset[row];
        queue_push_data[row].incr   = hash_q.negate[row] ? -magnitude : magnitude;
      end
    end

    frb_fifo #(
        .T    (update_t),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(hash_valid_q),
        .push_ready(queue_push_ready[row]),
        .push_data (queue_push_data[row]),
        .pop_valid (skt_slc_req_valid[row]),
        .pop_ready (slc_skt_req_ready[row]),
        .pop_data  (queue_head[row]),
        .count     (queue_count[row])
    );

    // Build the slice flit from the queue head and its bank's slot
    logic        [PART_W-1:0] head_part;
    part_mode_t               head_mode;
    sketch_arg_t              head_arg;

    assign head_part = slot_pipe_cfg[queue_head[row].bank].part;
    assign head_mode = slot_pipe_cfg[queue_head[row].bank].mode;

    always_comb begin
      head_arg                         = '0;
      head_arg.bank                    = queue_head[row].bank;
      head_arg.mode                    = head_mode;
      head_arg.offset                  = queue_head[row].offset;
      head_arg.incr                    = queue_head[row].incr;

      skt_slc_req_flit[row]            = '0;
      skt_slc_req_flit[row].hdr.kind   = queue_head[row].marker ? OP_EPOCH : OP_SKETCH;
      skt_slc_req_flit[row].hdr.la     = queue_head[row].la;
      skt_slc_req_flit[row].hdr.part   = head_part;
      skt_slc_req_flit[row].hdr.rd_tag = RD_TAG_W'(queue_head[row].bank);
      skt_slc_req_flit[row].hdr.wr_tag = WR_TAG_W'(queue_head[row].marker);
      skt_slc_req_flit[row].hdr.arg    = ARG_W'(head_arg);
      skt_slc_req_flit[row].half       = queue_head[row].offset[LINE_OFF_W-1];
      skt_slc_req_flit[row].last       = 1'b1;
    end

    // Take marker acknowledgements by their tags
    for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_ack
      assign pipe_slot_marker_ack[slot][row] = slc_skt_rsp_valid[row]
          && slc_skt_rsp[row].wr_tag[0] && (slc_skt_rsp[row].rd_tag[0] == 1'(slot));
    end
  end

endmodule
