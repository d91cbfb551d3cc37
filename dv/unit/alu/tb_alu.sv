// Atomic lane ALU unit testbench

module tb_alu;
  import frb_pkg::*;

  import "DPI-C" function longint unsigned alu_ref_word(
    input longint unsigned old_word,
    input int is_sketch,
    input int op,
    input int lane_w,
    input int add_mode,
    input int byte_en,
    input longint unsigned operand,
    input int incr
  );

  localparam int RANDOM_CASES = 60000;
  localparam int LANE_DRAWS = 200;
  localparam int MAX_REPORTS = 20;

  logic        [63:0] old_word;
  logic               is_sketch;
  amo_op_e            amo_op;
  part_mode_t         mode;
  logic        [ 7:0] byte_en;
  logic        [63:0] operand;
  logic signed [16:0] incr;
  logic        [63:0] new_word;

  frb_atomic_alu u_dut (
      .alu_old_word (old_word),
      .alu_is_sketch(is_sketch),
      .alu_amo_op   (amo_op),
      .alu_mode     (mode),
      .alu_byte_en  (byte_en),
      .alu_operand  (operand),
      .alu_incr     (incr),
      .alu_new_word (new_word)
  );

  int errors = 0;
  int cases = 0;
  string test_name = "random";

  // Increments with a reason to be tried: lane limits, the examples and the range ends
  int edge_incr[] = '{
      0,
      1,
      -1,
      127,
      -128,
      128,
      -129,
      255,
      256,
      1500,
      -1500,
      32767,
      -32768,
      32768,
      -32769,
      40000,
      -40000,
      65535,
      -65535
  };

  function automatic int lane_bits(input lane_w_e lane_w);
    return 8 << int'(lane_w);
  endfunction

  function automatic string op_name(input bit sketch, input amo_op_e op);
    if (sketch) begin
      return "SKETCH";
    end
    return op.name();
  endfunction

  // Draw a lane value, mostly near the limits
  function automatic logic [31:0] draw_lane(input int bits);
    logic [31:0] ones;
    logic [31:0] value;
    int          pick;
    ones = (bits == 32) ? 32'hFFFF_FFFF : (32'd1 << bits) - 1;
    pick = $urandom_range(0, 11);
    case (pick)
      0: value = 0;
      1: value = 1;
      2: value = ones;
      3: value = ones - 1;
      4: value = ones >> 1;
      5: value = (ones >> 1) - 1;
      6: value = (ones >> 1) + 1;
      7: value = (ones >> 1) + 2;
      8: value = ones >> 2;
      default: value = $urandom();
    endcase
    return value & ones;
  endfunction

  // Read and write lane l of a word
  function automatic logic [31:0] lane_of(input logic [63:0] word, input int bits, input int l);
    logic [63:0] ones;
    ones = (64'd1 << bits) - 1;
    return 32'((word >> (l * bits)) & ones);
  endfunction

  function automatic logic [63:0] set_lane(input logic [63:0] word, input int bits, input int l,
                                           input logic [31:0] value);
    logic [63:0] ones;
    ones = (64'd1 << bits) - 1;
    return (word & ~(ones << (l * bits))) | ((64'(value) & ones) << (l * bits));
  endfunction

  function automatic logic [63:0] draw_word(input int bits);
    logic [63:0] word;
    word = '0;
    for (int l = 0; l < 64 / bits; l++) begin
      word = set_lane(word, bits, l, draw_lane(bits));
    end
    return word;
  endfunction

  function automatic string mode_name(input int add_mode);
    add_mode_e value;
    value = add_mode_e'(add_mode);
    return value.name();
  endfunction

  function automatic string amo_name(input int op);
    amo_op_e value;
    value = amo_op_e'(op);
    return value.name();
  endfunction

  function automatic int draw_incr();
    if ($urandom_range(0, 2) == 0) begin
      return $urandom_range(0, 131070) - 65535;
    end
    return edge_incr[$urandom_range(0, edge_incr.size()-1)];
  endfunction

  // Apply one op and compare with the reference
  task automatic run_case(input logic [63:0] old_value, input bit sketch, input amo_op_e op,
                          input lane_w_e lane_w, input add_mode_e add_mode,
                          input logic [7:0] enables, input logic [63:0] arg, input int step,
                          output logic [63:0] result);
    logic [63:0] expected;
    old_word      = old_value;
    is_sketch     = sketch;
    amo_op        = op;
    mode.lane_w   = lane_w;
    mode.add_mode = add_mode;
    byte_en       = enables;
    operand       = arg;
    incr          = 17'(step);
    #1;
    result = new_word;
    expected = alu_ref_word(old_value, int'(sketch), int'(op), int'(lane_w), int'(add_mode),
                            int'(enables), arg, step);
    cases++;
    if (new_word !== expected) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $error("%s: %s %0d-bit %s, bytes %b, old %h, operand %h, incr %0d: got %h, expected %h",
               test_name, op_name(sketch, op), lane_bits(lane_w), add_mode.name(), enables,
               old_value, arg, step, new_word, expected);
      end
    end
  endtask

  task automatic expect_word(input logic [63:0] got, input logic [63:0] want, input string what);
    if (got !== want) begin
      errors++;
      $error("%s: %s: got %h, expected %h", test_name, what, got, want);
    end
  endtask

  // Draw an AXI op of a legal size and alignment for the lane width
  task automatic random_axi(input lane_w_e lane_w, input add_mode_e add_mode, input amo_op_e op);
    int size;
    int bytes;
    int offset;
    logic [63:0] result;
    size   = $urandom_range(int'(lane_w), 3);
    bytes  = 1 << size;
    offset = bytes * $urandom_range(0, 8 / bytes - 1);
    run_case(draw_word(lane_bits(lane_w)), 1'b0, op, lane_w, add_mode,
             8'(((1 << bytes) - 1) << offset), draw_word(lane_bits(lane_w)), draw_incr(), result);
  endtask

  task automatic random_sketch(input lane_w_e lane_w, input add_mode_e add_mode);
    int bytes;
    int offset;
    logic [63:0] result;
    bytes  = lane_bits(lane_w) / 8;
    offset = bytes * $urandom_range(0, 8 / bytes - 1);
    run_case(draw_word(lane_bits(lane_w)), 1'b1, amo_op_e'($urandom_range(0, 3)), lane_w, add_mode,
             8'(((1 << bytes) - 1) << offset), {$urandom(), $urandom()}, draw_incr(), result);
  endtask

  // Check the examples of the specification with their own values
  task automatic test_examples();
    logic [63:0] result;
    $display("tb_alu: specification examples");

    // Sketch updates, counter in lane 1 between two busy neighbours
    run_case(64'h1111_2222_D8F0_3333, 1'b1, AMO_ADD, LANE_16, ADD_SSAT, 8'b0000_1100, '0, 40000,
             result);
    expect_word(result, 64'h1111_2222_7530_3333, "-10000 + 40000, 16-bit signed");
    run_case(64'h1111_2222_0000_3333, 1'b1, AMO_ADD, LANE_16, ADD_SSAT, 8'b0000_1100, '0, 40000,
             result);
    expect_word(result, 64'h1111_2222_7FFF_3333, "0 + 40000, 16-bit signed");
    run_case(64'h1111_2222_7FFF_3333, 1'b1, AMO_ADD, LANE_16, ADD_SSAT, 8'b0000_1100, '0, -40000,
             result);
    expect_word(result, 64'h1111_2222_7FFF_3333, "32767 - 40000, 16-bit signed");
    run_case(64'h8888_8888_8888_00FF, 1'b1, AMO_ADD, LANE_8, ADD_USAT, 8'b0000_0010, '0, 1500,
             result);
    expect_word(result, 64'h8888_8888_8888_FFFF, "0 + 1500, 8-bit unsigned");
    run_case(64'h8888_8888_8888_00FF, 1'b1, AMO_ADD, LANE_8, ADD_WRAP, 8'b0000_0010, '0, 1500,
             result);
    expect_word(result, 64'h8888_8888_8888_DCFF, "0 + 1500, 8-bit wrap");
    run_case(64'h0000_1234_FFFF_0000, 1'b1, AMO_ADD, LANE_16, ADD_WRAP, 8'b0000_1100, '0, 1,
             result);
    expect_word(result, 64'h0000_1234_0000_0000, "65535 + 1, 16-bit wrap");

    // AtomicStore ADD of 4 bytes with no carry between lanes
    run_case(64'h0000_0000_0000_00FF, 1'b0, AMO_ADD, LANE_8, ADD_WRAP, 8'b0000_1111,
             64'h0000_0000_0000_0001, 0, result);
    expect_word(result, 64'h0000_0000_0000_0000, "4-byte ADD, 8-bit wrap");
    run_case(64'h0000_0000_0000_FFFF, 1'b0, AMO_ADD, LANE_16, ADD_USAT, 8'b0000_1111,
             64'h0000_0000_0000_0001, 0, result);
    expect_word(result, 64'h0000_0000_0000_FFFF, "4-byte ADD, 16-bit unsigned");
  endtask

  // Every lane width, add mode, op, size and aligned offset
  task automatic test_lanes();
    for (int w = 0; w < 3; w++) begin
      for (int m = 0; m < 3; m++) begin
        for (int o = 0; o < 3; o++) begin
          int start;
          start = cases;
          for (int size = w; size < 4; size++) begin
            int bytes;
            bytes = 1 << size;
            for (int offset = 0; offset < 8; offset += bytes) begin
              for (int n = 0; n < LANE_DRAWS; n++) begin
                logic [63:0] result;
                run_case(draw_word(8 << w), 1'b0, amo_op_e'(o), lane_w_e'(w), add_mode_e'(m),
                         8'(((1 << bytes) - 1) << offset), draw_word(8 << w), draw_incr(), result);
              end
            end
          end
          $display("tb_alu: %0d-bit %s %s, %0d cases, %0d errors so far", 8 << w, mode_name(m),
                   amo_name(o), cases - start, errors);
        end
      end
    end
  endtask

  // Sketch updates at every lane offset with every edge increment
  task automatic test_sketch();
    for (int w = 0; w < 3; w++) begin
      for (int m = 0; m < 3; m++) begin
        int start;
        int bits;
        start = cases;
        bits  = 8 << w;
        for (int lane = 0; lane < 64 / bits; lane++) begin
          for (int i = 0; i < edge_incr.size(); i++) begin
            for (int n = 0; n < 12; n++) begin
              logic [63:0] result;
              run_case(draw_word(bits), 1'b1, amo_op_e'($urandom_range(0, 3)), lane_w_e'(w),
                       add_mode_e'(m), 8'(((1 << (bits / 8)) - 1) << (lane * bits / 8)), {
                       $urandom(), $urandom()}, edge_incr[i], result);
            end
          end
        end
        $display("tb_alu: sketch %0d-bit %s, %0d cases, %0d errors so far", bits, mode_name(m),
                 cases - start, errors);
      end
    end
  endtask

  // Saturated lanes keep their limit under every add, and a neighbour counts on
  task automatic test_sticky();
    for (int w = 0; w < 3; w++) begin
      for (int m = 1; m < 3; m++) begin
        int bits;
        logic [31:0] ones;
        logic [31:0] limits[2];
        int num_limits;
        bits = 8 << w;
        ones = (bits == 32) ? 32'hFFFF_FFFF : (32'd1 << bits) - 1;
        if (m == int'(ADD_USAT)) begin
          limits[0]  = ones;
          num_limits = 1;
        end else begin
          limits[0]  = ones >> 1;
          limits[1]  = (ones >> 1) + 1;
          num_limits = 2;
        end
        for (int lane = 0; lane < 64 / bits; lane++) begin
          for (int k = 0; k < num_limits; k++) begin
            for (int n = 0; n < 40; n++) begin
              logic [63:0] old_value;
              logic [63:0] arg;
              logic [63:0] result;
              logic [ 7:0] enables;
              bit          sketch;
              old_value = draw_word(bits);
              old_value = set_lane(old_value, bits, lane, limits[k]);
              arg = draw_word(bits);
              sketch = n[0];
              enables = 8'(((1 << (bits / 8)) - 1) << (lane * bits / 8));
              run_case(old_value, sketch, AMO_ADD, lane_w_e'(w), add_mode_e'(m), enables, arg,
                       edge_incr[n%edge_incr.size()], result);
              if (lane_of(result, bits, lane) !== limits[k]) begin
                errors++;
                $error("%s: %0d-bit %s lane %0d left its limit %h under %s", test_name, bits,
                       mode_name(m), lane, limits[k], sketch ? "a sketch update" : "an ADD");
              end
            end
          end
        end
      end
      $display("tb_alu: sticky %0d-bit lanes, %0d cases, %0d errors so far", 8 << w, cases, errors);
    end

    // Saturated 16-bit lane 0 beside lane 1, which counts by the exact sum
    for (int m = 1; m < 3; m++) begin
      logic [63:0] word;
      logic [63:0] result;
      int count;
      word  = (m == int'(ADD_USAT)) ? 64'h0000_0000_0000_FFFF : 64'h0000_0000_0000_7FFF;
      count = 0;
      for (int n = 0; n < 300; n++) begin
        int step;
        step = (n % 3 == 0) ? 75 : -25;
        run_case(word, 1'b1, AMO_ADD, LANE_16, add_mode_e'(m), 8'b0000_1100, '0, step, result);
        count = count + step;
        word  = result;
        run_case(word, 1'b1, AMO_ADD, LANE_16, add_mode_e'(m), 8'b0000_0011, '0, -step, result);
        word = result;
        run_case(word, 1'b0, AMO_ADD, LANE_16, add_mode_e'(m), 8'b1111_1111,
                 64'h0000_0000_0001_0001, 0, result);
        count = count + 1;
        word  = result;
      end
      expect_word(word[31:0], {16'(count), (m == int'(ADD_USAT)) ? 16'hFFFF : 16'h7FFF}, $sformatf(
                  "%s lane beside a saturated one", mode_name(m)));
    end
  endtask

  // Draw every field on a fixed seed
  task automatic test_random();
    for (int n = 0; n < RANDOM_CASES; n++) begin
      lane_w_e   lane_w;
      add_mode_e add_mode;
      lane_w   = lane_w_e'($urandom_range(0, 2));
      add_mode = add_mode_e'($urandom_range(0, 2));
      if ($urandom_range(0, 3) == 0) begin
        random_sketch(lane_w, add_mode);
      end else begin
        random_axi(lane_w, add_mode, amo_op_e'($urandom_range(0, 2)));
      end
      if ((n + 1) % 10000 == 0) begin
        $display("tb_alu: %0d random cases, %0d errors so far", n + 1, errors);
      end
    end
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    $display("tb_alu: test %s", test_name);
    case (test_name)
      "examples": test_examples();
      "lanes":    test_lanes();
      "sketch":   test_sketch();
      "sticky":   test_sticky();
      "random":   test_random();
      default: begin
        errors++;
        $error("unknown test %s", test_name);
      end
    endcase
    $display("tb_alu: %0d cases, %0d errors", cases, errors);
    if (errors == 0 && cases > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors in %0d cases", errors, cases);
    end
    $finish;
  end

endmodule
