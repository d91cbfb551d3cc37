// Write-back buffer proof

module frb_fv_wbb
  import frb_pkg::*;
#(
    // Line addresses take 2**FV_LA_W values; their upper bits are zero
    parameter int FV_LA_W = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 tp_wbb_alloc_valid,
    input logic    [FV_LA_W-1:0] alloc_la_low,
    input logic                 da_wbb_line_valid,
    input logic    [  WBB_W-1:0] da_wbb_line_id,
    input logic    [ LINE_W-1:0] da_wbb_line_data,
    input logic                 mif_wbb_aw_ready,
    input logic                 mif_wbb_w_ready,
    input logic                 mif_wbb_b_valid,
    input wb_rsp_t              mif_wbb_b
);

  logic [     LA_W-1:0] tp_wbb_alloc_la;
  logic [     LA_W-1:0] mshr_wbb_lookup_la;
  logic                 wbb_tp_has_free;
  logic [    WBB_W-1:0] wbb_tp_alloc_id;
  logic                 wbb_tp_freed;
  logic                 wbb_da_line_ready;
  logic                 wbb_mshr_lookup_hit;
  logic                 wbb_mif_aw_valid;
  wb_req_t              wbb_mif_aw;
  logic                 wbb_mif_w_valid;
  wb_beat_t             wbb_mif_w;
  logic [  NUM_WBB-1:0] wbb_busy;
  logic                 wbb_evt_wb;
  logic                 wbb_evt_wb_err;

  // The MSHR lookup is not checked here
  assign tp_wbb_alloc_la    = LA_W'(alloc_la_low);
  assign mshr_wbb_lookup_la = '0;

  frb_wbb dut (.*);

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  // Own record of every entry: line, age and progress
  logic [NUM_WBB-1:0] used_q;
  logic [NUM_WBB-1:0] lined_q;
  logic [NUM_WBB-1:0] aw_sent_q;
  logic [NUM_WBB-1:0][   LA_W-1:0] la_q;
  logic [NUM_WBB-1:0][NUM_WBB-1:0] older_q;
  logic [NUM_WBB-1:0] busy_prev_q;
  logic [NUM_WBB-1:0] b_prev_q;
  logic [NUM_WBB-1:0] b_vec;
  logic [NUM_WBB-1:0] older_same_line;
  logic               aw_fire;
  logic               line_fire;

  assign aw_fire   = wbb_mif_aw_valid && mif_wbb_aw_ready;
  assign line_fire = da_wbb_line_valid && wbb_da_line_ready;

  always_comb begin
    for (int e = 0; e < NUM_WBB; e++) begin
      b_vec[e] = mif_wbb_b_valid && (mif_wbb_b.id == WBB_W'(e));
      older_same_line[e] = older_q[wbb_mif_aw.id][e] && (la_q[e] == la_q[wbb_mif_aw.id]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q      <= '0;
      lined_q     <= '0;
      aw_sent_q   <= '0;
      busy_prev_q <= '0;
      b_prev_q    <= '0;
      for (int e = 0; e < NUM_WBB; e++) begin
        older_q[e] <= '0;
      end
    end else begin
      busy_prev_q <= wbb_busy;
      b_prev_q    <= b_vec;
      for (int e = 0; e < NUM_WBB; e++) begin
        older_q[e] <= older_q[e] & ~b_vec;
      end
      if (tp_wbb_alloc_valid) begin
        used_q[wbb_tp_alloc_id]    <= 1'b1;
        lined_q[wbb_tp_alloc_id]   <= 1'b0;
        aw_sent_q[wbb_tp_alloc_id] <= 1'b0;
        older_q[wbb_tp_alloc_id]   <= used_q & ~b_vec;
      end
      if (line_fire) begin
        lined_q[da_wbb_line_id] <= 1'b1;
      end
      if (aw_fire) begin
        aw_sent_q[wbb_mif_aw.id] <= 1'b1;
      end
      if (mif_wbb_b_valid) begin
        used_q[mif_wbb_b.id] <= 1'b0;
      end
    end
  end

  // Line addresses need no reset
  always_ff @(posedge clk) begin
    if (tp_wbb_alloc_valid) begin
      la_q[wbb_tp_alloc_id] <= tp_wbb_alloc_la;
    end
  end

  // Environment
  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);
  // Allocate only while an entry is free
  always_comb assume (!tp_wbb_alloc_valid || wbb_tp_has_free);
  // One line per entry, after its allocation
  always_comb assume (!da_wbb_line_valid || (used_q[da_wbb_line_id] && !lined_q[da_wbb_line_id]));
  // One B per AW, after it
  always_comb assume (!mif_wbb_b_valid || (used_q[mif_wbb_b.id] && aw_sent_q[mif_wbb_b.id]));

  // Exclusive ownership: a new line gets a free entry
  always @(posedge clk) if (rst_n) assert property (!tp_wbb_alloc_valid || !wbb_busy[wbb_tp_alloc_id]);
  // Ordering: no AW while an older entry of its line is still in use
  always @(posedge clk) if (rst_n) assert property (!wbb_mif_aw_valid || (older_same_line == '0));
  // Nothing duplicated: one AW per allocation, once its line is in
  always @(posedge clk) if (rst_n) assert property (!wbb_mif_aw_valid ||
      (used_q[wbb_mif_aw.id] && lined_q[wbb_mif_aw.id] && !aw_sent_q[wbb_mif_aw.id]
       && (wbb_mif_aw.la == la_q[wbb_mif_aw.id])));
  // Nothing lost: the unit's entries in use are exactly those allocated and not yet freed
  always @(posedge clk) if (rst_n) assert property (wbb_busy == used_q);
  // Each B frees its entry, and an entry is freed by its B only
  always @(posedge clk) if (rst_n) assert property ((busy_prev_q & ~wbb_busy) == b_prev_q);

endmodule
