// pyl2_pf unit test: training sequences against a transaction-level model of the
// stride rule (doc/architecture.rst, prefetcher), with random take delays.

module tb_pf;
  import pyl2_pkg::*;

  localparam bank_t BANK_ID = bank_t'((BANKS > 1) ? 1 : 0);
  localparam int PAGE_SHIFT = 6 - BANK_BITS;  // bank-local lines per 4 KiB page, log2
  localparam int STRIDE_LIMIT = 1 << (PF_STRIDE_W - 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic    enable;
  logic    train_valid;
  client_t train_client;
  line_t   train_line;
  logic    pf_valid;
  req_t    pf_req;
  logic    pf_take;

  pyl2_pf u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .bank_id_i(BANK_ID),
      .enable_i(enable),
      .train_valid_i(train_valid),
      .train_client_i(train_client),
      .train_line_i(train_line),
      .pf_valid_o(pf_valid),
      .pf_req_o(pf_req),
      .pf_take_i(pf_take)
  );

  int passed = 0;
  int failed = 0;
  int errors = 0;
  int take_chance = 100;  // percent of cycles S0 takes a waiting request

  function automatic void fail(input string what);
    $display("  FAIL %s", what);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model: one stream per client (interface specification, prefetcher), taken
  // in order of first training
  // ---------------------------------------------------------------------------
  typedef struct {
    bit valid;
    int client;
    longint last;
    int stride;
    bit confirmed;
    longint next;
    int budget;
  } stream_t;

  stream_t model[CLIENTS];
  int model_ptr;
  longint expected[$];  // bank-local indices, in issue order
  longint idx_mask = (longint'(1) << IDX_W) - 1;

  function automatic longint wrap(input longint value);
    return value & idx_mask;
  endfunction

  // a - b as a signed difference modulo the index width
  function automatic longint diff_of(input longint a, input longint b);
    longint d = wrap(a - b);
    if (d >= (longint'(1) << (IDX_W - 1))) d -= (longint'(1) << IDX_W);
    return d;
  endfunction

  function automatic bit fits(input longint d);
    return (d != 0) && (d >= -STRIDE_LIMIT) && (d < STRIDE_LIMIT);
  endfunction

  function automatic void model_reset();
    foreach (model[s]) model[s] = '{default: 0};
    model_ptr = 0;
    expected.delete();
  endfunction

  function automatic void model_train(input int client, input longint idx);
    int s = -1;
    longint delta;
    foreach (model[i]) if (model[i].valid && model[i].client == client) s = i;
    if (s < 0) begin
      model[model_ptr] = '{valid: 1, client: client, last: idx, default: 0};
      model_ptr = (model_ptr + 1) % CLIENTS;
      return;
    end
    delta = diff_of(idx, model[s].last);
    if (delta == 0) return;
    model[s].last = idx;
    if (fits(delta) && delta == model[s].stride) begin
      longint ahead = diff_of(model[s].next, idx);
      bit ahead_ok = fits(ahead) && ((ahead < 0) == (model[s].stride < 0));
      if (model[s].confirmed && ahead_ok) begin
        if (model[s].budget < PF_DEGREE) model[s].budget++;
      end else begin
        model[s].next   = wrap(idx + model[s].stride);
        model[s].budget = PF_DEGREE;
      end
      model[s].confirmed = 1;
    end else begin
      model[s].stride = fits(delta) ? int'(delta) : 0;
      model[s].confirmed = 0;
      model[s].budget = 0;
    end
    // issue everything the stream may, inside the page of its last event
    while (model[s].confirmed && model[s].budget > 0 &&
           (model[s].next >> PAGE_SHIFT) == (model[s].last >> PAGE_SHIFT)) begin
      expected.push_back(model[s].next);
      model[s].next = wrap(model[s].next + model[s].stride);
      model[s].budget--;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers and the S0 side
  // ---------------------------------------------------------------------------
  longint seen[$];

  always @(posedge clk) begin
    if (rst_n && pf_valid && pf_take) begin
      if (pf_req.kind != REQ_PREFETCH) fail("request kind");
      if (bank_of(pf_req.line) != BANK_ID) fail($sformatf("line %h not in bank", pf_req.line));
      seen.push_back(longint'(idx_of(pf_req.line)));
    end
  end

  always @(negedge clk) begin
    pf_take <= pf_valid && ($urandom_range(99) < take_chance);
  end

  task automatic train(input int client, input longint idx);
    @(negedge clk);
    train_valid  = 1'b1;
    train_client = client_t'(client);
    train_line   = line_of(BANK_ID, idx_t'(idx));
    @(negedge clk);
    train_valid = 1'b0;
  endtask

  // one event, then wait until the prefetcher has drained, then compare with the model
  task automatic event_and_drain(input int client, input longint idx);
    int quiet = 0;
    train(client, idx);
    model_train(client, idx);
    while (quiet < 12) begin
      @(negedge clk);
      quiet = pf_valid ? 0 : quiet + 1;
    end
  endtask

  task automatic compare(input string name);
    if (seen.size() != expected.size()) begin
      fail($sformatf("%s: %0d prefetches, model %0d", name, seen.size(), expected.size()));
    end
    for (int i = 0; i < seen.size() && i < expected.size(); i++) begin
      if (seen[i] != expected[i]) begin
        fail($sformatf("%s: prefetch %0d at index %h, model %h", name, i, seen[i], expected[i]));
        break;
      end
    end
    seen.delete();
    expected.delete();
  endtask

  task automatic start(input bit pf_on);
    @(negedge clk);
    rst_n = 1'b0;
    enable = pf_on;
    train_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    seen.delete();
    errors = 0;
  endtask

  task automatic finish(input string name);
    int count = seen.size();
    compare(name);
    if (errors == 0) begin
      $display("PASS %s (%0d prefetches)", name, count);
      passed++;
    end else begin
      $display("FAIL %s", name);
      failed++;
    end
  endtask

  // a page-aligned base index well inside the index space
  function automatic longint page_base(input int page);
    return longint'(page + 5) << PAGE_SHIFT;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_disabled();
    start(1'b0);
    for (int k = 0; k < 6; k++) begin
      train(0, page_base(0) + k);
      repeat (4) @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (seen.size() != 0) fail($sformatf("disabled: %0d prefetches", seen.size()));
    finish("disabled");
  endtask

  task automatic test_unit_stride();
    start(1'b1);
    for (int k = 0; k < 8; k++) event_and_drain(0, page_base(1) + k);
    if (expected.size() == 0) fail("unit stride: the model expects nothing");
    finish("unit_stride");
  endtask

  task automatic test_negative_stride();
    longint top = page_base(2) + (longint'(1) << PAGE_SHIFT) - 1;
    start(1'b1);
    for (int k = 0; k < 6; k++) event_and_drain(1 % CLIENTS, top - 2 * k);
    finish("negative_stride");
  endtask

  // a stream that runs to the end of its page issues nothing past it
  task automatic test_page_end();
    longint base = page_base(3);
    longint last = base + (longint'(1) << PAGE_SHIFT) - 1;
    start(1'b1);
    for (longint i = last - 3; i <= last + 2; i++) event_and_drain(0, i);
    foreach (seen[i]) begin
      if ((seen[i] >> PAGE_SHIFT) != ((last - 3) >> PAGE_SHIFT) &&
          (seen[i] >> PAGE_SHIFT) != ((last + 2) >> PAGE_SHIFT)) begin
        fail($sformatf("page end: %h outside the trained pages", seen[i]));
      end
    end
    finish("page_end");
  endtask

  // a stride change restarts confirmation; equal indices do not train
  task automatic test_retrain();
    longint base = page_base(4);
    start(1'b1);
    event_and_drain(0, base);
    event_and_drain(0, base + 1);
    event_and_drain(0, base + 1);
    event_and_drain(0, base + 2);
    event_and_drain(0, base + 5);
    event_and_drain(0, base + 8);
    event_and_drain(0, base + 11);
    event_and_drain(0, base + 200);  // out of stride range
    event_and_drain(0, base + 201);
    finish("retrain");
  endtask

  // every client misses in turn, each with its own stride: no stream is lost to another
  task automatic test_clients();
    start(1'b1);
    for (int k = 0; k < 5; k++) begin
      for (int c = 0; c < CLIENTS; c++) begin
        event_and_drain(c, page_base(8 + 2 * c) + (c % 3 + 1) * k);
      end
    end
    finish("clients");
  endtask

  // S0 holds requests back (MSHR threshold, busy sub-banks): same sequence
  task automatic test_backpressure();
    start(1'b1);
    take_chance = 15;
    for (int k = 0; k < 10; k++) event_and_drain(0, page_base(20) + 3 * k);
    take_chance = 100;
    finish("backpressure");
  endtask

  // PF_EN cleared mid-stream: nothing more is issued
  task automatic test_disable_mid();
    start(1'b1);
    take_chance = 0;
    for (int k = 0; k < 3; k++) train(0, page_base(30) + k);
    repeat (4) @(negedge clk);
    if (!pf_valid) fail("disable: no request before PF_EN cleared");
    enable = 1'b0;
    take_chance = 100;
    repeat (30) @(negedge clk);
    if (seen.size() != 0)
      fail($sformatf("disable: %0d prefetches after PF_EN cleared", seen.size()));
    enable = 1'b1;
    finish("disable_mid");
  endtask

  task automatic test_random(input int seed);
    int unsigned rng;
    start(1'b1);
    rng = $urandom(seed);
    for (int k = 0; k < 300; k++) begin
      int client = $urandom_range(CLIENTS - 1);
      int stride = $urandom_range(8) - 4;
      longint idx;
      if (model[0].valid && $urandom_range(3) != 0) begin
        // continue some client's stream, mostly with its stride
        int s = $urandom_range(CLIENTS - 1);
        if (model[s].valid) begin
          client = model[s].client;
          idx = wrap(model[s].last + (($urandom_range(4) == 0) ? stride : model[s].stride));
        end else begin
          idx = page_base($urandom_range(60));
        end
      end else begin
        idx = page_base($urandom_range(60)) + $urandom_range((1 << PAGE_SHIFT) - 1);
      end
      take_chance = $urandom_range(20, 100);
      event_and_drain(client, idx);
    end
    take_chance = 100;
    finish($sformatf("random_%0d", seed));
  endtask

  initial begin
    enable = 1'b0;
    train_valid = 1'b0;
    train_client = '0;
    train_line = '0;
    pf_take = 1'b0;
    test_disabled();
    test_unit_stride();
    test_negative_stride();
    test_page_end();
    test_retrain();
    test_clients();
    test_backpressure();
    test_disable_mid();
    test_random(1);
    test_random(2);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #20ms;
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
