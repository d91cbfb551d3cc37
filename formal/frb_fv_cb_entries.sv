// Coalescing buffer entry proof

module frb_fv_cb_entries
  import frb_pkg::*;
#(
    // Sets and ways take 2**FV_SET_W and 2**FV_WAY_W values; their upper bits are zero
    parameter int FV_SET_W = 2,
    parameter int FV_WAY_W = 2
) (
    input logic clk,
    input logic rst_n,

    // T1 op entering T2, and a data stage that holds the pipeline
    input logic                t1_valid,
    input logic [FV_SET_W-1:0] t1_set_low,
    input logic                stall,

    // T2 changes to the buffer and their way
    input logic                t2_take,
    input logic                t2_touch,
    input logic                t2_free,
    input logic [FV_WAY_W-1:0] t2_way_low,

    // Data side, which the tag side never reads
    input logic [     CB_W-1:0] da_cb_d2_idx,
    input logic                 da_cb_d2_write,
    input logic                 da_cb_d2_take,
    input logic                 da_cb_d2_clean,
    input logic [SET_W_MAX-1:0] da_cb_d2_set,
    input logic [    WAY_W-1:0] da_cb_d2_way,
    input logic [   LINE_W-1:0] da_cb_d2_line
);

  logic [ SET_W_MAX-1:0]                tp_cb_t1_set;
  logic [CB_ENTRIES-1:0]                cb_tp_t1_set_match;
  logic [CB_ENTRIES-1:0]                cb_tp_valid;
  logic [CB_ENTRIES-1:0][    WAY_W-1:0] cb_tp_way;
  logic [CB_ENTRIES-1:0][SET_W_MAX-1:0] cb_tp_set;
  logic [      CB_W-1:0]                cb_tp_take_idx;
  logic [ SET_W_MAX-1:0]                tp_cb_t2_set;
  logic [     WAY_W-1:0]                tp_cb_t2_way;
  logic [      CB_W-1:0]                tp_cb_t2_touch_idx;
  logic [      CB_W-1:0]                tp_cb_t2_free_idx;
  logic [    LINE_W-1:0]                cb_da_d2_line;
  logic                                 cb_da_d2_dirty;
  logic [ SET_W_MAX-1:0]                cb_da_d2_set;
  logic [     WAY_W-1:0]                cb_da_d2_way;
  logic [    LINE_W-1:0]                cb_da_d2_result;

  frb_atomic_unit dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tp_cb_t1_set        (tp_cb_t1_set),
      .cb_tp_t1_set_match  (cb_tp_t1_set_match),
      .cb_tp_valid         (cb_tp_valid),
      .cb_tp_way           (cb_tp_way),
      .cb_tp_set           (cb_tp_set),
      .cb_tp_take_idx      (cb_tp_take_idx),
      .tp_cb_t2_touch_valid(t2_touch),
      .tp_cb_t2_touch_idx  (tp_cb_t2_touch_idx),
      .tp_cb_t2_take_valid (t2_take),
      .tp_cb_t2_set        (tp_cb_t2_set),
      .tp_cb_t2_way        (tp_cb_t2_way),
      .tp_cb_t2_free_valid (t2_free),
      .tp_cb_t2_free_idx   (tp_cb_t2_free_idx),
      .da_cb_d2_idx        (da_cb_d2_idx),
      .cb_da_d2_line       (cb_da_d2_line),
      .cb_da_d2_dirty      (cb_da_d2_dirty),
      .cb_da_d2_set        (cb_da_d2_set),
      .cb_da_d2_way        (cb_da_d2_way),
      .da_cb_d2_write      (da_cb_d2_write),
      .da_cb_d2_take       (da_cb_d2_take),
      .da_cb_d2_clean      (da_cb_d2_clean),
      .da_cb_d2_set        (da_cb_d2_set),
      .da_cb_d2_way        (da_cb_d2_way),
      .da_cb_d2_line       (da_cb_d2_line),
      .da_cb_d2_alu_valid  (1'b0),
      .da_cb_d2_kind       (OP_READ),
      .da_cb_d2_arg        ('0),
      .da_cb_d2_base       ('0),
      .da_cb_d2_operand    ('0),
      .cb_da_d2_result     (cb_da_d2_result),
      .da_cb_d1_read       (1'b0),
      .da_cb_d1_set        ('0),
      .da_cb_d1_way        ('0)
  );

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  // T2 holds the set and the buffer match that T1 registered, as in the tag pipeline
  logic                  t2_valid_q;
  logic                  t2_fire;
  logic [ SET_W_MAX-1:0] t2_set_q;
  logic [CB_ENTRIES-1:0] t2_cb_set_match_q;
  logic [     WAY_W-1:0] t2_way;

  assign tp_cb_t1_set = SET_W_MAX'(t1_set_low);
  assign t2_fire      = t2_valid_q && !stall;
  assign t2_way       = WAY_W'(t2_way_low);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid_q <= 1'b0;
    end else if (!stall) begin
      t2_valid_q <= t1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      t2_set_q          <= tp_cb_t1_set;
      t2_cb_set_match_q <= cb_tp_t1_set_match;
    end
  end

  // Buffered ways of the T2 set, from the T1 match and the live entries
  logic [NUM_WAYS-1:0]           cb_ways;
  logic [NUM_WAYS-1:0][CB_W-1:0] cb_way_idx;

  always_comb begin
    cb_ways    = '0;
    cb_way_idx = '0;
    for (int e = 0; e < CB_ENTRIES; e++) begin
      if (t2_cb_set_match_q[e] && cb_tp_valid[e]) begin
        cb_ways[cb_tp_way[e]]    = 1'b1;
        cb_way_idx[cb_tp_way[e]] = CB_W'(e);
      end
    end
  end

  assign tp_cb_t2_set       = t2_set_q;
  assign tp_cb_t2_way       = t2_way;
  assign tp_cb_t2_touch_idx = cb_way_idx[t2_way];
  assign tp_cb_t2_free_idx  = cb_way_idx[t2_way];

  // Environment
  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);

  // T2 changes one entry, and only when it fires
  always_comb assume (t2_fire || !(t2_take || t2_touch || t2_free));
  always_comb assume ((32'(t2_take) + 32'(t2_touch) + 32'(t2_free)) <= 1);

  // An update takes an entry for a way that its view shows unbuffered; a hit
  // touches, and an eviction or invalidation frees, a buffered way
  always_comb assume (!t2_take || !cb_ways[t2_way]);
  always_comb assume (!(t2_touch || t2_free) || cb_ways[t2_way]);

  // Hazards, by the reference shared with the bound checker
  logic duplicate;
  logic stale_read;

  frb_cb_hazard_ref u_hazard_ref (
      .valid     (dut.valid_q),
      .set       (dut.set_q),
      .way       (dut.way_q),
      .data_dirty('0),
      .data_set  ('0),
      .data_way  ('0),
      .read      (1'b0),
      .read_set  ('0),
      .read_way  ('0),
      .duplicate (duplicate),
      .stale_read(stale_read)
  );

  // The match registered for T2 still holds for every live entry
  logic stale_match;

  always_comb begin
    stale_match = 1'b0;
    for (int e = 0; e < CB_ENTRIES; e++) begin
      if (cb_tp_valid[e] && (t2_cb_set_match_q[e] != (cb_tp_set[e] == t2_set_q))) begin
        stale_match = 1'b1;
      end
    end
  end

  always @(posedge clk) if (rst_n) assert property (!t2_valid_q || !stale_match);
  // At most one entry a line
  always @(posedge clk) if (rst_n) assert property (!duplicate);
  // The LRU ranks stay a permutation, so the taken entry is free or the least recently used
  logic [CB_ENTRIES-1:0] rank_seen;

  always_comb begin
    rank_seen = '0;
    for (int e = 0; e < CB_ENTRIES; e++) begin
      rank_seen[dut.rank_q[e]] = 1'b1;
    end
  end

  always @(posedge clk) if (rst_n) assert property (rank_seen == '1);

endmodule
