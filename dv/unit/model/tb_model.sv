// Reference model read-visit check

module tb_model;

  import frb_pkg::DATA_W;
  import frb_pkg::STRB_W;

  `include "frb_model_dpi.svh"

  localparam longint LINE = 40'h12_3456_7800 >> 6;
  localparam int BURST_FIXED = 0;
  localparam int BURST_INCR = 1;
  localparam int BURST_WRAP = 2;

  int errors = 0;
  int cases = 0;

  // Every byte of a pattern line holds the pattern id
  function automatic bit [255:0] pattern(int id);
    return {32{8'(8'hA0 + id)}};
  endfunction

  function automatic bit [255:0] base_half(int half);
    bit [255:0] data;
    frb_model_mem_read(LINE, half, data);
    return data;
  endfunction

  // Issue a write of both halves of the line, or of one half when half is 0 or 1
  function automatic int write_line(int port, int id, longint t, int half = -1);
    int handle;
    bit [31:0] strb[2];
    strb[0] = half == 1 ? 32'h0 : 32'hffff_ffff;
    strb[1] = half == 0 ? 32'h0 : 32'hffff_ffff;
    handle = frb_model_wr_begin(port, id, LINE * 64, 1, 5, BURST_INCR, 0, 0, 0);
    frb_model_wr_data(handle, 0, pattern(id), strb[0]);
    frb_model_wr_data(handle, 1, pattern(id), strb[1]);
    frb_model_wr_issue(handle, t);
    return handle;
  endfunction

  function automatic void write_done(int handle, longint t);
    void'(frb_model_wr_resp(handle, 0, t));
  endfunction

  // Read the line as one visit of two beats and return the errors of each beat
  function automatic void read_line(longint start, bit [255:0] low, bit [255:0] high,
                                    longint t_low, longint t_high, output int bad_low,
                                    output int bad_high, input int burst = BURST_INCR);
    int handle;
    handle = frb_model_rd_begin(1, 7, LINE * 64, 1, 5, burst, 0, 0, start);
    bad_low = frb_model_rd_beat(handle, 0, low, 0, t_low);
    bad_high = frb_model_rd_beat(handle, 1, high, 0, t_high);
    frb_model_rd_end(handle);
  endfunction

  // Compare a case with its verdict: only the visit check may catch a planted mix
  function automatic void judge(string name, int bad_low, int bad_high, bit must_fail);
    cases++;
    if (must_fail && !(bad_low == 0 && bad_high == 1)) begin
      errors++;
      $error("%s: beat errors %0d and %0d, expected 0 and 1 from the visit check", name, bad_low,
             bad_high);
    end else if (!must_fail && (bad_low != 0 || bad_high != 0)) begin
      errors++;
      $error("%s: beat errors %0d and %0d, expected none", name, bad_low, bad_high);
    end else begin
      $display("case %-44s %s as expected", name, must_fail ? "rejected" : "accepted");
    end
  endfunction

  // Two whole-line writes from one port, the second still open
  task automatic two_writes(bit [255:0] low, bit [255:0] high, string name, bit must_fail);
    int first;
    int bad_low;
    int bad_high;
    frb_model_init(11);
    first = write_line(0, 1, 10);
    write_done(first, 20);
    void'(write_line(0, 2, 30));
    read_line(25, low, high, 40, 41, bad_low, bad_high);
    judge(name, bad_low, bad_high, must_fail);
  endtask

  // A whole line and then its low half from one port, both open
  task automatic same_port_order(bit [255:0] low, bit [255:0] high, string name,
                                 bit must_fail);
    int first;
    int bad_low;
    int bad_high;
    frb_model_init(12);
    first = write_line(0, 2, 10);
    write_done(first, 20);
    void'(write_line(0, 3, 30));
    void'(write_line(0, 4, 31, 0));
    read_line(32, low, high, 50, 51, bad_low, bad_high);
    judge(name, bad_low, bad_high, must_fail);
  endtask

  // One half from each port, both open
  task automatic two_ports(bit [255:0] low, bit [255:0] high, string name, bit must_fail);
    int bad_low;
    int bad_high;
    frb_model_init(13);
    void'(write_line(0, 6, 10, 0));
    void'(write_line(1, 7, 11, 1));
    read_line(12, low, high, 30, 31, bad_low, bad_high);
    judge(name, bad_low, bad_high, must_fail);
  endtask

  initial begin
    int handle;
    int bad_low;
    int bad_high;
    bit [255:0] wrap_data;

    // Whole old, whole new, and both mixes of two whole-line writes
    two_writes(pattern(1), pattern(1), "older write whole", 0);
    two_writes(pattern(2), pattern(2), "open write whole", 0);
    two_writes(pattern(1), pattern(2), "low half old, high half new", 1);
    two_writes(pattern(2), pattern(1), "low half new, high half old", 1);

    // A later write of one port hides its earlier write on shared bytes
    same_port_order(pattern(4), pattern(3), "later half over its earlier line", 0);
    same_port_order(pattern(3), pattern(3), "earlier line alone", 0);
    same_port_order(pattern(4), pattern(2), "later half without its earlier line", 1);
    same_port_order(pattern(2), pattern(3), "earlier line under an older half", 1);

    // Writes of two ports to disjoint bytes are seen in either order
    frb_model_init(13);
    two_ports(pattern(6), base_half(1), "one port's half alone", 0);
    frb_model_init(13);
    two_ports(base_half(0), pattern(7), "other port's half alone", 0);

    // A write whose AW follows the visit's first beat is not seen by its second
    frb_model_init(14);
    handle = write_line(0, 1, 10);
    write_done(handle, 20);
    handle = frb_model_rd_begin(1, 7, LINE * 64, 1, 5, BURST_INCR, 0, 0, 30);
    bad_low = frb_model_rd_beat(handle, 0, pattern(1), 0, 40);
    void'(write_line(0, 5, 41));
    bad_high = frb_model_rd_beat(handle, 1, pattern(5), 0, 42);
    frb_model_rd_end(handle);
    judge("write issued inside the visit", bad_low, bad_high, 1);

    // A FIXED read returns the same bytes from every beat of its visit
    frb_model_init(15);
    handle = write_line(0, 1, 10);
    write_done(handle, 20);
    void'(write_line(0, 2, 30));
    read_line(25, pattern(1), pattern(2), 40, 41, bad_low, bad_high, BURST_FIXED);
    judge("FIXED read with two states", bad_low, bad_high, 1);

    // A WRAP write that returns to the line makes two visits of it
    frb_model_init(16);
    wrap_data = pattern(8);
    handle = frb_model_wr_begin(0, 3, (LINE & ~64'h1) * 64 + 32, 3, 5, BURST_WRAP, 0, 0, 0);
    for (int beat = 0; beat < 4; beat++) frb_model_wr_data(handle, beat, wrap_data, 32'hffff_ffff);
    frb_model_wr_issue(handle, 10);
    read_line(12, base_half(0), pattern(8), 30, 31, bad_low, bad_high);
    judge("one visit of a WRAP write that revisits", bad_low, bad_high, 0);

    frb_model_report();
    $display("%0d cases", cases);
    if (errors == 0 && cases == 13) $display("TEST PASSED model_versions");
    else $error("TEST FAILED model_versions with %0d errors in %0d cases", errors, cases);
    $finish;
  end

endmodule
