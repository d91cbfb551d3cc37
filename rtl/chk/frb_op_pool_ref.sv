// Op pool reference

module frb_op_pool_ref
  import frb_pkg::*;
#(
    localparam int SEQ_W = $clog2(POOL_SIZE + 1)
) (
    input logic clk,
    input logic rst_n,

    // Flits taken from each source, and the entry a first flit takes
    input logic [NUM_SRC-1:0] req_take,
    input logic [NUM_SRC-1:0] req_last,
    input logic [ POOL_W-1:0] alloc_idx,

    // Loads into T0: a source's op, or a replay taken from the MSHRs
    input logic                top_slc_issue_en,
    input logic [ NUM_SRC-1:0] src_issue,
    input logic [  POOL_W-1:0] load_idx,
    input logic                replay_take,
    input logic [  POOL_W-1:0] replay_idx,

    // T2 results, wake-ups and releases
    input logic              t2_valid,
    input logic [POOL_W-1:0] t2_idx,
    input src_e              t2_src,
    input logic              t2_replay,
    input logic              t2_cancel,
    input logic              t2_wait_wbb,
    input logic              mshr_freed,
    input logic              wbb_freed,
    input logic              done_valid,
    input logic [POOL_W-1:0] done_idx,

    output logic                           pool_ok,
    output logic                           env_ok,
    output logic [POOL_SIZE-1:0]           busy,
    output logic [  NUM_SRC-1:0][SEQ_W-1:0] queued_count,
    output logic [  NUM_SRC-1:0][SEQ_W-1:0] unissued_count,
    output logic [  NUM_SRC-1:0]           blocked,
    output logic [  NUM_SRC-1:0]           waiting
);

  // Entry states: first flit in, queued at its source, past T2 (parked or in
  // the data stage), replaying, and past T2 after its replay
  typedef enum logic [2:0] {
    ENT_FREE      = 3'd0,
    ENT_OPEN      = 3'd1,
    ENT_QUEUED    = 3'd2,
    ENT_PASSED    = 3'd3,
    ENT_REPLAYING = 3'd4,
    ENT_FINAL     = 3'd5
  } ent_state_e;

  ent_state_e [POOL_SIZE-1:0]             state_q;
  src_e       [POOL_SIZE-1:0]             src_q;
  logic       [POOL_SIZE-1:0][ SEQ_W-1:0] seq_q;
  logic       [  NUM_SRC-1:0][ SEQ_W-1:0] arrive_n_q;
  logic       [  NUM_SRC-1:0][ SEQ_W-1:0] issue_n_q;
  logic       [  NUM_SRC-1:0][ SEQ_W-1:0] retire_n_q;
  logic       [  NUM_SRC-1:0]             open_q;
  logic       [  NUM_SRC-1:0][POOL_W-1:0] open_idx_q;
  logic       [  NUM_SRC-1:0]             blocked_q;
  logic       [  NUM_SRC-1:0]             wait_wbb_q;

  logic [NUM_SRC-1:0] t2_retire;
  logic [NUM_SRC-1:0] t2_cancel_src;
  logic               t2_wake;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      t2_retire[s] = t2_valid && !t2_replay && !t2_cancel && (t2_src == src_e'(s));
      t2_cancel_src[s] = t2_valid && !t2_replay && t2_cancel && (t2_src == src_e'(s));
    end
  end

  assign t2_wake = t2_wait_wbb ? wbb_freed : mshr_freed;

  // Read a state, source or number by index; an index past the pool reads free
  function automatic ent_state_e state_of(input logic [POOL_W-1:0] idx);
    ent_state_e result;
    result = ENT_FREE;
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (idx == POOL_W'(i)) begin
        result = state_q[i];
      end
    end
    return result;
  endfunction

  function automatic logic [SEQ_W-1:0] seq_of(input logic [POOL_W-1:0] idx);
    logic [SEQ_W-1:0] result;
    result = '0;
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (idx == POOL_W'(i)) begin
        result = seq_q[i];
      end
    end
    return result;
  endfunction

  function automatic src_e src_of(input logic [POOL_W-1:0] idx);
    src_e result;
    result = SRC_ING0;
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (idx == POOL_W'(i)) begin
        result = src_q[i];
      end
    end
    return result;
  endfunction

  // Check the pool's events against the record, then its neighbours'
  logic [NUM_SRC-1:0] first_flit;

  always_comb begin
    pool_ok    = 1'b1;
    env_ok     = 1'b1;
    first_flit = req_take & ~open_q;
    if ((first_flit & (first_flit - 1'b1)) != '0) begin
      pool_ok = 1'b0;
    end
    if ((first_flit != '0) && (state_of(alloc_idx) != ENT_FREE)) begin
      pool_ok = 1'b0;
    end
    for (int s = 0; s < NUM_SRC; s++) begin
      if (src_issue[s] && ((state_of(load_idx) != ENT_QUEUED) || (src_of(load_idx) != src_e'(s)) ||
                           (seq_of(load_idx) != issue_n_q[s]))) begin
        pool_ok = 1'b0;
      end
      if ((t2_retire[s] || t2_cancel_src[s]) &&
          ((state_of(t2_idx) != ENT_QUEUED) || (src_of(t2_idx) != src_e'(s)) ||
           (seq_of(t2_idx) != retire_n_q[s]) || (issue_n_q[s] == retire_n_q[s]))) begin
        pool_ok = 1'b0;
      end
    end
    if ((src_issue != '0) && replay_take) begin
      pool_ok = 1'b0;
    end
    if (replay_take && (state_of(replay_idx) != ENT_PASSED)) begin
      env_ok = 1'b0;
    end
    if (t2_valid && t2_replay && (state_of(t2_idx) != ENT_REPLAYING)) begin
      env_ok = 1'b0;
    end
    if (done_valid && (state_of(done_idx) != ENT_PASSED) && (state_of(done_idx) != ENT_FINAL)) begin
      env_ok = 1'b0;
    end
  end

  // Entry record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {POOL_SIZE{ENT_FREE}};
    end else begin
      for (int i = 0; i < POOL_SIZE; i++) begin
        if (done_valid && (done_idx == POOL_W'(i))) begin
          state_q[i] <= ENT_FREE;
        end
        if (t2_valid && (t2_idx == POOL_W'(i))) begin
          if (t2_replay) begin
            state_q[i] <= ENT_FINAL;
          end else if (!t2_cancel) begin
            state_q[i] <= ENT_PASSED;
          end
        end
        if (replay_take && (replay_idx == POOL_W'(i))) begin
          state_q[i] <= ENT_REPLAYING;
        end
        for (int s = 0; s < NUM_SRC; s++) begin
          if (first_flit[s] && (alloc_idx == POOL_W'(i))) begin
            state_q[i] <= req_last[s] ? ENT_QUEUED : ENT_OPEN;
          end
          if (req_take[s] && open_q[s] && req_last[s] && (open_idx_q[s] == POOL_W'(i))) begin
            state_q[i] <= ENT_QUEUED;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (first_flit[s] && (alloc_idx == POOL_W'(i))) begin
          src_q[i] <= src_e'(s);
          seq_q[i] <= arrive_n_q[s];
        end
        if (req_take[s] && open_q[s] && req_last[s] && (open_idx_q[s] == POOL_W'(i))) begin
          seq_q[i] <= arrive_n_q[s];
        end
      end
    end
  end

  // Source record: arrivals, issues, retires, blocking and waiting
  always_comb begin
    busy = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      queued_count[s]   = arrive_n_q[s] - retire_n_q[s];
      unissued_count[s] = arrive_n_q[s] - issue_n_q[s];
      waiting[s]        = top_slc_issue_en && (arrive_n_q[s] != issue_n_q[s]) && !blocked_q[s];
    end
    for (int i = 0; i < POOL_SIZE; i++) begin
      busy[i] = (state_q[i] != ENT_FREE);
    end
  end

  assign blocked   = blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_n_q  <= '0;
      issue_n_q   <= '0;
      retire_n_q  <= '0;
      open_q      <= '0;
      open_idx_q  <= '0;
      blocked_q   <= '0;
      wait_wbb_q  <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (req_take[s] && req_last[s]) begin
          arrive_n_q[s] <= arrive_n_q[s] + 1'b1;
        end
        if (req_take[s]) begin
          open_q[s] <= !req_last[s];
        end
        if (first_flit[s]) begin
          open_idx_q[s] <= alloc_idx;
        end
        if (t2_retire[s]) begin
          retire_n_q[s] <= retire_n_q[s] + 1'b1;
        end
        if (t2_cancel_src[s]) begin
          issue_n_q[s] <= retire_n_q[s];
        end else if (src_issue[s]) begin
          issue_n_q[s] <= issue_n_q[s] + 1'b1;
        end
        if (t2_cancel_src[s]) begin
          blocked_q[s]  <= !t2_wake;
          wait_wbb_q[s] <= t2_wait_wbb;
        end else if (wait_wbb_q[s] ? wbb_freed : mshr_freed) begin
          blocked_q[s] <= 1'b0;
        end
      end
    end
  end

endmodule
