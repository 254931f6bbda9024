// AXI4 memory slave on one memory port over the shared sparse memory: random latency and
// backpressure or a fixed 64-cycle round trip, out-of-order IDs, interleaved R beats, RRESP,
// RUSER and BRESP error injection, a maximal-interleave mode, protocol faults (RLAST early or
// late, R and B with IDs nothing owns; knobs in tests_memfault.svh, all off by default), and
// checks of the master's rules (spec, memory ports).

module tb_axi_mem
  import tb_pkg::*;
  import tb_test_pkg::tb_runner;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic [MEM_ID_BITS-1:0] awid,
    input  logic [      ABITS-1:0] awaddr,
    input  logic [            7:0] awlen,
    input  logic [            2:0] awsize,
    input  logic [            1:0] awburst,
    input  logic                   awlock,
    input  logic [            3:0] awcache,
    input  logic [            2:0] awprot,
    input  logic                   awvalid,
    output logic                   awready,
    input  logic [      DBITS-1:0] wdata,
    input  logic [    DBITS/8-1:0] wstrb,
    input  logic                   wlast,
    input  logic                   wuser,
    input  logic                   wvalid,
    output logic                   wready,
    output logic [MEM_ID_BITS-1:0] bid,
    output logic [            1:0] bresp,
    output logic                   bvalid,
    input  logic                   bready,
    input  logic [MEM_ID_BITS-1:0] arid,
    input  logic [      ABITS-1:0] araddr,
    input  logic [            7:0] arlen,
    input  logic [            2:0] arsize,
    input  logic [            1:0] arburst,
    input  logic                   arlock,
    input  logic [            3:0] arcache,
    input  logic [            2:0] arprot,
    input  logic                   arvalid,
    output logic                   arready,
    output logic [MEM_ID_BITS-1:0] rid,
    output logic [      DBITS-1:0] rdata,
    output logic [            1:0] rresp,
    output logic                   rlast,
    output logic                   ruser,
    output logic                   rvalid,
    input  logic                   rready
);
  /* verilator no_inline_module */  // one model class for every instance

  localparam int SIZE_CODE = $clog2(BEAT_BYTES);

  typedef struct packed {
    logic [MEM_ID_BITS-1:0] id;
    u64 line;
    int beat;
    int last;  // beat sent with RLAST: BEATS-1, or earlier or later under a fault
    longint due;
    longint seq;
  } rd_t;

  typedef struct packed {
    logic [MEM_ID_BITS-1:0] id;
    u64 line;
  } aw_t;

  typedef struct packed {
    line_data_t data;
    logic [63:0] mask;
    logic [7:0] poison;
  } wburst_t;

  typedef struct packed {
    logic [MEM_ID_BITS-1:0] id;
    u64 line;
    longint due;
    logic [1:0] resp;
  } b_t;

  rd_t rq[$];
  aw_t awq[$];
  wburst_t wq[$];
  b_t bq[$];
  wburst_t wcur;
  int wbeat;
  int pick_b_sent;  // index in bq of the response on B
  int r_cur;  // index in rq of the burst whose beat is on R, -1 if none
  logic r_stray;  // the beat on R has an ID with no burst outstanding
  logic b_stray;  // likewise the response on B
  int strays;  // stray beats and responses sent, to vary their IDs and payload
  longint seq;

  // previous-cycle state for handshake stability checks
  logic ar_hold, aw_hold, w_hold;
  logic [MEM_ID_BITS+ABITS+8+3+2+1+4+3-1:0] ar_prev, aw_prev;
  logic [DBITS+DBITS/8+2-1:0] w_prev;

  function automatic int latency();
    if (mem_fixed) return MEM_FIXED_LATENCY;
    return $urandom_range(mem_lat_max, mem_lat_min);
  endfunction

  function automatic logic stall();
    return !mem_fixed && $urandom_range(99) < mem_stall_pct;
  endfunction

  function automatic void check_burst(input string ch, input logic [ABITS-1:0] addr, input logic [7:0] len,
                                      input logic [2:0] size, input logic [1:0] burst, input logic lock,
                                      input logic [3:0] cache, input logic [2:0] prot);
    u64 line = u64'(addr) >> 6;
    if (len != 8'(NBEATS - 1) || size != 3'(SIZE_CODE) || burst != 2'b01 || addr[5:0] != 0)
      tb_error($sformatf("mem port %0d %s: burst addr %h len %0d size %0d burst %0d is not one line INCR", PORT, ch,
                         addr, len, size, burst));
    if (lock != 1'b0 || cache != 4'b0011 || prot != 3'b000)
      tb_error($sformatf("mem port %0d %s: lock %0d cache %b prot %b", PORT, ch, lock, cache, prot));
    if (port_of(line) != PORT)
      tb_error($sformatf("mem port %0d %s: line %h belongs to port %0d", PORT, ch, line, port_of(line)));
    if (mem_outstanding.exists(line))
      tb_error($sformatf("mem port %0d %s: line %h already has a burst outstanding", PORT, ch, line));
    mem_outstanding[line] = mem_outstanding.exists(line) ? mem_outstanding[line] + 1 : 1;
  endfunction

  function automatic void line_done(input u64 line);
    if (!mem_outstanding.exists(line)) return;
    if (mem_outstanding[line] <= 1) mem_outstanding.delete(line);
    else mem_outstanding[line] = mem_outstanding[line] - 1;
  endfunction

  // Oldest burst per ID goes first; among IDs the order is random (or oldest in fixed mode).
  // Interleave mode: no burst gets a later beat while any burst still waits for its first.
  function automatic int pick_read();
    int cands[$];
    logic first_beats_only = 1'b0;
    if (tb_runner::mem_interleave_port == PORT) foreach (rq[i]) if (rq[i].beat == 0) first_beats_only = 1'b1;
    foreach (rq[i]) begin
      logic older_same_id = 1'b0;
      if (rq[i].due > cycle) continue;
      if (first_beats_only && rq[i].beat != 0) continue;
      for (int j = 0; j < i; j++) if (rq[j].id == rq[i].id) older_same_id = 1'b1;
      if (!older_same_id) cands.push_back(i);
    end
    if (cands.size() == 0) return -1;
    if (mem_fixed) return cands[0];
    return cands[$urandom_range(cands.size() - 1)];
  endfunction

  function automatic int pick_b();
    foreach (bq[i]) begin
      logic older_same_id = 1'b0;
      if (bq[i].due > cycle) continue;
      for (int j = 0; j < i; j++) if (bq[j].id == bq[i].id) older_same_id = 1'b1;
      if (!older_same_id) return i;
    end
    return -1;
  endfunction

  // An ID with no read burst outstanding and none being requested; -1 if every ID is busy
  function automatic int stray_read_id();
    for (int i = 0; i < (1 << MEM_ID_BITS); i++) begin
      automatic int id = ((1 << MEM_ID_BITS) - 1 - strays - i) & ((1 << MEM_ID_BITS) - 1);
      automatic logic used = arvalid && int'(arid) == id;
      foreach (rq[j]) if (int'(rq[j].id) == id) used = 1'b1;
      if (!used) return id;
    end
    return -1;
  endfunction

  // An ID with no write outstanding (AW taken, B not sent) and none being requested
  function automatic int stray_write_id();
    for (int i = 0; i < (1 << MEM_ID_BITS); i++) begin
      automatic int id = ((1 << MEM_ID_BITS) - 1 - strays - i) & ((1 << MEM_ID_BITS) - 1);
      automatic logic used = awvalid && int'(awid) == id;
      foreach (awq[j]) if (int'(awq[j].id) == id) used = 1'b1;
      foreach (bq[j]) if (int'(bq[j].id) == id) used = 1'b1;
      if (!used) return id;
    end
    return -1;
  endfunction

  // RLAST beat of a new read burst: a fault on the chosen line or at the knobs' rates
  function automatic int read_last_beat(input u64 line, input logic [MEM_ID_BITS-1:0] id);
    if (tb_runner::mf_early_at.exists(line) ||
        (tb_runner::mf_early_pct > 0 && $urandom_range(99) < tb_runner::mf_early_pct)) begin
      if (!tb_runner::mf_early_at.exists(line)) tb_runner::mf_early_at[line] = $urandom_range(NBEATS - 2);
      tb_runner::mf_note(tb_runner::MF_EARLY, PORT, line, int'(id), tb_runner::mf_early_at[line]);
      return tb_runner::mf_early_at[line];
    end
    if (tb_runner::mf_late_by.exists(line) ||
        (tb_runner::mf_late_pct > 0 && $urandom_range(99) < tb_runner::mf_late_pct)) begin
      automatic int extra = tb_runner::mf_late_by.exists(line) ? tb_runner::mf_late_by[line] : $urandom_range(3, 1);
      tb_runner::mf_late_by.delete(line);
      tb_runner::mf_note(tb_runner::MF_LATE, PORT, line, int'(id), NBEATS - 1 + extra);
      return NBEATS - 1 + extra;
    end
    return NBEATS - 1;
  endfunction

  function automatic void write_line(input aw_t aw, input wburst_t w);
    line_data_t d = mem_read(aw.line);
    logic [7:0] pois = mem_poison_of(aw.line);
    logic [7:0] rerr = mem_rerr_of(aw.line);
    b_t b;
    if (debug) $display("%0d MEM %0d W id %0d line %h data %h", cycle, PORT, aw.id, aw.line, w.data);
    ref_mem_write(aw.line, w.data, w.poison, w.mask);
    for (int i = 0; i < 64; i++) if (w.mask[i]) d[8*i+:8] = w.data[8*i+:8];
    for (int bt = 0; bt < NBEATS; bt++) begin
      if (w.mask[BEAT_BYTES*bt+:BEAT_BYTES] == '1) begin
        pois[bt] = w.poison[bt];
        rerr[bt] = 1'b0;
      end else if (w.poison[bt]) pois[bt] = 1'b1;
    end
    mem_data[aw.line] = d;
    mem_poison[aw.line] = pois;
    mem_rerr[aw.line] = rerr;
    if (w.mask == '1) tb_runner::mf_early_at.delete(aw.line);  // an early-RLAST fault lasts until the line is written
    b.id = aw.id;
    b.line = aw.line;
    b.due = cycle + (mem_fixed ? 8 : longint'($urandom_range((mem_b_lat_max > 0) ? mem_b_lat_max : mem_lat_max / 2, 1))) +
            longint'(mem_b_extra);
    b.resp = ($urandom_range(99) < mem_bresp_err_pct || mem_berr.exists(aw.line)) ? RESP_SLVERR : RESP_OKAY;
    bq.push_back(b);
  endfunction

  logic dumped;
  always @(posedge clk) begin
    if (dump_req && !dumped) begin
      dumped = 1'b1;
      foreach (rq[i]) $display("DUMP mem port %0d read id %0d line %h beat %0d due %0d", PORT, rq[i].id, rq[i].line, rq[i].beat, rq[i].due);
      foreach (bq[i]) $display("DUMP mem port %0d write response id %0d line %h due %0d", PORT, bq[i].id, bq[i].line, bq[i].due);
      $display("DUMP mem port %0d: aw %0d w bursts %0d rvalid %0d rready %0d", PORT, awq.size(), wq.size(), rvalid, rready);
    end
    if (!rst_n) begin
      rq.delete();
      awq.delete();
      wq.delete();
      bq.delete();
      mem_outstanding.delete();
      mem_writes_open.delete();
      wbeat = 0;
      wcur = '0;
      r_cur = -1;
      r_stray = 1'b0;
      b_stray = 1'b0;
      strays = 0;
      seq = 0;
      ar_hold = 1'b0;
      aw_hold = 1'b0;
      w_hold = 1'b0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
    end else begin
      // stability of the master's payload while it waits for ready
      if (ar_hold && (!arvalid || {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot} != ar_prev))
        tb_error($sformatf("mem port %0d AR changed or dropped before ready", PORT));
      if (aw_hold && (!awvalid || {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot} != aw_prev))
        tb_error($sformatf("mem port %0d AW changed or dropped before ready", PORT));
      if (w_hold && (!wvalid || {wdata, wstrb, wlast, wuser} != w_prev))
        tb_error($sformatf("mem port %0d W changed or dropped before ready", PORT));
      ar_hold = arvalid && !arready;
      aw_hold = awvalid && !awready;
      w_hold = wvalid && !wready;
      ar_prev = {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot};
      aw_prev = {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot};
      w_prev = {wdata, wstrb, wlast, wuser};
      if (bvalid && !bready) tb_error($sformatf("mem port %0d BREADY low", PORT));

      if (arvalid && arready) begin
        rd_t r;
        check_burst("AR", araddr, arlen, arsize, arburst, arlock, arcache, arprot);
        r.id = arid;
        r.line = u64'(araddr) >> 6;
        r.beat = 0;
        r.due = cycle + longint'(latency()) - 1;
        r.last = read_last_beat(r.line, arid);
        r.seq = seq++;
        rq.push_back(r);
        touch(r.line);
        mem_event(MEV_AR, r.line);
        merge_note_ar(r.line);
        if (debug) $display("%0d MEM %0d AR id %0d line %h", cycle, PORT, arid, r.line);
      end
      if (awvalid && awready) begin
        aw_t a;
        check_burst("AW", awaddr, awlen, awsize, awburst, awlock, awcache, awprot);
        a.id = awid;
        a.line = u64'(awaddr) >> 6;
        awq.push_back(a);
        touch(a.line);
        mem_event(MEV_AW, a.line);
        merge_note_excuse(a.line);
      end
      if (wvalid && wready) begin
        wcur.data[DBITS*wbeat+:DBITS] = wdata;
        for (int i = 0; i < BEAT_BYTES; i++) wcur.mask[BEAT_BYTES*wbeat+i] = wstrb[i];
        wcur.poison[wbeat] = wuser;
        if (wlast != (wbeat == NBEATS - 1))
          tb_error($sformatf("mem port %0d WLAST %0d on beat %0d", PORT, wlast, wbeat));
        if (wlast || wbeat == NBEATS - 1) begin
          wq.push_back(wcur);
          wcur = '0;
          wbeat = 0;
        end else wbeat++;
      end
      while (awq.size() != 0 && wq.size() != 0) write_line(awq.pop_front(), wq.pop_front());

      if (rvalid && rready && r_stray) begin
        if (debug) $display("%0d MEM %0d R stray id %0d", cycle, PORT, rid);
        tb_runner::mf_note(tb_runner::MF_STRAY_R, PORT, 0, int'(rid), rq.size());
        tb_runner::mf_stray_r[PORT]--;
        r_stray = 1'b0;
      end else if (rvalid && rready) begin
        automatic rd_t r = rq[r_cur];
        if (measure) mem_r_beats[PORT]++;
        touch(r.line);
        if (r.beat == 0) merge_note_r(r.line);
        r.beat++;
        if (r.beat == r.last + 1) begin
          if (debug) $display("%0d MEM %0d R last id %0d line %h", cycle, PORT, r.id, r.line);
          rq.delete(r_cur);
          line_done(r.line);
          if (tb_runner::mf_stray_r_pct > 0 && $urandom_range(99) < tb_runner::mf_stray_r_pct) tb_runner::mf_stray_r[PORT]++;
        end else rq[r_cur] = r;
        r_cur = -1;
        begin
          automatic int partial = 0;
          foreach (rq[i]) if (rq[i].beat != 0) partial++;
          if (partial > tb_runner::mem_partial_max[PORT]) tb_runner::mem_partial_max[PORT] = partial;
        end
      end
      if (bvalid && bready && b_stray) begin
        if (debug) $display("%0d MEM %0d B stray id %0d", cycle, PORT, bid);
        tb_runner::mf_note(tb_runner::MF_STRAY_B, PORT, 0, int'(bid), bq.size() + awq.size());
        tb_runner::mf_stray_b[PORT]--;
        b_stray = 1'b0;
      end else if (bvalid && bready) begin
        automatic int k = pick_b_sent;
        if (debug) $display("%0d MEM %0d B id %0d line %h", cycle, PORT, bq[k].id, bq[k].line);
        line_done(bq[k].line);
        touch(bq[k].line);
        mem_event(MEV_B, bq[k].line, bq[k].resp[1]);
        bq.delete(k);
        if (tb_runner::mf_stray_b_pct > 0 && $urandom_range(99) < tb_runner::mf_stray_b_pct) tb_runner::mf_stray_b[PORT]++;
      end

      // next R beat (held while the master stalls)
      if (!(rvalid && !rready)) begin
        automatic int stray_id = (tb_runner::mf_stray_r[PORT] > 0) ? stray_read_id() : -1;
        if (stray_id >= 0) begin
          // a one-beat burst nothing asked for; every other one looks like an errored, poisoned beat
          rvalid <= 1'b1;
          rid <= MEM_ID_BITS'(stray_id);
          rdata <= {(DBITS / 32) {32'h57A7_0000 | 32'(strays)}};
          rresp <= strays[0] ? RESP_SLVERR : RESP_OKAY;
          ruser <= strays[0];
          rlast <= 1'b1;
          r_stray = 1'b1;
          strays++;
        end else begin
          automatic int k = stall() ? -1 : pick_read();
          if (k >= 0) begin
            automatic rd_t r = rq[k];
            r_cur = k;
            rvalid <= 1'b1;
            rid <= r.id;
            if (r.beat < NBEATS) begin
              rdata <= mem_read(r.line)[DBITS*r.beat+:DBITS];
              rresp <= mem_rerr_of(r.line)[r.beat] ? RESP_SLVERR : RESP_OKAY;
              ruser <= mem_poison_of(r.line)[r.beat];
            end else begin
              // beats past the line under a late RLAST: errored and poisoned, so a taken one shows
              rdata <= {(DBITS / 32) {32'h1A7E_0000 | 32'(r.beat)}};
              rresp <= RESP_SLVERR;
              ruser <= 1'b1;
            end
            rlast <= r.beat == r.last;
          end else rvalid <= 1'b0;
        end
      end
      if (!(bvalid && !bready)) begin
        automatic int stray_id = (tb_runner::mf_stray_b[PORT] > 0) ? stray_write_id() : -1;
        automatic int k = (stray_id >= 0 || stall()) ? -1 : pick_b();
        if (stray_id >= 0) begin
          // a response nothing waits for; every other one an error, so a taken one shows
          bvalid <= 1'b1;
          bid <= MEM_ID_BITS'(stray_id);
          bresp <= strays[0] ? RESP_SLVERR : RESP_OKAY;
          b_stray = 1'b1;
          strays++;
        end else if (k >= 0) begin
          pick_b_sent = k;
          bvalid <= 1'b1;
          bid <= bq[k].id;
          bresp <= bq[k].resp;
        end else bvalid <= 1'b0;
      end
      arready <= !stall();
      awready <= !stall();
      wready <= !stall();
    end
  end

endmodule
