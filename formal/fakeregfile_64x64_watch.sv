// Watched-row model of fakeregfile_64x64

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  // One row keeps its data, and every other row reads as any value. The
  // undriven words are left free by the proof flow in every cycle, and the
  // watched row is a flop that only holds its start value.
  logic [ 5:0] watch_row;
  logic [63:0] other_data;
  logic [63:0] stale_data;
  logic [63:0] watch_data;
  logic [63:0] read_q;
  logic        read_fresh_q;

  // Write the masked bits
  always_ff @(posedge wclk) begin
    watch_row <= watch_row;
    if (wen_in && (waddr_in == watch_row)) begin
      watch_data <= (watch_data & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read old data
  always_ff @(posedge rclk) begin
    read_fresh_q <= ren_in;
    if (ren_in) begin
      read_q <= (raddr_in == watch_row) ? watch_data : other_data;
    end
  end

  // Show the read word for one cycle only
  assign rdata_out = read_fresh_q ? read_q : stale_data;

endmodule
