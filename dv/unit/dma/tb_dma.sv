// Unit testbench for the I/O adapter: an AXI4 master with a golden byte memory, and a
// bank model per bank serving line operations with random latency, beat order and
// errors, and W beat counts that differ from AWLEN+1. Expected values come from the AXI4
// address rules and the port specification.

module tb_dma;
  import pyl2_pkg::*;

  localparam int unsigned CLOCK_PERIOD = 10;
  localparam int unsigned IDS = 1 << DMA_ID_BITS;
  localparam int unsigned BUS_BYTES = DMA_DATA_BITS / 8;
  localparam int unsigned IDLE_LIMIT = 40000;  // cycles a test may wait for its responses

  typedef logic [ADDR_BITS-1:0] addr_t;
  typedef logic [DMA_DATA_BITS-1:0] bus_data_t;
  typedef logic [BUS_BYTES-1:0] bus_strb_t;

  // ---------------------------------------------------------------------------
  // Reference: address hash and AXI4 beat addresses and lanes
  // ---------------------------------------------------------------------------
  function automatic int unsigned ref_bank(input longint unsigned line);
    int unsigned group_bits;
    longint unsigned rest;
    int unsigned bank;
    if (BANKS == 1) return 0;
    group_bits = $clog2(BANKS);
    bank = int'(line % BANKS);
    rest = line >> group_bits;
    while (rest != 0) begin
      bank = bank ^ int'(rest % BANKS);
      rest = rest >> group_bits;
    end
    return bank;
  endfunction

  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    int unsigned burst;
  } ax_t;

  // Burst rules of the port: SLVERR with no access
  function automatic bit ref_refused(input ax_t b);
    longint unsigned bytes;
    longint unsigned aligned;
    if (b.size > 4 || b.burst == 3) return 1;
    bytes   = 64'd1 << b.size;
    aligned = (b.addr / bytes) * bytes;
    if (b.burst == 0) return b.len > 15;
    if (b.burst == 2) return !(b.len inside {1, 3, 7, 15}) || (b.addr != aligned);
    return (aligned + (b.len + 1) * bytes - 1) / 4096 != b.addr / 4096;
  endfunction

  // Address of beat n (0-based) and its byte lanes, as the AXI4 specification gives them
  function automatic void ref_beat(input ax_t b, input int unsigned n, output longint unsigned addr,
                                   output int unsigned lower, output int unsigned upper);
    longint unsigned bytes = 64'd1 << b.size;
    longint unsigned aligned = (b.addr / bytes) * bytes;
    longint unsigned window = bytes * (b.len + 1);
    longint unsigned boundary = (b.addr / window) * window;
    if (b.burst == 0 || n == 0) begin
      addr  = b.addr;
      lower = int'(b.addr - (b.addr / BUS_BYTES) * BUS_BYTES);
      upper = int'(aligned + bytes - 1 - (b.addr / BUS_BYTES) * BUS_BYTES);
    end else begin
      addr = aligned + n * bytes;
      if (b.burst == 2 && addr >= boundary + window) addr = addr - window;
      lower = int'(addr - (addr / BUS_BYTES) * BUS_BYTES);
      upper = lower + int'(bytes) - 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test bookkeeping: a test passes with no errors and at least one checked item
  // ---------------------------------------------------------------------------
  string test_order[$];
  int test_errors[string];
  int test_items[string];
  string current_test = "none";

  function automatic void add_test(input string name);
    test_order.push_back(name);
    test_errors[name] = 0;
    test_items[name] = 0;
    current_test = name;
  endfunction

  function automatic void fail(input string message);
    test_errors[current_test]++;
    if (test_errors[current_test] <= 8) $display("[%0t] FAIL %s: %s", $time, current_test, message);
  endfunction

  function automatic void checked();
    test_items[current_test]++;
  endfunction

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  logic [DMA_ID_BITS-1:0] awid;
  addr_t awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  bus_data_t wdata;
  bus_strb_t wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [DMA_ID_BITS-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [DMA_ID_BITS-1:0] arid;
  addr_t araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [DMA_ID_BITS-1:0] rid;
  bus_data_t rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  err_rpt_t err;

  pyl2_dma_if dma_bus[BANKS] ();

  pyl2_dma u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .dma_awid_i(awid),
      .dma_awaddr_i(awaddr),
      .dma_awlen_i(awlen),
      .dma_awsize_i(awsize),
      .dma_awburst_i(awburst),
      .dma_awlock_i(1'b0),
      .dma_awcache_i(4'b0),
      .dma_awprot_i(3'b0),
      .dma_awvalid_i(awvalid),
      .dma_awready_o(awready),
      .dma_wdata_i(wdata),
      .dma_wstrb_i(wstrb),
      .dma_wlast_i(wlast),
      .dma_wvalid_i(wvalid),
      .dma_wready_o(wready),
      .dma_bid_o(bid),
      .dma_bresp_o(bresp),
      .dma_bvalid_o(bvalid),
      .dma_bready_i(bready),
      .dma_arid_i(arid),
      .dma_araddr_i(araddr),
      .dma_arlen_i(arlen),
      .dma_arsize_i(arsize),
      .dma_arburst_i(arburst),
      .dma_arlock_i(1'b0),
      .dma_arcache_i(4'b0),
      .dma_arprot_i(3'b0),
      .dma_arvalid_i(arvalid),
      .dma_arready_o(arready),
      .dma_rid_o(rid),
      .dma_rdata_o(rdata),
      .dma_rresp_o(rresp),
      .dma_rlast_o(rlast),
      .dma_rvalid_o(rvalid),
      .dma_rready_i(rready),
      .dma(dma_bus),
      .err_o(err)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // A hang ends as a failure of the bench, long before any wall-clock limit
  localparam longint unsigned WATCHDOG_CYCLES = 1000000;
  longint unsigned run_cycles;
  initial run_cycles = 0;
  always @(posedge clk) begin
    run_cycles <= run_cycles + 1;
    if (run_cycles == WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: run not finished after %0d cycles", WATCHDOG_CYCLES);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Knobs (percent per cycle) and memories
  // ---------------------------------------------------------------------------
  int unsigned valid_pct = 80;  // master offers its next AW, W or AR
  int unsigned resp_ready_pct = 80;  // BREADY, RREADY
  int unsigned accept_pct = 70;  // bank takes a request
  int unsigned max_latency = 20;  // bank cycles before serving a request
  bit verbose = 0;

  logic [7:0] golden[longint unsigned];  // master's view, bytes in coherence order
  logic [7:0] bank_mem[longint unsigned];  // what the bank model holds
  logic [LINE_BYTES/8-1:0] poison[longint unsigned];  // line -> poisoned 64-bit words
  bit write_fails[longint unsigned];  // line -> memory write error

  function automatic logic [7:0] golden_byte(input longint unsigned addr);
    return golden.exists(addr) ? golden[addr] : 8'h00;
  endfunction

  function automatic logic [7:0] bank_byte(input longint unsigned addr);
    return bank_mem.exists(addr) ? bank_mem[addr] : 8'h00;
  endfunction

  // ---------------------------------------------------------------------------
  // Master: queued bursts, expected responses per ID
  // ---------------------------------------------------------------------------
  typedef struct {
    bus_data_t data;
    bus_strb_t strb;
    logic last;
  } w_beat_t;

  typedef struct {
    bus_data_t data;
    bus_strb_t lanes;
    logic [1:0] resp;
    logic last;
    longint unsigned addr;  // for messages
  } r_expect_t;

  ax_t aw_queue[$];
  w_beat_t w_queue[$];
  ax_t ar_queue[$];
  logic [1:0] b_expect[IDS][$];
  r_expect_t r_expect[IDS][$];
  int unsigned refused_sent;
  int unsigned refused_logged;
  int unsigned expected_ops;  // one line operation per line a legal burst touches
  longint unsigned logged_lines[$];  // line of every error report, in order
  longint unsigned count_errors_expected[$];  // AWADDR line of each burst with a wrong W count

  // Interface specification, DMA port, W beat count: the burst's data is beats 0..AWLEN up to
  // an early WLAST; the beats after AWLEN are dropped
  function automatic int unsigned beats_taken(input ax_t b, input int unsigned sent);
    return (sent < b.len + 1) ? sent : b.len + 1;
  endfunction

  function automatic int unsigned lines_touched(input ax_t b, input int unsigned beats = 0);
    bit seen[longint unsigned];
    longint unsigned addr;
    int unsigned lower;
    int unsigned upper;
    int unsigned last = (beats == 0) ? b.len : beats - 1;
    for (int unsigned n = 0; n <= last; n++) begin
      ref_beat(b, n, addr, lower, upper);
      seen[addr>>OFFSET_BITS] = 1;
    end
    return seen.num();
  endfunction

  // sent: W beats sent, WLAST on the last (0: AWLEN+1)
  function automatic void queue_write(input ax_t b, input bit random_strobes,
                                      input int unsigned sent = 0);
    bit refused = ref_refused(b);
    bit failed = 0;
    bit bad_count;
    int unsigned taken;
    longint unsigned addr;
    int unsigned lower;
    int unsigned upper;
    w_beat_t beat;
    if (sent == 0) sent = b.len + 1;
    bad_count = (sent != b.len + 1);
    taken = beats_taken(b, sent);
    aw_queue.push_back(b);
    for (int unsigned n = 0; n < sent; n++) begin
      ref_beat(b, (n <= b.len) ? n : b.len, addr, lower, upper);
      beat.data = {$urandom, $urandom, $urandom, $urandom};
      beat.strb = '0;
      for (int unsigned lane = lower; lane <= upper; lane++) begin
        beat.strb[lane] = random_strobes ? 1'($urandom) : 1'b1;
      end
      beat.last = (n == sent - 1);
      w_queue.push_back(beat);
      if (refused || n >= taken) continue;
      for (int unsigned lane = 0; lane < BUS_BYTES; lane++) begin
        longint unsigned byte_addr = (addr / BUS_BYTES) * BUS_BYTES + lane;
        if (write_fails.exists(byte_addr >> OFFSET_BITS)) failed = 1;
        else if (beat.strb[lane]) golden[byte_addr] = beat.data[lane*8+:8];
      end
    end
    b_expect[b.id].push_back((refused || failed || bad_count) ? 2'b10 : 2'b00);
    if (refused) refused_sent++;
    else expected_ops += lines_touched(b, taken);
    if (bad_count) count_errors_expected.push_back(b.addr >> OFFSET_BITS);
  endfunction

  function automatic void queue_read(input ax_t b);
    bit refused = ref_refused(b);
    longint unsigned addr;
    int unsigned lower;
    int unsigned upper;
    r_expect_t beat;
    ar_queue.push_back(b);
    for (int unsigned n = 0; n <= b.len; n++) begin
      ref_beat(b, n, addr, lower, upper);
      beat.data  = '0;
      beat.lanes = '0;
      beat.resp  = refused ? 2'b10 : 2'b00;
      beat.last  = (n == b.len);
      beat.addr  = addr;
      if (!refused) begin
        for (int unsigned lane = lower; lane <= upper; lane++) begin
          longint unsigned byte_addr = (addr / BUS_BYTES) * BUS_BYTES + lane;
          longint unsigned line = byte_addr >> OFFSET_BITS;
          beat.lanes[lane] = 1'b1;
          beat.data[lane*8+:8] = golden_byte(byte_addr);
          if (poison.exists(line) && poison[line][(byte_addr%LINE_BYTES)/8]) beat.resp = 2'b10;
        end
      end
      r_expect[b.id].push_back(beat);
    end
    if (refused) refused_sent++;
    else expected_ops += lines_touched(b);
  endfunction

  // A random legal (or, if asked, refused) burst inside [base, base + span)
  function automatic ax_t random_burst(input longint unsigned base, input int unsigned span,
                                       input bit make_refused);
    ax_t b;
    int unsigned pick = $urandom % 10;
    b.id   = $urandom % IDS;
    b.size = ($urandom % 3 == 0) ? $urandom % 5 : 4;
    b.addr = base + $urandom % span;
    if (pick < 6) begin
      b.burst = 1;
      b.len   = ($urandom % 8 == 0) ? $urandom % 64 : $urandom % 8;
    end else if (pick < 8) begin
      b.burst = 2;
      b.len   = (1 << (1 + $urandom % 4)) - 1;
      b.addr  = (b.addr >> b.size) << b.size;
    end else begin
      b.burst = 0;
      b.len   = $urandom % 16;
    end
    if (ref_refused(b)) b.addr = (b.addr / 4096) * 4096;  // an INCR that crossed: start the page
    if (make_refused) begin
      int unsigned variant = $urandom % 5;
      unique case (variant)
        0: b.burst = 3;
        1: b.size = 5 + $urandom % 3;
        2: begin
          b.burst = 2;
          b.len   = 2 + 2 * ($urandom % 3);
        end
        3: begin
          b.burst = 0;
          b.len   = 16 + $urandom % 200;
        end
        default: begin
          b.burst = 1;
          b.size  = 4;
          b.len   = 8 + $urandom % 100;
          b.addr  = (b.addr / 4096) * 4096 + 4096 - 16 * ($urandom % 8 + 1);
        end
      endcase
    end
    return b;
  endfunction

  function automatic bit responses_pending();
    for (int i = 0; i < IDS; i++) begin
      if (b_expect[i].size() != 0 || r_expect[i].size() != 0) return 1;
    end
    return aw_queue.size() != 0 || w_queue.size() != 0 || ar_queue.size() != 0;
  endfunction

  // AW, W and AR drivers: the next item is offered with valid_pct each cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
    end else begin
      if (!awvalid || awready) begin
        awvalid <= 1'b0;
        if (aw_queue.size() != 0 && ($urandom % 100) < valid_pct) begin
          ax_t b;
          b = aw_queue.pop_front();
          awvalid <= 1'b1;
          awid <= b.id[DMA_ID_BITS-1:0];
          awaddr <= addr_t'(b.addr);
          awlen <= 8'(b.len);
          awsize <= 3'(b.size);
          awburst <= 2'(b.burst);
        end
      end
      // W may lead its AW: the port must hold it off
      if (!wvalid || wready) begin
        wvalid <= 1'b0;
        if (w_queue.size() != 0 && ($urandom % 100) < valid_pct) begin
          w_beat_t beat;
          beat = w_queue.pop_front();
          wvalid <= 1'b1;
          wdata  <= beat.data;
          wstrb  <= beat.strb;
          wlast  <= beat.last;
        end
      end
      if (!arvalid || arready) begin
        arvalid <= 1'b0;
        if (ar_queue.size() != 0 && ($urandom % 100) < valid_pct) begin
          ax_t b;
          b = ar_queue.pop_front();
          arvalid <= 1'b1;
          arid <= b.id[DMA_ID_BITS-1:0];
          araddr <= addr_t'(b.addr);
          arlen <= 8'(b.len);
          arsize <= 3'(b.size);
          arburst <= 2'(b.burst);
        end
      end
    end
  end

  // B and R scoreboards
  always @(posedge clk) begin
    if (!rst_n) begin
      bready <= 1'b0;
      rready <= 1'b0;
    end else begin
      bready <= ($urandom % 100) < resp_ready_pct;
      rready <= ($urandom % 100) < resp_ready_pct;
      if (bvalid && bready) begin
        if (b_expect[bid].size() == 0) begin
          fail($sformatf("B for ID %0d with no write burst open", bid));
        end else begin
          logic [1:0] expected;
          expected = b_expect[bid].pop_front();
          if (bresp != expected)
            fail($sformatf("B ID %0d resp %0d, expected %0d", bid, bresp, expected));
          checked();
        end
      end
      if (rvalid && rready) begin
        if (r_expect[rid].size() == 0) begin
          fail($sformatf("R beat for ID %0d with no read burst open", rid));
        end else begin
          r_expect_t expected;
          expected = r_expect[rid].pop_front();
          if (rresp != expected.resp)
            fail($sformatf(
                 "R ID %0d address %h resp %0d, expected %0d",
                 rid,
                 expected.addr,
                 rresp,
                 expected.resp
                 ));
          if (rlast != expected.last)
            fail($sformatf("R ID %0d last %0d, expected %0d", rid, rlast, expected.last));
          if (expected.resp == 2'b00) begin
            for (int lane = 0; lane < BUS_BYTES; lane++) begin
              if (expected.lanes[lane] && rdata[lane*8+:8] !== expected.data[lane*8+:8]) begin
                fail($sformatf(
                     "R ID %0d lane %0d data %02h, expected %02h",
                     rid,
                     lane,
                     rdata[lane*8+:8],
                     expected.data[lane*8+:8]
                     ));
                break;
              end
            end
          end
          checked();
        end
      end
      if (verbose && awvalid && awready)
        $display("[%0t] AW id %0d addr %h len %0d", $time, awid, awaddr, awlen);
      if (verbose && wvalid && wready) $display("[%0t] W last %0d", $time, wlast);
      if (verbose && arvalid && arready)
        $display(
            "[%0t] AR id %0d addr %h len %0d size %0d burst %0d",
            $time,
            arid,
            araddr,
            arlen,
            arsize,
            arburst
        );
      if (verbose && rvalid && rready)
        $display("[%0t] R id %0d resp %0d last %0d", $time, rid, rresp, rlast);
      if (err.valid) begin
        refused_logged++;
        logged_lines.push_back(longint'(err.line));
        if (err.kind != ERR_PROTOCOL) fail($sformatf("error report kind %0d", err.kind));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank models: one operation at a time per bank, in arrival order (the line lock)
  // ---------------------------------------------------------------------------
  bit tag_busy[1 << DMA_TAG_W];
  int unsigned bank_ops;

  for (genvar g = 0; g < BANKS; g++) begin : g_bank_model
    typedef struct {
      req_t req;
      longint unsigned due;
    } op_t;
    op_t pending[$];
    op_t cur;
    bit busy;
    int unsigned step;
    int unsigned order[BEATS];

    always @(posedge clk) begin
      if (!rst_n) begin
        dma_bus[g].req_ready <= 1'b0;
        dma_bus[g].wr_lookup <= 1'b0;
        dma_bus[g].wr_tag <= '0;
        dma_bus[g].wr_beat <= '0;
        dma_bus[g].rd_valid <= 1'b0;
        dma_bus[g].rd_tag <= '0;
        dma_bus[g].rd_beat <= '0;
        dma_bus[g].rd_data <= '0;
        dma_bus[g].rd_error <= '0;
        dma_bus[g].done_valid <= 1'b0;
        dma_bus[g].done_tag <= '0;
        dma_bus[g].done_error <= 1'b0;
        busy <= 0;
        pending.delete();
      end else begin
        dma_bus[g].req_ready  <= ($urandom % 100) < accept_pct;
        dma_bus[g].wr_lookup  <= 1'b0;
        dma_bus[g].rd_valid   <= 1'b0;
        dma_bus[g].done_valid <= 1'b0;

        if (dma_bus[g].req_valid && dma_bus[g].req_ready) begin
          op_t  op;
          req_t r;
          r = dma_bus[g].req;
          op.req = r;
          op.due = cycle + $urandom % (max_latency + 1);
          if (ref_bank(longint'(r.line)) != g)
            fail($sformatf("line %h sent to bank %0d", r.line, g));
          if (r.kind != REQ_DMA_READ && r.kind != REQ_DMA_WRITE)
            fail($sformatf("request kind %0d", r.kind));
          if ((r.kind == REQ_DMA_WRITE) != r.dma_tag[DMA_TAG_W-1])
            fail($sformatf("tag %0d for kind %0d", r.dma_tag, r.kind));
          if (tag_busy[r.dma_tag]) fail($sformatf("tag %0d sent while in flight", r.dma_tag));
          tag_busy[r.dma_tag] = 1;
          bank_ops++;
          if (verbose)
            $display(
                "[%0t] bank %0d takes kind %0d line %h tag %0d", $time, g, r.kind, r.line, r.dma_tag
            );
          pending.push_back(op);
        end

        // Write bytes looked up in the previous cycle
        if (dma_bus[g].wr_lookup && !write_fails.exists(longint'(cur.req.line))) begin
          for (int i = 0; i < STRB_BITS; i++) begin
            if (dma_bus[g].wr_strb[i]) begin
              bank_mem[(longint'(cur.req.line) << OFFSET_BITS) + dma_bus[g].wr_beat * STRB_BITS + i] =
                  dma_bus[g].wr_data[i*8+:8];
            end
          end
        end

        if (!busy && pending.size() != 0 && pending[0].due <= cycle) begin
          cur = pending.pop_front();
          busy <= 1;
          step <= 0;
          for (int i = 0; i < BEATS; i++) order[i] = i;
          order.shuffle();
        end else if (busy) begin
          longint unsigned line;
          line = longint'(cur.req.line);
          if (cur.req.kind == REQ_DMA_WRITE) begin
            if (step < BEATS) begin
              dma_bus[g].wr_lookup <= 1'b1;
              dma_bus[g].wr_tag <= cur.req.dma_tag;
              dma_bus[g].wr_beat <= beat_t'(step);
              step <= step + 1;
            end else begin
              dma_bus[g].done_valid <= 1'b1;
              dma_bus[g].done_tag   <= cur.req.dma_tag;
              dma_bus[g].done_error <= write_fails.exists(line);
              tag_busy[cur.req.dma_tag] = 0;
              busy <= 0;
            end
          end else if (step < BEATS) begin
            beat_data_t data;
            word_mask_t error;
            error = '0;
            for (int i = 0; i < STRB_BITS; i++) begin
              data[i*8+:8] = bank_byte((line << OFFSET_BITS) + order[step] * STRB_BITS + i);
            end
            for (int w = 0; w < WORDS; w++) begin
              if (poison.exists(line)) error[w] = poison[line][order[step]*WORDS+w];
            end
            if (verbose && error != 0)
              $display(
                  "[%0t] bank %0d line %h beat %0d error %b", $time, g, line, order[step], error
              );
            dma_bus[g].rd_valid <= 1'b1;
            dma_bus[g].rd_tag   <= cur.req.dma_tag;
            dma_bus[g].rd_beat  <= beat_t'(order[step]);
            dma_bus[g].rd_data  <= data;
            dma_bus[g].rd_error <= error;
            // done with the last beat or a cycle later
            if (step == BEATS - 1 && $urandom % 2 == 0) begin
              dma_bus[g].done_valid <= 1'b1;
              dma_bus[g].done_tag   <= cur.req.dma_tag;
              dma_bus[g].done_error <= 1'b0;
              tag_busy[cur.req.dma_tag] = 0;
              busy <= 0;
            end else begin
              step <= step + 1;
            end
          end else begin
            dma_bus[g].done_valid <= 1'b1;
            dma_bus[g].done_tag   <= cur.req.dma_tag;
            dma_bus[g].done_error <= 1'b0;
            tag_busy[cur.req.dma_tag] = 0;
            busy <= 0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic wait_idle();
    int unsigned waited = 0;
    while (responses_pending() && waited < IDLE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (responses_pending()) fail("responses still owed after the time limit");
    if (bank_ops != expected_ops)
      fail($sformatf("%0d line operations, expected %0d (one per line touched)", bank_ops,
                     expected_ops));
    checked();
  endtask

  function automatic ax_t make_burst(input int unsigned id, input longint unsigned addr,
                                     input int unsigned len, input int unsigned size,
                                     input int unsigned burst);
    ax_t b;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.burst = burst;
    return b;
  endfunction

  localparam longint unsigned BASE = 64'h00_3000_0000 & ((64'd1 << ADDR_BITS) - 1);

  task automatic test_directed();
    add_test("directed");
    // full lines, then narrow and unaligned writes over them, WRAP and FIXED
    queue_write(make_burst(1, BASE, 15, 4, 1), 0);
    wait_idle();
    queue_write(make_burst(2, BASE + 3, 5, 0, 1), 0);
    queue_write(make_burst(2, BASE + 70, 3, 1, 1), 1);
    queue_write(make_burst(3, BASE + 128 + 48, 3, 4, 2), 0);  // wraps into line start
    queue_write(make_burst(4, BASE + 200, 5, 2, 0), 1);  // FIXED, later beats win
    queue_write(make_burst(5, BASE + 60, 1, 4, 1), 0);  // unaligned over a line boundary
    wait_idle();
    queue_read(make_burst(6, BASE, 15, 4, 1));
    queue_read(make_burst(7, BASE + 5, 20, 0, 1));
    queue_read(make_burst(7, BASE + 128 + 32, 15, 2, 2));
    queue_read(make_burst(8, BASE + 200, 3, 2, 0));
    queue_read(make_burst(9, BASE + 61, 0, 4, 1));
    wait_idle();
    // WRAP windows over two and four lines that start inside a line: one operation per line
    queue_write(make_burst(10, BASE + 256 + 96, 7, 4, 2), 1);
    queue_write(make_burst(11, BASE + 512 + 40, 15, 4, 2), 0);
    queue_write(make_burst(12, BASE + 768 + 4, 15, 3, 2), 1);
    wait_idle();
    queue_read(make_burst(13, BASE + 256 + 80, 7, 4, 2));
    queue_read(make_burst(14, BASE + 512 + 200, 15, 4, 2));
    queue_read(make_burst(15, BASE + 768 + 60, 15, 2, 2));
    wait_idle();
  endtask

  task automatic test_random(input string name, input int unsigned rounds,
                             input int unsigned bursts, input int unsigned span);
    add_test(name);
    for (int unsigned r = 0; r < rounds; r++) begin
      for (int unsigned i = 0; i < bursts; i++)
      queue_write(random_burst(BASE, span, 0), $urandom % 2);
      wait_idle();
      for (int unsigned i = 0; i < bursts; i++) queue_read(random_burst(BASE, span, 0));
      wait_idle();
    end
  endtask

  // Reads of one region while another is written
  task automatic test_concurrent();
    add_test("concurrent");
    for (int unsigned i = 0; i < 20; i++) queue_write(random_burst(BASE, 4096, 0), 0);
    wait_idle();
    for (int unsigned r = 0; r < 4; r++) begin
      for (int unsigned i = 0; i < 20; i++) begin
        queue_read(random_burst(BASE, 4096, 0));
        queue_write(random_burst(BASE + 8192, 4096, 0), 1);
      end
      wait_idle();
    end
    for (int unsigned i = 0; i < 20; i++) queue_read(random_burst(BASE + 8192, 4096, 0));
    wait_idle();
  endtask

  task automatic test_refused();
    int unsigned logged_before = refused_logged;
    int unsigned sent_before = refused_sent;
    add_test("refused");
    for (int unsigned i = 0; i < 40; i++) begin
      bit make_refused = ($urandom % 3 == 0);
      // reads and writes are not ordered against each other: separate regions
      if ($urandom % 2) queue_write(random_burst(BASE, 8192, make_refused), 0);
      else queue_read(random_burst(BASE + 16384, 8192, make_refused));
    end
    wait_idle();
    if (refused_logged - logged_before != refused_sent - sent_before)
      fail($sformatf(
           "%0d refused bursts logged, %0d sent",
           refused_logged - logged_before,
           refused_sent - sent_before
           ));
    checked();
  endtask

  task automatic test_error_responses();
    add_test("errors");
    for (int unsigned i = 0; i < 20; i++) queue_write(random_burst(BASE, 2048, 0), 0);
    wait_idle();
    for (int unsigned i = 0; i < 6; i++) begin
      poison[(BASE>>OFFSET_BITS)+$urandom%32] = 8'(1 << ($urandom % 8));
      write_fails[((BASE+8192)>>OFFSET_BITS)+$urandom%32] = 1;
    end
    for (int unsigned i = 0; i < 30; i++) begin
      queue_read(random_burst(BASE, 2048, 0));
      queue_write(random_burst(BASE + 8192, 2048, 0), 0);
    end
    wait_idle();
    poison.delete();
    write_fails.delete();
  endtask

  task automatic test_slow_bank();
    int unsigned saved_accept = accept_pct;
    int unsigned saved_latency = max_latency;
    int unsigned saved_ready = resp_ready_pct;
    accept_pct = 15;
    max_latency = 120;
    resp_ready_pct = 30;
    test_random("slow_bank", 2, 40, 8192);
    accept_pct = saved_accept;
    max_latency = saved_latency;
    resp_ready_pct = saved_ready;
  endtask

  // Long INCR bursts: more lines than line buffers
  task automatic test_long();
    add_test("long");
    queue_write(make_burst(1, BASE + 4096, 255, 4, 1), 1);
    queue_write(make_burst(2, BASE + 8192 + 7, 200, 3, 1), 0);
    wait_idle();
    queue_read(make_burst(3, BASE + 4096, 255, 4, 1));
    queue_read(make_burst(3, BASE + 8192, 255, 2, 1));
    queue_read(make_burst(4, BASE + 4096 + 1000, 100, 4, 1));
    wait_idle();
  endtask

  // W beat counts other than AWLEN+1: every such burst is logged once with its AWADDR line,
  // in W order, and nothing else is logged
  task automatic check_count_logs(input int unsigned logged_before);
    longint unsigned got[$];
    for (int unsigned i = logged_before; i < logged_lines.size(); i++)
      got.push_back(logged_lines[i]);
    if (got.size() != count_errors_expected.size()) begin
      fail($sformatf("%0d error reports, expected %0d", got.size(), count_errors_expected.size()));
    end else begin
      foreach (got[i]) begin
        if (got[i] != count_errors_expected[i])
          fail($sformatf(
               "report %0d: line %h, expected AWADDR line %h", i, got[i], count_errors_expected[i]
               ));
      end
    end
    count_errors_expected.delete();
    checked();
  endtask

  // Known data over a region, so that a stray write shows in the reads after it
  task automatic fill_region(input longint unsigned base, input int unsigned lines);
    for (int unsigned l = 0; l < lines; l += 4)
      queue_write(make_burst(1, base + l * 64, 15, 4, 1), 0);
    wait_idle();
  endtask

  task automatic read_region(input longint unsigned base, input int unsigned lines);
    for (int unsigned l = 0; l < lines; l += 4) queue_read(make_burst(6, base + l * 64, 15, 4, 1));
    wait_idle();
  endtask

  // WLAST before beat AWLEN: INCR, FIXED, on beat 0, and WRAPs that end before they come back
  // to their first line (at the beat that leaves it, and later); the next burst is whole
  task automatic test_wlast_early();
    longint unsigned base = BASE + 16384;
    int unsigned logged_before;
    add_test("wlast_early");
    fill_region(base, 16);
    logged_before = logged_lines.size();
    queue_write(make_burst(1, base + 8, 11, 4, 1), 1, 5);  // lines 0 and 1 of 0 to 2
    queue_write(make_burst(2, base + 128, 0, 4, 1), 0);  // whole, into line 2 right behind it
    queue_write(make_burst(3, base + 192, 5, 2, 0), 0, 2);  // FIXED
    queue_write(make_burst(4, base + 256, 3, 4, 1), 0, 1);  // WLAST on beat 0
    // WRAPs over four lines from inside a line: WLAST on the beat that leaves the first line,
    // two beats later with the first line held, then one beat short, back in the first line
    queue_write(make_burst(5, base + 512 + 80, 15, 4, 2), 0, 4);
    queue_write(make_burst(6, base + 768 + 80, 15, 4, 2), 1, 6);
    queue_write(make_burst(7, base + 768 + 16, 3, 4, 1), 0);  // the held line again, after it
    queue_write(make_burst(8, base + 512 + 48, 15, 4, 2), 0, 15);
    wait_idle();
    check_count_logs(logged_before);
    read_region(base, 16);
  endtask

  // Beats past AWLEN: dropped up to WLAST, B after that WLAST; refused bursts too (logged twice)
  task automatic test_wlast_late();
    longint unsigned base = BASE + 20480;
    int unsigned logged_before;
    add_test("wlast_late");
    fill_region(base, 16);
    logged_before = logged_lines.size();
    queue_write(make_burst(1, base, 3, 4, 1), 1, 8);  // four beats that would land in line 1
    queue_write(make_burst(1, base + 64 + 32, 1, 4, 1), 0);  // same ID, right behind it
    queue_write(make_burst(2, base + 192 + 4, 2, 2, 0), 0, 40);  // FIXED, 37 beats too many
    queue_write(make_burst(3, base + 256 + 48, 7, 4, 2), 1, 9);  // WRAP, one too many
    queue_write(make_burst(4, base + 512 + 60, 0, 2, 1), 0, 2);  // one beat, into line 9 next
    wait_idle();
    check_count_logs(logged_before);
    read_region(base, 16);
    // a refused burst with a wrong count: its own report and the count's
    logged_before = logged_lines.size();
    queue_write(make_burst(5, base + 640, 2, 4, 3), 0, 5);
    wait_idle();
    if (logged_lines.size() - logged_before != 2)
      fail($sformatf(
           "refused burst with a wrong count: %0d reports, expected 2",
           logged_lines.size() - logged_before
           ));
    count_errors_expected.delete();
    checked();
  endtask

  // No WLAST on a burst's last beat: the next AW's beats are dropped as its excess up to their
  // WLAST, so that burst waits for beats of its own and gets them from the next ones sent
  task automatic test_wlast_missing();
    longint unsigned base = BASE + 24576;
    int unsigned logged_before;
    ax_t first;
    ax_t second;
    add_test("wlast_missing");
    fill_region(base, 16);
    logged_before = logged_lines.size();
    first = make_burst(1, base + 64, 3, 4, 1);  // line 1; line 2 follows in memory
    second = make_burst(2, base + 512, 7, 4, 1);  // lines 8 and 9
    // W of the first without WLAST, then the second's eight beats (WLAST on the last) that
    // the port takes as the first's excess
    queue_write(first, 1, 12);
    // the second burst's AW, then its W sent again
    queue_write(second, 1);
    wait_idle();
    check_count_logs(logged_before);
    read_region(base, 16);
    // the same on the lines right behind, with a burst of another ID in between waiting
    logged_before = logged_lines.size();
    queue_write(make_burst(3, base + 128 + 16, 2, 4, 1), 0, 3 + 4);
    queue_write(make_burst(3, base + 192, 3, 4, 1), 1);
    queue_write(make_burst(4, base + 768, 15, 4, 1), 1);
    wait_idle();
    check_count_logs(logged_before);
    read_region(base, 16);
  endtask

  // Random bursts, a third with early WLAST and a third with beats past AWLEN, beside reads
  task automatic test_wlast_random();
    int unsigned logged_before;
    add_test("wlast_random");
    fill_region(BASE + 32768, 64);
    for (int unsigned r = 0; r < 4; r++) begin
      logged_before = logged_lines.size();
      for (int unsigned i = 0; i < 30; i++) begin
        ax_t b = random_burst(BASE + 32768, 4096, 0);
        int unsigned pick = $urandom % 3;
        int unsigned sent = b.len + 1;
        if (pick == 1 && b.len > 0) sent = 1 + $urandom % b.len;
        else if (pick == 2) sent = b.len + 2 + $urandom % 8;
        queue_write(b, $urandom % 2, sent);
      end
      wait_idle();
      check_count_logs(logged_before);
      read_region(BASE + 32768, 64);
    end
  endtask

  initial begin
    int unsigned seed;
    string only;
    int passed;
    int failed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    rst_n = 1'b0;
    refused_sent = 0;
    refused_logged = 0;
    bank_ops = 0;
    expected_ops = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (!$value$plusargs("only=%s", only)) only = "";
    if (only == "" || only == "directed") test_directed();
    if (only == "" || only == "random") test_random("random", 4, 30, 8192);
    if (only == "" || only == "concurrent") test_concurrent();
    if (only == "" || only == "refused") test_refused();
    if (only == "" || only == "errors") test_error_responses();
    if (only == "" || only == "slow_bank") test_slow_bank();
    if (only == "" || only == "long") test_long();
    if (only == "" || only == "wlast_early") test_wlast_early();
    if (only == "" || only == "wlast_late") test_wlast_late();
    if (only == "" || only == "wlast_missing") test_wlast_missing();
    if (only == "" || only == "wlast_random") test_wlast_random();

    passed = 0;
    failed = 0;
    foreach (test_order[i]) begin
      string name;
      name = test_order[i];
      if (test_errors[name] == 0 && test_items[name] > 0) begin
        passed++;
        $display("PASS %s (%0d checks)", name, test_items[name]);
      end else begin
        failed++;
        $display("FAIL %s (%0d errors, %0d checks)", name, test_errors[name], test_items[name]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
