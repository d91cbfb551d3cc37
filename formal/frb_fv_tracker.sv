// Order tracker read proof

module frb_fv_tracker
  import frb_pkg::*;
#(
    // IDs take 2**FV_ID_W values, visits are offered slots below FV_SLOTS,
    // and data is compared on its low FV_DATA_W bits
    parameter int FV_ID_W   = 1,
    parameter int FV_SLOTS  = 4,
    parameter int FV_DATA_W = 4
) (
    input logic      clk,
    input logic      rst_n,
    input logic      pick,
    input logic      ing_trk_rd_valid,
    input rd_visit_t ing_trk_rd,
    input logic      ing_trk_wr_valid,
    input wr_burst_t ing_trk_wr,
    input logic      ing_trk_wvisit_valid,
    input wr_visit_t ing_trk_wvisit,
    input logic      xbar_trk_rsp_valid,
    input rsp_t      xbar_trk_rsp,
    input logic      axi_trk_r_ready,
    input logic      axi_trk_b_ready
);

  logic                  trk_ing_rd_ready;
  logic   [RD_TAG_W-1:0] trk_ing_rd_slot;
  logic                  trk_ing_wr_ready;
  logic   [WR_TAG_W-1:0] trk_ing_wr_entry;
  logic                  trk_axi_r_valid;
  axi_r_t                trk_axi_r;
  logic                  trk_axi_b_valid;
  axi_b_t                trk_axi_b;

  frb_order_tracker dut (.*);

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  // Halves each slot still waits for from its slice
  logic                            alloc;
  logic                            rsp_data;
  logic [RD_SLOTS-1:0][HALVES-1:0] wanted_q;

  assign alloc    = ing_trk_rd_valid && trk_ing_rd_ready;
  assign rsp_data = xbar_trk_rsp_valid && xbar_trk_rsp.is_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wanted_q <= '0;
    end else begin
      if (rsp_data) begin
        wanted_q[xbar_trk_rsp.rd_tag][xbar_trk_rsp.half] <= 1'b0;
      end
      // An error visit goes to no slice, and an AtomicLoad gets its operand half only
      if (alloc) begin
        wanted_q[trk_ing_rd_slot] <= ing_trk_rd.err ? '0 : '1;
        if (ing_trk_rd.amo) begin
          wanted_q[trk_ing_rd_slot][!ing_trk_rd.offset[LINE_OFF_W-1]] <= 1'b0;
        end
      end
    end
  end

  // Watched visit, by the reference shared with the bound checker
  logic beat_wrong;

  frb_trk_watch_ref #(
      .ID_W   (FV_ID_W),
      .CHECK_W(FV_DATA_W)
  ) u_watch_ref (
      .clk            (clk),
      .rst_n          (rst_n),
      .pick           (pick),
      .alloc          (alloc),
      .alloc_slot     (trk_ing_rd_slot),
      .alloc_id       (ing_trk_rd.id[FV_ID_W-1:0]),
      .alloc_offset   (ing_trk_rd.offset),
      .alloc_size     (ing_trk_rd.size),
      .alloc_wrap_mask(ing_trk_rd.wrap_mask),
      .alloc_beats    (ing_trk_rd.beats),
      .alloc_last     (ing_trk_rd.last),
      .alloc_err      (ing_trk_rd.err),
      .rsp_valid      (rsp_data),
      .rsp_slot       (xbar_trk_rsp.rd_tag),
      .rsp_half       (xbar_trk_rsp.half),
      .rsp_resp       (xbar_trk_rsp.resp),
      .rsp_data       (xbar_trk_rsp.data[FV_DATA_W-1:0]),
      .r_fire         (trk_axi_r_valid && axi_trk_r_ready),
      .r_id           (trk_axi_r.id[FV_ID_W-1:0]),
      .r_resp         (trk_axi_r.resp),
      .r_last         (trk_axi_r.last),
      .r_data         (trk_axi_r.data[FV_DATA_W-1:0]),
      .beat_wrong     (beat_wrong)
  );

  // Environment
  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);

  // Visits use the small IDs and are legal: a wrap mask of 2^k - 1, 1 to 64
  // beats of at most 32 bytes, and an AtomicLoad of one beat
  always_comb assume (!ing_trk_rd_valid || (ing_trk_rd.id < AXI_ID_W'(1 << FV_ID_W)));
  always_comb assume (!ing_trk_rd_valid || (trk_ing_rd_slot < RD_TAG_W'(FV_SLOTS)));
  always_comb
    assume (!ing_trk_rd_valid || ((ing_trk_rd.wrap_mask & (ing_trk_rd.wrap_mask + 1'b1)) == '0));
  always_comb
    assume (!ing_trk_rd_valid || ((ing_trk_rd.beats != '0)
      && (ing_trk_rd.beats <= 7'd64) && (ing_trk_rd.size <= 3'd5)));
  always_comb assume (!(ing_trk_rd_valid && ing_trk_rd.amo) || (ing_trk_rd.beats == 7'd1));

  // The ingress holds a visit until it is taken
  logic      rd_held_q;
  rd_visit_t rd_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_held_q <= 1'b0;
    end else begin
      rd_held_q <= ing_trk_rd_valid && !trk_ing_rd_ready;
    end
  end

  always_ff @(posedge clk) begin
    rd_held <= ing_trk_rd;
  end

  always_comb assume (!rd_held_q || (ing_trk_rd_valid && (ing_trk_rd == rd_held)));

  // Slices answer each wanted half of a slot once
  always_comb assume (!rsp_data || wanted_q[xbar_trk_rsp.rd_tag][xbar_trk_rsp.half]);

  // Write acknowledgements are left out of this proof
  always_comb assume (!xbar_trk_rsp_valid || xbar_trk_rsp.is_data);
  always_comb assume (!ing_trk_wr_valid && !ing_trk_wvisit_valid);

  // Last cycle's R beat, if it was not taken
  logic   r_held_q;
  axi_r_t r_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_held_q <= 1'b0;
    end else begin
      r_held_q <= trk_axi_r_valid && !axi_trk_r_ready;
    end
  end

  always_ff @(posedge clk) begin
    r_held <= trk_axi_r;
  end

  // Per-ID order and nothing lost, duplicated or changed: every beat of the
  // watched visit leaves in its place among the beats of its ID
  always @(posedge clk) if (rst_n) assert property (!beat_wrong);
  // R holds a beat until it is taken
  always @(posedge clk)
    if (rst_n)
      assert property (!r_held_q || (trk_axi_r_valid
      && (trk_axi_r.id == r_held.id) && (trk_axi_r.resp == r_held.resp)
      && (trk_axi_r.last == r_held.last)
      && (trk_axi_r.data[FV_DATA_W-1:0] == r_held.data[FV_DATA_W-1:0])));

endmodule
