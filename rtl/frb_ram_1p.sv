// Single-port RAM wrapper

module frb_ram_1p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 256,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // Macro candidates, area with the 2 um placement halo in units of 0.01 um2
  localparam int NUM_MACROS = 5;
  localparam int MACRO_256X256 = 0;
  localparam int MACRO_64X256 = 1;
  localparam int MACRO_256X32 = 2;
  localparam int MACRO_128X64 = 3;
  localparam int MACRO_2048X39 = 4;
  localparam int FLOP_LIMIT_BITS = 4096;

  // Constant functions run at elaboration only, so they carry no coverage points
  /* verilator coverage_off */
  function automatic int macro_depth(input int macro);
    case (macro)
      MACRO_256X256: return 256;
      MACRO_64X256:  return 64;
      MACRO_256X32:  return 256;
      MACRO_128X64:  return 128;
      default:       return 2048;
    endcase
  endfunction

  function automatic int macro_width(input int macro);
    case (macro)
      MACRO_256X256: return 256;
      MACRO_64X256:  return 256;
      MACRO_256X32:  return 32;
      MACRO_128X64:  return 64;
      default:       return 39;
    endcase
  endfunction

  function automatic int macro_area(input int macro);
    case (macro)
      MACRO_256X256: return 327800;
      MACRO_64X256:  return 189230;
      MACRO_256X32:  return 56856;
      MACRO_128X64:  return 53043;
      default:       return 415070;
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

    // Write or read one word
    always_ff @(posedge clk) begin
      if (ce && we) begin
        mem_q[addr] <= wdata;
      end
      if (ce && !we) begin
        rdata_q <= mem_q[addr];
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
      read_fresh_q <= ce && !we;
    end

    assign unknown_probe = 1'bx;
    assign rdata = read_fresh_q ? rdata_q : ~rdata_q ^ {WIDTH{unknown_probe ^ unknown_probe}};
`endif

  end else begin : g_macros

    logic [   AW_EXT-1:0] addr_ext;
    logic [  TILE_AW-1:0] tile_addr;
    logic [    ROW_W-1:0] row_sel;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] row_rdata [ROWS];
    /* verilator lint_off UNUSEDSIGNAL */
    // The last column may have padding bits
    logic [PAD_WIDTH-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // Widen the address and data to the tiles
    always_comb begin
      addr_ext             = '0;
      addr_ext[AW-1:0]     = addr;
      wdata_pad            = '0;
      wdata_pad[WIDTH-1:0] = wdata;
    end

    assign tile_addr = addr_ext[TILE_AW-1:0];

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_W'(addr_ext >> TILE_AW);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_ce;

      assign row_ce = ce && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[col*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (MACRO)
          MACRO_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          MACRO_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          MACRO_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          MACRO_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          MACRO_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    // Pick the row read last, and drop the padding of the last column
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] row_sel_q;

      always_ff @(posedge clk) begin
        if (ce && !we) begin
          row_sel_q <= row_sel;
        end
      end

      assign rdata_pad = row_rdata[row_sel_q];
    end else begin : g_row_one
      assign rdata_pad = row_rdata[0];
    end

    assign rdata = rdata_pad[WIDTH-1:0];

  end

endmodule
