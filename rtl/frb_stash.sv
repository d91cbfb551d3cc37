// Stash engine

module frb_stash
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic top_stash_en,

    // Stash stream
    input  logic              stash_tvalid,
    output logic              stash_tready,
    input  logic [DATA_W-1:0] stash_tdata,
    input  logic              stash_tlast,

    // STASH ops through the crossbar
    output logic                    stash_xbar_req_valid,
    input  logic                    xbar_stash_req_ready,
    output logic      [SLICE_W-1:0] stash_xbar_req_slice,
    output req_flit_t               stash_xbar_req_flit,

    // Slice of next cycle's flit, for the op pools' registered grants
    output logic               stash_xbar_req_hint,
    output logic [SLICE_W-1:0] stash_xbar_req_hint_slice,

    // Line acknowledgements, one per slice, always accepted
    input logic [NUM_SLICES-1:0] slc_stash_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // an acknowledgement carries only its tags
    input rsp_t [NUM_SLICES-1:0] slc_stash_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Ring zeroing
    output logic       stash_mnt_cmd_valid,
    input  logic       mnt_stash_cmd_ready,
    output maint_cmd_t stash_mnt_cmd,
    input  logic       mnt_stash_cmd_done,

    // Register window
    input  logic                      regs_stash_acc_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the register block decodes the window
    input  reg_acc_t                  regs_stash_acc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      stash_regs_acc_ready,
    output logic     [APB_DATA_W-1:0] stash_regs_acc_rdata,
    output logic                      stash_regs_acc_err,

    // Partition masks
    input logic [NUM_PARTS-1:0][NUM_WAYS-1:0] regs_stash_way_mask,

    // Status and events
    output logic              stash_regs_ring_en,
    output logic [PART_W-1:0] stash_regs_ring_part,
    output logic              stash_regs_work_busy,
    output logic [PART_W-1:0] stash_regs_work_part,
    output logic              stash_regs_ready,
    output logic              stash_regs_drop,
    output logic              stash_regs_malformed
);

  localparam int RECORD_OFF_W = 7;
  localparam int BASE_W = ADDR_W - RECORD_OFF_W;
  localparam int PTR_W = 16;
  localparam int SIZE_W = 4;
  localparam int SIZE_MIN = 1;
  localparam int SIZE_MAX = 14;
  localparam int CNT_W = 32;
  localparam int BEATS = 4;
  localparam int BEAT_W = 2;
  // Beats of the open packet; the value past BEATS marks a long packet
  // whose overflow has been counted
  localparam int PKT_W = 3;
  localparam logic [PKT_W-1:0] PKT_LONG = PKT_W'(BEATS + 1);
  // Records between acceptance and STASH_PROD; 16 cover 64 cycles of
  // acknowledgement round trip at one beat a cycle
  localparam int TRACK = 16;
  localparam int TRACK_W = 4;
  localparam int LINES = 2;

  // Words of the window; the upper half of the window is unmapped
  localparam int WORD_W = 3;
  localparam logic [WORD_W-1:0] WORD_CTRL = REG_STASH_CTRL[4:2];
  localparam logic [WORD_W-1:0] WORD_BASE_LO = REG_STASH_BASE_LO[4:2];
  localparam logic [WORD_W-1:0] WORD_BASE_HI = REG_STASH_BASE_HI[4:2];
  localparam logic [WORD_W-1:0] WORD_SIZE = REG_STASH_SIZE[4:2];
  localparam logic [WORD_W-1:0] WORD_PROD = REG_STASH_PROD[4:2];
  localparam logic [WORD_W-1:0] WORD_CONS = REG_STASH_CONS[4:2];
  localparam logic [WORD_W-1:0] WORD_DROP = REG_STASH_DROP[4:2];
  localparam logic [WORD_W-1:0] WORD_MALFORMED = REG_STASH_MALFORMED[4:2];

  typedef struct packed {
    logic [APB_DATA_W-8:0] pad_high;
    logic [PART_W-1:0]     part;
    logic [2:0]            pad_low;
    logic                  enable;
  } stash_ctrl_t;

  // Ring configuration and pointers
  logic                                    ring_en_q;
  logic        [    PART_W-1:0]            ring_part_q;
  logic        [    BASE_W-1:0]            base_q;
  logic        [    SIZE_W-1:0]            size_q;
  logic                                    fits_q;
  logic        [     PTR_W-1:0]            prod_q;
  logic        [     PTR_W-1:0]            cons_q;
  logic        [     PTR_W-1:0]            issued_q;
  logic        [     CNT_W-1:0]            drop_cnt_q;
  logic        [     CNT_W-1:0]            malformed_cnt_q;
  logic                                    drop_q;
  logic                                    malformed_q;

  // Ring zeroing
  logic                                    zero_wait_q;
  logic                                    cmd_valid_q;
  logic        [    SIZE_W-1:0]            cmd_size_q;

  // Packet framing
  logic                                    pkt_open_q;
  logic                                    pkt_keep_q;
  logic        [     PKT_W-1:0]            pkt_beats_q;
  logic                                    pad_q;

  // Output register, one beat of the current record
  logic                                    out_valid_q;
  logic        [    DATA_W-1:0]            out_data_q;
  logic        [    BEAT_W-1:0]            out_beat_q;
  logic        [    BASE_W-1:0]            rec_addr_q;
  logic        [    PART_W-1:0]            rec_part_q;
  logic        [   SLICE_W-1:0]            next_rec_slice_q;

  // Line acknowledgements of the records in flight
  logic        [     TRACK-1:0][LINES-1:0] ack_q;

  // Stream side
  logic                                    ring_ready;
  logic        [     PTR_W-1:0]            ring_used;
  logic                                    ring_full;
  logic        [     TRACK_W:0]            in_flight;
  logic                                    track_full;
  logic                                    keep_new;
  logic                                    out_fire;
  logic                                    out_free;
  logic                                    accept;
  logic                                    start;
  logic                                    keep;
  logic        [     PKT_W-1:0]            beat;
  logic                                    beat_load;
  logic                                    pad_load;
  logic                                    rec_busy;
  logic        [    BASE_W-1:0]            rec_addr_next;
  logic        [  SIZE_MAX-1:0]            ring_mask;
  logic                                    drop_evt;
  logic                                    malformed_evt;

  // Acknowledgements and the producer pointer
  logic        [     TRACK-1:0][LINES-1:0] ack_set;
  logic        [   TRACK_W-1:0]            head;
  logic                                    advance;
  logic        [      LA_W-1:0]            out_la;
  logic        [   TRACK_W-1:0]            out_slot;
  logic                                    out_hold;
  logic                                    load_line;
  logic        [   SLICE_W-1:0]            load_rec_slice;

  // Register window
  logic        [    WORD_W-1:0]            word;
  logic                                    mapped;
  logic        [APB_DATA_W-1:0]            read_value;
  logic        [APB_DATA_W-1:0]            byte_mask;
  logic        [APB_DATA_W-1:0]            merged;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits of STASH_CTRL
  stash_ctrl_t                             ctrl_new;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    ring_set;
  logic        [     PTR_W-1:0]            cons_step;
  logic        [     PTR_W-1:0]            cons_room;
  logic                                    refused;
  logic                                    wr;
  logic        [      LA_W-1:0]            zero_start;
  logic        [  END_LA_W-1:0]            zero_end;

  // Ring state
  assign ring_ready = ring_en_q && !zero_wait_q;
  assign ring_used  = issued_q - cons_q;
  assign ring_full  = ring_used == (PTR_W'(1) << size_q);
  assign in_flight  = issued_q[TRACK_W:0] - prod_q[TRACK_W:0];
  assign track_full = in_flight[TRACK_W];
  assign keep_new   = ring_ready && !ring_full;

  // Accept the stream; a dropped record and the cut tail of a long packet
  // are taken at full rate without touching the output register
  assign out_fire   = out_valid_q && xbar_stash_req_ready;
  assign out_free   = !out_valid_q || out_fire;

  always_comb begin
    stash_tready = 1'b0;
    if (top_stash_en && !zero_wait_q && !pad_q) begin
      if (!pkt_open_q) begin
        stash_tready = !keep_new || (out_free && !track_full);
      end else if (pkt_keep_q && (pkt_beats_q < PKT_W'(BEATS))) begin
        stash_tready = out_free;
      end else begin
        stash_tready = 1'b1;
      end
    end
  end

  assign accept = stash_tvalid && stash_tready;
  assign start = accept && !pkt_open_q;
  assign keep = pkt_open_q ? pkt_keep_q : keep_new;
  assign beat = pkt_open_q ? pkt_beats_q : '0;
  assign beat_load = accept && keep && (beat < PKT_W'(BEATS));
  assign pad_load = pad_q && out_free;

  assign drop_evt = start && !keep_new;
  assign malformed_evt = accept && ((stash_tlast && (beat < PKT_W'(BEATS - 1))) ||
      (beat == PKT_W'(BEATS)));

  // Frame packets into records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_open_q  <= 1'b0;
      pkt_keep_q  <= 1'b0;
      pkt_beats_q <= '0;
      pad_q       <= 1'b0;
    end else if (accept) begin
      pkt_open_q <= !stash_tlast;
      pkt_keep_q <= keep;
      if (stash_tlast) begin
        pad_q       <= keep && (beat < PKT_W'(BEATS - 1));
        pkt_beats_q <= (keep && (beat < PKT_W'(BEATS - 1))) ? beat + 1'b1 : '0;
      end else begin
        pkt_beats_q <= (beat >= PKT_W'(BEATS)) ? PKT_LONG : beat + 1'b1;
      end
    end else if (pad_load) begin
      pad_q       <= pkt_beats_q != PKT_W'(BEATS - 1);
      pkt_beats_q <= (pkt_beats_q == PKT_W'(BEATS - 1)) ? '0 : pkt_beats_q + 1'b1;
    end
  end

  // Step the record address through the ring
  always_comb begin
    for (int b = 0; b < SIZE_MAX; b++) begin
      ring_mask[b] = b < int'(size_q);
    end
  end

  assign rec_addr_next = ((issued_q[SIZE_MAX-1:0] & ring_mask) == '0) ? base_q : rec_addr_q + 1'b1;

  // Load the output register with stream beats and padding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (beat_load || pad_load) begin
      out_valid_q <= 1'b1;
    end else if (out_fire) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_data_q <= '0;
      out_beat_q <= '0;
    end else if (beat_load || pad_load) begin
      out_data_q <= pad_load ? '0 : stash_tdata;
      out_beat_q <= pad_load ? pkt_beats_q[BEAT_W-1:0] : beat[BEAT_W-1:0];
    end
  end

  // Present the beat as a flit of its line
  assign out_slot = issued_q[TRACK_W-1:0] - 1'b1;
  assign out_la   = {rec_addr_q, out_beat_q[1]};

  always_comb begin
    stash_xbar_req_flit            = '0;
    stash_xbar_req_flit.hdr.kind   = OP_STASH;
    stash_xbar_req_flit.hdr.la     = out_la;
    stash_xbar_req_flit.hdr.part   = rec_part_q;
    stash_xbar_req_flit.hdr.rd_tag = RD_TAG_W'(out_beat_q[1]);
    stash_xbar_req_flit.hdr.wr_tag = out_slot;
    stash_xbar_req_flit.hdr.full   = 1'b1;
    stash_xbar_req_flit.half       = out_beat_q[0];
    stash_xbar_req_flit.last       = out_beat_q[0];
    stash_xbar_req_flit.data       = out_data_q;
    stash_xbar_req_flit.strb       = '1;
  end

  assign stash_xbar_req_valid = out_valid_q;
  assign stash_xbar_req_slice = slice_of(out_la);

  // Name the slice of the flit that the channel will carry next cycle, so
  // that its op pool grants it on arrival. The line bit enters the slice
  // hash at bit 0, so a record's second line is in its first line's slice
  // with bit 0 flipped.
  assign out_hold = out_valid_q && !out_fire;
  assign load_line = pad_load ? pkt_beats_q[1] : beat[1];
  assign load_rec_slice = start ? next_rec_slice_q : slice_of({rec_addr_q, 1'b0});

  assign stash_xbar_req_hint = out_hold || beat_load || pad_load;
  assign stash_xbar_req_hint_slice = out_hold ? stash_xbar_req_slice :
      (load_rec_slice ^ SLICE_W'(load_line));

  // Register the first slice of the next record. A record takes at least
  // four cycles and an enable holds the stream until its zeroing is done, so
  // the flop is current whenever a record starts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_rec_slice_q <= '0;
    end else begin
      next_rec_slice_q <= slice_of({rec_addr_next, 1'b0});
    end
  end

  // Collect line acknowledgements
  always_comb begin
    ack_set = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (slc_stash_rsp_valid[s]) begin
        ack_set[slc_stash_rsp[s].wr_tag[TRACK_W-1:0]][slc_stash_rsp[s].rd_tag[0]] = 1'b1;
      end
    end
  end

  // Advance the producer pointer over the oldest record once both lines are in
  assign head    = prod_q[TRACK_W-1:0];
  assign advance = (in_flight != '0) && (ack_q[head] == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= '0;
    end else if ((ack_set != '0) || advance) begin
      for (int t = 0; t < TRACK; t++) begin
        if (advance && (head == TRACK_W'(t))) begin
          ack_q[t] <= '0;
        end else begin
          ack_q[t] <= ack_q[t] | ack_set[t];
        end
      end
    end
  end

  // Decode the register window
  assign word   = regs_stash_acc.addr[WORD_W+1:2];
  assign mapped = !regs_stash_acc.addr[WORD_W+2];

  always_comb begin
    read_value = '0;
    case (word)
      WORD_CTRL: read_value = APB_DATA_W'({ring_part_q, 3'b000, ring_en_q});
      WORD_BASE_LO: read_value = {base_q[APB_DATA_W-RECORD_OFF_W-1:0], RECORD_OFF_W'(0)};
      WORD_BASE_HI: read_value = APB_DATA_W'(base_q[BASE_W-1:APB_DATA_W-RECORD_OFF_W]);
      WORD_SIZE: read_value = APB_DATA_W'(size_q);
      WORD_PROD: read_value = APB_DATA_W'(prod_q);
      WORD_CONS: read_value = APB_DATA_W'(cons_q);
      WORD_DROP: read_value = drop_cnt_q;
      WORD_MALFORMED: read_value = malformed_cnt_q;
      default: read_value = '0;
    endcase
  end

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[b*8+:8] = {8{regs_stash_acc.strb[b]}};
    end
  end

  assign merged = (read_value & ~byte_mask) | (regs_stash_acc.wdata & byte_mask);
  assign ctrl_new = stash_ctrl_t'(merged);

  // Check writes against the refusal rules
  assign rec_busy = (pkt_open_q && pkt_keep_q) || pad_q || out_valid_q || (in_flight != '0);
  assign ring_set = !ring_en_q && ctrl_new.enable;
  assign cons_step = merged[PTR_W-1:0] - cons_q;
  assign cons_room = prod_q - cons_q;

  always_comb begin
    refused = 1'b0;
    case (word)
      WORD_CTRL: begin
        refused = (ring_en_q && ctrl_new.enable && (ctrl_new.part != ring_part_q)) ||
            (ring_set && ((regs_stash_way_mask[ctrl_new.part] == '0) || zero_wait_q ||
            rec_busy || !fits_q));
      end
      WORD_BASE_LO, WORD_BASE_HI: refused = ring_en_q;
      WORD_SIZE: begin
        refused = ring_en_q || (merged[SIZE_W-1:0] < SIZE_W'(SIZE_MIN)) ||
            (merged[SIZE_W-1:0] > SIZE_W'(SIZE_MAX));
      end
      WORD_CONS: refused = cons_step > cons_room;
      default: refused = 1'b1;
    endcase
  end

  assign stash_regs_acc_ready = 1'b1;
  assign stash_regs_acc_err = !mapped || (regs_stash_acc.write && refused);
  assign stash_regs_acc_rdata = stash_regs_acc_err ? '0 : read_value;
  assign wr = regs_stash_acc_valid && regs_stash_acc.write && !stash_regs_acc_err;

  // Configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_en_q   <= 1'b0;
      ring_part_q <= '0;
      base_q      <= '0;
      size_q      <= SIZE_W'(SIZE_MIN);
    end else if (wr) begin
      case (word)
        WORD_CTRL: begin
          ring_en_q   <= ctrl_new.enable;
          ring_part_q <= ctrl_new.part;
        end
        WORD_BASE_LO: base_q[APB_DATA_W-RECORD_OFF_W-1:0] <= merged[APB_DATA_W-1:RECORD_OFF_W];
        WORD_BASE_HI: base_q[BASE_W-1:APB_DATA_W-RECORD_OFF_W] <= merged[7:0];
        WORD_SIZE: size_q <= merged[SIZE_W-1:0];
        default: ;
      endcase
    end
  end

  // Track whether the ring ends at or below 2^40; BASE and SIZE writes are
  // at least one APB transfer ahead of the enable, so a registered flag is current
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fits_q <= 1'b1;
    end else begin
      fits_q <= ({1'b0, base_q} + ((BASE_W + 1)'(1) << size_q)) <= ((BASE_W + 1)'(1) << BASE_W);
    end
  end

  // Pointers; an enable clears them, as nothing is in flight then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_q   <= '0;
      cons_q   <= '0;
      issued_q <= '0;
    end else if (wr && (word == WORD_CTRL) && ring_set) begin
      prod_q   <= '0;
      cons_q   <= '0;
      issued_q <= '0;
    end else begin
      if (advance) begin
        prod_q <= prod_q + 1'b1;
      end
      if (wr && (word == WORD_CONS)) begin
        cons_q <= merged[PTR_W-1:0];
      end
      if (start && keep_new) begin
        issued_q <= issued_q + 1'b1;
      end
    end
  end

  // Record address and partition; an enable parks the ring base here for
  // the zeroing command, which is sent before any record can start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_addr_q <= '0;
      rec_part_q <= '0;
      cmd_size_q <= SIZE_W'(SIZE_MIN);
    end else if (wr && (word == WORD_CTRL) && ring_set) begin
      rec_addr_q <= base_q;
      rec_part_q <= ctrl_new.part;
      cmd_size_q <= size_q;
    end else if (start && keep_new) begin
      rec_addr_q <= rec_addr_next;
      rec_part_q <= ring_part_q;
    end
  end

  // Queue the ring zeroing and hold the stream until it is done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_wait_q <= 1'b0;
      cmd_valid_q <= 1'b0;
    end else begin
      if (wr && (word == WORD_CTRL) && ring_set) begin
        zero_wait_q <= 1'b1;
        cmd_valid_q <= 1'b1;
      end else begin
        if (mnt_stash_cmd_done) begin
          zero_wait_q <= 1'b0;
        end
        if (mnt_stash_cmd_ready) begin
          cmd_valid_q <= 1'b0;
        end
      end
    end
  end

  // Zero the ring's lines; a ring may end at 2^40
  assign zero_start = {rec_addr_q, 1'b0};
  assign zero_end = {1'b0, zero_start} + (END_LA_W'(LINES) << cmd_size_q);

  assign stash_mnt_cmd_valid = cmd_valid_q;
  assign stash_mnt_cmd = '{
          op: MNT_ZERO,
          by_range: 1'b1,
          part: rec_part_q,
          start_la: zero_start,
          end_la: zero_end
      };

  // Drop and malformed counters and their interrupt pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_cnt_q      <= '0;
      malformed_cnt_q <= '0;
      drop_q          <= 1'b0;
      malformed_q     <= 1'b0;
    end else begin
      drop_q      <= drop_evt;
      malformed_q <= malformed_evt;
      if (drop_evt) begin
        drop_cnt_q <= drop_cnt_q + 1'b1;
      end
      if (malformed_evt) begin
        malformed_cnt_q <= malformed_cnt_q + 1'b1;
      end
    end
  end

  assign stash_regs_ring_en   = ring_en_q;
  assign stash_regs_ring_part = ring_part_q;
  // Hold the partition of the zeroing and of every record still being
  // written, also after a disable, so a mask write cannot strand a line
  assign stash_regs_work_busy = zero_wait_q || rec_busy;
  assign stash_regs_work_part = rec_part_q;
  assign stash_regs_ready     = ring_ready;
  assign stash_regs_drop      = drop_q;
  assign stash_regs_malformed = malformed_q;

endmodule
