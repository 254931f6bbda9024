// pyl2_cmo unit test: per-bank stand-ins take line operations at random, end them after a
// random latency (a walk row op with a random set of ways to visit) and hold writebacks
// until a random memory B; checks the operations each command issues and that it finishes
// only after its last end and the B of every writeback live then (interface
// specification, maintenance commands).

module tb_cmo;
  import pyl2_pkg::*;

  localparam int unsigned MAX_CYCLES = 2_000_000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  longint unsigned cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  logic start;
  cmo_cmd_t cmd;
  logic finish;
  logic error;

  pyl2_cmo_if bank_bus[BANKS] ();

  pyl2_cmo u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start),
      .cmd_i(cmd),
      .finish_o(finish),
      .error_o(error),
      .bank_cmo(bank_bus)
  );

  // ---------------------------------------------------------------------------
  // Bank stand-ins
  // ---------------------------------------------------------------------------
  typedef struct {
    req_t req;
    longint unsigned due;
  } pending_t;

  int take_pct = 50;
  int victim_per_mille = 20;  // background writebacks of demand misses
  int wb_pct = 50;  // operations that leave a writeback
  int bank_err_at = -1;  // cycle offset of one bank error pulse, or -1
  int row_way_pct = 50;  // ways a row answer names

  // Row answers given per bank: set -> ways
  way_mask_t answered[BANKS][int];

  req_t taken[BANKS][$];
  pending_t pending[BANKS][$];
  longint unsigned b_due[BANKS][WB_ENTRIES];
  logic [BANKS-1:0][WB_ENTRIES-1:0] await_b;
  logic [BANKS-1:0][WB_ENTRIES-1:0] b_done;
  logic [BANKS-1:0][1:0] done;
  logic [BANKS-1:0] row_valid;
  cmo_row_t [BANKS-1:0] row;
  logic [BANKS-1:0] take;
  logic [BANKS-1:0] bank_err;
  int open_ops;  // taken and not ended, all banks
  longint unsigned last_end_cycle;
  logic [BANKS-1:0][WB_ENTRIES-1:0] await_at_end;  // live when the last operation ended
  longint unsigned b_cycle[BANKS][WB_ENTRIES];

  logic [BANKS-1:0] req_valid;
  req_t [BANKS-1:0] req;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign req_valid[b] = bank_bus[b].req_valid;
    assign req[b] = bank_bus[b].req;
    assign bank_bus[b].take = take[b];
    assign bank_bus[b].done = done[b];
    assign bank_bus[b].row_valid = row_valid[b];
    assign bank_bus[b].row = row[b];
    assign bank_bus[b].error = bank_err[b];
    assign bank_bus[b].wb_await_b = await_b[b];
    assign bank_bus[b].wb_b_done = b_done[b];
  end

  function automatic int free_entry(input int b);
    int free[$];
    for (int e = 0; e < WB_ENTRIES; e++) if (!await_b[b][e]) free.push_back(e);
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size() - 1)];
  endfunction

  function automatic void hold_writeback(input int b, input int latency);
    int e = free_entry(b);
    if (e < 0) return;
    await_b[b][e] = 1'b1;
    b_due[b][e] = cycle + longint'(latency);
  endfunction

  // Outputs change after the clock edge; the engine samples them at the next one
  always @(posedge clk_i) begin
    #1;
    for (int b = 0; b < BANKS; b++) begin
      done[b] = '0;
      row_valid[b] = 1'b0;
      row[b] = '0;
      b_done[b] = '0;
      bank_err[b] = 1'b0;
      for (int e = 0; e < WB_ENTRIES; e++) begin
        if (await_b[b][e] && cycle >= b_due[b][e]) begin
          await_b[b][e] = 1'b0;
          b_done[b][e] = 1'b1;
          b_cycle[b][e] = cycle;
        end
      end
      if (rst_ni && ($urandom_range(999) < victim_per_mille)) hold_writeback(b, $urandom_range(20, 300));
      // one row answer a cycle, each with its own random ways
      begin
        int pick;
        pick = -1;
        foreach (pending[b][k]) begin
          if (pick < 0 && pending[b][k].req.cmo_row && pending[b][k].due <= cycle) pick = k;
        end
        if (pick >= 0) begin
          row_valid[b] = 1'b1;
          row[b].set = set_of(pending[b][pick].req.line);
          for (int w = 0; w < WAYS; w++) row[b].ways[w] = ($urandom_range(99) < row_way_pct);
          if (answered[b].exists(int'(row[b].set))) fail($sformatf("bank %0d: second row op for set %0d", b, row[b].set));
          answered[b][int'(row[b].set)] = row[b].ways;
          pending[b].delete(pick);
          open_ops--;
          if (open_ops == 0) begin
            last_end_cycle = cycle;
            await_at_end   = await_b;
          end
        end
      end
      // up to two line ends a cycle, one per lane
      for (int lane = 0; lane < 2; lane++) begin
        int pick;
        pick = -1;
        foreach (pending[b][k]) begin
          if (pick < 0 && !pending[b][k].req.cmo_row && pending[b][k].due <= cycle) pick = k;
        end
        if (pick >= 0) begin
          pending[b].delete(pick);
          done[b][lane] = 1'b1;
          open_ops--;
          if (open_ops == 0) begin
            last_end_cycle = cycle;
            await_at_end   = await_b;
          end
        end
      end
      if (bank_err_at >= 0 && cycle == longint'(bank_err_at)) bank_err[b] = 1'b1;
      take[b] = req_valid[b] && ($urandom_range(99) < take_pct);
    end
  end

  // A take is seen with the request it took (before the outputs change)
  always @(posedge clk_i) begin
    for (int b = 0; b < BANKS; b++) begin
      if (rst_ni && take[b]) begin
        pending_t p;
        int latency;
        latency = $urandom_range(3, 40);
        p.req = req[b];
        p.due = cycle + longint'(latency);
        taken[b].push_back(p.req);
        pending[b].push_back(p);
        open_ops++;
        if (!p.req.cmo_row && ($urandom_range(99) < wb_pct)) begin
          hold_writeback(b, latency + $urandom_range(1, 150));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int failures = 0;
  int passes = 0;
  int test_failures;

  function automatic void fail(input string what);
    $display("  %s", what);
    test_failures++;
  endfunction

  function automatic req_kind_e kind_of(input logic [1:0] op);
    case (op)
      2'd0: return REQ_CMO_CLEAN;
      2'd1: return REQ_CMO_INVAL;
      default: return REQ_CMO_FLUSH;
    endcase
  endfunction

  // Start a command and wait for its finish; returns the error flag
  task automatic run_command(input cmo_cmd_t command, output logic ended_with_error);
    longint unsigned started;
    for (int b = 0; b < BANKS; b++) begin
      taken[b] = {};
      answered[b].delete();
    end
    last_end_cycle = 0;
    await_at_end = '0;
    @(negedge clk_i);
    cmd   = command;
    start = 1'b1;
    started = cycle;
    @(negedge clk_i);
    start = 1'b0;
    cmd   = '0;  // the engine keeps what it needs
    while (!finish) begin
      @(negedge clk_i);
      if (cycle - started > MAX_CYCLES) begin
        fail("no finish");
        ended_with_error = 1'b1;
        return;
      end
    end
    ended_with_error = error;
    if (open_ops != 0) fail($sformatf("finished with %0d operations not ended", open_ops));
    if (last_end_cycle != 0 && cycle <= last_end_cycle) fail("finished before the last end");
    for (int b = 0; b < BANKS; b++) begin
      for (int e = 0; e < WB_ENTRIES; e++) begin
        if (await_at_end[b][e] && (b_cycle[b][e] < last_end_cycle)) begin
          fail($sformatf("finished before the B of bank %0d writeback %0d", b, e));
        end
      end
    end
  endtask

  task automatic begin_test(input string name);
    test_failures = 0;
    $display("-- %s", name);
  endtask

  task automatic end_test(input string name);
    if (test_failures == 0) begin
      passes++;
      $display("PASS %s", name);
    end else begin
      failures++;
      $display("FAIL %s: %0d checks", name, test_failures);
    end
  endtask

  function automatic int total_taken();
    int n = 0;
    for (int b = 0; b < BANKS; b++) n += taken[b].size();
    return n;
  endfunction

  task automatic test_by_address(input int rounds);
    logic err;
    cmo_cmd_t command;
    begin_test("by_address");
    for (int n = 0; n < rounds; n++) begin
      line_t line = line_t'({$urandom, $urandom});
      bank_t bank = bank_of(line);
      command = '0;
      command.op = 2'($urandom_range(2));
      command.scope = CMO_SCOPE_ADDR;
      command.line = line;
      command.set = set_t'($urandom);
      command.way = 4'($urandom);
      run_command(command, err);
      if (err) fail("by address ended with ERROR");
      if (total_taken() != 1 || taken[bank].size() != 1) begin
        fail($sformatf("by address: %0d operations, expected one in bank %0d", total_taken(), bank));
      end else begin
        req_t r = taken[bank][0];
        if (r.kind != kind_of(command.op) || r.cmo_by_way || r.line != line) begin
          fail($sformatf("by address: got kind %0d by_way %0d line %h", r.kind, r.cmo_by_way, r.line));
        end
      end
    end
    end_test("by_address");
  endtask

  task automatic test_by_setway(input int rounds);
    logic err;
    cmo_cmd_t command;
    begin_test("by_setway");
    for (int n = 0; n < rounds; n++) begin
      int way = $urandom_range(WAYS - 1);
      int bank = (BANKS > 1) ? $urandom_range(BANKS - 1) : 0;
      int set = $urandom_range(SETS - 1);
      command = '0;
      command.op = 2'($urandom_range(2));
      command.scope = CMO_SCOPE_SETWAY;
      command.bank = bank_t'(bank);
      command.set = set_t'(set);
      command.way = 4'(way);
      command.line = line_t'({$urandom, $urandom});
      run_command(command, err);
      if (err) fail("by set/way ended with ERROR");
      if (total_taken() != 1 || taken[bank].size() != 1) begin
        fail($sformatf("by set/way: %0d operations, expected one in bank %0d", total_taken(), bank));
      end else begin
        req_t r = taken[bank][0];
        if (r.kind != kind_of(command.op) || !r.cmo_by_way || 32'(r.way) != way ||
            32'(set_of(r.line)) != set || 32'(bank_of(r.line)) != bank) begin
          fail($sformatf("by set/way: got kind %0d way %0d line %h", r.kind, r.way, r.line));
        end
      end
    end
    end_test("by_setway");
  endtask

  // One row op per set, then exactly one set/way operation per way its answer named,
  // each after that answer
  task automatic test_whole(input string name);
    logic err;
    cmo_cmd_t command;
    bit rows_seen[int];
    bit lines_seen[int];
    int expected_lines;
    begin_test(name);
    command = '0;
    command.op = 2'($urandom_range(2));
    command.scope = CMO_SCOPE_ALL;
    run_command(command, err);
    if (err) fail("whole cache ended with ERROR");
    for (int b = 0; b < BANKS; b++) begin
      rows_seen.delete();
      lines_seen.delete();
      expected_lines = 0;
      foreach (answered[b][set]) expected_lines += $countones(answered[b][set]);
      foreach (taken[b][k]) begin
        req_t r = taken[b][k];
        int set = int'(set_of(r.line));
        if (r.kind != kind_of(command.op) || !r.cmo_by_way || 32'(bank_of(r.line)) != b) begin
          fail($sformatf("bank %0d: bad operation kind %0d line %h", b, r.kind, r.line));
          break;
        end
        if (r.cmo_row) begin
          if (rows_seen.exists(set)) fail($sformatf("bank %0d: row op for set %0d again", b, set));
          rows_seen[set] = 1;
        end else begin
          int key = set * WAYS + int'(r.way);
          if (32'(r.way) >= WAYS || !answered[b].exists(set) || !answered[b][set][r.way] ||
              lines_seen.exists(key)) begin
            fail($sformatf("bank %0d: set/way operation set %0d way %0d not named or repeated",
                           b, set, r.way));
            break;
          end
          lines_seen[key] = 1;
        end
      end
      if (rows_seen.size() != SETS) begin
        fail($sformatf("bank %0d: %0d row ops, expected %0d", b, rows_seen.size(), SETS));
      end
      if (lines_seen.size() != expected_lines) begin
        fail($sformatf("bank %0d: %0d set/way operations, expected %0d", b, lines_seen.size(),
                       expected_lines));
      end
    end
    end_test(name);
  endtask

  task automatic test_bad_commands();
    logic err;
    cmo_cmd_t command;
    begin_test("bad_commands");
    for (int n = 0; n < 12; n++) begin
      command = '0;
      command.op = 2'($urandom_range(2));
      command.scope = CMO_SCOPE_ALL;
      case (n % 3)
        0: command.op = 2'd3;
        1: command.scope = 2'd3;
        default: begin
          command.scope = CMO_SCOPE_SETWAY;
          if (WAYS < 16) command.way = 4'(WAYS + $urandom_range(15 - WAYS));
          else command.op = 2'd3;  // every WAY exists: a reserved op instead
        end
      endcase
      run_command(command, err);
      if (!err) fail($sformatf("reserved or illegal command %0d ended without ERROR", n));
      if (total_taken() != 0) fail($sformatf("illegal command %0d issued operations", n));
    end
    end_test("bad_commands");
  endtask

  task automatic test_bank_error();
    logic err;
    cmo_cmd_t command;
    begin_test("bank_error");
    command = '0;
    command.op = CMO_OP_FLUSH;
    command.scope = CMO_SCOPE_ALL;
    bank_err_at = int'(cycle) + 200;
    run_command(command, err);
    bank_err_at = -1;
    if (!err) fail("a bank error during the walk did not end the command with ERROR");
    run_command(command, err);
    if (err) fail("the next command kept the old ERROR");
    end_test("bank_error");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    start = 1'b0;
    cmd = '0;
    take = '0;
    done = '0;
    row_valid = '0;
    row = '0;
    b_done = '0;
    bank_err = '0;
    await_b = '0;
    open_ops = 0;
    for (int b = 0; b < BANKS; b++) for (int e = 0; e < WB_ENTRIES; e++) b_cycle[b][e] = 0;
    repeat (4) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (4) @(posedge clk_i);
    test_by_address(40);
    test_by_setway(40);
    test_whole("whole_cache");
    row_way_pct = 0;
    test_whole("whole_cache_empty_rows");
    row_way_pct = 100;
    test_whole("whole_cache_full_rows");
    row_way_pct = 50;
    take_pct = 95;
    wb_pct = 90;
    victim_per_mille = 100;  // writebacks outlive the walk
    test_whole("whole_cache_slow_b");
    take_pct = 50;
    wb_pct = 50;
    victim_per_mille = 20;
    test_bad_commands();
    test_bank_error();
    $display("%0d passed, %0d failed", passes, failures);
    $finish;
  end

endmodule
