// Simulation model of the ASAP7 fakeram7_256x32 macro (one port, no write mask),
// for the unit test of the macro-tiled RAM wrapper.

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  logic [31:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;  // read data is not held across a write
      end else rd_out <= mem[addr_in];
    end
  end

endmodule
