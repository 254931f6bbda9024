// Tree pseudo-LRU update on an access: every node on the accessed way's path
// points away from it (bit 1 = LRU side right). Combinational.

module pyl2_plru_touch #(
    parameter  int unsigned WAYS   = pyl2_pkg::WAYS,
    localparam int unsigned LEVELS = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned LEAVES = 1 << LEVELS,
    localparam int unsigned PLRU_W = LEAVES - 1,
    localparam int unsigned WAY_W  = LEVELS
) (
    input  logic [PLRU_W-1:0] plru_i,
    input  logic [ WAY_W-1:0] way_i,
    output logic [PLRU_W-1:0] plru_o
);
  always_comb begin
    plru_o = plru_i;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      plru_o[(1<<level)-1+(way_i>>(LEVELS-level))] = !way_i[LEVELS-1-level];
    end
  end

endmodule
