// Sequential behavioral L2 with pyl2_top's client, memory-read and DMA ports, one transaction
// at a time and no evictions (DMA misses allocate; memory is never written): a second
// implementation of the protocols used to check the testbench models (tb_top built with TB_STUB).

module tb_l2_stub
  import tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [NCL-1:0]                  client_a_valid_i,
    output logic [NCL-1:0]                  client_a_ready_o,
    input  logic [NCL-1:0][            2:0] client_a_opcode_i,
    input  logic [NCL-1:0][            3:0] client_a_param_i,
    input  logic [NCL-1:0][            1:0] client_a_size_i,
    input  logic [NCL-1:0][      SBITS-1:0] client_a_source_i,
    input  logic [NCL-1:0][      ABITS-1:0] client_a_address_i,
    input  logic [NCL-1:0][           63:0] client_a_data_i,
    output logic [NCL-1:0]                  client_b_valid_o,
    input  logic [NCL-1:0]                  client_b_ready_i,
    output logic [NCL-1:0][            1:0] client_b_opcode_o,
    output logic [NCL-1:0][      ABITS-1:0] client_b_address_o,
    input  logic [NCL-1:0]                  client_c_valid_i,
    output logic [NCL-1:0]                  client_c_ready_o,
    input  logic [NCL-1:0][            1:0] client_c_opcode_i,
    input  logic [NCL-1:0][            1:0] client_c_param_i,
    input  logic [NCL-1:0][      ABITS-1:0] client_c_address_i,
    input  logic [NCL-1:0][      DBITS-1:0] client_c_data_i,
    input  logic [NCL-1:0]                  client_c_corrupt_i,
    output logic [NCL-1:0]                  client_d_valid_o,
    input  logic [NCL-1:0]                  client_d_ready_i,
    output logic [NCL-1:0][            1:0] client_d_opcode_o,
    output logic [NCL-1:0][            1:0] client_d_param_o,
    output logic [NCL-1:0][      SBITS-1:0] client_d_source_o,
    output logic [NCL-1:0][  SINK_BITS-1:0] client_d_sink_o,
    output logic [NCL-1:0]                  client_d_denied_o,
    output logic [NCL-1:0]                  client_d_corrupt_o,
    output logic [NCL-1:0][      DBITS-1:0] client_d_data_o,
    input  logic [NCL-1:0]                  client_e_valid_i,
    output logic [NCL-1:0]                  client_e_ready_o,
    input  logic [NCL-1:0][  SINK_BITS-1:0] client_e_sink_i,

    output logic [1:0][MEM_ID_BITS-1:0] mem_arid_o,
    output logic [1:0][      ABITS-1:0] mem_araddr_o,
    output logic [1:0][            7:0] mem_arlen_o,
    output logic [1:0][            2:0] mem_arsize_o,
    output logic [1:0][            1:0] mem_arburst_o,
    output logic [1:0]                  mem_arlock_o,
    output logic [1:0][            3:0] mem_arcache_o,
    output logic [1:0][            2:0] mem_arprot_o,
    output logic [1:0]                  mem_arvalid_o,
    input  logic [1:0]                  mem_arready_i,
    input  logic [1:0][MEM_ID_BITS-1:0] mem_rid_i,
    input  logic [1:0][      DBITS-1:0] mem_rdata_i,
    input  logic [1:0][            1:0] mem_rresp_i,
    input  logic [1:0]                  mem_rlast_i,
    input  logic [1:0]                  mem_ruser_i,
    input  logic [1:0]                  mem_rvalid_i,
    output logic [1:0]                  mem_rready_o,

    input  logic [DMA_ID_BITS-1:0] dma_awid_i,
    input  logic [      ABITS-1:0] dma_awaddr_i,
    input  logic [            7:0] dma_awlen_i,
    input  logic [            2:0] dma_awsize_i,
    input  logic [            1:0] dma_awburst_i,
    input  logic                   dma_awvalid_i,
    output logic                   dma_awready_o,
    input  logic [          127:0] dma_wdata_i,
    input  logic [           15:0] dma_wstrb_i,
    input  logic                   dma_wlast_i,
    input  logic                   dma_wvalid_i,
    output logic                   dma_wready_o,
    output logic [DMA_ID_BITS-1:0] dma_bid_o,
    output logic [            1:0] dma_bresp_o,
    output logic                   dma_bvalid_o,
    input  logic                   dma_bready_i,
    input  logic [DMA_ID_BITS-1:0] dma_arid_i,
    input  logic [      ABITS-1:0] dma_araddr_i,
    input  logic [            7:0] dma_arlen_i,
    input  logic [            2:0] dma_arsize_i,
    input  logic [            1:0] dma_arburst_i,
    input  logic                   dma_arvalid_i,
    output logic                   dma_arready_o,
    output logic [DMA_ID_BITS-1:0] dma_rid_o,
    output logic [          127:0] dma_rdata_o,
    output logic [            1:0] dma_rresp_o,
    output logic                   dma_rlast_o,
    output logic                   dma_rvalid_o,
    input  logic                   dma_rready_i
);

  typedef struct packed {
    logic [1:0] opcode;
    logic [1:0] param;
    logic [SBITS-1:0] source;
    logic [SINK_BITS-1:0] sink;
    logic denied;
    line_data_t data;
    logic [7:0] corrupt;
  } dmsg_t;

  typedef enum logic [3:0] {
    IDLE,
    PROBE,
    FETCH,
    GRANT,
    WAIT_E,
    DMA_W,  // DMA: collect the write burst's beats
    DMA_LINE,  // DMA: probe the holders of the next line of the burst
    DMA_PROBE,
    DMA_APPLY  // DMA: read the line or merge the written bytes
  } state_e;

  line_data_t l2_data[u64];
  logic [7:0] l2_poison[u64];  // per beat
  logic [31:0] dir[u64];  // 2 bits per client
  dmsg_t dq[NCL][$];
  int d_beat[NCL];
  logic [1:0] bq_op[NCL][$];
  u64 bq_line[NCL][$];
  line_data_t c_buf[NCL];
  logic [7:0] c_corr[NCL];
  int c_beat[NCL];
  logic [NCL-1:0] acks_wanted;

  state_e state;
  int rr, cur;
  logic [2:0] a_op;
  logic [3:0] a_param;
  logic [1:0] a_size;
  logic [SBITS-1:0] a_src;
  u64 a_addr, a_line;
  logic [63:0] a_operand;
  int r_beat;
  logic [SINK_BITS-1:0] gack_sink;
  logic ar_sent;
  // DMA, one burst at a time: line operations in the order of first touch
  dma_cmd_t dma_cur;
  u64 dma_line_list[$];
  int dma_li;
  int dma_wbeat;
  line_data_t dma_wbytes[u64];
  logic [63:0] dma_wmask[u64];
  line_data_t dma_snap[u64];
  logic dma_mode;  // the current transaction is a DMA line operation
  logic dma_turn;  // DMA and clients take turns when both wait
  typedef struct packed {
    logic [127:0] data;
    logic [1:0] resp;
    logic last;
  } dma_rbeat_t;
  dma_rbeat_t dma_rq[$];
  logic [1:0] dma_bq_resp[$];
  logic [DMA_ID_BITS-1:0] dma_bq_id[$];
  int bug;  // +stub_bug=<n>: a deliberate fault, to show the checks catch it
  initial if (!$value$plusargs("stub_bug=%d", bug)) bug = 0;

  function automatic logic [1:0] dst(input u64 line, input int c);
    return dir.exists(line) ? dir[line][2*c+:2] : ST_I;
  endfunction

  function automatic void set_dst(input u64 line, input int c, input logic [1:0] st);
    logic [31:0] h = dir.exists(line) ? dir[line] : '0;
    h[2*c+:2] = st;
    dir[line] = h;
  endfunction

  function automatic void c_message(input int c, input logic [1:0] opcode, input logic [1:0] param, input u64 line);
    if (opcode == C_PROBE_ACK_DATA || opcode == C_RELEASE_DATA) begin
      l2_data[line] = c_buf[c];
      l2_poison[line] = c_corr[c];
    end
    if (opcode == C_PROBE_ACK || opcode == C_PROBE_ACK_DATA) begin
      if (!acks_wanted[c] || line != a_line) tb_error($sformatf("stub: unexpected ProbeAck from %0d", c));
      acks_wanted[c] = 1'b0;
    end else begin
      dmsg_t m = '0;
      if (dst(line, c) != ST_I) set_dst(line, c, ST_I);
      m.opcode = D_RELEASE_ACK;
      m.sink = SINK_BITS'(bank_of(line) << GACK_BITS);
      if (!(bug == 4 && opcode == C_RELEASE_DATA)) dq[c].push_back(m);  // 4: ReleaseAck lost
    end
  endfunction

  function automatic logic bad_request();
    if (a_op > A_ATOMIC) return 1'b1;
    if (a_op == A_ACQUIRE_M && a_param > 1) return 1'b1;
    if (a_op == A_ATOMIC) begin
      if (a_param > 8 || (a_size != 2 && a_size != 3)) return 1'b1;
      if (a_size == 3 && a_addr[2:0] != 0) return 1'b1;
      if (a_size == 2 && a_addr[1:0] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void start_probes();
    acks_wanted = '0;
    for (int c = 0; c < NCL; c++) begin
      logic [1:0] st = dst(a_line, c);
      logic want = 1'b0;
      logic [1:0] op = B_PROBE_I;
      if (st == ST_I) continue;
      if (a_op == A_ACQUIRE_S && c != cur && (st == ST_E || st == ST_M)) begin
        want = 1'b1;
        op = B_PROBE_S;
      end
      if (a_op == A_ACQUIRE_M && c != cur) want = !(bug == 1 && st == ST_S);  // 1: sharers not invalidated
      if (a_op == A_ATOMIC) want = 1'b1;
      if (want) begin
        acks_wanted[c] = 1'b1;
        bq_op[c].push_back(op);
        bq_line[c].push_back(a_line);
        set_dst(a_line, c, (op == B_PROBE_S) ? ST_S : ST_I);
      end
    end
  endfunction

  // DMA line operation: a read ProbeS-es an owner, a write ProbeI-s every holder
  function automatic void dma_probes();
    acks_wanted = '0;
    for (int c = 0; c < NCL; c++) begin
      logic [1:0] st = dst(a_line, c);
      logic [1:0] op = dma_cur.write ? B_PROBE_I : B_PROBE_S;
      if (st == ST_I || (!dma_cur.write && st == ST_S)) continue;
      if (bug == 5 && !dma_cur.write) continue;  // 5: a DMA read does not snoop the owner
      acks_wanted[c] = 1'b1;
      bq_op[c].push_back(op);
      bq_line[c].push_back(a_line);
      set_dst(a_line, c, (op == B_PROBE_S) ? ST_S : ST_I);
    end
  endfunction

  function automatic void dma_respond();
    if (dma_cur.write) begin
      dma_bq_resp.push_back(dma_legal(dma_cur) ? RESP_OKAY : RESP_SLVERR);
      dma_bq_id.push_back(dma_cur.id);
      return;
    end
    for (int i = 0; i <= int'(dma_cur.len); i++) begin
      dma_rbeat_t b = '0;
      u64 a = dma_beat_addr(dma_cur, i) & ~u64'(15);
      b.last = i == int'(dma_cur.len);
      b.resp = dma_legal(dma_cur) ? RESP_OKAY : RESP_SLVERR;
      if (dma_legal(dma_cur)) b.data = dma_snap[a>>6][8*int'(a&63)+:128];
      dma_rq.push_back(b);
    end
  endfunction

  function automatic void grant();
    dmsg_t m = '0;
    logic others = 1'b0;
    for (int c = 0; c < NCL; c++) if (c != cur && dst(a_line, c) != ST_I) others = 1'b1;
    m.source = a_src;
    if (a_op == A_ATOMIC) begin
      int off = int'(a_addr & 63);
      int n = (a_size == 3) ? 8 : 4;
      logic [63:0] old_v = word_at(l2_data[a_line], off, n);
      m.opcode = D_ATOMIC_ACK;
      m.data[63:0] = old_v;
      l2_data[a_line] = put_bytes(l2_data[a_line], off, n, amo_calc(int'(a_param), n == 8, old_v, a_operand));
      dq[cur].push_back(m);
      return;
    end
    m.sink = gack_sink;
    if (a_op == A_ACQUIRE_S) begin
      m.opcode = D_GRANT_DATA;
      m.param = others ? ST_S : ST_E;
    end else begin
      m.opcode = (a_param == 1 && dst(a_line, cur) == ST_S) ? D_GRANT : D_GRANT_DATA;
      m.param = ST_M;
    end
    if (m.opcode == D_GRANT_DATA) begin
      m.data = l2_data[a_line];
      if (bug == 2 && $urandom_range(9) == 0) m.data[5] = !m.data[5];  // 2: stale bit in grant data
      if (bug == 3 && others) m.param = ST_E;  // 3: E granted beside sharers
      m.corrupt = l2_poison[a_line];
    end
    set_dst(a_line, cur, m.param);
    dq[cur].push_back(m);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      l2_data.delete();
      l2_poison.delete();
      dir.delete();
      for (int c = 0; c < NCL; c++) begin
        dq[c].delete();
        bq_op[c].delete();
        bq_line[c].delete();
        d_beat[c] = 0;
        c_beat[c] = 0;
      end
      state = IDLE;
      rr = 0;
      acks_wanted = '0;
      client_a_ready_o <= '0;
      client_b_valid_o <= '0;
      client_c_ready_o <= '0;
      client_d_valid_o <= '0;
      client_e_ready_o <= '0;
      mem_arvalid_o <= '0;
      mem_rready_o <= '0;
      dma_mode = 1'b0;
      dma_turn = 1'b0;
      dma_rq.delete();
      dma_bq_resp.delete();
      dma_bq_id.delete();
      dma_awready_o <= 1'b0;
      dma_arready_o <= 1'b0;
      dma_wready_o <= 1'b0;
      dma_rvalid_o <= 1'b0;
      dma_bvalid_o <= 1'b0;
    end else begin
      if (dma_rvalid_o && dma_rready_i) void'(dma_rq.pop_front());
      if (dma_bvalid_o && dma_bready_i) begin
        void'(dma_bq_resp.pop_front());
        void'(dma_bq_id.pop_front());
      end
      if (dma_wvalid_i && dma_wready_o) begin
        // bytes of each beat by line, in beat order (a later beat of a FIXED burst wins)
        automatic u64 a = dma_beat_addr(dma_cur, dma_wbeat) & ~u64'(15);
        for (int k = 0; k < 16; k++)
          if (dma_wstrb_i[k] || (bug == 6 && dma_lanes(dma_cur, dma_wbeat)[k])) begin  // 6: WSTRB ignored
            automatic u64 l = (a + u64'(k)) >> 6;
            automatic int off = int'((a + u64'(k)) & 63);
            if (!dma_wmask.exists(l)) begin
              dma_wmask[l] = '0;
              dma_wbytes[l] = '0;
            end
            dma_wmask[l][off] = 1'b1;
            dma_wbytes[l][8*off+:8] = dma_wdata_i[8*k+:8];
          end
        dma_wbeat++;
      end
      dma_awready_o <= 1'b0;
      dma_arready_o <= 1'b0;
      dma_wready_o <= 1'b0;
      if (dma_awvalid_i && dma_awready_o || dma_arvalid_i && dma_arready_o) begin
        dma_cur = '0;
        dma_cur.write = dma_awvalid_i && dma_awready_o;
        dma_cur.id = dma_cur.write ? dma_awid_i : dma_arid_i;
        dma_cur.addr = u64'(dma_cur.write ? dma_awaddr_i : dma_araddr_i);
        dma_cur.len = dma_cur.write ? dma_awlen_i : dma_arlen_i;
        dma_cur.size = dma_cur.write ? dma_awsize_i : dma_arsize_i;
        dma_cur.burst = dma_cur.write ? dma_awburst_i : dma_arburst_i;
        dma_line_list = {};
        if (dma_legal(dma_cur)) dma_lines(dma_cur, dma_line_list);
        dma_li = 0;
        dma_wbeat = 0;
        dma_wbytes.delete();
        dma_wmask.delete();
        dma_snap.delete();
        dma_mode = 1'b1;
        state = dma_cur.write ? DMA_W : DMA_LINE;
      end
      // C and E are always sunk
      for (int c = 0; c < NCL; c++) begin
        if (client_c_valid_i[c] && client_c_ready_o[c]) begin
          automatic logic [1:0] op = client_c_opcode_i[c];
          automatic int beats = (op == C_PROBE_ACK_DATA || op == C_RELEASE_DATA) ? NBEATS : 1;
          c_buf[c][DBITS*c_beat[c]+:DBITS] = client_c_data_i[c];
          c_corr[c][c_beat[c]] = client_c_corrupt_i[c];
          if (++c_beat[c] == beats) begin
            c_beat[c] = 0;
            c_message(c, op, client_c_param_i[c], u64'(client_c_address_i[c]) >> 6);
          end
        end
        if (client_e_valid_i[c] && client_e_ready_o[c]) begin
          if (state == WAIT_E && c == cur && client_e_sink_i[c] == gack_sink) state = IDLE;
          else tb_error($sformatf("stub: unexpected E from %0d", c));
        end
        if (client_d_valid_o[c] && client_d_ready_i[c]) begin
          automatic int beats = (dq[c][0].opcode == D_GRANT_DATA) ? NBEATS : 1;
          if (++d_beat[c] == beats) begin
            d_beat[c] = 0;
            void'(dq[c].pop_front());
          end
        end
        if (client_b_valid_o[c] && client_b_ready_i[c]) begin
          void'(bq_op[c].pop_front());
          void'(bq_line[c].pop_front());
        end
      end
      client_a_ready_o <= '0;
      for (int p = 0; p < 2; p++) begin
        if (mem_arvalid_o[p] && mem_arready_i[p]) mem_arvalid_o[p] <= 1'b0;
        if (mem_rvalid_i[p] && mem_rready_o[p]) begin
          automatic u64 l = a_line;
          automatic line_data_t d = l2_data.exists(l) ? l2_data[l] : '0;
          automatic logic [7:0] pz = l2_poison.exists(l) ? l2_poison[l] : '0;
          d[DBITS*r_beat+:DBITS] = mem_rdata_i[p];
          pz[r_beat] = mem_ruser_i[p] || mem_rresp_i[p][1];
          l2_data[l] = d;
          l2_poison[l] = pz;
          if (++r_beat == NBEATS) state = dma_mode ? DMA_APPLY : GRANT;
        end
      end

      case (state)
        IDLE: begin
          for (int k = 0; k < NCL; k++) begin
            automatic int c = (rr + k) % NCL;
            if (client_a_valid_i[c] && client_a_ready_o[c]) begin
              cur = c;
              rr = c + 1;
              a_op = client_a_opcode_i[c];
              a_param = client_a_param_i[c];
              a_size = client_a_size_i[c];
              a_src = client_a_source_i[c];
              a_addr = u64'(client_a_address_i[c]);
              a_line = a_addr >> 6;
              a_operand = client_a_data_i[c];
              gack_sink = SINK_BITS'(bank_of(a_line) << GACK_BITS) | SINK_BITS'(c % (1 << GACK_BITS));
              if (bad_request()) begin
                automatic dmsg_t m = '0;
                m.opcode = (a_op == A_ATOMIC) ? D_ATOMIC_ACK : D_GRANT;
                m.source = a_src;
                m.denied = 1'b1;
                dq[c].push_back(m);
              end else begin
                start_probes();
                state = PROBE;
              end
              break;
            end
          end
          if (state == IDLE && client_a_ready_o == 0 && !dma_awready_o && !dma_arready_o) begin
            automatic logic dma_wants = (dma_awvalid_i || dma_arvalid_i) && dma_rq.size() == 0 && dma_bq_resp.size() == 0;
            if (dma_wants && (dma_turn || client_a_valid_i == 0)) begin
              if (dma_awvalid_i) dma_awready_o <= 1'b1;
              else dma_arready_o <= 1'b1;
              dma_turn = 1'b0;
            end else begin
              for (int k = 0; k < NCL; k++) begin
                automatic int c = (rr + k) % NCL;
                if (client_a_valid_i[c]) begin
                  client_a_ready_o[c] <= 1'b1;
                  break;
                end
              end
              dma_turn = 1'b1;
            end
          end
        end
        DMA_W:
        if (dma_wbeat > int'(dma_cur.len)) state = DMA_LINE;
        else dma_wready_o <= 1'b1;
        DMA_LINE:
        if (dma_li >= dma_line_list.size()) begin
          dma_respond();
          dma_mode = 1'b0;
          state = IDLE;
        end else begin
          a_line = dma_line_list[dma_li];
          dma_probes();
          state = DMA_PROBE;
        end
        DMA_PROBE:
        if (acks_wanted == 0) begin
          if (l2_data.exists(a_line)) state = DMA_APPLY;
          else begin
            automatic int p = port_of(a_line);
            state = FETCH;
            r_beat = 0;
            mem_arvalid_o[p] <= 1'b1;
            mem_arid_o[p] <= '0;
            mem_araddr_o[p] <= ABITS'(a_line << 6);
            mem_arlen_o[p] <= 8'(NBEATS - 1);
            mem_arsize_o[p] <= 3'($clog2(BEAT_BYTES));
            mem_arburst_o[p] <= 2'b01;
            mem_arlock_o[p] <= 1'b0;
            mem_arcache_o[p] <= 4'b0011;
            mem_arprot_o[p] <= 3'b000;
          end
        end
        DMA_APPLY: begin
          if (dma_cur.write) begin
            if (dma_wmask.exists(a_line))
              for (int i = 0; i < 64; i++)
                if (dma_wmask[a_line][i]) l2_data[a_line][8*i+:8] = dma_wbytes[a_line][8*i+:8];
          end else dma_snap[a_line] = l2_data[a_line];
          dma_li++;
          state = DMA_LINE;
        end
        PROBE:
        if (acks_wanted == 0) begin
          if (l2_data.exists(a_line)) state = GRANT;
          else begin
            automatic int p = port_of(a_line);
            state = FETCH;
            r_beat = 0;
            mem_arvalid_o[p] <= 1'b1;
            mem_arid_o[p] <= '0;
            mem_araddr_o[p] <= ABITS'(a_line << 6);
            mem_arlen_o[p] <= 8'(NBEATS - 1);
            mem_arsize_o[p] <= 3'($clog2(BEAT_BYTES));
            mem_arburst_o[p] <= 2'b01;
            mem_arlock_o[p] <= 1'b0;
            mem_arcache_o[p] <= 4'b0011;
            mem_arprot_o[p] <= 3'b000;
          end
        end
        GRANT: begin
          grant();
          state = (a_op == A_ATOMIC) ? IDLE : WAIT_E;
        end
        default: ;
      endcase

      for (int c = 0; c < NCL; c++) begin
        client_c_ready_o[c] <= 1'b1;
        client_e_ready_o[c] <= 1'b1;
        if (!(client_d_valid_o[c] && !client_d_ready_i[c])) begin
          client_d_valid_o[c] <= dq[c].size() != 0;
          if (dq[c].size() != 0) begin
            client_d_opcode_o[c] <= dq[c][0].opcode;
            client_d_param_o[c] <= dq[c][0].param;
            client_d_source_o[c] <= dq[c][0].source;
            client_d_sink_o[c] <= dq[c][0].sink;
            client_d_denied_o[c] <= dq[c][0].denied;
            client_d_corrupt_o[c] <= dq[c][0].corrupt[d_beat[c]];
            client_d_data_o[c] <= dq[c][0].data[DBITS*d_beat[c]+:DBITS];
          end
        end
        if (!(client_b_valid_o[c] && !client_b_ready_i[c])) begin
          client_b_valid_o[c] <= bq_op[c].size() != 0;
          if (bq_op[c].size() != 0) begin
            client_b_opcode_o[c] <= bq_op[c][0];
            client_b_address_o[c] <= ABITS'(bq_line[c][0] << 6);
          end
        end
      end
      mem_rready_o <= 2'b11;
      if (!(dma_rvalid_o && !dma_rready_i)) begin
        dma_rvalid_o <= dma_rq.size() != 0;
        if (dma_rq.size() != 0) begin
          dma_rid_o <= dma_cur.id;
          dma_rdata_o <= dma_rq[0].data;
          dma_rresp_o <= dma_rq[0].resp;
          dma_rlast_o <= dma_rq[0].last;
        end
      end
      if (!(dma_bvalid_o && !dma_bready_i)) begin
        dma_bvalid_o <= dma_bq_resp.size() != 0;
        if (dma_bq_resp.size() != 0) begin
          dma_bid_o <= dma_bq_id[0];
          dma_bresp_o <= dma_bq_resp[0];
        end
      end
    end
  end

endmodule
