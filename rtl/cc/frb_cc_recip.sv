// Rate reciprocal

module frb_cc_recip
  import frb_cc_pkg::*;
(
    input  logic [     RATE_W-1:0] rate,
    output logic [    RECIP_W-1:0] recip,
    output logic [RECIP_EXP_W-1:0] recip_exp
);

  localparam int ENTRIES = 256;
  localparam int INDEX_W = 8;
  localparam int TOP = RATE_W - 1;

  typedef logic [ENTRIES-1:0][RECIP_W-1:0] recip_table_t;

  // Build the table at elaboration, so the function carries no coverage points
  /* verilator coverage_off */
  function automatic recip_table_t build_table();
    recip_table_t table_value;
    for (int k = 0; k < ENTRIES; k++) begin
      table_value[k] = recip_entry(k);
    end
    return table_value;
  endfunction
  /* verilator coverage_on */

  localparam recip_table_t RECIP_TABLE = build_table();

  logic [ RATE_W-1:0] shift_16;
  logic [ RATE_W-1:0] shift_8;
  logic [ RATE_W-1:0] shift_4;
  logic [ RATE_W-1:0] shift_2;
  // Only the eight bits below the leading one index the table
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ RATE_W-1:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        4:0] leading_zeros;
  logic [INDEX_W-1:0] index;

  // Normalize so that the leading one lands on the top bit
  assign leading_zeros[4] = (rate[TOP-:16] == '0);
  assign shift_16 = leading_zeros[4] ? (rate << 16) : rate;
  assign leading_zeros[3] = (shift_16[TOP-:8] == '0);
  assign shift_8 = leading_zeros[3] ? (shift_16 << 8) : shift_16;
  assign leading_zeros[2] = (shift_8[TOP-:4] == '0);
  assign shift_4 = leading_zeros[2] ? (shift_8 << 4) : shift_8;
  assign leading_zeros[1] = (shift_4[TOP-:2] == '0);
  assign shift_2 = leading_zeros[1] ? (shift_4 << 2) : shift_4;
  assign leading_zeros[0] = !shift_2[TOP];
  assign normalized = leading_zeros[0] ? (shift_2 << 1) : shift_2;

  // Look up the eight bits below the leading one
  assign index = normalized[TOP-1-:INDEX_W];

  assign recip = (rate == '0) ? '0 : RECIP_TABLE[index];
  assign recip_exp = (rate == '0) ? '0 : RECIP_EXP_W'(TOP) - leading_zeros;

endmodule
