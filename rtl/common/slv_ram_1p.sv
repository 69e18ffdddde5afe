// One-port RAM wrapper

module slv_ram_1p #(
    parameter  int unsigned WORDS  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              ram_ce,
    input  logic              ram_we,
    input  logic [ADDR_W-1:0] ram_addr,
    input  logic [ WIDTH-1:0] ram_wdata,
    output logic [ WIDTH-1:0] ram_rdata
);

  // Macro catalogue
  localparam int unsigned FAKERAM7_2048X39 = 0;
  localparam int unsigned FAKERAM7_256X256 = 1;
  localparam int unsigned FAKERAM7_64X256 = 2;
  localparam int unsigned FAKERAM7_128X64 = 3;
  localparam int unsigned FAKERAM7_256X32 = 4;
  localparam int unsigned MACRO_COUNT = FAKERAM7_256X32 + 1;
  localparam int unsigned NO_MACRO = MACRO_COUNT;

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MAX_TILES = 16;

  function automatic int unsigned macro_words(int unsigned macro);
    case (macro)
      FAKERAM7_2048X39: return 2048;
      FAKERAM7_256X256: return 256;
      FAKERAM7_64X256:  return 64;
      FAKERAM7_128X64:  return 128;
      default:          return 256;
    endcase
  endfunction

  function automatic int unsigned macro_bits(int unsigned macro);
    case (macro)
      FAKERAM7_2048X39: return 39;
      FAKERAM7_256X256: return 256;
      FAKERAM7_64X256:  return 256;
      FAKERAM7_128X64:  return 64;
      default:          return 32;
    endcase
  endfunction

  // Choose the fewest tiles, then the smallest macro, and refuse a fit under half full
  function automatic int unsigned pick_macro(int unsigned words, int unsigned width);
    int unsigned best;
    int unsigned best_tiles;
    int unsigned best_bits;
    best = NO_MACRO;
    best_tiles = 0;
    best_bits = 0;
    for (int unsigned macro = 0; macro < MACRO_COUNT; macro++) begin
      int unsigned rows;
      int unsigned columns;
      int unsigned tiles;
      int unsigned tile_bits;
      rows = (words + macro_words(macro) - 1) / macro_words(macro);
      columns = (width + macro_bits(macro) - 1) / macro_bits(macro);
      tiles = rows * columns;
      tile_bits = macro_words(macro) * macro_bits(macro);
      if ((tiles <= MAX_TILES) && (2 * words * width >= tiles * tile_bits) &&
          ((best == NO_MACRO) || (tiles < best_tiles) ||
           ((tiles == best_tiles) && (tile_bits < best_bits)))) begin
        best = macro;
        best_tiles = tiles;
        best_bits = tile_bits;
      end
    end
    return best;
  endfunction

`ifdef SLV_ASAP7_MACROS
  localparam bit MACROS_PRESENT = 1'b1;
`else
  localparam bit MACROS_PRESENT = 1'b0;
`endif

  localparam bit LARGE = (WORDS * WIDTH > FLOP_MAX_BITS);
  localparam int unsigned MACRO = LARGE ? pick_macro(WORDS, WIDTH) : NO_MACRO;

  if (LARGE && (MACRO == NO_MACRO)) begin : g_unsupported
    $error("slv_ram_1p: no ASAP7 macro tiling for %0d x %0d", WORDS, WIDTH);
  end else if (LARGE && MACROS_PRESENT) begin : g_macro
    localparam int unsigned TILE_WORDS = macro_words(MACRO);
    localparam int unsigned TILE_BITS = macro_bits(MACRO);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_WORDS);
    localparam int unsigned ROWS = (WORDS + TILE_WORDS - 1) / TILE_WORDS;
    localparam int unsigned COLUMNS = (WIDTH + TILE_BITS - 1) / TILE_BITS;
    localparam int unsigned PADDED_W = COLUMNS * TILE_BITS;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [PADDED_W-1:0] padded_wdata;
    logic [ROWS-1:0] row_ce;
    /* verilator lint_off UNUSEDSIGNAL */  // Padding bits of the last column are never read.
    logic [PADDED_W-1:0] row_rdata[ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    assign tile_addr = TILE_ADDR_W'(ram_addr);
    assign padded_wdata = PADDED_W'(ram_wdata);

    // Select a row and register it for the output mux
    if (ROWS == 1) begin : g_one_row
      assign row_ce[0] = ram_ce;
      assign ram_rdata = row_rdata[0][WIDTH-1:0];
    end else begin : g_rows
      localparam int unsigned ROW_W = ADDR_W - TILE_ADDR_W;

      logic read_enable;
      logic [ROW_W-1:0] row_select;
      logic [ROW_W-1:0] read_row_q;

      assign read_enable = ram_ce && !ram_we;
      assign row_select  = ram_addr[ADDR_W-1:TILE_ADDR_W];

      for (genvar row = 0; row < ROWS; row++) begin : g_row_ce
        assign row_ce[row] = ram_ce && (row_select == ROW_W'(row));
      end

      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_row_q <= row_select;
        end
      end

      assign ram_rdata = row_rdata[read_row_q][WIDTH-1:0];
    end

    // Place the tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        case (MACRO)
          FAKERAM7_2048X39: begin : g_tile
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(row_ce[row]),
                .we_in(ram_we),
                .addr_in(tile_addr),
                .wd_in(padded_wdata[column*TILE_BITS+:TILE_BITS]),
                .rd_out(row_rdata[row][column*TILE_BITS+:TILE_BITS])
            );
          end
          FAKERAM7_256X256: begin : g_tile
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(row_ce[row]),
                .we_in(ram_we),
                .addr_in(tile_addr),
                .wd_in(padded_wdata[column*TILE_BITS+:TILE_BITS]),
                .rd_out(row_rdata[row][column*TILE_BITS+:TILE_BITS])
            );
          end
          FAKERAM7_64X256: begin : g_tile
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(row_ce[row]),
                .we_in(ram_we),
                .addr_in(tile_addr),
                .wd_in(padded_wdata[column*TILE_BITS+:TILE_BITS]),
                .rd_out(row_rdata[row][column*TILE_BITS+:TILE_BITS])
            );
          end
          FAKERAM7_128X64: begin : g_tile
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(row_ce[row]),
                .we_in(ram_we),
                .addr_in(tile_addr),
                .wd_in(padded_wdata[column*TILE_BITS+:TILE_BITS]),
                .rd_out(row_rdata[row][column*TILE_BITS+:TILE_BITS])
            );
          end
          FAKERAM7_256X32: begin : g_tile
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(row_ce[row]),
                .we_in(ram_we),
                .addr_in(tile_addr),
                .wd_in(padded_wdata[column*TILE_BITS+:TILE_BITS]),
                .rd_out(row_rdata[row][column*TILE_BITS+:TILE_BITS])
            );
          end
        endcase
      end
    end

  end else begin : g_array
    logic read_enable;
    logic write_enable;
    logic [WIDTH-1:0] memory_q[WORDS];
    logic [WIDTH-1:0] read_data_q;

    assign read_enable  = ram_ce && !ram_we;
    assign write_enable = ram_ce && ram_we;

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory_q[ram_addr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data_q <= memory_q[ram_addr];
      end
    end

    assign ram_rdata = read_data_q;
  end

endmodule
