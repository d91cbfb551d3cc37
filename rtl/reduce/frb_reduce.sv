// Reduction engine top

module frb_reduce
  import frb_reduce_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_tvalid,
    output logic              in_tready,
    input  logic [DATA_W-1:0] in_tdata,
    input  logic              in_tlast,
    input  logic              in_tuser,
    output logic              out_tvalid,
    input  logic              out_tready,
    output logic [DATA_W-1:0] out_tdata,
    output logic              out_tlast,
    input  logic              apb_psel,
    input  logic              apb_penable,
    input  logic              apb_pwrite,
    input  logic [      11:0] apb_paddr,
    input  logic [      31:0] apb_pwdata,
    input  logic [       3:0] apb_pstrb,
    input  logic [       2:0] apb_pprot,
    output logic [      31:0] apb_prdata,
    output logic              apb_pready,
    output logic              apb_pslverr,
    output logic              irq
);

  job_cfg_t                 regs_job_cfg                [JOBS];
  logic       [   JOBS-1:0] regs_job_enabled;
  logic                     ingress_slots_desc_valid;
  logic                     ingress_slots_desc_ready;
  desc_t                    ingress_slots_desc;
  logic                     accum_ingress_read_en;
  logic       [  BUF_W-1:0] accum_ingress_read_addr;
  logic       [ DATA_W-1:0] ingress_accum_read_data;
  logic                     accum_ingress_release_valid;
  logic       [BEATS_W-1:0] accum_ingress_release_beats;
  job_event_t               ingress_regs_take;
  job_event_t               ingress_regs_malformed;
  logic                     ingress_regs_accepted;
  logic                     ingress_regs_disabled;
  logic                     slots_accum_op_valid;
  logic                     slots_accum_op_ready;
  slot_op_t                 slots_accum_op;
  logic                     regs_slots_clear_valid;
  logic                     regs_slots_clear_ready;
  clear_req_t               regs_slots_clear;
  job_event_t               slots_regs_clear_done;
  logic                     slots_regs_result;
  logic                     slots_regs_resend;
  logic                     slots_regs_duplicate;
  logic                     accum_egress_valid;
  out_beat_t                accum_egress_beat;
  logic                     egress_accum_credit;
  job_event_t               accum_regs_retire;
  job_event_t               accum_regs_saturate;
  logic       [   JOBS-1:0] accum_regs_write_jobs;
  job_event_t               egress_regs_retire;

  frb_reduce_ingress u_ingress (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .in_tvalid                  (in_tvalid),
      .in_tready                  (in_tready),
      .in_tdata                   (in_tdata),
      .in_tlast                   (in_tlast),
      .in_tuser                   (in_tuser),
      .regs_ingress_cfg           (regs_job_cfg),
      .regs_ingress_enabled       (regs_job_enabled),
      .ingress_slots_desc_valid   (ingress_slots_desc_valid),
      .ingress_slots_desc_ready   (ingress_slots_desc_ready),
      .ingress_slots_desc         (ingress_slots_desc),
      .accum_ingress_read_en      (accum_ingress_read_en),
      .accum_ingress_read_addr    (accum_ingress_read_addr),
      .ingress_accum_read_data    (ingress_accum_read_data),
      .accum_ingress_release_valid(accum_ingress_release_valid),
      .accum_ingress_release_beats(accum_ingress_release_beats),
      .ingress_regs_take          (ingress_regs_take),
      .ingress_regs_malformed     (ingress_regs_malformed),
      .ingress_regs_accepted      (ingress_regs_accepted),
      .ingress_regs_disabled      (ingress_regs_disabled)
  );

  frb_reduce_slots u_slots (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_slots_cfg          (regs_job_cfg),
      .ingress_slots_desc_valid(ingress_slots_desc_valid),
      .ingress_slots_desc_ready(ingress_slots_desc_ready),
      .ingress_slots_desc      (ingress_slots_desc),
      .slots_accum_op_valid    (slots_accum_op_valid),
      .slots_accum_op_ready    (slots_accum_op_ready),
      .slots_accum_op          (slots_accum_op),
      .regs_slots_clear_valid  (regs_slots_clear_valid),
      .regs_slots_clear_ready  (regs_slots_clear_ready),
      .regs_slots_clear        (regs_slots_clear),
      .slots_regs_clear_done   (slots_regs_clear_done),
      .slots_regs_result       (slots_regs_result),
      .slots_regs_resend       (slots_regs_resend),
      .slots_regs_duplicate    (slots_regs_duplicate)
  );

  frb_reduce_accum u_accum (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .slots_accum_op_valid       (slots_accum_op_valid),
      .slots_accum_op_ready       (slots_accum_op_ready),
      .slots_accum_op             (slots_accum_op),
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

  frb_reduce_egress u_egress (
      .clk                (clk),
      .rst_n              (rst_n),
      .accum_egress_valid (accum_egress_valid),
      .accum_egress_beat  (accum_egress_beat),
      .egress_accum_credit(egress_accum_credit),
      .out_tvalid         (out_tvalid),
      .out_tready         (out_tready),
      .out_tdata          (out_tdata),
      .out_tlast          (out_tlast),
      .egress_regs_retire (egress_regs_retire)
  );

  frb_reduce_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_prdata            (apb_prdata),
      .apb_pready            (apb_pready),
      .apb_pslverr           (apb_pslverr),
      .irq                   (irq),
      .regs_job_cfg          (regs_job_cfg),
      .regs_job_enabled      (regs_job_enabled),
      .regs_slots_clear_valid(regs_slots_clear_valid),
      .regs_slots_clear_ready(regs_slots_clear_ready),
      .regs_slots_clear      (regs_slots_clear),
      .slots_regs_clear_done (slots_regs_clear_done),
      .ingress_regs_take     (ingress_regs_take),
      .ingress_regs_malformed(ingress_regs_malformed),
      .ingress_regs_accepted (ingress_regs_accepted),
      .ingress_regs_disabled (ingress_regs_disabled),
      .slots_regs_result     (slots_regs_result),
      .slots_regs_resend     (slots_regs_resend),
      .slots_regs_duplicate  (slots_regs_duplicate),
      .accum_regs_retire     (accum_regs_retire),
      .accum_regs_saturate   (accum_regs_saturate),
      .accum_regs_write_jobs (accum_regs_write_jobs),
      .egress_regs_retire    (egress_regs_retire)
  );

endmodule
