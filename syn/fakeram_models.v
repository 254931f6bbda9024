// Behavioral models of the ASAP7 fakeram7 (one port) and fakeregfile (1R1W) macros
// for gate-level simulation of the synthesized netlist; unknown controls corrupt.

module pyl2_model_ram_1p #(
    parameter WIDTH = 32,
    parameter DEPTH = 256,
    parameter ADDR_W = 8
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [ WIDTH-1:0] wd_in,
    output reg [ WIDTH-1:0] rd_out
);
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer i;

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0) begin
      // enable, write enable or address unknown: read data and, if a write may
      // have happened, the whole array become unknown
      rd_out <= {WIDTH{1'bx}};
      if (we_in !== 1'b0) for (i = 0; i < DEPTH; i = i + 1) mem[i] <= {WIDTH{1'bx}};
    end
  end
endmodule

module pyl2_model_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 32,
    parameter ADDR_W = 5
) (
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [ WIDTH-1:0] rdata_out,
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [ WIDTH-1:0] wdata_in,
    input      [ WIDTH-1:0] wmask_in
);
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer i;

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (i = 0; i < DEPTH; i = i + 1) mem[i] <= {WIDTH{1'bx}};
    end
  end

  // a read of the word written in the same edge returns the old word
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) rdata_out <= mem[raddr_in];
    else if (ren_in !== 1'b0) rdata_out <= {WIDTH{1'bx}};
  end
endmodule

`define PYL2_FAKERAM(name, width, depth, addr_w) \
  module name (input clk, input ce_in, input we_in, input [addr_w-1:0] addr_in, \
               input [width-1:0] wd_in, output [width-1:0] rd_out); \
    pyl2_model_ram_1p #(width, depth, addr_w) u_model (clk, ce_in, we_in, addr_in, wd_in, rd_out); \
  endmodule

`define PYL2_FAKEREGFILE(name, width, depth, addr_w) \
  module name (input rclk, input ren_in, input [addr_w-1:0] raddr_in, \
               output [width-1:0] rdata_out, input wclk, input wen_in, \
               input [addr_w-1:0] waddr_in, input [width-1:0] wdata_in, \
               input [width-1:0] wmask_in); \
    pyl2_model_ram_1r1w #(width, depth, addr_w) u_model (rclk, ren_in, raddr_in, rdata_out, \
        wclk, wen_in, waddr_in, wdata_in, wmask_in); \
  endmodule

`PYL2_FAKERAM(fakeram7_2048x39, 39, 2048, 11)
`PYL2_FAKERAM(fakeram7_256x256, 256, 256, 8)
`PYL2_FAKERAM(fakeram7_256x32, 32, 256, 8)
`PYL2_FAKERAM(fakeram7_128x64, 64, 128, 7)
`PYL2_FAKERAM(fakeram7_64x256, 256, 64, 6)
`PYL2_FAKEREGFILE(fakeregfile_32x46, 46, 32, 5)
`PYL2_FAKEREGFILE(fakeregfile_64x64, 64, 64, 6)
`PYL2_FAKEREGFILE(fakeregfile_128x64, 64, 128, 7)
