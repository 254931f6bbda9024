// pyl2_mshr unit test: a scripted pipe, a memory model with two R lanes and
// held B responses, and a client-side D/E model. Expected data comes from the
// test's own line patterns; directed cases (secondary misses too), then a stream of
// misses on both ports.

module tb_mshr;
  import pyl2_pkg::*;

  localparam int unsigned MEM_LAT = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  pyl2_pipe_mshr_if pipe ();
  pyl2_e_if e_in ();
  pyl2_b_if b_out ();
  pyl2_dslot_if #(.SLOTS(FILLQ)) fill_d ();
  pyl2_mem_if mem ();
  cfg_t cfg;
  err_rpt_t [MSHR_ERR_SRCS-1:0] err;
  bank_t bank_id;
  // the I/O adapter's side of DMA write misses: bytes per tag and beat, dones taken on request
  dma_lookup_t dma_lookup;
  beat_data_t dma_wr_data;
  beat_strb_t dma_wr_strb = '0;
  logic dma_done_valid;
  dma_done_t dma_done;
  bit dma_done_take = 1'b0;

  pyl2_mshr dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .bank_id_i(bank_id),
      .cfg_i(cfg),
      .pipe(pipe),
      .e_in(e_in),
      .b_out(b_out),
      .fill_d(fill_d),
      .mem(mem),
      .dma_wr_valid_o(),  // DMA write misses only: the lookup is always free
      .dma_wr_free_i(1'b1),
      .dma_wr_o(dma_lookup),
      .dma_wr_data_i(dma_wr_data),
      .dma_wr_strb_i(dma_wr_strb),
      .dma_rd_valid_o(),
      .dma_rd_o(),
      .dma_rd_last_o(),
      .dma_rd_grant_i(1'b0),
      .dma_done_valid_o(dma_done_valid),
      .dma_done_o(dma_done),
      .dma_done_grant_i(dma_done_take && dma_done_valid),
      .err_o(err)
  );

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  int unsigned cycle = 0;
  int unsigned passed = 0;  // tests
  int unsigned failed = 0;
  int unsigned seed = 1;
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

  // a test with no checks counts as failed: it could not have failed otherwise
  function automatic void end_test();
    if (test_mismatches == 0 && test_checks > 0) begin
      passed++;
      $display("PASS %s (%0d checks)", test_name, test_checks);
    end else begin
      failed++;
      $display("FAIL %s: %0d of %0d checks failed", test_name, test_mismatches, test_checks);
    end
  endfunction

  // line contents: memory and victim data are distinct patterns of the line address
  function automatic beat_data_t mem_beat(input line_t line, input int beat);
    beat_data_t value;
    for (int w = 0; w < DATA_BITS / 32; w++)
    value[w*32+:32] = 32'(line) * 32'd2654435761 + 32'(beat * 64 + w);
    return value;
  endfunction

  function automatic beat_data_t victim_beat(input line_t line, input int beat);
    return ~mem_beat(line, beat);
  endfunction

  function automatic beat_data_t release_beat(input line_t line, input int beat);
    return mem_beat(line, beat) ^ {(DATA_BITS / 32) {32'h5A5A_0F0F}};
  endfunction

  // ---------------------------------------------------------------------------
  // memory model: reads return after MEM_LAT on the line's port; writes collected,
  // B held while hold_b is set
  // ---------------------------------------------------------------------------
  typedef struct {
    line_t line;
    logic [MEM_TAG_W-1:0] tag;
    int unsigned due;
    int unsigned port;
  } mem_rd_t;

  mem_rd_t rd_queue[$];
  int unsigned reads_seen = 0;
  line_t error_line;  // beat 1 of this line returns RRESP error
  bit error_line_valid = 1'b0;
  bit random_latency = 1'b0;

  typedef struct {
    line_t line;
    logic [MEM_TAG_W-1:0] tag;
    beat_data_t data[BEATS];
    logic poison[BEATS];
  } mem_wr_t;

  mem_wr_t writes[$];
  mem_wr_t w_current;
  int w_beat = 0;
  logic [MEM_TAG_W-1:0] b_queue[$];
  bit hold_b = 1'b0;

  initial begin
    mem.rd_ready = 1'b1;
    mem.r_valid = '0;
    mem.wr_ready = 1'b1;
    mem.w_ready = 1'b1;
    mem.b_valid = '0;
    mem.b_tag = '0;
    mem.b_error = '0;
  end

  // read requests
  always @(negedge clk) begin
    #2;
    if (rst_n && mem.rd_valid && mem.rd_ready) begin
      mem_rd_t r;
      r.line = mem.rd_line;
      r.tag  = mem.rd_tag;
      r.due  = cycle + MEM_LAT + (random_latency ? $urandom_range(0, 20) : 0);
      r.port = mem_port_of(mem.rd_line);
      rd_queue.push_back(r);
      reads_seen++;
    end
  end

  // R lanes: one burst at a time per port, oldest due first
  int active_idx[MEM_PORTS];
  mem_rd_t active_rd[MEM_PORTS];
  int active_beat[MEM_PORTS];
  bit active_valid[MEM_PORTS];
  initial for (int p = 0; p < MEM_PORTS; p++) active_valid[p] = 1'b0;

  always @(negedge clk) begin
    for (int p = 0; p < MEM_PORTS; p++) begin
      if (!active_valid[p]) begin
        for (int q = 0; q < rd_queue.size(); q++) begin
          if (rd_queue[q].port == p && rd_queue[q].due <= cycle) begin
            active_rd[p] = rd_queue[q];
            active_beat[p] = 0;
            active_valid[p] = 1'b1;
            rd_queue.delete(q);
            break;
          end
        end
      end
      mem.r_valid[p] = active_valid[p];
      mem.r_tag[p] = active_rd[p].tag;
      mem.r_data[p] = mem_beat(active_rd[p].line, active_beat[p]);
      mem.r_poison[p] = 1'b0;
      mem.r_error[p] = error_line_valid && (active_rd[p].line == error_line) && (active_beat[p] == 1);
      mem.r_last[p] = (active_beat[p] == BEATS - 1);
    end
    #1;
    for (int p = 0; p < MEM_PORTS; p++) begin
      if (active_valid[p] && mem.r_ready[p]) begin
        active_beat[p]++;
        if (active_beat[p] == BEATS) active_valid[p] = 1'b0;
      end
    end
  end

  // AW, W and B: W beats belong to the oldest AW whose beats are not all in
  mem_wr_t aw_queue[$];

  always @(negedge clk) begin
    #2;
    if (rst_n && mem.wr_valid && mem.wr_ready) begin
      mem_wr_t aw;
      aw.line = mem.wr_line;
      aw.tag  = mem.wr_tag;
      aw_queue.push_back(aw);
    end
    if (rst_n && mem.w_valid && mem.w_ready) begin
      check(aw_queue.size() > 0, "W beat without an accepted AW");
      if (aw_queue.size() > 0) begin
        w_current = aw_queue[0];
        w_current.data[w_beat] = mem.w_data;
        w_current.poison[w_beat] = mem.w_poison;
        aw_queue[0] = w_current;
        check(mem.w_last == (w_beat == BEATS - 1), "w_last on the line's last beat");
        check(mem.w_strb == '1, "whole-line write strobes");
        w_beat++;
        if (w_beat == BEATS) begin
          writes.push_back(aw_queue.pop_front());
          b_queue.push_back(w_current.tag);
          w_beat = 0;
        end
      end
    end
  end

  always @(negedge clk) begin
    mem.b_valid = '0;
    if (!hold_b && b_queue.size() > 0) begin
      mem.b_valid[0] = 1'b1;
      mem.b_tag[0]   = b_queue.pop_front();
      mem.b_error[0] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // client side: takes GrantData beats from the fill slots, sends E afterwards
  // ---------------------------------------------------------------------------
  typedef struct {
    d_hdr_t hdr;
    beat_data_t data[BEATS];
    logic corrupt[BEATS];
  } grant_t;

  grant_t grants[$];
  int d_beat[FILLQ];
  grant_t d_current[FILLQ];
  bit hold_e = 1'b0;
  bit hold_d = 1'b0;  // the client port takes no D beats
  int unsigned e_delay = 3;
  typedef struct {
    client_t client;
    gack_id_t entry;
    int unsigned due;
  } e_msg_t;
  e_msg_t e_queue[$];
  int unsigned fabric_slot = 0;  // one slot's beats at a time, like one client port

  initial begin
    for (int f = 0; f < FILLQ; f++) d_beat[f] = 0;
    fill_d.done = '0;
    e_in.valid  = 1'b0;
    e_in.client = '0;
    e_in.entry  = '0;
  end

  always @(negedge clk) begin
    fill_d.done = '0;
    #1;
    if (rst_n && !hold_d) begin
      for (int n = 0; n < FILLQ; n++) begin
        int f;
        f = (fabric_slot + n) % FILLQ;
        if (fill_d.valid[f] && fill_d.beat_valid[f][d_beat[f]]) begin
          if (d_beat[f] == 0) d_current[f].hdr = fill_d.hdr[f];
          check(fill_d.hdr[f] == d_current[f].hdr, "D header stable while the slot is valid");
          d_current[f].data[d_beat[f]] = fill_d.data[f][d_beat[f]];
          d_current[f].corrupt[d_beat[f]] = fill_d.corrupt[f][d_beat[f]];
          d_beat[f]++;
          if (d_beat[f] == BEATS) begin
            e_msg_t e;
            fill_d.done[f] = 1'b1;
            d_beat[f] = 0;
            grants.push_back(d_current[f]);
            e.client = d_current[f].hdr.client;
            e.entry = gack_id_t'(d_current[f].hdr.sink);
            e.due = cycle + e_delay;
            e_queue.push_back(e);
            fabric_slot = (f + 1) % FILLQ;
          end
          break;
        end
      end
    end
  end

  always @(negedge clk) begin
    e_in.valid = 1'b0;
    if (!hold_e && e_queue.size() > 0 && e_queue[0].due <= cycle) begin
      e_msg_t e;
      e = e_queue.pop_front();
      e_in.valid = 1'b1;
      e_in.client = e.client;
      e_in.entry = e.entry;
    end
  end

  // ---------------------------------------------------------------------------
  // pipe side: work passes (S0 take, fill reads and victim beats on the contract's
  // timing); alloc, cam, outcome and acks from the test script
  // ---------------------------------------------------------------------------
  work_t works[$];
  bit victim_dirty = 1'b1;
  typedef struct {
    work_t work;
    int unsigned s0;
  } pass_t;
  pass_t passes[$];
  beat_data_t fill_seen[FILLQ][BEATS];
  word_mask_t fill_seen_poison[FILLQ][BEATS];
  bit work_stall = 1'b0;
  bit fill_busy;

  // the pipe sends an allocation's request from its S1 register, a cycle after alloc_valid
  req_t alloc_req_s0 = '0;
  always @(posedge clk) pipe.alloc_req <= alloc_req_s0;

  initial begin
    pipe.work_ready = 1'b0;
    pipe.alloc_valid = 1'b0;
    pipe.cam_valid = 1'b0;
    pipe.cam_line = '0;
    pipe.cam_is_replay = 1'b0;
    pipe.cam_mshr = '0;
    pipe.out_valid = 1'b0;
    pipe.outcome = '0;
    pipe.gack_take = 1'b0;
    pipe.gack_entry = '0;
    pipe.ack_valid = 1'b0;
    pipe.ack = '0;
    pipe.fill_rd_id = '0;
    pipe.fill_rd_beat = '0;
    pipe.fill_wr_valid = 1'b0;
    pipe.fill_wr_id = '0;
    pipe.fill_wr_beat = '0;
    pipe.fill_wr_data = '0;
    pipe.fill_wr_corrupt = 1'b0;
    pipe.done_valid = 1'b0;
    pipe.done = '0;
    pipe.wb_wr_valid = 1'b0;
    pipe.wb_wr_id = '0;
    pipe.wb_wr_beat = '0;
    pipe.wb_wr_data = '0;
    pipe.wb_wr_poison = '0;
  end

  always @(negedge clk) begin
    // one fill-read port: a FILL pass waits until the previous one's reads are over
    fill_busy = 1'b0;
    foreach (passes[n]) begin
      if (passes[n].work.kind == WORK_FILL && int'(cycle) - int'(passes[n].s0) < int'(BEATS)) begin
        fill_busy = 1'b1;
      end
    end
    pipe.work_ready  = rst_n && !work_stall && !(fill_busy && pipe.work.kind == WORK_FILL);
    pipe.done_valid  = 1'b0;
    pipe.wb_wr_valid = 1'b0;
    // passes in flight: FILL reads beat k at S2+k; VICTIM beats land at S2+k+DATA_RD_LAT
    foreach (passes[n]) begin
      int k;
      k = int'(cycle) - int'(passes[n].s0) - 2;
      if (passes[n].work.kind == WORK_FILL && k >= 0 && k < BEATS) begin
        pipe.fill_rd_id   = passes[n].work.fill_id;
        pipe.fill_rd_beat = beat_t'(k);
      end
      if (passes[n].work.kind == WORK_VICTIM && victim_dirty &&
          k >= DATA_RD_LAT && k < DATA_RD_LAT + BEATS) begin
        pipe.wb_wr_valid = 1'b1;
        pipe.wb_wr_id = passes[n].work.wb_id;
        pipe.wb_wr_beat = beat_t'(k - DATA_RD_LAT);
        pipe.wb_wr_data = victim_beat(passes[n].work.line, k - DATA_RD_LAT);
        pipe.wb_wr_poison = '0;
      end
      if (k == BEATS - 1) begin
        pipe.done_valid = 1'b1;
        pipe.done.kind = passes[n].work.kind;
        pipe.done.mshr = passes[n].work.mshr;
        pipe.done.fill_id = passes[n].work.fill_id;
        pipe.done.wb_id = passes[n].work.wb_id;
        pipe.done.wb_used = victim_dirty;
      end
    end
    #1;
    foreach (passes[n]) begin
      int k;
      k = int'(cycle) - int'(passes[n].s0) - 2;
      if (passes[n].work.kind == WORK_FILL && k >= 0 && k < BEATS) begin
        fill_seen[passes[n].work.fill_id][k] = pipe.fill_rd_data;
        fill_seen_poison[passes[n].work.fill_id][k] = pipe.fill_rd_poison;
      end
    end
    for (int n = passes.size() - 1; n >= 0; n--) begin
      if (int'(cycle) - int'(passes[n].s0) - 2 >= int'(BEATS + DATA_RD_LAT)) passes.delete(n);
    end
    if (pipe.work_valid && pipe.work_ready) begin
      pass_t p;
      p.work = pipe.work;
      p.s0   = cycle;
      works.push_back(pipe.work);
      if (pipe.work.kind != WORK_REPLAY) passes.push_back(p);
    end
  end

  task automatic send_e(input client_t client, input gack_id_t entry);
    e_msg_t e;
    e.client = client;
    e.entry = entry;
    e.due = cycle;
    e_queue.push_front(e);
    tick();
  endtask

  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // S0: reserve an MSHR for a request
  task automatic alloc(input req_t req, output mshr_id_t id);
    while (!pipe.can_alloc) tick();
    pipe.alloc_valid = 1'b1;
    alloc_req_s0 = req;
    id = pipe.alloc_id;
    tick();
    pipe.alloc_valid = 1'b0;
  endtask

  // S1 cam, result in the next cycle
  task automatic cam(input line_t line, input bit is_replay, input mshr_id_t id,
                     output cam_result_t result);
    pipe.cam_valid = 1'b1;
    pipe.cam_line = line;
    pipe.cam_is_replay = is_replay;
    pipe.cam_mshr = id;
    tick();
    pipe.cam_valid = 1'b0;
    #1;
    result = pipe.cam_result;
  endtask

  task automatic outcome(input outcome_t out, input bit take_gack = 1'b0,
                         input client_t client = '0, output gack_id_t gack);
    pipe.out_valid = 1'b1;
    pipe.outcome = out;
    gack = pipe.gack_id;
    if (take_gack) begin
      check(pipe.gack_avail, "grant-ack entry available for a hit");
      pipe.gack_take  = 1'b1;
      pipe.gack_entry = '{line: out.line, way: out.way, client: client};
    end
    tick();
    pipe.out_valid = 1'b0;
    pipe.gack_take = 1'b0;
  endtask

  task automatic probe_ack(input mshr_id_t id, input client_t client);
    pipe.ack_valid = 1'b1;
    pipe.ack = '0;
    pipe.ack.kind = ACK_PROBE;
    pipe.ack.mshr = id;
    pipe.ack.client = client;
    tick();
    pipe.ack_valid = 1'b0;
  endtask

  function automatic req_t make_req(input req_kind_e kind, input client_t client,
                                    input source_t source, input line_t line);
    req_t r;
    r = '0;
    r.kind = kind;
    r.client = client;
    r.source = source;
    r.line = line;
    return r;
  endfunction

  function automatic outcome_t miss_out(input mshr_id_t id, input line_t line, input way_t way,
                                        input mesi_e cap);
    outcome_t o;
    o = '0;
    o.mshr = id;
    o.kind = OUT_MISS;
    o.line = line;
    o.way = way;
    o.probe_op = B_PROBE_I;
    o.grant_cap = cap;
    return o;
  endfunction

  // wait for a condition with a cycle limit
  task automatic wait_for_work(input work_kind_e kind, input int limit, output work_t found,
                               output bit ok);
    ok = 1'b0;
    for (int n = 0; n < limit && !ok; n++) begin
      foreach (works[w]) begin
        if (works[w].kind == kind) begin
          found = works[w];
          works.delete(w);
          ok = 1'b1;
          break;
        end
      end
      if (!ok) tick();
    end
  endtask

  task automatic wait_grants(input int count, input int limit, output bit ok);
    ok = 1'b0;
    for (int n = 0; n < limit; n++) begin
      if (grants.size() >= count) begin
        ok = 1'b1;
        break;
      end
      tick();
    end
  endtask

  task automatic check_grant(input grant_t g, input line_t line, input client_t client,
                             input source_t source, input mesi_e cap, input string what,
                             input bit from_victim = 1'b0);
    bit data_ok;
    data_ok = 1'b1;
    for (int b = 0; b < BEATS; b++) begin
      if (g.data[b] != (from_victim ? victim_beat(line, b) : mem_beat(line, b))) data_ok = 1'b0;
    end
    check(
        g.hdr.opcode == D_GRANT_DATA && g.hdr.param == cap && g.hdr.client == client &&
          g.hdr.source == source && !g.hdr.denied,
        {what, ": GrantData header"});
    check(data_ok, {what, ": GrantData beats"});
  endtask

  task automatic check_fill(input work_t w, input line_t line, input way_t way,
                            input dir_entry_t dir, input string what, input int data_kind = 0);
    bit data_ok;
    tick(BEATS + 3);  // the pass reads its beats S2..S2+BEATS-1
    data_ok = 1'b1;
    for (int b = 0; b < BEATS; b++) begin
      beat_data_t want;
      want = (data_kind == 1) ?
          victim_beat(line, b) : (data_kind == 2) ? release_beat(line, b) : mem_beat(line, b);
      if (fill_seen[w.fill_id][b] != want) data_ok = 1'b0;
    end
    check(w.line == line && w.way == way, {what, ": FILL line and way"});
    check(w.fill_dir == dir, {what, ": FILL directory entry"});
    if (w.fill_dir != dir)
      $display(
          "  FILL dir state %0d owned %0d sharers %b prefetched %0d, want %0d %0d %b %0d",
          w.fill_dir.state,
          w.fill_dir.owned,
          w.fill_dir.sharers,
          w.fill_dir.prefetched,
          dir.state,
          dir.owned,
          dir.sharers,
          dir.prefetched
      );
    check(data_ok, {what, ": FILL beats"});
    if (!data_ok)
      for (int b = 0; b < BEATS; b++) $display("  beat %0d %h", b, fill_seen[w.fill_id][b]);
    if (!data_ok)
      $display(
          "  fill %0d beat0 %h want %h", w.fill_id, fill_seen[w.fill_id][0], mem_beat(line, 0)
      );
  endtask

  function automatic dir_entry_t fill_dir(input line_t line, input l2_state_e state,
                                          input logic owned, input client_mask_t sharers);
    dir_entry_t d;
    d.tag = tag_of(line);
    d.state = state;
    d.owned = owned;
    d.sharers = sharers;
    d.prefetched = 1'b0;
    return d;
  endfunction

  // everything returned: all MSHRs free (prefetch threshold MSHRS-1), a grant-ack entry free
  task automatic wait_idle(input string what, input int limit = 400);
    bit idle;
    idle = 1'b0;
    for (int n = 0; n < limit && !idle; n++) begin
      tick();
      idle = pipe.can_alloc_pf && pipe.gack_avail && !pipe.work_valid && rd_queue.size() == 0 &&
             !mem.rd_valid && !fill_d.valid && !b_out.valid && e_queue.size() == 0;
    end
    check(idle, {what, ": unit drains to idle"});
  endtask

  // errors reported by the unit
  err_rpt_t errors[$];
  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < MSHR_ERR_SRCS; s++) if (err[s].valid) errors.push_back(err[s]);
    end
  end

  task automatic expect_error(input err_kind_e kind, input string what);
    bit found;
    tick(4);
    found = 1'b0;
    foreach (errors[n]) if (errors[n].kind == kind) found = 1'b1;
    check(found, {what, ": error reported"});
    errors.delete();
  endtask

  // B probes
  b_msg_t probes[$];
  initial b_out.ready = 1'b1;
  always @(negedge clk) begin
    #2;
    if (rst_n && b_out.valid && b_out.ready) probes.push_back(b_out.msg);
  end

  // ---------------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------------
  function automatic line_t line_in_set(input int set, input int tag);
    return line_of_tag(bank_id, tag_t'(tag), set_t'(set));
  endfunction

  task automatic test_miss();
    mshr_id_t id;
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    line_t line;
    line = line_in_set(3, 17);
    alloc(make_req(REQ_ACQUIRE_S, 1, 5, line), id);
    cam(line, 1'b0, id, cr);
    check(!cr.line_locked && cr.set_locked_ways == '0 && !cr.wb_match, "miss: cam finds no holder");
    outcome(miss_out(id, line, 2, MESI_E), 1'b0, '0, gack);
    tick(3);
    check(reads_seen == 1, "miss: AR sent at once");
    // while the fill is live the line is locked and its way taken
    cam(line, 1'b0, '0, cr);
    check(cr.line_locked && cr.set_locked_ways[2], "miss: line locked, fill way locked");
    wait_grants(1, 200, ok);
    check(ok, "miss: GrantData delivered");
    if (ok) check_grant(grants.pop_front(), line, 1, 5, MESI_E, "miss");
    wait_for_work(WORK_FILL, 100, w, ok);
    check(ok, "miss: FILL issued");
    if (ok) check_fill(w, line, 2, fill_dir(line, L2_CLEAN, 1'b1, 1 << 1), "miss");
    wait_idle("miss");
  endtask

  task automatic test_park();
    mshr_id_t first;
    mshr_id_t second;
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    line_t line;
    line   = line_in_set(5, 9);
    hold_e = 1'b1;
    alloc(make_req(REQ_ACQUIRE_M, 0, 1, line), first);
    cam(line, 1'b0, first, cr);
    outcome(miss_out(first, line, 1, MESI_M), 1'b0, '0, gack);
    alloc(make_req(REQ_ACQUIRE_S, client_t'(CLIENTS - 1), 7, line), second);
    cam(line, 1'b0, second, cr);
    check(cr.line_locked, "park: second op finds the line locked");
    begin
      outcome_t o;
      o = '0;
      o.mshr = second;
      o.kind = OUT_PARK;
      o.line = line;
      outcome(o, 1'b0, '0, gack);
    end
    wait_grants(1, 200, ok);
    if (ok) check_grant(grants.pop_front(), line, 0, 1, MESI_M, "park");
    wait_for_work(WORK_FILL, 100, w, ok);
    check(ok, "park: FILL issued");
    if (ok) check_fill(w, line, 1, fill_dir(line, L2_CLEAN, 1'b1, 1 << 0), "park");
    // the E is held: the waiter must not replay yet
    tick(20);
    check(works.size() == 0, "park: no replay while the grant-ack entry lives");
    hold_e = 1'b0;
    wait_for_work(WORK_REPLAY, 100, w, ok);
    check(ok && w.mshr == second && w.req.line == line && w.req.client == client_t'(CLIENTS - 1),
          "park: waiter replays after the last holder frees");
    if (ok) begin
      cam(line, 1'b1, second, cr);
      check(!cr.line_locked, "park: replay finds the line free");
      begin
        outcome_t o;
        o = '0;
        o.mshr = second;
        o.kind = OUT_DONE;
        o.line = line;
        o.way = 1;
        outcome(o, 1'b1, client_t'(CLIENTS - 1), gack);
      end
      // the hit's grant-ack entry locks the line until its E
      cam(line, 1'b0, '0, cr);
      check(cr.line_locked && cr.set_locked_ways[1], "park: hit's grant-ack entry locks the line");
      send_e(client_t'(CLIENTS - 1), gack);
      tick(2);
      cam(line, 1'b0, '0, cr);
      check(!cr.line_locked, "park: E frees the line");
    end
    wait_idle("park");
  endtask

  task automatic test_victim();
    mshr_id_t id;
    mshr_id_t id2;
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    line_t line;
    line_t victim;
    outcome_t o;
    line   = line_in_set(7, 40);
    victim = line_in_set(7, 41);
    hold_b = 1'b1;
    alloc(make_req(REQ_ACQUIRE_M, 3 % CLIENTS, 2, line), id);
    cam(line, 1'b0, id, cr);
    o = miss_out(id, line, 3 % WAYS, MESI_M);
    o.victim_valid = 1'b1;
    o.victim_line = victim;
    o.probe_mask = client_mask_t'((CLIENTS > 1) ? 2'b11 : 2'b01);
    outcome(o, 1'b0, '0, gack);
    tick(3);
    check(
        probes.size() == 1 && probes[0].opcode == B_PROBE_I && probes[0].line == victim &&
          probes[0].targets == o.probe_mask,
        "victim: ProbeI to the victim's sharers");
    probes.delete();
    cam(victim, 1'b0, '0, cr);
    check(cr.line_locked && cr.probe_match && cr.probe_mshr == id,
          "victim: ProbeAck matches the MSHR");
    // the fill waits for the victim, GrantData does not
    wait_grants(1, 200, ok);
    check(ok, "victim: GrantData before the victim is done");
    if (ok) check_grant(grants.pop_front(), line, 3 % CLIENTS, 2, MESI_M, "victim");
    tick(10);
    check(works.size() == 0, "victim: no FILL or VICTIM pass before the acks");
    probe_ack(id, 0);
    if (CLIENTS > 1) probe_ack(id, 1);
    wait_for_work(WORK_VICTIM, 50, w, ok);
    check(ok && w.mshr == id && w.line == victim && w.way == 3 % WAYS, "victim: VICTIM pass");
    wait_for_work(WORK_FILL, 100, w, ok);
    check(ok, "victim: FILL after the victim pass");
    if (ok)
      check_fill(w, line, 3 % WAYS, fill_dir(line, L2_CLEAN, 1'b1, 1 << (3 % CLIENTS)), "victim");
    tick(20);
    check(writes.size() == 1 && writes[0].line == victim, "victim: writeback AW");
    if (writes.size() == 1) begin
      bit data_ok;
      data_ok = 1'b1;
      for (int b = 0; b < BEATS; b++)
      if (writes[0].data[b] != victim_beat(victim, b)) data_ok = 1'b0;
      check(data_ok, "victim: writeback W beats");
    end
    writes.delete();
    // a miss on the victim line while its write waits for B takes the line from the buffer
    tick(10);
    alloc(make_req(REQ_ACQUIRE_S, 1, 4, victim), id2);
    cam(victim, 1'b0, id2, cr);
    check(!cr.line_locked && cr.wb_match, "forward: writeback entry matches");
    o = miss_out(id2, victim, 4 % WAYS, MESI_E);
    o.wb_hit = 1'b1;
    o.wb_id = cr.wb_id;
    outcome(o, 1'b0, '0, gack);
    wait_grants(1, 200, ok);
    check(ok, "forward: GrantData delivered");
    if (ok) check_grant(grants.pop_front(), victim, 1, 4, MESI_E, "forward", 1'b1);
    check(reads_seen == 3, "forward: no AR for a forwarded line");
    wait_for_work(WORK_FILL, 100, w, ok);
    if (ok) check_fill(w, victim, 4 % WAYS, fill_dir(victim, L2_CLEAN, 1'b1, 1 << 1), "forward", 1);
    hold_b = 1'b0;
    wait_idle("victim");
    // a dirty victim of the same line again: no entry left behind
    check(writes.size() == 0, "victim: one write only");
  endtask

  task automatic test_release_merge();
    mshr_id_t id;
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    line_t line;
    line_t victim;
    outcome_t o;
    line = line_in_set(9, 3);
    victim = line_in_set(9, 4);
    victim_dirty = 1'b0;
    alloc(make_req(REQ_ACQUIRE_M, 0, 3, line), id);
    cam(line, 1'b0, id, cr);
    o = miss_out(id, line, 0, MESI_M);
    o.victim_valid = 1'b1;
    o.victim_line = victim;
    o.probe_mask = client_mask_t'(1) << (CLIENTS - 1);
    outcome(o, 1'b0, '0, gack);
    wait_grants(1, 200, ok);
    if (ok) check_grant(grants.pop_front(), line, 0, 3, MESI_M, "merge");
    tick(6);
    // the requester releases the line dirty before the fill is written
    cam(line, 1'b0, '0, cr);
    check(cr.fill_match, "merge: Release finds the live fill entry");
    for (int b = 0; b < BEATS; b++) begin
      pipe.fill_wr_valid = 1'b1;
      pipe.fill_wr_id = cr.fill_id;
      pipe.fill_wr_beat = beat_t'(b);
      pipe.fill_wr_data = release_beat(line, b);
      pipe.fill_wr_corrupt = 1'b0;
      if (b == BEATS - 1) begin
        pipe.ack_valid = 1'b1;
        pipe.ack = '0;
        pipe.ack.kind = ACK_RELEASE_FILL;
        pipe.ack.fill_id = cr.fill_id;
        pipe.ack.client = 0;
        pipe.ack.dirty = 1'b1;
      end
      tick();
    end
    pipe.fill_wr_valid = 1'b0;
    pipe.ack_valid = 1'b0;
    // a probe ack from a client that was not probed is a protocol error
    if (CLIENTS > 2) begin
      probe_ack(id, 1);
      expect_error(ERR_PROTOCOL, "merge: unexpected ProbeAck");
    end
    probe_ack(id, client_t'(CLIENTS - 1));
    wait_for_work(WORK_VICTIM, 50, w, ok);
    check(ok, "merge: clean VICTIM pass");
    wait_for_work(WORK_FILL, 100, w, ok);
    check(ok, "merge: FILL issued");
    if (ok) check_fill(w, line, 0, fill_dir(line, L2_DIRTY, 1'b0, '0), "merge", 2);
    victim_dirty = 1'b1;
    wait_idle("merge");
  endtask

  task automatic test_errors();
    mshr_id_t id;
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    line_t line;
    line = line_in_set(11, 5);
    errors.delete();
    // E for a free entry
    send_e(0, '0);
    expect_error(ERR_PROTOCOL, "E for a free entry");
    // RRESP error on beat 1: sent corrupt, stored poisoned
    error_line = line;
    error_line_valid = 1'b1;
    alloc(make_req(REQ_ACQUIRE_S, 0, 0, line), id);
    cam(line, 1'b0, id, cr);
    outcome(miss_out(id, line, 1, MESI_E), 1'b0, '0, gack);
    wait_grants(1, 200, ok);
    if (ok) begin
      grant_t g;
      g = grants.pop_front();
      check(!g.corrupt[0] && g.corrupt[1], "RRESP error: only the errored beat is corrupt");
    end
    expect_error(ERR_MEM_READ, "RRESP error");
    wait_for_work(WORK_FILL, 100, w, ok);
    if (ok) begin
      tick(BEATS + 3);
      check(fill_seen_poison[w.fill_id][0] == '0 && fill_seen_poison[w.fill_id][1] == '1,
            "RRESP error: the beat is stored poisoned");
    end
    error_line_valid = 1'b0;
    wait_idle("errors");
  endtask


  task automatic test_probe_replay();
    mshr_id_t id;
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    line_t line;
    outcome_t o;
    client_t owner;
    line  = line_in_set(13, 21);
    owner = client_t'(CLIENTS - 1);
    probes.delete();
    alloc(make_req(REQ_ACQUIRE_S, 0, 6, line), id);
    cam(line, 1'b0, id, cr);
    o = '0;
    o.mshr = id;
    o.kind = OUT_PROBE;
    o.line = line;
    o.way = 2;
    o.probe_op = B_PROBE_S;
    o.probe_mask = client_mask_t'(1) << owner;
    outcome(o, 1'b0, '0, gack);
    tick(3);
    check(
        probes.size() == 1 && probes[0].opcode == B_PROBE_S && probes[0].line == line &&
          probes[0].targets == o.probe_mask,
        "probe: ProbeS to the owner");
    probes.delete();
    cam(line, 1'b0, '0, cr);
    check(
        cr.line_locked && cr.probe_match && cr.probe_mshr == id && cr.probe_op == B_PROBE_S &&
          cr.set_locked_ways[2],
        "probe: ack matches with its opcode; line and way locked");
    tick(5);
    check(works.size() == 0, "probe: no replay before the ack");
    probe_ack(id, owner);
    wait_for_work(WORK_REPLAY, 20, w, ok);
    check(ok && w.mshr == id && w.req.line == line, "probe: replay after the last ack");
    cam(line, 1'b1, id, cr);
    check(!cr.line_locked, "probe: the replay does not wait on itself");
    o = '0;
    o.mshr = id;
    o.kind = OUT_DONE;
    o.line = line;
    o.way = 2;
    outcome(o, 1'b1, 0, gack);
    tick(2);
    send_e(0, gack);
    wait_idle("probe");
  endtask

  // a hit short of a grant-ack entry retries when one frees; a set waiter when its set frees
  task automatic test_retry_and_set();
    mshr_id_t miss_id;
    mshr_id_t retry_id;
    mshr_id_t set_id;
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    line_t line;
    line_t other;
    line_t third;
    outcome_t o;
    line   = line_in_set(15, 30);
    other  = line_in_set(15, 31);
    third  = line_in_set(2, 32);
    hold_e = 1'b1;
    alloc(make_req(REQ_ACQUIRE_S, 0, 1, line), miss_id);
    cam(line, 1'b0, miss_id, cr);
    outcome(miss_out(miss_id, line, 0, MESI_E), 1'b0, '0, gack);
    wait_grants(1, 200, ok);
    void'(grants.pop_front());
    // the pipe found every candidate way of set 15 locked
    alloc(make_req(REQ_ACQUIRE_S, 0, 2, other), set_id);
    cam(other, 1'b0, set_id, cr);
    check(cr.set_locked_ways[0], "set: the fill's way is locked");
    o = '0;
    o.mshr = set_id;
    o.kind = OUT_PARK_SET;
    o.line = other;
    outcome(o, 1'b0, '0, gack);
    // a hit that found no grant-ack entry
    alloc(make_req(REQ_ACQUIRE_S, 0, 3, third), retry_id);
    cam(third, 1'b0, retry_id, cr);
    o = '0;
    o.mshr = retry_id;
    o.kind = OUT_RETRY;
    o.line = third;
    o.way = way_t'(5 % WAYS);
    outcome(o, 1'b0, '0, gack);
    cam(line_in_set(2, 33), 1'b0, '0, cr);
    check(cr.set_locked_ways[5%WAYS] && !cr.line_locked,
          "retry: the hit way stays locked, other lines free");
    wait_for_work(WORK_FILL, 100, w, ok);
    check(ok, "retry: FILL issued");
    tick(20);
    // the retry waiter is woken at once, as the table has free entries (the bench's pipe said
    // retry); the set waiter waits for the fill's grant
    check((works.size() == 1) && (works[0].mshr == retry_id),
          "set and retry: the set waiter waits while the grant is open");
    hold_e = 1'b0;
    wait_for_work(WORK_REPLAY, 50, w, ok);
    check(ok && (w.mshr == set_id || w.mshr == retry_id), "set or retry: a waiter replays");
    begin
      work_t w2;
      bit ok2;
      wait_for_work(WORK_REPLAY, 50, w2, ok2);
      check(ok2 && (w2.mshr == set_id || w2.mshr == retry_id) && (w2.mshr != w.mshr),
            "set and retry: both waiters replay once the grant-ack entry frees");
    end
    o = '0;
    o.kind = OUT_DONE;
    o.mshr = set_id;
    o.line = other;
    cam(other, 1'b1, set_id, cr);
    outcome(o, 1'b0, '0, gack);
    o.mshr = retry_id;
    o.line = third;
    cam(third, 1'b1, retry_id, cr);
    outcome(o, 1'b0, '0, gack);
    wait_idle("retry and set");
  endtask

  // an atomic miss fills without a grant and replays; a prefetch fills and frees
  task automatic test_atomic_prefetch();
    mshr_id_t amo_id;
    mshr_id_t pf_id;
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    line_t amo_line;
    line_t pf_line;
    dir_entry_t pf_dir;
    outcome_t o;
    amo_line = line_in_set(17, 50);
    pf_line  = line_in_set(18, 51);
    alloc(make_req(REQ_ATOMIC, 1 % CLIENTS, 9, amo_line), amo_id);
    cam(amo_line, 1'b0, amo_id, cr);
    outcome(miss_out(amo_id, amo_line, 3, MESI_M), 1'b0, '0, gack);
    alloc(make_req(REQ_PREFETCH, 0, 0, pf_line), pf_id);
    cam(pf_line, 1'b0, pf_id, cr);
    outcome(miss_out(pf_id, pf_line, 1, MESI_E), 1'b0, '0, gack);
    for (int n = 0; n < 2; n++) begin
      wait_for_work(WORK_FILL, 100, w, ok);
      check(ok, "atomic/prefetch: FILL issued");
      if (ok && w.line == amo_line)
        check_fill(w, amo_line, 3, fill_dir(amo_line, L2_CLEAN, 1'b0, '0), "atomic");
      else if (ok) begin
        pf_dir = fill_dir(pf_line, L2_CLEAN, 1'b0, '0);
        pf_dir.prefetched = 1'b1;  // PF_USEFUL counts the first demand hit on it
        check_fill(w, pf_line, 1, pf_dir, "prefetch");
      end
    end
    check(grants.size() == 0, "atomic/prefetch: no GrantData");
    cam(amo_line, 1'b0, '0, cr);
    check(cr.line_locked, "atomic: the MSHR keeps the line after the fill");
    wait_for_work(WORK_REPLAY, 50, w, ok);
    check(ok && w.mshr == amo_id && w.req.kind == REQ_ATOMIC, "atomic: replay after the fill");
    cam(amo_line, 1'b1, amo_id, cr);
    check(!cr.line_locked, "atomic: replay finds the line free of others");
    o = '0;
    o.kind = OUT_DONE;
    o.mshr = amo_id;
    o.line = amo_line;
    outcome(o, 1'b0, '0, gack);
    wait_idle("atomic/prefetch");
  endtask

  // Secondary misses, by the unit's rules: AcquireS joins of an AcquireS miss until its
  // first R beat (one read; GrantData S to the primary, then to each secondary in
  // arrival order, each with its own sink; FILL sharers all of them, not owned); a
  // Release of the primary merged before the FILL clears only its bit; after the
  // first beat the cam offers no join
  task automatic join_one(input line_t line, input client_t client, input source_t source,
                          input mshr_id_t lead, output mshr_id_t id);
    cam_result_t cr;
    gack_id_t gack;
    outcome_t o;
    alloc(make_req(REQ_ACQUIRE_S, client, source, line), id);
    cam(line, 1'b0, id, cr);
    check(cr.line_locked && cr.lead_match && cr.lead_mshr == lead && !cr.line_waiters,
          "join: cam finds the miss as lead");
    check(pipe.merge_join_ok && !pipe.merge_adopt_ok, "join: window open");
    o = '0;
    o.mshr = id;
    o.kind = OUT_JOIN;
    o.line = line;
    o.lead = lead;
    outcome(o, 1'b0, '0, gack);
  endtask

  task automatic test_join();
    mshr_id_t lead;
    mshr_id_t sec[3];
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    line_t line;
    int unsigned reads_before;
    int secondaries;
    client_mask_t all;
    gack_id_t sinks[$];
    outcome_t o;
    line = line_in_set(21, 40);
    secondaries = (CLIENTS - 1 < 3) ? CLIENTS - 1 : 3;
    if (MSHRS - 1 < secondaries) secondaries = MSHRS - 1;
    reads_before = reads_seen;
    hold_d = 1'b1;
    victim_dirty = 1'b0;
    alloc(make_req(REQ_ACQUIRE_S, 0, 7, line), lead);
    cam(line, 1'b0, lead, cr);
    // a victim whose probe answer holds the hand-off, so the FILL waits for the Release
    o = miss_out(lead, line, 1, MESI_E);
    o.victim_valid = 1'b1;
    o.victim_line = line_in_set(21, 41);
    o.probe_mask = client_mask_t'(1) << (CLIENTS - 1);
    outcome(o, 1'b0, '0, gack);
    all = client_mask_t'(1);
    for (int n = 0; n < secondaries; n++) begin
      join_one(line, client_t'(n + 1), source_t'(n + 2), lead, sec[n]);
      all[n+1] = 1'b1;
    end
    // past the first beat the lead takes no more joins
    tick(MEM_LAT + 4);
    cam(line, 1'b0, '0, cr);
    check(cr.line_locked && !cr.lead_match && !pipe.merge_join_ok,
          "join: closed at the first beat");
    hold_d = 1'b0;
    wait_grants(secondaries + 1, 400, ok);
    check(ok, "join: a grant for the primary and each secondary");
    if (ok) begin
      grant_t g;
      g = grants.pop_front();
      check_grant(g, line, 0, 7, MESI_S, "join: primary first, capped S");
      sinks.push_back(gack_id_t'(g.hdr.sink));
      for (int n = 0; n < secondaries; n++) begin
        g = grants.pop_front();
        check_grant(g, line, client_t'(n + 1), source_t'(n + 2), MESI_S, $sformatf(
                    "join: secondary %0d in arrival order", n));
        // the previous grant's E is still due: its entry is live, so the sinks differ
        check(sinks[$] != gack_id_t'(g.hdr.sink), "join: a sink per grant");
        sinks.push_back(gack_id_t'(g.hdr.sink));
      end
    end
    check(reads_seen == reads_before + 1, "join: one memory read for the line");
    // the primary's Release merges before the FILL: its bit goes, the others stay
    tick(e_delay + 4);
    cam(line, 1'b0, '0, cr);
    check(cr.fill_match && cr.fill_holders == all, "join: fill image holds every requester");
    pipe.ack_valid = 1'b1;
    pipe.ack = '0;
    pipe.ack.kind = ACK_RELEASE_FILL;
    pipe.ack.fill_id = cr.fill_id;
    pipe.ack.client = 0;
    tick();
    pipe.ack_valid = 1'b0;
    tick(8);
    probe_ack(lead, client_t'(CLIENTS - 1));
    wait_for_work(WORK_VICTIM, 50, w, ok);
    check(ok, "join: VICTIM pass after the probe answer");
    wait_for_work(WORK_FILL, 100, w, ok);
    check(ok, "join: FILL issued");
    victim_dirty = 1'b1;
    all[0] = 1'b0;
    if (ok) check_fill(w, line, 1, fill_dir(line, L2_CLEAN, 1'b0, all), "join");
    wait_idle("join");
    check(grants.size() == 0, "join: no grant more");
  endtask

  // A demand adopting a prefetch's miss: one GrantData M to the adopter from the fill,
  // the line not marked prefetched, owned by it; the adopter's MSHR frees at once
  task automatic test_adopt();
    mshr_id_t pf_id;
    mshr_id_t id;
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    line_t line;
    outcome_t o;
    int unsigned reads_before;
    line = line_in_set(22, 41);
    reads_before = reads_seen;
    work_stall = 1'b1;
    alloc(make_req(REQ_PREFETCH, 0, 0, line), pf_id);
    cam(line, 1'b0, pf_id, cr);
    outcome(miss_out(pf_id, line, 2, MESI_I), 1'b0, '0, gack);
    alloc(make_req(REQ_ACQUIRE_M, 1 % CLIENTS, 4, line), id);
    cam(line, 1'b0, id, cr);
    check(cr.lead_match && cr.lead_mshr == pf_id, "adopt: cam finds the prefetch as lead");
    check(pipe.merge_adopt_ok && !pipe.merge_join_ok, "adopt: window open");
    o = '0;
    o.mshr = id;
    o.kind = OUT_ADOPT;
    o.line = line;
    o.lead = pf_id;
    outcome(o, 1'b0, '0, gack);
    wait_grants(1, 200, ok);
    check(ok, "adopt: GrantData from the prefetch's fill");
    if (ok) check_grant(grants.pop_front(), line, 1 % CLIENTS, 4, MESI_M, "adopt");
    check(reads_seen == reads_before + 1, "adopt: no read of its own");
    work_stall = 1'b0;
    wait_for_work(WORK_FILL, 100, w, ok);
    check(ok, "adopt: FILL issued");
    if (ok) check_fill(w, line, 2, fill_dir(line, L2_CLEAN, 1'b1, 1 << (1 % CLIENTS)), "adopt");
    wait_idle("adopt");
  endtask

  // a waiter on the line closes the window (the cam reports it)
  task automatic test_join_behind_waiter();
    mshr_id_t lead;
    mshr_id_t waiter;
    mshr_id_t id;
    cam_result_t cr;
    gack_id_t gack;
    outcome_t o;
    line_t line;
    bit ok;
    work_t w;
    line = line_in_set(23, 42);
    alloc(make_req(REQ_ACQUIRE_S, 0, 1, line), lead);
    cam(line, 1'b0, lead, cr);
    outcome(miss_out(lead, line, 0, MESI_E), 1'b0, '0, gack);
    alloc(make_req(REQ_ACQUIRE_M, 1 % CLIENTS, 2, line), waiter);
    cam(line, 1'b0, waiter, cr);
    o = '0;
    o.mshr = waiter;
    o.kind = OUT_PARK;
    o.line = line;
    outcome(o, 1'b0, '0, gack);
    alloc(make_req(REQ_ACQUIRE_S, 1 % CLIENTS, 3, line), id);
    cam(line, 1'b0, id, cr);
    check(cr.lead_match && cr.line_waiters, "join behind a waiter: cam reports the waiter");
    o.mshr = id;
    outcome(o, 1'b0, '0, gack);
    wait_grants(1, 200, ok);
    if (ok) check_grant(grants.pop_front(), line, 0, 1, MESI_E, "join behind a waiter: primary E");
    // both waiters replay in order after the fill and its E; end them as hits would
    for (int n = 0; n < 2; n++) begin
      wait_for_work(WORK_REPLAY, 300, w, ok);
      check(ok && w.mshr == ((n == 0) ? waiter : id), "join behind a waiter: replay in order");
      if (ok) begin
        cam(line, 1'b1, w.mshr, cr);
        o = '0;
        o.mshr = w.mshr;
        o.kind = OUT_DONE;
        o.line = line;
        outcome(o, 1'b0, '0, gack);
      end
    end
    wait_idle("join behind a waiter");
  endtask

  // a second writeback of a line waits for the first one's B
  task automatic test_write_order();
    mshr_id_t id;
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    line_t victim;
    outcome_t o;
    victim = line_in_set(20, 60);
    hold_b = 1'b1;
    for (int n = 0; n < 2; n++) begin
      line_t line;
      line = line_in_set(20, 61 + n);
      alloc(make_req(REQ_ACQUIRE_S, 0, source_t'(n), line), id);
      cam(line, 1'b0, id, cr);
      o = miss_out(id, line, 4, MESI_E);
      o.victim_valid = 1'b1;
      o.victim_line = victim;
      outcome(o, 1'b0, '0, gack);
      wait_for_work(WORK_VICTIM, 50, w, ok);
      check(ok && w.line == victim, "order: VICTIM pass without probes");
      wait_for_work(WORK_FILL, 100, w, ok);
      tick(20);
    end
    check(writes.size() == 1, "order: the second write of the line waits for the first B");
    hold_b = 1'b0;
    tick(30);
    check(writes.size() == 2, "order: the second write goes after the first B");
    writes.delete();
    wait_idle("order");
  endtask


  // a miss whose victim goes to the writeback buffer dirty
  task automatic miss_with_victim(input line_t line, input line_t victim, input source_t source,
                                  input string what);
    mshr_id_t id;
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    outcome_t o;
    alloc(make_req(REQ_ACQUIRE_S, 0, source, line), id);
    cam(line, 1'b0, id, cr);
    o = miss_out(id, line, 1, MESI_E);
    o.victim_valid = 1'b1;
    o.victim_line = victim;
    outcome(o, 1'b0, '0, gack);
    wait_for_work(WORK_VICTIM, 50, w, ok);
    check(ok && w.line == victim, {what, ": VICTIM pass"});
    wait_for_work(WORK_FILL, 100, w, ok);
    check(ok, {what, ": FILL issued"});
    tick(BEATS + 6);  // victim beats written
  endtask

  function automatic int writes_of(input line_t line);
    int count = 0;
    foreach (writes[n]) if (writes[n].line == line) count++;
    return count;
  endfunction

  // The younger write of a line is released by the older one's B, and then waits for
  // no other line's B, even when the older entry is taken again at once by another line
  task automatic test_write_release();
    line_t victim;
    line_t other_victim;
    line_t third_victim;
    victim = line_in_set(24, 80);
    other_victim = line_in_set(25, 81);
    third_victim = line_in_set(26, 82);
    grants.delete();
    writes.delete();
    hold_b = 1'b1;
    miss_with_victim(line_in_set(24, 83), victim, 1, "release: older write");
    tick(10);
    check(writes_of(victim) == 1, "release: the older write goes");
    miss_with_victim(line_in_set(24, 84), victim, 2, "release: younger write");
    // another line's AW waits at a memory port that takes none
    mem.wr_ready = 1'b0;
    miss_with_victim(line_in_set(25, 85), other_victim, 3, "release: other line");
    tick(10);
    check(writes_of(victim) == 1, "release: the younger write waits for the older B");
    // the older write's B frees its entry; a new victim takes that entry
    hold_b = 1'b0;
    tick(3);
    hold_b = 1'b1;
    miss_with_victim(line_in_set(26, 86), third_victim, 4, "release: third line");
    mem.wr_ready = 1'b1;
    tick(60);
    check(writes_of(victim) == 2, "release: the younger write goes while other lines wait for B");
    check(writes_of(other_victim) == 1 && writes_of(third_victim) == 1,
          "release: the other lines' writes go");
    foreach (writes[n]) begin
      if (writes[n].line == victim && writes_of(victim) == 2) begin
        bit data_ok;
        data_ok = 1'b1;
        for (int b = 0; b < BEATS; b++)
        if (writes[n].data[b] != victim_beat(victim, b)) data_ok = 1'b0;
        check(data_ok, "release: write beats of the victim");
      end
    end
    hold_b = 1'b0;
    tick(30);
    writes.delete();
    grants.delete();
    wait_idle("release");
  endtask

  // the grant's E comes before the fill is written and its grant-ack entry is taken
  // again by a hit: the waiter must still wake when the fill entry frees
  task automatic test_early_e();
    mshr_id_t id;
    mshr_id_t waiter;
    mshr_id_t hit_id;
    cam_result_t cr;
    gack_id_t gack;
    gack_id_t hit_gack;
    work_t w;
    bit ok;
    line_t line;
    line_t victim;
    line_t hit_line;
    outcome_t o;
    line = line_in_set(22, 70);
    victim = line_in_set(22, 71);
    hit_line = line_in_set(23, 72);
    victim_dirty = 1'b0;
    grants.delete();
    works.delete();
    alloc(make_req(REQ_ACQUIRE_S, 0, 1, line), id);
    cam(line, 1'b0, id, cr);
    o = miss_out(id, line, 2, MESI_E);
    o.victim_valid = 1'b1;
    o.victim_line = victim;
    o.probe_mask = client_mask_t'(1) << (CLIENTS - 1);
    outcome(o, 1'b0, '0, gack);
    alloc(make_req(REQ_ACQUIRE_S, client_t'(CLIENTS - 1), 2, line), waiter);
    cam(line, 1'b0, waiter, cr);
    o = '0;
    o.mshr = waiter;
    o.kind = OUT_PARK;
    o.line = line;
    outcome(o, 1'b0, '0, gack);
    wait_grants(1, 200, ok);
    if (ok) void'(grants.pop_front());
    tick(e_delay + 3);  // the E frees the fill's grant-ack entry
    alloc(make_req(REQ_ACQUIRE_S, 0, 3, hit_line), hit_id);
    cam(hit_line, 1'b0, hit_id, cr);
    o = '0;
    o.mshr = hit_id;
    o.kind = OUT_DONE;
    o.line = hit_line;
    o.way = 1;
    hold_e = 1'b1;
    outcome(o, 1'b1, 0, hit_gack);
    probe_ack(id, client_t'(CLIENTS - 1));
    wait_for_work(WORK_VICTIM, 50, w, ok);
    wait_for_work(WORK_FILL, 100, w, ok);
    check(ok, "early E: FILL issued");
    wait_for_work(WORK_REPLAY, 100, w, ok);
    check(ok && w.mshr == waiter, "early E: the waiter replays when the fill entry frees");
    if (ok) begin
      cam(line, 1'b1, waiter, cr);
      check(!cr.line_locked, "early E: line free for the waiter");
      o = '0;
      o.mshr = waiter;
      o.kind = OUT_DONE;
      o.line = line;
      outcome(o, 1'b0, '0, gack);
    end
    hold_e = 1'b0;
    send_e(0, hit_gack);
    victim_dirty = 1'b1;
    wait_idle("early E");
  endtask

  // many misses at once on both ports: the fill queue backs memory off, every grant is right
  task automatic test_stream(input int count);
    line_t lines[$];
    mshr_id_t id;
    cam_result_t cr;
    gack_id_t gack;
    bit ok;
    int fills = 0;
    random_latency = 1'b1;
    grants.delete();
    works.delete();
    for (int n = 0; n < count; n++) begin
      line_t line;
      line = line_in_set(16 + n % 8, 100 + n);
      lines.push_back(line);
      alloc(make_req(REQ_ACQUIRE_S, client_t'(n % CLIENTS), source_t'(n), line), id);
      cam(line, 1'b0, id, cr);
      check(!cr.line_locked, "stream: distinct lines are not locked");
      outcome(miss_out(id, line, way_t'(n % WAYS), MESI_E), 1'b0, '0, gack);
    end
    wait_grants(count, 2000, ok);
    check(ok, "stream: every miss granted");
    begin
      int matched = 0;
      foreach (grants[g]) begin
        foreach (lines[l]) begin
          bit same;
          same = 1'b1;
          for (int b = 0; b < BEATS; b++)
          if (grants[g].data[b] != mem_beat(lines[l], b)) same = 1'b0;
          if (same && grants[g].hdr.source == source_t'(l) && grants[g].hdr.client == client_t'(l % CLIENTS))
            matched++;
        end
      end
      check(matched == count, "stream: each grant carries its own line");
      if (matched != count)
        $display("  matched %0d of %0d, grants %0d", matched, count, grants.size());
    end
    grants.delete();
    for (int n = 0; n < 4000 && fills < count; n++) begin
      work_t w;
      wait_for_work(WORK_FILL, 1, w, ok);
      if (ok) fills++;
    end
    check(fills == count, "stream: every fill written");
    random_latency = 1'b0;
    wait_idle("stream", 1000);
  endtask

  // Fills whose D is held keep their entries after their MSHRs free: a new miss
  // gets its MSHR but sends no AR until an entry frees (one fill credit per entry)
  task automatic test_fill_credit();
    mshr_id_t id;
    cam_result_t cr;
    gack_id_t gack;
    bit ok;
    int unsigned reads_before;
    bit r_held;
    grants.delete();
    works.delete();
    hold_d = 1'b1;
    reads_before = reads_seen;
    // FILLQ fills held by D, then MSHRS more misses that wait for a credit (FILLQ may
    // exceed MSHRS: every MSHRS misses, wait for their fills so their MSHRs free)
    for (int n = 0; n < FILLQ + MSHRS; n++) begin
      line_t line;
      line = line_in_set(8 + n % 8, 300 + n);
      alloc(make_req(REQ_ACQUIRE_S, client_t'(n % CLIENTS), source_t'(n), line), id);
      cam(line, 1'b0, id, cr);
      outcome(miss_out(id, line, way_t'(n % WAYS), MESI_E), 1'b0, '0, gack);
      if ((n < FILLQ) && (((n + 1) % MSHRS == 0) || (n == FILLQ - 1)))
        tick(MEM_LAT + 4 * BEATS + 20);  // these fills in, their MSHRs free
    end
    r_held = 1'b0;
    for (int n = 0; n < MEM_LAT + 4 * BEATS + 20; n++) begin
      for (int p = 0; p < MEM_PORTS; p++) if (mem.r_valid[p] && !mem.r_ready[p]) r_held = 1'b1;
      tick();
    end
    check(reads_seen - reads_before == FILLQ, $sformatf(
          "fill credit: %0d reads sent with %0d entries held by D", reads_seen - reads_before, FILLQ
          ));
    check(!r_held, "fill credit: memory R never held off");
    hold_d = 1'b0;
    wait_grants(FILLQ + MSHRS, 2000, ok);
    check(ok, "fill credit: every miss granted once D drains");
    check(reads_seen - reads_before == FILLQ + MSHRS, "fill credit: the held reads go out");
    grants.delete();
    wait_idle("fill credit", 1000);
    works.delete();
  endtask

  // DMA write bytes: a pattern of the adapter tag and beat, unlike any line pattern
  function automatic beat_data_t dma_beat(input dma_tag_t tag, input int beat);
    beat_data_t value;
    for (int w = 0; w < DATA_BITS / 32; w++)
    value[w*32+:32] = 32'hD3A0_0000 ^ (32'(tag) << 12) ^ 32'(beat * 64 + w);
    return value;
  endfunction

  always_comb dma_wr_data = dma_beat(dma_lookup.tag, int'(dma_lookup.beat));

  // AW and B handshakes with their cycles, and the DMA dones taken
  typedef struct {
    line_t line;
    logic [MEM_TAG_W-1:0] tag;
    int unsigned cycle;
  } mem_event_t;
  mem_event_t aw_log[$];
  mem_event_t b_log [$];
  dma_done_t  dones [$];

  always @(negedge clk) begin
    #2;
    if (rst_n && mem.wr_valid && mem.wr_ready) aw_log.push_back('{mem.wr_line, mem.wr_tag, cycle});
    if (rst_n && mem.b_valid[0]) b_log.push_back('{'0, mem.b_tag[0], cycle});
    if (rst_n && dma_done_valid && dma_done_take) dones.push_back(dma_done);
  end

  // A DMA write miss waits for writeback entry E of its line. E's B frees it in a cycle in
  // which the miss's AW cannot load (another write miss's AW waits at a closed port) and a
  // victim that waited for a free entry takes E at once. Once the port opens the write must
  // go within a bound, after E's B and without waiting for the new victim's B.
  localparam int unsigned DMA_AW_BOUND = 20;  // cycles from the port opening to the AW

  task automatic test_dma_wait_reuse();
    line_t line;
    line_t other;
    line_t late_victim;
    mshr_id_t dma_id;
    mshr_id_t other_id;
    mshr_id_t miss_id;
    cam_result_t cr;
    gack_id_t gack;
    outcome_t o;
    work_t w;
    bit ok;
    wb_id_t entry;
    logic [MEM_TAG_W-1:0] held[$];
    logic [MEM_TAG_W-1:0] dma_tag_bit;
    int unsigned b_cycle;
    int unsigned open_cycle;
    int unsigned aw_cycle;
    bit aw_seen;
    req_t r;
    grants.delete();
    writes.delete();
    works.delete();
    aw_log.delete();
    b_log.delete();
    dones.delete();
    dma_wr_strb = '1;
    dma_done_take = 1'b1;
    dma_tag_bit = MEM_TAG_W'(1) << (MEM_TAG_W - 1);
    line = line_in_set(43, 94);  // the first victim
    other = line_in_set(41, 91);
    late_victim = line_in_set(42, 92);
    hold_b = 1'b1;
    // every writeback entry holds a victim whose B is held; the first is the DMA write's line
    for (int n = 0; n < WB_ENTRIES; n++) begin
      miss_with_victim(line_in_set(43 + n, 93), line_in_set(43 + n, 94), source_t'(n),
                       "dma wait: fill the writeback buffer");
    end
    tick(10);
    check(writes.size() == WB_ENTRIES && b_queue.size() == WB_ENTRIES,
          "dma wait: every entry written, its B held");
    // the write miss meets its line's entry
    r = make_req(REQ_DMA_WRITE, 0, 0, line);
    r.dma_tag = dma_tag_t'(1);
    alloc(r, dma_id);
    cam(line, 1'b0, dma_id, cr);
    check(!cr.line_locked && cr.wb_match, "dma wait: the write miss meets a writeback entry");
    entry = cr.wb_id;
    o = '0;
    o.mshr = dma_id;
    o.kind = OUT_DMA_WRITE;
    o.line = line;
    o.wb_hit = 1'b1;
    o.wb_id = entry;
    outcome(o, 1'b0, '0, gack);
    // another write miss takes the AW register and waits at a closed port
    mem.wr_ready = 1'b0;
    r = make_req(REQ_DMA_WRITE, 0, 0, other);
    r.dma_tag = dma_tag_t'(2);
    alloc(r, other_id);
    cam(other, 1'b0, other_id, cr);
    check(!cr.line_locked && !cr.wb_match, "dma wait: the other write miss meets no entry");
    o.mshr   = other_id;
    o.line   = other;
    o.wb_hit = 1'b0;
    o.wb_id  = '0;
    outcome(o, 1'b0, '0, gack);
    // a miss whose dirty victim waits for a free entry
    alloc(make_req(REQ_ACQUIRE_S, 0, 9, line_in_set(42, 95)), miss_id);
    cam(line_in_set(42, 95), 1'b0, miss_id, cr);
    o = miss_out(miss_id, line_in_set(42, 95), 1, MESI_E);
    o.victim_valid = 1'b1;
    o.victim_line = late_victim;
    outcome(o, 1'b0, '0, gack);
    tick(10);
    ok = 1'b0;
    foreach (works[n]) if (works[n].kind == WORK_VICTIM) ok = 1'b1;
    check(!ok, "dma wait: no VICTIM pass while every entry is live");
    // only E's B: E frees for one cycle and the waiting victim takes it
    held.delete();
    foreach (b_queue[n]) if (b_queue[n] != MEM_TAG_W'(entry)) held.push_back(b_queue[n]);
    check(held.size() == b_queue.size() - 1, "dma wait: E's B is queued");
    b_queue.delete();
    b_queue.push_back(MEM_TAG_W'(entry));
    hold_b = 1'b0;
    for (int n = 0; n < 10 && b_queue.size() != 0; n++) tick();
    hold_b = 1'b1;
    foreach (held[n]) b_queue.push_back(held[n]);
    wait_for_work(WORK_VICTIM, 20, w, ok);
    check(ok && w.line == late_victim && w.wb_id == entry,
          "dma wait: case formed, the victim takes E as it frees");
    b_cycle = 0;
    foreach (b_log[n]) if (b_log[n].tag == MEM_TAG_W'(entry)) b_cycle = b_log[n].cycle;
    check(b_cycle != 0, "dma wait: E's B seen");
    wait_for_work(WORK_FILL, 100, w, ok);
    tick(BEATS + 6);  // the new victim's beats are in E
    // the port opens; the new victim's B stays held
    mem.wr_ready = 1'b1;
    open_cycle = cycle;
    aw_seen = 1'b0;
    aw_cycle = 0;
    for (int n = 0; n < 200 && !aw_seen; n++) begin
      tick();
      foreach (aw_log[a]) begin
        if (aw_log[a].line == line && aw_log[a].tag == (dma_tag_bit | MEM_TAG_W'(dma_id))) begin
          aw_seen  = 1'b1;
          aw_cycle = aw_log[a].cycle;
        end
      end
    end
    check(aw_seen && aw_cycle <= open_cycle + DMA_AW_BOUND, $sformatf(
          "dma wait: the write miss goes within %0d cycles of the port opening (%0d)",
          DMA_AW_BOUND,
          aw_seen ? int'(aw_cycle - open_cycle) : -1
          ));
    check(!aw_seen || aw_cycle > b_cycle, "dma wait: its AW after the B of its line's writeback");
    hold_b = 1'b0;
    for (int n = 0; n < 200 && dones.size() < 2; n++) tick();
    check(dones.size() == 2 && !dones[0].error && !dones[1].error, "dma wait: both writes done");
    foreach (writes[n]) begin
      if (writes[n].tag[MEM_TAG_W-1]) begin
        bit data_ok;
        dma_tag_t tag;
        tag = (writes[n].line == line) ? dma_tag_t'(1) : dma_tag_t'(2);
        data_ok = 1'b1;
        for (int b = 0; b < BEATS; b++) if (writes[n].data[b] != dma_beat(tag, b)) data_ok = 1'b0;
        check(data_ok, "dma wait: DMA write beats");
      end
    end
    check(writes_of(line) == 2 && writes_of(other) == 1 && writes_of(late_victim) == 1,
          "dma wait: every write once");
    wait_idle("dma wait");
    dma_wr_strb   = '0;
    dma_done_take = 1'b0;
    writes.delete();
    grants.delete();
    works.delete();
  endtask

  // A reservation clears its entry's superseded mark even when another entry's victim data
  // is done in the same cycle: freed entries carry marks from their previous lines, and the
  // gap between two reservations is swept so one meets the other's done.
  int unsigned rsv_at_done_marked = 0;  // case formed: a marked entry reserved at a used done
  always @(posedge clk) begin
    if (rst_n && dut.u_wbuf.rsv_valid_i && dut.u_wbuf.done_valid_i && dut.u_wbuf.done_used_i &&
        dut.u_wbuf.superseded_q[dut.u_wbuf.free_id_q])
      rsv_at_done_marked++;
  end

  task automatic release_b_of(input line_t line);
    logic [MEM_TAG_W-1:0] held[$];
    logic [MEM_TAG_W-1:0] mine[$];
    foreach (writes[n]) if (writes[n].line == line) mine.push_back(writes[n].tag);
    foreach (b_queue[n]) begin
      bit is_mine;
      is_mine = 1'b0;
      foreach (mine[m]) if (b_queue[n] == mine[m]) is_mine = 1'b1;
      if (!is_mine) held.push_back(b_queue[n]);
    end
    check(held.size() == b_queue.size() - 1, "reserve at supersede: the older write's B queued");
    b_queue.delete();
    foreach (mine[m]) b_queue.push_back(mine[m]);
    hold_b = 1'b0;
    for (int n = 0; n < 10 && b_queue.size() != 0; n++) tick();
    hold_b = 1'b1;
    foreach (held[n]) b_queue.push_back(held[n]);
  endtask

  task automatic test_reserve_at_supersede();
    for (int gap = 0; gap < 8; gap++) begin
      line_t older;
      line_t other;
      line_t victim_a;
      line_t victim_b;
      mshr_id_t id_a;
      mshr_id_t id_b;
      cam_result_t cr;
      gack_id_t gack;
      outcome_t o;
      work_t w;
      bit ok;
      int base;
      base = 100 + 10 * gap;
      older = line_in_set(50 + gap, base);
      other = line_in_set(58 + gap, base + 1);
      victim_a = line_in_set(66 + gap, base + 2);
      victim_b = line_in_set(74 + gap, base + 3);
      writes.delete();
      works.delete();
      hold_b = 1'b1;
      // two lines written twice: the younger write marks the older entry superseded
      miss_with_victim(line_in_set(50 + gap, base + 4), older, 1, "reserve at supersede: older 1");
      miss_with_victim(line_in_set(50 + gap, base + 5), older, 2, "reserve at supersede: older 2");
      miss_with_victim(line_in_set(58 + gap, base + 6), other, 3, "reserve at supersede: other 1");
      miss_with_victim(line_in_set(58 + gap, base + 7), other, 4, "reserve at supersede: other 2");
      tick(10);
      // the older entries free with their marks; the younger writes go, their B held
      release_b_of(older);
      release_b_of(other);
      tick(10);
      // two dirty victims reserved back to back, the second `gap' cycles after the first
      alloc(make_req(REQ_ACQUIRE_S, 0, 5, line_in_set(66 + gap, base + 8)), id_a);
      alloc(make_req(REQ_ACQUIRE_S, 0, 6, line_in_set(74 + gap, base + 9)), id_b);
      cam(line_in_set(66 + gap, base + 8), 1'b0, id_a, cr);
      o = miss_out(id_a, line_in_set(66 + gap, base + 8), 1, MESI_E);
      o.victim_valid = 1'b1;
      o.victim_line = victim_a;
      outcome(o, 1'b0, '0, gack);
      tick(gap);
      cam(line_in_set(74 + gap, base + 9), 1'b0, id_b, cr);
      o = miss_out(id_b, line_in_set(74 + gap, base + 9), 2, MESI_E);
      o.victim_valid = 1'b1;
      o.victim_line = victim_b;
      outcome(o, 1'b0, '0, gack);
      for (int n = 0; n < 2; n++) begin
        wait_for_work(WORK_FILL, 200, w, ok);
        check(ok, "reserve at supersede: FILL issued");
      end
      tick(BEATS + 6);
      // both victims' data wait in the buffer for B: a read of either line must find it
      cam(victim_a, 1'b0, '0, cr);
      check(cr.wb_match, $sformatf("reserve at supersede: gap %0d, first victim found", gap));
      cam(victim_b, 1'b0, '0, cr);
      check(cr.wb_match, $sformatf("reserve at supersede: gap %0d, second victim found", gap));
      hold_b = 1'b0;
      tick(40);
      wait_idle("reserve at supersede");
      writes.delete();
      grants.delete();
      works.delete();
    end
    check(rsv_at_done_marked > 0, "reserve at supersede: a marked entry reserved at a done");
  endtask

  // ---------------------------------------------------------------------------
  // grant-ack allocation (architecture, grant-ack table): with both waiting, the pipe and
  // the fill side take free entries in turn, and fill entries are served round-robin. A
  // waiting fill entry is watched by its grant's client and source.
  // ---------------------------------------------------------------------------
  bit watch_valid = 1'b0;
  client_t watch_client;
  source_t watch_source;
  bit watch_seen;  // the watched grant's D slot is offered: it holds its grant-ack entry
  int fill_slot_of[source_t];  // fill entry that offered each source's grant (client 1)
  always @(negedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < FILLQ; f++) begin
        if (fill_d.valid[f] && fill_d.hdr[f].client == 1) fill_slot_of[fill_d.hdr[f].source] = f;
        if (watch_valid && fill_d.valid[f] && fill_d.hdr[f].client == watch_client &&
            fill_d.hdr[f].source == watch_source)
          watch_seen = 1'b1;
      end
    end
  end

  typedef struct {
    client_t  client;
    gack_id_t entry;
  } held_t;
  held_t held[$];  // live grant-ack entries whose E the test holds back

  // a hit held at S2 (MSHR reserved, cam done) until the pipe grants it
  task automatic hit_ready(input line_t line, input source_t source, output mshr_id_t id);
    cam_result_t cr;
    alloc(make_req(REQ_ACQUIRE_S, 0, source, line), id);
    cam(line, 1'b0, id, cr);
  endtask

  task automatic hit_grant(input mshr_id_t id, input line_t line);
    outcome_t o;
    gack_id_t gack;
    held_t h;
    o = '0;
    o.mshr = id;
    o.kind = OUT_DONE;
    o.line = line;
    o.way = 1;
    outcome(o, 1'b1, 0, gack);
    h.client = 0;
    h.entry  = gack;
    held.push_back(h);
  endtask

  task automatic plain_miss(input line_t line, input source_t source, input way_t way);
    mshr_id_t id;
    cam_result_t cr;
    gack_id_t gack;
    alloc(make_req(REQ_ACQUIRE_S, 1, source, line), id);
    cam(line, 1'b0, id, cr);
    outcome(miss_out(id, line, way, MESI_E), 1'b0, '0, gack);
  endtask

  // fill grants' E are held too: moved from the client model's queue to held
  task automatic hold_fill_es();
    for (int n = e_queue.size() - 1; n >= 0; n--) begin
      held_t h;
      h.client = e_queue[n].client;
      h.entry  = e_queue[n].entry;
      held.push_back(h);
      e_queue.delete(n);
    end
  endtask

  task automatic free_one();
    held_t h;
    hold_fill_es();
    h = held.pop_front();
    send_e(h.client, h.entry);
  endtask

  task automatic fill_table_with_hits(input int set);
    mshr_id_t id;
    held.delete();
    for (int g = 0; g < GACK_ENTRIES; g++) begin
      line_t line;
      line = line_in_set(set, 200 + g);
      hit_ready(line, source_t'(g), id);
      hit_grant(id, line);
    end
    check(!pipe.gack_avail, "grant-ack table full of hits");
  endtask

  task automatic release_all(input string what);
    e_delay = 3;
    hold_fill_es();
    while (held.size() > 0) free_one();
    for (int n = 0; n < 200; n++) begin
      hold_fill_es();
      while (held.size() > 0) free_one();
      tick();
    end
    watch_valid = 1'b0;
    grants.delete();
    works.delete();
    wait_idle(what, 2000);
  endtask

  // Clean hits at S2 take each entry as it frees while a miss's GrantData waits: the fill
  // side's turn comes after one pipe take, so the fill gets the second freed entry
  task automatic test_gack_hits_vs_fill();
    localparam int unsigned ROUNDS = 2 * FILLQ + 2;
    mshr_id_t pid;
    line_t fill_line;
    line_t hit_line;
    int frees = 0;
    int pipe_takes = 0;
    int frees_at_grant = -1;
    e_delay = 1000000;  // every E is sent by the test
    grants.delete();
    works.delete();
    fill_table_with_hits(30);
    fill_line = line_in_set(31, 300);
    watch_client = 1;
    watch_source = 9;
    watch_seen = 1'b0;
    watch_valid = 1'b1;
    plain_miss(fill_line, 9, 1);
    tick(MEM_LAT + BEATS + 10);  // the fill's beats are in: it asks for an entry
    check(!watch_seen, "hits vs fill: the fill waits while the table is full");
    hit_line = line_in_set(32, 400);
    hit_ready(hit_line, 10, pid);
    for (int r = 0; r < ROUNDS && !watch_seen; r++) begin
      free_one();
      frees++;
      for (int n = 0; n < 6; n++) begin
        if (watch_seen) break;
        if (pipe.gack_avail) begin
          hit_grant(pid, hit_line);
          pipe_takes++;
          hit_line = line_in_set(32, 401 + r);
          hit_ready(hit_line, 10, pid);
          break;
        end
        tick();
      end
      tick(2);
      if (watch_seen && frees_at_grant < 0) frees_at_grant = frees;
    end
    check(pipe_takes >= 1, "hits vs fill: a hit took a freed entry while the fill waited");
    check(watch_seen && frees_at_grant <= 2,
          "hits vs fill: the fill's grant-ack entry within 2 freed entries");
    $display("  hits vs fill: %0d entries freed, %0d pipe takes, fill served %0d", frees,
             pipe_takes, watch_seen);
    // the held hit op gets its entry once one frees
    for (int n = 0; n < 400 && !pipe.gack_avail; n++) begin
      if (held.size() > 0) free_one();
      else begin
        hold_fill_es();
        tick();
      end
    end
    check(pipe.gack_avail, "hits vs fill: an entry for the held hit");
    if (pipe.gack_avail) hit_grant(pid, hit_line);
    release_all("hits vs fill");
  endtask

  // A higher fill entry waits while the lowest one is refilled by a new miss before each
  // entry frees: round-robin serves the higher entry at the second freed entry
  task automatic test_gack_fill_order();
    localparam int unsigned ROUNDS = 2 * FILLQ + 2;
    int frees = 0;
    int frees_at_grant = -1;
    bit refill_lower = 1'b0;
    int refills = 0;
    e_delay = 1000000;
    grants.delete();
    works.delete();
    fill_slot_of.delete();
    fill_table_with_hits(40);
    plain_miss(line_in_set(41, 500), 0, 1);  // A: the lowest entry
    tick(4);
    watch_client = 1;
    watch_source = 1;
    watch_seen   = 1'b0;
    watch_valid  = 1'b1;
    plain_miss(line_in_set(42, 501), 1, 1);  // B: the next entry, watched
    tick(MEM_LAT + BEATS + 10);
    check(!watch_seen, "fill order: B waits while the table is full");
    for (int r = 0; r < ROUNDS && !watch_seen; r++) begin
      int grants_before;
      bit ok;
      grants_before = grants.size();
      free_one();
      frees++;
      // one fill entry takes it; if not B, that entry's line is written and a new miss
      // lands in the entry it leaves before the next entry frees
      wait_grants(grants_before + 1, 100, ok);
      tick(2);
      if (watch_seen) break;
      tick(3 * BEATS + 10);  // D done, FILL written, the entry freed
      plain_miss(line_in_set(43 + r % 4, 510 + r), source_t'(2 + r % 8), 1);
      refills++;
      tick(MEM_LAT + BEATS + 10);
    end
    if (watch_seen) frees_at_grant = frees;
    check(watch_seen && frees_at_grant <= 2,
          "fill order: B's grant-ack entry within 2 freed entries");
    $display("  fill order: %0d entries freed, %0d refills, B served %0d", frees, refills,
             watch_seen);
    release_all("fill order");
    // the refills went to an entry below B's, so lowest-first would have served them first
    refill_lower = fill_slot_of.exists(1);
    foreach (fill_slot_of[s]) begin
      if (s >= 2 && fill_slot_of[s] > fill_slot_of[1]) refill_lower = 1'b0;
    end
    if (!refill_lower && refills > 0)
      foreach (fill_slot_of[s]) $display("  source %0d: fill entry %0d", s, fill_slot_of[s]);
    // A waited beside B in a lower entry, and each refill (the round-robin pointer may serve B
    // before any is needed) went below B: lowest-first would serve them all before B
    check(fill_slot_of.exists(0) && fill_slot_of.exists(1) && fill_slot_of[0] < fill_slot_of[1],
          "fill order: A's entry below B's");
    check(refills == 0 || refill_lower, "fill order: each refill took an entry below B's");
  endtask

  // A clean hit that found the table full retries; each round one entry frees while fill
  // entries wait, and a new miss keeps one waiting. The woken replay must get an entry within
  // two freed entries (one fill grant per pipe take while its replay is due), not lose each
  // one to the fill side
  task automatic test_gack_retry_vs_fill();
    localparam int unsigned ROUNDS = 2 * FILLQ + 2;
    mshr_id_t rid;
    line_t hit_line;
    cam_result_t cr;
    outcome_t o;
    gack_id_t gack;
    work_t w;
    bit ok;
    int served_round = -1;
    int retries = 0;
    e_delay = 1000000;
    grants.delete();
    works.delete();
    fill_table_with_hits(50);
    plain_miss(line_in_set(51, 600), 1, 1);
    plain_miss(line_in_set(52, 601), 2, 1);
    tick(MEM_LAT + BEATS + 10);
    hit_line = line_in_set(53, 700);
    alloc(make_req(REQ_ACQUIRE_S, 0, 10, hit_line), rid);
    cam(hit_line, 1'b0, rid, cr);
    check(!pipe.gack_avail, "retry vs fill: table full at the hit's S2");
    o = '0;
    o.mshr = rid;
    o.kind = OUT_RETRY;
    o.line = hit_line;
    o.way = way_t'(2);
    outcome(o, 1'b0, '0, gack);
    for (int r = 0; r < ROUNDS && served_round < 0; r++) begin
      free_one();
      wait_for_work(WORK_REPLAY, 200, w, ok);
      check(ok && (w.mshr == rid), "retry vs fill: the retried hit replays after an E");
      cam(hit_line, 1'b1, rid, cr);  // S1; S2 next
      if (pipe.gack_avail) begin
        hit_grant(rid, hit_line);
        served_round = r;
      end else begin
        retries++;
        outcome(o, 1'b0, '0, gack);
      end
      $display("  [%0d] round %0d: fills granted so far %0d, hit retries %0d", cycle, r,
               grants.size(), retries);
      plain_miss(line_in_set(54 + r % 4, 800 + r), source_t'(3 + r % 8), 1);
      tick(MEM_LAT + BEATS + 10);
    end
    check(served_round >= 0, "retry vs fill: the retried hit gets an entry within the rounds");
    check(served_round >= 0 && served_round <= 1,
          "retry vs fill: the retried hit's entry within 2 freed entries");
    $display("  retry vs fill: served at round %0d after %0d retries", served_round, retries);
    release_all("retry vs fill");
  endtask

  // Two entries free in consecutive cycles while a retry waiter and two fill entries wait:
  // the woken replay takes one at its S2 and a fill entry the other after it, none left idle
  task automatic test_gack_retry_two_freed();
    mshr_id_t rid;
    line_t hit_line;
    cam_result_t cr;
    outcome_t o;
    gack_id_t gack;
    work_t w;
    bit ok;
    e_delay = 1000000;
    grants.delete();
    works.delete();
    fill_table_with_hits(60);
    plain_miss(line_in_set(61, 900), 1, 1);
    plain_miss(line_in_set(62, 901), 2, 1);
    tick(MEM_LAT + BEATS + 10);
    hit_line = line_in_set(63, 902);
    alloc(make_req(REQ_ACQUIRE_S, 0, 10, hit_line), rid);
    cam(hit_line, 1'b0, rid, cr);
    check(!pipe.gack_avail, "two freed: table full at the hit's S2");
    o = '0;
    o.mshr = rid;
    o.kind = OUT_RETRY;
    o.line = hit_line;
    o.way = way_t'(2);
    outcome(o, 1'b0, '0, gack);
    free_one();
    free_one();
    wait_for_work(WORK_REPLAY, 200, w, ok);
    check(ok && (w.mshr == rid), "two freed: the retried hit replays");
    cam(hit_line, 1'b1, rid, cr);
    check(pipe.gack_avail, "two freed: an entry for the replay at S2");
    if (pipe.gack_avail) hit_grant(rid, hit_line);
    else outcome(o, 1'b0, '0, gack);
    wait_grants(1, 20, ok);
    check(ok, "two freed: a fill entry takes the other freed entry after the replay");
    $display("  two freed: fill grants %0d", grants.size());
    release_all("two freed");
  endtask

  // Three retry waiters, three entries freed in a row: each waiter keeps one, all three are woken
  // before any replay reaches S2 (oldest first), a fresh hit meanwhile finds none free for it,
  // and each replay finds its entry
  task automatic test_gack_retry_burst();
    mshr_id_t rid[3];
    mshr_id_t fresh_id;
    line_t hit_line[3];
    line_t fresh_line;
    work_t replay[3];
    cam_result_t cr;
    outcome_t o;
    gack_id_t gack;
    bit ok;
    e_delay = 1000000;
    grants.delete();
    works.delete();
    fill_table_with_hits(90);
    for (int k = 0; k < 3; k++) begin
      hit_line[k] = line_in_set(91 + k, 1200 + k);
      alloc(make_req(REQ_ACQUIRE_S, 0, source_t'(10 + k), hit_line[k]), rid[k]);
      cam(hit_line[k], 1'b0, rid[k], cr);
      check(!pipe.gack_avail, "burst: table full at the hit's S2");
      o = '0;
      o.mshr = rid[k];
      o.kind = OUT_RETRY;
      o.line = hit_line[k];
      o.way = way_t'(2);
      outcome(o, 1'b0, '0, gack);
    end
    for (int k = 0; k < 3; k++) free_one();
    for (int k = 0; k < 3; k++) begin
      wait_for_work(WORK_REPLAY, 40, replay[k], ok);
      check(ok, $sformatf("burst: waiter %0d woken before any replay's S2", k));
    end
    check((replay[0].mshr == rid[0]) && (replay[1].mshr == rid[1]) && (replay[2].mshr == rid[2]),
          "burst: woken oldest first");
    // a fresh hit while the three freed entries are kept
    fresh_line = line_in_set(95, 1210);
    alloc(make_req(REQ_ACQUIRE_S, 0, source_t'(14), fresh_line), fresh_id);
    cam(fresh_line, 1'b0, fresh_id, cr);
    check(!pipe.gack_avail, "burst: a fresh hit takes no kept entry");
    o = '0;
    o.mshr = fresh_id;
    o.kind = OUT_DONE;
    o.line = fresh_line;
    outcome(o, 1'b0, '0, gack);
    for (int k = 0; k < 3; k++) begin
      cam(hit_line[k], 1'b1, rid[k], cr);
      check(pipe.gack_avail, $sformatf("burst: waiter %0d finds its entry at S2", k));
      hit_grant(rid[k], hit_line[k]);
    end
    release_all("burst");
  endtask

  // Two retry waiters and two fill entries; entries free two at once, then one a round. While
  // a replay is due fill grants and pipe takes alternate: each waiter within three freed entries
  task automatic test_gack_retry_two_waiters();
    localparam int unsigned ROUNDS = 2 * FILLQ + 2;
    mshr_id_t rid[2];
    line_t hit_line[2];
    outcome_t o[2];
    int served_at[2];
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    int frees = 0;
    e_delay = 1000000;
    grants.delete();
    works.delete();
    fill_table_with_hits(70);
    plain_miss(line_in_set(71, 1000), 1, 1);
    plain_miss(line_in_set(72, 1001), 2, 1);
    tick(MEM_LAT + BEATS + 10);
    for (int k = 0; k < 2; k++) begin
      hit_line[k]  = line_in_set(73 + k, 1002 + k);
      served_at[k] = -1;
      alloc(make_req(REQ_ACQUIRE_S, 0, source_t'(10 + k), hit_line[k]), rid[k]);
      cam(hit_line[k], 1'b0, rid[k], cr);
      check(!pipe.gack_avail, "two waiters: table full at the hit's S2");
      o[k] = '0;
      o[k].mshr = rid[k];
      o[k].kind = OUT_RETRY;
      o[k].line = hit_line[k];
      o[k].way = way_t'(2);
      outcome(o[k], 1'b0, '0, gack);
    end
    free_one();
    free_one();
    frees = 2;
    for (int r = 0; r < ROUNDS && (served_at[0] < 0 || served_at[1] < 0); r++) begin
      if (r > 0) begin
        free_one();
        frees++;
      end
      // replays in wake order, each through S1 and S2
      for (int n = 0; n < 2; n++) begin
        wait_for_work(WORK_REPLAY, (n == 0) ? 200 : 10, w, ok);
        if (!ok) break;
        for (int k = 0; k < 2; k++) begin
          if (w.mshr == rid[k] && served_at[k] < 0) begin
            cam(hit_line[k], 1'b1, rid[k], cr);
            if (pipe.gack_avail) begin
              hit_grant(rid[k], hit_line[k]);
              served_at[k] = frees;
            end else begin
              outcome(o[k], 1'b0, '0, gack);
            end
          end
        end
      end
      plain_miss(line_in_set(75 + r % 4, 1100 + r), source_t'(3 + r % 8), 1);
      tick(MEM_LAT + BEATS + 10);
    end
    $display("  two waiters: served after %0d and %0d freed entries, %0d fill grants",
             served_at[0], served_at[1], grants.size());
    check(served_at[0] > 0 && served_at[0] <= 3, "two waiters: the first within 3 freed entries");
    check(served_at[1] > 0 && served_at[1] <= 3, "two waiters: the second within 3 freed entries");
    release_all("two waiters");
  endtask

  // ---------------------------------------------------------------------------
  // Frees around an allocation's S1 (architecture, pipe <-> MSHR unit: the cam shows the
  // holders as of the previous cycle's end). A clean hit's grant-ack entry holds way 1 of a
  // set; its E is swept from 4 cycles after a new op's S1 to 4 before. An E in the op's S0 is
  // flagged in its S1 from the incoming request's line (the wake unit's line bypass). Offsets
  // are taken from the ports.
  // ---------------------------------------------------------------------------
  typedef struct {
    mshr_id_t mshr;
    int unsigned at;
  } replay_seen_t;
  replay_seen_t replays_seen[$];
  int unsigned alloc_seen_at = 0;
  bit e_watch = 1'b0;
  gack_id_t e_watch_entry;
  bit e_watch_seen;
  int unsigned e_watch_at;
  always @(posedge clk) begin
    if (rst_n) begin
      if (pipe.alloc_valid) alloc_seen_at = cycle;
      if (e_watch && e_in.valid && e_in.entry == e_watch_entry && !e_watch_seen) begin
        e_watch_seen = 1'b1;
        e_watch_at   = cycle;
      end
      if (pipe.work_valid && pipe.work_ready && pipe.work.kind == WORK_REPLAY)
        replays_seen.push_back('{mshr: pipe.work.mshr, at: cycle});
    end
  end

  function automatic string at_s1(input int offset);
    return (offset == 0) ? "S1" :
        $sformatf("S1%s%0d", (offset > 0) ? "+" : "-", (offset > 0) ? offset : -offset);
  endfunction

  function automatic int replays_of(input mshr_id_t id);
    int n;
    n = 0;
    foreach (replays_seen[r]) if (replays_seen[r].mshr == id) n++;
    return n;
  endfunction

  // a clean hit of way 1 whose E the test sends `e_after' cycles from the next one; returns
  // `delay' cycles later
  task automatic hit_with_timed_e(input line_t line, input source_t source, input int e_after,
                                  input int delay);
    mshr_id_t id;
    cam_result_t cr;
    outcome_t o;
    gack_id_t entry;
    e_msg_t e;
    alloc(make_req(REQ_ACQUIRE_S, 0, source, line), id);
    cam(line, 1'b0, id, cr);
    o = '0;
    o.mshr = id;
    o.kind = OUT_DONE;
    o.line = line;
    o.way = 1;
    outcome(o, 1'b1, 0, entry);
    tick(2);
    e.client = 0;
    e.entry = entry;
    e.due = cycle + e_after;
    e_watch_entry = entry;
    e_watch_seen = 1'b0;
    e_watch = 1'b1;
    e_queue.push_back(e);
    tick(delay);
  endtask

  task automatic wait_watched_e(input string what);
    for (int n = 0; n < 50 && !e_watch_seen; n++) tick();
    check(e_watch_seen, {what, ": the holder's E taken"});
  endtask

  task automatic wait_replay(input mshr_id_t id, input int limit, output bit ok);
    ok = 1'b0;
    for (int n = 0; n < limit && !ok; n++) begin
      foreach (works[i]) begin
        if (works[i].kind == WORK_REPLAY && works[i].mshr == id) begin
          works.delete(i);
          ok = 1'b1;
          break;
        end
      end
      if (!ok) tick();
    end
  endtask

  // A miss whose only candidate way (way 1, as under a one-way partition mask) the entry holds
  // parks on the set if and only if the cam showed the entry; parked, it replays once after
  // the E, finds the way free and misses; not parked, it never replays
  task automatic free_near_s1_set(input int delay, output int offset);
    line_t holder_line;
    line_t miss_line;
    mshr_id_t id;
    cam_result_t cr;
    outcome_t o;
    gack_id_t unused_entry;
    bit locked_expected;
    bit parked;
    bit ok;
    int unsigned s1;
    int replays;
    string what;
    holder_line = line_in_set(90 + delay, 600 + delay);
    miss_line   = line_in_set(90 + delay, 620 + delay);
    replays_seen.delete();
    works.delete();
    hit_with_timed_e(holder_line, 20, 5, delay);
    alloc(make_req(REQ_ACQUIRE_S, 1, 21, miss_line), id);
    s1 = alloc_seen_at + 1;
    cam(miss_line, 1'b0, id, cr);
    parked = cr.set_locked_ways[1];
    // S2 the next cycle: park on the set, or miss into the way
    o = parked ? '0 : miss_out(id, miss_line, 1, MESI_E);
    if (parked) begin
      o.mshr = id;
      o.kind = OUT_PARK_SET;
      o.line = miss_line;
    end
    outcome(o, 1'b0, '0, unused_entry);
    wait_watched_e("set free near S1");
    offset = int'(e_watch_at) - int'(s1);
    what = {"set free near S1, E at ", at_s1(offset)};
    locked_expected = (e_watch_at >= s1);
    check(parked == locked_expected, {what, ": cam shows the entry unless its E came before S1"});
    if (parked) begin
      wait_replay(id, 40, ok);
      check(ok, {what, ": the set waiter replays after the free (not lost)"});
      if (ok) begin
        check(replays_seen.size() > 0 && replays_seen[0].at > e_watch_at, {
              what, ": the replay follows the E"});
        cam(miss_line, 1'b1, id, cr);
        check(!cr.set_locked_ways[1] && !cr.line_locked, {what, ": the replay finds the way free"});
        outcome(miss_out(id, miss_line, 1, MESI_E), 1'b0, '0, unused_entry);
      end
    end
    wait_idle(what);
    e_watch = 1'b0;
    replays = replays_of(id);
    check(replays == (parked ? 1 : 0), $sformatf("%s: %0d replays, one per park", what, replays));
    $display("  %s: parked %0d, replays %0d", what, parked, replays);
    grants.delete();
    works.delete();
  endtask

  // The entry's line has an older waiter W parked behind it, and a new acquire X of the line
  // parks behind W. W replays once and is granted first; X is granted after W's entry frees,
  // and replays at least once and at most once per free of the line from its S0 on
  task automatic free_near_s1_line(input int delay, output int offset);
    line_t line;
    mshr_id_t w_id;
    mshr_id_t x_id;
    cam_result_t cr;
    outcome_t o;
    gack_id_t entry;
    mshr_id_t granted[$];
    int unsigned w_e_due;
    int unsigned x_granted_at;
    int unsigned s0;
    int unsigned s1;
    int frees_for_x;
    int w_replays;
    int x_replays;
    bit x_locked;
    string what;
    line = line_in_set(100 + delay, 640 + delay);
    replays_seen.delete();
    works.delete();
    hit_with_timed_e(line, 24, 8, 0);  // E at X's S1 + 4 - delay
    alloc(make_req(REQ_ACQUIRE_S, 1, 25, line), w_id);
    cam(line, 1'b0, w_id, cr);
    check(cr.line_locked, "line free near S1: W finds the line locked");
    o = '0;
    o.mshr = w_id;
    o.kind = OUT_PARK;
    o.line = line;
    outcome(o, 1'b0, '0, entry);
    tick(delay);
    alloc(make_req(REQ_ACQUIRE_S, 0, 26, line), x_id);
    s0 = alloc_seen_at;
    s1 = s0 + 1;
    cam(line, 1'b0, x_id, cr);
    x_locked = cr.line_locked;
    o.mshr   = x_id;
    outcome(o, 1'b0, '0, entry);  // S2 the next cycle: parks behind W
    wait_watched_e("line free near S1");
    offset = int'(e_watch_at) - int'(s1);
    what   = {"line free near S1, E at ", at_s1(offset)};
    check(x_locked, {what, ": X finds the line locked (W waits on it)"});
    // the bench's pipe serves replays in S0 order: locked parks again, free is a clean hit
    w_e_due = 0;
    x_granted_at = 0;
    for (int n = 0; n < 400 && granted.size() < 2; n++) begin
      bit found;
      work_t w;
      found = 1'b0;
      foreach (works[i]) begin
        if (works[i].kind == WORK_REPLAY && (works[i].mshr == w_id || works[i].mshr == x_id)) begin
          w = works[i];
          works.delete(i);
          found = 1'b1;
          break;
        end
      end
      if (!found) begin
        tick();
        continue;
      end
      cam(line, 1'b1, w.mshr, cr);
      o = '0;
      o.mshr = w.mshr;
      o.line = line;
      if (cr.line_locked) begin
        o.kind = OUT_PARK;
        outcome(o, 1'b0, '0, entry);
      end else begin
        e_msg_t e;
        o.kind = OUT_DONE;
        o.way  = 1;
        outcome(o, 1'b1, w.req.client, entry);
        granted.push_back(w.mshr);
        e.client = w.req.client;
        e.entry = entry;
        e.due = cycle + 10;
        if (w.mshr == w_id) w_e_due = e.due;
        else x_granted_at = cycle - 1;  // its S2 cycle
        e_queue.push_back(e);
      end
    end
    wait_idle(what);
    e_watch = 1'b0;
    check(granted.size() == 2 && granted[0] == w_id && granted[1] == x_id, {
          what, ": W granted, then X (order kept, none lost)"});
    check(x_granted_at > w_e_due, {what, ": X granted after W's E"});
    w_replays   = replays_of(w_id);
    x_replays   = replays_of(x_id);
    frees_for_x = (e_watch_at >= s0) ? 2 : 1;
    check(w_replays == 1, $sformatf("%s: W replays %0d times, once", what, w_replays));
    check(x_replays >= 1 && x_replays <= frees_for_x, $sformatf(
          "%s: X replays %0d times, 1 to %0d", what, x_replays, frees_for_x));
    $display("  %s: W replays %0d, X replays %0d", what, w_replays, x_replays);
    grants.delete();
    works.delete();
  endtask

  // ---------------------------------------------------------------------------
  // waiter order by arrival at the line (interface specification, H4), not by allocation
  // ---------------------------------------------------------------------------
  function automatic outcome_t out_of(input mshr_id_t id, input outcome_e kind, input line_t line,
                                      input way_t way = '0);
    outcome_t o;
    o = '0;
    o.mshr = id;
    o.kind = kind;
    o.line = line;
    o.way = way;
    return o;
  endfunction

  function automatic req_t setway_req(input req_kind_e kind, input int set, input way_t way);
    req_t r;
    r = make_req(kind, 0, 0, line_in_set(set, 0));  // by set/way: the line carries the set
    r.cmo_by_way = 1'b1;
    r.way = way;
    return r;
  endfunction

  // takes the next replay of MSHR id from the work port
  task automatic wait_replay_of(input mshr_id_t id, input int limit, output work_t found,
                                output bit ok);
    ok = 1'b0;
    for (int n = 0; n < limit && !ok; n++) begin
      foreach (works[w]) begin
        if (works[w].kind == WORK_REPLAY && works[w].mshr == id) begin
          found = works[w];
          works.delete(w);
          ok = 1'b1;
          break;
        end
      end
      if (!ok) tick();
    end
  endtask

  function automatic bit replay_waiting(input mshr_id_t id);
    foreach (works[w]) if (works[w].kind == WORK_REPLAY && works[w].mshr == id) return 1'b1;
    return 1'b0;
  endfunction

  // a set waiter is woken by an op of its set that ends: a clean by address of an absent line
  task automatic end_op_in_set(input line_t line);
    mshr_id_t id;
    cam_result_t cr;
    gack_id_t gack;
    alloc(make_req(REQ_CMO_CLEAN, 0, 0, line), id);
    cam(line, 1'b0, id, cr);
    outcome(out_of(id, OUT_DONE, line), 1'b0, '0, gack);
  endtask

  // An Atomic misses into way 0 while a set/way flush of that way, allocated before it, waits
  // on the set. Between the Atomic's FILL pass and its read-modify-write replay the flush
  // replays and parks on the Atomic's line (the way is held and valid). The flush arrived at the
  // line last: the Atomic's replay must find the line free of it (architecture, AMO: its MSHR
  // holds its line and way through the fill), so the line is read from memory once, and the
  // flush replays after the Atomic is done.
  task automatic test_setway_behind_atomic();
    mshr_id_t holder_id;
    mshr_id_t cmo_id;
    mshr_id_t amo_id;
    mshr_id_t other_id;
    cam_result_t cr;
    gack_id_t gack;
    gack_id_t holder_gack;
    work_t w;
    bit ok;
    bit cmo_first;
    line_t amo_line;
    line_t old_line;
    int unsigned reads0;
    amo_line = line_in_set(19, 60);
    old_line = line_in_set(19, 61);
    // a hit's open grant holds way 0 of the set
    alloc(make_req(REQ_ACQUIRE_S, 0, 4, old_line), holder_id);
    cam(old_line, 1'b0, holder_id, cr);
    outcome(out_of(holder_id, OUT_DONE, old_line, 0), 1'b1, 0, holder_gack);
    // the flush finds its way held (scripted as the pipe's answer for a way held by a
    // holder that may bring a line): it waits on the set
    alloc(setway_req(REQ_CMO_FLUSH, 19, 0), cmo_id);
    cam(line_in_set(19, 0), 1'b0, cmo_id, cr);
    check(cr.set_locked_ways[0], "setway/atomic: way 0 held by the open grant");
    outcome(out_of(cmo_id, OUT_PARK_WAY, line_in_set(19, 0)), 1'b0, '0, gack);
    // the grant's E frees way 0; the Atomic, allocated after the flush, takes it first
    alloc(make_req(REQ_ATOMIC, 0, 9, amo_line), amo_id);
    send_e(0, holder_gack);
    tick(3);
    cam(amo_line, 1'b0, amo_id, cr);
    check(!cr.line_locked && !cr.set_locked_ways[0], "setway/atomic: line and way 0 free");
    reads0 = reads_seen;
    outcome(miss_out(amo_id, amo_line, 0, MESI_M), 1'b0, '0, gack);  // clean victim dropped
    // the flush, woken by the E, meets the miss in its way and waits on the set again
    wait_replay_of(cmo_id, 50, w, ok);
    check(ok, "setway/atomic: flush replays after the E");
    cam(line_in_set(19, 0), 1'b1, cmo_id, cr);
    check(cr.set_locked_ways[0], "setway/atomic: way 0 held by the Atomic's miss");
    outcome(out_of(cmo_id, OUT_PARK_WAY, line_in_set(19, 0)), 1'b0, '0, gack);
    // another op of the set (a clean by address of an absent line) ends as the FILL pass
    // starts: the flush replays after the pass and before the Atomic's read-modify-write
    alloc(make_req(REQ_CMO_CLEAN, 0, 0, line_in_set(19, 62)), other_id);
    cam(line_in_set(19, 62), 1'b0, other_id, cr);
    wait_for_work(WORK_FILL, 100, w, ok);
    check(ok && w.line == amo_line && w.way == 0, "setway/atomic: FILL pass into way 0");
    outcome(out_of(other_id, OUT_DONE, line_in_set(19, 62)), 1'b0, '0, gack);
    wait_replay_of(cmo_id, 50, w, ok);
    check(ok, "setway/atomic: flush replays after the FILL pass");
    cmo_first = !replay_waiting(amo_id);
    check(cmo_first, "setway/atomic: case formed (flush replays before the Atomic's)");
    cam(line_in_set(19, 0), 1'b1, cmo_id, cr);
    check(cr.set_locked_ways[0], "setway/atomic: way 0 still held by the Atomic");
    outcome(out_of(cmo_id, OUT_PARK, amo_line), 1'b0, '0, gack);  // held valid way: its line
    wait_replay_of(amo_id, 100, w, ok);
    check(ok && w.req.kind == REQ_ATOMIC, "setway/atomic: Atomic replays after its fill");
    cam(amo_line, 1'b1, amo_id, cr);
    check(!cr.line_locked, "setway/atomic: the Atomic's replay goes ahead of the flush");
    check(cr.line_waiters, "setway/atomic: the flush waits on the line");
    tick(2);
    check(!replay_waiting(cmo_id), "setway/atomic: flush still waits");
    // the read-modify-write: AtomicAck from the pipe, the MSHR frees and wakes the flush
    outcome(out_of(amo_id, OUT_DONE, amo_line, 0), 1'b0, '0, gack);
    check(reads_seen == reads0 + 1, $sformatf(
          "setway/atomic: %0d memory reads of the line, one", reads_seen - reads0));
    wait_replay_of(cmo_id, 50, w, ok);
    check(ok, "setway/atomic: flush replays once the Atomic is done");
    cam(amo_line, 1'b1, cmo_id, cr);
    check(!cr.line_locked && !cr.set_locked_ways[0],
          "setway/atomic: flush finds line and way free");
    outcome(out_of(cmo_id, OUT_DONE, amo_line, 0), 1'b0, '0, gack);
    wait_idle("setway/atomic");
  endtask

  // An AcquireM hit that sent its probes holds its line; a set/way clean of its way, allocated
  // before it, replays meanwhile and parks on the line. The AcquireM's replay after the last
  // ProbeAck must find the line free of the clean (no second round of probes).
  task automatic test_setway_behind_probe();
    mshr_id_t cmo_id;
    mshr_id_t acq_id;
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    line_t line;
    outcome_t o;
    client_t owner;
    line  = line_in_set(21, 70);
    owner = client_t'(CLIENTS - 1);
    // the clean waits on the set, as behind a holder of its way
    alloc(setway_req(REQ_CMO_CLEAN, 21, 1), cmo_id);
    cam(line_in_set(21, 0), 1'b0, cmo_id, cr);
    outcome(out_of(cmo_id, OUT_PARK_WAY, line_in_set(21, 0)), 1'b0, '0, gack);
    alloc(make_req(REQ_ACQUIRE_M, 0, 5, line), acq_id);
    cam(line, 1'b0, acq_id, cr);
    check(!cr.line_locked, "setway/probe: line free");
    o = out_of(acq_id, OUT_PROBE, line, 1);
    o.probe_op = B_PROBE_I;
    o.probe_mask = client_mask_t'(1) << owner;
    outcome(o, 1'b0, '0, gack);
    end_op_in_set(line_in_set(21, 71));
    wait_replay_of(cmo_id, 50, w, ok);
    check(ok, "setway/probe: clean replays");
    cam(line_in_set(21, 0), 1'b1, cmo_id, cr);
    check(cr.set_locked_ways[1], "setway/probe: way 1 held by the AcquireM");
    outcome(out_of(cmo_id, OUT_PARK, line), 1'b0, '0, gack);
    probe_ack(acq_id, owner);
    wait_replay_of(acq_id, 50, w, ok);
    check(ok, "setway/probe: AcquireM replays after the ProbeAck");
    cam(line, 1'b1, acq_id, cr);
    check(!cr.line_locked, "setway/probe: the AcquireM's replay goes ahead of the clean");
    outcome(out_of(acq_id, OUT_DONE, line, 1), 1'b1, 0, gack);
    tick(2);
    send_e(0, gack);
    wait_replay_of(cmo_id, 50, w, ok);
    check(ok, "setway/probe: clean replays once the grant is acknowledged");
    cam(line, 1'b1, cmo_id, cr);
    check(!cr.line_locked, "setway/probe: clean finds the line free");
    outcome(out_of(cmo_id, OUT_DONE, line, 1), 1'b0, '0, gack);
    wait_idle("setway/probe");
  endtask

  // Line waiters wake in the order they parked on the line: a set/way op allocated first that
  // goes on by address (OUT_RELINE) and parks on the line after an AcquireS that parked there
  // is woken after it
  task automatic test_wake_by_arrival();
    mshr_id_t relined_id;
    mshr_id_t holder_id;
    mshr_id_t waiter_id;
    cam_result_t cr;
    gack_id_t gack;
    work_t w;
    bit ok;
    line_t line;
    outcome_t o;
    client_t owner;
    line  = line_in_set(23, 80);
    owner = client_t'(CLIENTS - 1);
    alloc(setway_req(REQ_CMO_FLUSH, 23, 2), relined_id);
    cam(line_in_set(23, 0), 1'b0, relined_id, cr);
    outcome(out_of(relined_id, OUT_RELINE, line, 2), 1'b0, '0, gack);
    // an AcquireM hit probes the owner and holds the line; an AcquireS parks behind it
    alloc(make_req(REQ_ACQUIRE_M, 0, 6, line), holder_id);
    cam(line, 1'b0, holder_id, cr);
    o = out_of(holder_id, OUT_PROBE, line, 2);
    o.probe_op = B_PROBE_I;
    o.probe_mask = client_mask_t'(1) << owner;
    outcome(o, 1'b0, '0, gack);
    alloc(make_req(REQ_ACQUIRE_S, 0, 7, line), waiter_id);
    cam(line, 1'b0, waiter_id, cr);
    check(cr.line_locked, "wake by arrival: AcquireS finds the line held");
    outcome(out_of(waiter_id, OUT_PARK, line), 1'b0, '0, gack);
    // the relined op replays by address and parks behind both
    wait_replay_of(relined_id, 50, w, ok);
    check(ok && w.req.line == line && !w.req.cmo_by_way, "wake by arrival: relined op replays");
    cam(line, 1'b1, relined_id, cr);
    check(cr.line_locked, "wake by arrival: relined op finds the line held and waited on");
    outcome(out_of(relined_id, OUT_PARK, line), 1'b0, '0, gack);
    probe_ack(holder_id, owner);
    wait_replay_of(holder_id, 50, w, ok);
    check(ok, "wake by arrival: AcquireM replays after the ProbeAck");
    cam(line, 1'b1, holder_id, cr);
    outcome(out_of(holder_id, OUT_DONE, line, 2), 1'b1, 0, gack);
    tick(2);
    send_e(0, gack);
    wait_replay_of(waiter_id, 50, w, ok);
    check(ok, "wake by arrival: the AcquireS, first to park, is woken first");
    check(!replay_waiting(relined_id), "wake by arrival: the relined op still waits");
    cam(line, 1'b1, waiter_id, cr);
    check(!cr.line_locked, "wake by arrival: the AcquireS finds the line free");
    outcome(out_of(waiter_id, OUT_DONE, line, 2), 1'b1, 0, gack);
    tick(2);
    send_e(0, gack);
    wait_replay_of(relined_id, 50, w, ok);
    check(ok, "wake by arrival: the relined op is woken next");
    cam(line, 1'b1, relined_id, cr);
    check(!cr.line_locked, "wake by arrival: the relined op finds the line free");
    outcome(out_of(relined_id, OUT_DONE, line, 2), 1'b0, '0, gack);
    wait_idle("wake by arrival");
  endtask

  task automatic test_free_near_alloc_s1();
    bit set_offsets [int];
    bit line_offsets[int];
    for (int delay = 0; delay <= 8; delay++) begin
      int offset;
      free_near_s1_set(delay, offset);
      set_offsets[offset] = 1'b1;
      free_near_s1_line(delay, offset);
      line_offsets[offset] = 1'b1;
    end
    for (int offset = -2; offset <= 2; offset++) begin
      check(set_offsets.exists(offset) && line_offsets.exists(offset), {
            "free near S1: the sweep met E at ", at_s1(offset)});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Way claims of parked waiters. The bench plays the pipe's S2 victim rule for acquires of
  // one set: the candidates are the ways of the request's partition that no holder locks and
  // no claim keeps (cam claimed_ways), the lowest one taken; with none the request waits on
  // the set (OUT_PARK_SET) claiming its partition, blocked if some way was unlocked. Which
  // waiter should get a freed way comes from the bench's own record of arrival order.
  // ---------------------------------------------------------------------------
  localparam int unsigned FREE_GAP = 48;  // cycles between the test's frees of held ways
  localparam int unsigned TAKE_SLACK = 16;  // freeing E to the S2 of the miss that takes the way
  localparam int unsigned WAKE_BOUND = 6;  // a claim's end to the blocked waiter's replay

  typedef struct {
    mshr_id_t id;
    client_t client;
    source_t source;
    line_t line;
    way_mask_t part;  // the ways its client may use
    bit parked;
    int unsigned arrival;  // order of its first park on the set
    int unsigned ahead;  // waiters of an overlapping partition parked before it and not served
    int unsigned frees_at_park;
    int unsigned parked_at;
    bit served;
    way_t way;
    int unsigned served_at;
    int unsigned blocked_parks;
  } set_waiter_t;

  typedef struct {
    way_t way;
    client_t client;
    gack_id_t entry;
    bit entry_known;  // a waiter's fill: known once its GrantData is in
    int waiter;  // -1: a clean hit set up by the test
  } way_holder_t;

  set_waiter_t waiters[$];
  way_holder_t way_holders[$];  // in the order they took their ways
  int take_log[$];  // waiter of each miss, in order
  way_t take_log_way[$];
  int unsigned arrivals;
  int unsigned way_frees;
  int unsigned last_free_at;
  bit check_wait_bound;
  bit hold_winner_e;  // a waiter that takes a way holds it until the test sends its E
  cam_result_t last_cam;
  outcome_t last_out;

  function automatic way_t lowest_way(input way_mask_t ways);
    for (int w = 0; w < WAYS; w++) if (ways[w]) return way_t'(w);
    return '0;
  endfunction

  function automatic int new_waiter(input client_t client, input line_t line,
                                    input way_mask_t part);
    set_waiter_t r;
    r.id = '0;
    r.parked = 1'b0;
    r.arrival = 0;
    r.ahead = 0;
    r.frees_at_park = 0;
    r.parked_at = 0;
    r.served = 1'b0;
    r.way = '0;
    r.served_at = 0;
    r.blocked_parks = 0;
    r.client = client;
    r.source = source_t'(waiters.size());
    r.line = line;
    r.part = part;
    waiters.push_back(r);
    return waiters.size() - 1;
  endfunction

  function automatic int waiter_of(input mshr_id_t id);
    foreach (waiters[k]) if (!waiters[k].served && waiters[k].id == id) return k;
    return -1;
  endfunction

  // the first waiter by arrival that waits and may take the way (-1: none)
  function automatic int first_waiter_for(input way_t way);
    int pick;
    pick = -1;
    foreach (waiters[k]) begin
      if (waiters[k].parked && !waiters[k].served && waiters[k].part[way] &&
          (pick < 0 || waiters[k].arrival < waiters[pick].arrival))
        pick = k;
    end
    return pick;
  endfunction

  task automatic waiter_alloc(input int idx);
    mshr_id_t id;
    alloc(make_req(REQ_ACQUIRE_S, waiters[idx].client, waiters[idx].source, waiters[idx].line), id);
    waiters[idx].id = id;
  endtask

  // S1 cam and S2 outcome of a waiter's request, new or replayed
  task automatic waiter_s1s2(input int idx, input bit is_replay);
    cam_result_t cr;
    outcome_t o;
    way_mask_t unlocked;
    way_mask_t candidates;
    gack_id_t unused_entry;
    cam(waiters[idx].line, is_replay, waiters[idx].id, cr);
    unlocked   = waiters[idx].part & ~cr.set_locked_ways;
    candidates = unlocked & ~cr.claimed_ways;
    if (candidates == '0) begin
      o = out_of(waiters[idx].id, OUT_PARK_SET, waiters[idx].line);
      o.claim_ways = waiters[idx].part;
      o.claim_blocked = (unlocked != '0);
      if (!waiters[idx].parked) begin
        waiters[idx].parked = 1'b1;
        waiters[idx].arrival = arrivals++;
        waiters[idx].parked_at = cycle;
        waiters[idx].frees_at_park = way_frees;
        foreach (waiters[q]) begin
          if (q != idx && waiters[q].parked && !waiters[q].served &&
              ((waiters[q].part & waiters[idx].part) != '0))
            waiters[idx].ahead++;
        end
      end
      if (o.claim_blocked) waiters[idx].blocked_parks++;
    end else begin
      way_t way;
      int   passed_over;
      way = lowest_way(candidates);
      // no waiter that may take the way arrived before this one
      passed_over = -1;
      foreach (waiters[q]) begin
        if (q != idx && waiters[q].parked && !waiters[q].served && waiters[q].part[way] &&
            (!waiters[idx].parked || waiters[q].arrival < waiters[idx].arrival))
          passed_over = q;
      end
      check(passed_over < 0, $sformatf(
            "way %0d to MSHR %0d (%s) though MSHR %0d, arrival %0d, waits for it",
            way,
            waiters[idx].id,
            waiters[idx].parked ? $sformatf(
                "arrival %0d", waiters[idx].arrival
            ) : "a new miss",
            (passed_over < 0) ? 0 : waiters[passed_over].id,
            (passed_over < 0) ? 0 : waiters[passed_over].arrival
            ));
      if (check_wait_bound && waiters[idx].parked) begin
        check(way_frees - waiters[idx].frees_at_park <= waiters[idx].ahead + 1, $sformatf(
              "MSHR %0d served at the %0d-th free after it parked, bound %0d (waiters ahead + 1)",
              waiters[idx].id,
              way_frees - waiters[idx].frees_at_park,
              waiters[idx].ahead + 1
              ));
        check(cycle - last_free_at <= TAKE_SLACK, $sformatf(
              "MSHR %0d takes way %0d %0d cycles after the free, bound %0d",
              waiters[idx].id,
              way,
              cycle - last_free_at,
              TAKE_SLACK
              ));
      end
      o = miss_out(waiters[idx].id, waiters[idx].line, way, MESI_E);
      waiters[idx].served = 1'b1;
      waiters[idx].way = way;
      waiters[idx].served_at = cycle;
      if (hold_winner_e) begin
        way_holders.push_back('{way: way, client: waiters[idx].client, entry: '0,
                              entry_known: 1'b0, waiter: idx});
      end
      take_log.push_back(idx);
      take_log_way.push_back(way);
    end
    last_cam = cr;
    last_out = o;
    outcome(o, 1'b0, '0, unused_entry);
  endtask

  // the pipe serves the waiters' replays as they come from the work port
  task automatic serve_waiters(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      int idx;
      idx = -1;
      foreach (works[w]) begin
        if (works[w].kind == WORK_REPLAY && waiter_of(works[w].mshr) >= 0) begin
          idx = waiter_of(works[w].mshr);
          works.delete(w);
          break;
        end
      end
      if (idx >= 0) waiter_s1s2(idx, 1'b1);
      else tick();
    end
  endtask

  // a clean hit of client 0 whose grant-ack entry holds its line and way until the test's E
  task automatic hold_way_with_hit(input int set, input int tag, input way_t way,
                                   output gack_id_t entry);
    mshr_id_t id;
    cam_result_t cr;
    line_t line;
    line = line_in_set(set, tag);
    alloc(make_req(REQ_ACQUIRE_S, 0, source_t'(way), line), id);
    cam(line, 1'b0, id, cr);
    check(!cr.line_locked && !cr.set_locked_ways[way], "holder: the hit finds line and way free");
    outcome(out_of(id, OUT_DONE, line, way), 1'b1, 0, entry);
  endtask

  // the same, freed by free_oldest_way in turn
  task automatic hold_way(input int set, input int tag, input way_t way);
    gack_id_t entry;
    hold_way_with_hit(set, tag, way, entry);
    way_holders.push_back('{way: way, client: 0, entry: entry, entry_known: 1'b1, waiter: -1});
  endtask

  // a waiter's fill grant: its GrantData checked, its E kept back for the test to send
  task automatic take_fill_e(input int h, output bit ok);
    int idx;
    idx = way_holders[h].waiter;
    ok  = way_holders[h].entry_known;
    for (int n = 0; n < 300 && !ok; n++) begin
      foreach (grants[g]) begin
        if (grants[g].hdr.client == waiters[idx].client &&
            grants[g].hdr.source == waiters[idx].source) begin
          check_grant(grants[g], waiters[idx].line, waiters[idx].client, waiters[idx].source,
                      MESI_E, "set waiter");
          way_holders[h].entry = gack_id_t'(grants[g].hdr.sink);
          way_holders[h].entry_known = 1'b1;
          grants.delete(g);
          ok = 1'b1;
          break;
        end
      end
      if (!ok) tick();
    end
    if (ok) begin
      for (int n = e_queue.size() - 1; n >= 0; n--) begin
        if (e_queue[n].client == way_holders[h].client && e_queue[n].entry == way_holders[h].entry)
          e_queue.delete(n);
      end
    end
  endtask

  task automatic free_oldest_way(output way_t way);
    bit ok;
    take_fill_e(0, ok);
    check(ok, "the way's holder got its grant, so its E can free the way");
    way = way_holders[0].way;
    if (ok) send_e(way_holders[0].client, way_holders[0].entry);
    void'(way_holders.pop_front());
    way_frees++;
    last_free_at = cycle;
  endtask

  // One way frees (the oldest holder's E); `offset' cycles later a new miss may arrive; the
  // waiters' replays are served for FREE_GAP cycles. taker: the waiter whose miss took the
  // freed way (-1: none); expected: the first waiter to arrive that may take it, else the new
  // miss if it may
  task automatic free_round(input bit new_miss, input client_t client, input way_mask_t part,
                            input int set, input int tag, input int offset, output int taker,
                            output int expected, output int arrived);
    way_t way;
    int   takes_before;
    takes_before = take_log.size();
    expected = first_waiter_for(way_holders[0].way);
    free_oldest_way(way);
    arrived = -1;
    tick(offset);
    if (new_miss) begin
      check(pipe.can_alloc, "an MSHR is free for the new miss");
      if (pipe.can_alloc) begin
        arrived = new_waiter(client, line_in_set(set, tag), part);
        waiter_alloc(arrived);
        waiter_s1s2(arrived, 1'b0);
        if (expected < 0 && part[way]) expected = arrived;
      end
    end
    serve_waiters(FREE_GAP);
    taker = -1;
    for (int n = takes_before; n < take_log.size(); n++) begin
      if (take_log_way[n] == way && taker < 0) taker = take_log[n];
    end
  endtask

  function automatic string waiter_name(input int idx);
    return (idx < 0) ? "none" : $sformatf("MSHR %0d", waiters[idx].id);
  endfunction

  task automatic begin_claim_test(input bit bound, input bit hold_es);
    waiters.delete();
    way_holders.delete();
    take_log.delete();
    take_log_way.delete();
    arrivals = 0;
    way_frees = 0;
    check_wait_bound = bound;
    hold_winner_e = hold_es;
    e_delay = hold_es ? 1000000 : 3;
    grants.delete();
    works.delete();
    replays_seen.delete();
    probes.delete();
  endtask

  // waiters k to k + n - 1 by descending MSHR index (the order the tests park them in)
  function automatic void by_index_down(input int k, input int n, output int order[$]);
    order.delete();
    for (int j = k; j < k + n; j++) begin
      int at;
      at = order.size();
      foreach (order[m]) begin
        if (waiters[j].id > waiters[order[m]].id && at == order.size()) at = m;
      end
      order.insert(at, j);
    end
  endfunction

  // free every held way until the waiters are served, then drain
  task automatic end_claim_test(input string what);
    bit unserved;
    unserved = 1'b1;
    for (int n = 0; n < 4 * MSHRS && unserved; n++) begin
      way_t way;
      unserved = 1'b0;
      foreach (waiters[k]) if (!waiters[k].served) unserved = 1'b1;
      if (way_holders.size() > 0) free_oldest_way(way);
      serve_waiters(FREE_GAP);
    end
    while (way_holders.size() > 0) begin
      way_t way;
      free_oldest_way(way);
    end
    e_delay = 3;
    for (int n = 0; n < 200; n++) begin
      foreach (e_queue[q]) e_queue[q].due = cycle;
      serve_waiters(1);
    end
    grants.delete();
    works.delete();
    wait_idle(what, 2000);
  endtask

  // N set waiters of one set and partition park in the reverse order of their MSHR indices;
  // the two ways of the partition are held, and the test frees one way each FREE_GAP cycles
  // while a new miss arrives 0 to 2 cycles after each of the first 2N frees. Each freed way
  // goes to the first waiter to arrive (before the claims: replays in MSHR order, and the new
  // misses first). Bound: a waiter with k waiters ahead of it when it parks is served by the
  // (k+1)-th free after that, within TAKE_SLACK cycles of the free
  task automatic test_set_waiters_in_order();
    localparam int SET = 120;
    way_mask_t part;
    int first;
    int rounds;
    int max_wait;
    int order[$];
    part   = way_mask_t'(2'b11);
    first  = (MSHRS - 1 < 5) ? MSHRS - 1 : 5;
    rounds = 3 * first;
    begin_claim_test(1'b1, 1'b1);  // every E is sent by the test
    hold_way(SET, 700, 0);
    hold_way(SET, 701, 1);
    for (int k = 0; k < first; k++) begin
      int idx;
      idx = new_waiter(client_t'(1 % CLIENTS), line_in_set(SET, 710 + k), part);
      waiter_alloc(idx);
    end
    by_index_down(0, first, order);
    foreach (order[m]) waiter_s1s2(order[m], 1'b0);
    foreach (order[m]) begin
      check(
          waiters[order[m]].parked && !waiters[order[m]].served &&
              (waiters[order[m]].arrival == m) && (waiters[order[m]].blocked_parks == 0) &&
              (m == 0 || waiters[order[m]].id < waiters[order[m-1]].id),
          "the waiters park on the set behind the holders, the highest MSHR first");
    end
    for (int r = 0; r < rounds; r++) begin
      int taker;
      int expected;
      int arrived;
      free_round(r < 2 * first, client_t'(1 % CLIENTS), part, SET, 730 + r, r % 3, taker, expected,
                 arrived);
      check(taker == expected && taker >= 0, $sformatf(
            "free %0d: the way went to %s, the first to arrive is %s",
            r + 1,
            waiter_name(
                taker
            ),
            waiter_name(
                expected
            )
            ));
    end
    max_wait = 0;
    foreach (waiters[k]) begin
      check(waiters[k].served, $sformatf("MSHR %0d served", waiters[k].id));
      if (waiters[k].served && waiters[k].parked &&
          int'(waiters[k].served_at - waiters[k].parked_at) > max_wait)
        max_wait = int'(waiters[k].served_at - waiters[k].parked_at);
    end
    $display("  set waiters in order: %0d waiters, %0d frees, longest wait %0d cycles",
             waiters.size(), way_frees, max_wait);
    end_claim_test("set waiters in order");
  endtask

  // Waiters of partitions A = {0, 1} and B = {1, 2}, ways 0 to 2 held; they park A first, then
  // two of B, from the highest MSHR down. Way 2 (B only) goes to B's first waiter though A's
  // waiter is older; way 1 (both) to A's waiter, the oldest; way 0 (A only) to a new miss of A
  // at once though B waiters wait. New misses of B arrive with the first two frees.
  task automatic test_set_claim_partition();
    localparam int SET = 122;
    way_mask_t part_a;
    way_mask_t part_b;
    int a_first;
    int b_first;
    int b_second;
    int b_new[2];
    int a_new;
    int taker;
    int expected;
    int arrived;
    client_t client_a;
    client_t client_b;
    part_a   = way_mask_t'(3'b011);
    part_b   = way_mask_t'(3'b110);
    client_a = 0;
    client_b = client_t'(1 % CLIENTS);
    begin_claim_test(1'b0, 1'b1);
    hold_way(SET, 740, 2);  // freed in this order
    hold_way(SET, 741, 1);
    hold_way(SET, 742, 0);
    tick(2);  // the hits' MSHRs free: allocation offers the lowest entries in turn
    b_second = new_waiter(client_b, line_in_set(SET, 750), part_b);
    waiter_alloc(b_second);
    b_first = new_waiter(client_b, line_in_set(SET, 751), part_b);
    waiter_alloc(b_first);
    a_first = new_waiter(client_a, line_in_set(SET, 752), part_a);
    waiter_alloc(a_first);
    check(waiters[b_second].id < waiters[b_first].id && waiters[b_first].id < waiters[a_first].id,
          "case formed: the later waiters hold the lower MSHRs");
    waiter_s1s2(a_first, 1'b0);
    waiter_s1s2(b_first, 1'b0);
    waiter_s1s2(b_second, 1'b0);
    check(waiters[a_first].parked && waiters[b_first].parked && waiters[b_second].parked,
          "partitions: the three park on the set");
    free_round(1'b1, client_b, part_b, SET, 753, 0, taker, expected, arrived);
    b_new[0] = arrived;
    check(taker == b_first, $sformatf(
          "way 2 (B only) goes to B's first waiter, though A's waits longer: went to %s",
          waiter_name(
              taker
          )
          ));
    free_round(1'b1, client_b, part_b, SET, 754, 0, taker, expected, arrived);
    b_new[1] = arrived;
    check(taker == a_first, $sformatf(
          "way 1 (A and B) goes to A's waiter, the first to arrive: went to %s", waiter_name(taker)
          ));
    free_round(1'b1, client_a, part_a, SET, 755, 1, taker, expected, arrived);
    a_new = arrived;
    check(taker == a_new && a_new >= 0 && !waiters[a_new].parked, $sformatf(
          "way 0 (A only) goes at once to a new miss of A though B waiters wait: went to %s",
          waiter_name(
              taker
          )
          ));
    free_round(1'b0, client_b, part_b, SET, 0, 0, taker, expected, arrived);
    check(taker == b_second, $sformatf(
          "way 2 again: B's second waiter, went to %s", waiter_name(taker)));
    free_round(1'b0, client_b, part_b, SET, 0, 0, taker, expected, arrived);
    check(taker == b_new[0], $sformatf(
          "way 1 again: the first new B miss, went to %s", waiter_name(taker)));
    free_round(1'b0, client_b, part_b, SET, 0, 0, taker, expected, arrived);
    check(taker < 0, $sformatf("way 0 again: no B waiter takes it, went to %s", waiter_name(taker)
          ));
    free_round(1'b0, client_b, part_b, SET, 0, 0, taker, expected, arrived);
    check(taker == b_new[1], $sformatf(
          "way 2 again: the second new B miss, went to %s", waiter_name(taker)));
    foreach (waiters[k]) check(waiters[k].served, $sformatf("MSHR %0d served", waiters[k].id));
    end_claim_test("claim partition");
  endtask

  // A set/way flush F of way 1 parks on the set (OUT_PARK_WAY: the way reads invalid) behind
  // a prefetch's fill that holds the way, its FILL pass held back at the work port, and claims
  // the way; way 3 is held by a clean hit. A miss M1 of ways {1, 2} takes way 2. Then the FILL
  // passes go: way 1 frees and wakes F, whose replay is taken from the work port and held at
  // S1 until the set is quiet. Returns F, the prefetched line and the hit's entry.
  task automatic park_way_scene(input int set, input int tag, output mshr_id_t f_id,
                                output line_t pf_line, output gack_id_t hit_entry);
    mshr_id_t pf_id;
    cam_result_t cr;
    gack_id_t unused_entry;
    outcome_t o;
    work_t w;
    bit ok;
    int m1;
    pf_line = line_in_set(set, tag);
    hold_way_with_hit(set, tag + 1, 3, hit_entry);
    work_stall = 1'b1;
    alloc(make_req(REQ_PREFETCH, 0, 0, pf_line), pf_id);
    cam(pf_line, 1'b0, pf_id, cr);
    outcome(miss_out(pf_id, pf_line, 1, MESI_I), 1'b0, '0, unused_entry);
    alloc(setway_req(REQ_CMO_FLUSH, set, 1), f_id);
    cam(line_in_set(set, 0), 1'b0, f_id, cr);
    check(cr.set_locked_ways[1], "park way: way 1 held by the prefetch's fill");
    o = out_of(f_id, OUT_PARK_WAY, line_in_set(set, 0));
    o.claim_ways = way_mask_t'(1) << 1;
    outcome(o, 1'b0, '0, unused_entry);
    m1 = new_waiter(client_t'(1 % CLIENTS), line_in_set(set, tag + 2), way_mask_t'(4'b0110));
    waiter_alloc(m1);
    waiter_s1s2(m1, 1'b0);
    check(last_cam.claimed_ways == (way_mask_t'(1) << 1), $sformatf(
          "park way: a new miss sees F's way claimed (claimed %b)", last_cam.claimed_ways));
    check(waiters[m1].served && waiters[m1].way == 2, "park way: the miss takes way 2");
    tick(MEM_LAT + BEATS + 10);  // both fills' beats in, their FILL passes held
    work_stall = 1'b0;
    wait_replay_of(f_id, 100, w, ok);
    check(ok, "park way: the prefetch's FILL frees way 1 and wakes F");
    tick(4 * BEATS + 10);  // both FILL passes done, the miss's E in: no set free follows
    cam(line_in_set(set, 0), 1'b0, '0, cr);
    check(
        !cr.set_locked_ways[1] && !cr.set_locked_ways[2] && cr.set_locked_ways[3] &&
            cr.claimed_ways == (way_mask_t'(1) << 1),
        "park way: ways 1 and 2 free, F's replay at S1 still claims way 1");
  endtask

  // F (above) ends its claim with its replay's outcome, OUT_RELINE: the way read valid with
  // the prefetched line, which it then flushes by address (Clean, no sharers: dropped)
  task automatic relined_flush(input int set, input mshr_id_t f_id, input line_t pf_line);
    cam_result_t cr;
    gack_id_t unused_entry;
    work_t w;
    bit ok;
    cam(line_in_set(set, 0), 1'b1, f_id, cr);
    check(!cr.set_locked_ways[1], "F's replay finds its way free: no miss took it");
    outcome(out_of(f_id, OUT_RELINE, pf_line, 1), 1'b0, '0, unused_entry);
    wait_replay_of(f_id, 50, w, ok);
    check(ok && w.req.line == pf_line && !w.req.cmo_by_way, "F replays by address");
    cam(pf_line, 1'b1, f_id, cr);
    check(!cr.line_locked, "F finds the prefetched line free");
    outcome(out_of(f_id, OUT_DONE, pf_line, 1), 1'b0, '0, unused_entry);
  endtask

  // A parked set/way operation keeps its way from the victim choice of new misses: while it
  // waits on the set (OUT_PARK_WAY), after the way frees and while its replay is in the pipe;
  // and while it waits as a waiter of its held way's line (OUT_PARK), also from a woken set
  // waiter's replay. Its next outcome ends the claim.
  task automatic test_setway_claim_victim();
    mshr_id_t f_id;
    mshr_id_t f2_id;
    line_t pf_line;
    line_t held_line;
    gack_id_t hit_entry;
    gack_id_t line_entry;
    gack_id_t way3_entry;
    cam_result_t cr;
    gack_id_t unused_entry;
    outcome_t o;
    work_t w;
    bit ok;
    int m2;
    int m3;
    int m4;
    begin_claim_test(1'b0, 1'b0);
    // OUT_PARK_WAY
    park_way_scene(124, 760, f_id, pf_line, hit_entry);
    m2 = new_waiter(client_t'(1 % CLIENTS), line_in_set(124, 763), way_mask_t'(4'b1010));
    waiter_alloc(m2);
    waiter_s1s2(m2, 1'b0);
    check(!last_cam.set_locked_ways[1] && last_cam.claimed_ways[1],
          "park way: a miss of ways {1, 3} finds way 1 free and claimed by F");
    check(!waiters[m2].served && last_out.claim_blocked,
          "park way: the miss does not take F's way; it waits, blocked by the claim");
    relined_flush(124, f_id, pf_line);
    serve_waiters(40);
    check(waiters[m2].served && waiters[m2].way == 1, "park way: the miss takes way 1 after F");
    send_e(0, hit_entry);
    // OUT_PARK: way 2 holds a line whose clean hit's grant is open; way 3 held too
    held_line = line_in_set(126, 770);
    hold_way_with_hit(126, 770, 2, line_entry);
    hold_way_with_hit(126, 771, 3, way3_entry);
    alloc(setway_req(REQ_CMO_FLUSH, 126, 2), f2_id);
    cam(line_in_set(126, 0), 1'b0, f2_id, cr);
    check(cr.set_locked_ways[2], "park line: way 2 held by the grant");
    o = out_of(f2_id, OUT_PARK, held_line);
    o.claim_ways = way_mask_t'(1) << 2;
    outcome(o, 1'b0, '0, unused_entry);
    m3 = new_waiter(client_t'(1 % CLIENTS), line_in_set(126, 772), way_mask_t'(4'b1100));
    waiter_alloc(m3);
    waiter_s1s2(m3, 1'b0);
    check(
        last_cam.claimed_ways == (way_mask_t'(1) << 2) && waiters[m3].parked &&
            !last_out.claim_blocked,
        "park line: a miss of ways {2, 3} sees way 2 claimed and waits for the holders");
    // the grant's E frees line and way 2: F2 and M3 are woken; M3's replay leaves way 2
    send_e(0, line_entry);
    serve_waiters(20);
    check(!waiters[m3].served && waiters[m3].blocked_parks > 0,
          "park line: the woken set waiter finds way 2 free and claimed, and waits");
    m4 = new_waiter(client_t'(1 % CLIENTS), line_in_set(126, 773), way_mask_t'(4'b0100));
    waiter_alloc(m4);
    waiter_s1s2(m4, 1'b0);
    check(!waiters[m4].served && last_out.claim_blocked,
          "park line: a new miss of way 2 alone waits, blocked by the claim");
    // F2 replays: its way free and valid, so by address on the line, which client 0 shares
    wait_replay_of(f2_id, 50, w, ok);
    check(ok && w.req.line == held_line && w.req.cmo_by_way, "park line: F2 replays by set/way");
    cam(held_line, 1'b1, f2_id, cr);
    check(!cr.line_locked && !cr.set_locked_ways[2], "park line: F2 finds line and way free");
    outcome(out_of(f2_id, OUT_RELINE, held_line, 2), 1'b0, '0, unused_entry);
    wait_replay_of(f2_id, 50, w, ok);
    cam(held_line, 1'b1, f2_id, cr);
    o = out_of(f2_id, OUT_PROBE, held_line, 2);
    o.probe_op = B_PROBE_I;
    o.probe_mask = client_mask_t'(1);
    outcome(o, 1'b0, '0, unused_entry);
    tick(3);
    check(probes.size() == 1 && probes[0].line == held_line, "park line: F2 probes the sharer");
    probes.delete();
    probe_ack(f2_id, 0);
    wait_replay_of(f2_id, 50, w, ok);
    check(ok, "park line: F2 replays after the ProbeAck");
    cam(held_line, 1'b1, f2_id, cr);
    outcome(out_of(f2_id, OUT_DONE, held_line, 2), 1'b0, '0, unused_entry);
    serve_waiters(40);
    check(
        waiters[m3].served && waiters[m3].way == 2 &&
            (!waiters[m4].served || waiters[m4].served_at > waiters[m3].served_at),
        "park line: after F2 the first set waiter takes way 2");
    send_e(0, way3_entry);
    serve_waiters(120);  // M3's E frees way 2 for M4
    check(waiters[m4].served && waiters[m4].way == 2, "park line: then the second takes way 2");
    end_claim_test("setway claim victim");
  endtask

  // A waiter parked for a claim (claim_blocked) is woken when that claim ends, though no holder
  // of its set frees: (a) a parked set/way operation's claim ends with its OUT_RELINE; (b) a
  // set waiter ahead takes another way of its partition. Each within WAKE_BOUND cycles, and not
  // before
  task automatic test_claim_freed_wakes();
    mshr_id_t f_id;
    line_t pf_line;
    gack_id_t hit_entry;
    gack_id_t entries[2];
    int m2;
    int ahead;
    int blocked;
    bit woken;
    int unsigned freed_at;
    begin_claim_test(1'b0, 1'b0);
    // (a)
    park_way_scene(128, 780, f_id, pf_line, hit_entry);
    m2 = new_waiter(client_t'(1 % CLIENTS), line_in_set(128, 783), way_mask_t'(4'b1010));
    waiter_alloc(m2);
    waiter_s1s2(m2, 1'b0);
    check(!waiters[m2].served && last_out.claim_blocked,
          "after a set/way park: the miss waits, blocked by the claim");
    replays_seen.delete();
    tick(12);
    check(replays_of(waiters[m2].id) == 0, "after a set/way park: no wake while the claim lasts");
    begin
      cam_result_t cr;
      gack_id_t unused_entry;
      cam(line_in_set(128, 0), 1'b1, f_id, cr);
      outcome(out_of(f_id, OUT_RELINE, pf_line, 1), 1'b0, '0, unused_entry);
    end
    freed_at = cycle;
    woken = 1'b0;
    for (int n = 0; n <= WAKE_BOUND && !woken; n++) begin
      woken = replay_waiting(waiters[m2].id);
      if (!woken) tick();
    end
    check(woken, $sformatf(
          "after a set/way park: the claim's end wakes the miss within %0d cycles", WAKE_BOUND));
    begin
      cam_result_t cr;
      gack_id_t unused_entry;
      work_t w;
      bit ok;
      wait_replay_of(f_id, 50, w, ok);
      cam(pf_line, 1'b1, f_id, cr);
      outcome(out_of(f_id, OUT_DONE, pf_line, 1), 1'b0, '0, unused_entry);
    end
    serve_waiters(40);
    check(waiters[m2].served && waiters[m2].way == 1, "after a set/way park: the miss takes way 1");
    send_e(0, hit_entry);
    serve_waiters(60);
    // (b)
    hold_way_with_hit(130, 790, 0, entries[0]);
    hold_way_with_hit(130, 791, 1, entries[1]);
    ahead = new_waiter(client_t'(1 % CLIENTS), line_in_set(130, 792), way_mask_t'(2'b11));
    waiter_alloc(ahead);
    waiter_s1s2(ahead, 1'b0);
    check(waiters[ahead].parked && !last_out.claim_blocked, "set waiter: parks behind the hits");
    send_e(0, entries[0]);
    send_e(0, entries[1]);
    tick(6);
    check(replay_waiting(waiters[ahead].id), "set waiter: woken by the frees, replay held at S1");
    blocked = new_waiter(0, line_in_set(130, 793), way_mask_t'(2'b10));
    waiter_alloc(blocked);
    waiter_s1s2(blocked, 1'b0);
    check(!waiters[blocked].served && last_out.claim_blocked,
          "set waiter: a miss of way 1 alone finds it free and claimed, and waits");
    replays_seen.delete();
    tick(12);
    check(replays_of(waiters[blocked].id) == 0, "set waiter: no wake while the claim lasts");
    foreach (works[w]) begin
      if (works[w].kind == WORK_REPLAY && works[w].mshr == waiters[ahead].id) begin
        works.delete(w);
        break;
      end
    end
    waiter_s1s2(ahead, 1'b1);
    check(waiters[ahead].served && waiters[ahead].way == 0, "set waiter: takes way 0");
    woken = 1'b0;
    for (int n = 0; n <= WAKE_BOUND && !woken; n++) begin
      woken = replay_waiting(waiters[blocked].id);
      if (!woken) tick();
    end
    check(woken, $sformatf(
          "set waiter: its claim's end wakes the miss within %0d cycles", WAKE_BOUND));
    serve_waiters(20);
    check(waiters[blocked].served && waiters[blocked].way == 1, "set waiter: the miss takes way 1");
    end_claim_test("claim freed wakes");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.pf_threshold = 6'(MSHRS - 1);
    bank_id = bank_t'(BANKS - 1);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    tick(2);
    start_test("reset");
    check(pipe.can_alloc && pipe.gack_avail && !pipe.work_valid, "reset: unit idle");
    end_test();
    start_test("miss");
    test_miss();
    end_test();
    start_test("park");
    test_park();
    end_test();
    start_test("victim");
    test_victim();
    end_test();
    start_test("release_merge");
    test_release_merge();
    end_test();
    start_test("errors");
    test_errors();
    end_test();
    start_test("probe_replay");
    test_probe_replay();
    end_test();
    start_test("retry_and_set");
    test_retry_and_set();
    end_test();
    start_test("atomic_prefetch");
    test_atomic_prefetch();
    end_test();
    start_test("write_order");
    test_write_order();
    end_test();
    start_test("write_release");
    test_write_release();
    end_test();
    start_test("early_e");
    test_early_e();
    end_test();
    start_test("join");
    test_join();
    end_test();
    start_test("adopt");
    test_adopt();
    end_test();
    start_test("join_behind_waiter");
    test_join_behind_waiter();
    end_test();
    start_test("stream");
    test_stream(3 * MSHRS);
    end_test();
    start_test("fill_credit");
    test_fill_credit();
    end_test();
    start_test("dma_wait_reuse");
    test_dma_wait_reuse();
    end_test();
    start_test("reserve_at_supersede");
    test_reserve_at_supersede();
    end_test();
    start_test("gack_hits_vs_fill");
    test_gack_hits_vs_fill();
    end_test();
    start_test("gack_fill_order");
    test_gack_fill_order();
    end_test();
    start_test("gack_retry_vs_fill");
    test_gack_retry_vs_fill();
    end_test();
    start_test("gack_retry_two_freed");
    test_gack_retry_two_freed();
    end_test();
    start_test("gack_retry_burst");
    test_gack_retry_burst();
    end_test();
    start_test("gack_retry_two_waiters");
    test_gack_retry_two_waiters();
    end_test();
    start_test("free_near_alloc_s1");
    test_free_near_alloc_s1();
    end_test();
    start_test("setway_behind_atomic");
    test_setway_behind_atomic();
    end_test();
    start_test("setway_behind_probe");
    test_setway_behind_probe();
    end_test();
    start_test("wake_by_arrival");
    test_wake_by_arrival();
    end_test();
    start_test("set_waiters_in_order");
    test_set_waiters_in_order();
    end_test();
    start_test("set_claim_partition");
    test_set_claim_partition();
    end_test();
    start_test("setway_claim_victim");
    test_setway_claim_victim();
    end_test();
    start_test("claim_freed_wakes");
    test_claim_freed_wakes();
    end_test();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // a hang ends the run here, failing the test that was running
  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog, no end after %0d cycles", test_name, WATCHDOG_CYCLES);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
