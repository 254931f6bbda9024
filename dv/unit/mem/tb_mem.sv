// Unit test of pyl2_mem: bank models issue line reads and writes, an AXI4 memory
// model per port answers out of order with interleaved beats, random latency,
// backpressure, errors, poison and RLAST faults; the checks come from the interface rules.

module tb_mem;
  import pyl2_pkg::*;

  localparam int unsigned TAGS = 1 << MEM_TAG_W;
  localparam int unsigned IDS = 1 << MEM_ID_BITS;
  localparam int unsigned MAX_CYCLES = 400000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  pyl2_mem_if bank_mem[BANKS] ();

  logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] mem_awid_o;
  logic [MEM_PORTS-1:0][ADDR_BITS-1:0] mem_awaddr_o;
  logic [MEM_PORTS-1:0][7:0] mem_awlen_o;
  logic [MEM_PORTS-1:0][2:0] mem_awsize_o;
  logic [MEM_PORTS-1:0][1:0] mem_awburst_o;
  logic [MEM_PORTS-1:0] mem_awlock_o;
  logic [MEM_PORTS-1:0][3:0] mem_awcache_o;
  logic [MEM_PORTS-1:0][2:0] mem_awprot_o;
  logic [MEM_PORTS-1:0] mem_awvalid_o;
  logic [MEM_PORTS-1:0] mem_awready_i;
  logic [MEM_PORTS-1:0][DATA_BITS-1:0] mem_wdata_o;
  logic [MEM_PORTS-1:0][STRB_BITS-1:0] mem_wstrb_o;
  logic [MEM_PORTS-1:0] mem_wlast_o;
  logic [MEM_PORTS-1:0] mem_wuser_o;
  logic [MEM_PORTS-1:0] mem_wvalid_o;
  logic [MEM_PORTS-1:0] mem_wready_i;
  logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] mem_bid_i;
  logic [MEM_PORTS-1:0][1:0] mem_bresp_i;
  logic [MEM_PORTS-1:0] mem_bvalid_i;
  logic [MEM_PORTS-1:0] mem_bready_o;
  logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] mem_arid_o;
  logic [MEM_PORTS-1:0][ADDR_BITS-1:0] mem_araddr_o;
  logic [MEM_PORTS-1:0][7:0] mem_arlen_o;
  logic [MEM_PORTS-1:0][2:0] mem_arsize_o;
  logic [MEM_PORTS-1:0][1:0] mem_arburst_o;
  logic [MEM_PORTS-1:0] mem_arlock_o;
  logic [MEM_PORTS-1:0][3:0] mem_arcache_o;
  logic [MEM_PORTS-1:0][2:0] mem_arprot_o;
  logic [MEM_PORTS-1:0] mem_arvalid_o;
  logic [MEM_PORTS-1:0] mem_arready_i;
  logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] mem_rid_i;
  logic [MEM_PORTS-1:0][DATA_BITS-1:0] mem_rdata_i;
  logic [MEM_PORTS-1:0][1:0] mem_rresp_i;
  logic [MEM_PORTS-1:0] mem_rlast_i;
  logic [MEM_PORTS-1:0] mem_ruser_i;
  logic [MEM_PORTS-1:0] mem_rvalid_i;
  logic [MEM_PORTS-1:0] mem_rready_o;
  err_rpt_t [2*MEM_PORTS-1:0] err_o;

  pyl2_mem u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_mem(bank_mem),
      .mem_awid_o(mem_awid_o),
      .mem_awaddr_o(mem_awaddr_o),
      .mem_awlen_o(mem_awlen_o),
      .mem_awsize_o(mem_awsize_o),
      .mem_awburst_o(mem_awburst_o),
      .mem_awlock_o(mem_awlock_o),
      .mem_awcache_o(mem_awcache_o),
      .mem_awprot_o(mem_awprot_o),
      .mem_awvalid_o(mem_awvalid_o),
      .mem_awready_i(mem_awready_i),
      .mem_wdata_o(mem_wdata_o),
      .mem_wstrb_o(mem_wstrb_o),
      .mem_wlast_o(mem_wlast_o),
      .mem_wuser_o(mem_wuser_o),
      .mem_wvalid_o(mem_wvalid_o),
      .mem_wready_i(mem_wready_i),
      .mem_bid_i(mem_bid_i),
      .mem_bresp_i(mem_bresp_i),
      .mem_bvalid_i(mem_bvalid_i),
      .mem_bready_o(mem_bready_o),
      .mem_arid_o(mem_arid_o),
      .mem_araddr_o(mem_araddr_o),
      .mem_arlen_o(mem_arlen_o),
      .mem_arsize_o(mem_arsize_o),
      .mem_arburst_o(mem_arburst_o),
      .mem_arlock_o(mem_arlock_o),
      .mem_arcache_o(mem_arcache_o),
      .mem_arprot_o(mem_arprot_o),
      .mem_arvalid_o(mem_arvalid_o),
      .mem_arready_i(mem_arready_i),
      .mem_rid_i(mem_rid_i),
      .mem_rdata_i(mem_rdata_i),
      .mem_rresp_i(mem_rresp_i),
      .mem_rlast_i(mem_rlast_i),
      .mem_ruser_i(mem_ruser_i),
      .mem_rvalid_i(mem_rvalid_i),
      .mem_rready_o(mem_rready_o),
      .err_o(err_o)
  );

  // ---------------------------------------------------------------------------
  // Bank-side signals as arrays (driven by the bank models below)
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0] rd_valid;
  logic [BANKS-1:0] rd_ready;
  line_t rd_line[BANKS];
  logic [MEM_TAG_W-1:0] rd_tag[BANKS];
  logic [BANKS-1:0][MEM_PORTS-1:0] r_valid;
  logic [BANKS-1:0][MEM_PORTS-1:0] r_ready;
  logic [MEM_TAG_W-1:0] r_tag[BANKS][MEM_PORTS];
  beat_data_t r_data[BANKS][MEM_PORTS];
  logic [BANKS-1:0][MEM_PORTS-1:0] r_poison;
  logic [BANKS-1:0][MEM_PORTS-1:0] r_error;
  logic [BANKS-1:0][MEM_PORTS-1:0] r_last;
  logic [BANKS-1:0] wr_valid;
  logic [BANKS-1:0] wr_ready;
  line_t wr_line[BANKS];
  logic [MEM_TAG_W-1:0] wr_tag[BANKS];
  logic [BANKS-1:0] w_valid;
  logic [BANKS-1:0] w_ready;
  beat_data_t w_data[BANKS];
  beat_strb_t w_strb[BANKS];
  logic [BANKS-1:0] w_poison;
  logic [BANKS-1:0] w_last;
  logic [BANKS-1:0][MEM_PORTS-1:0] b_valid;
  logic [MEM_TAG_W-1:0] b_tag[BANKS][MEM_PORTS];
  logic [BANKS-1:0][MEM_PORTS-1:0] b_error;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_wires
    assign bank_mem[b].rd_valid = rd_valid[b];
    assign rd_ready[b] = bank_mem[b].rd_ready;
    assign bank_mem[b].rd_line = rd_line[b];
    assign bank_mem[b].rd_tag = rd_tag[b];
    assign bank_mem[b].r_ready = r_ready[b];
    assign bank_mem[b].wr_valid = wr_valid[b];
    assign wr_ready[b] = bank_mem[b].wr_ready;
    assign bank_mem[b].wr_line = wr_line[b];
    assign bank_mem[b].wr_tag = wr_tag[b];
    assign bank_mem[b].w_valid = w_valid[b];
    assign w_ready[b] = bank_mem[b].w_ready;
    assign bank_mem[b].w_data = w_data[b];
    assign bank_mem[b].w_strb = w_strb[b];
    assign bank_mem[b].w_poison = w_poison[b];
    assign bank_mem[b].w_last = w_last[b];
    for (genvar p = 0; p < MEM_PORTS; p++) begin : g_lane
      assign r_valid[b][p] = bank_mem[b].r_valid[p];
      assign r_tag[b][p] = bank_mem[b].r_tag[p];
      assign r_data[b][p] = bank_mem[b].r_data[p];
      assign r_poison[b][p] = bank_mem[b].r_poison[p];
      assign r_error[b][p] = bank_mem[b].r_error[p];
      assign r_last[b][p] = bank_mem[b].r_last[p];
      assign b_valid[b][p] = bank_mem[b].b_valid[p];
      assign b_tag[b][p] = bank_mem[b].b_tag[p];
      assign b_error[b][p] = bank_mem[b].b_error[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Reference: port hash (architecture, address split) and line contents
  // ---------------------------------------------------------------------------
  function automatic int ref_port(input line_t line);
    logic [LINE_W-1:0] idx = line >> $clog2(BANKS);
    return int'(^idx);
  endfunction

  function automatic beat_data_t initial_beat(input line_t line, input int beat);
    beat_data_t value;
    for (int i = 0; i < DATA_BITS / 32; i++) begin
      value[i*32+:32] = 32'(line) * 32'h9E37_79B9 ^ 32'(beat * 977 + i * 131) ^ 32'(line >> 32);
    end
    return value;
  endfunction

  // Per-beat stores are keyed by {line, beat}
  typedef logic [LINE_W+7:0] beat_key_t;

  function automatic beat_key_t key(input line_t line, input int beat);
    return {line, 8'(beat)};
  endfunction

  beat_data_t ref_mem[beat_key_t];  // what the banks wrote (strobes merged)
  beat_data_t axi_mem[beat_key_t];  // what the memory model holds
  bit line_busy[line_t];  // one transaction per line at a time, as the banks guarantee

  // Expected write payload, for the memory model to compare with W
  beat_data_t exp_w_data[beat_key_t];
  beat_strb_t exp_w_strb[beat_key_t];
  bit exp_w_poison[beat_key_t];

  // What the memory model injected, for the banks to compare with R and B
  bit inj_r_error[beat_key_t];
  bit inj_r_poison[beat_key_t];
  bit inj_b_error[line_t];
  int early_end[line_t];  // RLAST came on this beat: the later beats are error beats
  bit inserting[MEM_PORTS];  // error beats of an early RLAST are due at the bank

  function automatic beat_data_t ref_beat(input line_t line, input int beat);
    if (ref_mem.exists(key(line, beat))) return ref_mem[key(line, beat)];
    return initial_beat(line, beat);
  endfunction

  function automatic beat_data_t axi_beat(input line_t line, input int beat);
    if (axi_mem.exists(key(line, beat))) return axi_mem[key(line, beat)];
    return initial_beat(line, beat);
  endfunction

  function automatic beat_data_t merge_beat(input beat_data_t old_value,
                                            input beat_data_t new_value, input beat_strb_t strb);
    beat_data_t value = old_value;
    for (int i = 0; i < STRB_BITS; i++) begin
      if (strb[i]) value[i*8+:8] = new_value[i*8+:8];
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned cycle = 0;
  string test_name = "reset";

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("[%0d] %s: FAIL %s", cycle, test_name, what);
  endtask

  // Phase knobs, set by the test sequence
  int gen_read_pct = 0;  // chance per idle cycle that a bank offers a read
  int gen_write_pct = 0;
  int bank_r_ready_pct = 100;
  int bank_w_valid_pct = 100;
  int mem_ready_pct = 100;  // AR, AW, W ready
  int mem_resp_pct = 100;  // chance to offer an R or B beat when one is due
  int mem_min_latency = 4;
  int mem_max_latency = 4;
  int mem_error_pct = 0;
  int mem_poison_pct = 0;
  bit [MEM_PORTS-1:0] hold_r = '0;  // memory sends no R on these ports
  int bank_port_choice[BANKS];  // -1 any port, else the only port the bank uses
  bit inject_unknown = 1'b0;  // memory sends R and B with IDs nothing owns
  int rlast_fault_pct = 0;  // chance per read burst that the memory puts RLAST on a wrong beat
  bit rlast_late = 1'b0;  // the fault is a late RLAST (extra beats), else an early one

  // ---------------------------------------------------------------------------
  // Bank models
  // ---------------------------------------------------------------------------
  typedef struct {
    bit valid;
    line_t line;
    int beat;
  } rd_rec_t;

  typedef struct {
    bit valid;
    line_t line;
  } wr_rec_t;

  typedef struct {
    line_t line;
    beat_data_t data[BEATS];
    beat_strb_t strb[BEATS];
    bit poison[BEATS];
  } w_job_t;

  rd_rec_t rd_out[BANKS][TAGS];
  wr_rec_t wr_out[BANKS][TAGS];
  w_job_t w_queue[BANKS][$];
  int w_beat[BANKS];
  int reads_done[MEM_PORTS];
  int writes_done[MEM_PORTS];
  int reads_issued = 0;
  int writes_issued = 0;
  int rd_issue_cap = 0;  // stop offering reads after this many (per phase)
  int wr_issue_cap = 0;

  function automatic int free_tag(input bit is_read, input int b);
    int candidates[$];
    for (int t = 0; t < TAGS; t++) begin
      if (is_read ? !rd_out[b][t].valid : !wr_out[b][t].valid) candidates.push_back(t);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic line_t pick_line(input int b);
    line_t line;
    do begin
      line = line_t'({$urandom, $urandom});
    end while (line_busy.exists(
        line
    ) || (bank_port_choice[b] >= 0 && ref_port(
        line
    ) != bank_port_choice[b]));
    return line;
  endfunction

  function automatic int outstanding_reads();
    int count = 0;
    for (int b = 0; b < BANKS; b++)
    for (int t = 0; t < TAGS; t++) count += int'(rd_out[b][t].valid);
    return count;
  endfunction

  function automatic int outstanding_writes();
    int count = 0;
    for (int b = 0; b < BANKS; b++) begin
      for (int t = 0; t < TAGS; t++) count += int'(wr_out[b][t].valid);
    end
    return count;
  endfunction

  task automatic bank_step(input int b);
    // Handshakes seen this edge
    if (rd_valid[b] && rd_ready[b]) begin
      rd_out[b][rd_tag[b]] = '{valid: 1'b1, line: rd_line[b], beat: 0};
      rd_valid[b] <= 1'b0;
    end
    if (wr_valid[b] && wr_ready[b]) begin
      w_job_t job;
      job.line = wr_line[b];
      for (int i = 0; i < BEATS; i++) begin
        job.data[i]   = exp_w_data[key(wr_line[b], i)];
        job.strb[i]   = exp_w_strb[key(wr_line[b], i)];
        job.poison[i] = exp_w_poison[key(wr_line[b], i)];
      end
      w_queue[b].push_back(job);
      wr_out[b][wr_tag[b]] = '{valid: 1'b1, line: wr_line[b]};
      wr_valid[b] <= 1'b0;
    end
    if (w_valid[b] && w_ready[b]) begin
      if (w_queue[b].size() == 0) fail($sformatf("bank %0d W beat taken with no write", b));
      else if (w_beat[b] == BEATS - 1) begin
        void'(w_queue[b].pop_front());
        w_beat[b] = 0;
      end else begin
        w_beat[b]++;
      end
    end

    // R and B lanes
    for (int p = 0; p < MEM_PORTS; p++) begin
      if (r_valid[b][p] && r_ready[b][p]) begin
        rd_rec_t rec = rd_out[b][r_tag[b][p]];
        if (!rec.valid) begin
          fail($sformatf("bank %0d port %0d R beat for idle tag %0d", b, p, r_tag[b][p]));
        end else begin
          bit padded = early_end.exists(rec.line) && rec.beat > early_end[rec.line];
          if (ref_port(rec.line) != p) fail($sformatf("bank %0d R on wrong port %0d", b, p));
          if (padded) begin
            // data and poison of an error beat are meaningless
            if (!r_error[b][p])
              fail($sformatf("beat %0d after an early RLAST not an error", rec.beat));
          end else begin
            if (r_data[b][p] != ref_beat(rec.line, rec.beat)) begin
              fail($sformatf("bank %0d tag %0d beat %0d data", b, r_tag[b][p], rec.beat));
            end
            if (r_error[b][p] != inj_r_error[key(rec.line, rec.beat)]) fail("R error flag");
            if (r_poison[b][p] != inj_r_poison[key(rec.line, rec.beat)]) fail("R poison flag");
          end
          if (r_last[b][p] != (rec.beat == BEATS - 1)) fail("R last flag");
          if (early_end.exists(rec.line) && rec.beat == early_end[rec.line]) inserting[p] = 1'b1;
          if (rec.beat == BEATS - 1) begin
            rd_out[b][r_tag[b][p]].valid = 1'b0;
            line_busy.delete(rec.line);
            if (early_end.exists(rec.line)) begin
              early_end.delete(rec.line);
              inserting[p] = 1'b0;
            end
            reads_done[p]++;
          end else begin
            rd_out[b][r_tag[b][p]].beat = rec.beat + 1;
          end
        end
      end
      if (b_valid[b][p]) begin
        wr_rec_t rec = wr_out[b][b_tag[b][p]];
        if (!rec.valid) begin
          fail($sformatf("bank %0d port %0d B for idle tag %0d", b, p, b_tag[b][p]));
        end else begin
          if (ref_port(rec.line) != p) fail($sformatf("bank %0d B on wrong port %0d", b, p));
          if (b_error[b][p] != inj_b_error[rec.line]) fail("B error flag");
          wr_out[b][b_tag[b][p]].valid = 1'b0;
          line_busy.delete(rec.line);
          writes_done[p]++;
        end
      end
      r_ready[b][p] <= ($urandom_range(99) < bank_r_ready_pct);
    end

    // New requests
    if (!(rd_valid[b] && !rd_ready[b]) && reads_issued < rd_issue_cap && $urandom_range(
            99
        ) < gen_read_pct) begin
      int tag = free_tag(1'b1, b);
      if (tag >= 0) begin
        line_t line = pick_line(b);
        line_busy[line] = 1'b1;
        rd_valid[b] <= 1'b1;
        rd_line[b]  <= line;
        rd_tag[b]   <= MEM_TAG_W'(tag);
        reads_issued++;
      end
    end
    if (!(wr_valid[b] && !wr_ready[b]) && writes_issued < wr_issue_cap && $urandom_range(
            99
        ) < gen_write_pct) begin
      int tag = free_tag(1'b0, b);
      if (tag >= 0) begin
        line_t line = pick_line(b);
        bit full = ($urandom_range(1) == 0);  // writebacks are whole; DMA writes strobed
        line_busy[line] = 1'b1;
        for (int i = 0; i < BEATS; i++) begin
          beat_data_t data;
          beat_strb_t strb;
          for (int j = 0; j < DATA_BITS / 32; j++) data[j*32+:32] = $urandom;
          for (int j = 0; j < STRB_BITS / 32; j++) strb[j*32+:32] = full ? '1 : $urandom;
          exp_w_data[key(line, i)] = data;
          exp_w_strb[key(line, i)] = strb;
          exp_w_poison[key(line, i)] = ($urandom_range(9) == 0);
          ref_mem[key(line, i)] = merge_beat(ref_beat(line, i), data, strb);
        end
        wr_valid[b] <= 1'b1;
        wr_line[b]  <= line;
        wr_tag[b]   <= MEM_TAG_W'(tag);
        writes_issued++;
      end
    end

    // W beats of the oldest accepted write
    if (!(w_valid[b] && !w_ready[b])) begin
      int beat = w_beat[b];
      if (w_queue[b].size() > 0 && $urandom_range(99) < bank_w_valid_pct) begin
        w_valid[b]  <= 1'b1;
        w_data[b]   <= w_queue[b][0].data[beat];
        w_strb[b]   <= w_queue[b][0].strb[beat];
        w_poison[b] <= w_queue[b][0].poison[beat];
        w_last[b]   <= (beat == BEATS - 1);
      end else begin
        w_valid[b] <= 1'b0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // AXI4 memory model, one per port
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [MEM_ID_BITS-1:0] id;
    line_t line;
    int beat;
    int due;
    int last_beat;  // the beat sent with RLAST
    int fault;  // RLAST fault class, -1 for none
  } burst_t;

  // RLAST fault classes: early on beat k (0..BEATS-2), then late by 1..LATE_MAX extra beats
  localparam int unsigned LATE_MAX = 3;
  localparam int unsigned FAULT_CLASSES = BEATS - 1 + LATE_MAX;

  typedef struct {
    logic [MEM_ID_BITS-1:0] id;
    line_t line;
  } aw_rec_t;

  typedef struct {
    beat_data_t data[BEATS];
    beat_strb_t strb[BEATS];
    bit poison[BEATS];
  } w_burst_t;

  typedef struct {
    logic [MEM_ID_BITS-1:0] id;
    line_t line;
    int due;
    bit error;
  } b_rec_t;

  burst_t rd_bursts[MEM_PORTS][$];
  aw_rec_t aw_queue[MEM_PORTS][$];
  w_burst_t w_done[MEM_PORTS][$];
  w_burst_t w_cur[MEM_PORTS];
  int w_cur_beats[MEM_PORTS];
  b_rec_t b_pending[MEM_PORTS][$];
  bit rd_id_busy[MEM_PORTS][IDS];
  bit wr_id_busy[MEM_PORTS][IDS];
  int r_burst_sel[MEM_PORTS];  // index of the burst whose beat is on R
  bit r_spurious[MEM_PORTS];  // the beat on R belongs to no burst
  int rd_outstanding_max[MEM_PORTS];
  int unknown_r_sent[MEM_PORTS];
  int unknown_b_sent[MEM_PORTS];
  int unknown_r_reported[MEM_PORTS];
  int unknown_b_reported[MEM_PORTS];
  int r_beats[MEM_PORTS];
  int rready_low_cycles[MEM_PORTS];
  int next_fault[MEM_PORTS];  // class of the port's next RLAST fault, in turn
  int faults_sent[MEM_PORTS];
  int class_sent[FAULT_CLASSES];
  int class_reused[FAULT_CLASSES];  // the faulty burst's ID was taken again by a later AR
  int reuse_wait[MEM_PORTS][IDS];  // class of the fault last sent on the ID, -1 none
  int fault_end_cycle[MEM_PORTS][IDS];
  int reuse_gap_min;

  // RRESP/BRESP 1x (SLVERR, DECERR) is an error; OKAY and EXOKAY are good
  function automatic logic [1:0] pick_resp(input bit error);
    return {error, 1'($urandom_range(9) == 0)};
  endfunction

  function automatic int latency();
    return $urandom_range(mem_max_latency, mem_min_latency);
  endfunction

  task automatic check_burst_fields(
      input int p, input logic [ADDR_BITS-1:0] addr, input logic [7:0] len, input logic [2:0] size,
      input logic [1:0] burst, input logic lock, input logic [3:0] cache, input logic [2:0] prot,
      input string channel);
    if (len != 8'(BEATS - 1)) fail({channel, " length"});
    if (size != 3'($clog2(DATA_BITS / 8))) fail({channel, " size"});
    if (burst != 2'b01) fail({channel, " burst type"});
    if (lock != 1'b0 || prot != 3'b000 || cache != 4'b0011) fail({channel, " attributes"});
    if (addr[OFFSET_BITS-1:0] != '0) fail({channel, " address not line aligned"});
    if (ref_port(line_t'(addr >> OFFSET_BITS)) != p) fail({channel, " on the wrong port"});
  endtask

  task automatic memory_step(input int p);
    // AR
    if (mem_arvalid_o[p] && mem_arready_i[p]) begin
      burst_t burst;
      check_burst_fields(p, mem_araddr_o[p], mem_arlen_o[p], mem_arsize_o[p], mem_arburst_o[p],
                         mem_arlock_o[p], mem_arcache_o[p], mem_arprot_o[p], "AR");
      if (rd_id_busy[p][mem_arid_o[p]]) fail("AR reuses an outstanding ID");
      rd_id_busy[p][mem_arid_o[p]] = 1'b1;
      if (reuse_wait[p][mem_arid_o[p]] >= 0) begin
        class_reused[reuse_wait[p][mem_arid_o[p]]]++;
        if (cycle - fault_end_cycle[p][mem_arid_o[p]] < reuse_gap_min)
          reuse_gap_min = cycle - fault_end_cycle[p][mem_arid_o[p]];
        reuse_wait[p][mem_arid_o[p]] = -1;
      end
      burst.id = mem_arid_o[p];
      burst.line = line_t'(mem_araddr_o[p] >> OFFSET_BITS);
      burst.beat = 0;
      burst.due = cycle + latency();
      burst.last_beat = BEATS - 1;
      burst.fault = -1;
      if ($urandom_range(99) < rlast_fault_pct) begin
        if (rlast_late) begin
          burst.fault = (next_fault[p] % LATE_MAX) + BEATS - 1;
          burst.last_beat = BEATS + (next_fault[p] % LATE_MAX);
        end else begin
          burst.fault = next_fault[p] % (BEATS - 1);
          burst.last_beat = burst.fault;
          early_end[burst.line] = burst.fault;
        end
        next_fault[p]++;
        faults_sent[p]++;
        class_sent[burst.fault]++;
      end
      rd_bursts[p].push_back(burst);
      if (rd_bursts[p].size() > rd_outstanding_max[p]) rd_outstanding_max[p] = rd_bursts[p].size();
    end
    // AW
    if (mem_awvalid_o[p] && mem_awready_i[p]) begin
      check_burst_fields(p, mem_awaddr_o[p], mem_awlen_o[p], mem_awsize_o[p], mem_awburst_o[p],
                         mem_awlock_o[p], mem_awcache_o[p], mem_awprot_o[p], "AW");
      if (wr_id_busy[p][mem_awid_o[p]]) fail("AW reuses an outstanding ID");
      wr_id_busy[p][mem_awid_o[p]] = 1'b1;
      aw_queue[p].push_back('{id: mem_awid_o[p], line: line_t'(mem_awaddr_o[p] >> OFFSET_BITS)});
    end
    // W
    if (mem_wvalid_o[p] && mem_wready_i[p]) begin
      int beat = w_cur_beats[p];
      w_cur[p].data[beat]   = mem_wdata_o[p];
      w_cur[p].strb[beat]   = mem_wstrb_o[p];
      w_cur[p].poison[beat] = mem_wuser_o[p];
      if (mem_wlast_o[p] != (beat == BEATS - 1)) fail("WLAST not on the last beat");
      if (beat == BEATS - 1) begin
        w_done[p].push_back(w_cur[p]);
        w_cur_beats[p] = 0;
      end else begin
        w_cur_beats[p] = beat + 1;
      end
    end
    // Pair write data with addresses in AW order
    while (aw_queue[p].size() > 0 && w_done[p].size() > 0) begin
      aw_rec_t aw = aw_queue[p].pop_front();
      w_burst_t wb = w_done[p].pop_front();
      bit error = ($urandom_range(99) < mem_error_pct);
      for (int i = 0; i < BEATS; i++) begin
        if (!exp_w_data.exists(key(aw.line, i))) begin
          fail("W for a line no bank wrote");
          break;
        end
        if (wb.data[i] != exp_w_data[key(
                aw.line, i
            )] || wb.strb[i] != exp_w_strb[key(
                aw.line, i
            )] || wb.poison[i] != exp_w_poison[key(
                aw.line, i
            )]) begin
          fail($sformatf("port %0d W beat %0d does not match its AW line", p, i));
        end
        axi_mem[key(aw.line, i)] = merge_beat(axi_beat(aw.line, i), wb.data[i], wb.strb[i]);
      end
      inj_b_error[aw.line] = error;
      b_pending[p].push_back('{id: aw.id, line: aw.line, due: cycle + latency(), error: error});
    end
    if (!mem_bready_o[p]) fail("BREADY low");

    // R beat handshake, then the next beat (any due burst: beats interleave)
    if (mem_rvalid_i[p] && mem_rready_o[p]) begin
      r_beats[p]++;
      if (inserting[p]) fail("R taken while error beats are inserted");
      if (!r_spurious[p]) begin
        int sel = r_burst_sel[p];
        if (rd_bursts[p][sel].beat == rd_bursts[p][sel].last_beat) begin
          burst_t done = rd_bursts[p][sel];
          rd_id_busy[p][done.id] = 1'b0;
          if (done.fault >= 0) begin
            reuse_wait[p][done.id] = done.fault;
            fault_end_cycle[p][done.id] = cycle;
          end
          rd_bursts[p].delete(sel);
        end else begin
          rd_bursts[p][sel].beat++;
        end
      end
    end
    if (!mem_rvalid_i[p] || mem_rready_o[p]) begin
      int due[$];
      mem_rvalid_i[p] <= 1'b0;
      r_spurious[p] = 1'b0;
      if (inject_unknown) begin
        if (unknown_r_sent[p] < 8 && $urandom_range(1) == 0) begin
          mem_rvalid_i[p] <= 1'b1;
          mem_rid_i[p] <= MEM_ID_BITS'($urandom);
          mem_rdata_i[p] <= '0;
          mem_rresp_i[p] <= 2'b00;
          mem_rlast_i[p] <= 1'($urandom);
          mem_ruser_i[p] <= 1'b0;
          r_spurious[p] = 1'b1;
          unknown_r_sent[p]++;
        end
      end else if (!hold_r[p] && $urandom_range(99) < mem_resp_pct) begin
        for (int i = 0; i < rd_bursts[p].size(); i++) begin
          if (rd_bursts[p][i].due <= cycle) due.push_back(i);
        end
        if (due.size() > 0) begin
          int sel = due[$urandom_range(due.size()-1)];
          burst_t burst = rd_bursts[p][sel];
          bit error = ($urandom_range(99) < mem_error_pct);
          bit poison = ($urandom_range(99) < mem_poison_pct);
          r_burst_sel[p] = sel;
          mem_rvalid_i[p] <= 1'b1;
          mem_rid_i[p] <= burst.id;
          mem_rresp_i[p] <= pick_resp(error);
          mem_rlast_i[p] <= (burst.beat == burst.last_beat);
          mem_ruser_i[p] <= poison;
          if (burst.beat < BEATS) begin
            inj_r_error[key(burst.line, burst.beat)]  = error;
            inj_r_poison[key(burst.line, burst.beat)] = poison;
            mem_rdata_i[p] <= axi_beat(burst.line, burst.beat);
          end else begin
            mem_rdata_i[p] <= {(DATA_BITS / 32) {$urandom}};  // past the line: must not arrive
          end
        end
      end
    end

    // B (BREADY is always high, so a B lasts one cycle)
    mem_bvalid_i[p] <= 1'b0;
    if (inject_unknown) begin
      if (unknown_b_sent[p] < 8 && $urandom_range(1) == 0) begin
        mem_bvalid_i[p] <= 1'b1;
        mem_bid_i[p] <= MEM_ID_BITS'($urandom);
        mem_bresp_i[p] <= 2'b00;
        unknown_b_sent[p]++;
      end
    end else if ($urandom_range(99) < mem_resp_pct) begin
      int due[$];
      for (int i = 0; i < b_pending[p].size(); i++) begin
        if (b_pending[p][i].due <= cycle) due.push_back(i);
      end
      if (due.size() > 0) begin
        int sel = due[$urandom_range(due.size()-1)];
        mem_bvalid_i[p] <= 1'b1;
        mem_bid_i[p] <= b_pending[p][sel].id;
        mem_bresp_i[p] <= pick_resp(b_pending[p][sel].error);
        wr_id_busy[p][b_pending[p][sel].id] = 1'b0;
        b_pending[p].delete(sel);
      end
    end

    if (!mem_rready_o[p]) rready_low_cycles[p]++;
    if (err_o[2*p].valid) begin
      unknown_r_reported[p]++;
      if (err_o[2*p].kind != ERR_PROTOCOL) fail("unknown RID reported with the wrong kind");
    end
    if (err_o[2*p+1].valid) begin
      unknown_b_reported[p]++;
      if (err_o[2*p+1].kind != ERR_PROTOCOL) fail("unknown BID reported with the wrong kind");
    end

    mem_arready_i[p] <= ($urandom_range(99) < mem_ready_pct);
    mem_awready_i[p] <= ($urandom_range(99) < mem_ready_pct);
    mem_wready_i[p]  <= ($urandom_range(99) < mem_ready_pct);
  endtask

  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni) begin
      for (int p = 0; p < MEM_PORTS; p++) memory_step(p);
      for (int b = 0; b < BANKS; b++) bank_step(b);
      if (inject_unknown && (|r_valid || |b_valid)) fail("spurious beat reached a bank");
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  task automatic finish_test(input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors - errors_before);
    end
  endtask

  task automatic quiet();
    gen_read_pct  = 0;
    gen_write_pct = 0;
  endtask

  task automatic drain(input int limit);
    int waited = 0;
    while ((outstanding_reads() != 0 || outstanding_writes() != 0 || |rd_valid || |wr_valid) &&
           waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "not drained: %0d reads, %0d writes outstanding",
           outstanding_reads(),
           outstanding_writes()
           ));
    end
    repeat (10) @(posedge clk_i);
  endtask

  task automatic reset_knobs();
    gen_read_pct = 0;
    gen_write_pct = 0;
    bank_r_ready_pct = 100;
    bank_w_valid_pct = 100;
    mem_ready_pct = 100;
    mem_resp_pct = 100;
    mem_min_latency = 4;
    mem_max_latency = 4;
    mem_error_pct = 0;
    mem_poison_pct = 0;
    hold_r = '0;
    inject_unknown = 1'b0;
    rlast_fault_pct = 0;
    rlast_late = 1'b0;
    for (int b = 0; b < BANKS; b++) bank_port_choice[b] = -1;
    reads_issued  = 0;
    writes_issued = 0;
    for (int p = 0; p < MEM_PORTS; p++) begin
      reads_done[p] = 0;
      writes_done[p] = 0;
      r_beats[p] = 0;
      rready_low_cycles[p] = 0;
      rd_outstanding_max[p] = 0;
    end
  endtask

  // Random reads and writes with errors, poison, backpressure on every side
  task automatic test_random();
    int errors_at_start = errors;
    test_name = "random_traffic";
    reset_knobs();
    gen_read_pct = 40;
    gen_write_pct = 25;
    bank_r_ready_pct = 70;
    bank_w_valid_pct = 70;
    mem_ready_pct = 60;
    mem_resp_pct = 70;
    mem_min_latency = 1;
    mem_max_latency = 60;
    mem_error_pct = 5;
    mem_poison_pct = 5;
    rd_issue_cap = 3000;
    wr_issue_cap = 2000;
    repeat (20000) @(posedge clk_i);
    quiet();
    drain(20000);
    if (reads_done[0] + reads_done[1] != reads_issued) fail("reads lost");
    if (writes_done[0] + writes_done[1] != writes_issued) fail("writes lost");
    if (reads_done[0] == 0 || reads_done[1] == 0) fail("a port carried no reads");
    for (int p = 0; p < MEM_PORTS; p++) begin
      if (unknown_r_reported[p] != 0 || unknown_b_reported[p] != 0) fail("false protocol error");
    end
    $display("  %0d reads, %0d writes", reads_issued, writes_issued);
    finish_test(errors_at_start);
  endtask

  // Streaming reads with no backpressure: both ports near one beat a cycle, RREADY high
  task automatic test_full_rate();
    int errors_at_start = errors;
    int window = 4000;
    test_name = "full_rate_reads";
    reset_knobs();
    mem_min_latency = 16;
    mem_max_latency = 16;
    gen_read_pct = 100;
    rd_issue_cap = 1 << 30;
    repeat (500) @(posedge clk_i);
    for (int p = 0; p < MEM_PORTS; p++) begin
      r_beats[p] = 0;
      rready_low_cycles[p] = 0;
    end
    repeat (window) @(posedge clk_i);
    for (int p = 0; p < MEM_PORTS; p++) begin
      real rate = real'(r_beats[p]) / real'(window);
      $display("  port %0d: %0.3f R beats a cycle", p, rate);
      if (rate < 0.85) fail($sformatf("port %0d read rate %0.3f below 0.85", p, rate));
      if (rready_low_cycles[p] != 0) fail("RREADY low while every bank was ready");
    end
    quiet();
    drain(20000);
    finish_test(errors_at_start);
  endtask

  // Port 0 returns nothing: its ID pool runs dry at 2^MEM_ID_BITS bursts and stops
  // AR there, while port 1 keeps serving the bank that uses it
  task automatic test_id_exhaustion();
    int errors_at_start = errors;
    int port1_before;
    test_name = "id_pool_exhaustion";
    reset_knobs();
    for (int b = 0; b < BANKS; b++) bank_port_choice[b] = (b == BANKS - 1) ? 1 : 0;
    hold_r = 2'b01;
    gen_read_pct = 100;
    rd_issue_cap = 1 << 30;
    repeat (1000) @(posedge clk_i);
    port1_before = reads_done[1];
    repeat (1000) @(posedge clk_i);
    if (rd_bursts[0].size() != IDS) begin
      fail($sformatf("port 0 holds %0d bursts, expected %0d", rd_bursts[0].size(), IDS));
    end
    if (rd_outstanding_max[0] != IDS) fail("port 0 went past its ID pool");
    if (reads_done[1] - port1_before < 100) fail("port 1 stalled behind port 0");
    quiet();
    hold_r = '0;
    drain(20000);
    finish_test(errors_at_start);
  endtask

  // R and B with IDs nothing owns: dropped, reported as protocol errors, never seen
  task automatic test_unknown_ids();
    int errors_at_start = errors;
    test_name = "unknown_ids";
    reset_knobs();
    for (int p = 0; p < MEM_PORTS; p++) begin
      unknown_r_sent[p] = 0;
      unknown_b_sent[p] = 0;
      unknown_r_reported[p] = 0;
      unknown_b_reported[p] = 0;
    end
    $assertoff(0, tb_mem.u_dut.u_mem_sva);  // the slave-rule checks would fire by design
    inject_unknown = 1'b1;
    repeat (200) @(posedge clk_i);
    inject_unknown = 1'b0;
    repeat (10) @(posedge clk_i);
    $asserton(0, tb_mem.u_dut.u_mem_sva);
    for (int p = 0; p < MEM_PORTS; p++) begin
      if (unknown_r_sent[p] == 0 || unknown_r_reported[p] != unknown_r_sent[p]) begin
        fail($sformatf(
             "port %0d: %0d unknown R sent, %0d reported",
             p,
             unknown_r_sent[p],
             unknown_r_reported[p]
             ));
      end
      if (unknown_b_sent[p] == 0 || unknown_b_reported[p] != unknown_b_sent[p]) begin
        fail($sformatf(
             "port %0d: %0d unknown B sent, %0d reported",
             p,
             unknown_b_sent[p],
             unknown_b_reported[p]
             ));
      end
    end
    // traffic still works afterwards
    gen_read_pct  = 50;
    gen_write_pct = 50;
    rd_issue_cap  = 200;
    wr_issue_cap  = 200;
    repeat (2000) @(posedge clk_i);
    quiet();
    drain(20000);
    finish_test(errors_at_start);
  endtask

  // RLAST on a wrong beat (interface, memory ports): every fill still gets BEATS beats,
  // an early RLAST's missing beats as errors while RREADY is low, a late one's extra beats
  // are dropped and its ID stays busy until RLAST; each burst is reported once, and the
  // ID serves the next burst that takes it. Light traffic first (IDs reused at once),
  // then backpressure, errors and poison.
  task automatic test_rlast_fault(input bit late);
    int errors_at_start = errors;
    int first_class = late ? BEATS - 1 : 0;
    int classes = late ? LATE_MAX : BEATS - 1;
    test_name = late ? "late_rlast" : "early_rlast";
    reset_knobs();
    for (int p = 0; p < MEM_PORTS; p++) begin
      next_fault[p] = 0;
      faults_sent[p] = 0;
      unknown_r_reported[p] = 0;
      unknown_b_reported[p] = 0;
      for (int i = 0; i < IDS; i++) reuse_wait[p][i] = -1;
    end
    for (int c = 0; c < FAULT_CLASSES; c++) begin
      class_sent[c]   = 0;
      class_reused[c] = 0;
    end
    reuse_gap_min = 1 << 30;
    rlast_late = late;
    rlast_fault_pct = 30;
    gen_read_pct = 10;
    gen_write_pct = 5;
    mem_min_latency = 2;
    mem_max_latency = 20;
    rd_issue_cap = 400;
    wr_issue_cap = 100;
    repeat (4000) @(posedge clk_i);
    gen_read_pct = 40;
    gen_write_pct = 25;
    bank_r_ready_pct = 70;
    bank_w_valid_pct = 70;
    mem_ready_pct = 60;
    mem_resp_pct = 70;
    mem_max_latency = 60;
    mem_error_pct = 5;
    mem_poison_pct = 5;
    rd_issue_cap = 2000;
    wr_issue_cap = 1000;
    repeat (10000) @(posedge clk_i);
    quiet();
    drain(20000);
    if (reads_done[0] + reads_done[1] != reads_issued) fail("reads lost");
    if (writes_done[0] + writes_done[1] != writes_issued) fail("writes lost");
    for (int p = 0; p < MEM_PORTS; p++) begin
      if (faults_sent[p] == 0) fail($sformatf("port %0d: no RLAST fault sent", p));
      if (unknown_r_reported[p] != faults_sent[p]) begin
        fail($sformatf(
             "port %0d: %0d RLAST faults sent, %0d reported",
             p,
             faults_sent[p],
             unknown_r_reported[p]
             ));
      end
      if (unknown_b_reported[p] != 0) fail("false write protocol error");
    end
    for (int c = first_class; c < first_class + classes; c++) begin
      if (class_sent[c] == 0 || class_reused[c] == 0) begin
        fail($sformatf(
             "fault class %0d: %0d sent, %0d IDs reused", c, class_sent[c], class_reused[c]));
      end
    end
    $display("  %0d reads, %0d RLAST faults, ID reused %0d cycles after the fault at the earliest",
             reads_issued, faults_sent[0] + faults_sent[1], reuse_gap_min);
    finish_test(errors_at_start);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rd_valid = '0;
    wr_valid = '0;
    w_valid = '0;
    r_ready = '1;
    mem_arready_i = '0;
    mem_awready_i = '0;
    mem_wready_i = '0;
    mem_rvalid_i = '0;
    mem_bvalid_i = '0;
    for (int b = 0; b < BANKS; b++) begin
      w_beat[b] = 0;
      bank_port_choice[b] = -1;
      for (int t = 0; t < TAGS; t++) begin
        rd_out[b][t].valid = 1'b0;
        wr_out[b][t].valid = 1'b0;
      end
    end
    for (int p = 0; p < MEM_PORTS; p++) begin
      w_cur_beats[p] = 0;
      r_spurious[p]  = 1'b0;
      inserting[p]   = 1'b0;
      for (int i = 0; i < IDS; i++) reuse_wait[p][i] = -1;
    end
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (5) @(posedge clk_i);

    test_random();
    test_full_rate();
    // Needs more bank tags on port 0 than the pool has IDs
    if ((BANKS - 1) * TAGS > IDS) test_id_exhaustion();
    test_unknown_ids();
    test_rlast_fault(1'b0);
    test_rlast_fault(1'b1);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(2 * MAX_CYCLES);
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
