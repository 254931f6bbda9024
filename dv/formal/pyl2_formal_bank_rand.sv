// Random walk of the bank harness under Verilator: clients choose A, Release and silent moves at
// random, memory and clients answer at once (MEM_WAIT = CLIENT_WAIT = 1); prints the cycle of
// each evict-refill cover, so a cover trace is found where BMC cannot reach it.

module pyl2_formal_bank_rand
  import pyl2_pkg::*;
#(
    parameter int unsigned LINES_USED = 3,
    parameter int unsigned DONE_BOUND = 255
);
  localparam int unsigned LINE_ID_W = 2;
  localparam int unsigned LINES = 4;

  logic clk = 1'b0;
  logic [CLIENTS-1:0] a_new;
  logic [CLIENTS-1:0][LINE_ID_W-1:0] a_new_line;
  logic [CLIENTS-1:0][1:0] a_new_kind;
  logic silent;
  logic silent_dirty;
  logic [CLIENT_W-1:0] silent_client;
  logic [LINE_ID_W-1:0] silent_line;
  logic c_pick;
  logic [CLIENT_W-1:0] c_pick_client;
  logic [LINE_ID_W-1:0] c_pick_line;
  logic c_pick_release;

  pyl2_formal_bank #(
      .MEM_WAIT(1),
      .CLIENT_WAIT(1),
      .LINES_USED(LINES_USED),
      .ATOMICS(1'b0),
      .COVER_DEEP(1'b1),
      .DONE_BOUND(DONE_BOUND)
  ) u_harness (
      .clk_i(clk),
      .a_new(a_new),
      .a_new_line(a_new_line),
      .a_new_kind(a_new_kind),
      .silent(silent),
      .silent_dirty(silent_dirty),
      .silent_client(silent_client),
      .silent_line(silent_line),
      .d_ready('1),
      .c_pick(c_pick),
      .c_pick_client(c_pick_client),
      .c_pick_line(c_pick_line),
      .c_pick_release(c_pick_release),
      .e_pick(1'b1),
      .b_ready(1'b1),
      .rd_ready(1'b1),
      .wr_ready(1'b1),
      .w_ready(1'b1),
      .r_pick('1),
      .b_pick('1)
  );

  int unsigned seed;
  int unsigned a_percent;  // chance of a new A per client and cycle
  int unsigned rel_percent;  // chance of a voluntary release in a free C cycle
  int unsigned silent_percent;
  int unsigned m_percent;  // chance that a new A from I is an AcquireM
  int unsigned active;  // clients that send A and Release (the others only answer)
  int unsigned outstanding;  // A messages a client keeps in flight at most
  int unsigned in_flight;
  bit trace;  // print each message at the bank's ports
  int unsigned cycles;  // stop after this many cycles
  bit to_end;  // run all cycles, past the second evict-refill
  bit skip_probe;  // selftest: leave probes unanswered, which the harness's assumptions catch
  int unsigned cycle = 0;
  int unsigned refills_seen = 0;
  int unsigned longest_wait = 0;  // cycles from an A's acceptance to its D's last beat
  logic probe_found;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("a=%d", a_percent)) a_percent = 30;
    if (!$value$plusargs("rel=%d", rel_percent)) rel_percent = 5;
    if (!$value$plusargs("silent=%d", silent_percent)) silent_percent = 5;
    if (!$value$plusargs("m=%d", m_percent)) m_percent = 50;
    if (!$value$plusargs("active=%d", active)) active = CLIENTS;
    trace = $test$plusargs("trace");
    to_end = $test$plusargs("to_end");
    skip_probe = $test$plusargs("skip_probe");
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200;
    if (!$value$plusargs("outstanding=%d", outstanding)) outstanding = LINES;
    void'($urandom(seed));
  end

  always #1 clk = ~clk;

  // inputs change on the falling edge; a pending probe is answered first (CLIENT_WAIT = 1)
  always @(negedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      in_flight = 0;
      for (int l = 0; l < LINES; l++) in_flight += 32'(u_harness.a_out_q[c][l]);
      a_new[c] = ($urandom_range(99) < a_percent) && (c < active) && (in_flight < outstanding);
      a_new_line[c] = LINE_ID_W'($urandom_range(LINES_USED - 1));
      // kind 1 AcquireM fromI, 0 AcquireS (the harness turns neither into fromS: from S it
      // sends only kind 2)
      a_new_kind[c] = ($urandom_range(99) < m_percent) ? 2'd1 : 2'd0;
      if (u_harness.state_q[c][a_new_line[c]] == MESI_S) a_new_kind[c] = 2'd2;
    end
    silent = ($urandom_range(99) < silent_percent);
    silent_dirty = 1'($urandom_range(1));
    silent_client = CLIENT_W'($urandom_range(CLIENTS - 1));
    silent_line = LINE_ID_W'($urandom_range(LINES_USED - 1));
    probe_found = 1'b0;
    c_pick = 1'b1;
    c_pick_client = '0;
    c_pick_line = '0;
    c_pick_release = 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      for (int l = 0; l < LINES; l++) begin
        if (u_harness.probe_q[c][l] && !probe_found && !skip_probe) begin
          probe_found   = 1'b1;
          c_pick_client = CLIENT_W'(c);
          c_pick_line   = LINE_ID_W'(l);
        end
      end
    end
    if (!probe_found) begin
      c_pick = ($urandom_range(99) < rel_percent);
      c_pick_release = 1'b1;
      c_pick_client = CLIENT_W'($urandom_range(active - 1));
      c_pick_line = LINE_ID_W'($urandom_range(LINES_USED - 1));
    end
  end

  always @(posedge clk) begin
    if (trace) begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (u_harness.acand.take[c])
          $display(
              "%0d A taken c%0d line %0d kind %0d",
              cycle,
              c,
              u_harness.head_line_q[c],
              u_harness.a_kind_q[c][u_harness.head_line_q[c]]
          );
        if (u_harness.d_last_go[c])
          $display(
              "%0d D done c%0d %s line %0d param %0d",
              cycle,
              c,
              u_harness.d_hdr_q[c].opcode.name(),
              u_harness.d_hdr_q[c].source,
              u_harness.d_hdr_q[c].param
          );
      end
      if (u_harness.b_take)
        $display(
            "%0d B %s line %0d targets %b",
            cycle,
            u_harness.b_out.msg.opcode.name(),
            u_harness.b_line,
            u_harness.b_out.msg.targets
        );
      if (u_harness.c_start)
        $display(
            "%0d C start c%0d line %0d %s",
            cycle,
            u_harness.c_pick_client,
            u_harness.c_pick_line,
            u_harness.c_start_hdr.opcode.name()
        );
      if (u_harness.rd_take)
        $display("%0d mem read line %0d", cycle, u_harness.line_id(u_harness.mem.rd_line));
      if (u_harness.wr_take)
        $display("%0d mem write line %0d", cycle, u_harness.line_id(u_harness.mem.wr_line));
      if (u_harness.b_send != '0) $display("%0d mem write done", cycle);
    end
    cycle <= cycle + 1;
    for (int c = 0; c < CLIENTS; c++)
    for (int l = 0; l < LINES; l++)
    if (32'(u_harness.a_age_q[c][l]) > longest_wait) longest_wait = 32'(u_harness.a_age_q[c][l]);
    if (cycle >= cycles) begin
      $display("seed %0d: %0d evict-refills in %0d cycles, longest wait %0d", seed, refills_seen,
               cycles, longest_wait);
      $finish;
    end
  end
  if (LINES_USED >= 3) begin : g_refills
    always @(posedge clk) begin
      if (32'(u_harness.g_cover_deep.g_evict.refills_q) > refills_seen) begin
        refills_seen = 32'(u_harness.g_cover_deep.g_evict.refills_q);
        // the cover is true in the cycle after the grant's last beat: BMC step = cycle
        $display("seed %0d: evict-refill %0d at step %0d", seed, refills_seen, cycle);
        if (refills_seen >= 2 && !to_end) $finish;
      end
    end
  end
endmodule
