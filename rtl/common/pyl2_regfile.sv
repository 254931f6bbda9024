// Register-file wrapper in flops for small multi-ported arrays that no macro serves:
// write ports in fixed priority (the highest-numbered port enabled for an address wins)
// and asynchronous read ports. Words are undefined until written.

module pyl2_regfile #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WRITE_PORTS = 1,
    parameter int unsigned READ_PORTS = 1
) (
    input logic clk_i,

    input logic [WRITE_PORTS-1:0]                    write_i,
    input logic [WRITE_PORTS-1:0][$clog2(DEPTH)-1:0] write_addr_i,
    input logic [WRITE_PORTS-1:0][        WIDTH-1:0] wdata_i,

    input  logic [READ_PORTS-1:0][$clog2(DEPTH)-1:0] read_addr_i,
    output logic [READ_PORTS-1:0][        WIDTH-1:0] rdata_o
);
  logic [WIDTH-1:0] mem_q[DEPTH];

  // later ports overwrite earlier ones on the same address
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < WRITE_PORTS; p++) begin
      if (write_i[p]) mem_q[write_addr_i[p]] <= wdata_i[p];
    end
  end

  for (genvar r = 0; r < READ_PORTS; r++) begin : g_read
    assign rdata_o[r] = mem_q[read_addr_i[r]];
  end

endmodule
