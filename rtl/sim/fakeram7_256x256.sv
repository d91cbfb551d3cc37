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
  // after a write, so the model drives unknowns then, or the inverted word
  // where the simulator has two states.
  assign unknown_probe = 1'bx;
  // Synthesis and formal tools take the two-state word, as they have no unknowns
`ifdef SYNTHESIS
  assign rd_out = read_fresh_q ? read_q : ~read_q;
`else
  assign rd_out = read_fresh_q ? read_q : ($isunknown(unknown_probe) ? 'x : ~read_q);
`endif

endmodule
