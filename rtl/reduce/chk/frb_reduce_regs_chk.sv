// Reduction register checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_reduce_regs_chk
  import frb_reduce_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   apb_psel,
    input logic                                   apb_penable,
    input logic                                   apb_pwrite,
    input logic       [     31:0]                 apb_prdata,
    input logic                                   apb_pready,
    input logic                                   apb_pslverr,
    input logic                                   irq,
    input job_cfg_t                               regs_job_cfg          [JOBS],
    input logic       [ JOBS-1:0]                 regs_job_enabled,
    input logic                                   regs_slots_clear_valid,
    input logic                                   regs_slots_clear_ready,
    input clear_req_t                             regs_slots_clear,
    input job_event_t                             slots_regs_clear_done,
    input logic                                   write,
    input logic                                   held_refused,
    input logic                                   setup,
    input logic                                   write_ok,
    input logic                                   refused,
    input logic       [JOB_W-1:0]                 decode_index,
    input logic                                   ctrl_access,
    input logic                                   new_enable,
    input logic                                   new_clear,
    input logic       [ JOBS-1:0]                 enable_q,
    input logic       [ JOBS-1:0]                 clean_q,
    input logic       [ JOBS-1:0]                 clearing_q,
    input logic       [ JOBS-1:0]                 clear_pending_q,
    input logic       [ JOBS-1:0]                 busy,
    input logic       [ JOBS-1:0]                 active,
    input logic       [ JOBS-1:0][      JOBS-1:0] overlap,
    input logic       [ JOBS-1:0][INFLIGHT_W-1:0] inflight_q,
    input logic       [ JOBS-1:0]                 inflight_take,
    input logic       [ JOBS-1:0][           1:0] inflight_leave,
    input logic       [IRQ_W-1:0]                 irq_status_q,
    input logic       [IRQ_W-1:0]                 irq_enable_q
);

  localparam logic [INFLIGHT_W-1:0] INFLIGHT_MAX = '1;

  logic ctrl_write;
  logic clear_taken;
  logic walk_running;
  logic self_refuses;
  logic [JOBS-1:0] other_busy;
  job_cfg_t [JOBS-1:0] cfg_packed;

  // Covers look at the setup phase, where the write is checked
  assign ctrl_write   = setup && apb_pwrite && ctrl_access;
  assign clear_taken  = ctrl_write && !refused && !new_enable && new_clear;
  assign walk_running = |(clearing_q & ~clear_pending_q);

  // The job's own state does not refuse the write, so only the overlap check can
  always_comb begin
    case ({
      new_enable, new_clear
    })
      2'b10:
      self_refuses = enable_q[decode_index] || !clean_q[decode_index] || clearing_q[decode_index];
      2'b01: self_refuses = active[decode_index];
      default: self_refuses = 1'b1;
    endcase
  end

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      cfg_packed[j] = regs_job_cfg[j];
    end
  end

  always_comb begin
    other_busy = busy;
    other_busy[decode_index] = 1'b0;
  end

  // APB completer
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !apb_pready);

  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !irq);

  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && $past(
      rst_n
  ) |-> apb_pready);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable);

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_pslverr && !apb_pwrite |-> apb_prdata == '0);

  a_refused_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) write && held_refused |=> $stable(
      regs_job_enabled
  ) && $stable(
      irq_enable_q
  ) && ((clearing_q & ~$past(
      clearing_q
  )) == '0) && ((clear_pending_q & ~$past(
      clear_pending_q
  )) == '0));

  a_error_when_refused :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> (apb_pslverr == !write_ok));

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q));

  // In-flight counts
  for (genvar j = 0; j < JOBS; j++) begin : g_job
    a_inflight_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (INFLIGHT_W + 1)'(inflight_q[j]) + (INFLIGHT_W + 1)'(inflight_take[j]) >=
        (INFLIGHT_W + 1)'(inflight_leave[j]));

    a_inflight_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      !((inflight_q[j] == INFLIGHT_MAX) && inflight_take[j] && (inflight_leave[j] == '0)));

    a_refused_keeps_cfg :
    assert property (@(posedge clk) disable iff (!rst_n) write && held_refused |=> $stable(
        cfg_packed[j]
    ));

    a_cfg_held_while_active :
    assert property (@(posedge clk) disable iff (!rst_n) active[j] |=> $stable(cfg_packed[j]));

    a_enable_only_when_clean :
    assert property (@(posedge clk) disable iff (!rst_n) !enable_q[j] ##1 enable_q[j] |-> $past(
        clean_q[j] && !clearing_q[j]
    ));

    a_clearing_disabled :
    assert property (@(posedge clk) disable iff (!rst_n) clearing_q[j] |-> !enable_q[j]);

    // Overlapping jobs never hold packets or walks at the same time
    for (genvar k = j + 1; k < JOBS; k++) begin : g_other
      a_overlap_exclusive :
      assert property (@(posedge clk) disable iff (!rst_n)
        overlap[j][k] |-> !(active[j] && active[k]));
    end
  end

  // Walks
  a_walk_for_clearing :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_slots_clear_valid |-> clearing_q[regs_slots_clear.job] &&
      clear_pending_q[regs_slots_clear.job] &&
      (regs_slots_clear.base == regs_job_cfg[regs_slots_clear.job].base) &&
      (regs_slots_clear.count == regs_job_cfg[regs_slots_clear.job].count));

  a_walk_lowest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_slots_clear_valid |->
      (clear_pending_q & ((JOBS'(1) << regs_slots_clear.job) - 1'b1)) == '0);

  a_clear_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_slots_clear_valid && !regs_slots_clear_ready |=>
      regs_slots_clear_valid && (regs_slots_clear.job <= $past(
      regs_slots_clear.job
  )));

  a_done_for_running_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    slots_regs_clear_done.valid |-> clearing_q[slots_regs_clear_done.job] &&
      !clear_pending_q[slots_regs_clear_done.job]);

  a_one_walk_running :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(clearing_q & ~clear_pending_q));

  // Cover points
  c_pause_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
    ctrl_write && !refused && !new_enable && !new_clear && enable_q[decode_index] &&
      busy[decode_index]);

  c_clear_refused_busy_overlap :
  cover property (@(posedge clk) disable iff (!rst_n)
    ctrl_write && refused && !self_refuses && ((overlap[decode_index] & active) != '0) &&
      ((overlap[decode_index] & (enable_q | clearing_q)) == '0));

  c_clear_beside_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
    clear_taken && ((other_busy & ~overlap[decode_index]) != '0));

  c_walks_queued :
  cover property (@(posedge clk) disable iff (!rst_n) clear_taken && walk_running);

endmodule

bind frb_reduce_regs frb_reduce_regs_chk u_frb_reduce_regs_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .apb_psel              (apb_psel),
    .apb_penable           (apb_penable),
    .apb_pwrite            (apb_pwrite),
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
    .write                 (write),
    .held_refused          (held_q.refused),
    .setup                 (setup),
    .write_ok              (write_ok),
    .refused               (refused),
    .decode_index          (decode.index),
    .ctrl_access           (decode.sel == SEL_JOB_CTRL),
    .new_enable            (new_enable),
    .new_clear             (new_clear),
    .enable_q              (enable_q),
    .clean_q               (clean_q),
    .clearing_q            (clearing_q),
    .clear_pending_q       (clear_pending_q),
    .busy                  (busy),
    .active                (active),
    .overlap               (overlap),
    .inflight_q            (inflight_q),
    .inflight_take         (inflight_take),
    .inflight_leave        (inflight_leave),
    .irq_status_q          (irq_status_q),
    .irq_enable_q          (irq_enable_q)
);
