// Op pool issue wait proof

module frb_fv_op_pool_wait
  import frb_pkg::*;
#(
    localparam int WAIT_W = $clog2(NUM_SRC + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic      [NUM_SRC-1:0] xbar_slc_req_valid,
    input req_flit_t [NUM_SRC-1:0] xbar_slc_req_flit,
    input logic      [NUM_SRC-1:0] xbar_slc_req_hint,
    input logic                    top_slc_issue_en,
    input logic                    tp_pool_t0_ready,
    input logic                    tp_pool_t2_valid,
    input logic      [ POOL_W-1:0] tp_pool_t2_idx,
    input src_e                    tp_pool_t2_src,
    input logic                    tp_pool_t2_replay,
    input logic                    tp_pool_t2_cancel,
    input logic                    tp_pool_t2_wait_wbb,
    input logic                    mshr_pool_freed,
    input logic                    wbb_tp_freed,
    input logic                    mshr_pool_replay_valid,
    input logic      [ POOL_W-1:0] mshr_pool_replay_idx,
    input logic      [ MSHR_W-1:0] mshr_pool_replay_mshr,
    input logic                    mshr_pool_replay_fill_err,
    input logic                    da_pool_wd_rd_en,
    input logic      [ POOL_W-1:0] da_pool_wd_rd_idx,
    input logic                    da_pool_done_valid,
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
  logic                   pool_mshr_replay_ready;
  logic [     LINE_W-1:0] pool_da_wd_data;
  logic [LINE_STRB_W-1:0] pool_da_wd_strb;

  frb_op_pool dut (.*);

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  // The sources' ready terms are cut free in the script, so any list
  // behaviour is covered; a source waits while its term is set
  logic [NUM_SRC-1:0]             waiting;
  logic [NUM_SRC-1:0][WAIT_W-1:0] passed_by;

  assign waiting = top_slc_issue_en ? dut.src_ready : '0;

  frb_op_pool_wait_ref u_wait_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .waiting    (waiting),
      .src_issue  (dut.src_issue),
      .maint_force(dut.maint_force),
      .cancel     (dut.t2_cancel),
      .passed_by  (passed_by)
  );

  // Sources the arbiter may grant ahead of each waiting one
  logic [NUM_SRC-1:0]             issue_mask;
  logic [NUM_SRC-1:0][WAIT_W-1:0] ahead;
  logic                           mask_ok;
  logic                           wait_in_bound;
  logic                           wait_with_ahead;

  assign issue_mask = dut.u_issue_arb.mask_q;

  always_comb begin
    mask_ok         = ((issue_mask & ~(issue_mask >> 1)) & ~(NUM_SRC'(1) << (NUM_SRC - 1))) == '0;
    wait_in_bound   = 1'b1;
    wait_with_ahead = 1'b1;
    for (int s = 0; s < NUM_SRC; s++) begin
      ahead[s] = '0;
      for (int o = 0; o < NUM_SRC; o++) begin
        if (issue_mask[s] ? (issue_mask[o] && (o < s)) : (issue_mask[o] || (o < s))) begin
          ahead[s] = ahead[s] + 1'b1;
        end
      end
      if (waiting[s] && (passed_by[s] > WAIT_W'(NUM_SRC - 1))) begin
        wait_in_bound = 1'b0;
      end
      if (waiting[s] && (((WAIT_W + 1)'(passed_by[s]) + (WAIT_W + 1)'(ahead[s])) >
                         (WAIT_W + 1)'(NUM_SRC - 1))) begin
        wait_with_ahead = 1'b0;
      end
    end
  end

  // Environment
  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);

  // Wait bound: a source with an op to issue, not blocked, is passed by at most
  // four round-robin grants to other sources (NUM_SRC - 1)
  always_comb if (rst_n) assert (wait_in_bound);

  // Invariants of the arbiter: its mask holds the sources above the last grant
  always_comb if (rst_n) assert (mask_ok);
  always_comb if (rst_n) assert (wait_with_ahead);

endmodule
