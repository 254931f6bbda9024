// DMA master on the AXI4 slave port (128 bits): INCR, WRAP and FIXED bursts, narrow and
// unaligned transfers, random strobes, several IDs. Read beats (data and RRESP) are checked
// against the golden versions since their AR, all beats of one line operation against one
// version; BRESP against the memory port; writes enter the golden order as remote writes.
// +dma_w_lead=N (N > 0) offers each burst's W beats before or with its AW, AW 0..N cycles behind.

module tb_dma
  import tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [DMA_ID_BITS-1:0] awid,
    output logic [      ABITS-1:0] awaddr,
    output logic [            7:0] awlen,
    output logic [            2:0] awsize,
    output logic [            1:0] awburst,
    output logic                   awlock,
    output logic [            3:0] awcache,
    output logic [            2:0] awprot,
    output logic                   awvalid,
    input  logic                   awready,
    output logic [          127:0] wdata,
    output logic [           15:0] wstrb,
    output logic                   wlast,
    output logic                   wvalid,
    input  logic                   wready,
    input  logic [DMA_ID_BITS-1:0] bid,
    input  logic [            1:0] bresp,
    input  logic                   bvalid,
    output logic                   bready,
    output logic [DMA_ID_BITS-1:0] arid,
    output logic [      ABITS-1:0] araddr,
    output logic [            7:0] arlen,
    output logic [            2:0] arsize,
    output logic [            1:0] arburst,
    output logic                   arlock,
    output logic [            3:0] arcache,
    output logic [            2:0] arprot,
    output logic                   arvalid,
    input  logic                   arready,
    input  logic [DMA_ID_BITS-1:0] rid,
    input  logic [          127:0] rdata,
    input  logic [            1:0] rresp,
    input  logic                   rlast,
    input  logic                   rvalid,
    output logic                   rready
);
  /* verilator no_inline_module */  // one model class for every instance

  typedef struct packed {
    dma_cmd_t cmd;
    int beat;
    int slverr_beats;
    longint issued;
    int key;  // run_beats index
    u64 run_line;  // line of the beats in run_beats
    int w_seq;  // W lead mode: the write's place in AW order
    int w_lead;  // W lead mode: cycles AW waits after its first W beat is offered
    longint w_offered;  // W lead mode: cycle its first W beat went valid, -1 before
  } track_t;

  // Beats of a read's current run of beats in one line: one line operation, so they all come
  // from one version of the line (interface specification, DMA port: atomicity per line)
  typedef struct packed {
    line_data_t obs;
    logic [63:0] mask;
    logic [1:0] resp;
  } rbeat_t;
  rbeat_t run_beats[int][$];
  int next_key;

  track_t rd_out[$];  // reads in flight, in issue order
  track_t wr_out[$];  // writes whose AW went out, in order
  track_t w_pending[$];  // writes whose W beats are still to send
  int rop_ids[int][$];  // opid -> remote write records (one per line)
  int w_beat;

  // W lead mode: W takes writes from the command queue ahead of AW (up to W_AHEAD_MAX bursts)
  // and offers their beats at once; each AW waits until its own first W beat has been offered
  // for a random 0..w_lead_max cycles, so it never waits on its own WREADY. The port takes W
  // only after its AW (interface specification, DMA port: W before AW).
  localparam int W_AHEAD_MAX = 4;
  int w_lead_max;
  int w_ahead;  // writes at the front of dma_q that W has taken and AW has not sent
  int w_taken;  // writes W has taken since reset
  int aw_sent;  // AW handshakes since reset
  int w_lead_seen[int];  // opid -> cycles its first W beat was valid before AWVALID (0: together)
  logic w_dumped;  // the watchdog's dump printed
  initial if (!$value$plusargs("dma_w_lead=%d", w_lead_max)) w_lead_max = 0;

  // the burst rules, data and strobes are the package's dma_* functions
  function automatic u64 beat_addr(input dma_cmd_t c, input int i);
    return dma_beat_addr(c, i);
  endfunction

  function automatic logic [15:0] lanes_of(input dma_cmd_t c, input int i);
    return dma_lanes(c, i);
  endfunction

  function automatic logic [127:0] beat_data(input dma_cmd_t c, input int i);
    return dma_wdata(c, i);
  endfunction

  function automatic logic [15:0] beat_strb(input dma_cmd_t c, input int i);
    return dma_wstrb(c, i);
  endfunction

  // A write burst enters each line's order as a remote write, placed when observed or at B
  function automatic void add_write(input dma_cmd_t c);
    rop_t per_line[u64];
    rop_ids[c.opid] = {};
    for (int i = 0; i < dma_w_taken(c); i++) begin
      u64 a = beat_addr(c, i);
      logic [15:0] strb = beat_strb(c, i);
      logic [127:0] d = beat_data(c, i);
      for (int k = 0; k < 16; k++) begin
        u64 byte_addr;
        u64 line;
        int off;
        if (!strb[k]) continue;
        byte_addr = (a & ~u64'(15)) + u64'(k);
        line = byte_addr >> 6;
        off = int'(byte_addr & 63);
        if (!per_line.exists(line)) begin
          per_line[line] = '0;
          per_line[line].is_dma = 1'b1;
          per_line[line].client = -1;
        end
        per_line[line].wmask[off] = 1'b1;
        per_line[line].wdata[8*off+:8] = d[8*k+:8];
      end
    end
    foreach (per_line[line]) begin
      if (dma_parity_lines.exists(line)) continue;  // denied: the line is not written
      rop_ids[c.opid].push_back(rop_add(line, per_line[line]));
      rop_ids[c.opid].push_back(int'(line));
      rop_ids[c.opid].push_back(int'(line >> 32));
    end
  endfunction

  // At B every line of the burst is written, in L2 or in memory (the memory model keeps the
  // data of a write it answers with an error)
  function automatic void write_done(input dma_cmd_t c);
    for (int k = 0; k + 2 < rop_ids[c.opid].size(); k += 3) begin
      int id = rop_ids[c.opid][k];
      u64 line = {u64'(unsigned'(rop_ids[c.opid][k+2])), 32'(unsigned'(rop_ids[c.opid][k+1]))};
      int j = rop_find(line, id);
      if (j < 0) continue;
      if (!rops[line][j].applied) gold_put(line, rop_apply(gold_get(line), rops[line][j]));
      rop_remove(line, j);
    end
    rop_ids.delete(c.opid);
  endfunction

  // Interface specification, DMA port: B is SLVERR when a line of the burst missed and its
  // memory write was answered with an error, or a line meets a tag parity error. Seen at the
  // ports: an errored memory B of one of the burst's lines while the burst was open; parity
  // errors the test made (dma_parity_lines).
  function automatic logic [1:0] expected_bresp(input dma_cmd_t c, input longint issued);
    u64 lines[$];
    if (!dma_legal(c) || dma_w_sent(c) != int'(c.len) + 1) return RESP_SLVERR;
    dma_lines(c, lines);
    foreach (lines[i]) if (mem_b_error_since(lines[i], issued) || dma_parity_lines.exists(lines[i])) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  // Interface specification, DMA port: a read beat is SLVERR exactly when its bytes meet a
  // poisoned or double-bit word; the golden line keeps poison per 64-bit word, memory beats
  // read with RUSER poison or an RRESP error included
  function automatic string beat_vs_version(input gline_t g, input line_data_t obs, input logic [63:0] mask,
                                            input logic [1:0] resp);
    logic [7:0] met = '0;
    for (int w = 0; w < 8; w++) if (g.poison[w] && |mask[8*w+:8]) met[w] = 1'b1;
    if (met != 0)
      return (resp == RESP_SLVERR) ? "" : $sformatf("RRESP %0d, but its bytes meet poisoned words %b", resp, met);
    if (resp != RESP_OKAY) return $sformatf("RRESP %0d with no poisoned word under its bytes", resp);
    for (int i = 0; i < 64; i++)
      if (mask[i] && obs[8*i+:8] !== g.data[8*i+:8])
        return $sformatf("byte %0d is %h, expected %h", i, obs[8*i+:8], g.data[8*i+:8]);
    return "";
  endfunction

  // Every beat of the run against one version; the first mismatch, or empty
  function automatic string run_vs_version(input gline_t g, input rbeat_t beats[$]);
    foreach (beats[i]) begin
      string why = beat_vs_version(g, beats[i].obs, beats[i].mask, beats[i].resp);
      if (why != "") return (beats.size() > 1) ? $sformatf("beat %0d of the line's %0d: %s", i, beats.size(), why) : why;
    end
    return "";
  endfunction

  // Does some kept version since the AR fit the beats (no remote write placed)?
  function automatic logic fits_a_version(input u64 line, input rbeat_t beats[$], input longint issued);
    int n = hist[line].size();
    for (int h = 0; h < n; h++) begin
      if (h + 1 < n && hist_since[line][h+1] <= issued) continue;
      if (run_vs_version(hist[line][h], beats) == "") return 1'b1;
    end
    return 1'b0;
  endfunction

  // One version for every beat of the run so far: the latest, or the latest with pending
  // remote writes placed in the order the beats show, or a version that was the latest at
  // some time since the AR (later writes may have passed it)
  function automatic string observe(input u64 line, input rbeat_t beats[$], input longint issued);
    gline_t g = gold_get(line);
    string why = run_vs_version(g, beats);
    int pend[$];
    int n;
    logic any_okay = 1'b0;
    rbeat_t last_beat[$];
    if (why == "") begin
      if (inval_pending.exists(line) && inval_pending[line] == INVAL_ENDED &&
          run_vs_version(mem_version(line), beats) != "")
        inval_pending.delete(line);  // the latest value, not memory's: the invalidate came before it
      return "";
    end
    foreach (beats[i]) if (beats[i].resp == RESP_OKAY) any_okay = 1'b1;
    if (any_okay && rops.exists(line)) begin
      foreach (rops[line][k]) if (!rops[line][k].applied) pend.push_back(k);
      foreach (pend[i]) begin
        gline_t g1 = rop_apply(g, rops[line][pend[i]]);
        if (run_vs_version(g1, beats) == "") begin
          rop_commit(line, pend[i], g);
          return "";
        end
        foreach (pend[j]) begin
          gline_t g2;
          if (j == i) continue;
          g2 = rop_apply(g1, rops[line][pend[j]]);
          if (run_vs_version(g2, beats) == "") begin
            rop_commit(line, pend[i], g);
            rop_commit(line, pend[j], g1);
            return "";
          end
        end
      end
    end
    if (fits_a_version(line, beats, issued)) return "";
    if (inval_pending.exists(line) && !holders.exists(line) && run_vs_version(mem_version(line), beats) == "") begin
      gold_put(line, mem_version(line));  // an invalidate came first (golden memory, invalidate under traffic)
      if (inval_pending[line] == INVAL_ENDED) inval_pending.delete(line);
      inval_placed++;
      return "";
    end
    if (hist_since[line][0] > issued) begin
      // the versions of the window's start were dropped: undecided, which is no pass
      dma_reads_undecided++;
      return $sformatf({"undecided: no kept version fits and the versions since the AR at cycle %0d were dropped ",
                        "(%0d kept, the oldest since cycle %0d): %s"}, issued, hist[line].size(), hist_since[line][0],
                       why);
    end
    last_beat.push_back(beats[beats.size()-1]);
    if (beats.size() > 1 && fits_a_version(line, last_beat, issued))
      return $sformatf("its bytes fit a version, but not one that the line's %0d earlier beats of this read fit (%s)",
                       beats.size() - 1, why);
    return why;
  endfunction

  function automatic void read_beat(inout track_t t, input logic [127:0] d, input logic [1:0] resp);
    u64 a = beat_addr(t.cmd, t.beat);
    logic [15:0] lanes = lanes_of(t.cmd, t.beat);
    u64 line = (a & ~u64'(15)) >> 6;
    line_data_t obs = '0;
    logic [63:0] mask = '0;
    int base = int'((a & ~u64'(15)) & 63);
    rbeat_t rb;
    string why;
    if (resp != RESP_OKAY) t.slverr_beats++;
    if (!dma_legal(t.cmd)) begin
      if (resp != RESP_SLVERR)
        tb_error($sformatf("DMA read id %0d beat %0d RRESP %0d, expected SLVERR (refused burst)", t.cmd.id, t.beat,
                           resp));
      return;
    end
    if (resp != RESP_OKAY) dma_slverr_seen++;
    if (dma_parity_lines.exists(line)) begin
      if (resp != RESP_SLVERR)
        tb_error($sformatf("DMA read id %0d addr %h beat %0d RRESP %0d, expected SLVERR (tag parity error)", t.cmd.id,
                           a, t.beat, resp));
      return;
    end
    for (int k = 0; k < 16; k++)
      if (lanes[k]) begin
        mask[base+k] = 1'b1;
        obs[8*(base+k)+:8] = d[8*k+:8];
      end
    rb.obs = obs;
    rb.mask = mask;
    rb.resp = resp;
    if (!run_beats.exists(t.key) || line != t.run_line) run_beats[t.key] = {};
    t.run_line = line;
    run_beats[t.key].push_back(rb);
    why = observe(line, run_beats[t.key], t.issued);
    if (why != "") tb_error($sformatf("DMA read id %0d addr %h beat %0d: %s", t.cmd.id, a, t.beat, why));
  endfunction

  // result value: [1:0] the last response, [63:32] SLVERR beats of a read or, for a write in W
  // lead mode, 1 + the cycles its first W beat was valid before AWVALID (0 outside the mode)
  function automatic void finish(input track_t t, input logic [1:0] resp);
    op_result_t r;
    if (t.cmd.opid == 0) return;
    r = results[t.cmd.opid];
    r.done = 1'b1;
    r.value = {32'(t.slverr_beats), 30'd0, resp};
    if (t.cmd.write && w_lead_seen.exists(t.cmd.opid)) begin
      r.value[63:32] = 32'(w_lead_seen[t.cmd.opid] + 1);
      w_lead_seen.delete(t.cmd.opid);
    end
    r.done_cycle = cycle;
    results[t.cmd.opid] = r;
  endfunction

  // W lead mode: the command queue's next write that W has not taken, as an index, or -1
  function automatic int next_w_cmd();
    int writes = 0;
    foreach (dma_q[i])
      if (dma_q[i].write) begin
        if (writes == w_ahead) return i;
        writes++;
      end
    return -1;
  endfunction

  // W lead mode: take writes ahead of AW; note when the head burst's first beat is offered
  // (driven valid at this edge, or already valid)
  function automatic void w_take_ahead();
    while (w_ahead < W_AHEAD_MAX) begin
      automatic int i = next_w_cmd();
      automatic track_t t = '0;
      if (i < 0) break;
      t.cmd = dma_q[i];
      t.w_seq = w_taken++;
      t.w_lead = $urandom_range(w_lead_max);
      t.w_offered = -1;
      w_pending.push_back(t);
      w_ahead++;
    end
    if (w_pending.size() != 0 && w_beat == 0 && w_pending[0].w_offered < 0) w_pending[0].w_offered = cycle;
  endfunction

  // W lead mode: the cycle the head write's first W beat went valid (-1: not yet), and the lead
  // its AW waits for
  function automatic longint head_w_offered(output int lead);
    lead = 0;
    foreach (w_pending[i])
      if (w_pending[i].w_seq == aw_sent) begin
        lead = w_pending[i].w_lead;
        return w_pending[i].w_offered;
      end
    return -1;  // its W not taken yet
  endfunction

  function automatic logic aw_may_go();
    int lead;
    longint offered = head_w_offered(lead);
    return offered >= 0 && cycle >= offered + longint'(lead);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_out.delete();
      run_beats.delete();
      next_key = 0;
      wr_out.delete();
      dma_rbeats.delete();
      dma_rresps.delete();
      w_pending.delete();
      w_beat = 0;
      w_ahead = 0;
      w_taken = 0;
      aw_sent = 0;
      w_lead_seen.delete();
      w_dumped = 1'b0;
      arvalid <= 1'b0;
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      rready <= 1'b0;
      bready <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        automatic track_t t = '0;
        dma_ar_count++;
        t.cmd = dma_q.pop_front();
        t.issued = cycle;
        t.key = next_key++;
        rd_out.push_back(t);
      end
      if (awvalid && awready) begin
        automatic track_t t = '0;
        t.cmd = dma_q.pop_front();
        t.issued = cycle;
        if (dma_legal(t.cmd)) add_write(t.cmd);
        wr_out.push_back(t);
        if (w_lead_max == 0) w_pending.push_back(t);
        else begin
          aw_sent++;
          w_ahead--;
        end
      end
      if (wvalid && wready) begin
        // the port takes W only after its AW; aw_sent already counts this cycle's AW
        if (w_lead_max > 0 && w_pending[0].w_seq >= aw_sent - int'(awvalid && awready))
          tb_error($sformatf("DMA W beat %0d of write id %0d addr %h taken %s its AW", w_beat, w_pending[0].cmd.id,
                             w_pending[0].cmd.addr, (w_pending[0].w_seq >= aw_sent) ? "before" : "in the cycle of"));
        if (w_beat == dma_w_sent(w_pending[0].cmd) - 1) begin
          void'(w_pending.pop_front());
          w_beat = 0;
        end else w_beat++;
      end
      if (debug && (arvalid && arready))
        $display("%0d DMA AR id %0d addr %h len %0d size %0d burst %0d", cycle, arid, araddr, arlen, arsize, arburst);
      if (debug && (awvalid && awready))
        $display("%0d DMA AW id %0d addr %h len %0d size %0d burst %0d", cycle, awid, awaddr, awlen, awsize, awburst);
      if (debug && (wvalid && wready)) $display("%0d DMA W data %h strb %h last %0d", cycle, wdata, wstrb, wlast);
      if (debug && (rvalid && rready)) $display("%0d DMA R id %0d resp %0d last %0d", cycle, rid, rresp, rlast);
      if (debug && (bvalid && bready)) $display("%0d DMA B id %0d resp %0d", cycle, bid, bresp);
      if (rvalid && rready) begin
        automatic int k = -1;
        foreach (rd_out[i]) if (k < 0 && rd_out[i].cmd.id == rid) k = i;
        if (k < 0) tb_error($sformatf("DMA R with id %0d and no read outstanding", rid));
        else begin
          automatic track_t t = rd_out[k];
          dma_r_beats++;
          read_beat(t, rdata, rresp);
          if (t.cmd.opid != 0) begin
            if (!dma_rbeats.exists(t.cmd.opid)) begin
              dma_rbeats[t.cmd.opid] = {};
              dma_rresps[t.cmd.opid] = {};
            end
            dma_rbeats[t.cmd.opid].push_back(rdata);
            dma_rresps[t.cmd.opid].push_back(rresp);
          end
          if (rlast != (t.beat == int'(t.cmd.len)))
            tb_error($sformatf("DMA read id %0d RLAST %0d on beat %0d of %0d", rid, rlast, t.beat, t.cmd.len + 1));
          t.beat++;
          if (rlast || t.beat > int'(t.cmd.len)) begin
            run_beats.delete(t.key);
            finish(t, rresp);
            rd_out.delete(k);
          end else rd_out[k] = t;
        end
      end
      if (bvalid && bready) begin
        automatic int k = -1;
        foreach (wr_out[i]) if (k < 0 && wr_out[i].cmd.id == bid) k = i;
        if (k < 0) tb_error($sformatf("DMA B with id %0d and no write outstanding", bid));
        else begin
          automatic logic [1:0] exp_resp = expected_bresp(wr_out[k].cmd, wr_out[k].issued);
          if (bresp != exp_resp)
            tb_error($sformatf("DMA write id %0d addr %h BRESP %0d, expected %0d", bid, wr_out[k].cmd.addr, bresp,
                               exp_resp));
          if (dma_legal(wr_out[k].cmd)) begin
            if (bresp != RESP_OKAY) dma_slverr_seen++;
            write_done(wr_out[k].cmd);
          end
          finish(wr_out[k], bresp);
          wr_out.delete(k);
        end
      end

      if (w_lead_max > 0) w_take_ahead();

      // issue the queue head on AR or AW; W beats follow their AW (W lead mode: lead it)
      if (!(arvalid && !arready) && !(awvalid && !awready)) begin
        arvalid <= 1'b0;
        awvalid <= 1'b0;
        if (dma_q.size() != 0 && (dma_back_to_back || (!(arvalid && arready) && !(awvalid && awready))) &&
            !(w_lead_max > 0 && dma_q[0].write && !aw_may_go())) begin
          automatic dma_cmd_t c = dma_q[0];
          if (c.write) begin
            if (w_lead_max > 0) begin
              automatic int lead;
              w_lead_seen[c.opid] = int'(cycle - head_w_offered(lead));
            end
            awvalid <= 1'b1;
            awid <= c.id;
            awaddr <= ABITS'(c.addr);
            awlen <= c.len;
            awsize <= c.size;
            awburst <= c.burst;
            awlock <= c.lock;
            awcache <= 4'b0011 ^ c.cache_flip;
            awprot <= c.prot;
          end else begin
            arvalid <= 1'b1;
            arid <= c.id;
            araddr <= ABITS'(c.addr);
            arlen <= c.len;
            arsize <= c.size;
            arburst <= c.burst;
            arlock <= c.lock;
            arcache <= 4'b0011 ^ c.cache_flip;
            arprot <= c.prot;
          end
        end
      end
      if (!(wvalid && !wready)) begin
        if (w_pending.size() != 0) begin
          wvalid <= 1'b1;
          wdata <= beat_data(w_pending[0].cmd, w_beat);
          wstrb <= beat_strb(w_pending[0].cmd, w_beat);
          wlast <= w_beat == dma_w_sent(w_pending[0].cmd) - 1;
        end else wvalid <= 1'b0;
      end
      rready <= $urandom_range(99) < dma_rready_pct;
      bready <= $urandom_range(99) < dma_bready_pct;
      dma_idle = dma_q.size() == 0 && rd_out.size() == 0 && wr_out.size() == 0 && !arvalid && !awvalid;
      if (dump_req && w_lead_max > 0 && !w_dumped) begin
        w_dumped = 1'b1;
        $display("%0d DMA W lead: %0d writes queued, %0d taken by W ahead of AW, W head %s, wvalid %0d awvalid %0d",
                 cycle, dma_q.size(), w_ahead,
                 (w_pending.size() != 0) ? $sformatf("id %0d beat %0d", w_pending[0].cmd.id, w_beat) : "none",
                 wvalid, awvalid);
      end
    end
  end

endmodule
