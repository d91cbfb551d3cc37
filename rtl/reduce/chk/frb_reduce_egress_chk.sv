// Reduction egress checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_reduce_egress_chk
  import frb_reduce_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // payload beats are not checked here
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      accum_egress_valid,
    input out_beat_t                                 accum_egress_beat,
    input logic                                      egress_accum_credit,
    input logic                                      out_tvalid,
    input logic                                      out_tready,
    input logic       [                  DATA_W-1:0] out_tdata,
    input logic                                      out_tlast,
    input job_event_t                                egress_regs_retire,
    input logic                                      push_ready,
    input logic       [$clog2(OUT_FIFO_DEPTH+1)-1:0] out_count,
    input logic       [                   JOB_W-1:0] push_job_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int OUT_COUNT_W = $clog2(OUT_FIFO_DEPTH + 1);

  // Header bits that an output header may set
  localparam logic [DATA_W-1:0] HEADER_FIELDS = DATA_W'({
    2'b11, 3'b000, 5'b11111, 7'b0000000, 1'b1, 2'b00, 6'b111111, 5'b00000, 3'b111
  });

  logic              out_fire;
  logic              push_open_q;
  logic              out_open_q;
  logic  [JOB_W-1:0] out_job_q;
  logic  [JOB_W-1:0] out_job;
  kind_e             out_kind;

  assign out_fire = out_tvalid && out_tready;
  assign out_kind = kind_e'(out_tdata[HDR_KIND_LSB+:2]);
  assign out_job  = out_open_q ? out_job_q : out_tdata[HDR_JOB_LSB+:JOB_W];

  // Track packet framing at the push and at the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_open_q <= 1'b0;
      out_open_q  <= 1'b0;
      out_job_q   <= '0;
    end else begin
      if (accum_egress_valid) begin
        push_open_q <= !accum_egress_beat.last;
      end
      if (out_fire) begin
        out_open_q <= !out_tlast;
        out_job_q  <= out_job;
      end
    end
  end

  // Output stream
  a_out_no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !out_tvalid);

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_tvalid && !out_tready |=> !rst_n ||
      (out_tvalid && $stable(
      out_tdata
  ) && $stable(
      out_tlast
  )));

  a_out_last_low_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !out_tvalid |-> !out_tlast);

  a_out_header_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_tvalid && !out_open_q |-> !out_tlast &&
      ((out_kind == KIND_RESULT) || (out_kind == KIND_RESEND)) &&
      ((out_tdata & ~HEADER_FIELDS) == '0));

  // Pushes from the accumulator
  a_push_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) accum_egress_valid |-> push_ready);

  a_push_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= OUT_COUNT_W'(OUT_FIFO_DEPTH));

  a_push_header_not_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    accum_egress_valid && accum_egress_beat.header |-> !accum_egress_beat.last);

  a_push_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    accum_egress_valid |-> accum_egress_beat.header == !push_open_q);

  a_push_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    accum_egress_valid && accum_egress_beat.header |->
      (accum_egress_beat.kind == KIND_RESULT) || (accum_egress_beat.kind == KIND_RESEND));

  // Credits and retires
  a_credit_on_pop :
  assert property (@(posedge clk) disable iff (!rst_n) egress_accum_credit == out_fire);

  a_retire_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    egress_regs_retire.valid == (out_fire && out_tlast));

  a_retire_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    egress_regs_retire.valid |-> egress_regs_retire.job == out_job);

  // Change the job label only with a pushed header
  a_job_label_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(accum_egress_valid && accum_egress_beat.header) |=> $stable(
      push_job_q
  ));

  // Cover points
  c_out_stall_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    (out_count == OUT_COUNT_W'(OUT_FIFO_DEPTH)) && !out_tready);

endmodule

bind frb_reduce_egress frb_reduce_egress_chk u_frb_reduce_egress_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .accum_egress_valid (accum_egress_valid),
    .accum_egress_beat  (accum_egress_beat),
    .egress_accum_credit(egress_accum_credit),
    .out_tvalid         (out_tvalid),
    .out_tready         (out_tready),
    .out_tdata          (out_tdata),
    .out_tlast          (out_tlast),
    .egress_regs_retire (egress_regs_retire),
    .push_ready         (push_ready),
    .out_count          (out_count),
    .push_job_q         (push_job_q)
);
