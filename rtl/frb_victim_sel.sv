// Victim way selection

module frb_victim_sel
  import frb_pkg::*;
(
    input  logic [NUM_WAYS-1:0] allowed,
    input  logic [NUM_WAYS-1:0] way_valid,
    input  logic [NUM_WAYS-2:0] plru,
    output logic                victim_valid,
    output logic [   WAY_W-1:0] victim_way
);

  logic [NUM_WAYS-1:0] invalid_allowed;
  logic [   WAY_W-1:0] lowest_invalid;
  logic [   WAY_W-1:0] plru_way;

  assign invalid_allowed = allowed & ~way_valid;
  assign victim_valid    = (allowed != '0);

  // Lowest invalid allowed way
  always_comb begin
    lowest_invalid = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (invalid_allowed[w]) begin
        lowest_invalid = WAY_W'(w);
      end
    end
  end

  // Walk the tree, turning away from a subtree with no allowed way
  always_comb begin
    logic [WAY_W-1:0] prefix;
    int               node;
    logic             left_any;
    logic             right_any;
    logic             go_right;
    prefix = '0;
    node   = 0;
    for (int level = 0; level < WAY_W; level++) begin
      left_any  = 1'b0;
      right_any = 1'b0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        if ((WAY_W'(w) >> (WAY_W - level)) == (prefix >> (WAY_W - level))) begin
          if (w[WAY_W-1-level]) begin
            right_any = right_any | allowed[w];
          end else begin
            left_any = left_any | allowed[w];
          end
        end
      end
      go_right = plru[node] ? (right_any || !left_any) : !left_any;
      prefix[WAY_W-1-level] = go_right;
      node = 2 * node + 1 + int'(go_right);
    end
    plru_way = prefix;
  end

  assign victim_way = (invalid_allowed != '0) ? lowest_invalid : plru_way;

endmodule
