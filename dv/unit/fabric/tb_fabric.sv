// Unit testbench for pyl2_fabric: client drivers, a simple responder model per
// bank, and scoreboards for A routing and decode, C order, E routing, B multicast
// and D return. Expected values come from the architecture text, not the RTL.

module tb_fabric;
  import pyl2_pkg::*;

  localparam int unsigned CLOCK_PERIOD = 10;
  localparam int unsigned RANDOM_CYCLES = 4000;
  localparam int unsigned DRAIN_CYCLES = 3000;

  // ---------------------------------------------------------------------------
  // Independent reference functions (architecture: address split, client protocol)
  // ---------------------------------------------------------------------------
  // bank = line[log2(BANKS)-1:0] XOR (idx folded in log2(BANKS)-bit groups)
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

  // A random line of the given bank: flipping low line bits moves the bank by the same XOR
  function automatic longint unsigned line_in_bank(input int unsigned bank);
    longint unsigned line;
    line = {$urandom, $urandom} % (64'd1 << LINE_W);
    return line ^ longint'(ref_bank(line) ^ bank);
  endfunction

  function automatic int unsigned data_beats_c(input int unsigned opcode);
    return (opcode == 1 || opcode == 3) ? BEATS : 1;  // ProbeAckData, ReleaseData
  endfunction

  function automatic int unsigned data_beats_d(input int unsigned opcode);
    return (opcode == 0) ? BEATS : 1;  // GrantData
  endfunction

  // ---------------------------------------------------------------------------
  // Test bookkeeping: a test passes with no errors and at least one checked item
  // ---------------------------------------------------------------------------
  string test_order[$];
  int test_errors[string];
  int test_items[string];

  function automatic void add_test(input string name);
    test_order.push_back(name);
    test_errors[name] = 0;
    test_items[name]  = 0;
  endfunction

  function automatic void fail(input string name, input string message);
    test_errors[name]++;
    if (test_errors[name] <= 5) $display("[%0t] FAIL %s: %s", $time, name, message);
  endfunction

  function automatic void checked(input string name);
    test_items[name]++;
  endfunction

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  logic [CLIENTS-1:0] client_a_valid;
  logic [CLIENTS-1:0] client_a_ready;
  logic [CLIENTS-1:0][A_OPCODE_W-1:0] client_a_opcode;
  logic [CLIENTS-1:0][A_PARAM_W-1:0] client_a_param;
  logic [CLIENTS-1:0][A_SIZE_W-1:0] client_a_size;
  logic [CLIENTS-1:0][SOURCE_BITS-1:0] client_a_source;
  logic [CLIENTS-1:0][ADDR_BITS-1:0] client_a_address;
  logic [CLIENTS-1:0][AMO_BITS-1:0] client_a_data;
  logic [CLIENTS-1:0] client_b_valid;
  logic [CLIENTS-1:0] client_b_ready;
  logic [CLIENTS-1:0][B_OPCODE_W-1:0] client_b_opcode;
  logic [CLIENTS-1:0][ADDR_BITS-1:0] client_b_address;
  logic [CLIENTS-1:0] client_c_valid;
  logic [CLIENTS-1:0] client_c_ready;
  logic [CLIENTS-1:0][C_OPCODE_W-1:0] client_c_opcode;
  logic [CLIENTS-1:0][C_PARAM_W-1:0] client_c_param;
  logic [CLIENTS-1:0][ADDR_BITS-1:0] client_c_address;
  logic [CLIENTS-1:0][DATA_BITS-1:0] client_c_data;
  logic [CLIENTS-1:0] client_c_corrupt;
  logic [CLIENTS-1:0] client_d_valid;
  logic [CLIENTS-1:0] client_d_ready;
  logic [CLIENTS-1:0][D_OPCODE_W-1:0] client_d_opcode;
  logic [CLIENTS-1:0][D_PARAM_W-1:0] client_d_param;
  logic [CLIENTS-1:0][SOURCE_BITS-1:0] client_d_source;
  logic [CLIENTS-1:0][SINK_W-1:0] client_d_sink;
  logic [CLIENTS-1:0] client_d_denied;
  logic [CLIENTS-1:0] client_d_corrupt;
  logic [CLIENTS-1:0][DATA_BITS-1:0] client_d_data;
  logic [CLIENTS-1:0] client_e_valid;
  logic [CLIENTS-1:0] client_e_ready;
  logic [CLIENTS-1:0][SINK_W-1:0] client_e_sink;

  logic [BANKS-1:0][ACAND-1:0] acand_valid;
  req_t [BANKS-1:0][ACAND-1:0] acand_req;
  logic [BANKS-1:0][ACAND-1:0] acand_take;
  logic [BANKS-1:0] bank_c_valid;
  logic [BANKS-1:0] bank_c_ready;
  c_hdr_t [BANKS-1:0] bank_c_hdr;
  beat_data_t [BANKS-1:0] bank_c_data;
  logic [BANKS-1:0] bank_c_corrupt;
  logic [BANKS-1:0] bank_c_last;
  logic [BANKS-1:0] bank_e_valid;
  client_t [BANKS-1:0] bank_e_client;
  gack_id_t [BANKS-1:0] bank_e_entry;
  logic [BANKS-1:0] bank_b_valid;
  logic [BANKS-1:0] bank_b_ready;
  b_msg_t [BANKS-1:0] bank_b_msg;
  logic [BANKS-1:0][DSLOTS-1:0] bank_d_valid;
  d_hdr_t [BANKS-1:0][DSLOTS-1:0] bank_d_hdr;
  logic [BANKS-1:0][DSLOTS-1:0][BEATS-1:0] bank_d_beat_valid;
  beat_data_t [BANKS-1:0][DSLOTS-1:0][BEATS-1:0] bank_d_data;
  logic [BANKS-1:0][DSLOTS-1:0][BEATS-1:0] bank_d_corrupt;
  logic [BANKS-1:0][DSLOTS-1:0] bank_d_done;
  logic [BANKS-1:0] bank_ready;
  err_rpt_t [CLIENTS-1:0] err;

  fabric_harness u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .client_a_valid_i(client_a_valid),
      .client_a_ready_o(client_a_ready),
      .client_a_opcode_i(client_a_opcode),
      .client_a_param_i(client_a_param),
      .client_a_size_i(client_a_size),
      .client_a_source_i(client_a_source),
      .client_a_address_i(client_a_address),
      .client_a_data_i(client_a_data),
      .client_b_valid_o(client_b_valid),
      .client_b_ready_i(client_b_ready),
      .client_b_opcode_o(client_b_opcode),
      .client_b_address_o(client_b_address),
      .client_c_valid_i(client_c_valid),
      .client_c_ready_o(client_c_ready),
      .client_c_opcode_i(client_c_opcode),
      .client_c_param_i(client_c_param),
      .client_c_address_i(client_c_address),
      .client_c_data_i(client_c_data),
      .client_c_corrupt_i(client_c_corrupt),
      .client_d_valid_o(client_d_valid),
      .client_d_ready_i(client_d_ready),
      .client_d_opcode_o(client_d_opcode),
      .client_d_param_o(client_d_param),
      .client_d_source_o(client_d_source),
      .client_d_sink_o(client_d_sink),
      .client_d_denied_o(client_d_denied),
      .client_d_corrupt_o(client_d_corrupt),
      .client_d_data_o(client_d_data),
      .client_e_valid_i(client_e_valid),
      .client_e_ready_o(client_e_ready),
      .client_e_sink_i(client_e_sink),
      .acand_valid_o(acand_valid),
      .acand_req_o(acand_req),
      .acand_take_i(acand_take),
      .c_valid_o(bank_c_valid),
      .c_ready_i(bank_c_ready),
      .c_hdr_o(bank_c_hdr),
      .c_data_o(bank_c_data),
      .c_corrupt_o(bank_c_corrupt),
      .c_last_o(bank_c_last),
      .e_valid_o(bank_e_valid),
      .e_client_o(bank_e_client),
      .e_entry_o(bank_e_entry),
      .b_valid_i(bank_b_valid),
      .b_ready_o(bank_b_ready),
      .b_msg_i(bank_b_msg),
      .d_valid_i(bank_d_valid),
      .d_hdr_i(bank_d_hdr),
      .d_beat_valid_i(bank_d_beat_valid),
      .d_data_i(bank_d_data),
      .d_corrupt_i(bank_d_corrupt),
      .d_done_o(bank_d_done),
      .bank_ready_i(bank_ready),
      .err_o(err)
  );

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  longint unsigned cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // A hang ends as a failure of the bench, long before any wall-clock limit
  localparam longint unsigned WATCHDOG_CYCLES = 200000;
  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: run not finished after %0d cycles", WATCHDOG_CYCLES);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Traffic controls (set by the test sequence)
  // ---------------------------------------------------------------------------
  int unsigned a_send_percent;  // chance a client offers its next A in a cycle
  int unsigned a_take_percent;  // chance a bank takes an A candidate in a cycle
  logic [BANKS-1:0] a_take_enable;
  int unsigned c_ready_percent;
  int unsigned b_ready_percent;
  int unsigned b_offer_percent;  // chance a bank offers its next probe in a cycle
  int unsigned b_ready_period;  // non-zero: client 0 takes B one cycle in this many
  int unsigned d_ready_percent;
  int unsigned d_alloc_percent;  // chance a bank model starts a D message in a cycle
  int unsigned d_client_limit;  // D messages go to clients below this

  // ---------------------------------------------------------------------------
  // A: client drivers and the banks' candidate takers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [A_OPCODE_W-1:0]  opcode;
    logic [A_PARAM_W-1:0]   param;
    logic [A_SIZE_W-1:0]    size;
    logic [SOURCE_BITS-1:0] source;
    logic [ADDR_BITS-1:0]   address;
    logic [AMO_BITS-1:0]    data;
  } a_msg_t;

  a_msg_t a_todo[CLIENTS][$];
  a_msg_t a_expect[CLIENTS][BANKS][$];  // per client and bank, in issue order
  a_msg_t a_bad_sent[CLIENTS][$];  // malformed messages not yet matched to an error report
  int unsigned a_sent;
  int unsigned err_matched;  // error reports matched to a malformed A
  int unsigned err_most_in_cycle;  // most reports seen in one cycle
  int unsigned a_taken;

  function automatic logic [ADDR_BITS-1:0] random_address();
    return ADDR_BITS'({$urandom, $urandom});
  endfunction

  // Mix of legal and malformed acquires and atomics
  function automatic a_msg_t random_a(input bit allow_bad);
    a_msg_t msg;
    int unsigned pick;
    msg.source = SOURCE_BITS'($urandom);
    msg.address = random_address();
    msg.data = {$urandom, $urandom};
    msg.size = A_SIZE_W'($urandom);
    msg.param = '0;
    pick = $urandom % 100;
    if (!allow_bad) pick = pick % 85;
    if (pick < 30) begin
      msg.opcode = 3'd0;
    end else if (pick < 55) begin
      msg.opcode = 3'd1;
      msg.param  = A_PARAM_W'($urandom % 2);
    end else if (pick < 85) begin
      msg.opcode = 3'd2;
      msg.param = A_PARAM_W'($urandom % 9);
      msg.size = A_SIZE_W'(2 + $urandom % 2);
      msg.address = msg.address & ~ADDR_BITS'((msg.size == 2) ? 3 : 7);
    end else if (pick < 89) begin  // misaligned atomic
      msg.opcode = 3'd2;
      msg.param = A_PARAM_W'($urandom % 9);
      msg.size = A_SIZE_W'(2 + $urandom % 2);
      msg.address = (msg.address & ~ADDR_BITS'(7)) | ADDR_BITS'(1 + $urandom % 3);
    end else if (pick < 92) begin  // atomic with an unknown operation
      msg.opcode = 3'd2;
      msg.param = A_PARAM_W'(9 + $urandom % 7);
      msg.size = 2'd3;
      msg.address = msg.address & ~ADDR_BITS'(7);
    end else if (pick < 94) begin  // atomic with a size other than 4 or 8 bytes
      msg.opcode = 3'd2;
      msg.param = A_PARAM_W'($urandom % 9);
      msg.size = A_SIZE_W'($urandom % 2);
      msg.address = msg.address & ~ADDR_BITS'(7);
    end else if (pick < 97) begin  // AcquireM with a param other than fromI or fromS
      msg.opcode = 3'd1;
      msg.param  = A_PARAM_W'(2 + $urandom % 14);
    end else begin  // reserved opcode
      msg.opcode = A_OPCODE_W'(3 + $urandom % 5);
    end
    return msg;
  endfunction

  function automatic bit a_is_bad(input a_msg_t msg);
    int unsigned align;
    case (msg.opcode)
      3'd0: return 1'b0;
      3'd1: return msg.param > 1;
      3'd2: begin
        align = (msg.size == 2) ? 4 : 8;
        return (msg.param > 8) || (msg.size < 2) || ((msg.address % align) != 0);
      end
      default: return 1'b1;
    endcase
  endfunction

  // Compare what a bank received with what the client sent (architecture: A channel)
  function automatic void check_a(input int unsigned client, input req_t req, input a_msg_t msg);
    string what;
    what = $sformatf("client %0d line %h", client, req.line);
    if (req.client != client_t'(client)) fail("a_route_order", {what, ": wrong client"});
    if (req.source != msg.source) fail("a_route_order", {what, ": wrong source"});
    if (req.line != line_t'(msg.address >> OFFSET_BITS))
      fail("a_route_order", {what, ": wrong line"});
    if (a_is_bad(msg)) begin
      if (req.kind != REQ_BAD) fail("a_decode", {what, ": malformed A not REQ_BAD"});
      else if ((msg.opcode == 3'd2) != (req.bad_opcode == A_ATOMIC))
        fail("a_decode", {what, ": REQ_BAD answer kind"});
    end else begin
      case (msg.opcode)
        3'd0: if (req.kind != REQ_ACQUIRE_S) fail("a_decode", {what, ": AcquireS kind"});
        3'd1: begin
          if (req.kind != REQ_ACQUIRE_M) fail("a_decode", {what, ": AcquireM kind"});
          if (req.from_s != (msg.param == 1)) fail("a_decode", {what, ": from_s"});
        end
        default: begin
          if (req.kind != REQ_ATOMIC) fail("a_decode", {what, ": Atomic kind"});
          if (int'(req.amo_op) != int'(msg.param)) fail("a_decode", {what, ": amo_op"});
          if (req.amo_double != (msg.size == 3)) fail("a_decode", {what, ": amo_double"});
          if (req.offset != msg.address[OFFSET_BITS-1:0]) fail("a_decode", {what, ": offset"});
          if (req.operand != msg.data) fail("a_decode", {what, ": operand"});
        end
      endcase
    end
    checked("a_decode");
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      client_a_valid <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (client_a_valid[c] && client_a_ready[c]) begin
          a_msg_t sent;
          sent = '{
              opcode: client_a_opcode[c],
              param: client_a_param[c],
              size: client_a_size[c],
              source: client_a_source[c],
              address: client_a_address[c],
              data: client_a_data[c]
          };
          a_expect[c][ref_bank(longint'(sent.address>>OFFSET_BITS))].push_back(sent);
          if (a_is_bad(sent)) a_bad_sent[c].push_back(sent);
          a_sent++;
        end
        if (!client_a_valid[c] || client_a_ready[c]) begin
          if ((a_todo[c].size() > 0) && ($urandom % 100 < a_send_percent)) begin
            a_msg_t next;
            next = a_todo[c].pop_front();
            client_a_valid[c] <= 1'b1;
            client_a_opcode[c] <= next.opcode;
            client_a_param[c] <= next.param;
            client_a_size[c] <= next.size;
            client_a_source[c] <= next.source;
            client_a_address[c] <= next.address;
            client_a_data[c] <= next.data;
          end else begin
            client_a_valid[c] <= 1'b0;
          end
        end
      end
    end
  end

  // Bank takers: one candidate a cycle from a random starting client, taken in
  // the cycle it is seen (take is combinational on valid, as in S0)
  int unsigned a_take_start[BANKS];
  logic [BANKS-1:0] a_take_now;

  always @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      a_take_start[b] <= $urandom % ACAND;
      a_take_now[b]   <= a_take_enable[b] && ($urandom % 100 < a_take_percent);
    end
  end

  always_comb begin
    acand_take = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (a_take_now[b]) begin
        for (int k = ACAND - 1; k >= 0; k--) begin
          int unsigned c;
          c = (a_take_start[b] + k) % ACAND;
          if (acand_valid[b][c]) begin
            acand_take[b] = '0;
            acand_take[b][c] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        if (!bank_ready[b] && (acand_valid[b] != '0)) fail("bank_ready_hold", "candidate offered");
        if (acand_valid[b][CLIENTS]) fail("a_route_order", "I/O candidate valid");
        for (int c = 0; c < CLIENTS; c++) begin
          if (acand_valid[b][c] && acand_take[b][c]) begin
            a_taken++;
            if (a_expect[c][b].size() == 0) begin
              fail("a_route_order", $sformatf(
                   "bank %0d got an A from client %0d not sent to it", b, c));
            end else begin
              a_msg_t oldest;
              oldest = a_expect[c][b].pop_front();
              check_a(c, acand_req[b][c], oldest);
              checked("a_route_order");
            end
          end
        end
      end
    end
  end

  // Error reports must each match a malformed A of that client, on its own source
  always @(posedge clk) begin
    int unsigned in_cycle;
    in_cycle = 0;
    for (int c = 0; c < CLIENTS; c++) if (rst_n && err[c].valid) in_cycle++;
    if (in_cycle > err_most_in_cycle) err_most_in_cycle = in_cycle;
    for (int c = 0; c < CLIENTS; c++) begin
      if (rst_n && err[c].valid) begin
        int found;
        found = -1;
        if (err[c].kind != ERR_PROTOCOL) fail("a_error_report", "kind");
        if (int'(err[c].client) != c)
          fail("a_error_report", $sformatf("source %0d reports client %0d", c, err[c].client));
        for (int i = 0; i < a_bad_sent[c].size(); i++) begin
          if ((found < 0) && (line_t'(a_bad_sent[c][i].address >> OFFSET_BITS) == err[c].line))
            found = i;
        end
        if (found < 0)
          fail("a_error_report", $sformatf("report for client %0d line %h", c, err[c].line));
        else begin
          a_bad_sent[c].delete(found);
          err_matched++;
          checked("a_error_report");
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // C: client drivers and bank receivers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [C_OPCODE_W-1:0] opcode;
    logic [C_PARAM_W-1:0] param;
    logic [ADDR_BITS-1:0] address;
    logic [BEATS-1:0][DATA_BITS-1:0] data;
    logic [BEATS-1:0] corrupt;
  } c_msg_t;

  c_msg_t c_todo[CLIENTS][$];
  c_msg_t c_expect[CLIENTS][BANKS][$];
  c_msg_t c_current[CLIENTS];
  int unsigned c_beat[CLIENTS];
  logic [CLIENTS-1:0] c_busy;

  function automatic c_msg_t random_c();
    c_msg_t msg;
    msg.opcode  = C_OPCODE_W'($urandom);
    msg.param   = C_PARAM_W'($urandom);
    msg.address = random_address();
    for (int k = 0; k < BEATS; k++) begin
      for (int w = 0; w < DATA_BITS / 32; w++) msg.data[k][w*32+:32] = $urandom;
      msg.corrupt[k] = ($urandom % 8 == 0);
    end
    return msg;
  endfunction

  task automatic drive_c_beat(input int c);
    client_c_opcode[c] <= c_current[c].opcode;
    client_c_param[c] <= c_current[c].param;
    client_c_address[c] <= c_current[c].address;
    client_c_data[c] <= c_current[c].data[c_beat[c]];
    client_c_corrupt[c] <= c_current[c].corrupt[c_beat[c]];
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      client_c_valid <= '0;
      c_busy <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        int unsigned beat;
        int unsigned target;
        logic busy;
        beat = c_beat[c];
        busy = c_busy[c];
        if (client_c_valid[c] && client_c_ready[c]) begin
          beat++;
          if (beat == data_beats_c(c_current[c].opcode)) busy = 1'b0;
        end
        if (!busy && (c_todo[c].size() > 0) && ($urandom % 100 < 50)) begin
          c_current[c] = c_todo[c].pop_front();
          target = ref_bank(longint'(c_current[c].address >> OFFSET_BITS));
          c_expect[c][target].push_back(c_current[c]);
          busy = 1'b1;
          beat = 0;
        end
        c_beat[c] = beat;
        c_busy[c] <= busy;
        // Random gaps, also between the beats of one message; a shown beat is held
        if (!client_c_valid[c] || client_c_ready[c]) begin
          if (busy && ($urandom % 100 < 75)) begin
            client_c_valid[c] <= 1'b1;
            drive_c_beat(c);
          end else begin
            client_c_valid[c] <= 1'b0;
          end
        end
      end
    end
  end

  c_hdr_t c_rx_hdr[BANKS];
  c_msg_t c_rx_msg[BANKS];
  int unsigned c_rx_beat[BANKS];

  always @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) bank_c_ready[b] <= ($urandom % 100 < c_ready_percent);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) c_rx_beat[b] = 0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (bank_c_valid[b] && bank_c_ready[b]) begin
          int unsigned beat;
          int unsigned client;
          beat = c_rx_beat[b];
          if (beat == 0) c_rx_hdr[b] = bank_c_hdr[b];
          else if (bank_c_hdr[b] != c_rx_hdr[b])
            fail("c_order", $sformatf("bank %0d: beats of two messages mixed", b));
          c_rx_msg[b].data[beat] = bank_c_data[b];
          c_rx_msg[b].corrupt[beat] = bank_c_corrupt[b];
          if (bank_c_last[b] != (beat + 1 == data_beats_c(c_rx_hdr[b].opcode)))
            fail("c_order", $sformatf(
                 "bank %0d: last on beat %0d of opcode %0d", b, beat, c_rx_hdr[b].opcode));
          if (ref_bank(longint'(c_rx_hdr[b].line)) != b)
            fail("c_order", $sformatf("bank %0d: wrong bank", b));
          beat++;
          if (bank_c_last[b] || beat == BEATS) begin
            client = int'(c_rx_hdr[b].client);
            if ((client >= CLIENTS) || (c_expect[client][b].size() == 0)) begin
              fail("c_order", $sformatf("bank %0d: message not sent by client %0d", b, client));
            end else begin
              c_msg_t sent;
              sent = c_expect[client][b].pop_front();
              if ((c_rx_hdr[b].opcode != c_opcode_e'(sent.opcode)) ||
                  (c_rx_hdr[b].param != mesi_e'(sent.param)) ||
                  (c_rx_hdr[b].line != line_t'(sent.address >> OFFSET_BITS)))
                fail("c_order", $sformatf("bank %0d client %0d: header out of order", b, client));
              for (int k = 0; k < int'(data_beats_c(sent.opcode)); k++) begin
                if ((c_rx_msg[b].data[k] != sent.data[k]) || (c_rx_msg[b].corrupt[k] != sent.corrupt[k]))
                  fail("c_order", $sformatf("bank %0d client %0d: beat %0d data", b, client, k));
              end
              checked("c_order");
            end
            beat = 0;
          end
          c_rx_beat[b] = beat;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // E: client drivers and bank receivers (sink = {bank, entry})
  // ---------------------------------------------------------------------------
  sink_t e_todo[CLIENTS][$];
  sink_t e_expect[CLIENTS][BANKS][$];

  function automatic int unsigned sink_bank(input sink_t sink);
    return (BANKS == 1) ? 0 : int'(sink >> GACK_ID_W);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      client_e_valid <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (client_e_valid[c] && client_e_ready[c]) begin
          e_expect[c][sink_bank(client_e_sink[c])].push_back(client_e_sink[c]);
        end
        if (!client_e_valid[c] || client_e_ready[c]) begin
          if ((e_todo[c].size() > 0) && ($urandom % 100 < 60)) begin
            client_e_valid[c] <= 1'b1;
            client_e_sink[c]  <= e_todo[c].pop_front();
          end else begin
            client_e_valid[c] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        if (bank_e_valid[b]) begin
          int unsigned client;
          client = int'(bank_e_client[b]);
          if ((client >= CLIENTS) || (e_expect[client][b].size() == 0)) begin
            fail("e_route", $sformatf("bank %0d: E from client %0d not sent to it", b, client));
          end else begin
            sink_t sent;
            sent = e_expect[client][b].pop_front();
            if (bank_e_entry[b] != gack_id_t'(sent))
              fail("e_route", $sformatf("bank %0d: entry", b));
            checked("e_route");
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // B: bank probe senders and client receivers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [B_OPCODE_W-1:0] opcode;
    logic [LINE_W-1:0] line;
  } probe_t;

  b_msg_t b_todo[BANKS][$];
  int unsigned b_client0_banks[$];  // bank of each probe client 0 took, in order
  probe_t b_expect[BANKS][CLIENTS][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_b_valid <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (!bank_b_valid[b] || bank_b_ready[b]) begin
          if ((b_todo[b].size() > 0) && ($urandom % 100 < b_offer_percent)) begin
            b_msg_t next;
            next = b_todo[b].pop_front();
            bank_b_valid[b] <= 1'b1;
            bank_b_msg[b]   <= next;
            for (int c = 0; c < CLIENTS; c++) begin
              if (next.targets[c])
                b_expect[b][c].push_back('{opcode: next.opcode, line: next.line});
            end
          end else begin
            bank_b_valid[b] <= 1'b0;
          end
        end
      end
      for (int c = 0; c < CLIENTS; c++) client_b_ready[c] <= ($urandom % 100 < b_ready_percent);
      if (b_ready_period != 0) client_b_ready[0] <= ((cycle % b_ready_period) == 0);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (client_b_valid[c] && client_b_ready[c]) begin
          int unsigned bank;
          bank = ref_bank(longint'(client_b_address[c] >> OFFSET_BITS));
          if (client_b_address[c][OFFSET_BITS-1:0] != '0)
            fail("b_multicast", "address not line aligned");
          if (b_expect[bank][c].size() == 0) begin
            fail("b_multicast", $sformatf("client %0d: probe from bank %0d not sent to it", c, bank
                 ));
          end else begin
            probe_t sent;
            sent = b_expect[bank][c].pop_front();
            if (c == 0) b_client0_banks.push_back(bank);
            if ((client_b_opcode[c] != sent.opcode) ||
                (line_t'(client_b_address[c] >> OFFSET_BITS) != sent.line))
              fail("b_multicast", $sformatf("client %0d bank %0d: probe out of order", c, bank));
            checked("b_multicast");
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // D: bank slot models and client receivers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [DSLOT_W-1:0] slot;
    d_hdr_t hdr;
    logic [BEATS-1:0][DATA_BITS-1:0] data;
    logic [BEATS-1:0] corrupt;
  } d_msg_t;

  d_msg_t d_expect[BANKS][CLIENTS][$];  // in the order the slots became valid
  int d_beat_delay[BANKS][DSLOTS][BEATS];  // cycles until each later beat is written
  longint unsigned d_valid_cycle[BANKS][DSLOTS];
  int unsigned d_done_count[BANKS][DSLOTS];  // dones not yet matched by a last beat at a client
  d_msg_t d_rx_msg[CLIENTS];
  int unsigned d_rx_beat[CLIENTS];
  int d_rx_bank[CLIENTS];
  int unsigned d_first_bank[$];  // directed round-robin test: bank order at client 0
  longint unsigned d_first_cycle[$];
  int unsigned d_sent;
  int unsigned d_received;

  function automatic d_hdr_t random_d_hdr(input int unsigned b);
    d_hdr_t hdr;
    int unsigned pick;
    pick = $urandom % 10;
    hdr.opcode = (pick < 6) ? D_GRANT_DATA : d_opcode_e'(1 + $urandom % 3);
    hdr.param = mesi_e'($urandom);
    hdr.client = client_t'($urandom % d_client_limit);
    hdr.source = source_t'($urandom);
    hdr.sink = sink_t'($urandom);
    if (BANKS > 1) hdr.sink = sink_t'({bank_t'(b), gack_id_t'(hdr.sink)});
    hdr.denied = ($urandom % 8 == 0);
    return hdr;
  endfunction

  // Start a message in a slot: beat 0 is written with valid, later beats after
  // random delays
  task automatic d_start(input int b, input int s, input d_hdr_t hdr, input int max_delay);
    d_msg_t msg;
    msg.slot = DSLOT_W'(s);
    msg.hdr  = hdr;
    for (int k = 0; k < BEATS; k++) begin
      for (int w = 0; w < DATA_BITS / 32; w++) msg.data[k][w*32+:32] = $urandom;
      msg.corrupt[k] = ($urandom % 8 == 0);
    end
    bank_d_valid[b][s] <= 1'b1;
    bank_d_hdr[b][s] <= hdr;
    bank_d_data[b][s] <= msg.data;
    bank_d_corrupt[b][s] <= msg.corrupt;
    bank_d_beat_valid[b][s] <= BEATS'(1);
    d_beat_delay[b][s][0] = 0;
    for (int k = 1; k < BEATS; k++) begin
      d_beat_delay[b][s][k] = (data_beats_d(hdr.opcode) > k) ?
          d_beat_delay[b][s][k-1] + 1 + ((max_delay > 0) ? ($urandom % (max_delay + 1)) : 0) : -1;
    end
    d_valid_cycle[b][s] = cycle + 1;
    d_expect[b][int'(hdr.client)].push_back(msg);
    d_sent++;
  endtask

  // Directed messages, started by the bank model when their slot is free
  typedef struct packed {
    logic [DSLOT_W-1:0] slot;
    d_hdr_t hdr;
  } d_directed_t;

  d_directed_t d_directed[BANKS][$];

  logic d_random_enable;
  logic d_start_at_release;  // directed messages start in the last reset cycle

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_d_valid <= '0;
      bank_d_beat_valid <= '0;
      // The slot interface lets valid be high from the first cycle out of reset
      if (d_start_at_release) begin
        for (int b = 0; b < BANKS; b++) begin
          while (d_directed[b].size() > 0) begin
            d_directed_t next;
            next = d_directed[b].pop_front();
            d_start(b, int'(next.slot), next.hdr, 0);
          end
        end
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        logic started;
        started = 1'b0;
        for (int s = 0; s < DSLOTS; s++) begin
          if (bank_d_done[b][s]) begin
            if (!bank_d_valid[b][s])
              fail("d_return", $sformatf("done for idle slot %0d.%0d", b, s));
            bank_d_valid[b][s] <= 1'b0;
            bank_d_beat_valid[b][s] <= '0;
            // Reuse at once now and then: valid stays high with a new message
            if (d_random_enable && !started && ($urandom % 4 == 0)) begin
              d_start(b, s, random_d_hdr(b), 3);
              started = 1'b1;
            end
          end else if (bank_d_valid[b][s]) begin
            for (int k = 1; k < BEATS; k++) begin
              if (d_beat_delay[b][s][k] > 0) begin
                d_beat_delay[b][s][k]--;
                if (d_beat_delay[b][s][k] == 0) bank_d_beat_valid[b][s][k] <= 1'b1;
              end
            end
          end
        end
        // Directed messages first, in order, each into its own free slot
        while ((d_directed[b].size() > 0) && !bank_d_valid[b][d_directed[b][0].slot]) begin
          d_directed_t next;
          next = d_directed[b].pop_front();
          d_start(b, int'(next.slot), next.hdr, 0);
          started = 1'b1;
        end
        // One new random message a cycle per bank at most, in a free slot
        if (d_random_enable && !started && ($urandom % 100 < d_alloc_percent)) begin
          int first_free;
          int offset;
          first_free = -1;
          offset = $urandom % DSLOTS;
          for (int i = 0; i < DSLOTS; i++) begin
            int s;
            s = (offset + i) % DSLOTS;
            if (!bank_d_valid[b][s] && (first_free < 0)) first_free = s;
          end
          if (first_free >= 0) d_start(b, first_free, random_d_hdr(b), 3);
        end
      end
      for (int c = 0; c < CLIENTS; c++) client_d_ready[c] <= ($urandom % 100 < d_ready_percent);
    end
  end

  // Client receivers: beats of one message in a row, each message once, per
  // bank in slot order; the slot's done comes once per message, with its last
  // beat leaving the bank's lane select, so before the client takes that beat
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) d_rx_beat[c] = 0;
      for (int b = 0; b < BANKS; b++) for (int s = 0; s < DSLOTS; s++) d_done_count[b][s] = 0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int s = 0; s < DSLOTS; s++) begin
          if (bank_d_done[b][s]) d_done_count[b][s]++;
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (client_d_valid[c] && client_d_ready[c]) begin
          int unsigned beat;
          beat = d_rx_beat[c];
          if (beat == 0) begin
            d_rx_bank[c] = -1;
            for (int b = 0; b < BANKS; b++) begin
              if ((d_rx_bank[c] < 0) && (d_expect[b][c].size() > 0) &&
                  (d_expect[b][c][0].hdr.opcode == d_opcode_e'(client_d_opcode[c])) &&
                  (d_expect[b][c][0].hdr.source == client_d_source[c]) &&
                  (d_expect[b][c][0].hdr.sink == client_d_sink[c]) &&
                  (d_expect[b][c][0].data[0] == client_d_data[c]))
                d_rx_bank[c] = b;
            end
            if (d_rx_bank[c] < 0) begin
              fail("d_return", $sformatf("client %0d: message is not the oldest of any bank", c));
            end else begin
              d_rx_msg[c] = d_expect[d_rx_bank[c]][c].pop_front();
              if (c == 0) begin
                d_first_bank.push_back(d_rx_bank[c]);
                d_first_cycle.push_back(cycle);
              end
            end
          end
          if (d_rx_bank[c] >= 0) begin
            if ((client_d_opcode[c] != d_rx_msg[c].hdr.opcode) ||
                (client_d_param[c] != d_rx_msg[c].hdr.param) ||
                (client_d_source[c] != d_rx_msg[c].hdr.source) ||
                (client_d_sink[c] != d_rx_msg[c].hdr.sink) ||
                (client_d_denied[c] != d_rx_msg[c].hdr.denied) ||
                (client_d_data[c] != d_rx_msg[c].data[beat]) ||
                (client_d_corrupt[c] != d_rx_msg[c].corrupt[beat]))
              fail("d_return", $sformatf("client %0d: beat %0d differs", c, beat));
          end
          beat++;
          if (beat == data_beats_d(int'(client_d_opcode[c]))) begin
            if (d_rx_bank[c] >= 0) begin
              if (d_done_count[d_rx_bank[c]][d_rx_msg[c].slot] == 0)
                fail("d_return", $sformatf("client %0d: last beat of slot %0d.%0d before its done",
                                           c, d_rx_bank[c], d_rx_msg[c].slot));
              else d_done_count[d_rx_bank[c]][d_rx_msg[c].slot]--;
              checked("d_return");
              d_received++;
            end
            beat = 0;
          end
          d_rx_beat[c] = beat;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  function automatic bit queues_empty();
    for (int c = 0; c < CLIENTS; c++) begin
      if ((a_todo[c].size() != 0) || (c_todo[c].size() != 0) || (e_todo[c].size() != 0) || c_busy[c])
        return 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        if ((a_expect[c][b].size() != 0) || (c_expect[c][b].size() != 0) || (e_expect[c][b].size() != 0) ||
            (b_expect[b][c].size() != 0) || (d_expect[b][c].size() != 0))
          return 1'b0;
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if ((b_todo[b].size() != 0) || bank_b_valid[b] || (bank_d_valid[b] != '0) || (d_directed[b].size() != 0))
        return 1'b0;
      // a done not yet matched by its last beat at the client: that beat is still on its way
      for (int s = 0; s < DSLOTS; s++) if (d_done_count[b][s] != 0) return 1'b0;
    end
    for (int c = 0; c < CLIENTS; c++) if (d_rx_beat[c] != 0) return 1'b0;
    return (client_d_valid == '0) && (client_a_valid == '0) && (client_e_valid == '0) && (client_c_valid == '0);
  endfunction

  task automatic wait_drained(input string name, input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!queues_empty() && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    if (!queues_empty()) fail(name, "traffic did not drain");
    else checked(name);
  endtask

  task automatic set_default_controls();
    a_send_percent  = 70;
    a_take_percent  = 60;
    a_take_enable   = '1;
    c_ready_percent = 70;
    b_ready_percent = 70;
    b_offer_percent = 40;
    b_ready_period  = 0;
    d_ready_percent = 70;
    d_alloc_percent = 30;
    d_client_limit  = CLIENTS;
    d_random_enable = 1'b0;
  endtask

  // bank_ready low: A is accepted into the fabric but no candidate is offered
  task automatic test_bank_ready_hold();
    bank_ready = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      for (int i = 0; i < 2; i++) a_todo[c].push_back(random_a(1'b0));
    end
    repeat (100) begin
      @(posedge clk);
      if (acand_valid == '0) checked("bank_ready_hold");
    end
    if (a_sent == 0) fail("bank_ready_hold", "no A accepted while banks initialise");
    bank_ready <= '1;
    wait_drained("bank_ready_hold", DRAIN_CYCLES);
  endtask

  // All channels at once, random traffic and backpressure
  task automatic test_random();
    d_random_enable = 1'b1;
    for (int c = 0; c < CLIENTS; c++) begin
      for (int i = 0; i < RANDOM_CYCLES / 40; i++) begin
        a_todo[c].push_back(random_a(1'b1));
        c_todo[c].push_back(random_c());
        e_todo[c].push_back(sink_t'($urandom));
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < RANDOM_CYCLES / 40; i++) begin
        b_msg_t probe;
        probe.opcode = b_opcode_e'($urandom % 2);
        probe.line = line_t'(line_in_bank(b));
        probe.targets = client_mask_t'($urandom);
        if ($urandom % 10 == 0) probe.targets = '1;
        b_todo[b].push_back(probe);
      end
    end
    repeat (RANDOM_CYCLES) @(posedge clk);
    d_random_enable = 1'b0;
    wait_drained("random_drain", DRAIN_CYCLES);
    repeat (5) @(posedge clk);
    for (int c = 0; c < CLIENTS; c++) begin
      if (a_bad_sent[c].size() != 0)
        fail("a_error_report", $sformatf(
             "client %0d: %0d malformed A not reported", c, a_bad_sent[c].size()));
    end
  endtask

  // One malformed A alone gets exactly one report with its client and line
  task automatic test_error_report();
    a_msg_t bad;
    int unsigned reports_before;
    bad = random_a(1'b0);
    bad.opcode = 3'd7;
    for (int c = 0; c < CLIENTS; c++) a_bad_sent[c].delete();
    reports_before = err_matched;
    a_todo[CLIENTS-1].push_back(bad);
    wait_drained("a_error_report", DRAIN_CYCLES);
    repeat (5) @(posedge clk);
    if (err_matched != reports_before + 1)
      fail("a_error_report", "no report for a lone reserved opcode");
    if (a_bad_sent[CLIENTS-1].size() != 0) fail("a_error_report", "report missing");
  endtask

  // Malformed A from every client in one cycle, then back to back, then (with
  // banks blocked) both port entries of each client leaving in one cycle for two
  // banks: every one is reported
  task automatic test_error_burst();
    int unsigned reports_before;
    int unsigned sent;
    for (int c = 0; c < CLIENTS; c++) a_bad_sent[c].delete();
    reports_before = err_matched;
    err_most_in_cycle = 0;
    sent = 0;
    a_take_enable = '0;
    a_send_percent = 100;
    for (int c = 0; c < CLIENTS; c++) begin
      // two fill each bank FIFO, then one per bank waits in each port entry
      for (int i = 0; i < 6; i++) begin
        a_msg_t bad;
        bad = random_a(1'b0);
        bad.opcode = 3'd7;
        bad.address =
            ADDR_BITS'(line_in_bank(((i < 2) || (i == 4)) ? 0 : 1 % BANKS) << OFFSET_BITS);
        a_todo[c].push_back(bad);
        sent++;
      end
    end
    repeat (40) @(posedge clk);
    a_take_enable  = '1;
    a_take_percent = 100;
    wait_drained("a_error_burst", DRAIN_CYCLES);
    repeat (5) @(posedge clk);
    if (err_matched != reports_before + sent)
      fail("a_error_burst", $sformatf(
           "%0d reports for %0d malformed A", err_matched - reports_before, sent));
    else checked("a_error_burst");
    if ((CLIENTS > 1) && (err_most_in_cycle < 2))
      fail("a_error_burst", "never two reports in one cycle: the burst did not happen");
    a_send_percent = 70;
    a_take_percent = 60;
  endtask

  // A bank that takes nothing does not stop a client's acquires to another bank
  task automatic test_bank_block();
    a_msg_t msg;
    int unsigned blocked_bank;
    int unsigned other_bank;
    int unsigned waited;
    blocked_bank = 0;
    other_bank = BANKS - 1;
    a_take_enable = '0;
    a_take_enable[other_bank] = 1'b1;
    a_take_percent = 100;
    for (int i = 0; i < 3; i++) begin  // fills the bank FIFO and one port entry
      msg = random_a(1'b0);
      msg.address = ADDR_BITS'(line_in_bank(blocked_bank) << OFFSET_BITS);
      msg.opcode = 3'd0;
      a_todo[0].push_back(msg);
    end
    for (int i = 0; i < 8; i++) begin
      msg = random_a(1'b0);
      msg.address = ADDR_BITS'(line_in_bank(other_bank) << OFFSET_BITS);
      msg.opcode = 3'd0;
      a_todo[0].push_back(msg);
    end
    waited = 0;
    while (((a_todo[0].size() != 0) || (a_expect[0][other_bank].size() != 0)) && (waited < 500)) begin
      @(posedge clk);
      waited++;
    end
    if (a_expect[0][other_bank].size() != 0 || a_todo[0].size() != 0)
      fail("a_bank_block", "acquires to a free bank waited behind a full bank");
    else checked("a_bank_block");
    if (a_expect[0][blocked_bank].size() != 3) fail("a_bank_block", "blocked bank took an acquire");
    a_take_enable  = '1;
    a_take_percent = 60;
    wait_drained("a_bank_block", DRAIN_CYCLES);
  endtask

  // Idle D return: a slot valid in cycle t is asked for and taken onto a lane in
  // t, in the lane register in t+1 and at the client port in t+2
  task automatic test_d_latency();
    d_ready_percent = 100;
    repeat (3) @(posedge clk);
    for (int b = 0; b < BANKS; b++) begin
      d_hdr_t hdr;
      int unsigned first_count;
      int unsigned waited;
      hdr = random_d_hdr(b);
      hdr.client = '0;
      hdr.opcode = D_GRANT_DATA;
      first_count = d_first_cycle.size();
      d_directed[b].push_back('{slot: DSLOT_W'(b % DSLOTS), hdr: hdr});
      waited = 0;
      while ((d_first_cycle.size() == first_count) && (waited < 20)) begin
        @(posedge clk);
        waited++;
      end
      if (d_first_cycle.size() != first_count + 1)
        fail("d_latency", $sformatf("bank %0d: message not returned", b));
      else if (d_first_cycle[first_count] != d_valid_cycle[b][b%DSLOTS] + 2)
        fail("d_latency", $sformatf(
             "bank %0d: first beat after %0d cycles",
             b,
             d_first_cycle[first_count] - d_valid_cycle[b][b%DSLOTS]
             ));
      else checked("d_latency");
      wait_drained("d_latency", 100);
    end
    d_ready_percent = 70;
  endtask

  // Every bank holds messages for client 0: they come back bank after bank
  // Every bank keeps a probe for client 0 while its B queue takes one copy in two cycles,
  // so most picks are first refused: the banks still take turns (a bank keeping its turn
  // starves the others for as long as it has probes)
  task automatic test_b_bank_rr();
    localparam int unsigned PER_BANK = 12;
    int unsigned from_bank[BANKS];
    b_offer_percent = 100;
    b_ready_period  = 2;
    b_client0_banks.delete();
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < PER_BANK; i++) begin
        b_msg_t probe;
        probe.opcode = b_opcode_e'($urandom % 2);
        probe.line = line_t'(line_in_bank(b));
        probe.targets = client_mask_t'(1);
        b_todo[b].push_back(probe);
      end
    end
    wait_drained("b_bank_rr", BANKS * PER_BANK * 2 + 200);
    // while every bank still has probes, each gets its share of client 0's takes
    foreach (from_bank[b]) from_bank[b] = 0;
    for (int i = 0; i < BANKS * (PER_BANK - 2) && i < b_client0_banks.size(); i++)
      from_bank[b_client0_banks[i]]++;
    for (int b = 0; b < BANKS; b++) begin
      if (from_bank[b] + 1 < PER_BANK - 2)
        fail("b_bank_rr", $sformatf("bank %0d: %0d of the first %0d probes to client 0", b,
                                    from_bank[b], BANKS * (PER_BANK - 2)));
      else checked("b_bank_rr");
    end
    if (test_errors["b_bank_rr"] != 0) $display("b_bank_rr: banks in order taken %p", b_client0_banks);
    b_offer_percent = 40;
    b_ready_period  = 0;
  endtask

  task automatic test_d_bank_rr();
    int unsigned first;
    d_ready_percent = 100;
    @(posedge clk);
    d_client_limit = 1;
    d_first_bank.delete();
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < 3 && s < DSLOTS; s++)
      d_directed[b].push_back('{slot: DSLOT_W'(s), hdr: random_d_hdr(b)});
    end
    wait_drained("d_bank_rr", 500);
    first = 0;
    if (d_first_bank.size() != 3 * BANKS)
      fail("d_bank_rr", $sformatf("%0d messages", d_first_bank.size()));
    else if (BANKS > 1) begin
      for (int i = 1; i < d_first_bank.size(); i++) begin
        if (d_first_bank[i] != (d_first_bank[i-1] + 1) % BANKS)
          fail("d_bank_rr", $sformatf("bank %0d after bank %0d", d_first_bank[i], d_first_bank[i-1]
               ));
        else checked("d_bank_rr");
      end
    end else checked("d_bank_rr");
    d_client_limit  = CLIENTS;
    d_ready_percent = 70;
  endtask

  // Reset under no traffic, then every slot of every bank valid, for one client, from
  // the first cycle out of reset: each message once and whole, lower slot first
  task automatic test_d_reset_release();
    int unsigned received_before;
    d_ready_percent = 100;
    d_client_limit = 1;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < DSLOTS; s++)
      d_directed[b].push_back('{slot: DSLOT_W'(s), hdr: random_d_hdr(b)});
    end
    received_before = d_received;
    d_start_at_release <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    d_start_at_release <= 1'b0;
    @(posedge clk);
    if (bank_d_valid != '1) fail("d_reset_release", "slots not valid at reset release");
    wait_drained("d_reset_release", BANKS * DSLOTS * BEATS + 100);  // one client, a beat a cycle
    if (d_received - received_before != BANKS * DSLOTS)
      fail("d_reset_release", $sformatf(
           "%0d messages returned, %0d sent", d_received - received_before, BANKS * DSLOTS));
    d_client_limit  = CLIENTS;
    d_ready_percent = 70;
  endtask

  initial begin
    int seed;
    int passed;
    int failed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_fabric: CLIENTS=%0d BANKS=%0d DATA_BITS=%0d BEATS=%0d seed=%0d", CLIENTS, BANKS,
             DATA_BITS, BEATS, seed);
    add_test("bank_ready_hold");
    add_test("a_route_order");
    add_test("a_decode");
    add_test("a_error_report");
    add_test("a_error_burst");
    if (BANKS > 1) add_test("a_bank_block");
    else $display("a_bank_block: not applicable with one bank");
    add_test("c_order");
    add_test("e_route");
    add_test("b_multicast");
    add_test("b_bank_rr");
    add_test("d_return");
    add_test("d_latency");
    add_test("d_bank_rr");
    add_test("random_drain");
    add_test("d_reset_release");

    cycle = 0;
    a_sent = 0;
    err_matched = 0;
    err_most_in_cycle = 0;
    a_taken = 0;
    d_sent = 0;
    d_received = 0;
    d_start_at_release = 1'b0;
    set_default_controls();
    bank_ready = '0;
    rst_n = 1'b0;
    for (int b = 0; b < BANKS; b++) bank_d_hdr[b] = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    test_bank_ready_hold();
    test_random();
    test_error_report();
    test_error_burst();
    if (BANKS > 1) test_bank_block();
    test_d_latency();
    test_d_bank_rr();
    test_b_bank_rr();
    test_d_reset_release();
    repeat (10) @(posedge clk);

    $display("A sent %0d taken %0d, D sent %0d received %0d", a_sent, a_taken, d_sent, d_received);
    passed = 0;
    failed = 0;
    foreach (test_order[i]) begin
      string name;
      name = test_order[i];
      if ((test_errors[name] == 0) && (test_items[name] > 0)) begin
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
