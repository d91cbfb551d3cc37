// Accumulator issue and slot table intake wait bounds

module frb_fv_reduce_progress
  import frb_reduce_pkg::*;
#(
    // Most cycles that the first slot of a head op with credit is held
    parameter int ISSUE_WAIT = 2,
    // Most cycles that a descriptor waits while the op FIFO drains
    parameter int TAKE_WAIT = 1,
    parameter int FV_SLOT_W = 2,
    localparam int OUT_W = $clog2(OUT_FIFO_DEPTH + 1),
    localparam int WAIT_W = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       op_valid,
    input act_e                       op_act,
    input logic                       op_result,
    input logic       [FV_SLOT_W-1:0] op_slot_low,
    input logic                       op_version,
    input logic       [  BEATS_W-1:0] op_beats,
    input logic       [   DATA_W-1:0] ingress_accum_read_data,
    input logic                       egress_accum_credit,
    input logic                       desc_valid,
    input desc_t                      desc,
    input logic                       table_op_ready,
    input logic                       clear_valid,
    input clear_req_t                 clear
);

  // Accumulator with its own op stream
  slot_op_t                 op;
  logic                     op_ready;
  logic                     accum_ingress_read_en;
  logic       [  BUF_W-1:0] accum_ingress_read_addr;
  logic                     accum_ingress_release_valid;
  logic       [BEATS_W-1:0] accum_ingress_release_beats;
  logic                     accum_egress_valid;
  out_beat_t                accum_egress_beat;
  job_event_t               accum_regs_retire;
  job_event_t               accum_regs_saturate;
  logic       [   JOBS-1:0] accum_regs_write_jobs;

  // Fields that steer no bank, queue or credit are held at zero
  always_comb begin
    op             = '0;
    op.act         = op_act;
    op.result      = op_result;
    op.hdr.version = op_version;
    op.slot_index  = SLOT_W'(op_slot_low);
    op.beats       = op_beats;
  end

  frb_reduce_accum accum (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .slots_accum_op_valid       (op_valid),
      .slots_accum_op_ready       (op_ready),
      .slots_accum_op             (op),
      .accum_ingress_read_en      (accum_ingress_read_en),
      .accum_ingress_read_addr    (accum_ingress_read_addr),
      .ingress_accum_read_data    (ingress_accum_read_data),
      .accum_ingress_release_valid(accum_ingress_release_valid),
      .accum_ingress_release_beats(accum_ingress_release_beats),
      .accum_egress_valid         (accum_egress_valid),
      .accum_egress_beat          (accum_egress_beat),
      .egress_accum_credit        (egress_accum_credit),
      .accum_regs_retire          (accum_regs_retire),
      .accum_regs_saturate        (accum_regs_saturate),
      .accum_regs_write_jobs      (accum_regs_write_jobs)
  );

  // Slot table with its own descriptor stream; the configuration is free
  // and only the intake is checked
  job_cfg_t   cfg             [JOBS];
  logic       desc_ready;
  logic       table_op_valid;
  slot_op_t   table_op;
  logic       clear_ready;
  job_event_t clear_done;
  logic       table_result;
  logic       table_resend;
  logic       table_duplicate;

  frb_reduce_slots slots (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_slots_cfg          (cfg),
      .ingress_slots_desc_valid(desc_valid),
      .ingress_slots_desc_ready(desc_ready),
      .ingress_slots_desc      (desc),
      .slots_accum_op_valid    (table_op_valid),
      .slots_accum_op_ready    (table_op_ready),
      .slots_accum_op          (table_op),
      .regs_slots_clear_valid  (clear_valid),
      .regs_slots_clear_ready  (clear_ready),
      .regs_slots_clear        (clear),
      .slots_regs_clear_done   (clear_done),
      .slots_regs_result       (table_result),
      .slots_regs_resend       (table_resend),
      .slots_regs_duplicate    (table_duplicate)
  );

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
      .valid(op_valid),
      .ready(op_ready),
      .data (op)
  );

  // Every op carries its job's P, from 1 to 8
  always_comb assume (op_beats != '0);
  always_comb assume (op_beats <= BEATS_W'(MAX_BEATS));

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

  // Hold a descriptor that was not taken, as the descriptor FIFO does
  frb_fv_held_stream #(
      .T(desc_t)
  ) u_desc_held (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(desc_valid),
      .ready(desc_ready),
      .data (desc)
  );

  // Count the cycles that the first slot of a head op with credit is held
  logic              first_ready;
  logic [WAIT_W-1:0] issue_wait_q;

  assign first_ready = op_valid && !accum.seq_header_done_q && (accum.seq_beat_q == '0) &&
      (!accum.op_sends_r || (accum.credit_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_wait_q <= '0;
    end else if (first_ready && !accum.issue_r) begin
      issue_wait_q <= issue_wait_q + 1'b1;
    end else begin
      issue_wait_q <= '0;
    end
  end

  // Count the cycles that a descriptor waits while the op FIFO drains
  logic [WAIT_W-1:0] take_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_wait_q <= '0;
    end else if (table_op_valid && !table_op_ready) begin
      take_wait_q <= '0;
    end else if (desc_valid && !desc_ready) begin
      take_wait_q <= take_wait_q + 1'b1;
    end else begin
      take_wait_q <= '0;
    end
  end

  always @(posedge clk) if (rst_n) assert property (issue_wait_q <= WAIT_W'(ISSUE_WAIT));
  always @(posedge clk) if (rst_n) assert property (take_wait_q <= WAIT_W'(TAKE_WAIT));

endmodule
