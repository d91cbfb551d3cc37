// Reduction lane ALU unit testbench

module tb_reduce_alu;
  import frb_reduce_pkg::*;

  import "DPI-C" function int reduce_alu_ref(
    input bit [DATA_W-1:0] stored,
    input bit [DATA_W-1:0] payload,
    input int op,
    input int lane,
    output bit [DATA_W-1:0] result
  );

  localparam int NUM_OPS = 6;
  localparam int NUM_LANES = 3;
  localparam int RANDOM_PER_MODE = 4000;
  localparam int MIN_EXAMPLE_CHECKS = 150;
  localparam int MIN_RANDOM_CHECKS = 2 * NUM_OPS * NUM_LANES * RANDOM_PER_MODE;
  localparam int MAX_REPORTS = 20;

  logic  [DATA_W-1:0] stored;
  logic  [DATA_W-1:0] payload;
  op_e                op;
  lane_e              lane;
  logic  [DATA_W-1:0] result;
  logic               saturated;

  frb_reduce_alu u_dut (
      .alu_stored   (stored),
      .alu_payload  (payload),
      .alu_op       (op),
      .alu_lane     (lane),
      .alu_result   (result),
      .alu_saturated(saturated)
  );

  int errors = 0;
  int checks = 0;
  int vectors = 0;
  int clamps = 0;
  string test_name = "random";

  function automatic int lane_bits(input lane_e width);
    return 8 << int'(width);
  endfunction

  function automatic logic [31:0] lane_ones(input int bits);
    return (bits == 32) ? 32'hFFFF_FFFF : (32'd1 << bits) - 1;
  endfunction

  function automatic logic [31:0] get_lane(input logic [DATA_W-1:0] beat, input int bits,
                                           input int index);
    return 32'((beat >> (index * bits)) & DATA_W'(lane_ones(bits)));
  endfunction

  function automatic logic [DATA_W-1:0] put_lane(input logic [DATA_W-1:0] beat, input int bits,
                                                 input int index, input logic [31:0] value);
    logic [DATA_W-1:0] mask;
    mask = DATA_W'(lane_ones(bits)) << (index * bits);
    return (beat & ~mask) | ((DATA_W'(value & lane_ones(bits))) << (index * bits));
  endfunction

  function automatic logic [DATA_W-1:0] fill_lanes(input int bits, input logic [31:0] value);
    logic [DATA_W-1:0] beat;
    beat = '0;
    for (int i = 0; i < DATA_W / bits; i++) begin
      beat = put_lane(beat, bits, i, value);
    end
    return beat;
  endfunction

  // Draw a lane value, mostly at or next to a limit of the lane
  function automatic logic [31:0] draw_lane(input int bits);
    logic [31:0] ones;
    logic [31:0] half;
    logic [31:0] value;
    ones = lane_ones(bits);
    half = ones >> 1;
    case ($urandom_range(
        0, 15
    ))
      0: value = 0;
      1: value = 1;
      2: value = ones;
      3: value = ones - 1;
      4: value = half;
      5: value = half - 1;
      6: value = half + 1;
      7: value = half + 2;
      8: value = ones - 32'($urandom_range(0, 3));
      9: value = half + 32'($urandom_range(0, 255));
      10: value = $urandom() >> (32 - bits + 1);
      default: value = $urandom();
    endcase
    return value & ones;
  endfunction

  // Draw a beat of one style: biased lanes, near-complement pairs or plain random
  function automatic logic [DATA_W-1:0] draw_beat(input int bits);
    logic [DATA_W-1:0] beat;
    beat = '0;
    for (int i = 0; i < DATA_W / bits; i++) begin
      beat = put_lane(beat, bits, i, draw_lane(bits));
    end
    return beat;
  endfunction

  // Halve every lane, so no pair of such beats can clamp
  function automatic logic [DATA_W-1:0] halve_lanes(input logic [DATA_W-1:0] beat, input int bits);
    logic [DATA_W-1:0] half;
    half = '0;
    for (int i = 0; i < DATA_W / bits; i++) begin
      half = put_lane(half, bits, i, get_lane(beat, bits, i) >> 1);
    end
    return half;
  endfunction

  function automatic logic [DATA_W-1:0] random_beat();
    logic [DATA_W-1:0] beat;
    for (int w = 0; w < DATA_W / 32; w++) begin
      beat[w*32+:32] = $urandom();
    end
    return beat;
  endfunction

  // Complement of a beat plus a small offset per lane, so sums land on the limit
  function automatic logic [DATA_W-1:0] near_complement(input logic [DATA_W-1:0] beat,
                                                        input int bits);
    logic [DATA_W-1:0] other;
    other = '0;
    for (int i = 0; i < DATA_W / bits; i++) begin
      logic [31:0] a;
      a = get_lane(beat, bits, i);
      other = put_lane(other, bits, i, lane_ones(bits) - a + 32'($urandom_range(0, 2)) - 1);
    end
    return other;
  endfunction

  // Apply one vector and compare result and flag with the reference
  task automatic run_case(input logic [DATA_W-1:0] a, input logic [DATA_W-1:0] b, input op_e code,
                          input lane_e width, output logic [DATA_W-1:0] got);
    bit [DATA_W-1:0] expected;
    int              expected_sat;
    stored  = a;
    payload = b;
    op      = code;
    lane    = width;
    #1;
    got          = result;
    expected_sat = reduce_alu_ref(a, b, int'(code), int'(width), expected);
    vectors++;
    clamps += expected_sat;
    checks += 2;
    if (result !== expected) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $error("%s: %s %0d-bit, stored %h, payload %h: result %h, expected %h", test_name,
               code.name(), lane_bits(width), a, b, result, expected);
      end
    end
    if (saturated !== 1'(expected_sat)) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $error("%s: %s %0d-bit, stored %h, payload %h: saturated %b, expected %0d", test_name,
               code.name(), lane_bits(width), a, b, saturated, expected_sat);
      end
    end
  endtask

  // Compare one lane with a value worked out by hand
  task automatic expect_lane(input logic [DATA_W-1:0] got, input int bits, input int index,
                             input logic [31:0] want, input string what);
    checks++;
    if (get_lane(got, bits, index) !== want) begin
      errors++;
      $error("%s: %s: lane %0d is %h, expected %h", test_name, what, index, get_lane(got, bits,
                                                                                     index), want);
    end
  endtask

  task automatic expect_flag(input logic want, input string what);
    checks++;
    if (saturated !== want) begin
      errors++;
      $error("%s: %s: saturated %b, expected %b", test_name, what, saturated, want);
    end
  endtask

  // One lane pair in lane 0 of an otherwise zero beat, checked by hand
  task automatic lane_example(input op_e code, input lane_e width, input logic [31:0] a,
                              input logic [31:0] b, input logic [31:0] want, input logic want_sat);
    logic  [DATA_W-1:0] got;
    int                 bits;
    string              what;
    bits = lane_bits(width);
    what = $sformatf("%s %0d-bit %h with %h", code.name(), bits, a, b);
    run_case(put_lane('0, bits, 0, a), put_lane('0, bits, 0, b), code, width, got);
    expect_lane(got, bits, 0, want, what);
    expect_flag(want_sat, what);

    // Same pair in the top lane, with the payload as the stored side
    run_case(put_lane('0, bits, DATA_W / bits - 1, b), put_lane('0, bits, DATA_W / bits - 1, a),
             code, width, got);
    expect_lane(got, bits, DATA_W / bits - 1, want, {what, ", swapped, top lane"});
    expect_flag(want_sat, {what, ", swapped, top lane"});
  endtask

  task automatic test_examples();
    logic [DATA_W-1:0] got;
    logic [DATA_W-1:0] a;
    logic [DATA_W-1:0] b;
    $display("tb_reduce_alu: hand-picked lanes");

    // Wrap at each width
    lane_example(OP_SUM, LANE_8, 32'hFF, 32'h01, 32'h00, 1'b0);
    lane_example(OP_SUM, LANE_8, 32'hF0, 32'h20, 32'h10, 1'b0);
    lane_example(OP_SUM, LANE_16, 32'hFFFF, 32'h0002, 32'h0001, 1'b0);
    lane_example(OP_SUM, LANE_32, 32'hFFFF_FFFF, 32'h1, 32'h0, 1'b0);
    lane_example(OP_SUM, LANE_32, 32'h8000_0000, 32'h8000_0000, 32'h0, 1'b0);

    // Saturation at exactly the maximum and one above it
    lane_example(OP_SUM_SAT, LANE_8, 32'hFE, 32'h01, 32'hFF, 1'b0);
    lane_example(OP_SUM_SAT, LANE_8, 32'hFF, 32'h00, 32'hFF, 1'b0);
    lane_example(OP_SUM_SAT, LANE_8, 32'hFF, 32'h01, 32'hFF, 1'b1);
    lane_example(OP_SUM_SAT, LANE_8, 32'h80, 32'h80, 32'hFF, 1'b1);
    lane_example(OP_SUM_SAT, LANE_8, 32'hFF, 32'hFF, 32'hFF, 1'b1);
    lane_example(OP_SUM_SAT, LANE_16, 32'hFFF0, 32'h000F, 32'hFFFF, 1'b0);
    lane_example(OP_SUM_SAT, LANE_16, 32'hFFF0, 32'h0010, 32'hFFFF, 1'b1);
    lane_example(OP_SUM_SAT, LANE_16, 32'h8000, 32'h7FFF, 32'hFFFF, 1'b0);
    lane_example(OP_SUM_SAT, LANE_16, 32'h8000, 32'h8000, 32'hFFFF, 1'b1);
    lane_example(OP_SUM_SAT, LANE_32, 32'hFFFF_FFFE, 32'h1, 32'hFFFF_FFFF, 1'b0);
    lane_example(OP_SUM_SAT, LANE_32, 32'hFFFF_FFFF, 32'h1, 32'hFFFF_FFFF, 1'b1);
    lane_example(OP_SUM_SAT, LANE_32, 32'h8000_0000, 32'h8000_0000, 32'hFFFF_FFFF, 1'b1);
    lane_example(OP_SUM_SAT, LANE_32, 32'h1234_5678, 32'h1111_1111, 32'h2345_6789, 1'b0);

    // Signed extremes against unsigned order
    lane_example(OP_MAX_S, LANE_8, 32'h80, 32'h7F, 32'h7F, 1'b0);
    lane_example(OP_MAX_U, LANE_8, 32'h80, 32'h7F, 32'h80, 1'b0);
    lane_example(OP_MIN_S, LANE_8, 32'h80, 32'h7F, 32'h80, 1'b0);
    lane_example(OP_MIN_U, LANE_8, 32'h80, 32'h7F, 32'h7F, 1'b0);
    lane_example(OP_MAX_S, LANE_8, 32'hFF, 32'h00, 32'h00, 1'b0);
    lane_example(OP_MIN_S, LANE_8, 32'hFF, 32'h80, 32'h80, 1'b0);
    lane_example(OP_MAX_S, LANE_16, 32'h8000, 32'h7FFF, 32'h7FFF, 1'b0);
    lane_example(OP_MAX_U, LANE_16, 32'h8000, 32'h7FFF, 32'h8000, 1'b0);
    lane_example(OP_MIN_S, LANE_16, 32'h8000, 32'hFFFF, 32'h8000, 1'b0);
    lane_example(OP_MIN_U, LANE_16, 32'h8000, 32'h0001, 32'h0001, 1'b0);
    lane_example(OP_MAX_S, LANE_32, 32'h8000_0000, 32'h7FFF_FFFF, 32'h7FFF_FFFF, 1'b0);
    lane_example(OP_MAX_U, LANE_32, 32'h8000_0000, 32'h7FFF_FFFF, 32'h8000_0000, 1'b0);
    lane_example(OP_MIN_S, LANE_32, 32'h8000_0000, 32'hFFFF_FFFF, 32'h8000_0000, 1'b0);
    lane_example(OP_MIN_U, LANE_32, 32'h8000_0000, 32'hFFFF_FFFF, 32'h8000_0000, 1'b0);
    lane_example(OP_MAX_S, LANE_32, 32'hFFFF_FFFF, 32'hFFFF_FFFE, 32'hFFFF_FFFF, 1'b0);
    lane_example(OP_MIN_U, LANE_32, 32'h0000_0000, 32'hFFFF_FFFF, 32'h0000_0000, 1'b0);

    // Only SUM_SAT raises the flag, even where the others overflow
    lane_example(OP_SUM, LANE_16, 32'hFFFF, 32'hFFFF, 32'hFFFE, 1'b0);
    lane_example(OP_MAX_U, LANE_8, 32'hFF, 32'hFF, 32'hFF, 1'b0);

    // No carry crosses a lane: every lane wraps on its own
    for (int w = 0; w < NUM_LANES; w++) begin
      int bits;
      bits = 8 << w;
      run_case(fill_lanes(bits, lane_ones(bits)), fill_lanes(bits, 32'h1), OP_SUM, lane_e'(w), got);
      checks++;
      if (got !== '0) begin
        errors++;
        $error("%s: %0d-bit SUM of all ones and one gave %h", test_name, bits, got);
      end
      expect_flag(1'b0, $sformatf("%0d-bit SUM wrap of every lane", bits));
    end

    // Mixed lanes: each lane of the beat takes its own path
    a = '0;
    b = '0;
    a = put_lane(a, 16, 0, 32'h7FFF);
    b = put_lane(b, 16, 0, 32'h8000);
    a = put_lane(a, 16, 1, 32'hFFFF);
    b = put_lane(b, 16, 1, 32'h0001);
    a = put_lane(a, 16, 2, 32'h0005);
    b = put_lane(b, 16, 2, 32'h0007);
    a = put_lane(a, 16, 3, 32'hC000);
    b = put_lane(b, 16, 3, 32'h4000);
    run_case(a, b, OP_SUM_SAT, LANE_16, got);
    expect_lane(got, 16, 0, 32'hFFFF, "mixed SUM_SAT, lane at exactly max");
    expect_lane(got, 16, 1, 32'hFFFF, "mixed SUM_SAT, lane at max + 1");
    expect_lane(got, 16, 2, 32'h000C, "mixed SUM_SAT, small lane");
    expect_lane(got, 16, 3, 32'hFFFF, "mixed SUM_SAT, lane at max + 1 from the top bits");
    expect_lane(got, 16, 4, 32'h0000, "mixed SUM_SAT, zero lane");
    expect_flag(1'b1, "mixed SUM_SAT");
    run_case(a, b, OP_MAX_S, LANE_16, got);
    expect_lane(got, 16, 0, 32'h7FFF, "mixed MAX_S, 0x7FFF against 0x8000");
    expect_lane(got, 16, 1, 32'h0001, "mixed MAX_S, -1 against 1");
    expect_lane(got, 16, 2, 32'h0007, "mixed MAX_S, 5 against 7");
    expect_lane(got, 16, 3, 32'h4000, "mixed MAX_S, 0xC000 against 0x4000");
    run_case(a, b, OP_MIN_U, LANE_16, got);
    expect_lane(got, 16, 0, 32'h7FFF, "mixed MIN_U, 0x7FFF against 0x8000");
    expect_lane(got, 16, 1, 32'h0001, "mixed MIN_U, 0xFFFF against 1");
    expect_lane(got, 16, 3, 32'h4000, "mixed MIN_U, 0xC000 against 0x4000");

    // Same beat read as 8-bit lanes
    run_case(a, b, OP_SUM, LANE_8, got);
    expect_lane(got, 8, 0, 32'hFF, "mixed SUM as 8-bit lanes, lane 0");
    expect_lane(got, 8, 1, 32'hFF, "mixed SUM as 8-bit lanes, lane 1");
    expect_lane(got, 8, 2, 32'h00, "mixed SUM as 8-bit lanes, lane 2");
    expect_lane(got, 8, 3, 32'hFF, "mixed SUM as 8-bit lanes, lane 3");

    // Saturated 8-bit lane beside a lane still counting
    a = '0;
    for (int step = 0; step < 300; step++) begin
      b = '0;
      b = put_lane(b, 8, 6, 32'h01);
      b = put_lane(b, 8, 7, (step % 3 == 0) ? 32'h05 : 32'h00);
      run_case(a, b, OP_SUM_SAT, LANE_8, got);
      a = got;
    end
    expect_lane(a, 8, 6, 32'hFF, "8-bit lane saturated after 300 increments");
    expect_lane(a, 8, 7, 32'hFF, "8-bit lane saturated after 100 steps of 5");
    b = '0;
    b = put_lane(b, 8, 6, 32'h01);
    b = put_lane(b, 8, 5, 32'h01);
    for (int step = 0; step < 200; step++) begin
      run_case(a, b, OP_SUM_SAT, LANE_8, got);
      a = got;
    end
    expect_lane(a, 8, 6, 32'hFF, "saturated 8-bit lane holds");
    expect_lane(a, 8, 5, 32'hC8, "8-bit neighbour counts to 200");
    expect_lane(a, 8, 4, 32'h00, "8-bit lane below stays zero");
    expect_flag(1'b1, "saturated lane beside a counting one");
    b = put_lane('0, 8, 5, 32'h01);
    run_case(a, b, OP_SUM_SAT, LANE_8, got);
    expect_lane(got, 8, 5, 32'hC9, "8-bit neighbour counts on alone");
    expect_flag(1'b0, "no lane clamps while the saturated lane takes zero");
  endtask

  // Random operands for every op and lane width
  task automatic test_random();
    for (int o = 0; o < NUM_OPS; o++) begin
      for (int w = 0; w < NUM_LANES; w++) begin
        int start;
        int bits;
        start = vectors;
        bits  = 8 << w;
        for (int n = 0; n < RANDOM_PER_MODE; n++) begin
          logic [DATA_W-1:0] a;
          logic [DATA_W-1:0] b;
          logic [DATA_W-1:0] got;
          case (n % 6)
            0: begin
              a = random_beat();
              b = random_beat();
            end
            4: begin
              a = halve_lanes(draw_beat(bits), bits);
              b = halve_lanes(draw_beat(bits), bits);
            end
            5: begin
              // One lane alone at or past the limit, the others far below it
              int lane_index;
              lane_index = $urandom_range(0, DATA_W / bits - 1);
              a = halve_lanes(halve_lanes(draw_beat(bits), bits), bits);
              b = halve_lanes(halve_lanes(draw_beat(bits), bits), bits);
              a = put_lane(a, bits, lane_index, lane_ones(bits) - 32'($urandom_range(0, 1)));
              b = put_lane(b, bits, lane_index, 32'($urandom_range(1, 2)));
            end
            1: begin
              a = draw_beat(bits);
              b = near_complement(a, bits);
            end
            default: begin
              a = draw_beat(bits);
              b = draw_beat(bits);
            end
          endcase
          run_case(a, b, op_e'(o), lane_e'(w), got);

          // Same pair the other way round, since every op commutes
          run_case(b, a, op_e'(o), lane_e'(w), got);
        end
        $display("tb_reduce_alu: %s %0d-bit, %0d vectors, %0d errors so far", op_e'(o), bits,
                 vectors - start, errors);
      end
    end
    $display("tb_reduce_alu: %0d vectors clamped a lane", clamps);
    checks++;
    if (clamps < RANDOM_PER_MODE) begin
      errors++;
      $error("%s: only %0d clamping vectors drawn", test_name, clamps);
    end
  endtask

  initial begin
    int floor;
    void'($value$plusargs("test=%s", test_name));
    $display("tb_reduce_alu: test %s", test_name);
    floor = 1;
    case (test_name)
      "examples": begin
        test_examples();
        floor = MIN_EXAMPLE_CHECKS;
      end
      "random": begin
        test_random();
        floor = MIN_RANDOM_CHECKS;
      end
      default: begin
        errors++;
        $error("unknown test %s", test_name);
      end
    endcase
    $display("tb_reduce_alu: %0d vectors, %0d checks (floor %0d), %0d errors", vectors, checks,
             floor, errors);
    if (errors == 0 && checks >= floor) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks, floor %0d", errors, checks, floor);
    end
    $finish;
  end

endmodule
