// One-port synchronous RAM wrapper (read or write each cycle, no write mask,
// read data in the next cycle). Behavioral model; the synthesis build maps it
// onto the platform's one-port macros.

module pyl2_sram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);
  logic [WIDTH-1:0] mem[DEPTH];

  // No reset: contents are never read before they are written (tags are
  // initialised after reset, data lines are read only after a fill)
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (write_i) mem[addr_i] <= wdata_i;
      else rdata_o <= mem[addr_i];
    end
  end

endmodule
