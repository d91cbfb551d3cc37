// Reduction ingress checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_reduce_ingress_chk
  import frb_reduce_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields of the job configuration are checked
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  in_tvalid,
    input logic                                  in_tready,
    input logic       [              DATA_W-1:0] in_tdata,
    input logic                                  in_tlast,
    input logic                                  in_tuser,
    input job_cfg_t                              regs_ingress_cfg           [JOBS],
    input logic       [                JOBS-1:0] regs_ingress_enabled,
    input logic                                  ingress_slots_desc_valid,
    input logic                                  ingress_slots_desc_ready,
    input desc_t                                 ingress_slots_desc,
    input logic                                  accum_ingress_read_en,
    input logic       [               BUF_W-1:0] accum_ingress_read_addr,
    input logic                                  accum_ingress_release_valid,
    input logic       [             BEATS_W-1:0] accum_ingress_release_beats,
    input job_event_t                            ingress_regs_take,
    input job_event_t                            ingress_regs_malformed,
    input logic                                  ingress_regs_accepted,
    input logic                                  ingress_regs_disabled,
    input logic                                  head_valid,
    input logic                                  head_header,
    input logic                                  head_enabled,
    input logic                                  head_last,
    input logic                                  head_user,
    input logic                                  chk_pop,
    input logic                                  chk_needs_row,
    input logic                                  chk_at_beat_p,
    input logic                                  chk_range_bad,
    input logic                                  chk_write,
    input logic                                  chk_commit,
    input logic                                  chk_rewind,
    input logic                                  buf_full,
    input logic       [               BUF_W-1:0] buf_wr_ptr,
    input logic       [             BEATS_W-1:0] buf_pkt_written,
    input logic       [                 BUF_W:0] buf_used,
    input logic                                  desc_push_ready,
    input logic       [$clog2(DESC_DEPTH+1)-1:0] desc_count,
    input desc_t                                 desc_push
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int USED_W = BUF_W + 1;
  localparam logic [USED_W-1:0] BUF_ROWS = USED_W'(BUF_BEATS);
  localparam int OUTCOMES = 4;
  localparam int OUTCOME_W = 2;

  typedef enum logic [1:0] {
    END_ACCEPTED  = 2'd0,
    END_MALFORMED = 2'd1,
    END_DISABLED  = 2'd2
  } end_e;

  typedef struct packed {
    end_e kind;
    hdr_t hdr;
  } outcome_t;

  logic                     in_fire;
  hdr_t                     in_hdr;
  /* verilator lint_off UNUSEDSIGNAL */  // base, operation and lane width are not checked here
  job_cfg_t                 in_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Own parse of the input stream
  logic                     model_header_q;
  logic                     model_enabled_q;
  logic                     model_bad_q;
  logic     [  BEATS_W-1:0] model_beats_q;
  logic     [    BEATS_W:0] model_seen_q;
  hdr_t                     model_hdr_q;
  logic     [    BEATS_W:0] model_index;
  logic                     model_beat_bad;
  logic                     model_end;
  outcome_t                 model_outcome;

  // Outcomes between the input and the check stage
  outcome_t                 outcome_q        [  OUTCOMES];
  logic     [OUTCOME_W-1:0] outcome_head_q;
  logic     [OUTCOME_W-1:0] outcome_tail_q;
  logic     [  OUTCOME_W:0] outcome_count_q;
  logic                     outcome_pop;
  outcome_t                 outcome_expected;

  // Committed rows, oldest first, with the size of each packet
  logic     [    BUF_W-1:0] rows_head_q;
  logic     [   USED_W-1:0] rows_committed_q;
  logic     [  BEATS_W-1:0] sizes_q          [DESC_DEPTH];
  logic     [    BUF_W-1:0] sizes_head_q;
  logic     [    BUF_W-1:0] sizes_tail_q;
  logic     [   USED_W-1:0] sizes_count_q;
  logic     [  BEATS_W-1:0] commit_size;
  logic     [    BUF_W-1:0] read_offset;
  logic     [    BUF_W-1:0] write_offset;

  // Reset release
  logic                     ran_q;
  logic                     settled_q;

  assign in_fire = in_tvalid && in_tready;
  assign in_hdr = header_fields(in_tdata);
  assign in_cfg = regs_ingress_cfg[in_hdr.job];

  // Work out each packet's fate from the input alone
  assign model_index = model_seen_q + 1'b1;
  assign model_beat_bad = in_tuser || (in_tlast != (model_index == {1'b0, model_beats_q}));
  assign model_end = in_fire && in_tlast;

  always_comb begin
    model_outcome.hdr = model_header_q ? in_hdr : model_hdr_q;
    if (model_header_q ? !regs_ingress_enabled[in_hdr.job] : !model_enabled_q) begin
      model_outcome.kind = END_DISABLED;
    end else if (model_header_q || model_bad_q || model_beat_bad) begin
      model_outcome.kind = END_MALFORMED;
    end else begin
      model_outcome.kind = END_ACCEPTED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_header_q  <= 1'b1;
      model_enabled_q <= 1'b0;
      model_bad_q     <= 1'b0;
      model_beats_q   <= '0;
      model_seen_q    <= '0;
    end else if (in_fire) begin
      model_header_q <= in_tlast;
      if (model_header_q) begin
        model_hdr_q <= in_hdr;
        model_enabled_q <= regs_ingress_enabled[in_hdr.job];
        model_beats_q <= in_cfg.beats;
        model_seen_q <= '0;
        model_bad_q     <= in_tuser || ({1'b0, in_hdr.slot} >= in_cfg.count) ||
            ({1'b0, in_hdr.rank} >= in_cfg.workers);
      end else begin
        if (model_seen_q <= {1'b0, model_beats_q}) begin
          model_seen_q <= model_index;
        end
        model_bad_q <= model_bad_q || model_beat_bad;
      end
    end
  end

  // Queue the fates until the check stage reports them
  assign outcome_pop = ingress_regs_accepted || ingress_regs_malformed.valid ||
      ingress_regs_disabled;
  assign outcome_expected = outcome_q[outcome_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_head_q  <= '0;
      outcome_tail_q  <= '0;
      outcome_count_q <= '0;
    end else begin
      if (model_end) begin
        outcome_q[outcome_tail_q] <= model_outcome;
        outcome_tail_q <= outcome_tail_q + 1'b1;
      end
      if (outcome_pop) begin
        outcome_head_q <= outcome_head_q + 1'b1;
      end
      outcome_count_q <= outcome_count_q + (OUTCOME_W + 1)'(model_end) -
          (OUTCOME_W + 1)'(outcome_pop);
    end
  end

  // Follow the committed rows and the packet sizes
  assign commit_size  = buf_pkt_written + 1'b1;
  assign read_offset  = accum_ingress_read_addr - rows_head_q;
  assign write_offset = buf_wr_ptr - rows_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_head_q      <= '0;
      rows_committed_q <= '0;
      sizes_head_q     <= '0;
      sizes_tail_q     <= '0;
      sizes_count_q    <= '0;
    end else begin
      if (accum_ingress_release_valid) begin
        rows_head_q  <= rows_head_q + BUF_W'(accum_ingress_release_beats);
        sizes_head_q <= sizes_head_q + 1'b1;
      end
      if (chk_commit) begin
        sizes_q[sizes_tail_q] <= commit_size;
        sizes_tail_q <= sizes_tail_q + 1'b1;
      end
      rows_committed_q <= rows_committed_q + (chk_commit ? USED_W'(commit_size) : '0) -
          (accum_ingress_release_valid ? USED_W'(accum_ingress_release_beats) : '0);
      sizes_count_q <= sizes_count_q + USED_W'(chk_commit) - USED_W'(accum_ingress_release_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ran_q     <= 1'b0;
      settled_q <= 1'b0;
    end else begin
      ran_q     <= 1'b1;
      settled_q <= ran_q;
    end
  end

  // Input stream
  a_in_no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_tready);

  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_tvalid && !in_tready |=> !rst_n ||
      (in_tvalid && $stable(
      in_tdata
  ) && $stable(
      in_tlast
  ) && $stable(
      in_tuser
  )));

  a_in_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ran_q && !settled_q |-> in_tready);

  a_take_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_regs_take.valid == (in_fire && model_header_q && regs_ingress_enabled[in_hdr.job]));

  a_take_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_regs_take.valid |-> ingress_regs_take.job == in_hdr.job);

  // Packet outcomes, once each and in order
  a_outcome_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ingress_regs_accepted, ingress_regs_malformed.valid, ingress_regs_disabled}
  ));

  a_outcome_expected :
  assert property (@(posedge clk) disable iff (!rst_n) outcome_pop |-> outcome_count_q != '0);

  a_outcome_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_regs_accepted |-> outcome_expected.kind == END_ACCEPTED);

  a_outcome_malformed :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_regs_malformed.valid |-> (outcome_expected.kind == END_MALFORMED) &&
      (ingress_regs_malformed.job == outcome_expected.hdr.job));

  a_outcome_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_regs_disabled |-> outcome_expected.kind == END_DISABLED);

  a_outcome_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) outcome_count_q <= (OUTCOME_W + 1)'(3));

  a_desc_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_regs_accepted |-> desc_push.hdr == outcome_expected.hdr);

  // Descriptor stream
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_slots_desc_valid && !ingress_slots_desc_ready |=> !rst_n ||
      (ingress_slots_desc_valid && $stable(
      ingress_slots_desc
  )));

  a_desc_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_regs_accepted |-> desc_push_ready);

  a_desc_not_full_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) (desc_count == $bits(
      desc_count
  )'(DESC_DEPTH)) |-> buf_full);

  a_desc_first_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_regs_accepted |-> desc_push.buf_addr == rows_head_q + BUF_W'(rows_committed_q));

  a_desc_before_release :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count <= sizes_count_q);

  // Packet buffer
  a_used_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) buf_used <= BUF_ROWS);

  a_used_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_used == rows_committed_q + USED_W'(buf_pkt_written));

  a_full_means_no_room :
  assert property (@(posedge clk) disable iff (!rst_n) buf_full == (buf_used == BUF_ROWS));

  a_write_free_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_write |-> !buf_full && ({1'b0, write_offset} == buf_used));

  a_write_within_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_write |-> buf_pkt_written < BEATS_W'(MAX_BEATS));

  a_release_within_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
    accum_ingress_release_valid |-> (USED_W'(accum_ingress_release_beats) <= rows_committed_q) &&
      (sizes_count_q != '0));

  a_release_oldest_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    accum_ingress_release_valid |-> accum_ingress_release_beats == sizes_q[sizes_head_q]);

  a_read_committed_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    accum_ingress_read_en |-> {1'b0, read_offset} < rows_committed_q);

  a_stall_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !chk_pop |-> chk_needs_row && buf_full);

  a_commit_or_rewind :
  assert property (@(posedge clk) disable iff (!rst_n) !(chk_commit && chk_rewind));

  // Cover points

  // in_tready is a flop reset low, so the earliest beat is taken at the
  // second edge that samples rst_n high
  c_in_first_cycle_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) in_fire && ran_q && !settled_q);

  c_in_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    head_valid && !head_header && chk_needs_row && buf_full);

  c_malformed_early_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    chk_pop && head_last &&
      ((head_header && head_enabled) || (!head_header && chk_needs_row && !chk_at_beat_p)));

  c_malformed_late_last :
  cover property (@(posedge clk) disable iff (!rst_n) chk_write && !head_last && chk_at_beat_p);

  c_malformed_tuser :
  cover property (@(posedge clk) disable iff (!rst_n)
    chk_pop && head_user && ((head_header && head_enabled) || (!head_header && chk_needs_row)));

  c_malformed_range :
  cover property (@(posedge clk) disable iff (!rst_n)
    chk_pop && head_header && head_enabled && chk_range_bad);

  c_disabled_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ingress_regs_disabled);

endmodule

bind frb_reduce_ingress frb_reduce_ingress_chk u_frb_reduce_ingress_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .in_tvalid                  (in_tvalid),
    .in_tready                  (in_tready),
    .in_tdata                   (in_tdata),
    .in_tlast                   (in_tlast),
    .in_tuser                   (in_tuser),
    .regs_ingress_cfg           (regs_ingress_cfg),
    .regs_ingress_enabled       (regs_ingress_enabled),
    .ingress_slots_desc_valid   (ingress_slots_desc_valid),
    .ingress_slots_desc_ready   (ingress_slots_desc_ready),
    .ingress_slots_desc         (ingress_slots_desc),
    .accum_ingress_read_en      (accum_ingress_read_en),
    .accum_ingress_read_addr    (accum_ingress_read_addr),
    .accum_ingress_release_valid(accum_ingress_release_valid),
    .accum_ingress_release_beats(accum_ingress_release_beats),
    .ingress_regs_take          (ingress_regs_take),
    .ingress_regs_malformed     (ingress_regs_malformed),
    .ingress_regs_accepted      (ingress_regs_accepted),
    .ingress_regs_disabled      (ingress_regs_disabled),
    .head_valid                 (skid_head_valid_q),
    .head_header                (skid_head_q.header),
    .head_enabled               (skid_head_q.enabled),
    .head_last                  (skid_head_q.last),
    .head_user                  (skid_head_q.user),
    .chk_pop                    (chk_pop),
    .chk_needs_row              (chk_needs_row),
    .chk_at_beat_p              (chk_at_beat_p),
    .chk_range_bad              (chk_range_bad),
    .chk_write                  (chk_write),
    .chk_commit                 (chk_commit),
    .chk_rewind                 (chk_rewind),
    .buf_full                   (buf_full),
    .buf_wr_ptr                 (buf_wr_ptr_q),
    .buf_pkt_written            (buf_pkt_written_q),
    .buf_used                   (buf_used_q),
    .desc_push_ready            (desc_push_ready),
    .desc_count                 (desc_count),
    .desc_push                  (desc_push)
);
