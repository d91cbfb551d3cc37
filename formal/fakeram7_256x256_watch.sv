// Watched-row model of fakeram7_256x256

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  // One row keeps its data, and every other row reads as any value. The
  // undriven words are left free by the proof flow in every cycle, and the
  // watched row is a flop that only holds its start value.
  logic [  7:0] watch_row;
  logic [255:0] other_data;
  logic [255:0] stale_data;
  logic [255:0] watch_data;
  logic [255:0] read_q;
  logic         read_fresh_q;

  // Write, or read old data
  always_ff @(posedge clk) begin
    watch_row    <= watch_row;
    read_fresh_q <= ce_in && !we_in;
    if (ce_in && we_in && (addr_in == watch_row)) begin
      watch_data <= wd_in;
    end
    if (ce_in && !we_in) begin
      read_q <= (addr_in == watch_row) ? watch_data : other_data;
    end
  end

  // Show the read word for one cycle only
  assign rd_out = read_fresh_q ? read_q : stale_data;

endmodule
