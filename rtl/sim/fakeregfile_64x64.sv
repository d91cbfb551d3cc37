// Simulation model of fakeregfile_64x64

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

  logic [63:0] mem           [64];
  logic [63:0] read_q;
  logic        read_fresh_q;
  logic        unknown_probe;

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read old data
  always_ff @(posedge rclk) begin
    read_fresh_q <= ren_in;
    if (ren_in) begin
      read_q <= mem[raddr_in];
    end
  end

  // Show the read word for one cycle only. The Liberty file does not promise
  // that the output holds after a cycle without a read, so the model inverts
  // the word then. The unknown XORed with itself stays unknown in four-state
  // simulation and is zero in two-state simulation, so the output is unknown
  // in the first and inverted in the second.
  assign unknown_probe = 1'bx;
  assign rdata_out = read_fresh_q ? read_q : ~read_q ^ {64{unknown_probe ^ unknown_probe}};

endmodule
