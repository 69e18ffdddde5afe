// One-read one-write RAM wrapper

module slv_ram_1r1w #(
    parameter  int unsigned WORDS  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              ram_ren,
    input  logic [ADDR_W-1:0] ram_raddr,
    output logic [ WIDTH-1:0] ram_rdata,
    input  logic              ram_wen,
    input  logic [ADDR_W-1:0] ram_waddr,
    input  logic [ WIDTH-1:0] ram_wdata
);

  // Macro catalogue
  localparam int unsigned FAKEREGFILE_128X64 = 0;
  localparam int unsigned FAKEREGFILE_64X64 = 1;
  localparam int unsigned MACRO_COUNT = FAKEREGFILE_64X64 + 1;
  localparam int unsigned NO_MACRO = MACRO_COUNT;

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned SMALL_MIN_BITS = 1024;
  localparam int unsigned SMALL_BITS_PER_TILE = 512;
  localparam int unsigned MAX_TILES = 16;

  function automatic int unsigned macro_words(int unsigned macro);
    case (macro)
      FAKEREGFILE_128X64: return 128;
      default:            return 64;
    endcase
  endfunction

  // Both regfiles are 64 bits wide
  function automatic int unsigned macro_bits(int unsigned macro);
    return (macro < MACRO_COUNT) ? 64 : 0;
  endfunction

  // Choose the fewest tiles, then the smallest macro, and refuse a large fit under half full
  function automatic int unsigned pick_macro(int unsigned words, int unsigned width,
                                             bit over_limit);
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
      if ((over_limit ? ((tiles <= MAX_TILES) && (2 * words * width >= tiles * tile_bits))
                 : (tiles * SMALL_BITS_PER_TILE <= words * width)) &&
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

  // Place arrays from 1 Kbit in macros as well when each tile holds at least 512 of their
  // bits, because a 64 x 64 regfile is smaller than 512 bits of flops with their enables and mux
  localparam bit LARGE = (WORDS * WIDTH > FLOP_MAX_BITS);
  localparam bit SMALL = !LARGE && (WORDS * WIDTH >= SMALL_MIN_BITS);
  localparam int unsigned MACRO = (LARGE || SMALL) ? pick_macro(WORDS, WIDTH, LARGE) : NO_MACRO;
  localparam bit USE_MACRO = MACROS_PRESENT && (MACRO != NO_MACRO);

  if (LARGE && (MACRO == NO_MACRO)) begin : g_unsupported
    $error("slv_ram_1r1w: no ASAP7 macro tiling for %0d x %0d", WORDS, WIDTH);
  end else if (USE_MACRO) begin : g_macro
    localparam int unsigned TILE_WORDS = macro_words(MACRO);
    localparam int unsigned TILE_BITS = macro_bits(MACRO);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_WORDS);
    localparam int unsigned ROWS = (WORDS + TILE_WORDS - 1) / TILE_WORDS;
    localparam int unsigned COLUMNS = (WIDTH + TILE_BITS - 1) / TILE_BITS;
    localparam int unsigned PADDED_W = COLUMNS * TILE_BITS;

    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [PADDED_W-1:0] padded_wdata;
    logic [ROWS-1:0] row_ren;
    logic [ROWS-1:0] row_wen;
    /* verilator lint_off UNUSEDSIGNAL */  // Padding bits of the last column are never read.
    logic [PADDED_W-1:0] row_rdata[ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    assign tile_raddr   = TILE_ADDR_W'(ram_raddr);
    assign tile_waddr   = TILE_ADDR_W'(ram_waddr);
    assign padded_wdata = PADDED_W'(ram_wdata);

    // Select rows and register the read row for the output mux
    if (ROWS == 1) begin : g_one_row
      assign row_ren[0] = ram_ren;
      assign row_wen[0] = ram_wen;
      assign ram_rdata  = row_rdata[0][WIDTH-1:0];
    end else begin : g_rows
      localparam int unsigned ROW_W = ADDR_W - TILE_ADDR_W;

      logic [ROW_W-1:0] read_row;
      logic [ROW_W-1:0] write_row;
      logic [ROW_W-1:0] read_row_q;

      assign read_row  = ram_raddr[ADDR_W-1:TILE_ADDR_W];
      assign write_row = ram_waddr[ADDR_W-1:TILE_ADDR_W];

      for (genvar row = 0; row < ROWS; row++) begin : g_row_enable
        assign row_ren[row] = ram_ren && (read_row == ROW_W'(row));
        assign row_wen[row] = ram_wen && (write_row == ROW_W'(row));
      end

      always_ff @(posedge clk) begin
        if (ram_ren) begin
          read_row_q <= read_row;
        end
      end

      assign ram_rdata = row_rdata[read_row_q][WIDTH-1:0];
    end

    // Place the tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        case (MACRO)
          FAKEREGFILE_128X64: begin : g_tile
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(row_ren[row]),
                .raddr_in(tile_raddr),
                .rdata_out(row_rdata[row][column*TILE_BITS+:TILE_BITS]),
                .wclk(clk),
                .wen_in(row_wen[row]),
                .waddr_in(tile_waddr),
                .wdata_in(padded_wdata[column*TILE_BITS+:TILE_BITS]),
                .wmask_in({TILE_BITS{1'b1}})
            );
          end
          FAKEREGFILE_64X64: begin : g_tile
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(row_ren[row]),
                .raddr_in(tile_raddr),
                .rdata_out(row_rdata[row][column*TILE_BITS+:TILE_BITS]),
                .wclk(clk),
                .wen_in(row_wen[row]),
                .waddr_in(tile_waddr),
                .wdata_in(padded_wdata[column*TILE_BITS+:TILE_BITS]),
                .wmask_in({TILE_BITS{1'b1}})
            );
          end
        endcase
      end
    end

  end else begin : g_array
    logic collision;
    logic [WIDTH-1:0] memory_q[WORDS];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (ram_wen) begin
        memory_q[ram_waddr] <= ram_wdata;
      end
    end

    // Return X for a read of the address being written, because the macro leaves it undefined
    assign collision = ram_ren && ram_wen && (ram_raddr == ram_waddr);

    always_ff @(posedge clk) begin
      if (ram_ren) begin
        read_data_q <= collision ? 'x : memory_q[ram_raddr];
      end
    end

    assign ram_rdata = read_data_q;
  end

endmodule
