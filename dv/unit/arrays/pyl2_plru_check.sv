// PLRU pick/touch checks for one way count against a reference tree walk:
// picks only candidates, agrees with the walk, and a touched way is not picked
// while another candidate exists.

module pyl2_plru_check #(
    parameter int unsigned WAYS = 4
);
  localparam int unsigned LEVELS = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned PLRU_W = LEAVES - 1;
  localparam int unsigned WAY_W = LEVELS;

  logic [PLRU_W-1:0] plru;
  logic [PLRU_W-1:0] touched;
  logic [WAYS-1:0] cand;
  logic [WAYS-1:0] onehot;
  logic any;
  logic [WAY_W-1:0] way;
  logic [WAY_W-1:0] touch_way;

  pyl2_plru_pick #(
      .WAYS(WAYS)
  ) u_pick (
      .plru_i      (plru),
      .cand_i      (cand),
      .any_o       (any),
      .way_o       (way),
      .way_onehot_o(onehot)
  );

  pyl2_plru_touch #(
      .WAYS(WAYS)
  ) u_touch (
      .plru_i(plru),
      .way_i (touch_way),
      .plru_o(touched)
  );

  // Reference: walk down from the root, halving the leaf range at each level
  function automatic int ref_pick(input logic [PLRU_W-1:0] bits, input logic [WAYS-1:0] mask);
    int node = 0;
    int low = 0;
    int size = LEAVES;
    if (mask == '0) return -1;
    while (size > 1) begin
      int half = size / 2;
      bit left_has = 0;
      bit right_has = 0;
      bit right;
      for (int i = low; i < low + half; i++) if (i < WAYS && mask[i]) left_has = 1;
      for (int i = low + half; i < low + size; i++) if (i < WAYS && mask[i]) right_has = 1;
      right = right_has && (bits[node] || !left_has);
      if (right) low += half;
      node = 2 * node + 1 + int'(right);
      size = half;
    end
    return low;
  endfunction

  function automatic logic [PLRU_W-1:0] ref_touch(input logic [PLRU_W-1:0] bits, input int target);
    int node = 0;
    int low = 0;
    int size = LEAVES;
    while (size > 1) begin
      int half = size / 2;
      bit right = (target >= low + half);
      bits[node] = !right;  // LRU side is away from the access
      if (right) low += half;
      node = 2 * node + 1 + int'(right);
      size = half;
    end
    return bits;
  endfunction

  function automatic logic [WAYS-1:0] random_mask();
    logic [WAYS-1:0] mask;
    for (int i = 0; i < WAYS; i++) mask[i] = ($urandom % 2) == 1;
    return mask;
  endfunction

  function automatic logic [PLRU_W-1:0] random_bits();
    logic [PLRU_W-1:0] bits;
    for (int i = 0; i < PLRU_W; i++) bits[i] = ($urandom % 2) == 1;
    return bits;
  endfunction

  int unsigned checks;
  int unsigned errors;

  task automatic expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 5) $display("  plru WAYS=%0d: %s", WAYS, what);
    end
  endtask

  task automatic check_pick(input logic [PLRU_W-1:0] bits, input logic [WAYS-1:0] mask);
    int expected;
    plru = bits;
    cand = mask;
    #1;
    expected = ref_pick(bits, mask);
    expect_true(any == (mask != '0), $sformatf("any=%0b for cand %b", any, mask));
    if (mask == '0) begin
      expect_true(onehot == '0, $sformatf("onehot %b with no candidate", onehot));
    end else begin
      expect_true(mask[way] && onehot == (WAYS'(1) << way), $sformatf(
                  "bits %b cand %b: way %0d onehot %b", bits, mask, way, onehot));
      expect_true(int'(way) == expected, $sformatf(
                  "bits %b cand %b: way %0d, reference %0d", bits, mask, way, expected));
    end
  endtask

  task automatic run(output int unsigned run_checks, output int unsigned run_errors);
    checks = 0;
    errors = 0;
    // Pick: exhaustive where small, random otherwise
    if (PLRU_W + WAYS <= 12) begin
      for (int b = 0; b < (1 << PLRU_W); b++) begin
        for (int m = 0; m < (1 << WAYS); m++) check_pick(PLRU_W'(b), WAYS'(m));
      end
    end else begin
      for (int n = 0; n < 20000; n++) check_pick(random_bits(), (n % 16 == 0) ? '0 : random_mask());
    end
    // Touch: against the reference, then the touched way loses to any other candidate
    for (int n = 0; n < 4000; n++) begin
      logic [PLRU_W-1:0] bits = random_bits();
      int target = $urandom % WAYS;
      logic [WAYS-1:0] mask = random_mask();
      logic [PLRU_W-1:0] after;
      plru = bits;
      touch_way = WAY_W'(target);
      #1;
      after = touched;
      expect_true(after == ref_touch(bits, target), $sformatf(
                  "touch %0d of %b gave %b", target, bits, after));
      mask[target] = 1'b1;
      plru = after;
      cand = mask;
      #1;
      if ($countones(mask) > 1) begin
        expect_true(int'(way) != target && mask[way], $sformatf(
                    "after touch %0d, cand %b picked %0d", target, mask, way));
      end else begin
        expect_true(int'(way) == target, $sformatf("only candidate %0d, picked %0d", target, way));
      end
    end
    run_checks = checks;
    run_errors = errors;
  endtask

endmodule
