// Congestion-control engine top

module frb_cc
  import frb_cc_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            db_tvalid,
    output logic            db_tready,
    input  logic [DB_W-1:0] db_tdata,
    input  logic            fb_tvalid,
    output logic            fb_tready,
    input  logic [FB_W-1:0] fb_tdata,
    output logic            gr_tvalid,
    input  logic            gr_tready,
    output logic [GR_W-1:0] gr_tdata,
    input  logic            apb_psel,
    input  logic            apb_penable,
    input  logic            apb_pwrite,
    input  logic [    11:0] apb_paddr,
    input  logic [    31:0] apb_pwdata,
    input  logic [     3:0] apb_pstrb,
    input  logic [     2:0] apb_pprot,
    output logic [    31:0] apb_prdata,
    output logic            apb_pready,
    output logic            apb_pslverr,
    output logic            irq
);

  params_t                        regs_params;
  logic    [        TIME_W-1:0]   tick_time;
  logic    [         FLOWS-1:0]   sched_enabled;
  logic    [         FLOWS-1:0]   sched_busy;
  logic                           doorbell_pipe_valid;
  logic                           pipe_doorbell_ready;
  doorbell_t                      doorbell_pipe_entry;
  logic [DB_QUEUE_DEPTH-1:1][UNSENT_W-1:0] doorbell_pipe_run_bytes;
  logic    [         FLOWS-1:0]   doorbell_sched_pending;
  logic                           doorbell_regs_taken;
  logic                           doorbell_regs_drop;
  logic                           pipe_feedback_paths_valid;
  logic    [        FLOW_W-1:0]   pipe_feedback_paths_flow;
  logic    [       PATHS_W-1:0]   pipe_feedback_paths_value;
  logic                           pipe_feedback_clear_valid;
  logic    [        FLOW_W-1:0]   pipe_feedback_clear_flow;
  logic    [PATHS-1:0][     1:0]  feedback_pipe_kinds;
  logic                           feedback_regs_cnp;
  logic                           feedback_regs_loss;
  logic                           feedback_regs_timeout;
  logic                           feedback_regs_drop;
  logic                           tick_pipe_valid;
  logic    [        FLOW_W-1:0]   tick_pipe_flow;
  rotation_t                      tick_pipe_rotation;
  logic                           tick_lock_valid;
  logic    [        FLOW_W-1:0]   tick_lock_flow;
  logic                           sched_pipe_attempt_valid;
  logic                           pipe_sched_attempt_ready;
  logic    [        FLOW_W-1:0]   sched_pipe_attempt_flow;
  logic                           pipe_sched_update_valid;
  sched_update_t                  pipe_sched_update;
  logic                           pipe_sched_enable_valid;
  logic    [        FLOW_W-1:0]   pipe_sched_enable_flow;
  logic    [         FLOWS-1:0]   pipe_sched_active;
  logic                           regs_sched_disable_valid;
  logic    [        FLOW_W-1:0]   regs_sched_disable_flow;
  logic                           regs_pipe_access_valid;
  logic                           pipe_regs_access_ready;
  access_t                        regs_pipe_access;
  logic                           pipe_regs_response_valid;
  response_t                      pipe_regs_response;
  logic                           pipe_regs_tick_active;
  logic    [    DB_DROPS_W-1:0]   pipe_regs_overflow_drops;
  logic                           pipe_rate_valid;
  rate_in_t                       pipe_rate_entry;
  logic                           rate_pipe_valid;
  rate_out_t                      rate_pipe_result;
  logic                           rate_regs_cut;
  logic                           rate_regs_path_down;
  logic                           grant_pipe_credit;
  logic                           pipe_grant_reserve;
  logic                           pipe_grant_release;
  logic                           pipe_grant_valid;
  grant_t                         pipe_grant_entry;
  logic    [         FLOWS-1:0]   grant_sched_queued;
  logic                           grant_regs_taken;
  logic    [         MSS_W-1:0]   grant_regs_length;

  frb_cc_doorbell u_doorbell (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .db_tvalid             (db_tvalid),
      .db_tready             (db_tready),
      .db_tdata              (db_tdata),
      .sched_enabled         (sched_enabled),
      .doorbell_pipe_valid   (doorbell_pipe_valid),
      .pipe_doorbell_ready   (pipe_doorbell_ready),
      .doorbell_pipe_entry   (doorbell_pipe_entry),
      .doorbell_pipe_run_bytes(doorbell_pipe_run_bytes),
      .doorbell_sched_pending(doorbell_sched_pending),
      .doorbell_regs_taken   (doorbell_regs_taken),
      .doorbell_regs_drop    (doorbell_regs_drop)
  );

  frb_cc_feedback u_feedback (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fb_tvalid                (fb_tvalid),
      .fb_tready                (fb_tready),
      .fb_tdata                 (fb_tdata),
      .sched_enabled            (sched_enabled),
      .pipe_feedback_paths_valid(pipe_feedback_paths_valid),
      .pipe_feedback_paths_flow (pipe_feedback_paths_flow),
      .pipe_feedback_paths_value(pipe_feedback_paths_value),
      .pipe_feedback_clear_valid(pipe_feedback_clear_valid),
      .pipe_feedback_clear_flow (pipe_feedback_clear_flow),
      .tick_pipe_valid          (tick_pipe_valid),
      .tick_pipe_flow           (tick_pipe_flow),
      .feedback_pipe_kinds      (feedback_pipe_kinds),
      .feedback_regs_cnp        (feedback_regs_cnp),
      .feedback_regs_loss       (feedback_regs_loss),
      .feedback_regs_timeout    (feedback_regs_timeout),
      .feedback_regs_drop       (feedback_regs_drop)
  );

  frb_cc_tick u_tick (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_params       (regs_params),
      .tick_time         (tick_time),
      .tick_pipe_valid   (tick_pipe_valid),
      .tick_pipe_flow    (tick_pipe_flow),
      .tick_pipe_rotation(tick_pipe_rotation),
      .tick_lock_valid   (tick_lock_valid),
      .tick_lock_flow    (tick_lock_flow)
  );

  frb_cc_sched u_sched (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tick_time               (tick_time),
      .tick_lock_valid         (tick_lock_valid),
      .tick_lock_flow          (tick_lock_flow),
      .pipe_sched_update_valid (pipe_sched_update_valid),
      .pipe_sched_update       (pipe_sched_update),
      .pipe_sched_enable_valid (pipe_sched_enable_valid),
      .pipe_sched_enable_flow  (pipe_sched_enable_flow),
      .regs_sched_disable_valid(regs_sched_disable_valid),
      .regs_sched_disable_flow (regs_sched_disable_flow),
      .doorbell_sched_pending  (doorbell_sched_pending),
      .pipe_sched_active       (pipe_sched_active),
      .grant_sched_queued      (grant_sched_queued),
      .grant_pipe_credit       (grant_pipe_credit),
      .sched_pipe_attempt_valid(sched_pipe_attempt_valid),
      .pipe_sched_attempt_ready(pipe_sched_attempt_ready),
      .sched_pipe_attempt_flow (sched_pipe_attempt_flow),
      .sched_enabled           (sched_enabled),
      .sched_busy              (sched_busy)
  );

  frb_cc_pipe u_pipe (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_params              (regs_params),
      .tick_time                (tick_time),
      .tick_pipe_valid          (tick_pipe_valid),
      .tick_pipe_flow           (tick_pipe_flow),
      .tick_pipe_rotation       (tick_pipe_rotation),
      .feedback_pipe_kinds      (feedback_pipe_kinds),
      .tick_lock_valid          (tick_lock_valid),
      .tick_lock_flow           (tick_lock_flow),
      .regs_pipe_access_valid   (regs_pipe_access_valid),
      .pipe_regs_access_ready   (pipe_regs_access_ready),
      .regs_pipe_access         (regs_pipe_access),
      .pipe_regs_response_valid (pipe_regs_response_valid),
      .pipe_regs_response       (pipe_regs_response),
      .pipe_regs_tick_active    (pipe_regs_tick_active),
      .pipe_regs_overflow_drops (pipe_regs_overflow_drops),
      .doorbell_pipe_valid      (doorbell_pipe_valid),
      .pipe_doorbell_ready      (pipe_doorbell_ready),
      .doorbell_pipe_entry      (doorbell_pipe_entry),
      .doorbell_pipe_run_bytes  (doorbell_pipe_run_bytes),
      .doorbell_pending         (doorbell_sched_pending),
      .sched_pipe_attempt_valid (sched_pipe_attempt_valid),
      .pipe_sched_attempt_ready (pipe_sched_attempt_ready),
      .sched_pipe_attempt_flow  (sched_pipe_attempt_flow),
      .sched_enabled            (sched_enabled),
      .sched_busy               (sched_busy),
      .pipe_sched_update_valid  (pipe_sched_update_valid),
      .pipe_sched_update        (pipe_sched_update),
      .pipe_sched_enable_valid  (pipe_sched_enable_valid),
      .pipe_sched_enable_flow   (pipe_sched_enable_flow),
      .pipe_sched_active        (pipe_sched_active),
      .pipe_feedback_paths_valid(pipe_feedback_paths_valid),
      .pipe_feedback_paths_flow (pipe_feedback_paths_flow),
      .pipe_feedback_paths_value(pipe_feedback_paths_value),
      .pipe_feedback_clear_valid(pipe_feedback_clear_valid),
      .pipe_feedback_clear_flow (pipe_feedback_clear_flow),
      .pipe_rate_valid          (pipe_rate_valid),
      .pipe_rate_entry          (pipe_rate_entry),
      .rate_pipe_valid          (rate_pipe_valid),
      .rate_pipe_result         (rate_pipe_result),
      .grant_pipe_credit        (grant_pipe_credit),
      .pipe_grant_reserve       (pipe_grant_reserve),
      .pipe_grant_release       (pipe_grant_release),
      .pipe_grant_valid         (pipe_grant_valid),
      .pipe_grant_entry         (pipe_grant_entry)
  );

  frb_cc_rate u_rate (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_params        (regs_params),
      .pipe_rate_valid    (pipe_rate_valid),
      .pipe_rate_entry    (pipe_rate_entry),
      .rate_pipe_valid    (rate_pipe_valid),
      .rate_pipe_result   (rate_pipe_result),
      .rate_regs_cut      (rate_regs_cut),
      .rate_regs_path_down(rate_regs_path_down)
  );

  frb_cc_grant u_grant (
      .clk               (clk),
      .rst_n             (rst_n),
      .pipe_grant_reserve(pipe_grant_reserve),
      .pipe_grant_release(pipe_grant_release),
      .pipe_grant_valid  (pipe_grant_valid),
      .pipe_grant_entry  (pipe_grant_entry),
      .grant_pipe_credit (grant_pipe_credit),
      .gr_tvalid         (gr_tvalid),
      .gr_tready         (gr_tready),
      .gr_tdata          (gr_tdata),
      .grant_sched_queued(grant_sched_queued),
      .grant_regs_taken  (grant_regs_taken),
      .grant_regs_length (grant_regs_length)
  );

  frb_cc_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .regs_params             (regs_params),
      .tick_time               (tick_time),
      .sched_enabled           (sched_enabled),
      .regs_pipe_access_valid  (regs_pipe_access_valid),
      .pipe_regs_access_ready  (pipe_regs_access_ready),
      .regs_pipe_access        (regs_pipe_access),
      .pipe_regs_response_valid(pipe_regs_response_valid),
      .pipe_regs_response      (pipe_regs_response),
      .pipe_regs_tick_active   (pipe_regs_tick_active),
      .regs_sched_disable_valid(regs_sched_disable_valid),
      .regs_sched_disable_flow (regs_sched_disable_flow),
      .doorbell_regs_taken     (doorbell_regs_taken),
      .doorbell_regs_drop      (doorbell_regs_drop),
      .pipe_regs_overflow_drops(pipe_regs_overflow_drops),
      .feedback_regs_cnp       (feedback_regs_cnp),
      .feedback_regs_loss      (feedback_regs_loss),
      .feedback_regs_timeout   (feedback_regs_timeout),
      .feedback_regs_drop      (feedback_regs_drop),
      .rate_regs_cut           (rate_regs_cut),
      .rate_regs_path_down     (rate_regs_path_down),
      .grant_regs_taken        (grant_regs_taken),
      .grant_regs_length       (grant_regs_length)
  );

endmodule
