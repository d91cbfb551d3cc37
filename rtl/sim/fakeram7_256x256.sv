// Simulation model of fakeram7_256x256

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem           [256];
  logic [255:0] read_q;
  logic         read_fresh_q;
  logic         unknown_probe;

  // Write, or read old data
  always_ff @(posedge clk) begin
    read_fresh_q <= ce_in && !we_in;
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      read_q <= mem[addr_in];
    end
  end

  // Show the read word for one cycle only. The Liberty file does not promise
  // that the output holds after a cycle without a read, or what it shows
  // after a write, so the model inverts the word then. The unknown XORed with
  // itself stays unknown in four-state simulation and is zero in two-state
  // simulation, so the output is unknown in the first and inverted in the
  // second.
  assign unknown_probe = 1'bx;
  assign rd_out = read_fresh_q ? read_q : ~read_q ^ {256{unknown_probe ^ unknown_probe}};

endmodule
