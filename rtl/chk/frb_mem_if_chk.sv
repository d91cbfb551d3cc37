// Memory interface checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_mem_if_chk
  import frb_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic      [NUM_SLICES-1:0] slc_mif_ar_valid,
    input logic      [NUM_SLICES-1:0] mif_slc_ar_ready,
    input fill_req_t [NUM_SLICES-1:0] slc_mif_ar,
    input logic      [NUM_SLICES-1:0] slc_mif_aw_valid,
    input logic      [NUM_SLICES-1:0] mif_slc_aw_ready,
    input wb_req_t   [NUM_SLICES-1:0] slc_mif_aw,
    input logic      [NUM_SLICES-1:0] slc_mif_w_valid,
    input logic      [NUM_SLICES-1:0] mif_slc_w_ready,
    input logic                       mif_axi_aw_valid,
    input logic                       axi_mif_aw_ready,
    input maxi_a_t                    mif_axi_aw,
    input logic                       mif_axi_w_valid,
    input logic                       axi_mif_w_ready,
    input axi_w_t                     mif_axi_w,
    input logic                       axi_mif_b_valid,
    input logic                       mif_axi_b_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the IDs and last flags of the responses are checked
    input maxi_b_t                    axi_mif_b,
    input logic                       mif_axi_ar_valid,
    input logic                       axi_mif_ar_ready,
    input maxi_a_t                    mif_axi_ar,
    input logic                       axi_mif_r_valid,
    input logic                       mif_axi_r_ready,
    input maxi_r_t                    axi_mif_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       w_owner_push_ready
);

  localparam int NUM_IDS = 1 << MEM_ID_W;
  localparam int CNT_W = 16;

  logic [NUM_IDS-1:0] rd_open_q;
  logic [NUM_IDS-1:0] wr_open_q;
  logic [  CNT_W-1:0] aw_sent_q;
  logic [  CNT_W-1:0] w_done_q;
  logic               w_second_q;
  logic               ar_fire;
  logic               aw_fire;
  logic               w_fire;
  logic               r_fire;
  logic               b_fire;

  assign ar_fire = mif_axi_ar_valid && axi_mif_ar_ready;
  assign aw_fire = mif_axi_aw_valid && axi_mif_aw_ready;
  assign w_fire  = mif_axi_w_valid && axi_mif_w_ready;
  assign r_fire  = axi_mif_r_valid && mif_axi_r_ready;
  assign b_fire  = axi_mif_b_valid && mif_axi_b_ready;

  // Track open IDs, AW bursts sent and W bursts finished
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open_q  <= '0;
      wr_open_q  <= '0;
      aw_sent_q  <= '0;
      w_done_q   <= '0;
      w_second_q <= 1'b0;
    end else begin
      if (ar_fire) begin
        rd_open_q[mif_axi_ar.id] <= 1'b1;
      end
      if (r_fire && axi_mif_r.last) begin
        rd_open_q[axi_mif_r.id] <= 1'b0;
      end
      if (aw_fire) begin
        wr_open_q[mif_axi_aw.id] <= 1'b1;
        aw_sent_q <= aw_sent_q + 1'b1;
      end
      if (b_fire) begin
        wr_open_q[axi_mif_b.id] <= 1'b0;
      end
      if (w_fire) begin
        w_second_q <= !w_second_q;
        if (mif_axi_w.last) begin
          w_done_q <= w_done_q + 1'b1;
        end
      end
    end
  end

  // Hold AXI requests until taken
  property stable_until_ready(logic valid, logic ready, logic [$bits(
maxi_a_t
)-1:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  assert_ar_stable :
  assert property (stable_until_ready(mif_axi_ar_valid, axi_mif_ar_ready, mif_axi_ar));
  assert_aw_stable :
  assert property (stable_until_ready(mif_axi_aw_valid, axi_mif_aw_ready, mif_axi_aw));
  assert_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mif_axi_w_valid && !axi_mif_w_ready |=> mif_axi_w_valid && $stable(
      mif_axi_w
  ));

  // Send a line in two beats, W after its AW
  assert_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    mif_axi_ar_valid |-> mif_axi_ar.len == AXI_LEN_W'(HALVES - 1) && mif_axi_ar.burst == BURST_INCR
        && mif_axi_ar.addr[LINE_OFF_W-1:0] == '0);
  assert_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    mif_axi_aw_valid |-> mif_axi_aw.len == AXI_LEN_W'(HALVES - 1) && mif_axi_aw.burst == BURST_INCR
        && mif_axi_aw.addr[LINE_OFF_W-1:0] == '0 && mif_axi_aw.id[MEM_ID_W-1] == 1'b0);
  assert_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) mif_axi_w_valid |-> aw_sent_q != w_done_q);
  assert_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> mif_axi_w.last == w_second_q);
  assert_w_full_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) mif_axi_w_valid |-> mif_axi_w.strb == '1);

  // Reuse no ID before its response, and see no response without a request
  assert_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !rd_open_q[mif_axi_ar.id]);
  assert_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !wr_open_q[mif_axi_aw.id]);
  assert_r_id_open :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> rd_open_q[axi_mif_r.id]);
  assert_b_id_open :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> wr_open_q[axi_mif_b.id]);

  // Record the owner of every AW sent
  assert_w_owner_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> w_owner_push_ready);

  // Take fills and write responses exactly while out of reset
  assert_r_ready :
  assert property (@(posedge clk) !$isunknown(
      rst_n
  ) |-> (mif_axi_r_ready == rst_n) && (mif_axi_b_ready == rst_n));

  // Slices hold their requests until taken
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    assert_slice_ar_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      slc_mif_ar_valid[slice] && !mif_slc_ar_ready[slice]
        |=> slc_mif_ar_valid[slice] && $stable(
        slc_mif_ar[slice]
    ));
    assert_slice_aw_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      slc_mif_aw_valid[slice] && !mif_slc_aw_ready[slice]
        |=> slc_mif_aw_valid[slice] && $stable(
        slc_mif_aw[slice]
    ));
    assert_slice_w_taken_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      mif_slc_w_ready[slice] |-> slc_mif_w_valid[slice]);
  end

  // cover points

  logic                r_open_q;
  logic [MEM_ID_W-1:0] r_id_q;

  // Remember the burst of the last beat and whether it ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_open_q <= 1'b0;
      r_id_q   <= '0;
    end else if (r_fire) begin
      r_open_q <= !axi_mif_r.last;
      r_id_q   <= axi_mif_r.id;
    end
  end

  c_mem_r_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_fire && r_open_q && (axi_mif_r.id != r_id_q));

endmodule

bind frb_mem_if frb_mem_if_chk u_frb_mem_if_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .slc_mif_ar_valid  (slc_mif_ar_valid),
    .mif_slc_ar_ready  (mif_slc_ar_ready),
    .slc_mif_ar        (slc_mif_ar),
    .slc_mif_aw_valid  (slc_mif_aw_valid),
    .mif_slc_aw_ready  (mif_slc_aw_ready),
    .slc_mif_aw        (slc_mif_aw),
    .slc_mif_w_valid   (slc_mif_w_valid),
    .mif_slc_w_ready   (mif_slc_w_ready),
    .mif_axi_aw_valid  (mif_axi_aw_valid),
    .axi_mif_aw_ready  (axi_mif_aw_ready),
    .mif_axi_aw        (mif_axi_aw),
    .mif_axi_w_valid   (mif_axi_w_valid),
    .axi_mif_w_ready   (axi_mif_w_ready),
    .mif_axi_w         (mif_axi_w),
    .axi_mif_b_valid   (axi_mif_b_valid),
    .mif_axi_b_ready   (mif_axi_b_ready),
    .axi_mif_b         (axi_mif_b),
    .mif_axi_ar_valid  (mif_axi_ar_valid),
    .axi_mif_ar_ready  (axi_mif_ar_ready),
    .mif_axi_ar        (mif_axi_ar),
    .axi_mif_r_valid   (axi_mif_r_valid),
    .mif_axi_r_ready   (mif_axi_r_ready),
    .axi_mif_r         (axi_mif_r),
    .w_owner_push_ready(w_owner_push_ready)
);
