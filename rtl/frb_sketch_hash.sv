// Sketch H3 hash and sign parity

module frb_sketch_hash
  import frb_pkg::*;
#(
    localparam int ROWS = NUM_SLICES,
    localparam int FLOW_W = 32,
    localparam int INDEX_W = 12,
    localparam int LOAD_W = 64,
    localparam int ROW_ADDR_W = 5
) (
    input logic clk,

    // Seed load from the configuration RAM, one 64-bit RAM row a cycle
    input logic                  slot_hash_load_valid,
    input logic [ROW_ADDR_W-1:0] slot_hash_load_row,
    input logic [    LOAD_W-1:0] slot_hash_load_data,

    // Flow of the digest leaving the input stage
    input  logic [FLOW_W-1:0]              pipe_hash_flow,
    output logic [  ROWS-1:0][INDEX_W-1:0] hash_pipe_index,
    output logic [  ROWS-1:0]              hash_pipe_negate
);

  localparam int MATRIX_W = FLOW_W * INDEX_W;
  localparam int MATRIX_SEGMENTS = ROWS * MATRIX_W / LOAD_W;
  localparam int SEED_SEGMENTS = ROWS * FLOW_W / LOAD_W;
  // RAM rows 2 and 3 hold SIGN_SEED0 to 3 and rows 8 to 31 the H3 words
  localparam int SEED_FIRST_ROW = 2;
  localparam int MATRIX_FIRST_ROW = 8;

  logic [MATRIX_SEGMENTS-1:0][LOAD_W-1:0] matrix_q;
  logic [SEED_SEGMENTS-1:0][LOAD_W-1:0] seed_q;
  logic [ROWS-1:0][FLOW_W-1:0][INDEX_W-1:0] matrix;
  logic [ROWS-1:0][FLOW_W-1:0] seed;

  // Load the active slot's seeds; they are data and need no reset
  for (genvar segment = 0; segment < MATRIX_SEGMENTS; segment++) begin : g_matrix
    always_ff @(posedge clk) begin
      if (slot_hash_load_valid &&
          (slot_hash_load_row == ROW_ADDR_W'(MATRIX_FIRST_ROW + segment))) begin
        matrix_q[segment] <= slot_hash_load_data;
      end
    end
  end

  for (genvar segment = 0; segment < SEED_SEGMENTS; segment++) begin : g_seed
    always_ff @(posedge clk) begin
      if (slot_hash_load_valid &&
          (slot_hash_load_row == ROW_ADDR_W'(SEED_FIRST_ROW + segment))) begin
        seed_q[segment] <= slot_hash_load_data;
      end
    end
  end

  assign matrix = matrix_q;
  assign seed   = seed_q;

  // XOR the entries of the set flow bits, and take the sign parity
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      hash_pipe_index[row] = '0;
      for (int bit_index = 0; bit_index < FLOW_W; bit_index++) begin
        hash_pipe_index[row] ^= matrix[row][bit_index] & {INDEX_W{pipe_hash_flow[bit_index]}};
      end
      hash_pipe_negate[row] = ^(pipe_hash_flow & seed[row]);
    end
  end

endmodule
