// Coalescing buffer hazard reference

module frb_cb_hazard_ref
  import frb_pkg::*;
(
    // Tag side of the entries
    input logic [CB_ENTRIES-1:0]                valid,
    input logic [CB_ENTRIES-1:0][SET_W_MAX-1:0] set,
    input logic [CB_ENTRIES-1:0][    WAY_W-1:0] way,

    // Data side of the entries
    input logic [CB_ENTRIES-1:0]                data_dirty,
    input logic [CB_ENTRIES-1:0][SET_W_MAX-1:0] data_set,
    input logic [CB_ENTRIES-1:0][    WAY_W-1:0] data_way,

    // Array read in the first data-stage cycle
    input logic                 read,
    input logic [SET_W_MAX-1:0] read_set,
    input logic [    WAY_W-1:0] read_way,

    output logic duplicate,
    output logic stale_read
);

  // Find one line in two entries, and an array read of a line that a dirty entry holds
  always_comb begin
    duplicate  = 1'b0;
    stale_read = 1'b0;
    for (int e = 0; e < CB_ENTRIES; e++) begin
      for (int f = e + 1; f < CB_ENTRIES; f++) begin
        if (valid[e] && valid[f] && (set[e] == set[f]) && (way[e] == way[f])) begin
          duplicate = 1'b1;
        end
      end
      if (read && data_dirty[e] && (data_set[e] == read_set) && (data_way[e] == read_way)) begin
        stale_read = 1'b1;
      end
    end
  end

endmodule
