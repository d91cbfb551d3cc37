// Sketch engine checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_sketch_chk
  import frb_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             top_skt_en,
    input logic                             dig_tvalid,
    input logic                             dig_tready,
    input logic       [NUM_SLICES-1:0]      skt_slc_req_valid,
    input logic       [NUM_SLICES-1:0]      slc_skt_req_ready,
    input req_flit_t  [NUM_SLICES-1:0]      skt_slc_req_flit,
    input logic       [NUM_SLICES-1:0]      slc_skt_rsp_valid,
    input rsp_t       [NUM_SLICES-1:0]      slc_skt_rsp,
    input logic       [           1:0]      skt_mnt_cmd_valid,
    input logic       [           1:0]      mnt_skt_cmd_ready,
    input maint_cmd_t [           1:0]      skt_mnt_cmd,
    input logic       [           1:0]      mnt_skt_cmd_done,
    input logic                             regs_skt_acc_valid,
    input logic                             acc_write,
    input logic       [APB_ADDR_W-3:0]      acc_word,
    input logic                             skt_regs_acc_ready,
    input logic       [APB_DATA_W-1:0]      skt_regs_acc_rdata,
    input logic                             skt_regs_acc_err,
    input logic                             hash_valid_q,
    input logic                             hash_marker,
    input logic                             hash_bank,
    input logic       [NUM_SLICES-1:0]      queue_push_ready,
    input logic                             pipe_slot_swap_wait,
    input logic       [           1:0][2:0] slot_state,
    input logic                             digest_late,
    input logic                             enable,
    input logic       [          15:0]      epoch,
    input logic                             next_ready,
    input logic                             digest_valid,
    input logic       [          15:0]      digest_epoch,
    input logic                             digest_drop,
    input logic                             digest_advance,
    input logic                             digest_close,
    input logic                             epoch_write,
    input logic       [           1:0]      retire_go,
    input logic                             swap_go,
    input logic                             next_slot,
    input logic       [           1:0]      marker_take
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_CLEARING = 3'd1;
  localparam logic [2:0] ST_READY = 3'd2;
  localparam logic [2:0] ST_ACTIVE = 3'd3;
  localparam logic [2:0] ST_RETIRING = 3'd4;
  localparam int MARKER_CNT_W = 3;

  logic [           1:0]                        mnt_busy_q;
  logic [NUM_SLICES-1:0][1:0][MARKER_CNT_W-1:0] markers_q;
  logic [NUM_SLICES-1:0][1:0]                   closed_q;
  logic [           1:0]                        mnt_fire;
  logic [NUM_SLICES-1:0]                        req_fire;
  logic [           1:0][2:0]                   last_state_q;
  logic [           1:0]                        step_idle_clearing;
  logic [           1:0]                        step_clearing_ready;
  logic [           1:0]                        step_ready_active;
  logic [           1:0]                        step_active_retiring;
  logic [           1:0]                        step_retiring_idle;
  logic [           1:0]                        in_state_clearing;
  logic                                         held_enabled_q;
  logic [          15:0]                        held_epoch_q;
  logic                                         held_active_q;
  logic                                         held_slot_q;
  logic                                         started_q;
  logic                                         started_slot_q;
  logic [           1:0]                        owed_q;
  logic [          15:0]                        held_delta;
  logic                                         held_older;
  logic                                         held_current;
  logic                                         bound;
  logic                                         bound_slot;

  assign mnt_fire = skt_mnt_cmd_valid & mnt_skt_cmd_ready;
  assign req_fire = skt_slc_req_valid & slc_skt_req_ready;

  // Track commands, outstanding markers and banks closed by a marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_busy_q <= '0;
      markers_q  <= '0;
      closed_q   <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if (mnt_skt_cmd_done[slot]) begin
          mnt_busy_q[slot] <= 1'b0;
        end else if (mnt_fire[slot]) begin
          mnt_busy_q[slot] <= 1'b1;
        end
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          logic sent;
          logic acked;
          sent = req_fire[slice] && (skt_slc_req_flit[slice].hdr.kind == OP_EPOCH)
              && (skt_slc_req_flit[slice].hdr.rd_tag[0] == 1'(slot));
          acked = slc_skt_rsp_valid[slice] && slc_skt_rsp[slice].wr_tag[0]
              && (slc_skt_rsp[slice].rd_tag[0] == 1'(slot));
          markers_q[slice][slot] <= markers_q[slice][slot] + MARKER_CNT_W'(sent)
              - MARKER_CNT_W'(acked);
          if (sent) begin
            closed_q[slice][slot] <= 1'b1;
          end else if (slot_state[slot] == ST_CLEARING) begin
            closed_q[slice][slot] <= 1'b0;
          end
        end
      end
    end
  end

  // Remember ENABLE, the epoch and the ACTIVE slot at the handshake, the slot
  // that the held digest's own swap made ACTIVE, and the bank that a RETIRE left
  // the held digest owing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_enabled_q <= 1'b0;
      held_epoch_q   <= '0;
      held_active_q  <= 1'b0;
      held_slot_q    <= 1'b0;
      started_q      <= 1'b0;
      started_slot_q <= 1'b0;
      owed_q         <= '0;
    end else begin
      if (dig_tvalid && dig_tready) begin
        held_enabled_q <= enable;
        held_epoch_q   <= epoch;
        held_active_q  <= (slot_state[0] == ST_ACTIVE) || (slot_state[1] == ST_ACTIVE);
        held_slot_q    <= (slot_state[1] == ST_ACTIVE);
        started_q      <= 1'b0;
      end else if (swap_go && !bound) begin
        started_q      <= 1'b1;
        started_slot_q <= next_slot;
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (digest_drop || digest_advance) begin
          owed_q[slot] <= 1'b0;
        end else if (retire_go[slot] && digest_valid && bound && (bound_slot == 1'(slot))) begin
          owed_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Classify the held digest as it was at the handshake. It has its bank when
  // it was current then or once its own swap has run.
  assign held_delta = digest_epoch - held_epoch_q;
  assign held_older = held_delta[15];
  assign held_current = (held_delta == '0) && held_active_q;
  assign bound = held_enabled_q && (held_current || started_q);
  assign bound_slot = started_q ? started_slot_q : held_slot_q;

  // Digest port
  a_no_digest_before_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !top_skt_en |-> !dig_tready);
  a_swap_wait_holds_port :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_slot_swap_wait |-> !dig_tready);

  // A digest taken while ENABLE is clear is dropped at once
  a_disabled_digest_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    digest_valid && !held_enabled_q |-> digest_drop);

  // A digest taken while ENABLE is set is dropped when it was older at the
  // handshake, and otherwise only while it waits for slot NEXT after ENABLE has
  // been cleared
  a_older_digest_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    digest_valid && held_enabled_q && held_older |-> digest_drop);
  a_enabled_digest_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    digest_drop && held_enabled_q |-> held_older || (!bound && !next_ready && !enable));

  // A digest that has its bank starts no other and goes to it, whatever RETIRE
  // and SKETCH_EPOCH writes do in the meantime
  a_bound_digest_no_swap :
  assert property (@(posedge clk) disable iff (!rst_n) swap_go |-> !bound);
  for (genvar slot = 0; slot < 2; slot++) begin : g_bound
    a_bound_digest_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      digest_advance && bound && (bound_slot == 1'(slot)) |=> hash_valid_q && !hash_marker
        && (hash_bank == 1'(slot)));
  end

  // A digest owed to a retiring bank reaches that bank ahead of its marker
  for (genvar slot = 0; slot < 2; slot++) begin : g_owed
    a_no_marker_passes_digest :
    assert property (@(posedge clk) disable iff (!rst_n) marker_take[slot] |-> !owed_q[slot]);
    a_owed_digest_kept :
    assert property (@(posedge clk) disable iff (!rst_n) owed_q[slot] |-> !digest_drop);
    a_owed_digest_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      owed_q[slot] && digest_advance |=> hash_valid_q && !hash_marker
        && (hash_bank == 1'(slot)));
  end

  // Queues take every hashed entry
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) hash_valid_q |-> &queue_push_ready);

  // At most one ACTIVE slot
  a_one_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((slot_state[0] == ST_ACTIVE) && (slot_state[1] == ST_ACTIVE)));

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    // Hold a flit until the slice takes it
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      skt_slc_req_valid[slice] && !slc_skt_req_ready[slice] |=>
        skt_slc_req_valid[slice] && $stable(
        skt_slc_req_flit[slice]
    ));

    // Row r goes to slice r, one flit an op
    a_req_slice :
    assert property (@(posedge clk) disable iff (!rst_n)
      skt_slc_req_valid[slice] && (skt_slc_req_flit[slice].hdr.kind == OP_SKETCH) |->
        slice_of(
        skt_slc_req_flit[slice].hdr.la
    ) == SLICE_W'(slice));
    a_req_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      skt_slc_req_valid[slice] |-> skt_slc_req_flit[slice].last
        && ((skt_slc_req_flit[slice].hdr.kind == OP_SKETCH)
          || (skt_slc_req_flit[slice].hdr.kind == OP_EPOCH)));

    // No update of a bank after its marker until the slot is armed again
    for (genvar slot = 0; slot < 2; slot++) begin : g_closed
      a_no_update_after_marker :
      assert property (@(posedge clk) disable iff (!rst_n)
        skt_slc_req_valid[slice] && (skt_slc_req_flit[slice].hdr.kind == OP_SKETCH)
          && (skt_slc_req_flit[slice].hdr.rd_tag[0] == 1'(slot)) |-> !closed_q[slice][slot]);
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    // One command an origin, held until taken
    a_mnt_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      skt_mnt_cmd_valid[slot] && !mnt_skt_cmd_ready[slot] |=>
        skt_mnt_cmd_valid[slot] && $stable(
        skt_mnt_cmd[slot]
    ));
    a_mnt_one_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
      skt_mnt_cmd_valid[slot] |-> !mnt_busy_q[slot]);
    a_mnt_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      skt_mnt_cmd_valid[slot] |-> skt_mnt_cmd[slot].by_range
        && ((skt_mnt_cmd[slot].op == MNT_ZERO) || (skt_mnt_cmd[slot].op == MNT_CLEAN_INVAL)));

    // Retire only after every slice has acknowledged the slot's marker
    a_retire_after_markers :
    assert property (@(posedge clk) disable iff (!rst_n)
      skt_mnt_cmd_valid[slot] && (skt_mnt_cmd[slot].op == MNT_CLEAN_INVAL) |->
        (markers_q[0][slot] == '0) && (markers_q[1][slot] == '0)
          && (markers_q[2][slot] == '0) && (markers_q[3][slot] == '0)
          && closed_q[0][slot] && closed_q[1][slot] && closed_q[2][slot] && closed_q[3][slot]);
  end

  // Register window: only a SLOT_DATA read waits, and a refused read returns zero
  a_acc_wait_only_data_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_skt_acc_valid && !skt_regs_acc_ready |->
      !acc_write && (acc_word == REG_SLOT_DATA[APB_ADDR_W-1:2]));
  a_acc_err_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_skt_acc_valid && skt_regs_acc_err && !acc_write |-> skt_regs_acc_rdata == '0);

  // cover points

  // Remember each slot's state of the last cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_state_q <= {2{ST_IDLE}};
    end else begin
      last_state_q <= slot_state;
    end
  end

  // Decode the steps of each slot
  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      step_idle_clearing[slot] = (last_state_q[slot] == ST_IDLE) &&
          (slot_state[slot] == ST_CLEARING);
      step_clearing_ready[slot] = (last_state_q[slot] == ST_CLEARING) &&
          (slot_state[slot] == ST_READY);
      step_ready_active[slot] = (last_state_q[slot] == ST_READY) &&
          (slot_state[slot] == ST_ACTIVE);
      step_active_retiring[slot] = (last_state_q[slot] == ST_ACTIVE) &&
          (slot_state[slot] == ST_RETIRING);
      step_retiring_idle[slot] = (last_state_q[slot] == ST_RETIRING) &&
          (slot_state[slot] == ST_IDLE);
      in_state_clearing[slot] = (slot_state[slot] == ST_CLEARING);
    end
  end

  c_slot_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slot_state[0] == ST_IDLE) || (slot_state[1] == ST_IDLE));

  c_slot_clearing :
  cover property (@(posedge clk) disable iff (!rst_n) in_state_clearing != '0);

  c_slot_ready :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slot_state[0] == ST_READY) || (slot_state[1] == ST_READY));

  c_slot_active :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slot_state[0] == ST_ACTIVE) || (slot_state[1] == ST_ACTIVE));

  c_slot_retiring :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slot_state[0] == ST_RETIRING) || (slot_state[1] == ST_RETIRING));

  c_slot_arm :
  cover property (@(posedge clk) disable iff (!rst_n) step_idle_clearing != '0);

  c_slot_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) step_clearing_ready != '0);

  c_slot_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
    (step_ready_active != '0) && (step_active_retiring != '0));

  c_slot_first_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
    (step_ready_active != '0) && (step_active_retiring == '0));

  c_slot_retire_cmd :
  cover property (@(posedge clk) disable iff (!rst_n)
    (step_active_retiring != '0) && (step_ready_active == '0));

  c_slot_retired :
  cover property (@(posedge clk) disable iff (!rst_n) step_retiring_idle != '0);

  c_swap_held :
  cover property (@(posedge clk) disable iff (!rst_n) pipe_slot_swap_wait);

  c_swap_while_clearing :
  cover property (@(posedge clk) disable iff (!rst_n)
    pipe_slot_swap_wait && (in_state_clearing != '0));

  c_late_digest_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) digest_late);

  c_retire_behind_digest :
  cover property (@(posedge clk) disable iff (!rst_n) digest_close && (retire_go != '0));

  c_epoch_write_behind_digest :
  cover property (@(posedge clk) disable iff (!rst_n) digest_close && epoch_write);

endmodule

bind frb_sketch frb_sketch_chk u_frb_sketch_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .top_skt_en         (top_skt_en),
    .dig_tvalid         (dig_tvalid),
    .dig_tready         (dig_tready),
    .skt_slc_req_valid  (skt_slc_req_valid),
    .slc_skt_req_ready  (slc_skt_req_ready),
    .skt_slc_req_flit   (skt_slc_req_flit),
    .slc_skt_rsp_valid  (slc_skt_rsp_valid),
    .slc_skt_rsp        (slc_skt_rsp),
    .skt_mnt_cmd_valid  (skt_mnt_cmd_valid),
    .mnt_skt_cmd_ready  (mnt_skt_cmd_ready),
    .skt_mnt_cmd        (skt_mnt_cmd),
    .mnt_skt_cmd_done   (mnt_skt_cmd_done),
    .regs_skt_acc_valid (regs_skt_acc_valid),
    .acc_write          (regs_skt_acc.write),
    .acc_word           (regs_skt_acc.addr[frb_pkg::APB_ADDR_W-1:2]),
    .skt_regs_acc_ready (skt_regs_acc_ready),
    .skt_regs_acc_rdata (skt_regs_acc_rdata),
    .skt_regs_acc_err   (skt_regs_acc_err),
    .hash_valid_q       (hash_valid_q),
    .hash_marker        (hash_q.marker),
    .hash_bank          (hash_q.bank),
    .queue_push_ready   (queue_push_ready),
    .pipe_slot_swap_wait(pipe_slot_swap_wait),
    .slot_state         (u_slots.state_q),
    .digest_late        (in_drop && in_enable_q && in_late),
    .enable             (slot_pipe_enable),
    .epoch              (slot_pipe_epoch),
    .next_ready         (slot_pipe_next_ready),
    .digest_valid       (in_valid_q),
    .digest_epoch       (in_digest_q.epoch),
    .digest_drop        (skt_regs_digest_drop),
    .digest_advance     (in_advance),
    .digest_close       (in_close),
    .epoch_write        (slot_pipe_epoch_write),
    .retire_go          (u_slots.retire_go),
    .swap_go            (pipe_slot_swap_go),
    .next_slot          (slot_pipe_next_slot),
    .marker_take        (pipe_slot_marker_take)
);
