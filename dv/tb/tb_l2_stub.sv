// Sequential behavioral L2 with pyl2_top's client and memory ports, one transaction at a
// time and no evictions: a second implementation of the client protocol used to check the
// testbench models against each other (tb_top built with TB_STUB).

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
    output logic [1:0]                  mem_rready_o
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

  typedef enum logic [2:0] {
    IDLE,
    PROBE,
    FETCH,
    GRANT,
    WAIT_E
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
    end else begin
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
          if (++r_beat == NBEATS) state = GRANT;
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
          if (state == IDLE && client_a_ready_o == 0)
            for (int k = 0; k < NCL; k++) begin
              automatic int c = (rr + k) % NCL;
              if (client_a_valid_i[c]) begin
                client_a_ready_o[c] <= 1'b1;
                break;
              end
            end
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
    end
  end

endmodule
