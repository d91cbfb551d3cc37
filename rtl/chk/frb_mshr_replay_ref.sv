// MSHR parking-order reference

module frb_mshr_replay_ref
  import frb_pkg::*;
#(
    // Replays between the pool's T0 register and T2
    parameter int PIPE_DEPTH = 3,
    localparam int SEQ_W = POOL_W + 1,
    localparam int PIPE_W = $clog2(PIPE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Parks at T2, replays taken by the pool and their retires at T2
    input logic              park_valid,
    input logic [MSHR_W-1:0] park_id,
    input logic [POOL_W-1:0] park_idx,
    input logic              replay_valid,
    input logic              replay_ready,
    input logic [POOL_W-1:0] replay_idx,
    input logic [MSHR_W-1:0] replay_mshr,
    input logic              retire_valid,

    output logic                 replay_in_order,
    output logic                 park_fresh,
    output logic [NUM_MSHRS-1:0] has_op,
    output logic [NUM_MSHRS-1:0] has_parked,
    output logic [   PIPE_W-1:0] pipe_count,
    output logic [   MSHR_W-1:0] oldest_mshr,
    output logic [   POOL_W-1:0] oldest_idx
);

  logic replay_take;

  assign replay_take = replay_valid && replay_ready;

  // Parked ops not yet taken, the MSHR of each and its place in that MSHR's order
  logic [POOL_SIZE-1:0]              held_q;
  logic [POOL_SIZE-1:0][ MSHR_W-1:0] owner_q;
  logic [POOL_SIZE-1:0][  SEQ_W-1:0] seq_q;
  logic [NUM_MSHRS-1:0][  SEQ_W-1:0] park_n_q;
  logic [NUM_MSHRS-1:0][  SEQ_W-1:0] take_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= '0;
      park_n_q <= '0;
      take_n_q <= '0;
    end else begin
      for (int i = 0; i < POOL_SIZE; i++) begin
        if (replay_take && (replay_idx == POOL_W'(i))) begin
          held_q[i] <= 1'b0;
        end
        if (park_valid && (park_idx == POOL_W'(i))) begin
          held_q[i] <= 1'b1;
        end
      end
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (park_valid && (park_id == MSHR_W'(m))) begin
          park_n_q[m] <= park_n_q[m] + 1'b1;
        end
        if (replay_take && (replay_mshr == MSHR_W'(m))) begin
          take_n_q[m] <= take_n_q[m] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (park_valid && (park_idx == POOL_W'(i))) begin
        owner_q[i] <= park_id;
        seq_q[i]   <= park_n_q[park_id];
      end
    end
  end

  // Replays in T0 to T2, oldest first
  logic [PIPE_DEPTH-1:0][MSHR_W-1:0] pipe_mshr_q;
  logic [PIPE_DEPTH-1:0][POOL_W-1:0] pipe_idx_q;
  logic [    PIPE_W-1:0]             pipe_count_q;
  logic [PIPE_DEPTH-1:0][MSHR_W-1:0] pipe_mshr_left;
  logic [PIPE_DEPTH-1:0][POOL_W-1:0] pipe_idx_left;
  logic [    PIPE_W-1:0]             pipe_count_left;

  always_comb begin
    pipe_mshr_left  = pipe_mshr_q;
    pipe_idx_left   = pipe_idx_q;
    pipe_count_left = pipe_count_q;
    if (retire_valid && (pipe_count_q != '0)) begin
      for (int p = 0; p < PIPE_DEPTH - 1; p++) begin
        pipe_mshr_left[p] = pipe_mshr_q[p+1];
        pipe_idx_left[p]  = pipe_idx_q[p+1];
      end
      pipe_count_left = pipe_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_count_q <= '0;
    end else if (replay_take && (pipe_count_left == PIPE_W'(PIPE_DEPTH))) begin
      pipe_count_q <= pipe_count_left;
    end else begin
      pipe_count_q <= pipe_count_left + PIPE_W'(replay_take);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPE_DEPTH; p++) begin
      if (replay_take && (pipe_count_left == PIPE_W'(p))) begin
        pipe_mshr_q[p] <= replay_mshr;
        pipe_idx_q[p]  <= replay_idx;
      end else begin
        pipe_mshr_q[p] <= pipe_mshr_left[p];
        pipe_idx_q[p]  <= pipe_idx_left[p];
      end
    end
  end

  assign pipe_count  = pipe_count_q;
  assign oldest_mshr = pipe_mshr_q[0];
  assign oldest_idx  = pipe_idx_q[0];

  // Compare each event with the record
  always_comb begin
    replay_in_order = 1'b0;
    park_fresh      = park_idx < POOL_W'(POOL_SIZE);
    for (int i = 0; i < POOL_SIZE; i++) begin
      if ((replay_idx == POOL_W'(i)) && held_q[i] && (owner_q[i] == replay_mshr) &&
          (seq_q[i] == take_n_q[replay_mshr])) begin
        replay_in_order = 1'b1;
      end
      if ((park_idx == POOL_W'(i)) && held_q[i]) begin
        park_fresh = 1'b0;
      end
    end
    for (int p = 0; p < PIPE_DEPTH; p++) begin
      if ((PIPE_W'(p) < pipe_count_q) && (pipe_idx_q[p] == park_idx)) begin
        park_fresh = 1'b0;
      end
    end
  end

  always_comb begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      has_parked[m] = 1'b0;
      for (int i = 0; i < POOL_SIZE; i++) begin
        if (held_q[i] && (owner_q[i] == MSHR_W'(m))) begin
          has_parked[m] = 1'b1;
        end
      end
      has_op[m] = has_parked[m];
      for (int p = 0; p < PIPE_DEPTH; p++) begin
        if ((PIPE_W'(p) < pipe_count_q) && (pipe_mshr_q[p] == MSHR_W'(m))) begin
          has_op[m] = 1'b1;
        end
      end
    end
  end

endmodule
