// Register-file wrapper with one read and one write port (read data in the next
// cycle; a read of the address written in the same cycle returns the old word).
// Behavioral model by default; with PYL2_ASAP7_MACROS, arrays over 4,096 bits
// are tiled over ASAP7 fakeregfile macros (width tiles, depth decode).

module pyl2_sram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk_i,
    input  logic                     read_i,
    input  logic [$clog2(DEPTH)-1:0] read_addr_i,
    output logic [        WIDTH-1:0] rdata_o,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] write_addr_i,
    input  logic [        WIDTH-1:0] wdata_i
);
  // fakeregfile macros this wrapper tiles over: depth, width and placed area in
  // square micrometres (LEF size plus the 2 um placement halo on each side)
  localparam int unsigned MACRO_KINDS = 3;
  localparam int unsigned KIND_32X46 = 0;
  localparam int unsigned KIND_64X64 = 1;
  localparam int unsigned KIND_128X64 = 2;

  function automatic int unsigned macro_depth(input int unsigned kind);
    case (kind)
      KIND_32X46:  return 32;
      KIND_64X64:  return 64;
      KIND_128X64: return 128;
      default:     return 1;
    endcase
  endfunction

  function automatic int unsigned macro_width(input int unsigned kind);
    case (kind)
      KIND_32X46:  return 46;
      KIND_64X64:  return 64;
      KIND_128X64: return 64;
      default:     return 1;
    endcase
  endfunction

  function automatic int unsigned macro_area(input int unsigned kind);
    case (kind)
      KIND_32X46:  return 210;  // 6.08 x 16.8
      KIND_64X64:  return 396;  // 8.36 x 28.0
      KIND_128X64: return 465;  // 8.36 x 33.6
      default:     return 0;
    endcase
  endfunction

  function automatic int unsigned tiles(input int unsigned kind);
    return ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) *
        ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind));
  endfunction

  // The macro kind with the least placed area for this array
  function automatic int unsigned best_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < MACRO_KINDS; kind++) begin
      if (tiles(kind) * macro_area(kind) < tiles(best) * macro_area(best)) best = kind;
    end
    return best;
  endfunction

`ifdef PYL2_ASAP7_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;  // smaller arrays stay in flops
  localparam bit USE_MACROS = (WIDTH * DEPTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
    localparam int unsigned KIND = best_kind();
    localparam int unsigned TILE_DEPTH = macro_depth(KIND);
    localparam int unsigned TILE_WIDTH = macro_width(KIND);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*TILE_WIDTH-1:0] wdata_wide;
    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] rdata_rows;
    logic [TILE_ADDR_W-1:0] read_tile_addr;
    logic [TILE_ADDR_W-1:0] write_tile_addr;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row_q;

    assign wdata_wide = (COLS * TILE_WIDTH)'(wdata_i);
    assign read_tile_addr = TILE_ADDR_W'(read_addr_i);
    assign write_tile_addr = TILE_ADDR_W'(write_addr_i);
    if (ROWS > 1) begin : g_rows
      assign read_row  = ROW_W'(read_addr_i >> TILE_ADDR_W);
      assign write_row = ROW_W'(write_addr_i >> TILE_ADDR_W);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // Read-data row select; a data-path register, valid with the read data
    always_ff @(posedge clk_i) begin
      if (read_i) read_row_q <= read_row;
    end
    assign rdata_o = WIDTH'(rdata_rows[read_row_q]);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic read_enable;
      logic write_enable;
      assign read_enable  = read_i && (read_row == ROW_W'(r));
      assign write_enable = write_i && (write_row == ROW_W'(r));
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_tile_addr),
              .rdata_out(rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (write_tile_addr),
              .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_tile_addr),
              .rdata_out(rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (write_tile_addr),
              .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_tile_addr),
              .rdata_out(rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (write_tile_addr),
              .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end
  end else begin : g_behavioral
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (write_i) mem[write_addr_i] <= wdata_i;
      if (read_i) rdata_o <= mem[read_addr_i];
    end
  end

endmodule
