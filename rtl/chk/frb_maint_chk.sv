// Maintenance controller checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

// A checker reads only the fields that its properties name
/* verilator lint_off UNUSEDSIGNAL */

module frb_maint_chk
  import frb_pkg::*;
#(
    localparam int NUM_ORG = NUM_MNT_ORG + 1,
    localparam int ORG_W   = $clog2(NUM_ORG)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      top_mnt_en,
    input logic       [NUM_MNT_ORG-1:0]              org_mnt_cmd_valid,
    input logic       [NUM_MNT_ORG-1:0]              mnt_org_cmd_ready,
    input maint_cmd_t [NUM_MNT_ORG-1:0]              org_mnt_cmd,
    input logic       [NUM_MNT_ORG-1:0]              mnt_org_cmd_done,
    input logic       [ NUM_SLICES-1:0]              mnt_slc_req_valid,
    input logic       [ NUM_SLICES-1:0]              slc_mnt_req_ready,
    input req_flit_t  [ NUM_SLICES-1:0]              mnt_slc_req_flit,
    input logic       [ NUM_SLICES-1:0]              slc_mnt_rsp_valid,
    input rsp_t       [ NUM_SLICES-1:0]              slc_mnt_rsp,
    input logic       [ NUM_SLICES-1:0][NUM_WBB-1:0] slc_mnt_wbb_busy,
    input logic                                      regs_mnt_acc_valid,
    input reg_acc_t                                  regs_mnt_acc,
    input logic                                      mnt_regs_acc_ready,
    input logic       [ APB_DATA_W-1:0]              mnt_regs_acc_rdata,
    input logic                                      mnt_regs_acc_err,
    input logic                                      mnt_regs_busy,
    input logic                                      mnt_regs_done,
    input logic       [    NUM_ORG-1:0]              pending_q,
    input logic       [    NUM_ORG-1:0]              oldest,
    input logic       [      ORG_W-1:0]              cur_org_q,
    input logic                                      load,
    input logic                                      ctrl_idle,
    input logic                                      load_walk,
    input maint_op_e                                 cur_op_q,
    input logic       [     PART_W-1:0]              cur_part_q,
    input logic                                      sw_busy,
    input maint_op_e                                 sw_op_q,
    input logic                                      sw_scope_q,
    input logic       [     PART_W-1:0]              sw_part_q,
    input logic       [       LA_W-1:0]              sw_start_q,
    input logic       [       LA_W-1:0]              sw_end_q,
    input maint_cmd_t                                load_cmd
);

  localparam int CNT_W = 8;

  logic [NUM_SLICES-1:0][  CNT_W-1:0] open_q;
  logic [NUM_SLICES-1:0][NUM_WBB-1:0] snap_q;
  logic [NUM_SLICES-1:0]              req_fire;
  logic                               any_done;
  logic                               is_cmd_addr;
  logic                               is_range_addr;

  assign req_fire = mnt_slc_req_valid & slc_mnt_req_ready;
  assign any_done = (mnt_org_cmd_done != '0) || mnt_regs_done;
  assign is_cmd_addr = (regs_mnt_acc.addr[APB_ADDR_W-1:2] == REG_MAINT_CMD[APB_ADDR_W-1:2]);
  assign is_range_addr =
      (regs_mnt_acc.addr[APB_ADDR_W-1:2] >= REG_MAINT_START_LO[APB_ADDR_W-1:2]) &&
      (regs_mnt_acc.addr[APB_ADDR_W-1:2] <= REG_MAINT_END_HI[APB_ADDR_W-1:2]);

  // Count open ops and snapshot the write-back entries at each acknowledgement.
  // A slice that issues nothing keeps the snapshot taken at the start.
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    maint_arg_t req_arg;

    assign req_arg = maint_arg_t'(mnt_slc_req_flit[s].hdr.arg);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[s] <= '0;
        snap_q[s] <= '0;
      end else begin
        open_q[s] <= open_q[s] + CNT_W'(req_fire[s]) - CNT_W'(slc_mnt_rsp_valid[s]);
        if (load_walk || slc_mnt_rsp_valid[s]) begin
          snap_q[s] <= slc_mnt_wbb_busy[s];
        end else begin
          snap_q[s] <= snap_q[s] & slc_mnt_wbb_busy[s];
        end
      end
    end

    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && mnt_slc_req_valid[s] && !slc_mnt_req_ready[s] |=>
        mnt_slc_req_valid[s] && $stable(
        mnt_slc_req_flit[s]
    ))
    else $error("slice %0d op changed before it was taken", s);

    a_req_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
      mnt_slc_req_valid[s] |->
        (mnt_slc_req_flit[s].hdr.kind == OP_MAINT) && mnt_slc_req_flit[s].last &&
        !mnt_slc_req_flit[s].half && (slice_of(
        mnt_slc_req_flit[s].hdr.la
    ) == SLICE_W'(s)) && (mnt_slc_req_flit[s].hdr.part == cur_part_q) && (req_arg.op == cur_op_q))
    else $error("slice %0d op is malformed or addressed to another slice", s);

    a_req_after_enable :
    assert property (@(posedge clk) disable iff (!rst_n) mnt_slc_req_valid[s] |-> top_mnt_en)
    else $error("slice %0d op before the reset walk ended", s);

    a_rsp_expected :
    assert property (@(posedge clk) disable iff (!rst_n) slc_mnt_rsp_valid[s] |-> (open_q[s] != '0))
    else $error("slice %0d acknowledgement with no op open", s);

    a_rsp_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
      slc_mnt_rsp_valid[s] |->
        (slc_mnt_rsp[s].dst == SRC_MAINT) && !slc_mnt_rsp[s].is_data && slc_mnt_rsp[s].last)
    else $error("slice %0d response is not a maintenance acknowledgement", s);

    a_open_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) open_q[s] <= CNT_W'(31))
    else $error("slice %0d holds more open ops than the walker allows", s);

    // Completion rule
    a_done_after_acks :
    assert property (@(posedge clk) disable iff (!rst_n) any_done |-> (open_q[s] == '0))
    else $error("command completed with slice %0d ops not acknowledged", s);

    a_done_after_entries :
    assert property (@(posedge clk) disable iff (!rst_n) any_done |-> (snap_q[s] == '0))
    else $error("command completed before slice %0d write-back entries drained", s);
  end

  // Engine channels
  for (genvar o = 0; o < NUM_MNT_ORG; o++) begin : g_origin
    a_cmd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && org_mnt_cmd_valid[o] && !mnt_org_cmd_ready[o] |=>
        org_mnt_cmd_valid[o] && $stable(
        org_mnt_cmd[o]
    ))
    else $error("origin %0d dropped or changed its command before it was taken", o);

    a_ready_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      mnt_org_cmd_ready[o] |-> org_mnt_cmd_valid[o]);

    c_engine_done :
    cover property (@(posedge clk) disable iff (!rst_n) mnt_org_cmd_done[o]);
  end

  // Arrival order, kept by the reference shared with the formal proof
  logic [NUM_ORG-1:0] arrive;
  logic [NUM_ORG-1:0] done;
  logic               done_in_order;
  logic               slot_overflow;

  always_comb begin
    for (int o = 0; o < NUM_MNT_ORG; o++) begin
      arrive[o] = org_mnt_cmd_valid[o] && !pending_q[o];
      done[o]   = mnt_org_cmd_done[o];
    end
    arrive[NUM_MNT_ORG] = regs_mnt_acc_valid && regs_mnt_acc.write && !mnt_regs_acc_err &&
        is_cmd_addr && regs_mnt_acc.strb[APB_DATA_W/8-1] && regs_mnt_acc.wdata[APB_DATA_W-1];
    done[NUM_MNT_ORG] = mnt_regs_done;
  end

  frb_maint_order_ref #(
      .NUM_ORG(NUM_ORG)
  ) u_order_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .arrive       (arrive),
      .done         (done),
      .done_in_order(done_in_order),
      .slot_overflow(slot_overflow)
  );

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) any_done |-> done_in_order)
  else $error("command completed out of arrival order or with none queued");

  a_two_per_origin :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_overflow);

  // An idle controller starts a queued command in the next cycle
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_idle && top_mnt_en && (pending_q != '0) |=> load);

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({mnt_org_cmd_done, mnt_regs_done}));

  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && any_done |=> !any_done);

  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mnt_org_cmd_ready));

  a_busy_while_done :
  assert property (@(posedge clk) disable iff (!rst_n) any_done |-> mnt_regs_busy);

  a_busy_when_queued :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_q != '0) |-> mnt_regs_busy);

  // The queue yields exactly one oldest command
  a_oldest_unique :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_q != '0) |-> $onehot(oldest));

  a_load_queued :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> pending_q[cur_org_q]);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !mnt_regs_busy |-> (mnt_slc_req_valid == '0));

  // Register window
  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_regs_acc_ready);

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_mnt_acc_valid && !regs_mnt_acc.write && mnt_regs_acc_err |-> (mnt_regs_acc_rdata == '0));

  a_refused_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_mnt_acc_valid && regs_mnt_acc.write && sw_busy && (is_cmd_addr || is_range_addr) |->
      mnt_regs_acc_err);

  a_refused_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && regs_mnt_acc_valid && regs_mnt_acc.write && mnt_regs_acc_err |=>
      $stable(
      sw_op_q
  ) && $stable(
      sw_scope_q
  ) && $stable(
      sw_part_q
  ) && $stable(
      sw_start_q
  ) && $stable(
      sw_end_q
  ) && !$rose(
      pending_q[NUM_MNT_ORG]
  ));

  a_sw_fields_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && sw_busy |=> $stable(
      sw_op_q
  ) && $stable(
      sw_scope_q
  ) && $stable(
      sw_part_q
  ) && $stable(
      sw_start_q
  ) && $stable(
      sw_end_q
  ));

  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
    mnt_slc_req_valid[0] && !slc_mnt_req_ready[0]);

  c_sw_done :
  cover property (@(posedge clk) disable iff (!rst_n) mnt_regs_done);

  // cover points

  // Each op by line range and by partition, counted when the command loads
  c_maint_clean_by_range :
  cover property (@(posedge clk) disable iff (!rst_n)
    load && (load_cmd.op == MNT_CLEAN) && load_cmd.by_range);

  c_maint_clean_by_partition :
  cover property (@(posedge clk) disable iff (!rst_n)
    load && (load_cmd.op == MNT_CLEAN) && !load_cmd.by_range);

  c_maint_invalidate_by_range :
  cover property (@(posedge clk) disable iff (!rst_n)
    load && (load_cmd.op == MNT_INVAL) && load_cmd.by_range);

  c_maint_invalidate_by_partition :
  cover property (@(posedge clk) disable iff (!rst_n)
    load && (load_cmd.op == MNT_INVAL) && !load_cmd.by_range);

  c_maint_clean_invalidate_by_range :
  cover property (@(posedge clk) disable iff (!rst_n)
    load && (load_cmd.op == MNT_CLEAN_INVAL) && load_cmd.by_range);

  c_maint_clean_invalidate_by_partition :
  cover property (@(posedge clk) disable iff (!rst_n)
    load && (load_cmd.op == MNT_CLEAN_INVAL) && !load_cmd.by_range);

  c_maint_zero_by_range :
  cover property (@(posedge clk) disable iff (!rst_n)
    load && (load_cmd.op == MNT_ZERO) && load_cmd.by_range);

  c_maint_zero_by_partition :
  cover property (@(posedge clk) disable iff (!rst_n)
    load && (load_cmd.op == MNT_ZERO) && !load_cmd.by_range);

endmodule

bind frb_maint frb_maint_chk u_frb_maint_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .top_mnt_en        (top_mnt_en),
    .org_mnt_cmd_valid (org_mnt_cmd_valid),
    .mnt_org_cmd_ready (mnt_org_cmd_ready),
    .org_mnt_cmd       (org_mnt_cmd),
    .mnt_org_cmd_done  (mnt_org_cmd_done),
    .mnt_slc_req_valid (mnt_slc_req_valid),
    .slc_mnt_req_ready (slc_mnt_req_ready),
    .mnt_slc_req_flit  (mnt_slc_req_flit),
    .slc_mnt_rsp_valid (slc_mnt_rsp_valid),
    .slc_mnt_rsp       (slc_mnt_rsp),
    .slc_mnt_wbb_busy  (slc_mnt_wbb_busy),
    .regs_mnt_acc_valid(regs_mnt_acc_valid),
    .regs_mnt_acc      (regs_mnt_acc),
    .mnt_regs_acc_ready(mnt_regs_acc_ready),
    .mnt_regs_acc_rdata(mnt_regs_acc_rdata),
    .mnt_regs_acc_err  (mnt_regs_acc_err),
    .mnt_regs_busy     (mnt_regs_busy),
    .mnt_regs_done     (mnt_regs_done),
    .pending_q         (pending_q),
    .oldest            (oldest),
    .cur_org_q         (cur_org_q),
    .load              (load),
    .ctrl_idle         (state_q == C_IDLE),
    .load_walk         (load_walk),
    .cur_op_q          (cur_op_q),
    .cur_part_q        (cur_part_q),
    .sw_busy           (sw_busy),
    .sw_op_q           (sw_op_q),
    .sw_scope_q        (sw_scope_q),
    .sw_part_q         (sw_part_q),
    .sw_start_q        (sw_start_q),
    .sw_end_q          (sw_end_q),
    .load_cmd          (src_cmd)
);
