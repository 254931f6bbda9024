// Tree pseudo-LRU victim pick among candidate ways. Heap-ordered nodes (root 0,
// children 2n+1 and 2n+2); a node bit of 1 points the LRU side right. Each node
// follows its bit unless that side has no candidate. Combinational.

module pyl2_plru_pick #(
    parameter  int unsigned WAYS   = pyl2_pkg::WAYS,
    localparam int unsigned LEVELS = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned LEAVES = 1 << LEVELS,
    localparam int unsigned PLRU_W = LEAVES - 1,
    localparam int unsigned WAY_W  = LEVELS
) (
    input  logic [PLRU_W-1:0] plru_i,
    input  logic [  WAYS-1:0] cand_i,
    output logic              any_o,
    output logic [ WAY_W-1:0] way_o,
    output logic [  WAYS-1:0] way_onehot_o
);
  // any[n]: subtree of node n holds a candidate; nodes PLRU_W.. are the leaves
  logic [2*LEAVES-2:0] any;
  logic [  PLRU_W-1:0] go_right;
  logic [  LEAVES-1:0] pick;

  always_comb begin
    any = '0;
    for (int unsigned w = 0; w < WAYS; w++) any[PLRU_W+w] = cand_i[w];  // leaves >= WAYS stay 0
    for (int n = int'(PLRU_W) - 1; n >= 0; n--) any[n] = any[2*n+1] || any[2*n+2];
  end

  always_comb begin
    for (int unsigned n = 0; n < PLRU_W; n++) begin
      go_right[n] = any[2*n+2] && (plru_i[n] || !any[2*n+1]);
    end
  end

  // A leaf is picked when every node on its path turns toward it
  always_comb begin
    for (int unsigned w = 0; w < LEAVES; w++) begin
      pick[w] = any[0];
      for (int unsigned level = 0; level < LEVELS; level++) begin
        pick[w] = pick[w] && (go_right[(1<<level)-1+(w>>(LEVELS-level))] == w[LEVELS-1-level]);
      end
    end
  end

  always_comb begin
    way_o = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (pick[w]) way_o = way_o | WAY_W'(w);
    end
  end

  assign any_o = any[0];
  assign way_onehot_o = pick[WAYS-1:0];

endmodule
