// Op pool proof

module frb_fv_op_pool
  import frb_pkg::*;
#(
    localparam int COUNT_W = $clog2(POOL_SIZE + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic      [NUM_SRC-1:0] xbar_slc_req_valid,
    input req_flit_t [NUM_SRC-1:0] xbar_slc_req_flit,
    input logic      [NUM_SRC-1:0] xbar_slc_req_hint,
    input logic                   top_slc_issue_en,
    input logic                   tp_pool_t0_ready,
    input logic                   stall,
    input logic                   t2_cancel_pick,
    input logic                   t2_park_pick,
    input logic                   tp_pool_t2_wait_wbb,
    input logic                   mshr_pool_freed,
    input logic                   wbb_tp_freed,
    input logic                   mshr_pool_replay_valid,
    input logic      [ POOL_W-1:0] mshr_pool_replay_idx,
    input logic      [ MSHR_W-1:0] mshr_pool_replay_mshr,
    input logic                   mshr_pool_replay_fill_err,
    input logic                   da_pool_wd_rd_en,
    input logic      [ POOL_W-1:0] da_pool_wd_rd_idx,
    input logic                   da_pool_done_valid,
    input logic      [ POOL_W-1:0] da_pool_done_idx
);

  logic [    NUM_SRC-1:0] slc_xbar_req_ready;
  logic                   pool_tp_t0_valid;
  logic [     POOL_W-1:0] pool_tp_t0_idx;
  src_e                   pool_tp_t0_src;
  op_hdr_t                pool_tp_t0_hdr;
  logic                   pool_tp_t0_replay;
  logic [     MSHR_W-1:0] pool_tp_t0_mshr;
  logic                   pool_tp_t0_fill_err;
  logic                   tp_pool_t2_valid;
  logic [     POOL_W-1:0] tp_pool_t2_idx;
  src_e                   tp_pool_t2_src;
  logic                   tp_pool_t2_replay;
  logic                   tp_pool_t2_cancel;
  logic                   pool_mshr_replay_ready;
  logic [     LINE_W-1:0] pool_da_wd_data;
  logic [LINE_STRB_W-1:0] pool_da_wd_strb;

  frb_op_pool dut (.*);

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  // Ops kept in order, by the reference shared with the bound checker
  logic                                 pool_ok;
  logic                                 env_ok;
  logic [POOL_SIZE-1:0]                 ref_busy;
  logic [  NUM_SRC-1:0][   COUNT_W-1:0] ref_queued;
  logic [  NUM_SRC-1:0][   COUNT_W-1:0] ref_unissued;
  logic [  NUM_SRC-1:0]                 ref_blocked;
  logic [  NUM_SRC-1:0]                 ref_waiting;
  logic [  NUM_SRC-1:0]                 req_take;
  logic [  NUM_SRC-1:0]                 req_last;
  logic                                 replay_take;

  assign req_take    = xbar_slc_req_valid & slc_xbar_req_ready;
  assign replay_take = mshr_pool_replay_valid && pool_mshr_replay_ready;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      req_last[s] = xbar_slc_req_flit[s].last;
    end
  end

  frb_op_pool_ref u_ref (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_take        (req_take),
      .req_last        (req_last),
      .alloc_idx       (dut.free_idx),
      .top_slc_issue_en(top_slc_issue_en),
      .src_issue       (dut.src_issue),
      .load_idx        (dut.load_idx),
      .replay_take     (replay_take),
      .replay_idx      (mshr_pool_replay_idx),
      .t2_valid        (tp_pool_t2_valid),
      .t2_idx          (tp_pool_t2_idx),
      .t2_src          (tp_pool_t2_src),
      .t2_replay       (tp_pool_t2_replay),
      .t2_cancel       (tp_pool_t2_cancel),
      .t2_wait_wbb     (tp_pool_t2_wait_wbb),
      .mshr_freed      (mshr_pool_freed),
      .wbb_freed       (wbb_tp_freed),
      .done_valid      (da_pool_done_valid),
      .done_idx        (da_pool_done_idx),
      .pool_ok         (pool_ok),
      .env_ok          (env_ok),
      .busy            (ref_busy),
      .queued_count    (ref_queued),
      .unissued_count  (ref_unissued),
      .blocked         (ref_blocked),
      .waiting         (ref_waiting)
  );

  // Tag pipeline T1 and T2; T2 cancels kill the younger ops of the source in T0 and T1
  logic              t1_valid_q;
  logic [POOL_W-1:0] t1_idx_q;
  src_e              t1_src_q;
  logic              t1_replay_q;
  logic              t2_valid_q;
  logic [POOL_W-1:0] t2_idx_q;
  src_e              t2_src_q;
  logic              t2_replay_q;
  logic              t2_fire;
  logic              t2_cancel_now;
  logic              t0_take;
  logic              t0_kill;
  logic              t1_kill;
  src_e              t0_src;

  assign t0_src            = u_ref.src_q[pool_tp_t0_idx];
  assign t2_fire           = t2_valid_q && !stall;
  assign t2_cancel_now     = t2_fire && !t2_replay_q && t2_cancel_pick;
  assign t0_take           = pool_tp_t0_valid && tp_pool_t0_ready;
  assign t0_kill           = t2_cancel_now && !pool_tp_t0_replay && (t0_src == t2_src_q);
  assign t1_kill           = t2_cancel_now && !t1_replay_q && (t1_src_q == t2_src_q);
  assign tp_pool_t2_valid  = t2_fire;
  assign tp_pool_t2_idx    = t2_idx_q;
  assign tp_pool_t2_src    = t2_src_q;
  assign tp_pool_t2_replay = t2_replay_q;
  assign tp_pool_t2_cancel = !t2_replay_q && t2_cancel_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
    end else if (!stall) begin
      t1_valid_q <= t0_take && !t0_kill;
      t2_valid_q <= t1_valid_q && !t1_kill;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      t1_idx_q    <= pool_tp_t0_idx;
      t1_src_q    <= t0_src;
      t1_replay_q <= pool_tp_t0_replay;
      t2_idx_q    <= t1_idx_q;
      t2_src_q    <= t1_src_q;
      t2_replay_q <= t1_replay_q;
    end
  end

  // Ops past T2: parked on an MSHR, or in the data stage
  logic [POOL_SIZE-1:0] parked_q;
  logic [POOL_SIZE-1:0] in_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_q  <= '0;
      in_data_q <= '0;
    end else begin
      for (int i = 0; i < POOL_SIZE; i++) begin
        if (replay_take && (mshr_pool_replay_idx == POOL_W'(i))) begin
          parked_q[i] <= 1'b0;
        end
        if (da_pool_done_valid && (da_pool_done_idx == POOL_W'(i))) begin
          in_data_q[i] <= 1'b0;
        end
        if (t2_fire && !tp_pool_t2_cancel && (t2_idx_q == POOL_W'(i))) begin
          if (!t2_replay_q && t2_park_pick) begin
            parked_q[i] <= 1'b1;
          end else begin
            in_data_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // Last cycle's replay offer and issue enable
  logic              replay_wait_q;
  logic [POOL_W-1:0] replay_idx_q;
  logic              issue_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_wait_q <= 1'b0;
      issue_en_q    <= 1'b0;
    end else begin
      replay_wait_q <= mshr_pool_replay_valid && !pool_mshr_replay_ready;
      issue_en_q    <= top_slc_issue_en;
    end
  end

  always_ff @(posedge clk) begin
    replay_idx_q <= mshr_pool_replay_idx;
  end

  // Environment
  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);
  // The reset walk ends once
  always_comb assume (!issue_en_q || top_slc_issue_en);
  // The second flit of a WRITE or STASH is its last
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      assume (!(xbar_slc_req_valid[s] && u_ref.open_q[s]) || xbar_slc_req_flit[s].last);
    end
  end
  // T0 is not taken while the pipeline holds
  always_comb assume (!stall || !tp_pool_t0_ready);
  // The MSHRs replay only a parked op and hold the offer until it is taken
  always_comb assume (!mshr_pool_replay_valid ||
      ((mshr_pool_replay_idx < POOL_W'(POOL_SIZE)) && parked_q[mshr_pool_replay_idx]));
  always_comb assume (!replay_wait_q ||
      (mshr_pool_replay_valid && (mshr_pool_replay_idx == replay_idx_q)));
  // The data stage releases only an op it was given
  always_comb assume (!da_pool_done_valid ||
      ((da_pool_done_idx < POOL_W'(POOL_SIZE)) && in_data_q[da_pool_done_idx]));

  // Ops are kept in order, and the pool's records agree with the ops held
  logic counts_match;

  always_comb begin
    counts_match = 1'b1;
    for (int s = 0; s < NUM_SRC; s++) begin
      if ((dut.count_q[s] != ref_queued[s]) || (dut.unissued_q[s] != ref_unissued[s]) ||
          (dut.blocked_q[s] != ref_blocked[s])) begin
        counts_match = 1'b0;
      end
    end
  end

  always_comb if (rst_n) assert (pool_ok);
  always_comb if (rst_n) assert (dut.busy_q == ref_busy);
  always_comb if (rst_n) assert (counts_match);

endmodule
