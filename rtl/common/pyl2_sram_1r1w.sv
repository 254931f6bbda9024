// Register-file wrapper with one read and one write port (read data in the next
// cycle; a read of the address written in the same cycle returns the old word).
// Behavioral model; the synthesis build maps it onto the platform's regfile macros.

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
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (write_i) mem[write_addr_i] <= wdata_i;
    if (read_i) rdata_o <= mem[read_addr_i];
  end

endmodule
