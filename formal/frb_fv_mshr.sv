// MSHR proof

module frb_fv_mshr
  import frb_pkg::*;
#(
    parameter int SETS = 4,
    // Line addresses take 2**FV_LA_W values; their upper bits are zero
    parameter int FV_LA_W = 3,
    // T0 to T2 hold at most this many replays
    parameter int PIPE_DEPTH = 3,
    // Zero proves one MSHR per line alone, by induction
    parameter bit CHECK_REPLAY = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     tp_mshr_t2_alloc_valid,
    input logic      [  MSHR_W-1:0] tp_mshr_t2_alloc_id,
    input logic      [ FV_LA_W-1:0] alloc_la_low,
    input logic      [   WAY_W-1:0] tp_mshr_t2_alloc_way,
    input logic                     tp_mshr_t2_park_valid,
    input logic      [  MSHR_W-1:0] tp_mshr_t2_park_id,
    input logic      [  POOL_W-1:0] tp_mshr_t2_park_idx,
    input logic                     tp_mshr_t2_retire_valid,
    input logic                     tp_mshr_t2_retire_stash,
    input logic                     pool_mshr_replay_ready,
    input logic                     da_mshr_victim_valid,
    input logic      [  MSHR_W-1:0] da_mshr_victim_id,
    input logic                     wbb_mshr_lookup_hit,
    input logic                     mif_mshr_ar_ready,
    input logic                     mif_mshr_r_valid,
    input fill_beat_t               mif_mshr_r
);

  localparam int PIPE_W = $clog2(PIPE_DEPTH + 1);
  localparam logic [2:0] ST_VICTIM = 3'd0;
  localparam logic [2:0] ST_SENT = 3'd3;
  localparam logic [2:0] ST_BEAT1 = 3'd4;
  localparam logic [2:0] ST_REPLAY = 3'd6;

  logic [     LA_W-1:0]            tp_mshr_t1_la;
  logic [     LA_W-1:0]            tp_mshr_t2_alloc_la;
  logic [   MSHR_W-1:0]            tp_mshr_t2_retire_id;
  logic [NUM_MSHRS-1:0]            mshr_tp_t1_line_match;
  logic [NUM_MSHRS-1:0]            mshr_tp_t1_set_match;
  logic [NUM_MSHRS-1:0]            mshr_tp_valid;
  logic [NUM_MSHRS-1:0][WAY_W-1:0] mshr_tp_way;
  logic [NUM_MSHRS-1:0]            mshr_tp_last;
  logic                            mshr_tp_free_valid;
  logic [   MSHR_W-1:0]            mshr_tp_free_id;
  logic [NUM_MSHRS-1:0]            mshr_tp_failed;
  logic                            mshr_pool_replay_valid;
  logic [   POOL_W-1:0]            mshr_pool_replay_idx;
  logic [   MSHR_W-1:0]            mshr_pool_replay_mshr;
  logic                            mshr_pool_replay_fill_err;
  logic                            mshr_pool_freed;
  logic [     LA_W-1:0]            mshr_wbb_lookup_la;
  logic                            mshr_mif_ar_valid;
  fill_req_t                       mshr_mif_ar;
  logic                            mshr_da_fill_valid;
  fill_wr_t                        mshr_da_fill;
  logic                            mshr_slc_evt_fill_err;

  // The T1 lookup is not checked here
  assign tp_mshr_t1_la       = '0;
  assign tp_mshr_t2_alloc_la = LA_W'(alloc_la_low);

  frb_mshr #(.SETS(SETS)) dut (.*);

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  // Parking order, kept by the reference shared with the bound checker
  logic                 replay_in_order;
  logic                 park_fresh;
  logic [NUM_MSHRS-1:0] has_op;
  logic [NUM_MSHRS-1:0] has_parked;
  logic [   PIPE_W-1:0] pipe_count;
  logic [   POOL_W-1:0] oldest_idx;

  frb_mshr_replay_ref #(
      .PIPE_DEPTH(PIPE_DEPTH)
  ) u_ref (
      .clk            (clk),
      .rst_n          (rst_n),
      .park_valid     (tp_mshr_t2_park_valid),
      .park_id        (tp_mshr_t2_park_id),
      .park_idx       (tp_mshr_t2_park_idx),
      .replay_valid   (mshr_pool_replay_valid),
      .replay_ready   (pool_mshr_replay_ready),
      .replay_idx     (mshr_pool_replay_idx),
      .replay_mshr    (mshr_pool_replay_mshr),
      .retire_valid   (tp_mshr_t2_retire_valid),
      .replay_in_order(replay_in_order),
      .park_fresh     (park_fresh),
      .has_op         (has_op),
      .has_parked     (has_parked),
      .pipe_count     (pipe_count),
      .oldest_mshr    (tp_mshr_t2_retire_id),
      .oldest_idx     (oldest_idx)
  );

  // Filled MSHRs with parked ops, and two valid MSHRs on one line
  logic [NUM_MSHRS-1:0] replay_owed;
  logic                 two_on_line;

  always_comb begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      replay_owed[m] = has_parked[m] && (dut.state_q[m] == ST_REPLAY);
    end
    two_on_line = 1'b0;
    for (int a = 0; a < NUM_MSHRS; a++) begin
      for (int b = a + 1; b < NUM_MSHRS; b++) begin
        if (mshr_tp_valid[a] && mshr_tp_valid[b] && (dut.entry_la[a] == dut.entry_la[b])) begin
          two_on_line = 1'b1;
        end
      end
    end
  end

  // An empty output register with a replay owed is loaded at the next edge
  logic owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
    end else begin
      owed_q <= !mshr_pool_replay_valid && (replay_owed != '0);
    end
  end

  // Allocation for a line that a valid MSHR holds
  logic alloc_line_held;

  always_comb begin
    alloc_line_held = 1'b0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (mshr_tp_valid[m] && (dut.entry_la[m] == tp_mshr_t2_alloc_la)) begin
        alloc_line_held = 1'b1;
      end
    end
  end

  // Environment
  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);
  // T2: an allocation takes a free MSHR for a line no MSHR holds, and parks its own op
  always_comb assume (!tp_mshr_t2_alloc_valid || !mshr_tp_valid[tp_mshr_t2_alloc_id]);
  always_comb assume (!tp_mshr_t2_alloc_valid || !alloc_line_held);
  always_comb assume (!tp_mshr_t2_alloc_valid ||
      (tp_mshr_t2_park_valid && (tp_mshr_t2_park_id == tp_mshr_t2_alloc_id)));
  // T2: a merge parks on a live MSHR; a replay retires and never parks
  always_comb assume (!tp_mshr_t2_park_valid || tp_mshr_t2_alloc_valid ||
      mshr_tp_valid[tp_mshr_t2_park_id]);
  always_comb assume (!(tp_mshr_t2_park_valid && tp_mshr_t2_retire_valid));
  // T2: an op holds its pool entry, so a parked entry is neither parked nor replaying
  always_comb assume (!tp_mshr_t2_park_valid || park_fresh);
  // Replays pass T0 to T2 in order, at most three at once, and retire at T2
  always_comb assume (!tp_mshr_t2_retire_valid || (pipe_count != '0));
  always_comb assume (!pool_mshr_replay_ready || (pipe_count < PIPE_W'(PIPE_DEPTH)) ||
      tp_mshr_t2_retire_valid);
  // Data stage and memory answer only an MSHR that waits for them
  always_comb assume (!da_mshr_victim_valid || (mshr_tp_valid[da_mshr_victim_id] &&
      (dut.state_q[da_mshr_victim_id] == ST_VICTIM)));
  always_comb assume (!mif_mshr_r_valid || (mshr_tp_valid[mif_mshr_r.id] &&
      (dut.state_q[mif_mshr_r.id] == (mif_mshr_r.last ? ST_BEAT1 : ST_SENT))));

  // One MSHR per line
  always_comb if (rst_n) assert (!two_on_line);

  if (CHECK_REPLAY) begin : g_replay
    // Parked ops replay once each, in parking order: a replay offered by MSHR m
    // is the op parked on m next after the last one taken
    always_comb if (rst_n) assert (!mshr_pool_replay_valid || replay_in_order);
    // No replay lost: an MSHR is valid exactly while it has an op parked or replaying
    always_comb if (rst_n) assert (mshr_tp_valid == has_op);
    // A filled MSHR with parked ops loads a replay at the next edge
    always_comb if (rst_n) assert (!owed_q || mshr_pool_replay_valid);
  end

endmodule
