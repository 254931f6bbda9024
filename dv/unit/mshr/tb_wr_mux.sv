// pyl2_mshr_wr_mux unit test: writebacks and DMA write misses as two write sources;
// AW alternates when both wait, W follows AW order (architecture, memory writes).

module tb_wr_mux;
  import pyl2_pkg::*;

  localparam int unsigned SOURCES = 2;  // 0: writeback buffer, 1: DMA write misses
  localparam int unsigned SRC_WB = 0;
  localparam int unsigned SRC_DMA = 1;
  localparam int unsigned MAX_OPEN_AW = 2;  // each source keeps at most two AWs ahead of W
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic       [SOURCES-1:0]                aw_valid;
  logic       [SOURCES-1:0]                aw_ready;
  line_t      [SOURCES-1:0]                aw_line;
  logic       [SOURCES-1:0][MEM_TAG_W-1:0] aw_tag;
  logic       [SOURCES-1:0]                w_valid;
  logic       [SOURCES-1:0]                w_ready;
  beat_data_t [SOURCES-1:0]                w_data;
  beat_strb_t [SOURCES-1:0]                w_strb;
  logic       [SOURCES-1:0]                w_last;
  logic                                    wb_w_poison;

  logic                                    wr_valid;
  logic                                    wr_ready;
  line_t                                   wr_line;
  logic       [MEM_TAG_W-1:0]              wr_tag;
  logic                                    mem_w_valid;
  logic                                    mem_w_ready;
  beat_data_t                              mem_w_data;
  beat_strb_t                              mem_w_strb;
  logic                                    mem_w_poison;
  logic                                    mem_w_last;

  pyl2_mshr_wr_mux dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .wb_wr_valid_i(aw_valid[SRC_WB]),
      .wb_wr_ready_o(aw_ready[SRC_WB]),
      .wb_wr_line_i(aw_line[SRC_WB]),
      .wb_wr_tag_i(aw_tag[SRC_WB]),
      .wb_w_valid_i(w_valid[SRC_WB]),
      .wb_w_ready_o(w_ready[SRC_WB]),
      .wb_w_data_i(w_data[SRC_WB]),
      .wb_w_strb_i(w_strb[SRC_WB]),
      .wb_w_poison_i(wb_w_poison),
      .wb_w_last_i(w_last[SRC_WB]),
      .dma_wr_valid_i(aw_valid[SRC_DMA]),
      .dma_wr_ready_o(aw_ready[SRC_DMA]),
      .dma_wr_line_i(aw_line[SRC_DMA]),
      .dma_wr_tag_i(aw_tag[SRC_DMA]),
      .dma_w_valid_i(w_valid[SRC_DMA]),
      .dma_w_ready_o(w_ready[SRC_DMA]),
      .dma_w_data_i(w_data[SRC_DMA]),
      .dma_w_strb_i(w_strb[SRC_DMA]),
      .dma_w_last_i(w_last[SRC_DMA]),
      .wr_valid_o(wr_valid),
      .wr_ready_i(wr_ready),
      .wr_line_o(wr_line),
      .wr_tag_o(wr_tag),
      .w_valid_o(mem_w_valid),
      .w_ready_i(mem_w_ready),
      .w_data_o(mem_w_data),
      .w_strb_o(mem_w_strb),
      .w_poison_o(mem_w_poison),
      .w_last_o(mem_w_last)
  );

  int unsigned cycle = 0;
  int unsigned passed = 0;  // tests
  int unsigned failed = 0;
  string test_name = "reset";
  int unsigned test_checks = 0;
  int unsigned test_mismatches = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit ok, input string what);
    test_checks = test_checks + 1;
    if (!ok) begin
      test_mismatches = test_mismatches + 1;
      if (test_mismatches <= 10) $display("[%0d] mismatch in %s: %s", cycle, test_name, what);
    end
  endfunction

  function automatic void start_test(input string name);
    test_name = name;
    test_checks = 0;
    test_mismatches = 0;
  endfunction

  function automatic void end_test();
    if (test_mismatches == 0 && test_checks > 0) begin
      passed++;
      $display("PASS %s (%0d checks)", test_name, test_checks);
    end else begin
      failed++;
      $display("FAIL %s: %0d of %0d checks failed", test_name, test_mismatches, test_checks);
    end
  endfunction

  // each write is numbered per source; line, tag and beats follow from (source, number)
  function automatic line_t write_line(input int src, input int n);
    return line_t'(32'h1000 * (src + 1) + n);
  endfunction

  function automatic beat_data_t write_beat(input int src, input int n, input int beat);
    beat_data_t value;
    for (int w = 0; w < DATA_BITS / 32; w++)
    value[w*32+:32] = 32'(src + 1) * 32'h0100_0000 + 32'(n * 16 + beat) * 32'd2654435761 + 32'(w);
    return value;
  endfunction

  function automatic beat_strb_t write_strb(input int src, input int n, input int beat);
    return (src == SRC_WB) ? '1 : beat_strb_t'({(STRB_BITS / 8) {8'hF0 ^ 8'(n + beat)}});
  endfunction

  function automatic bit write_poison(input int src, input int n, input int beat);
    return (src == SRC_WB) && (((n + beat) % 3) == 0);
  endfunction

  // ---------------------------------------------------------------------------
  // sources: an AW stream and the W beats of accepted AWs in order
  // ---------------------------------------------------------------------------
  int to_send[SOURCES];  // writes still to offer
  int aw_next[SOURCES];  // number of the next AW
  int w_queue[SOURCES][$];  // numbers of accepted AWs whose W beats are due
  int w_beat[SOURCES];
  bit source_random = 1'b0;  // sources drop valid at random between offers
  bit mem_random = 1'b0;  // memory drops AWREADY and WREADY at random
  int aw_ready_period = 1;  // memory takes an AW every this many cycles
  bit aw_offering[SOURCES];

  initial begin
    for (int s = 0; s < SOURCES; s++) begin
      to_send[s] = 0;
      aw_next[s] = 0;
      w_beat[s] = 0;
      aw_offering[s] = 1'b0;
    end
    aw_valid = '0;
    w_valid = '0;
    aw_line = '0;
    aw_tag = '0;
    w_data = '0;
    w_strb = '0;
    w_last = '0;
    wb_w_poison = 1'b0;
    wr_ready = 1'b0;
    mem_w_ready = 1'b0;
  end

  // drive at the negative edge; an offered AW stays until taken (AXI valid rule)
  always @(negedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!aw_offering[s] && to_send[s] > 0 && w_queue[s].size() < MAX_OPEN_AW &&
          (!source_random || $urandom_range(0, 3) != 0)) begin
        aw_offering[s] = 1'b1;
      end
      aw_valid[s] = aw_offering[s];
      aw_line[s]  = write_line(s, aw_next[s]);
      aw_tag[s]   = MEM_TAG_W'(aw_next[s] % (1 << (MEM_TAG_W - 1))) | (MEM_TAG_W'(s) << (MEM_TAG_W - 1));
      w_valid[s]  = (w_queue[s].size() > 0) && (!source_random || $urandom_range(0, 3) != 0);
      if (w_queue[s].size() > 0) begin
        w_data[s] = write_beat(s, w_queue[s][0], w_beat[s]);
        w_strb[s] = write_strb(s, w_queue[s][0], w_beat[s]);
        w_last[s] = (w_beat[s] == BEATS - 1);
        if (s == SRC_WB) wb_w_poison = write_poison(s, w_queue[s][0], w_beat[s]);
      end
    end
    wr_ready = rst_n && (!mem_random || $urandom_range(0, 2) != 0) && (cycle % aw_ready_period == 0);
    mem_w_ready = rst_n && (!mem_random || $urandom_range(0, 2) != 0);
  end

  // ---------------------------------------------------------------------------
  // memory side: AW order, W beats against the AW they follow
  // ---------------------------------------------------------------------------
  typedef struct {
    int src;
    int n;
  } aw_rec_t;
  aw_rec_t mem_aw[$];  // AWs whose W beats are due, in AW order
  aw_rec_t aw_log[$];  // every AW taken, in order
  int mem_beat = 0;
  int both_waiting = 0;  // AWs taken while the other source also waited
  int alternations = 0;
  bit held_prev = 1'b0;
  line_t held_line;
  logic [MEM_TAG_W-1:0] held_tag;

  function automatic int source_of_tag(input logic [MEM_TAG_W-1:0] tag);
    return int'(tag[MEM_TAG_W-1]);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // AW: payload stable while not taken
      // a new offer: when both wait, the source that did not go last is chosen
      if (wr_valid && !held_prev) begin
        int src;
        src = source_of_tag(wr_tag);
        if (aw_valid[1-src] && aw_log.size() > 0) begin
          both_waiting++;
          if (aw_log[$].src != src) alternations++;
          check(aw_log[$].src != src, $sformatf("AW alternates when both wait (source %0d twice)", src));
        end
      end
      if (held_prev) check(wr_valid && wr_line == held_line && wr_tag == held_tag, "AW held stable");
      held_prev = wr_valid && !wr_ready;
      held_line = wr_line;
      held_tag  = wr_tag;
      if (wr_valid && wr_ready) begin
        aw_rec_t r;
        int src;
        src = source_of_tag(wr_tag);
        check(aw_valid[src] && aw_ready[src] && !aw_ready[1-src], "AW taken from the offering source");
        r.src = src;
        r.n   = aw_next[src];
        check(wr_line == write_line(src, r.n), "AW line of the source's write");
        aw_log.push_back(r);
        mem_aw.push_back(r);
        w_queue[src].push_back(r.n);
        aw_next[src]++;
        to_send[src]--;
        aw_offering[src] = 1'b0;
      end
      // W: beats in AW order, each from the right source
      if (mem_w_valid && mem_w_ready) begin
        if (mem_aw.size() == 0) begin
          check(1'b0, "W beat before its AW");
        end else begin
          aw_rec_t r;
          r = mem_aw[0];
          check(mem_w_data == write_beat(r.src, r.n, mem_beat), "W data of the AW at the head");
          check(mem_w_strb == write_strb(r.src, r.n, mem_beat), "W strobes of the AW at the head");
          check(mem_w_poison == write_poison(r.src, r.n, mem_beat), "W poison of writebacks only");
          check(mem_w_last == (mem_beat == BEATS - 1), "WLAST on the line's last beat");
          check(w_valid[r.src] && w_ready[r.src] && !w_ready[1-r.src], "W beat taken from its source");
          mem_beat++;
          if (mem_beat == BEATS) begin
            mem_beat = 0;
            void'(mem_aw.pop_front());
          end
        end
      end
      for (int s = 0; s < SOURCES; s++) begin
        if (w_valid[s] && w_ready[s]) begin
          w_beat[s]++;
          if (w_beat[s] == BEATS) begin
            w_beat[s] = 0;
            void'(w_queue[s].pop_front());
          end
        end
      end
    end
  end

  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic run_writes(input int count_wb, input int count_dma, input string what);
    int limit;
    to_send[SRC_WB] = count_wb;
    to_send[SRC_DMA] = count_dma;
    limit = 20 * (count_wb + count_dma) * (BEATS + 1) + 100;
    for (int n = 0; n < limit; n++) begin
      if (to_send[SRC_WB] == 0 && to_send[SRC_DMA] == 0 && mem_aw.size() == 0 &&
          w_queue[SRC_WB].size() == 0 && w_queue[SRC_DMA].size() == 0)
        break;
      tick();
    end
    check(to_send[SRC_WB] == 0 && to_send[SRC_DMA] == 0, {what, ": every AW taken"});
    check(mem_aw.size() == 0 && w_queue[SRC_WB].size() == 0 && w_queue[SRC_DMA].size() == 0,
          {what, ": every W beat taken"});
  endtask

  // both sources always waiting, AW taken every BEATS + 2 cycles: AWs go wb, DMA, wb, DMA ...
  task automatic test_alternate();
    both_waiting = 0;
    alternations = 0;
    aw_ready_period = BEATS + 2;  // AW, not W, limits: both sources keep an AW waiting
    run_writes(12, 12, "alternate");
    aw_ready_period = 1;
    check(both_waiting >= 20, $sformatf("alternate: both sources waited at %0d AWs", both_waiting));
    check(alternations == both_waiting, "alternate: no source went twice while the other waited");
  endtask

  // random valid and ready on both sides: order, stability and data
  task automatic test_random();
    source_random = 1'b1;
    mem_random = 1'b1;
    run_writes(40, 40, "random");
    check(both_waiting > 0, "random: both sources waited at least once");
    source_random = 1'b0;
    mem_random = 1'b0;
  endtask

  // one source alone is never held back by the other's turn
  task automatic test_one_source();
    int start;
    start = cycle;
    run_writes(0, 6, "DMA alone");
    run_writes(6, 0, "writebacks alone");
    check(cycle - start < 12 * (BEATS + 2) + 20, "one source: writes go back to back");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    tick(2);
    start_test("wr_mux_alternate");
    test_alternate();
    end_test();
    start_test("wr_mux_random");
    test_random();
    end_test();
    start_test("wr_mux_one_source");
    test_one_source();
    end_test();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog, no end after %0d cycles", test_name, WATCHDOG_CYCLES);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
