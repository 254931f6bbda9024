// One-port synchronous RAM wrapper: read or write each cycle, no write mask;
// read data in the cycle after a read (not held after a write).
// Behavioral model by default; with PYL2_ASAP7_MACROS, arrays over 4,096 bits
// are tiled over ASAP7 fakeram7 macros (width tiles, depth decode).

module pyl2_sram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                                         clk_i,
    input  logic                                         req_i,
    input  logic                                         write_i,
    input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr_i,
    input  logic [                            WIDTH-1:0] wdata_i,
    output logic [                            WIDTH-1:0] rdata_o
);

  // fakeram7 macros this wrapper tiles over: depth, width and placed area in
  // square micrometres (LEF size plus the 2 um placement halo on each side)
  localparam int unsigned MACRO_KINDS = 5;
  localparam int unsigned KIND_2048X39 = 0;
  localparam int unsigned KIND_256X256 = 1;
  localparam int unsigned KIND_256X32 = 2;
  localparam int unsigned KIND_128X64 = 3;
  localparam int unsigned KIND_64X256 = 4;

  function automatic int unsigned macro_depth(input int unsigned kind);
    case (kind)
      KIND_2048X39: return 2048;
      KIND_256X256: return 256;
      KIND_256X32:  return 256;
      KIND_128X64:  return 128;
      KIND_64X256:  return 64;
      default:      return 1;
    endcase
  endfunction

  function automatic int unsigned macro_width(input int unsigned kind);
    case (kind)
      KIND_2048X39: return 39;
      KIND_256X256: return 256;
      KIND_256X32:  return 32;
      KIND_128X64:  return 64;
      KIND_64X256:  return 256;
      default:      return 1;
    endcase
  endfunction

  function automatic int unsigned macro_area(input int unsigned kind);
    case (kind)
      KIND_2048X39: return 4151;  // 20.33 x 166.6
      KIND_256X256: return 3278;  // 33.25 x 84.0
      KIND_256X32:  return 569;  // 8.36 x 42.0
      KIND_128X64:  return 530;  // 16.72 x 21.6
      KIND_64X256:  return 1893;  // 33.25 x 46.8
      default:      return 0;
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
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row_q;

    assign wdata_wide = (COLS * TILE_WIDTH)'(wdata_i);
    assign tile_addr  = TILE_ADDR_W'(addr_i);
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr_i >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    // Read-data row select; a data-path register, valid with the read data
    always_ff @(posedge clk_i) begin
      if (req_i && !write_i) read_row_q <= row;
    end
    assign rdata_o = WIDTH'(rdata_rows[read_row_q]);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic enable;
      assign enable = req_i && (row == ROW_W'(r));
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_rows[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end
  end else begin : g_behavioral
    logic [WIDTH-1:0] mem[DEPTH];

    // No reset: contents are never read before they are written (tags are
    // initialised after reset, data lines are read only after a fill)
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (write_i) mem[addr_i] <= wdata_i;
        else rdata_o <= mem[addr_i];
      end
    end
  end

endmodule
