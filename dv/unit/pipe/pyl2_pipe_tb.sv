// Unit test of the bank pipeline with the real tag and data arrays and a scripted MSHR side:
// hit, miss, fill, probe, replay, retry, release, victim, error, DMA read, prefetch-training
// and secondary-miss (join, adopt) cases, checked against expectations from the bank contract.

module pyl2_pipe_tb;
  import pyl2_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned checks;
  int unsigned errors;

  task automatic expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 10) $display("  mismatch at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic start_test();
    checks = 0;
    errors = 0;
  endtask

  // A test with no checks counts as failed: it could not have failed otherwise
  task automatic end_test(input string name);
    if (errors == 0 && checks > 0) begin
      passed++;
      $display("PASS %s (%0d checks)", name, checks);
    end else begin
      failed++;
      $display("FAIL %s: %0d of %0d checks failed", name, errors, checks);
    end
  endtask

  task automatic step(input int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // ===========================================================================
  // DUT: pipe with real arrays; the MSHR side is this testbench
  // ===========================================================================
  localparam bank_t BANK_ID = bank_t'(BANKS - 1);

  pyl2_acand_if acand ();
  pyl2_c_if c_in ();
  pyl2_dslot_if #(.SLOTS(DPOOL)) d_out ();
  pyl2_tagdir_if tagdir_bus ();
  pyl2_data_if data_bus ();
  pyl2_pipe_mshr_if mshr ();

  cfg_t cfg;
  logic cmo_valid = 1'b0;
  req_t cmo_req = '0;
  logic cmo_take;
  logic cmo_row_valid;
  cmo_row_t cmo_row;
  cmo_row_t rows[$];
  logic dma_valid = 1'b0;
  req_t dma_req = '0;
  logic dma_ready;
  logic dma_rd_valid;
  dma_beat_t dma_rd;
  logic dma_done_valid;
  dma_done_t dma_done;
  logic train_valid;
  client_t train_client;
  line_t train_line;
  evt_t evt;
  err_rpt_t [PIPE_ERR_SRCS-1:0] err;

  pyl2_pipe u_pipe (
      .clk_i(clk),
      .rst_ni(rst_n),
      .bank_id_i(BANK_ID),
      .cfg_i(cfg),
      .acand(acand),
      .c_in(c_in),
      .d_out(d_out),
      .tagdir(tagdir_bus),
      .data(data_bus),
      .mshr(mshr),
      .cmo_valid_i(cmo_valid),
      .cmo_req_i(cmo_req),
      .cmo_take_o(cmo_take),
      .cmo_err_o(),
      .cmo_row_valid_o(cmo_row_valid),
      .cmo_row_o(cmo_row),
      .pf_valid_i(1'b0),  // no prefetcher here
      .pf_req_i('0),
      .pf_take_o(),
      .train_valid_o(train_valid),
      .train_client_o(train_client),
      .train_line_o(train_line),
      .dma_req_valid_i(dma_valid),  // DMA reads only: no write-byte lookups
      .dma_hold_i(1'b0),
      .dma_req_i(dma_req),
      .dma_req_ready_o(dma_ready),
      .dma_wr_claim_o(),
      .dma_wr_o(),
      .dma_wr_data_i('0),
      .dma_wr_strb_i('0),
      .dma_rd_valid_o(dma_rd_valid),
      .dma_rd_o(dma_rd),
      .dma_done_valid_o(dma_done_valid),
      .dma_done_o(dma_done),
      .evt_o(evt),
      .err_o(err)
  );

  pyl2_tagdir u_tagdir (
      .clk_i (clk),
      .rst_ni(rst_n),
      .tagdir(tagdir_bus)
  );

  pyl2_data u_data (
      .clk_i(clk),
      .rst_ni(rst_n),
      .data(data_bus),
      .inject_arm_i(1'b0),  // the tests flip stored bits directly
      .inject_double_i(1'b0),
      .injected_o()
  );

  // ===========================================================================
  // Scripted MSHR side
  // ===========================================================================
  logic [MSHRS-1:0] mshr_busy;
  logic gack_avail;
  gack_id_t gack_next;

  always_comb begin
    mshr.can_alloc = !(&mshr_busy);
    mshr.alloc_id  = '0;
    for (int i = MSHRS - 1; i >= 0; i--) if (!mshr_busy[i]) mshr.alloc_id = mshr_id_t'(i);
  end
  assign mshr.can_alloc_pf = 1'b0;
  assign mshr.gack_avail = gack_avail;
  assign mshr.gack_id = gack_next;

  gack_entry_t gacks[$];

  // Lock-holder tables the cam answers from
  typedef struct {
    bit valid;
    line_t line;
    mshr_id_t mshr;
    b_opcode_e op;
  } holder_t;
  holder_t locks[8];
  holder_t probers[8];
  holder_t fills[8];  // mshr field holds the fill id
  client_mask_t fill_holders[8];  // each fill entry's directory image
  holder_t leads[8];  // misses that take secondaries (mshr: the lead MSHR)
  logic line_waiters;  // the cam reports another waiter on every line
  logic merge_join_open;  // the lead found by the cam still takes a join / an adopt
  logic merge_adopt_open;
  way_mask_t set_ways_locked[int];
  way_mask_t set_ways_claimed[int];  // ways parked waiters keep from this op's victim choice
  // A retrying MSHR keeps its outcome's way until its replay's outcome, as the MSHR unit
  // does: the cam reports it, this cycle's outcome bypassed in
  typedef struct {
    bit valid;
    set_t set;
    way_t way;
  } kept_way_t;
  kept_way_t retry_keeps[MSHRS];

  function automatic cam_result_t cam_answer(input line_t line, input logic is_replay,
                                             input mshr_id_t own);
    cam_result_t res = '0;
    for (int i = 0; i < 8; i++) begin
      if (locks[i].valid && locks[i].line == line && !(is_replay && locks[i].mshr == own)) begin
        res.line_locked = 1'b1;
      end
      if (probers[i].valid && probers[i].line == line) begin
        res.probe_match = 1'b1;
        res.probe_mshr  = probers[i].mshr;
        res.probe_op    = probers[i].op;
      end
      if (leads[i].valid && leads[i].line == line) begin
        res.lead_match = 1'b1;
        res.lead_mshr  = leads[i].mshr;
      end
      if (fills[i].valid && fills[i].line == line) begin
        res.fill_match = 1'b1;
        res.fill_id = fill_id_t'(fills[i].mshr);
        res.fill_holders = fill_holders[i];
      end
    end
    // A grant-ack entry holds its line until E (tests clear them as E would)
    foreach (gacks[i]) begin
      if (gacks[i].line == line) res.line_locked = 1'b1;
      if (set_of(gacks[i].line) == set_of(line)) res.set_locked_ways[gacks[i].way] = 1'b1;
    end
    for (int i = 0; i < MSHRS; i++) begin
      if (retry_keeps[i].valid && retry_keeps[i].set == set_of(line) &&
          !(is_replay && mshr_id_t'(i) == own)) begin
        res.set_locked_ways[retry_keeps[i].way] = 1'b1;
      end
    end
    if (mshr.out_valid && mshr.outcome.kind == OUT_RETRY &&
        set_of(mshr.outcome.line) == set_of(line) && !(is_replay && mshr.outcome.mshr == own)) begin
      res.set_locked_ways[mshr.outcome.way] = 1'b1;
    end
    res.line_waiters = line_waiters;
    if (set_ways_locked.exists(int'(set_of(line)))) begin
      res.set_locked_ways = res.set_locked_ways | set_ways_locked[int'(set_of(line))];
    end
    if (set_ways_claimed.exists(int'(set_of(line)))) begin
      res.claimed_ways = set_ways_claimed[int'(set_of(line))];
    end
    return res;
  endfunction

  always_ff @(posedge clk) begin
    if (mshr.cam_valid) begin
      mshr.cam_result <= cam_answer(mshr.cam_line, mshr.cam_is_replay, mshr.cam_mshr);
    end else begin
      mshr.cam_result <= '0;
    end
  end

  assign mshr.merge_join_ok  = mshr.cam_result.lead_match && merge_join_open;
  assign mshr.merge_adopt_ok = mshr.cam_result.lead_match && merge_adopt_open;

  // Records of what the pipe reported
  outcome_t outcomes[$];
  int unsigned outcome_cycle[$];
  ack_t acks[$];
  work_done_t dones[$];
  req_t allocs[$];
  int unsigned alloc_cycle[$];
  bit alloc_s1;
  err_rpt_t errs[$];
  dma_beat_t dma_beats[$];
  dma_done_t dma_dones[$];
  client_t train_clients[$];
  line_t train_lines[$];
  int unsigned release_fill_ack_cycle;  // last ReleaseFill merge report
  int unsigned evt_hits;
  int unsigned evt_misses;
  int unsigned evt_pf_useful;
  int unsigned evt_writebacks;

  // Writeback and fill-merge captures: [entry][beat]
  beat_data_t wb_data[WB_ENTRIES][BEATS];
  bit wb_seen[WB_ENTRIES][BEATS];
  beat_data_t merge_data[FILLQ][BEATS];
  bit merge_seen[FILLQ][BEATS];

  // Fill-queue lines the FILL pass reads
  beat_data_t fill_data[FILLQ][BEATS];
  assign mshr.fill_rd_data   = fill_data[mshr.fill_rd_id][mshr.fill_rd_beat];
  assign mshr.fill_rd_poison = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_busy <= '0;
      alloc_s1 <= 1'b0;
      gack_next <= '0;
      for (int i = 0; i < MSHRS; i++) retry_keeps[i].valid <= 1'b0;
    end else begin
      if (mshr.alloc_valid) mshr_busy[mshr.alloc_id] <= 1'b1;
      // the request follows alloc_valid by a cycle, from the S1 register
      alloc_s1 <= mshr.alloc_valid;
      if (alloc_s1) begin
        allocs.push_back(mshr.alloc_req);
        alloc_cycle.push_back(cycle - 1);
      end
      if (mshr.out_valid) begin
        retry_keeps[mshr.outcome.mshr].valid <= (mshr.outcome.kind == OUT_RETRY);
        retry_keeps[mshr.outcome.mshr].set <= set_of(mshr.outcome.line);
        retry_keeps[mshr.outcome.mshr].way <= mshr.outcome.way;
        outcomes.push_back(mshr.outcome);
        outcome_cycle.push_back(cycle);
        if (mshr.outcome.kind == OUT_DONE || mshr.outcome.kind == OUT_ROW) begin
          mshr_busy[mshr.outcome.mshr] <= 1'b0;
        end
      end
      if (mshr.gack_take) begin
        gacks.push_back(mshr.gack_entry);
        gack_next <= gack_next + 1'b1;
      end
      if (mshr.ack_valid) acks.push_back(mshr.ack);
      if (cmo_row_valid) rows.push_back(cmo_row);
      if (mshr.ack_valid && mshr.ack.kind == ACK_RELEASE_FILL) begin
        release_fill_ack_cycle <= cycle;
      end
      if (dma_rd_valid) dma_beats.push_back(dma_rd);
      if (dma_done_valid) dma_dones.push_back(dma_done);
      if (train_valid) begin
        train_clients.push_back(train_client);
        train_lines.push_back(train_line);
      end
      if (mshr.done_valid) dones.push_back(mshr.done);
      if (mshr.wb_wr_valid) begin
        wb_data[mshr.wb_wr_id][mshr.wb_wr_beat] <= mshr.wb_wr_data;
        wb_seen[mshr.wb_wr_id][mshr.wb_wr_beat] <= 1'b1;
      end
      if (mshr.fill_wr_valid) begin
        merge_data[mshr.fill_wr_id][mshr.fill_wr_beat] <= mshr.fill_wr_data;
        merge_seen[mshr.fill_wr_id][mshr.fill_wr_beat] <= 1'b1;
      end
      for (int i = 0; i < PIPE_ERR_SRCS; i++) if (err[i].valid) errs.push_back(err[i]);
      if (evt.hit) evt_hits++;
      if (evt.miss) evt_misses++;
      if (evt.pf_useful) evt_pf_useful++;
      if (evt.writeback) evt_writebacks++;
    end
  end

  // MSHR work, held until taken
  task automatic send_work(input work_t work);
    mshr.work_valid = 1'b1;
    mshr.work = work;
    forever begin
      @(negedge clk);
      if (mshr.work_ready) break;
    end
    step();
    mshr.work_valid = 1'b0;
  endtask

  // ===========================================================================
  // Fabric side: A candidates, C beats, D slots
  // ===========================================================================
  initial begin
    acand.valid = '0;
    acand.req = '0;
    c_in.valid = 1'b0;
    c_in.hdr = '0;
    c_in.data = '0;
    c_in.corrupt = 1'b0;
    c_in.last = 1'b0;
    mshr.work_valid = 1'b0;
    mshr.work = '0;
    gack_avail = 1'b1;
    line_waiters = 1'b0;
    merge_join_open = 1'b0;
    merge_adopt_open = 1'b0;
    cfg = '0;
  end

  // Offer one request on candidate slot `which`, wait for S0 to take it
  int unsigned take_cycle;
  task automatic send_a(input int which, input req_t req);
    acand.valid[which] = 1'b1;
    acand.req[which]   = req;
    forever begin
      @(negedge clk);
      if (acand.take[which]) break;
    end
    take_cycle = cycle;
    step();
    acand.valid[which] = 1'b0;
  endtask

  // Offer one DMA line operation on the I/O candidate, wait for S0 to take it
  task automatic send_dma(input req_t req);
    dma_valid = 1'b1;
    dma_req   = req;
    forever begin
      @(negedge clk);
      if (dma_ready) break;
    end
    take_cycle = cycle;
    step();
    dma_valid = 1'b0;
  endtask

  // Offer one CMO line operation, wait for S0 to take it
  task automatic send_cmo(input req_t req);
    cmo_valid = 1'b1;
    cmo_req   = req;
    forever begin
      @(negedge clk);
      if (cmo_take) break;
    end
    step();
    cmo_valid = 1'b0;
  endtask

  function automatic req_t cmo_way_op(input req_kind_e kind, input int set, input int way);
    req_t req = '0;
    req.kind = kind;
    req.cmo_by_way = 1'b1;
    req.line = make_line(0, set);  // the set only: tag 0 is a placeholder
    req.way = way_t'(way);
    return req;
  endfunction

  task automatic send_c(input c_hdr_t hdr, input beat_data_t beats[BEATS], input bit corrupt);
    int n = ((hdr.opcode == C_PROBE_ACK_DATA) || (hdr.opcode == C_RELEASE_DATA)) ? BEATS : 1;
    for (int k = 0; k < n; k++) begin
      c_in.valid = 1'b1;
      c_in.hdr = hdr;
      c_in.data = beats[k];
      c_in.corrupt = corrupt;
      c_in.last = (k == n - 1);
      forever begin
        @(negedge clk);
        if (c_in.ready) break;
      end
      step();
    end
    c_in.valid = 1'b0;
  endtask

  // D slot monitor: a slot is done in the cycle its last beat is seen
  typedef struct {
    d_hdr_t hdr;
    beat_data_t data[BEATS];
    logic [BEATS-1:0] corrupt;
    int unsigned first_cycle;
  } d_msg_t;
  d_msg_t d_msgs[$];
  int unsigned d_first[DPOOL];
  bit d_started[DPOOL];
  bit hold_d;  // leave slots undrained
  int d_delay = 0;  // cycles from the last beat to done (fabric return latency)
  int d_wait[DPOOL];

  always_ff @(posedge clk) begin
    int n;
    for (int i = 0; i < DPOOL; i++) begin
      d_out.done[i] <= 1'b0;
      if (!rst_n) begin
        d_started[i] <= 1'b0;
        d_wait[i] <= 0;
      end else if (d_out.valid[i] && !d_out.done[i] && !hold_d) begin
        n = d_beats(d_out.hdr[i].opcode);
        if (!d_started[i]) begin
          d_started[i] <= 1'b1;
          d_first[i]   <= cycle;
        end
        if (d_out.beat_valid[i][n-1] && d_wait[i] < d_delay) begin
          d_wait[i] <= d_wait[i] + 1;
        end else if (d_out.beat_valid[i][n-1]) begin
          d_msg_t msg;
          d_wait[i] <= 0;
          msg.hdr = d_out.hdr[i];
          for (int k = 0; k < BEATS; k++) msg.data[k] = d_out.data[i][k];
          msg.corrupt = d_out.corrupt[i];
          msg.first_cycle = d_started[i] ? d_first[i] : cycle;
          d_msgs.push_back(msg);
          d_out.done[i] <= 1'b1;
          d_started[i]  <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic line_t make_line(input int tag, input int set);
    return line_of_tag(BANK_ID, tag_t'(tag), set_t'(set));
  endfunction

  function automatic req_t acquire(input req_kind_e kind, input int client, input line_t line,
                                   input bit from_s = 1'b0);
    req_t req = '0;
    req.kind   = kind;
    req.client = client_t'(client);
    req.source = source_t'(client + 1);
    req.line   = line;
    req.from_s = from_s;
    return req;
  endfunction

  function automatic beat_data_t pattern(input line_t line, input int beat, input int version);
    beat_data_t value;
    for (int i = 0; i < DATA_BITS / 32; i++)
    value[32*i+:32] = 32'(line) * 7 + 32'(i) + 32'(beat << 8) + 32'(version << 16);
    return value;
  endfunction

  task automatic wait_outcome(output outcome_t out);
    int unsigned limit = 0;
    while (outcomes.size() == 0 && limit < 50) begin
      step();
      limit++;
    end
    expect_true(outcomes.size() > 0, "no outcome reported");
    out = (outcomes.size() > 0) ? outcomes.pop_front() : '0;
    if (outcome_cycle.size() > 0) void'(outcome_cycle.pop_front());
  endtask

  task automatic wait_d(output d_msg_t msg);
    int unsigned limit = 0;
    while (d_msgs.size() == 0 && limit < 50) begin
      step();
      limit++;
    end
    expect_true(d_msgs.size() > 0, "no D message");
    if (d_msgs.size() > 0) msg = d_msgs.pop_front();
  endtask

  task automatic wait_quiet(input int n = 12);
    step(n);
  endtask

  // Miss then FILL pass: the line ends in the array with `dir`
  task automatic install(input int client, input line_t line, input dir_entry_t dir,
                         input int version, output way_t way);
    outcome_t out;
    work_t work;
    send_a(0, acquire(REQ_ACQUIRE_S, client, line));
    wait_outcome(out);
    expect_true(out.kind == OUT_MISS, $sformatf("install: outcome %s", out.kind.name()));
    way = out.way;
    for (int k = 0; k < BEATS; k++) fill_data[0][k] = pattern(line, k, version);
    work = '0;
    work.kind = WORK_FILL;
    work.mshr = out.mshr;
    work.line = line;
    work.way = out.way;
    work.fill_id = '0;
    work.fill_dir = dir;
    mshr_busy[out.mshr] = 1'b0;
    send_work(work);
    wait_quiet();
    while (dones.size() > 0) void'(dones.pop_front());
  endtask

  function automatic dir_entry_t dir_of(input line_t line, input l2_state_e state, input bit owned,
                                        input client_mask_t sharers);
    dir_entry_t dir;
    dir.tag = tag_of(line);
    dir.state = state;
    dir.owned = owned;
    dir.sharers = sharers;
    dir.prefetched = 1'b0;
    return dir;
  endfunction

  function automatic client_mask_t bit_of(input int client);
    return client_mask_t'(1) << client;
  endfunction

  function automatic int other_client(input int client);
    return (CLIENTS > 1) ? (client + 1) % CLIENTS : client;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_miss_fill_hit();
    outcome_t out;
    d_msg_t msg;
    way_t way;
    line_t line = make_line(5, 3);
    start_test();
    send_a(0, acquire(REQ_ACQUIRE_S, 0, line));
    wait_outcome(out);
    expect_true(out.kind == OUT_MISS, $sformatf("cold acquire: %s", out.kind.name()));
    expect_true(out.line == line && out.grant_cap == MESI_E && !out.victim_valid,
                "miss outcome fields");
    expect_true(out.way == '0, $sformatf("empty set picks way 0, got %0d", out.way));
    way = out.way;
    begin
      work_t work = '0;
      for (int k = 0; k < BEATS; k++) fill_data[1][k] = pattern(line, k, 1);
      work.kind = WORK_FILL;
      work.mshr = out.mshr;
      work.line = line;
      work.way = way;
      work.fill_id = fill_id_t'(1);
      work.fill_dir = dir_of(line, L2_CLEAN, 1'b1, bit_of(0));
      mshr_busy[out.mshr] = 1'b0;
      send_work(work);
    end
    wait_quiet();
    expect_true(dones.size() == 1, "one FILL done");
    if (dones.size() > 0) begin
      work_done_t done = dones.pop_front();
      expect_true(done.kind == WORK_FILL && done.fill_id == fill_id_t'(1), "FILL done fields");
    end
    // Same client again (it dropped the line silently): E, data from the fill
    send_a(1, acquire(REQ_ACQUIRE_S, 0, line));
    wait_outcome(out);
    expect_true(out.kind == OUT_DONE, $sformatf("hit: %s", out.kind.name()));
    wait_d(msg);
    expect_true(msg.hdr.opcode == D_GRANT_DATA && msg.hdr.param == MESI_E && !msg.hdr.denied,
                "hit grant header");
    expect_true(msg.hdr.client == client_t'(0) && msg.hdr.source == source_t'(1), "hit routing");
    expect_true(msg.hdr.sink == (sink_t'(0) | (sink_t'(BANK_ID) << GACK_ID_W)), $sformatf(
                "sink %0h", msg.hdr.sink));
    for (int k = 0; k < BEATS; k++) begin
      expect_true(msg.data[k] == pattern(line, k, 1), $sformatf("hit data beat %0d", k));
    end
    expect_true(msg.corrupt == '0, "no corrupt beats");
    // S0 is the take cycle; the first beat is visible to the fabric 6 cycles later
    expect_true(msg.first_cycle - take_cycle == 6, $sformatf(
                "first beat %0d cycles after S0, budget 6", msg.first_cycle - take_cycle));
    expect_true(gacks.size() == 1 && gacks[0].line == line && gacks[0].way == way,
                "grant-ack entry taken");
    gacks.delete();
    expect_true(evt_hits == 1 && evt_misses == 1, "hit and miss events");
    end_test("miss_fill_hit");
  endtask

  task automatic test_probe_replay();
    outcome_t out;
    d_msg_t msg;
    way_t way;
    line_t line = make_line(9, 6);
    int owner = 0;
    int reader = other_client(0);
    beat_data_t beats[BEATS];
    start_test();
    install(owner, line, dir_of(line, L2_CLEAN, 1'b1, bit_of(owner)), 2, way);
    if (CLIENTS > 1) begin
      // Reader meets an owner: ProbeS to the owner, row unchanged
      send_a(1, acquire(REQ_ACQUIRE_S, reader, line));
      wait_outcome(out);
      expect_true(out.kind == OUT_PROBE && out.probe_op == B_PROBE_S && out.probe_mask == bit_of(
                  owner), $sformatf("owner probe: %s mask %b", out.kind.name(), out.probe_mask));
      probers[0] = '{valid: 1'b1, line: line, mshr: out.mshr, op: out.probe_op};
      locks[0]   = '{valid: 1'b1, line: line, mshr: out.mshr, op: B_PROBE_I};
      // Owner answers with dirty data
      for (int k = 0; k < BEATS; k++) beats[k] = pattern(line, k, 3);
      send_c('{opcode: C_PROBE_ACK_DATA, param: MESI_M, client: client_t'(owner), line: line},
             beats, 1'b0);
      wait_quiet();
      expect_true(acks.size() == 1, "probe ack reported");
      if (acks.size() > 0) begin
        ack_t ack = acks.pop_front();
        expect_true(
            ack.kind == ACK_PROBE && ack.mshr == out.mshr && ack.dirty &&
                    ack.client == client_t'(owner),
            "probe ack fields");
      end
      probers[0].valid = 1'b0;
      // Replay: now a clean hit, Shared, with the probe data
      begin
        work_t work = '0;
        work.kind = WORK_REPLAY;
        work.mshr = out.mshr;
        work.req  = acquire(REQ_ACQUIRE_S, reader, line);
        send_work(work);
      end
      wait_outcome(out);
      locks[0].valid = 1'b0;
      expect_true(out.kind == OUT_DONE, $sformatf("replay: %s", out.kind.name()));
      wait_d(msg);
      expect_true(msg.hdr.opcode == D_GRANT_DATA && msg.hdr.param == MESI_S, "replay grant S");
      for (int k = 0; k < BEATS; k++) begin
        expect_true(msg.data[k] == pattern(line, k, 3), $sformatf("probe data beat %0d", k));
      end
      gacks.delete();  // the reader's E
      // Upgrade by the reader, still a sharer: ProbeI to the owner (kept its bit)
      send_a(0, acquire(REQ_ACQUIRE_M, reader, line, 1'b1));
      wait_outcome(out);
      expect_true(out.kind == OUT_PROBE && out.probe_op == B_PROBE_I && out.probe_mask == bit_of(
                  owner), "upgrade probes the other sharer");
      probers[0] = '{valid: 1'b1, line: line, mshr: out.mshr, op: out.probe_op};
      send_c('{opcode: C_PROBE_ACK, param: MESI_S, client: client_t'(owner), line: line}, beats,
             1'b0);
      wait_quiet();
      probers[0].valid = 1'b0;
      expect_true(acks.size() == 1 && acks[0].kind == ACK_PROBE && !acks[0].dirty, $sformatf(
                  "dataless probe ack: %0d acks", acks.size()));
      acks.delete();
      begin
        work_t work = '0;
        work.kind = WORK_REPLAY;
        work.mshr = out.mshr;
        work.req  = acquire(REQ_ACQUIRE_M, reader, line, 1'b1);
        send_work(work);
      end
      wait_outcome(out);
      expect_true(out.kind == OUT_DONE, $sformatf(
                  "upgrade replay: %s mask %b", out.kind.name(), out.probe_mask));
      wait_d(msg);
      expect_true(msg.hdr.opcode == D_GRANT && msg.hdr.param == MESI_M, $sformatf(
                  "rule 5: dataless Grant, got %s", msg.hdr.opcode.name()));
    end else begin
      expect_true(1'b1, "single client: no probe case");
    end
    gacks.delete();
    end_test("probe_replay");
  endtask

  task automatic test_release();
    outcome_t out;
    d_msg_t msg;
    way_t way;
    line_t line = make_line(12, 9);
    beat_data_t beats[BEATS];
    start_test();
    install(0, line, dir_of(line, L2_CLEAN, 1'b1, bit_of(0)), 4, way);
    for (int k = 0; k < BEATS; k++) beats[k] = pattern(line, k, 5);
    send_c('{opcode: C_RELEASE_DATA, param: MESI_M, client: client_t'(0), line: line}, beats,
           1'b0);
    wait_d(msg);
    expect_true(msg.hdr.opcode == D_RELEASE_ACK && msg.hdr.client == client_t'(0), "ReleaseAck");
    expect_true(acks.size() == 0, "unlocked release reports nothing");
    // Line now Dirty with no sharers: a new reader gets E and the released data
    send_a(0, acquire(REQ_ACQUIRE_S, other_client(0), line));
    wait_outcome(out);
    expect_true(out.kind == OUT_DONE, "hit after release");
    wait_d(msg);
    expect_true(msg.hdr.param == MESI_E, "no other holder: E");
    for (int k = 0; k < BEATS; k++) begin
      expect_true(msg.data[k] == pattern(line, k, 5), $sformatf("released data beat %0d", k));
    end
    // Release of a line not held: ReleaseAck and a protocol error
    errs.delete();
    send_c('{opcode: C_RELEASE, param: MESI_S, client: client_t'(0), line: make_line(77, 9)},
           beats, 1'b0);
    wait_d(msg);
    expect_true(msg.hdr.opcode == D_RELEASE_ACK, "ReleaseAck for a line not held");
    wait_quiet();
    expect_true(errs.size() == 1 && errs[0].kind == ERR_PROTOCOL, "protocol error logged");
    // Release into a live fill entry held by another client: ReleaseAck, error, no merge
    fills[0] = '{valid: 1'b1, line: make_line(78, 9), mshr: mshr_id_t'(2), op: B_PROBE_I};
    fill_holders[0] = bit_of(other_client(0));
    errs.delete();
    if (CLIENTS > 1) begin
      for (int k = 0; k < BEATS; k++) beats[k] = pattern(make_line(78, 9), k, 99);
      send_c(
          '{opcode: C_RELEASE_DATA, param: MESI_M, client: client_t'(0), line: make_line(78, 9)},
          beats, 1'b0);
      wait_d(msg);
      expect_true(msg.hdr.opcode == D_RELEASE_ACK, "ReleaseAck for a fill held by another client");
      wait_quiet();
      expect_true(errs.size() == 1 && errs[0].kind == ERR_PROTOCOL && acks.size() == 0,
                  $sformatf("stray release into a fill: %0d errors, %0d acks", errs.size(),
                            acks.size()));
      for (int k = 0; k < BEATS; k++) expect_true(!merge_seen[2][k], "stray release not merged");
      errs.delete();
      acks.delete();
    end
    // Release into a live fill entry the sender holds
    fill_holders[0] = bit_of(0);
    for (int k = 0; k < BEATS; k++) beats[k] = pattern(make_line(78, 9), k, 6);
    send_c(
        '{opcode: C_RELEASE_DATA, param: MESI_M, client: client_t'(0), line: make_line(78, 9)},
        beats, 1'b0);
    wait_d(msg);
    wait_quiet();
    fills[0].valid = 1'b0;
    expect_true(
        acks.size() == 1 && acks[0].kind == ACK_RELEASE_FILL &&
                acks[0].fill_id == fill_id_t'(2) && acks[0].dirty,
        "merge reported");
    for (int k = 0; k < BEATS; k++) begin
      expect_true(merge_seen[2][k] && merge_data[2][k] == beats[k], $sformatf("merge beat %0d", k));
    end
    acks.delete();
    gacks.delete();
    errs.delete();
    end_test("release");
  endtask

  task automatic test_victim();
    outcome_t out;
    work_t work;
    way_t way;
    int set = 11;
    line_t newline = make_line(200, set);
    start_test();
    // Fill every way of the set, Dirty, way w shared by client 0
    for (int w = 0; w < WAYS; w++) begin
      line_t line = make_line(100 + w, set);
      install(0, line, dir_of(line, L2_DIRTY, 1'b0, bit_of(0)), 7, way);
      expect_true(way == way_t'(w), $sformatf("invalid-first fill order: way %0d", way));
    end
    evt_writebacks = 0;
    send_a(0, acquire(REQ_ACQUIRE_M, 0, newline));
    wait_outcome(out);
    expect_true(out.kind == OUT_MISS && out.victim_valid && out.grant_cap == MESI_M,
                "full set: miss with a victim");
    expect_true(out.probe_mask == bit_of(0) && out.probe_op == B_PROBE_I, "victim probes");
    expect_true(out.victim_line == make_line(100 + int'(out.way), set), $sformatf(
                "victim line of way %0d", out.way));
    // Victim pass: Dirty line to writeback entry 3
    work = '0;
    work.kind = WORK_VICTIM;
    work.mshr = out.mshr;
    work.line = out.victim_line;
    work.way = out.way;
    work.wb_id = wb_id_t'(3);
    send_work(work);
    wait_quiet();
    expect_true(
        dones.size() == 1 && dones[0].kind == WORK_VICTIM && dones[0].wb_used &&
                dones[0].wb_id == wb_id_t'(3),
        "victim done with writeback");
    for (int k = 0; k < BEATS; k++) begin
      expect_true(wb_seen[3][k] && wb_data[3][k] == pattern(out.victim_line, k, 7), $sformatf(
                  "writeback beat %0d", k));
    end
    expect_true(evt_writebacks == 1, "writeback event");
    dones.delete();
    // All ways locked: the next miss waits on the set
    set_ways_locked[set] = '1;
    send_a(0, acquire(REQ_ACQUIRE_S, 0, make_line(201, set)));
    wait_outcome(out);
    expect_true(out.kind == OUT_PARK_SET, $sformatf("all ways locked: %s", out.kind.name()));
    set_ways_locked.delete();
    mshr_busy = '0;
    end_test("victim");
  endtask

  task automatic test_lock_and_errors();
    outcome_t out;
    d_msg_t msg;
    way_t way;
    line_t line = make_line(40, 13);
    req_t bad;
    start_test();
    install(0, line, dir_of(line, L2_CLEAN, 1'b0, '0), 8, way);
    // Locked by an MSHR: park
    locks[1] = '{valid: 1'b1, line: line, mshr: mshr_id_t'(MSHRS - 1), op: B_PROBE_I};
    send_a(0, acquire(REQ_ACQUIRE_S, 0, line));
    wait_outcome(out);
    expect_true(out.kind == OUT_PARK, $sformatf("locked line: %s", out.kind.name()));
    locks[1].valid = 1'b0;
    mshr_busy = '0;
    // No grant-ack entry: retry
    gack_avail = 1'b0;
    send_a(0, acquire(REQ_ACQUIRE_S, 0, line));
    wait_outcome(out);
    expect_true(out.kind == OUT_RETRY, $sformatf("no grant-ack entry: %s", out.kind.name()));
    gack_avail = 1'b1;
    mshr_busy  = '0;
    retry_keeps[out.mshr].valid = 1'b0;  // that MSHR is dropped, not replayed
    // Two acquires of one line back to back: the second sees the first's grant-ack lock
    fork
      send_a(0, acquire(REQ_ACQUIRE_S, 0, line));
      begin
        step();
        send_a(1, acquire(REQ_ACQUIRE_S, other_client(0), line));
      end
    join
    wait_outcome(out);
    expect_true(out.kind == OUT_DONE, "first of two hits");
    wait_outcome(out);
    expect_true(out.kind == OUT_PARK, $sformatf("second hit behind the first: %s", out.kind.name()
                ));
    wait_d(msg);
    mshr_busy = '0;
    gacks.delete();
    // Malformed request: denied AtomicAck; the fabric logs the protocol error
    errs.delete();
    bad = acquire(REQ_BAD, 0, line);
    bad.bad_opcode = A_ATOMIC;
    send_a(0, bad);
    wait_outcome(out);
    expect_true(out.kind == OUT_DONE, "bad request done");
    wait_d(msg);
    expect_true(msg.hdr.opcode == D_ATOMIC_ACK && msg.hdr.denied, "denied AtomicAck");
    wait_quiet();
    expect_true(errs.size() == 0, "bad request not logged again (the fabric logs it)");
    // ProbeAck nobody waits for: dropped and logged
    errs.delete();
    begin
      beat_data_t beats[BEATS];
      for (int k = 0; k < BEATS; k++) beats[k] = '0;
      send_c('{opcode: C_PROBE_ACK, param: MESI_I, client: client_t'(0), line: line}, beats,
             1'b0);
    end
    wait_quiet();
    expect_true(acks.size() == 0 && errs.size() == 1 && errs[0].kind == ERR_PROTOCOL,
                "unmatched ProbeAck");
    errs.delete();
    end_test("lock_and_errors");
  endtask

  task automatic test_atomic();
    outcome_t out;
    d_msg_t msg;
    way_t way;
    line_t line = make_line(50, 14);
    req_t amo;
    logic [63:0] old_word;
    start_test();
    install(0, line, dir_of(line, L2_CLEAN, 1'b0, '0), 9, way);
    amo = acquire(REQ_ATOMIC, 0, line);
    amo.amo_op = AMO_ADD;
    amo.amo_double = 1'b1;
    amo.offset = 6'd8;  // second 64-bit word of beat 0
    amo.operand = 64'd5;
    send_a(0, amo);
    wait_outcome(out);
    expect_true(out.kind == OUT_DONE, $sformatf("atomic on an unshared line: %s", out.kind.name()));
    wait_d(msg);
    old_word = pattern(line, 0, 9) >> 64;
    expect_true(msg.hdr.opcode == D_ATOMIC_ACK && !msg.hdr.denied, "AtomicAck");
    expect_true(msg.data[0][63:0] == old_word, $sformatf(
                "old value %h, expected %h", msg.data[0][63:0], old_word));
    wait_quiet();
    // The line is now Dirty with the sum: a reader gets E and the new word
    send_a(0, acquire(REQ_ACQUIRE_S, 0, line));
    wait_outcome(out);
    wait_d(msg);
    expect_true(msg.data[0][127:64] == old_word + 64'd5, "AMO result stored");
    gacks.delete();
    // Shared line: recall all copies, the requester's too
    send_a(0, amo);
    wait_outcome(out);
    expect_true(out.kind == OUT_PROBE && out.probe_op == B_PROBE_I && out.probe_mask == bit_of(0),
                "atomic recalls the sharers");
    mshr_busy = '0;
    end_test("atomic");
  endtask


  // Poisoned ReleaseData: stored poisoned (one POISON_IN report), read back corrupt
  // with a DATA_UE report per beat
  task automatic test_poison();
    outcome_t out;
    d_msg_t msg;
    way_t way;
    line_t line = make_line(60, 17);
    beat_data_t beats[BEATS];
    int unsigned poison_reports = 0;
    int unsigned ue_reports = 0;
    start_test();
    install(0, line, dir_of(line, L2_CLEAN, 1'b1, bit_of(0)), 11, way);
    errs.delete();
    for (int k = 0; k < BEATS; k++) beats[k] = pattern(line, k, 12);
    send_c('{opcode: C_RELEASE_DATA, param: MESI_M, client: client_t'(0), line: line}, beats,
           1'b1);
    wait_d(msg);
    wait_quiet();
    foreach (errs[i]) if (errs[i].kind == ERR_POISON_IN) poison_reports++;
    expect_true(poison_reports == 1 && errs.size() == 1, $sformatf(
                "poison in: %0d reports of %0d", poison_reports, errs.size()));
    expect_true(errs.size() > 0 && errs[0].line == line && errs[0].way == way,
                "poison report fields");
    errs.delete();
    send_a(0, acquire(REQ_ACQUIRE_S, 0, line));
    wait_outcome(out);
    wait_d(msg);
    expect_true(msg.hdr.opcode == D_GRANT_DATA && msg.corrupt == '1, $sformatf(
                "poisoned line read back corrupt %b", msg.corrupt));
    wait_quiet();
    foreach (errs[i]) if (errs[i].kind == ERR_DATA_UE && errs[i].line == line) ue_reports++;
    expect_true(ue_reports == BEATS, $sformatf("%0d DATA_UE reports", ue_reports));
    errs.delete();
    gacks.delete();
    end_test("poison");
  endtask

  // Stored-bit flips in the behavioral arrays (data word {set>>2, way, beat}; tag row set>>2)
  localparam int unsigned TAG_ROW_BITS = $bits(tag_row_t);
  logic data_flip = 1'b0;
  logic tag_flip = 1'b0;
  int   flip_sb;
  int   flip_addr;
  int   flip_bit;

  for (genvar sb = 0; sb < SUBBANKS; sb++) begin : g_inject
    always @(posedge clk) begin
      if (data_flip && flip_sb == sb) begin
        u_data.g_sb[sb].u_ram.g_behavioral.mem[flip_addr][flip_bit] <=
            !u_data.g_sb[sb].u_ram.g_behavioral.mem[flip_addr][flip_bit];
      end
      if (tag_flip && flip_sb == sb) begin
        u_tagdir.g_sb[sb].u_ram.g_behavioral.mem[flip_addr][flip_bit] <=
            !u_tagdir.g_sb[sb].u_ram.g_behavioral.mem[flip_addr][flip_bit];
      end
    end
  end

  task automatic flip_data_bit(input int set, input int way, input int beat, input int bit_index);
    flip_sb   = set % SUBBANKS;
    flip_addr = ((set / SUBBANKS) * WAYS + way) * BEATS + beat;
    flip_bit  = bit_index;
    data_flip = 1'b1;
    step();
    data_flip = 1'b0;
  endtask

  task automatic flip_parity_bit(input int set, input int way);
    flip_sb   = set % SUBBANKS;
    flip_addr = set / SUBBANKS;
    flip_bit  = TAG_ROW_BITS + way;
    tag_flip  = 1'b1;
    step();
    tag_flip = 1'b0;
  endtask

  // Single-bit data error corrected in flight and reported; tag parity error on the
  // hit way answers denied and leaves the row as it is
  task automatic test_array_errors();
    outcome_t out;
    d_msg_t msg;
    way_t way;
    int set = 18;
    line_t line = make_line(70, set);
    start_test();
    install(0, line, dir_of(line, L2_CLEAN, 1'b0, '0), 13, way);
    errs.delete();
    flip_data_bit(set, int'(way), BEATS - 1, 7);
    send_a(0, acquire(REQ_ACQUIRE_S, 0, line));
    wait_outcome(out);
    wait_d(msg);
    for (int k = 0; k < BEATS; k++) begin
      expect_true(msg.data[k] == pattern(line, k, 13), $sformatf("corrected beat %0d", k));
    end
    expect_true(msg.corrupt == '0, "corrected data is not corrupt");
    wait_quiet();
    expect_true(
        errs.size() == 1 && errs[0].kind == ERR_DATA_CE && errs[0].way == way &&
                errs[0].line == line,
        $sformatf("one DATA_CE report of %0d", errs.size()));
    errs.delete();
    gacks.delete();
    // Parity error on the hit way
    flip_parity_bit(set, int'(way));
    send_a(0, acquire(REQ_ACQUIRE_M, 0, line));
    wait_outcome(out);
    expect_true(out.kind == OUT_DONE, "parity error answered at once");
    wait_d(msg);
    expect_true(msg.hdr.opcode == D_GRANT && msg.hdr.denied, "denied Grant");
    wait_quiet();
    expect_true(errs.size() == 1 && errs[0].kind == ERR_TAG_PARITY && errs[0].way == way,
                "TAG_PARITY report");
    expect_true(gacks.size() == 0, "no grant-ack entry for a denied answer");
    // Row left as it is: the error persists
    errs.delete();
    send_a(0, acquire(REQ_ACQUIRE_S, 0, line));
    wait_outcome(out);
    wait_d(msg);
    expect_true(msg.hdr.denied, "still denied: row left as it is");
    flip_parity_bit(set, int'(way));  // repair for later tests
    errs.delete();
    mshr_busy = '0;
    end_test("array_errors");
  endtask

  // A miss right behind a grant in the same set must not take the granted way
  // Set/way CMO on a way held by a miss or fill: a way that reads valid (the evicting victim)
  // parks it as a waiter of that line, so later requests of the line queue behind it; an
  // invalid one (a clean victim already dropped) parks it on the set, so it meets the line
  // the fill writes; an unheld way goes on by address or ends
  task automatic test_cmo_held_way();
    outcome_t out;
    way_t way;
    int set = 19;  // unused by the other tests: the ways beside the line are invalid
    int empty_way;
    line_t line = make_line(60, set);
    start_test();
    install(0, line, dir_of(line, L2_CLEAN, 1'b0, '0), 3, way);
    empty_way = (int'(way) + 1) % WAYS;
    set_ways_locked[set] = way_mask_t'(1) << way;
    send_cmo(cmo_way_op(REQ_CMO_FLUSH, set, int'(way)));
    wait_outcome(out);
    expect_true(out.kind == OUT_PARK && out.line == line, $sformatf(
                "held valid way: %s", out.kind.name()));
    mshr_busy = '0;
    set_ways_locked[set] = way_mask_t'(1) << empty_way;
    send_cmo(cmo_way_op(REQ_CMO_FLUSH, set, empty_way));
    wait_outcome(out);
    expect_true(out.kind == OUT_PARK_WAY, $sformatf("held invalid way: %s", out.kind.name()));
    mshr_busy = '0;
    set_ways_locked.delete();
    send_cmo(cmo_way_op(REQ_CMO_FLUSH, set, int'(way)));
    wait_outcome(out);
    expect_true(out.kind == OUT_RELINE && out.line == line && out.way == way, $sformatf(
                "free valid way: %s", out.kind.name()));
    mshr_busy = '0;
    send_cmo(cmo_way_op(REQ_CMO_FLUSH, set, empty_way));
    wait_outcome(out);
    expect_true(out.kind == OUT_DONE, $sformatf("free invalid way: %s", out.kind.name()));
    mshr_busy = '0;
    wait_quiet();
    end_test("cmo_held_way");
  endtask

  // Walk row op: one S2 pass that answers OUT_ROW with the ways the walk visits (valid
  // ways for invalidate and flush, Dirty or owned for clean), every way a lock holder
  // holds and every way with a parity error, and changes nothing in the row
  task automatic test_cmo_row();
    outcome_t out;
    way_t way_clean;
    way_t way_dirty;
    way_t way_owned;
    way_mask_t valid;
    way_mask_t work_clean;
    way_mask_t held;
    int held_way;
    int set = SETS - 5;  // unused by the other tests
    line_t line_clean = make_line(70, set);
    line_t line_dirty = make_line(71, set);
    line_t line_owned = make_line(72, set);
    req_t row_op;
    start_test();
    install(0, line_clean, dir_of(line_clean, L2_CLEAN, 1'b0, '0), 4, way_clean);
    install(0, line_dirty, dir_of(line_dirty, L2_DIRTY, 1'b0, '0), 5, way_dirty);
    install(0, line_owned, dir_of(line_owned, L2_CLEAN, 1'b1, bit_of(0)), 6, way_owned);
    mshr_busy = '0;
    valid = (way_mask_t'(1) << way_clean) | (way_mask_t'(1) << way_dirty) |
        (way_mask_t'(1) << way_owned);
    work_clean = (way_mask_t'(1) << way_dirty) | (way_mask_t'(1) << way_owned);
    held_way = 0;
    while (valid[held_way]) held_way++;
    held = way_mask_t'(1) << held_way;
    rows.delete();
    for (int pass = 0; pass < 6; pass++) begin
      req_kind_e kind = (pass % 3 == 0) ? REQ_CMO_CLEAN :
          ((pass % 3 == 1) ? REQ_CMO_INVAL : REQ_CMO_FLUSH);
      way_mask_t expected = (kind == REQ_CMO_CLEAN) ? work_clean : valid;
      if (pass >= 3) begin
        set_ways_locked[set] = held;  // a miss or fill holds an invalid way
        expected = expected | held;
      end
      row_op = cmo_way_op(kind, set, 0);
      row_op.cmo_row = 1'b1;
      send_cmo(row_op);
      wait_outcome(out);
      step(2);
      expect_true(out.kind == OUT_ROW, $sformatf("row op %s: outcome %s", kind.name(),
                                                 out.kind.name()));
      expect_true(rows.size() == 1, $sformatf("row op %s: %0d row answers", kind.name(),
                                              rows.size()));
      if (rows.size() > 0) begin
        cmo_row_t answer = rows.pop_front();
        expect_true(int'(answer.set) == set && answer.ways == expected, $sformatf(
                    "row op %s held %0d: set %0d ways %b, expected %b", kind.name(), pass >= 3,
                    answer.set, answer.ways, expected));
      end
      rows.delete();
      mshr_busy = '0;
    end
    set_ways_locked.delete();
    // The row is unchanged: a clean hit on the Dirty line still finds it
    row_op = cmo_way_op(REQ_CMO_FLUSH, set, int'(way_dirty));
    send_cmo(row_op);
    wait_outcome(out);
    expect_true(out.kind == OUT_RELINE && out.line == line_dirty, $sformatf(
                "set/way op after the row ops: %s", out.kind.name()));
    mshr_busy = '0;
    // A parity error in a way not otherwise named puts it in the answer
    flip_parity_bit(set, int'(way_clean));
    row_op = cmo_way_op(REQ_CMO_CLEAN, set, 0);
    row_op.cmo_row = 1'b1;
    send_cmo(row_op);
    wait_outcome(out);
    step(2);
    expect_true(out.kind == OUT_ROW && rows.size() == 1, "row op with a parity error");
    if (rows.size() > 0) begin
      cmo_row_t answer = rows.pop_front();
      expect_true(answer.ways == (work_clean | (way_mask_t'(1) << way_clean)), $sformatf(
                  "row op with a parity error: ways %b", answer.ways));
    end
    rows.delete();
    mshr_busy = '0;
    wait_quiet();
    errs.delete();
    end_test("cmo_row");
  endtask

  task automatic test_victim_behind_grant();
    outcome_t out;
    d_msg_t msg;
    way_t way;
    int set = 15;
    start_test();
    for (int w = 0; w < WAYS; w++) begin
      line_t line = make_line(400 + w, set);
      install(0, line, dir_of(line, L2_CLEAN, 1'b0, '0), 20, way);
    end
    cfg.part_mask[0] = '0;
    cfg.part_mask[0][2] = 1'b1;
    fork
      send_a(0, acquire(REQ_ACQUIRE_S, 0, make_line(402, set)));
      begin
        step();
        send_a(1, acquire(REQ_ACQUIRE_S, 0, make_line(450, set)));
      end
    join
    wait_outcome(out);
    expect_true(out.kind == OUT_DONE && gacks.size() == 1 && gacks[0].way == way_t'(2),
                "hit on way 2");
    wait_outcome(out);
    expect_true(out.kind == OUT_PARK_SET, $sformatf(
                "only candidate is granted: %s way %0d", out.kind.name(), out.way));
    wait_d(msg);
    gacks.delete();
    mshr_busy = '0;
    // After the E the way can go; the grantee holds it, so it is probed
    send_a(0, acquire(REQ_ACQUIRE_S, 0, make_line(450, set)));
    wait_outcome(out);
    expect_true(
        out.kind == OUT_MISS && out.way == way_t'(2) && out.victim_valid &&
                out.probe_mask == bit_of(
        0), "partition picks way 2 after the E");
    cfg.part_mask[0] = '0;
    mshr_busy = '0;
    end_test("victim_behind_grant");
  endtask

  // Random hits from every candidate slot over installed lines: data and
  // throughput (one line per BEATS cycles at most, from the one data port)
  task automatic test_hit_stream();
    localparam int LINES = 16;
    line_t lines[LINES];
    way_t way;
    int unsigned sent = 0;
    int unsigned got = 0;
    int unsigned start_cycle;
    bit done_sending = 0;
    start_test();
    for (int i = 0; i < LINES; i++) begin
      lines[i] = make_line(300 + i, 20 + i);
      install(0, lines[i], dir_of(lines[i], L2_CLEAN, 1'b0, '1), 10 + i, way);
    end
    outcomes.delete();
    d_msgs.delete();
    start_cycle = cycle;
    for (int c = 0; c < ACAND; c++) begin
      automatic int slot = c;
      fork
        for (int n = 0; n < 12; n++) begin
          int pick = (slot * 5 + n * 3) % LINES;
          send_a(slot, acquire(REQ_ACQUIRE_S, slot % CLIENTS, lines[pick]));
          sent++;
        end
      join_none
    end
    while (got < ACAND * 12 && cycle - start_cycle < 4000) begin
      step();
      gacks.delete();  // E follows each grant at once
      while (outcomes.size() > 0) begin
        outcome_t out = outcomes.pop_front();
        void'(outcome_cycle.pop_front());
        // A same-line hit right behind a grant parks (grant-ack lock); count it
        if (out.kind != OUT_DONE) begin
          expect_true(out.kind == OUT_PARK, $sformatf("stream outcome %s", out.kind.name()));
          mshr_busy[out.mshr] = 1'b0;
          got++;
        end
      end
      while (d_msgs.size() > 0) begin
        d_msg_t msg = d_msgs.pop_front();
        int idx = -1;
        for (int i = 0; i < LINES; i++) begin
          if (msg.data[0] == pattern(lines[i], 0, 10 + i)) idx = i;
        end
        expect_true(idx >= 0, "hit data matches an installed line");
        if (idx >= 0) begin
          for (int k = 1; k < BEATS; k++) begin
            expect_true(msg.data[k] == pattern(lines[idx], k, 10 + idx), "hit data beat");
          end
        end
        got++;
      end
    end
    wait fork;
    expect_true(got == ACAND * 12, $sformatf("answered %0d of %0d", got, ACAND * 12));
    $display("  hit stream: %0d requests in %0d cycles", got, cycle - start_cycle);
    gacks.delete();
    end_test("hit_stream");
  endtask

  // S0 fairness (design review case): candidates 0 and 1 hit sets of tag sub-bank 0,
  // candidate 2 sets of sub-bank 1, all clean hits back to back. Candidate 1 must not
  // be passed over more than the skip limit plus the other candidates' round-robin
  // turns, and must issue within FAIR_WAIT cycles of being offered.
  localparam int FAIR_SKIP_LIMIT = 2;  // pyl2_pipe_s0_arb SKIP_LIMIT
  localparam int FAIR_OTHERS = 2;
  // Picks ahead of it: two RR turns of the others per skip, plus the skips; a pick every
  // 2 to 3 cycles (D pool of 4 slots of about 8 cycles), then at most a booking window
  localparam int FAIR_PICKS = (FAIR_SKIP_LIMIT + 1) * FAIR_OTHERS + FAIR_SKIP_LIMIT;
  localparam int FAIR_WAIT = 3 * FAIR_PICKS + 8;
  int unsigned fair_takes[3];
  int unsigned fair_base[3];

  function automatic int unsigned takes_of(input int slot);
    return fair_takes[slot] - fair_base[slot];
  endfunction

  always_ff @(posedge clk) begin
    for (int i = 0; i < 3 && i < ACAND; i++) if (acand.take[i]) fair_takes[i] <= fair_takes[i] + 1;
  end

  // One stream of N clean hits per candidate, D slots done `delay` cycles after their
  // last beat (the fabric's return latency sets the S0 cadence)
  task automatic fairness_phase(input line_t lines[3][4], input int delay);
    localparam int N = 40;
    int unsigned worst_wait = 0;
    int unsigned worst_picks = 0;
    int unsigned answered = 0;
    int unsigned start_cycle;
    int unsigned others_done_cycle = 0;
    d_delay = delay;
    outcomes.delete();
    d_msgs.delete();
    fair_base = fair_takes;
    start_cycle = cycle;
    for (int c = 0; c < 3; c++) begin
      automatic int slot = c;
      fork
        for (int n = 0; n < N; n++) begin
          int unsigned offered = cycle;
          int unsigned others_before = takes_of(0) + takes_of(2);
          send_a(slot, acquire(REQ_ACQUIRE_S, slot % CLIENTS, lines[slot][n%4]));
          if (slot == 1) begin
            int unsigned others = takes_of(0) + takes_of(2) - others_before;
            if (cycle - 1 - offered > worst_wait) worst_wait = cycle - 1 - offered;
            if (others > worst_picks) worst_picks = others;
          end
        end
      join_none
    end
    while (answered < 3 * N && cycle < start_cycle + 20000) begin
      step();
      gacks.delete();  // E follows each grant at once
      while (outcomes.size() > 0) begin
        outcome_t out = outcomes.pop_front();
        int unsigned at = outcome_cycle.pop_front();
        // as in the hit stream, a hit that meets a grant-ack lock parks; count it
        expect_true(out.kind == OUT_DONE || out.kind == OUT_PARK, $sformatf(
                    "fairness stream outcome %s line %h at %0d", out.kind.name(), out.line, at));
        if (out.kind == OUT_PARK) answered++;
        mshr_busy[out.mshr] = 1'b0;
      end
      while (d_msgs.size() > 0) begin
        void'(d_msgs.pop_front());
        answered++;
      end
      // 50 cycles after the other two streams are done, candidate 1 counts as starved;
      // E and parked MSHRs keep being served meanwhile, or its own locks would block it
      if (takes_of(0) >= N && takes_of(2) >= N && takes_of(1) < N) begin
        if (others_done_cycle == 0) others_done_cycle = cycle;
        else if (cycle - others_done_cycle >= 50) break;
      end
    end
    expect_true(takes_of(1) >= N, $sformatf(
                "D delay %0d: candidate 1 issued %0d of %0d while the others ran", delay,
                takes_of(1), N));
    expect_true(worst_picks <= FAIR_PICKS, $sformatf(
                "D delay %0d: candidate 1 passed over %0d times, bound %0d", delay, worst_picks,
                FAIR_PICKS));
    expect_true(worst_wait <= FAIR_WAIT, $sformatf(
                "D delay %0d: candidate 1 waited %0d cycles, bound %0d", delay, worst_wait,
                FAIR_WAIT));
    $display("  s0 fairness, D delay %0d: candidate 1 worst wait %0d cycles, %0d picks of others",
             delay, worst_wait, worst_picks);
    disable fork;
    acand.valid = '0;
    d_delay = 0;
    step(30);
    outcomes.delete();
    d_msgs.delete();
    gacks.delete();
    mshr_busy = '0;
  endtask

  task automatic test_s0_fairness();
    line_t lines[3][4];
    way_t way;
    int set_base[3] = '{36, 36, 37};  // sub-bank = set[1:0]
    start_test();
    if (ACAND < 3 || SETS < 64) begin
      expect_true(1'b1, "fewer than three candidates: no fairness case");
      end_test("s0_fairness");
      return;
    end
    for (int c = 0; c < 3; c++) begin
      for (int k = 0; k < 4; k++) begin
        lines[c][k] = make_line(500 + c, set_base[c] + 4 * k);
        install(0, lines[c][k], dir_of(lines[c][k], L2_CLEAN, 1'b0, '0), 30 + c, way);
      end
    end
    for (int delay = 0; delay < 4; delay++) fairness_phase(lines, delay);
    end_test("s0_fairness");
  endtask

  // Scrub requests seen on the data port, and whether any went to a beat outside `scrub_ok`
  int unsigned scrub_reqs;
  int unsigned scrub_reqs_at;  // to scrub_set/way/beat
  int scrub_set;
  int scrub_way;
  int scrub_beat;

  int unsigned scrub_loaded_slots;  // scrub ops S0 took while an A candidate waited

  always_ff @(posedge clk) begin
    if (u_pipe.scrub_take && (acand.valid != '0)) scrub_loaded_slots <= scrub_loaded_slots + 1;
    if (data_bus.req_valid && data_bus.req_op == DATA_SCRUB) begin
      scrub_reqs <= scrub_reqs + 1;
      if (int'(data_bus.req_set) == scrub_set && int'(data_bus.req_way) == scrub_way &&
          int'(data_bus.req_beat) == scrub_beat)
        scrub_reqs_at <= scrub_reqs_at + 1;
    end
  end

  function automatic int unsigned count_kind(input err_kind_e kind, input line_t line);
    int unsigned n = 0;
    foreach (errs[i]) if (errs[i].kind == kind && errs[i].line == line) n++;
    return n;
  endfunction

  // A corrected read queues its beat; the reread (scrub off) waits while the way is
  // held, then rewrites it once, logging nothing; a later read finds the beat good
  task automatic test_scrub_queue();
    outcome_t out;
    d_msg_t msg;
    way_t way;
    int set = 42;
    line_t line = make_line(600, set);
    int unsigned reqs_before;
    start_test();
    install(0, line, dir_of(line, L2_CLEAN, 1'b0, '0), 41, way);
    step(50);  // earlier tests' queued beats are reread by now
    errs.delete();
    scrub_set = set;
    scrub_way = int'(way);
    scrub_beat = 0;
    reqs_before = scrub_reqs_at;
    flip_data_bit(set, int'(way), 0, 3);
    send_a(0, acquire(REQ_ACQUIRE_S, 0, line));
    wait_outcome(out);
    wait_d(msg);
    expect_true(msg.data[0] == pattern(line, 0, 41) && msg.corrupt == '0, "corrected hit data");
    // the grant-ack entry holds the way until E: no rewrite meanwhile
    step(30);
    expect_true(scrub_reqs_at == reqs_before, $sformatf("%0d scrub rereads while the way is held",
                scrub_reqs_at - reqs_before));
    gacks.delete();  // E
    step(30);
    expect_true(scrub_reqs_at == reqs_before + 1, $sformatf("%0d scrub rereads after the E",
                scrub_reqs_at - reqs_before));
    expect_true(count_kind(ERR_DATA_CE, line) == 1 && errs.size() == 1, $sformatf(
                "one DATA_CE report, got %0d reports", errs.size()));
    send_a(0, acquire(REQ_ACQUIRE_S, 0, line));
    wait_outcome(out);
    wait_d(msg);
    gacks.delete();
    wait_quiet();
    expect_true(msg.data[0] == pattern(line, 0, 41), "data after the rewrite");
    expect_true(errs.size() == 1, $sformatf("read after the rewrite reports %0d errors",
                errs.size() - 1));
    errs.delete();
    mshr_busy = '0;
    end_test("scrub_queue");
  endtask

  // The walk (SCRUB_EN) finds a single-bit error nobody reads, logs it once with the
  // line's address and rewrites it; the next pass finds nothing. A double-bit error is
  // logged on each pass and left as it is.
  task automatic test_scrub_walk();
    way_t way;
    int set = 46;
    line_t line = make_line(610, set);
    line_t bad_line = make_line(611, set);
    way_t bad_way;
    int unsigned pass_cycles = SETS * WAYS * BEATS * 2;  // idle pipe: over one beat in 2 cycles
    int unsigned t0;
    start_test();
    install(0, line, dir_of(line, L2_CLEAN, 1'b0, '0), 42, way);
    install(0, bad_line, dir_of(bad_line, L2_CLEAN, 1'b0, '0), 43, bad_way);
    errs.delete();
    flip_data_bit(set, int'(way), BEATS - 1, 9);
    flip_data_bit(set, int'(bad_way), 0, 1);
    flip_data_bit(set, int'(bad_way), 0, 2);
    cfg.scrub_enable = 1'b1;
    t0 = cycle;
    while (count_kind(ERR_DATA_CE, line) == 0 && cycle - t0 < pass_cycles) step();
    expect_true(count_kind(ERR_DATA_CE, line) == 1, $sformatf("walk found the error: %0d reports",
                count_kind(ERR_DATA_CE, line)));
    foreach (errs[i]) begin
      if (errs[i].kind == ERR_DATA_CE) begin
        expect_true(errs[i].set == set_t'(set) && errs[i].way == way, "walk report set and way");
      end
    end
    step(pass_cycles);
    cfg.scrub_enable = 1'b0;
    step(20);
    expect_true(count_kind(ERR_DATA_CE, line) == 1, $sformatf(
                "after a second pass: %0d DATA_CE reports", count_kind(ERR_DATA_CE, line)));
    expect_true(count_kind(ERR_DATA_UE, bad_line) >= 1, $sformatf(
                "double-bit error logged by the walk: %0d", count_kind(ERR_DATA_UE, bad_line)));
    // (the poisoned line of the poison test reads uncorrectable on every pass)
    foreach (errs[i]) begin
      if (errs[i].kind == ERR_DATA_CE) begin
        expect_true(errs[i].line == line, $sformatf("walk CE report of another line %h",
                                                    errs[i].line));
      end
    end
    flip_data_bit(set, int'(bad_way), 0, 1);  // repair for later tests
    flip_data_bit(set, int'(bad_way), 0, 2);
    errs.delete();
    end_test("scrub_walk");
  endtask

  // Forced slots under a saturating hit stream: scrub still issues with SCRUB_INTERVAL
  task automatic test_scrub_interval();
    int unsigned reqs_before;
    start_test();
    if (SETS >= 64) begin
      // up to three hit streams, one per A candidate the build has, over lines this
      // test installs (the fairness test installs nothing with fewer than 3 candidates)
      int streams = (ACAND >= 3) ? 3 : ACAND;
      int answered = 0;
      int set_base[3] = '{50, 50, 51};
      int unsigned start_cycle;
      line_t lines[3][4];
      way_t way;
      for (int c = 0; c < streams; c++) begin
        for (int k = 0; k < 4; k++) begin
          lines[c][k] = make_line(700 + c, set_base[c] + 4 * k);
          install(0, lines[c][k], dir_of(lines[c][k], L2_CLEAN, 1'b0, '0), 50 + c, way);
        end
      end
      outcomes.delete();
      d_msgs.delete();
      mshr_busy = '0;
      cfg.scrub_enable = 1'b1;
      cfg.scrub_interval = 16'd8;
      reqs_before = scrub_loaded_slots;
      start_cycle = cycle;
      for (int c = 0; c < streams; c++) begin
        automatic int slot = c;
        fork
          for (int n = 0; n < 20; n++) begin
            send_a(slot, acquire(REQ_ACQUIRE_S, slot % CLIENTS, lines[slot][n%4]));
          end
        join_none
      end
      while (answered < 20 * streams && cycle - start_cycle < 20000) begin
        step();
        gacks.delete();
        while (outcomes.size() > 0) begin
          outcome_t out = outcomes.pop_front();
          void'(outcome_cycle.pop_front());
          mshr_busy[out.mshr] = 1'b0;
        end
        while (d_msgs.size() > 0) begin
          void'(d_msgs.pop_front());
          answered++;
        end
      end
      // a stream that hangs leaves its sender waiting for a take
      if (answered == 20 * streams) wait fork;
      else disable fork;
      acand.valid = '0;
      expect_true(answered == 20 * streams, $sformatf("hits answered under scrub: %0d", answered));
    end else begin
      cfg.scrub_enable = 1'b1;
      cfg.scrub_interval = 16'd8;
      reqs_before = scrub_loaded_slots;
      step(200);
    end
    // about one forced slot per 8 cycles of the stream
    expect_true(scrub_loaded_slots - reqs_before > 0, $sformatf("%0d scrub slots under load",
                scrub_loaded_slots - reqs_before));
    cfg.scrub_enable = 1'b0;
    cfg.scrub_interval = '0;
    step(20);
    end_test("scrub_interval");
  endtask

  // Forced rate under a saturating hit stream (interface specification, Registers,
  // SCRUB_INTERVAL): with SCRUB_EN and n > 0, no more than m = max(n, SCRUB_MIN) cycles pass
  // without a scrub op at S0, so between two takes there are at most m + 1 cycles; and the
  // hits still issue (RATE_A_WAIT below). No C or MSHR work runs.
  // Every candidate slot streams hits; two share one tag sub-bank and a third has another
  // (the fairness pattern), so candidates turn urgent.
  bit rate_on;
  bit rate_loaded;  // an A candidate was offered in every measured cycle
  int unsigned rate_last;
  int unsigned rate_worst;
  int unsigned rate_takes;
  // the streams' shared state (module scope: the forked senders see one copy)
  bit rate_stop;
  int unsigned rate_sent;
  int unsigned rate_senders_done;
  int unsigned rate_offered[ACAND];  // cycle the slot's current request was offered
  int unsigned rate_a_worst;  // longest offer-to-take wait of a request taken in the window
  int unsigned rate_a_takes;
  // SCRUB_MIN of the interface specification: 3 cycles with 256-bit data, 4 with 128-bit
  localparam int SCRUB_MIN_SPEC = (DATA_BITS == 256) ? 3 : 4;

  always_ff @(posedge clk) begin
    if (rate_on) begin
      if (acand.valid == '0) rate_loaded <= 1'b0;
      if (u_pipe.scrub_take) begin
        if (cycle - rate_last > rate_worst) rate_worst <= cycle - rate_last;
        rate_last  <= cycle;
        rate_takes <= rate_takes + 1;
      end
    end
  end

  // A hit that wants to go issues within RATE_A_WAIT(m): each forced interval of m + 1 cycles
  // leaves BEATS port cycles for a line read (m >= SCRUB_MIN), in a sub-bank other than the one
  // the last scrub op holds, so one hit issues per interval at least and, over two intervals, one
  // of any given sub-bank; round-robin and urgency put at most CANDS + SKIP_LIMIT issues ahead
  // of a waiting hit; plus a booking window for what was booked before it was offered.
  function automatic int unsigned rate_a_wait(input int m);
    return (ACAND + 1 + FAIR_SKIP_LIMIT + 1) * 2 * (m + 1) + pyl2_pipe_pkg::BOOK_LEN;
  endfunction

  task automatic test_scrub_forced_rate();
    localparam int LINES = 8;
    localparam int WINDOW = 400;
    int intervals[4] = '{1, 2, 4, SCRUB_MIN_SPEC};
    int set_of_line[4] = '{0, 1, 2, 39};  // one set per sub-bank, unused by the other tests
    int streams = ACAND;
    line_t lines[LINES];
    way_t way;
    int unsigned answered = 0;
    int unsigned t0;
    start_test();
    for (int i = 0; i < LINES; i++) begin
      lines[i] = make_line(1000 + i, set_of_line[i%4]);
      install(0, lines[i], dir_of(lines[i], L2_CLEAN, 1'b0, '1), 60 + i, way);
    end
    outcomes.delete();
    d_msgs.delete();
    mshr_busy = '0;
    rate_stop = 1'b0;
    rate_sent = 0;
    rate_senders_done = 0;
    for (int c = 0; c < streams; c++) begin
      automatic int slot = c;
      fork
        for (int k = 0; !rate_stop; k++) begin
          int unsigned waited;
          // lines i and i + 4 share set_of_line[i]
          int pick = (slot * 3 + k) % LINES;
          if (slot < 2) pick = 4 * (k % 2);
          else if (slot == 2) pick = 1 + 4 * (k % 2);
          rate_offered[slot] = cycle;
          send_a(slot, acquire(REQ_ACQUIRE_S, slot % CLIENTS, lines[pick]));
          waited = cycle - 1 - rate_offered[slot];
          if (rate_on) begin
            rate_a_takes++;
            if (waited > rate_a_worst) rate_a_worst = waited;
          end
          rate_sent++;
        end
        rate_senders_done++;
      join_none
    end
    foreach (intervals[j]) begin
      int n = intervals[j];
      int m = (n < SCRUB_MIN_SPEC) ? SCRUB_MIN_SPEC : n;
      int unsigned open_worst = 0;
      cfg.scrub_enable = 1'b1;
      cfg.scrub_interval = 16'(n);
      // the first slot after the interval is set may meet bookings made before it
      t0 = cycle;
      while (cycle - t0 < 3 * pyl2_pipe_pkg::BOOK_LEN) serve_stream(lines, answered);
      rate_last = cycle;
      rate_worst = 0;
      rate_takes = 0;
      rate_loaded = 1'b1;
      rate_a_worst = 0;
      rate_a_takes = 0;
      rate_on = 1'b1;
      t0 = cycle;
      while (cycle - t0 < WINDOW) serve_stream(lines, answered);
      rate_on = 1'b0;
      if (cycle - rate_last > rate_worst) rate_worst = cycle - rate_last;
      for (int c = 0; c < streams; c++) begin
        if (acand.valid[c] && cycle - rate_offered[c] > open_worst) begin
          open_worst = cycle - rate_offered[c];
        end
      end
      expect_true(rate_loaded, $sformatf("n = %0d: an A candidate waited in every cycle", n));
      expect_true(rate_worst <= m + 1, $sformatf(
                  "n = %0d: %0d cycles between two scrub ops under load, bound %0d", n, rate_worst,
                  m + 1));
      expect_true(rate_takes >= WINDOW / (m + 1), $sformatf(
                  "n = %0d: %0d scrub ops in %0d loaded cycles", n, rate_takes, WINDOW));
      expect_true(rate_a_takes > 0 && rate_a_worst <= rate_a_wait(m) && open_worst <= rate_a_wait(m),
                  $sformatf("n = %0d: %0d hits issued, longest wait %0d, oldest open %0d, bound %0d",
                            n, rate_a_takes, rate_a_worst, open_worst, rate_a_wait(m)));
      $display("  forced scrub n = %0d: %0d ops in %0d cycles, widest gap %0d; %0d hits, wait %0d",
               n, rate_takes, WINDOW, rate_worst, rate_a_takes, rate_a_worst);
      // the next interval starts from a drained stream
      cfg.scrub_enable = 1'b0;
      t0 = cycle;
      while (cycle - t0 < 50) serve_stream(lines, answered);
    end
    rate_stop = 1'b1;
    cfg.scrub_interval = '0;
    t0 = cycle;
    while ((rate_senders_done < streams || answered < rate_sent) && cycle - t0 < 2000) begin
      serve_stream(lines, answered);
    end
    disable fork;  // the senders have ended, or the check below fails
    acand.valid = '0;
    expect_true(rate_senders_done == streams, $sformatf("%0d of %0d streams ended",
                rate_senders_done, streams));
    expect_true(answered == rate_sent, $sformatf("hits answered: %0d of %0d", answered, rate_sent));
    gacks.delete();
    mshr_busy = '0;
    wait_quiet();
    end_test("scrub_forced_rate");
  endtask

  // One cycle of the hit stream's MSHR and D side: E at once, hit data checked
  task automatic serve_stream(input line_t lines[8], inout int unsigned answered);
    step();
    gacks.delete();
    while (outcomes.size() > 0) begin
      outcome_t out = outcomes.pop_front();
      void'(outcome_cycle.pop_front());
      // a same-line hit right behind a grant parks (grant-ack lock); count it
      if (out.kind != OUT_DONE) begin
        expect_true(out.kind == OUT_PARK, $sformatf("stream outcome %s", out.kind.name()));
        answered++;
      end
      mshr_busy[out.mshr] = 1'b0;
    end
    while (d_msgs.size() > 0) begin
      d_msg_t msg = d_msgs.pop_front();
      int idx = -1;
      for (int i = 0; i < 8; i++) if (msg.data[0] == pattern(lines[i], 0, 60 + i)) idx = i;
      expect_true(idx >= 0, "hit data matches an installed line");
      if (idx >= 0) begin
        for (int k = 1; k < BEATS; k++) begin
          expect_true(msg.data[k] == pattern(lines[idx], k, 60 + idx), "hit data beat");
        end
      end
      answered++;
    end
  endtask

  // DMA read hit: the beats and the done carry the adapter's tag. A DMA read parked on a
  // locked line only waits, so the holder's replay one or two stages behind it goes on
  // (with 128-bit data the replay's beats keep it three behind: that case needs 256 bits).
  task automatic test_dma_read();
    outcome_t out;
    d_msg_t msg;
    way_t way;
    line_t line = make_line(800, 5);
    mshr_id_t holder = mshr_id_t'(MSHRS - 1);
    dma_tag_t tag = dma_tag_t'(21);
    req_t read_req = '0;
    work_t work = '0;
    start_test();
    install(0, line, dir_of(line, L2_CLEAN, 1'b0, '0), 60, way);
    dma_beats.delete();
    dma_dones.delete();
    read_req.kind = REQ_DMA_READ;
    read_req.line = line;
    read_req.dma_tag = tag;
    send_dma(read_req);
    wait_outcome(out);
    expect_true(out.kind == OUT_DONE, $sformatf("DMA read hit: %s", out.kind.name()));
    wait_quiet();
    expect_true(dma_beats.size() == BEATS, $sformatf("%0d DMA beats", dma_beats.size()));
    foreach (dma_beats[i]) begin
      expect_true(dma_beats[i].tag == tag && dma_beats[i].beat == beat_t'(i), $sformatf(
                  "DMA beat %0d: tag %0d beat %0d", i, dma_beats[i].tag, dma_beats[i].beat));
      expect_true(dma_beats[i].data == pattern(line, i, 60) && dma_beats[i].error == '0,
                  $sformatf("DMA beat %0d data", i));
    end
    expect_true(dma_dones.size() == 1 && dma_dones[0].tag == tag && !dma_dones[0].error,
                $sformatf("%0d DMA dones", dma_dones.size()));
    // Holder's replay right behind a DMA read that parks on its line
    locks[2] = '{valid: 1'b1, line: line, mshr: holder, op: B_PROBE_I};
    mshr_busy[holder] = 1'b1;
    outcomes.delete();
    outcome_cycle.delete();
    read_req.dma_tag = tag + 1'b1;
    send_dma(read_req);
    work.kind = WORK_REPLAY;
    work.mshr = holder;
    work.req  = acquire(REQ_ACQUIRE_S, 0, line);
    send_work(work);
    wait_quiet();
    expect_true(outcomes.size() == 2, $sformatf("%0d outcomes", outcomes.size()));
    if (outcomes.size() == 2) begin
      expect_true(outcomes[0].kind == OUT_PARK && outcomes[0].mshr != holder, $sformatf(
                  "DMA on a locked line: %s", outcomes[0].kind.name()));
      expect_true(outcomes[1].kind == OUT_DONE && outcomes[1].mshr == holder, $sformatf(
                  "holder's replay behind the parked DMA: %s", outcomes[1].kind.name()));
      $display("  replay reached S2 %0d cycles behind the parked DMA read",
               outcome_cycle[1] - outcome_cycle[0]);
    end
    wait_d(msg);
    expect_true(msg.hdr.opcode == D_GRANT_DATA && !msg.hdr.denied, "replay granted");
    expect_true(dma_beats.size() == BEATS && dma_dones.size() == 1, "parked DMA sends nothing");
    locks[2].valid = 1'b0;
    outcomes.delete();
    outcome_cycle.delete();
    gacks.delete();
    mshr_busy = '0;
    end_test("dma_read");
  endtask

  // Prefetcher training: a demand miss and the first demand hit of a prefetched line
  // train (client, line); a later hit does not
  task automatic test_pf_train();
    outcome_t out;
    d_msg_t msg;
    way_t way;
    line_t line = make_line(810, 7);
    dir_entry_t dir = dir_of(line, L2_CLEAN, 1'b0, '0);
    int trainer = other_client(0);
    start_test();
    train_clients.delete();
    train_lines.delete();
    dir.prefetched = 1'b1;  // as a prefetch fill writes it: no sharers
    install(trainer, line, dir, 61, way);
    expect_true(train_lines.size() == 1, $sformatf("demand miss: %0d training events",
                                                   train_lines.size()));
    if (train_lines.size() > 0) begin
      expect_true(train_lines[0] == line && train_clients[0] == client_t'(trainer),
                  "miss trains its client and line");
    end
    train_clients.delete();
    train_lines.delete();
    for (int n = 0; n < 2; n++) begin
      send_a(0, acquire(REQ_ACQUIRE_S, 0, line));
      wait_outcome(out);
      wait_d(msg);
      gacks.delete();
      wait_quiet();
      expect_true(out.kind == OUT_DONE && msg.hdr.opcode == D_GRANT_DATA, $sformatf(
                  "hit %0d on the prefetched line: %s", n, out.kind.name()));
      expect_true(train_lines.size() == ((n == 0) ? 1 : 0), $sformatf(
                  "hit %0d: %0d training events", n, train_lines.size()));
      if (n == 0 && train_lines.size() > 0) begin
        expect_true(train_lines[0] == line && train_clients[0] == client_t'(0),
                    "first hit trains its client and line");
      end
      train_clients.delete();
      train_lines.delete();
    end
    mshr_busy = '0;
    end_test("pf_train");
  endtask

  // Secondary misses (the bank contract's rules): an AcquireS meeting an AcquireS lead
  // joins it (HITS), any acquire meeting a prefetch lead adopts it (PF_USEFUL and HITS); an
  // AcquireM of an AcquireS lead, a waiter on the line or a lead past its first beat parks.
  // Neither takes a grant-ack entry, opens a D message or writes the row.
  task automatic test_merge();
    outcome_t out;
    line_t line = make_line(52, 21);
    mshr_id_t lead_id = mshr_id_t'(MSHRS - 1);
    int unsigned d_before;
    int unsigned hits_before;
    int unsigned useful_before;
    int unsigned trains_before;
    start_test();
    locks[2] = '{valid: 1'b1, line: line, mshr: lead_id, op: B_PROBE_I};
    leads[0] = '{valid: 1'b1, line: line, mshr: lead_id, op: B_PROBE_I};
    d_before = d_msgs.size();
    hits_before = evt_hits;
    useful_before = evt_pf_useful;
    gacks.delete();
    // AcquireS lead, window open
    merge_join_open = 1'b1;
    send_a(0, acquire(REQ_ACQUIRE_S, 1, line));
    wait_outcome(out);
    expect_true(out.kind == OUT_JOIN && out.lead == lead_id, $sformatf(
                "AcquireS of an AcquireS lead: %s lead %0d", out.kind.name(), out.lead));
    mshr_busy = '0;
    send_a(0, acquire(REQ_ACQUIRE_M, 1, line));
    wait_outcome(out);
    expect_true(out.kind == OUT_PARK, $sformatf("AcquireM of an AcquireS lead: %s",
                                                out.kind.name()));
    mshr_busy = '0;
    line_waiters = 1'b1;
    send_a(0, acquire(REQ_ACQUIRE_S, 1, line));
    wait_outcome(out);
    expect_true(out.kind == OUT_PARK, $sformatf("AcquireS behind a waiter: %s", out.kind.name()));
    line_waiters = 1'b0;
    mshr_busy = '0;
    merge_join_open = 1'b0;
    send_a(0, acquire(REQ_ACQUIRE_S, 1, line));
    wait_outcome(out);
    expect_true(out.kind == OUT_PARK, $sformatf("AcquireS after the lead's first beat: %s",
                                                out.kind.name()));
    mshr_busy = '0;
    // prefetch lead: every acquire kind adopts it; an atomic parks
    merge_adopt_open = 1'b1;
    trains_before = train_lines.size();
    send_a(0, acquire(REQ_ACQUIRE_M, 0, line, 1'b1));
    wait_outcome(out);
    expect_true(out.kind == OUT_ADOPT && out.lead == lead_id, $sformatf(
                "AcquireM fromS of a prefetch lead: %s", out.kind.name()));
    mshr_busy = '0;
    begin
      req_t amo = acquire(REQ_ATOMIC, 0, line);
      amo.amo_double = 1'b1;
      send_a(0, amo);
      wait_outcome(out);
      expect_true(out.kind == OUT_PARK, $sformatf("Atomic on a prefetch lead: %s", out.kind.name()));
      mshr_busy = '0;
    end
    merge_adopt_open = 1'b0;
    wait_quiet();
    expect_true(d_msgs.size() == d_before, "no D message from the pipe for a join or adopt");
    expect_true(gacks.size() == 0, "no grant-ack entry taken at S2");
    expect_true(evt_pf_useful == useful_before + 1 && evt_hits == hits_before + 2,
                $sformatf("join counts HITS, adopt PF_USEFUL and HITS: %0d, %0d",
                          evt_pf_useful - useful_before, evt_hits - hits_before));
    expect_true(train_lines.size() == trains_before + 1, "adopt trains the prefetcher");
    locks[2].valid = 1'b0;
    leads[0].valid = 1'b0;
    train_lines.delete();
    train_clients.delete();
    end_test("merge");
  endtask

  // A dataless Release of a line held in a live fill entry, offered with that entry's
  // FILL: the pipe takes the FILL only after the merge is reported (the entry rewrites a
  // line whose merge lands after its FILL was loaded, so the final row is not checked here)
  task automatic test_release_before_fill();
    outcome_t out;
    d_msg_t msg;
    work_t work = '0;
    beat_data_t beats[BEATS];
    line_t line = make_line(830, 10);
    int unsigned fill_take = 0;
    start_test();
    send_a(0, acquire(REQ_ACQUIRE_S, 0, line));
    wait_outcome(out);
    expect_true(out.kind == OUT_MISS, $sformatf("cold acquire: %s", out.kind.name()));
    // The fill entry granted E to client 0 before its FILL pass
    fills[1] = '{valid: 1'b1, line: line, mshr: mshr_id_t'(1), op: B_PROBE_I};
    fill_holders[1] = bit_of(0);
    for (int k = 0; k < BEATS; k++) fill_data[1][k] = pattern(line, k, 64);
    work.kind = WORK_FILL;
    work.mshr = out.mshr;
    work.line = line;
    work.way = out.way;
    work.fill_id = fill_id_t'(1);
    work.fill_dir = dir_of(line, L2_CLEAN, 1'b1, bit_of(0));
    mshr_busy[out.mshr] = 1'b0;
    release_fill_ack_cycle = 0;
    acks.delete();
    for (int k = 0; k < BEATS; k++) beats[k] = '0;
    fork
      send_c('{opcode: C_RELEASE, param: MESI_E, client: client_t'(0), line: line}, beats, 1'b0);
      begin
        send_work(work);
        fill_take = cycle - 1;
      end
    join
    wait_d(msg);
    expect_true(msg.hdr.opcode == D_RELEASE_ACK && msg.hdr.client == client_t'(0), "ReleaseAck");
    wait_quiet();
    expect_true(
        acks.size() == 1 && acks[0].kind == ACK_RELEASE_FILL && acks[0].fill_id == fill_id_t'(1) &&
                !acks[0].dirty,
        $sformatf("release merge reported: %0d acks", acks.size()));
    expect_true(release_fill_ack_cycle != 0 && fill_take > release_fill_ack_cycle, $sformatf(
                "FILL taken at %0d, merge reported at %0d", fill_take, release_fill_ack_cycle));
    expect_true(dones.size() == 1 && dones[0].kind == WORK_FILL, "FILL done");
    dones.delete();
    acks.delete();
    fills[1].valid = 1'b0;
    gacks.delete();
    mshr_busy = '0;
    end_test("release_before_fill");
  endtask

  // Tag parity error in another way of the set: a miss cannot trust the row and is
  // denied, the row left as it is; a hit on a good way is served (a line has one way,
  // and that way's entry checks good)
  task automatic test_parity_other_way();
    outcome_t out;
    d_msg_t msg;
    int set = 8;
    line_t good = make_line(820, set);
    line_t bad = make_line(821, set);
    way_t good_way;
    way_t bad_way;
    start_test();
    install(0, good, dir_of(good, L2_CLEAN, 1'b0, '0), 62, good_way);
    install(0, bad, dir_of(bad, L2_CLEAN, 1'b0, '0), 63, bad_way);
    errs.delete();
    flip_parity_bit(set, int'(bad_way));
    send_a(0, acquire(REQ_ACQUIRE_S, 0, make_line(822, set)));
    wait_outcome(out);
    wait_d(msg);
    expect_true(msg.hdr.opcode == D_GRANT && msg.hdr.denied, $sformatf(
                "miss in a set with a parity error: %s denied %b", msg.hdr.opcode.name(),
                msg.hdr.denied));
    wait_quiet();
    expect_true(errs.size() == 1 && errs[0].kind == ERR_TAG_PARITY, "TAG_PARITY report");
    errs.delete();
    mshr_busy = '0;
    send_a(0, acquire(REQ_ACQUIRE_S, 0, good));
    wait_outcome(out);
    wait_d(msg);
    expect_true(out.kind == OUT_DONE && msg.hdr.opcode == D_GRANT_DATA && !msg.hdr.denied,
                $sformatf("hit beside the bad way: %s %s denied %b", out.kind.name(),
                          msg.hdr.opcode.name(), msg.hdr.denied));
    for (int k = 0; k < BEATS; k++) begin
      expect_true(msg.data[k] == pattern(good, k, 62), $sformatf("hit data beat %0d", k));
    end
    gacks.delete();
    wait_quiet();
    errs.delete();
    mshr_busy = '0;
    end_test("parity_other_way");
  endtask

  // A clean hit with no free grant-ack entry (OUT_RETRY) waits in its MSHR for the line
  // in its hit way: the outcome names that way, which the MSHR keeps while it waits, so no
  // same-set miss evicts the line, neither right behind it (the S3 lock) nor later (the MSHR)
  task automatic test_retry_way();
    outcome_t out;
    outcome_t retry_out;
    d_msg_t msg;
    way_t way;
    int set = 12;  // unused by the other tests
    int hit_way = 2;  // the third line of an empty set, invalid ways taken first
    int missing = other_client(0);
    line_t lines[3];
    start_test();
    for (int w = 0; w < 3; w++) begin
      lines[w] = make_line(900 + w, set);
      install(0, lines[w], dir_of(lines[w], L2_CLEAN, 1'b0, '0), 64, way);
      expect_true(way == way_t'(w), $sformatf("invalid-first fill order: way %0d", way));
    end
    mshr_busy = '0;
    // The other client's misses may take only the hit way
    cfg.part_mask[missing] = '0;
    cfg.part_mask[missing][hit_way] = 1'b1;
    gack_avail = 1'b0;
    fork
      send_a(0, acquire(REQ_ACQUIRE_S, 0, lines[hit_way]));
      begin
        step();
        send_a(1, acquire(REQ_ACQUIRE_S, missing, make_line(950, set)));
      end
    join
    wait_outcome(retry_out);
    expect_true(retry_out.kind == OUT_RETRY && retry_out.line == lines[hit_way], $sformatf(
                "no grant-ack entry: %s", retry_out.kind.name()));
    expect_true(retry_out.way == way_t'(hit_way), $sformatf("retry way %0d, hit way %0d",
                                                            retry_out.way, hit_way));
    wait_outcome(out);
    expect_true(out.kind == OUT_PARK_SET, $sformatf(
                "miss right behind the retry: %s way %0d", out.kind.name(), out.way));
    send_a(1, acquire(REQ_ACQUIRE_S, missing, make_line(951, set)));
    wait_outcome(out);
    expect_true(out.kind == OUT_PARK_SET, $sformatf(
                "miss while the retry waits: %s way %0d", out.kind.name(), out.way));
    // An entry frees: the replay (its own way lock not seen) still hits, with the line's data
    gack_avail = 1'b1;
    begin
      work_t work = '0;
      work.kind = WORK_REPLAY;
      work.mshr = retry_out.mshr;
      work.req  = acquire(REQ_ACQUIRE_S, 0, lines[hit_way]);
      send_work(work);
    end
    wait_outcome(out);
    expect_true(out.kind == OUT_DONE, $sformatf("replay: %s", out.kind.name()));
    wait_d(msg);
    expect_true(msg.hdr.opcode == D_GRANT_DATA && msg.hdr.param == MESI_E, "replay grants E");
    for (int k = 0; k < BEATS; k++) begin
      expect_true(msg.data[k] == pattern(lines[hit_way], k, 64), $sformatf(
                  "replay data beat %0d", k));
    end
    expect_true(gacks.size() == 1 && gacks[0].way == way_t'(hit_way),
                "grant-ack entry on the hit way");
    gacks.delete();
    cfg.part_mask[missing] = '0;
    mshr_busy = '0;
    wait_quiet();
    end_test("retry_way");
  endtask

  // Way claims in the S2 victim choice (the cam's claimed_ways): a claimed way is no candidate.
  // The only unlocked way of the partition claimed: the acquire waits on the set (OUT_PARK_SET)
  // blocked by the claim and claims its partition; every way locked: it waits, not blocked; the
  // empty mask stands for every way. A miss claims nothing.
  task automatic test_park_set_claim();
    outcome_t out;
    int set = 16;  // unused by the other tests: every way invalid
    way_mask_t part = way_mask_t'(4'b0110);
    int unsigned misses;
    start_test();
    cfg.part_mask[0] = part;
    misses = evt_misses;
    set_ways_locked[set] = way_mask_t'(4'b0010);
    set_ways_claimed[set] = way_mask_t'(4'b0100);
    send_a(0, acquire(REQ_ACQUIRE_S, 0, make_line(1100, set)));
    wait_outcome(out);
    mshr_busy = '0;  // the scripted MSHR side frees each parked or missing op
    expect_true(out.kind == OUT_PARK_SET && evt_misses == misses && gacks.size() == 0, $sformatf(
                "only free way of the partition claimed: %s way %0d", out.kind.name(), out.way));
    expect_true(out.claim_ways == part && out.claim_blocked, $sformatf(
                "claims its partition, blocked by the claim: claim %b, blocked %0d",
                out.claim_ways,
                out.claim_blocked
                ));
    set_ways_locked[set] = part;
    set_ways_claimed.delete();
    send_a(0, acquire(REQ_ACQUIRE_S, 0, make_line(1101, set)));
    wait_outcome(out);
    mshr_busy = '0;
    expect_true(out.kind == OUT_PARK_SET && out.claim_ways == part && !out.claim_blocked, $sformatf(
                "partition locked: %s, claim %b, blocked %0d",
                out.kind.name(),
                out.claim_ways,
                out.claim_blocked
                ));
    // claims outside the partition leave its free way to the miss
    set_ways_locked[set]  = way_mask_t'(4'b0010);
    set_ways_claimed[set] = way_mask_t'(4'b1001);
    send_a(0, acquire(REQ_ACQUIRE_S, 0, make_line(1102, set)));
    wait_outcome(out);
    mshr_busy = '0;
    expect_true(
        out.kind == OUT_MISS && out.way == way_t'(2) && out.claim_ways == '0 && !out.claim_blocked,
        $sformatf(
        "claims outside the partition: %s way %0d claim %b",
        out.kind.name(),
        out.way,
        out.claim_ways
        ));
    // invalid first passes over a claimed invalid way
    set_ways_locked.delete();
    set_ways_claimed[set] = way_mask_t'(4'b0010);
    send_a(0, acquire(REQ_ACQUIRE_S, 0, make_line(1103, set)));
    wait_outcome(out);
    mshr_busy = '0;
    expect_true(out.kind == OUT_MISS && out.way == way_t'(2), $sformatf(
                "claimed invalid way 1 passed over: %s way %0d", out.kind.name(), out.way));
    // empty mask: every way; all but way 3 locked, way 3 claimed
    cfg.part_mask[0] = '0;
    set_ways_locked[set] = ~(way_mask_t'(1) << 3);
    set_ways_claimed[set] = way_mask_t'(1) << 3;
    send_a(0, acquire(REQ_ACQUIRE_M, 0, make_line(1104, set)));
    wait_outcome(out);
    mshr_busy = '0;
    expect_true(
        out.kind == OUT_PARK_SET && out.claim_ways == '1 && out.claim_blocked, $sformatf(
        "empty mask: %s, claim %b, blocked %0d", out.kind.name(), out.claim_ways, out.claim_blocked
        ));
    set_ways_locked.delete();
    set_ways_claimed.delete();
    mshr_busy = '0;
    wait_quiet();
    end_test("park_set_claim");
  endtask

  // A set/way operation that parks claims its way from every miss: on a held valid way
  // (OUT_PARK, a waiter of the way's line) and on a held invalid way (OUT_PARK_WAY); on a free
  // way (OUT_RELINE, OUT_DONE) it claims nothing
  task automatic test_cmo_park_claim();
    outcome_t out;
    way_t way;
    int set = 38;  // unused by the other tests
    int empty_way;
    line_t line = make_line(1110, set);
    start_test();
    install(0, line, dir_of(line, L2_CLEAN, 1'b0, '0), 5, way);
    empty_way = (int'(way) + 1) % WAYS;
    mshr_busy = '0;
    set_ways_locked[set] = way_mask_t'(1) << way;
    send_cmo(cmo_way_op(REQ_CMO_FLUSH, set, int'(way)));
    wait_outcome(out);
    expect_true(
        out.kind == OUT_PARK && out.line == line &&
                    out.claim_ways == (way_mask_t'(1) << way) && !out.claim_blocked,
        $sformatf("held valid way: %s, claim %b", out.kind.name(), out.claim_ways));
    mshr_busy = '0;
    set_ways_locked[set] = way_mask_t'(1) << empty_way;
    send_cmo(cmo_way_op(REQ_CMO_CLEAN, set, empty_way));
    wait_outcome(out);
    expect_true(
        out.kind == OUT_PARK_WAY && out.claim_ways == (way_mask_t'(1) << empty_way) &&
                    !out.claim_blocked,
        $sformatf("held invalid way: %s, claim %b", out.kind.name(), out.claim_ways));
    mshr_busy = '0;
    set_ways_locked.delete();
    send_cmo(cmo_way_op(REQ_CMO_FLUSH, set, int'(way)));
    wait_outcome(out);
    expect_true(out.kind == OUT_RELINE && out.claim_ways == '0, $sformatf(
                "free valid way: %s, claim %b", out.kind.name(), out.claim_ways));
    mshr_busy = '0;
    send_cmo(cmo_way_op(REQ_CMO_FLUSH, set, empty_way));
    wait_outcome(out);
    expect_true(out.kind == OUT_DONE && out.claim_ways == '0, $sformatf(
                "free invalid way: %s, claim %b", out.kind.name(), out.claim_ways));
    mshr_busy = '0;
    wait_quiet();
    end_test("cmo_park_claim");
  endtask

  initial begin
    for (int i = 0; i < 8; i++) begin
      locks[i].valid   = 0;
      probers[i].valid = 0;
      fills[i].valid   = 0;
    end
    hold_d = 1'b0;
    rst_n  = 1'b0;
    step(4);
    rst_n = 1'b1;
    while (!tagdir_bus.init_done) step();
    step(2);
    test_miss_fill_hit();
    test_probe_replay();
    test_release();
    test_victim();
    test_lock_and_errors();
    test_atomic();
    test_poison();
    test_array_errors();
    test_victim_behind_grant();
    test_cmo_held_way();
    test_hit_stream();
    test_s0_fairness();
    test_scrub_queue();
    test_scrub_walk();
    test_scrub_interval();
    test_dma_read();
    test_pf_train();
    test_release_before_fill();
    test_parity_other_way();
    test_merge();
    test_cmo_row();
    test_retry_way();
    test_scrub_forced_rate();
    test_park_set_claim();
    test_cmo_park_claim();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog: a hang ends the run as a failure
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: no end after %0d cycles, %0d tests done", cycle, passed + failed);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule

