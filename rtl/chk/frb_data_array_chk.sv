// Data array checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_data_array_chk
  import frb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields under check are read
    input logic                       clk,
    input logic                       rst_n,
    input logic                       tp_da_op_valid,
    input logic                       da_tp_op_ready,
    input dop_t                       tp_da_op,
    input logic                       mshr_da_fill_valid,
    input fill_wr_t                   mshr_da_fill,
    input logic     [LINE_STRB_W-1:0] pool_da_wd_strb,
    input logic                       da_slc_rsp_valid,
    input logic                       slc_da_rsp_ready,
    input rsp_t                       da_slc_rsp,
    input logic                       op_valid_d1,
    input dop_t                       op_d1,
    input logic                       op_valid_d2,
    input dop_t                       op_d2,
    input logic                       write_d2,
    input logic     [            1:0] rsp_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic op_fire;
  logic fill_meets_d1;
  logic fill_meets_d2;

  assign op_fire = tp_da_op_valid && da_tp_op_ready;
  assign fill_meets_d1 = op_valid_d1 && (op_d1.set == mshr_da_fill.set)
      && (op_d1.way == mshr_da_fill.way) && (op_d1.rd_line || op_d1.wr_line);
  assign fill_meets_d2 = op_valid_d2 && (op_d2.set == mshr_da_fill.set)
      && (op_d2.way == mshr_da_fill.way) && (op_d2.rd_line || op_d2.wr_line);

  // Ops from T2 are held until taken
  assert_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tp_da_op_valid && !da_tp_op_ready |=> tp_da_op_valid && $stable(
      tp_da_op
  ));

  // Answer with data or an ack, not both
  assert_op_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire |-> !(tp_da_op.rsp_data && tp_da_op.rsp_ack));

  // A buffered op never reads the macros
  assert_buffered_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) op_fire && tp_da_op.cb_hit |-> !tp_da_op.rd_line);

  // A write that reads neither the macros nor the buffer must write all of it
  assert_blind_write_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_valid_d2 && op_d2.wr_line && op_d2.use_wd && !op_d2.rd_line && !op_d2.cb_hit
      |-> pool_da_wd_strb == '1);

  // A fill never meets an op on its own line, nor a data-stage write
  assert_fill_no_op_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    mshr_da_fill_valid |-> !fill_meets_d1 && !fill_meets_d2);
  assert_fill_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(mshr_da_fill_valid && write_d2));

  // Hold responses until taken, and keep the queue in bounds
  assert_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    da_slc_rsp_valid && !slc_da_rsp_ready |=> da_slc_rsp_valid && $stable(
      da_slc_rsp
  ));
  assert_rsp_count :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_count <= 2'd2);

endmodule

bind frb_data_array frb_data_array_chk u_frb_data_array_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .tp_da_op_valid    (tp_da_op_valid),
    .da_tp_op_ready    (da_tp_op_ready),
    .tp_da_op          (tp_da_op),
    .mshr_da_fill_valid(mshr_da_fill_valid),
    .mshr_da_fill      (mshr_da_fill),
    .pool_da_wd_strb   (pool_da_wd_strb),
    .da_slc_rsp_valid  (da_slc_rsp_valid),
    .slc_da_rsp_ready  (slc_da_rsp_ready),
    .da_slc_rsp        (da_slc_rsp),
    .op_valid_d1       (op_valid_d1),
    .op_d1             (op_d1),
    .op_valid_d2       (op_valid_d2_q),
    .op_d2             (op_d2_q),
    .write_d2          (write_d2),
    .rsp_count         (rsp_count_q)
);
