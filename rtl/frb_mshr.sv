// Miss status holding registers

module frb_mshr
  import frb_pkg::*;
#(
    parameter int SETS = SETS_FULL
) (
    input logic clk,
    input logic rst_n,

    // T1 lookup
    input  logic [     LA_W-1:0] tp_mshr_t1_la,
    output logic [NUM_MSHRS-1:0] mshr_tp_t1_line_match,
    output logic [NUM_MSHRS-1:0] mshr_tp_t1_set_match,

    // State to T2
    output logic [NUM_MSHRS-1:0]            mshr_tp_valid,
    output logic [NUM_MSHRS-1:0][WAY_W-1:0] mshr_tp_way,
    output logic [NUM_MSHRS-1:0]            mshr_tp_last,
    output logic                            mshr_tp_free_valid,
    output logic [   MSHR_W-1:0]            mshr_tp_free_id,

    // Updates from T2
    input logic              tp_mshr_t2_alloc_valid,
    input logic [MSHR_W-1:0] tp_mshr_t2_alloc_id,
    input logic [  LA_W-1:0] tp_mshr_t2_alloc_la,
    input logic [ WAY_W-1:0] tp_mshr_t2_alloc_way,
    input logic              tp_mshr_t2_park_valid,
    input logic [MSHR_W-1:0] tp_mshr_t2_park_id,
    input logic [POOL_W-1:0] tp_mshr_t2_park_idx,
    input logic              tp_mshr_t2_retire_valid,
    input logic [MSHR_W-1:0] tp_mshr_t2_retire_id,
    input logic              tp_mshr_t2_retire_stash,
    output logic [NUM_MSHRS-1:0] mshr_tp_failed,

    // Replays to the op pool
    output logic              mshr_pool_replay_valid,
    input  logic              pool_mshr_replay_ready,
    output logic [POOL_W-1:0] mshr_pool_replay_idx,
    output logic [MSHR_W-1:0] mshr_pool_replay_mshr,
    output logic              mshr_pool_replay_fill_err,
    output logic              mshr_pool_freed,

    // Victim read out by the data array
    input logic              da_mshr_victim_valid,
    input logic [MSHR_W-1:0] da_mshr_victim_id,

    // Write-back buffer check
    output logic [LA_W-1:0] mshr_wbb_lookup_la,
    input  logic            wbb_mshr_lookup_hit,

    // Fill requests and beats
    output logic       mshr_mif_ar_valid,
    input  logic       mif_mshr_ar_ready,
    output fill_req_t  mshr_mif_ar,
    input  logic       mif_mshr_r_valid,
    input  fill_beat_t mif_mshr_r,

    // Fill writes to the data array
    output logic     mshr_da_fill_valid,
    output fill_wr_t mshr_da_fill,

    output logic mshr_slc_evt_fill_err
);

  localparam int SET_W = $clog2(SETS);
  localparam int SET_LSB = SLICE_W;
  localparam int COUNT_W = POOL_W + 1;

  typedef enum logic [2:0] {
    MSHR_VICTIM = 3'd0,
    MSHR_SEND   = 3'd1,
    MSHR_AR     = 3'd2,
    MSHR_SENT   = 3'd3,
    MSHR_BEAT1  = 3'd4,
    MSHR_FILLED = 3'd5,
    MSHR_REPLAY = 3'd6
  } mshr_state_e;

  typedef struct packed {
    logic [LA_W-1:0]   la;
    logic [WAY_W-1:0]  way;
    logic [POOL_W-1:0] head;
    logic [POOL_W-1:0] tail;
  } mshr_entry_t;

  logic        [NUM_MSHRS-1:0]              valid_q;
  mshr_state_e [NUM_MSHRS-1:0]              state_q;
  logic        [NUM_MSHRS-1:0]              failed_q;
  logic        [NUM_MSHRS-1:0][COUNT_W-1:0] count_q;
  logic        [NUM_MSHRS-1:0][COUNT_W-1:0] unsent_q;
  mshr_entry_t [NUM_MSHRS-1:0]              entry_q;
  logic        [POOL_SIZE-1:0][ POOL_W-1:0] next_q;

  logic                                     replay_valid_q;
  logic        [   POOL_W-1:0]              replay_idx_q;
  logic        [   MSHR_W-1:0]              replay_mshr_q;
  logic                                     replay_err_q;

  logic                                     ar_valid_q;
  logic        [   MSHR_W-1:0]              ar_id_q;
  logic        [     LA_W-1:0]              ar_la_q;

  logic                                     fill_valid_q;
  logic                                     fill_last_q;
  logic        [   MSHR_W-1:0]              fill_id_q;
  fill_wr_t                                 fill_q;
  logic                                     evt_fill_err_q;

  logic        [NUM_MSHRS-1:0]              send_ready;
  logic        [NUM_MSHRS-1:0]              send_grant;
  logic        [NUM_MSHRS-1:0]              replay_ready;
  logic        [NUM_MSHRS-1:0]              replay_grant;
  logic                                     replay_load;
  logic        [   MSHR_W-1:0]              replay_pick;
  logic                                     ar_load;
  logic        [   MSHR_W-1:0]              ar_pick;
  logic                                     ar_fire;
  logic                                     ar_blocked;
  logic                                     beat_failed;
  logic        [   MSHR_W-1:0]              beat_id;
  logic        [NUM_MSHRS-1:0]              park_hit;
  logic        [NUM_MSHRS-1:0]              pop_hit;
  logic        [NUM_MSHRS-1:0]              retire_hit;
  logic        [NUM_MSHRS-1:0]              alloc_hit;
  logic        [NUM_MSHRS-1:0]              empty_after_pop;
  logic        [NUM_MSHRS-1:0][   LA_W-1:0] entry_la;

  // Lookups from T1
  always_comb begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      entry_la[m] = entry_q[m].la;
      mshr_tp_t1_line_match[m] = valid_q[m] && (entry_q[m].la == tp_mshr_t1_la);
      mshr_tp_t1_set_match[m]  = valid_q[m] &&
          (entry_q[m].la[SET_LSB+:SET_W] == tp_mshr_t1_la[SET_LSB+:SET_W]);
    end
  end

  // State to T2
  always_comb begin
    mshr_tp_free_valid = 1'b0;
    mshr_tp_free_id    = '0;
    for (int m = NUM_MSHRS - 1; m >= 0; m--) begin
      mshr_tp_valid[m] = valid_q[m];
      mshr_tp_way[m]   = entry_q[m].way;
      mshr_tp_last[m]  = (count_q[m] == COUNT_W'(1));
      if (!valid_q[m]) begin
        mshr_tp_free_valid = 1'b1;
        mshr_tp_free_id    = MSHR_W'(m);
      end
    end
  end

  assign mshr_pool_freed = tp_mshr_t2_retire_valid && mshr_tp_last[tp_mshr_t2_retire_id];

  // Pick the next read request and the next replaying entry
  always_comb begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      send_ready[m]   = valid_q[m] && (state_q[m] == MSHR_SEND);
      replay_ready[m] = valid_q[m] && (state_q[m] == MSHR_REPLAY) && (unsent_q[m] != '0);
    end
  end

  frb_rr_arb #(
      .N(NUM_MSHRS)
  ) u_send_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (send_ready),
      .advance(ar_load),
      .grant  (send_grant)
  );

  frb_rr_arb #(
      .N(NUM_MSHRS)
  ) u_replay_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (replay_ready),
      .advance(replay_load),
      .grant  (replay_grant)
  );

  always_comb begin
    ar_pick     = '0;
    replay_pick = '0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (send_grant[m]) begin
        ar_pick = MSHR_W'(m);
      end
      if (replay_grant[m]) begin
        replay_pick = MSHR_W'(m);
      end
    end
  end

  // Read request stage; a line still held by a write-back entry goes back to wait
  assign mshr_wbb_lookup_la = ar_la_q;
  assign ar_blocked         = ar_valid_q && wbb_mshr_lookup_hit;
  assign mshr_mif_ar_valid  = ar_valid_q && !wbb_mshr_lookup_hit;
  assign mshr_mif_ar.la     = ar_la_q;
  assign mshr_mif_ar.id     = ar_id_q;
  assign ar_fire            = mshr_mif_ar_valid && mif_mshr_ar_ready;
  assign ar_load            = (send_ready != '0) && (!ar_valid_q || ar_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load || ar_fire || ar_blocked) begin
      ar_valid_q <= ar_load;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_id_q <= ar_pick;
      ar_la_q <= entry_q[ar_pick].la;
    end
  end

  // Replay output register
  assign replay_load = (replay_ready != '0) && (!replay_valid_q || pool_mshr_replay_ready);
  assign mshr_pool_replay_valid = replay_valid_q;
  assign mshr_pool_replay_idx = replay_idx_q;
  assign mshr_pool_replay_mshr = replay_mshr_q;
  assign mshr_pool_replay_fill_err = replay_err_q;
  assign mshr_tp_failed = failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q <= 1'b0;
    end else if (replay_load || pool_mshr_replay_ready) begin
      replay_valid_q <= replay_load;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_load) begin
      replay_idx_q  <= entry_q[replay_pick].head;
      replay_mshr_q <= replay_pick;
      replay_err_q  <= failed_q[replay_pick];
    end
  end

  // Fill beats: register once and write to the data array
  assign beat_id     = mif_mshr_r.id;
  assign beat_failed = (mif_mshr_r.resp == RESP_SLVERR) || (mif_mshr_r.resp == RESP_DECERR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= mif_mshr_r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mif_mshr_r_valid) begin
      fill_id_q   <= beat_id;
      fill_last_q <= mif_mshr_r.last;
      fill_q.set  <= SET_W_MAX'(entry_q[beat_id].la[SET_LSB+:SET_W]);
      fill_q.way  <= entry_q[beat_id].way;
      fill_q.half <= mif_mshr_r.last;
      fill_q.data <= mif_mshr_r.data;
    end
  end

  assign mshr_da_fill_valid = fill_valid_q;
  assign mshr_da_fill = fill_q;

  // Register the fill error event to keep the fill beat's ports off the slice's outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_fill_err_q <= 1'b0;
    end else begin
      evt_fill_err_q <= mif_mshr_r_valid && mif_mshr_r.last && (beat_failed || failed_q[beat_id]);
    end
  end

  assign mshr_slc_evt_fill_err = evt_fill_err_q;

  // Decode the updates per entry
  always_comb begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      alloc_hit[m]       = tp_mshr_t2_alloc_valid && (tp_mshr_t2_alloc_id == MSHR_W'(m));
      park_hit[m]        = tp_mshr_t2_park_valid && (tp_mshr_t2_park_id == MSHR_W'(m));
      pop_hit[m]         = replay_load && (replay_pick == MSHR_W'(m));
      retire_hit[m]      = tp_mshr_t2_retire_valid && (tp_mshr_t2_retire_id == MSHR_W'(m));
      empty_after_pop[m] = (unsent_q[m] == '0) || (pop_hit[m] && (unsent_q[m] == COUNT_W'(1)));
    end
  end

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      state_q  <= {NUM_MSHRS{MSHR_VICTIM}};
      failed_q <= '0;
      count_q  <= '0;
      unsent_q <= '0;
    end else begin
      for (int m = 0; m < NUM_MSHRS; m++) begin
        // Allocate
        if (alloc_hit[m]) begin
          valid_q[m]  <= 1'b1;
          state_q[m]  <= MSHR_VICTIM;
          failed_q[m] <= 1'b0;
        end

        // Step through the fill
        if (da_mshr_victim_valid && (da_mshr_victim_id == MSHR_W'(m))) begin
          state_q[m] <= MSHR_SEND;
        end
        if (ar_load && (ar_pick == MSHR_W'(m))) begin
          state_q[m] <= MSHR_AR;
        end
        if (ar_valid_q && (ar_id_q == MSHR_W'(m))) begin
          if (ar_blocked) begin
            state_q[m] <= MSHR_SEND;
          end else if (ar_fire) begin
            state_q[m] <= MSHR_SENT;
          end
        end
        if (mif_mshr_r_valid && (beat_id == MSHR_W'(m))) begin
          state_q[m] <= mif_mshr_r.last ? MSHR_FILLED : MSHR_BEAT1;
          if (beat_failed) begin
            failed_q[m] <= 1'b1;
          end
        end
        if (fill_valid_q && fill_last_q && (fill_id_q == MSHR_W'(m))) begin
          state_q[m] <= MSHR_REPLAY;
        end

        // Parked ops
        if (park_hit[m] != retire_hit[m]) begin
          count_q[m] <= park_hit[m] ? count_q[m] + 1'b1 : count_q[m] - 1'b1;
        end
        if (park_hit[m] != pop_hit[m]) begin
          unsent_q[m] <= park_hit[m] ? unsent_q[m] + 1'b1 : unsent_q[m] - 1'b1;
        end

        // A parked STASH writes the whole line, so the rest of the list replays as hits
        if (retire_hit[m] && tp_mshr_t2_retire_stash) begin
          failed_q[m] <= 1'b0;
        end

        // Free after the last replay
        if (retire_hit[m] && (count_q[m] == COUNT_W'(1))) begin
          valid_q[m] <= 1'b0;
        end
      end
    end
  end

  // Keep list reads inside the array, pool indices stop below POOL_SIZE
  function automatic logic [POOL_W-1:0] next_of(input logic [POOL_W-1:0] idx);
    return (idx < POOL_W'(POOL_SIZE)) ? next_q[idx] : '0;
  endfunction

  // Parked lists; a pop and an append in one cycle leave the new op at the head
  always_ff @(posedge clk) begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (alloc_hit[m]) begin
        entry_q[m].la  <= tp_mshr_t2_alloc_la;
        entry_q[m].way <= tp_mshr_t2_alloc_way;
      end
      if (pop_hit[m]) begin
        entry_q[m].head <= next_of(entry_q[m].head);
      end
      if (park_hit[m]) begin
        entry_q[m].tail <= tp_mshr_t2_park_idx;
        if (empty_after_pop[m]) begin
          entry_q[m].head <= tp_mshr_t2_park_idx;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tp_mshr_t2_park_valid && !empty_after_pop[tp_mshr_t2_park_id]) begin
      next_q[entry_q[tp_mshr_t2_park_id].tail] <= tp_mshr_t2_park_idx;
    end
  end

endmodule
