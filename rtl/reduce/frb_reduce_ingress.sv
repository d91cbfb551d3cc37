// Reduction engine ingress

module frb_reduce_ingress
  import frb_reduce_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_tvalid,
    output logic                     in_tready,
    input  logic       [ DATA_W-1:0] in_tdata,
    input  logic                     in_tlast,
    input  logic                     in_tuser,
    input  job_cfg_t                 regs_ingress_cfg           [JOBS],
    input  logic       [   JOBS-1:0] regs_ingress_enabled,
    output logic                     ingress_slots_desc_valid,
    input  logic                     ingress_slots_desc_ready,
    output desc_t                    ingress_slots_desc,
    input  logic                     accum_ingress_read_en,
    input  logic       [  BUF_W-1:0] accum_ingress_read_addr,
    output logic       [ DATA_W-1:0] ingress_accum_read_data,
    input  logic                     accum_ingress_release_valid,
    input  logic       [BEATS_W-1:0] accum_ingress_release_beats,
    output job_event_t               ingress_regs_take,
    output job_event_t               ingress_regs_malformed,
    output logic                     ingress_regs_accepted,
    output logic                     ingress_regs_disabled
);

  localparam int USED_W = BUF_W + 1;
  localparam int DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam logic [USED_W-1:0] BUF_ROWS = USED_W'(BUF_BEATS);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
    logic              user;
    logic              header;
    logic              enabled;
  } in_beat_t;

  typedef enum logic [1:0] {
    PKT_ACCEPT    = 2'd0,
    PKT_MALFORMED = 2'd1,
    PKT_DISABLED  = 2'd2
  } pkt_mode_e;

  // Input side
  logic                         in_header_q;
  logic                         in_tready_q;
  logic                         in_fire;
  logic      [       JOB_W-1:0] in_job;
  in_beat_t                     in_beat;

  // Skid buffer
  logic                         skid_head_valid_q;
  in_beat_t                     skid_head_q;
  logic                         skid_spare_valid_q;
  in_beat_t                     skid_spare_q;
  logic                         skid_head_free;
  logic                         skid_head_load;
  logic                         skid_head_valid_next;
  logic                         skid_spare_load;
  logic                         skid_spare_valid_next;

  // Check stage
  pkt_mode_e                    chk_mode_q;
  hdr_t                         chk_pkt_hdr_q;
  logic      [     BEATS_W-1:0] chk_remaining_q;
  hdr_t                         chk_hdr;
  /* verilator lint_off UNUSEDSIGNAL */  // base, operation and lane width are for the later stages
  job_cfg_t                     chk_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         chk_range_bad;
  pkt_mode_e                    chk_header_mode;
  logic                         chk_needs_row;
  logic                         chk_pop;
  logic                         chk_header_pop;
  logic                         chk_at_beat_p;
  logic                         chk_beat_bad;
  logic                         chk_write;
  logic                         chk_commit;
  logic                         chk_rewind;
  logic                         chk_malformed;
  logic                         chk_disabled;
  logic      [       JOB_W-1:0] chk_event_job;

  // Packet buffer
  logic      [       BUF_W-1:0] buf_wr_ptr_q;
  logic      [       BUF_W-1:0] buf_pkt_start_q;
  logic      [     BEATS_W-1:0] buf_pkt_written_q;
  logic      [      USED_W-1:0] buf_used_q;
  logic      [      USED_W-1:0] buf_used_next;
  logic                         buf_full;

  // Descriptor FIFO
  desc_t                        desc_push;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the checker
  logic                         desc_push_ready;
  logic      [DESC_COUNT_W-1:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take a beat and mark headers
  assign in_tready = in_tready_q;
  assign in_fire = in_tvalid && in_tready_q;
  assign in_job = in_tdata[HDR_JOB_LSB+:JOB_W];

  always_comb begin
    in_beat.data    = in_tdata;
    in_beat.last    = in_tlast;
    in_beat.user    = in_tuser;
    in_beat.header  = in_header_q;
    in_beat.enabled = regs_ingress_enabled[in_job];
  end

  // Report a header of an enabled job in the cycle it is taken
  always_comb begin
    ingress_regs_take.valid = in_fire && in_header_q && regs_ingress_enabled[in_job];
    ingress_regs_take.job   = in_job;
  end

  // Expect a header after every TLAST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_header_q <= 1'b1;
    end else if (in_fire) begin
      in_header_q <= in_tlast;
    end
  end

  // Refill the head from the spare entry first, then from the input
  assign skid_head_free = !skid_head_valid_q || chk_pop;
  assign skid_head_load = skid_head_free && (skid_spare_valid_q || in_fire);
  assign skid_head_valid_next = !skid_head_free || skid_spare_valid_q || in_fire;
  assign skid_spare_load = in_fire && !skid_head_free;
  assign skid_spare_valid_next = !skid_head_free && (skid_spare_valid_q || in_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_head_valid_q  <= 1'b0;
      skid_spare_valid_q <= 1'b0;
      in_tready_q        <= 1'b0;
    end else begin
      skid_head_valid_q  <= skid_head_valid_next;
      skid_spare_valid_q <= skid_spare_valid_next;
      in_tready_q        <= !skid_spare_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_head_load) begin
      skid_head_q <= skid_spare_valid_q ? skid_spare_q : in_beat;
    end
    if (skid_spare_load) begin
      skid_spare_q <= in_beat;
    end
  end

  // Check the header against its job
  assign chk_hdr = header_fields(skid_head_q.data);
  assign chk_cfg = regs_ingress_cfg[chk_hdr.job];
  assign chk_range_bad = ({1'b0, chk_hdr.slot} >= chk_cfg.count) ||
      ({1'b0, chk_hdr.rank} >= chk_cfg.workers);

  // Decide the packet's fate at its header
  always_comb begin
    if (!skid_head_q.enabled) begin
      chk_header_mode = PKT_DISABLED;
    end else if (chk_range_bad || skid_head_q.user) begin
      chk_header_mode = PKT_MALFORMED;
    end else begin
      chk_header_mode = PKT_ACCEPT;
    end
  end

  // Hold a payload beat that needs a row while the buffer is full
  assign buf_full = (buf_used_q == BUF_ROWS);
  assign chk_needs_row = !skid_head_q.header && (chk_mode_q == PKT_ACCEPT);
  assign chk_pop = skid_head_valid_q && !(chk_needs_row && buf_full);
  assign chk_header_pop = chk_pop && skid_head_q.header;

  // Judge a payload beat of a packet that may still be accepted
  assign chk_at_beat_p = (chk_remaining_q == BEATS_W'(1));
  assign chk_beat_bad = skid_head_q.user || (skid_head_q.last != chk_at_beat_p);
  assign chk_write = chk_pop && chk_needs_row;
  assign chk_commit = chk_write && skid_head_q.last && !chk_beat_bad;
  assign chk_rewind = chk_write && chk_beat_bad;

  // Count each dropped packet at its last beat
  always_comb begin
    chk_malformed = 1'b0;
    chk_disabled  = 1'b0;
    if (chk_pop && skid_head_q.last) begin
      if (skid_head_q.header) begin
        chk_malformed = skid_head_q.enabled;
        chk_disabled  = !skid_head_q.enabled;
      end else begin
        chk_malformed = (chk_mode_q == PKT_MALFORMED) || chk_rewind;
        chk_disabled  = (chk_mode_q == PKT_DISABLED);
      end
    end
  end

  assign chk_event_job = skid_head_q.header ? chk_hdr.job : chk_pkt_hdr_q.job;

  always_comb begin
    ingress_regs_malformed.valid = chk_malformed;
    ingress_regs_malformed.job   = chk_event_job;
  end

  assign ingress_regs_disabled = chk_disabled;
  assign ingress_regs_accepted = chk_commit;

  // Track the packet under check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_mode_q      <= PKT_ACCEPT;
      chk_remaining_q <= '0;
    end else begin
      if (chk_header_pop) begin
        chk_mode_q <= chk_header_mode;
      end else if (chk_rewind) begin
        chk_mode_q <= PKT_MALFORMED;
      end
      if (chk_header_pop) begin
        chk_remaining_q <= chk_cfg.beats;
      end else if (chk_write) begin
        chk_remaining_q <= chk_remaining_q - 1'b1;
      end
    end
  end

  // Keep the header fields for the descriptor
  always_ff @(posedge clk) begin
    if (chk_header_pop) begin
      chk_pkt_hdr_q <= chk_hdr;
    end
  end

  // Advance, commit or rewind the write pointer
  always_comb begin
    buf_used_next = buf_used_q;
    if (chk_rewind) begin
      buf_used_next = buf_used_next - USED_W'(buf_pkt_written_q);
    end else if (chk_write) begin
      buf_used_next = buf_used_next + 1'b1;
    end
    if (accum_ingress_release_valid) begin
      buf_used_next = buf_used_next - USED_W'(accum_ingress_release_beats);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_ptr_q      <= '0;
      buf_pkt_start_q   <= '0;
      buf_pkt_written_q <= '0;
      buf_used_q        <= '0;
    end else begin
      if (chk_rewind) begin
        buf_wr_ptr_q <= buf_pkt_start_q;
      end else if (chk_write) begin
        buf_wr_ptr_q <= buf_wr_ptr_q + 1'b1;
      end
      if (chk_commit) begin
        buf_pkt_start_q <= buf_wr_ptr_q + 1'b1;
      end
      if (chk_rewind || chk_commit) begin
        buf_pkt_written_q <= '0;
      end else if (chk_write) begin
        buf_pkt_written_q <= buf_pkt_written_q + 1'b1;
      end
      if (chk_write || accum_ingress_release_valid) begin
        buf_used_q <= buf_used_next;
      end
    end
  end

  // Packet buffer
  frb_ram_1r1w #(
      .DEPTH(BUF_BEATS),
      .WIDTH(DATA_W)
  ) u_buf (
      .clk  (clk),
      .re   (accum_ingress_read_en),
      .raddr(accum_ingress_read_addr),
      .rdata(ingress_accum_read_data),
      .we   (chk_write),
      .waddr(buf_wr_ptr_q),
      .wdata(skid_head_q.data),
      .wmask({DATA_W{1'b1}})
  );

  // Descriptor FIFO
  always_comb begin
    desc_push.hdr      = chk_pkt_hdr_q;
    desc_push.buf_addr = buf_pkt_start_q;
  end

  frb_fifo #(
      .T    (desc_t),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ingress_regs_accepted),
      .push_ready(desc_push_ready),
      .push_data (desc_push),
      .pop_valid (ingress_slots_desc_valid),
      .pop_ready (ingress_slots_desc_ready),
      .pop_data  (ingress_slots_desc),
      .count     (desc_count)
  );

endmodule
