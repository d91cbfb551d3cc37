// Coalescing buffer checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_atomic_unit_chk
  import frb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields under check are read
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [CB_ENTRIES-1:0]                 valid_q,
    input logic [CB_ENTRIES-1:0][ SET_W_MAX-1:0] set_q,
    input logic [CB_ENTRIES-1:0][     WAY_W-1:0] way_q,
    input logic [CB_ENTRIES-1:0][      CB_W-1:0] rank_q,
    input logic [CB_ENTRIES-1:0]                 data_dirty_q,
    input logic [CB_ENTRIES-1:0][ SET_W_MAX-1:0] data_set_q,
    input logic [CB_ENTRIES-1:0][     WAY_W-1:0] data_way_q,
    input logic                                  tp_cb_t2_take_valid,
    input logic                                  tp_cb_t2_free_valid,
    input logic                                  tp_cb_t2_touch_valid,
    input logic [      CB_W-1:0]                 take_idx,
    input logic [      CB_W-1:0]                 tp_cb_t2_free_idx,
    input logic [      CB_W-1:0]                 tp_cb_t2_touch_idx,
    input logic                                  da_cb_d2_write,
    input logic                                  da_cb_d2_clean,
    input logic                                  da_cb_d2_alu_valid,
    input op_kind_e                              da_cb_d2_kind,
    input logic [     ARG_W-1:0]                 da_cb_d2_arg,
    input logic                                  da_cb_d1_read,
    input logic [ SET_W_MAX-1:0]                 da_cb_d1_set,
    input logic [     WAY_W-1:0]                 da_cb_d1_way
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic     duplicate;
  logic     stale_read;
  /* verilator lint_off UNUSEDSIGNAL */  // only the mode and size are checked
  amo_arg_t amo_arg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign amo_arg = amo_arg_t'(da_cb_d2_arg);

  // Hazards, by the reference shared with the formal proof
  frb_cb_hazard_ref u_hazard_ref (
      .valid     (valid_q),
      .set       (set_q),
      .way       (way_q),
      .data_dirty(data_dirty_q),
      .data_set  (data_set_q),
      .data_way  (data_way_q),
      .read      (da_cb_d1_read),
      .read_set  (da_cb_d1_set),
      .read_way  (da_cb_d1_way),
      .duplicate (duplicate),
      .stale_read(stale_read)
  );

  // No line in two buffer entries
  assert_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

  // A displaced line is back in the array before any op reads it there
  assert_no_stale_read :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_read);

  // Every LRU rank is held by exactly one entry, so the least recently used one is unique
  logic [CB_ENTRIES-1:0] rank_seen;

  always_comb begin
    rank_seen = '0;
    for (int e = 0; e < CB_ENTRIES; e++) begin
      rank_seen[rank_q[e]] = 1'b1;
    end
  end

  assert_rank_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) rank_seen == '1);

  // T2 takes a free or least recently used entry, and changes one entry a cycle
  assert_take_not_touched :
  assert property (@(posedge clk) disable iff (!rst_n)
    tp_cb_t2_take_valid |-> !tp_cb_t2_free_valid && !tp_cb_t2_touch_valid);
  assert_free_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    tp_cb_t2_free_valid |-> valid_q[tp_cb_t2_free_idx]);
  assert_touch_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    tp_cb_t2_touch_valid |-> valid_q[tp_cb_t2_touch_idx]);

  // An atomic reaches the ALU with a legal mode whose lanes fit in its 2^size bytes
  assert_atomic_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    da_cb_d2_alu_valid && (da_cb_d2_kind == OP_ATOMIC) |->
      (amo_arg.mode.lane_w != 2'd3) && (amo_arg.mode.add_mode != 2'd3) &&
      (amo_arg.size >= amo_arg.mode.lane_w));

  // One ALU result or clean a cycle, into one entry
  assert_one_data_update :
  assert property (@(posedge clk) disable iff (!rst_n) !(da_cb_d2_write && da_cb_d2_clean));

endmodule

bind frb_atomic_unit frb_atomic_unit_chk u_frb_atomic_unit_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .valid_q             (valid_q),
    .set_q               (set_q),
    .way_q               (way_q),
    .rank_q              (rank_q),
    .data_dirty_q        (data_dirty_q),
    .data_set_q          (data_set_q),
    .data_way_q          (data_way_q),
    .tp_cb_t2_take_valid (tp_cb_t2_take_valid),
    .tp_cb_t2_free_valid (tp_cb_t2_free_valid),
    .tp_cb_t2_touch_valid(tp_cb_t2_touch_valid),
    .take_idx            (take_idx),
    .tp_cb_t2_free_idx   (tp_cb_t2_free_idx),
    .tp_cb_t2_touch_idx  (tp_cb_t2_touch_idx),
    .da_cb_d2_write      (da_cb_d2_write),
    .da_cb_d2_clean      (da_cb_d2_clean),
    .da_cb_d2_alu_valid  (da_cb_d2_alu_valid),
    .da_cb_d2_kind       (da_cb_d2_kind),
    .da_cb_d2_arg        (da_cb_d2_arg),
    .da_cb_d1_read       (da_cb_d1_read),
    .da_cb_d1_set        (da_cb_d1_set),
    .da_cb_d1_way        (da_cb_d1_way)
);
