// Reduction engine egress

module frb_reduce_egress
  import frb_reduce_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    accum_egress_valid,
    input  out_beat_t               accum_egress_beat,
    output logic                    egress_accum_credit,
    output logic                    out_tvalid,
    input  logic                    out_tready,
    output logic       [DATA_W-1:0] out_tdata,
    output logic                    out_tlast,
    output job_event_t              egress_regs_retire
);

  localparam int OUT_COUNT_W = $clog2(OUT_FIFO_DEPTH + 1);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
    logic [JOB_W-1:0]  job;
  } out_entry_t;

  logic       [      JOB_W-1:0] push_job_q;
  logic       [      JOB_W-1:0] push_job;
  out_entry_t                   push_entry;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the checker
  logic                         push_ready;
  logic       [OUT_COUNT_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  out_entry_t                   head_entry;
  logic                         out_fire;

  // Payload beats carry the job of the header before them
  assign push_job = accum_egress_beat.header ? accum_egress_beat.hdr.job : push_job_q;

  always_ff @(posedge clk) begin
    if (accum_egress_valid && accum_egress_beat.header) begin
      push_job_q <= accum_egress_beat.hdr.job;
    end
  end

  // Build the header word on the way in
  always_comb begin
    push_entry.data = accum_egress_beat.data;
    if (accum_egress_beat.header) begin
      push_entry.data = header_word(accum_egress_beat.kind, accum_egress_beat.hdr);
    end
    push_entry.last = accum_egress_beat.last;
    push_entry.job  = push_job;
  end

  // The accumulator pushes only with a credit in hand, so there is no ready
  frb_fifo #(
      .T    (out_entry_t),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(accum_egress_valid),
      .push_ready(push_ready),
      .push_data (push_entry),
      .pop_valid (out_tvalid),
      .pop_ready (out_tready),
      .pop_data  (head_entry),
      .count     (out_count)
  );

  // Drive the stream and return a credit for every beat sent
  assign out_fire = out_tvalid && out_tready;
  assign out_tdata = head_entry.data;
  assign out_tlast = out_tvalid && head_entry.last;
  assign egress_accum_credit = out_fire;

  always_comb begin
    egress_regs_retire.valid = out_fire && head_entry.last;
    egress_regs_retire.job   = head_entry.job;
  end

endmodule
