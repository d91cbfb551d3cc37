// One-read one-write RAM wrapper with bit write mask

module frb_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic [WIDTH-1:0] wmask
);

  // Register-file candidates, area with the 2 um placement halo in units of 0.01 um2
  localparam int NUM_MACROS = 3;
  localparam int MACRO_128X64 = 0;
  localparam int MACRO_64X64 = 1;
  localparam int MACRO_32X46 = 2;
  localparam int FLOP_LIMIT_BITS = 4096;

  // Constant functions run at elaboration only, so they carry no coverage points
  /* verilator coverage_off */
  function automatic int macro_depth(input int macro);
    case (macro)
      MACRO_128X64: return 128;
      MACRO_64X64:  return 64;
      default:      return 32;
    endcase
  endfunction

  function automatic int macro_width(input int macro);
    case (macro)
      MACRO_128X64: return 64;
      MACRO_64X64:  return 64;
      default:      return 46;
    endcase
  endfunction

  function automatic int macro_area(input int macro);
    case (macro)
      MACRO_128X64: return 46474;
      MACRO_64X64:  return 39552;
      default:      return 20966;
    endcase
  endfunction

  function automatic int tile_count(input int macro);
    int rows;
    int cols;
    rows = (DEPTH + macro_depth(macro) - 1) / macro_depth(macro);
    cols = (WIDTH + macro_width(macro) - 1) / macro_width(macro);
    return rows * cols;
  endfunction

  // Pick the candidate with the smallest tiled area
  function automatic int pick_macro();
    int best;
    int best_area;
    best      = 0;
    best_area = tile_count(0) * macro_area(0);
    for (int macro = 1; macro < NUM_MACROS; macro++) begin
      if (tile_count(macro) * macro_area(macro) < best_area) begin
        best      = macro;
        best_area = tile_count(macro) * macro_area(macro);
      end
    end
    return best;
  endfunction
  /* verilator coverage_on */

  localparam bit USE_FLOPS = (DEPTH * WIDTH) < FLOP_LIMIT_BITS;
  localparam int MACRO = pick_macro();
  localparam int TILE_DEPTH = macro_depth(MACRO);
  localparam int TILE_WIDTH = macro_width(MACRO);
  localparam int TILE_AW = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_WIDTH = COLS * TILE_WIDTH;
  localparam int AW_EXT = (AW > TILE_AW) ? AW : TILE_AW;

  if (USE_FLOPS) begin : g_flops

    // Small arrays stay in flops because the flow maps them without a macro
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Write masked bits; a read of the written word sees the old data
    always_ff @(posedge clk) begin
      if (we) begin
        mem_q[waddr] <= (mem_q[waddr] & ~wmask) | (wdata & wmask);
      end
      if (re) begin
        rdata_q <= mem_q[raddr];
      end
    end

`ifdef SYNTHESIS
    assign rdata = rdata_q;
`else
    logic read_fresh_q;
    logic unknown_probe;

    // Show the read word for one cycle only, as the macro models do, so that
    // a reader relying on the hold fails in simulation at every size. The
    // unknown XORed with itself is unknown in four states and zero in two.
    always_ff @(posedge clk) begin
      read_fresh_q <= re;
    end

    assign unknown_probe = 1'bx;
    assign rdata = read_fresh_q ? rdata_q : ~rdata_q ^ {WIDTH{unknown_probe ^ unknown_probe}};
`endif

  end else begin : g_macros

    logic [   AW_EXT-1:0] raddr_ext;
    logic [   AW_EXT-1:0] waddr_ext;
    logic [    ROW_W-1:0] rrow_sel;
    logic [    ROW_W-1:0] wrow_sel;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] wmask_pad;
    logic [PAD_WIDTH-1:0] row_rdata [ROWS];
    /* verilator lint_off UNUSEDSIGNAL */
    // The last column may have padding bits
    logic [PAD_WIDTH-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // Widen the addresses and data to the tiles
    always_comb begin
      raddr_ext            = '0;
      raddr_ext[AW-1:0]    = raddr;
      waddr_ext            = '0;
      waddr_ext[AW-1:0]    = waddr;
      wdata_pad            = '0;
      wdata_pad[WIDTH-1:0] = wdata;
      wmask_pad            = '0;
      wmask_pad[WIDTH-1:0] = wmask;
    end

    if (ROWS > 1) begin : g_row_sel
      assign rrow_sel = ROW_W'(raddr_ext >> TILE_AW);
      assign wrow_sel = ROW_W'(waddr_ext >> TILE_AW);
    end else begin : g_one_row
      assign rrow_sel = '0;
      assign wrow_sel = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = re && (rrow_sel == ROW_W'(row));
      assign row_we = we && (wrow_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_wmask;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[col*TILE_WIDTH+:TILE_WIDTH];
        assign tile_wmask = wmask_pad[col*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (MACRO)
          MACRO_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (raddr_ext[TILE_AW-1:0]),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (waddr_ext[TILE_AW-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
          MACRO_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (raddr_ext[TILE_AW-1:0]),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (waddr_ext[TILE_AW-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
          MACRO_32X46: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (raddr_ext[TILE_AW-1:0]),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (waddr_ext[TILE_AW-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
        endcase
      end
    end

    // Pick the row read last, and drop the padding of the last column
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] rrow_sel_q;

      always_ff @(posedge clk) begin
        if (re) begin
          rrow_sel_q <= rrow_sel;
        end
      end

      assign rdata_pad = row_rdata[rrow_sel_q];
    end else begin : g_row_one
      assign rdata_pad = row_rdata[0];
    end

    assign rdata = rdata_pad[WIDTH-1:0];

  end

endmodule
