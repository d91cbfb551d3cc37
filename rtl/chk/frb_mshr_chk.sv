// MSHR checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_mshr_chk
  import frb_pkg::*;
#(
    localparam int COUNT_W = POOL_W + 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic      [NUM_MSHRS-1:0]              valid_q,
    input logic      [NUM_MSHRS-1:0][        2:0] state_q,
    input logic      [NUM_MSHRS-1:0][COUNT_W-1:0] count_q,
    input logic      [NUM_MSHRS-1:0][COUNT_W-1:0] unsent_q,
    input logic      [NUM_MSHRS-1:0][   LA_W-1:0] entry_la,
    input logic                                   tp_mshr_t2_alloc_valid,
    input logic      [   MSHR_W-1:0]              tp_mshr_t2_alloc_id,
    input logic      [     LA_W-1:0]              tp_mshr_t2_alloc_la,
    input logic                                   tp_mshr_t2_park_valid,
    input logic      [   MSHR_W-1:0]              tp_mshr_t2_park_id,
    input logic      [   POOL_W-1:0]              tp_mshr_t2_park_idx,
    input logic                                   tp_mshr_t2_retire_valid,
    input logic      [   MSHR_W-1:0]              tp_mshr_t2_retire_id,
    input logic                                   mshr_pool_replay_valid,
    input logic                                   pool_mshr_replay_ready,
    input logic      [   POOL_W-1:0]              mshr_pool_replay_idx,
    input logic      [   MSHR_W-1:0]              mshr_pool_replay_mshr,
    input logic                                   mshr_pool_replay_fill_err,
    input logic                                   da_mshr_victim_valid,
    input logic      [   MSHR_W-1:0]              da_mshr_victim_id,
    input logic                                   mshr_mif_ar_valid,
    input logic                                   mif_mshr_ar_ready,
    input fill_req_t                              mshr_mif_ar,
    input logic                                   wbb_mshr_lookup_hit,
    input logic                                   mif_mshr_r_valid,
    input logic      [   MSHR_W-1:0]              mif_mshr_r_id,
    input logic                                   mif_mshr_r_last
);

  // Entry states, as encoded in the MSHR
  localparam logic [2:0] ST_VICTIM = 3'd0;
  localparam logic [2:0] ST_SENT = 3'd3;
  localparam logic [2:0] ST_BEAT1 = 3'd4;
  localparam logic [2:0] ST_REPLAY = 3'd6;

  logic [NUM_MSHRS-1:0][COUNT_W-1:0] shadow_q;
  logic                              same_line;
  logic                              count_mismatch;

  // Count parks and retires per entry on their own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else begin
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (tp_mshr_t2_park_valid && (tp_mshr_t2_park_id == MSHR_W'(m))) begin
          shadow_q[m] <= shadow_q[m] + 1'b1;
        end else if (tp_mshr_t2_retire_valid && (tp_mshr_t2_retire_id == MSHR_W'(m))) begin
          shadow_q[m] <= shadow_q[m] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    same_line      = 1'b0;
    count_mismatch = 1'b0;
    for (int a = 0; a < NUM_MSHRS; a++) begin
      for (int b = a + 1; b < NUM_MSHRS; b++) begin
        if (valid_q[a] && valid_q[b] && (entry_la[a] == entry_la[b])) begin
          same_line = 1'b1;
        end
      end
      if ((shadow_q[a] != count_q[a]) || (unsent_q[a] > count_q[a]) ||
          (valid_q[a] != (count_q[a] != '0))) begin
        count_mismatch = 1'b1;
      end
    end
  end

  a_no_two_mshrs_one_line :
  assert property (@(posedge clk) disable iff (!rst_n) !same_line)
  else $error("two MSHRs hold one line");

  a_parked_count :
  assert property (@(posedge clk) disable iff (!rst_n) !count_mismatch)
  else $error("parked op count lost or duplicated");

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    tp_mshr_t2_alloc_valid |-> !valid_q[tp_mshr_t2_alloc_id])
  else $error("allocation of a busy MSHR");

  a_alloc_parks_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    tp_mshr_t2_alloc_valid |-> (tp_mshr_t2_park_valid && (tp_mshr_t2_park_id == tp_mshr_t2_alloc_id)))
  else $error("allocation without its own op parked");

  a_victim_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    da_mshr_victim_valid |-> (valid_q[da_mshr_victim_id] && (state_q[da_mshr_victim_id] == ST_VICTIM)))
  else $error("victim done for an MSHR that does not expect it");

  // A beat driven while reset is asserted was seen to slip past disable iff in one simulator
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mif_mshr_r_valid && rst_n) |-> (valid_q[mif_mshr_r_id] &&
                          (state_q[mif_mshr_r_id] == (mif_mshr_r_last ? ST_BEAT1 : ST_SENT))))
  else $error("fill beat for an MSHR that does not expect it");

  a_replay_from_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
    mshr_pool_replay_valid |-> (valid_q[mshr_pool_replay_mshr] &&
                                (state_q[mshr_pool_replay_mshr] == ST_REPLAY)))
  else $error("replay from an MSHR that is not filled");

  a_read_not_behind_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_mif_ar_valid |-> !wbb_mshr_lookup_hit)
  else $error("fill read sent while a write-back entry holds the line");

  a_replay_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mshr_pool_replay_valid && !pool_mshr_replay_ready) |=>
      (mshr_pool_replay_valid && $stable(
      mshr_pool_replay_idx
  ) && $stable(
      mshr_pool_replay_mshr
  ) && $stable(
      mshr_pool_replay_fill_err
  )))
  else $error("replay changed before it was taken");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mshr_mif_ar_valid && !mif_mshr_ar_ready) |=> (mshr_mif_ar_valid && $stable(
      mshr_mif_ar
  )))
  else $error("fill read changed before it was taken");

  // Parking order and replays, also proved by the mshr proof
  localparam int PIPE_DEPTH = 3;
  localparam int PIPE_W = $clog2(PIPE_DEPTH + 1);

  logic                 replay_in_order;
  logic                 park_fresh;
  logic [NUM_MSHRS-1:0] has_op;
  logic [NUM_MSHRS-1:0] has_parked;
  logic [   PIPE_W-1:0] pipe_count;
  logic [   MSHR_W-1:0] oldest_mshr;
  logic [   POOL_W-1:0] oldest_idx;
  logic [NUM_MSHRS-1:0] replay_owed;
  logic                 alloc_line_held;

  frb_mshr_replay_ref #(
      .PIPE_DEPTH(PIPE_DEPTH)
  ) u_replay_ref (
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
      .oldest_mshr    (oldest_mshr),
      .oldest_idx     (oldest_idx)
  );

  always_comb begin
    alloc_line_held = 1'b0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      replay_owed[m] = has_parked[m] && (state_q[m] == ST_REPLAY);
      if (valid_q[m] && (entry_la[m] == tp_mshr_t2_alloc_la)) begin
        alloc_line_held = 1'b1;
      end
    end
  end

  a_replay_in_parking_order :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_pool_replay_valid |-> replay_in_order)
  else $error("replay out of parking order, repeated or not parked on its MSHR");

  a_valid_while_ops_owed :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q == has_op)
  else $error("MSHR valid without ops, or freed with ops parked or replaying");

  a_owed_replay_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!mshr_pool_replay_valid && (replay_owed != '0)) |=> mshr_pool_replay_valid)
  else $error("filled MSHR with parked ops offers no replay");

  // The tag pipeline's side of the rules the proof assumes
  a_alloc_line_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) tp_mshr_t2_alloc_valid |-> !alloc_line_held)
  else $error("allocation for a line another MSHR holds");

  a_park_entry_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) tp_mshr_t2_park_valid |-> park_fresh)
  else $error("park of a pool entry already parked or replaying");

  a_park_not_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(tp_mshr_t2_park_valid && tp_mshr_t2_retire_valid))
  else $error("park and replay retire in one cycle");

  a_retire_oldest_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
    tp_mshr_t2_retire_valid |-> ((pipe_count != '0) && (tp_mshr_t2_retire_id == oldest_mshr) &&
                                 (tp_mshr_t2_park_idx == oldest_idx)))
  else $error("replay retire out of order or without a replay in flight");

  a_replays_in_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mshr_pool_replay_valid && pool_mshr_replay_ready) |->
      ((pipe_count < PIPE_W'(PIPE_DEPTH)) || tp_mshr_t2_retire_valid))
  else $error("more than three replays between T0 and T2");

endmodule

bind frb_mshr frb_mshr_chk u_frb_mshr_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .valid_q                  (valid_q),
    .state_q                  (state_q),
    .count_q                  (count_q),
    .unsent_q                 (unsent_q),
    .entry_la                 (entry_la),
    .tp_mshr_t2_alloc_valid   (tp_mshr_t2_alloc_valid),
    .tp_mshr_t2_alloc_id      (tp_mshr_t2_alloc_id),
    .tp_mshr_t2_alloc_la      (tp_mshr_t2_alloc_la),
    .tp_mshr_t2_park_valid    (tp_mshr_t2_park_valid),
    .tp_mshr_t2_park_id       (tp_mshr_t2_park_id),
    .tp_mshr_t2_park_idx      (tp_mshr_t2_park_idx),
    .tp_mshr_t2_retire_valid  (tp_mshr_t2_retire_valid),
    .tp_mshr_t2_retire_id     (tp_mshr_t2_retire_id),
    .mshr_pool_replay_valid   (mshr_pool_replay_valid),
    .pool_mshr_replay_ready   (pool_mshr_replay_ready),
    .mshr_pool_replay_idx     (mshr_pool_replay_idx),
    .mshr_pool_replay_mshr    (mshr_pool_replay_mshr),
    .mshr_pool_replay_fill_err(mshr_pool_replay_fill_err),
    .da_mshr_victim_valid     (da_mshr_victim_valid),
    .da_mshr_victim_id        (da_mshr_victim_id),
    .mshr_mif_ar_valid        (mshr_mif_ar_valid),
    .mif_mshr_ar_ready        (mif_mshr_ar_ready),
    .mshr_mif_ar              (mshr_mif_ar),
    .wbb_mshr_lookup_hit      (wbb_mshr_lookup_hit),
    .mif_mshr_r_valid         (mif_mshr_r_valid),
    .mif_mshr_r_id            (mif_mshr_r.id),
    .mif_mshr_r_last          (mif_mshr_r.last)
);
