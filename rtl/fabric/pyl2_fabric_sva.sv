// Bound checker for pyl2_fabric: valid/ready rules on the client outputs, the A
// candidates and C into the banks; C messages whole per bank; D lane beats only for a client that asked.

module pyl2_fabric_sva
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [CLIENTS-1:0]                 client_b_valid_o,
    input logic [CLIENTS-1:0]                 client_b_ready_i,
    input logic [CLIENTS-1:0][B_OPCODE_W-1:0] client_b_opcode_o,
    input logic [CLIENTS-1:0][ ADDR_BITS-1:0] client_b_address_o,
    input logic [CLIENTS-1:0]                 client_a_ready_o,
    input logic [CLIENTS-1:0]                 client_c_ready_o,
    input logic [CLIENTS-1:0]                 client_e_ready_o,

    input logic [CLIENTS-1:0][BANKS-1:0] cand_valid,
    input req_t [CLIENTS-1:0][BANKS-1:0] cand_req,
    input logic [CLIENTS-1:0][BANKS-1:0] cand_take,

    input logic       [BANKS-1:0] c_valid,
    input logic       [BANKS-1:0] c_ready,
    input c_hdr_t     [BANKS-1:0] c_hdr,
    input beat_data_t [BANKS-1:0] c_data,
    input logic       [BANKS-1:0] c_corrupt,
    input logic       [BANKS-1:0] c_last,

    input logic   [  BANKS-1:0][DLANES-1:0] lane_valid,
    input d_hdr_t [  BANKS-1:0][DLANES-1:0] lane_hdr,
    input logic   [CLIENTS-1:0][ BANKS-1:0] d_ask
);
  localparam int unsigned B_PAYLOAD_W = B_OPCODE_W + ADDR_BITS;
  localparam int unsigned C_PAYLOAD_W = $bits(c_hdr_t) + DATA_BITS + 2;

  // Ready outputs are flops or flop functions: never unknown out of reset
  ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {client_a_ready_o, client_c_ready_o, client_e_ready_o}
  ));

  // Client B outputs (client D is checked per return arbiter)
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    pyl2_handshake_sva #(
        .WIDTH(B_PAYLOAD_W)
    ) u_b_handshake (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid  (client_b_valid_o[c]),
        .ready  (client_b_ready_i[c]),
        .payload({client_b_opcode_o[c], client_b_address_o[c]})
    );

    // A candidate: held with a stable request until the bank takes it
    for (genvar b = 0; b < BANKS; b++) begin : g_cand
      pyl2_handshake_sva #(
          .WIDTH($bits(req_t))
      ) u_cand_handshake (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid  (cand_valid[c][b]),
          .ready  (cand_take[c][b]),
          .payload(cand_req[c][b])
      );

      cand_in_own_bank :
      assert property (@(posedge clk_i) disable iff (!rst_ni) cand_valid[c][b] |-> (bank_of(
          cand_req[c][b].line
      ) == bank_t'(b)) && (cand_req[c][b].client == client_t'(c)));
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    pyl2_handshake_sva #(
        .WIDTH(C_PAYLOAD_W)
    ) u_c_handshake (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid  (c_valid[b]),
        .ready  (c_ready[b]),
        .payload({c_hdr[b], c_data[b], c_corrupt[b], c_last[b]})
    );

    // C: beats of one message are contiguous on the bank's channel, share one
    // header, and last marks beat BEATS-1 of a data message or the only beat
    c_hdr_t msg_hdr_q;
    logic [BEAT_W:0] beat_count_q;
    logic data_message;

    assign data_message = (c_hdr[b].opcode == C_PROBE_ACK_DATA) ||
        (c_hdr[b].opcode == C_RELEASE_DATA);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        beat_count_q <= '0;
      end else if (c_valid[b] && c_ready[b]) begin
        beat_count_q <= c_last[b] ? '0 : beat_count_q + 1'b1;
        if (beat_count_q == '0) msg_hdr_q <= c_hdr[b];
      end
    end

    c_same_message :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     c_valid[b] && (beat_count_q != '0) |-> (c_hdr[b] == msg_hdr_q));
    c_last_by_opcode :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     c_valid[b] |-> (c_last[b] ==
                                     (data_message ? (beat_count_q == (BEAT_W + 1)'(BEATS - 1))
                                                   : (beat_count_q == '0))));
    c_in_own_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) c_valid[b] |-> (bank_of(
        c_hdr[b].line
    ) == bank_t'(b)));

    // D lanes: a beat goes only to a client that asked this bank in the cycle
    // before, and no two lanes of a bank carry the same client
    logic [CLIENTS-1:0] asked_q;
    always_ff @(posedge clk_i) begin
      if (!rst_ni) asked_q <= '0;
      else for (int c = 0; c < CLIENTS; c++) asked_q[c] <= d_ask[c][b];
    end

    for (genvar l = 0; l < DLANES; l++) begin : g_lane
      lane_only_when_asked :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       lane_valid[b][l] |-> asked_q[lane_hdr[b][l].client]);
      for (genvar m = l + 1; m < DLANES; m++) begin : g_other
        lanes_distinct_clients :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         lane_valid[b][l] && lane_valid[b][m] |->
                             (lane_hdr[b][l].client != lane_hdr[b][m].client));
      end
    end
  end

  // A client asks at most one bank a cycle, so at most one lane of all banks is its
  for (genvar c = 0; c < CLIENTS; c++) begin : g_d_client
    logic [BANKS*DLANES-1:0] mine;
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar l = 0; l < DLANES; l++) begin : g_lane
        assign mine[b*DLANES+l] = lane_valid[b][l] && (lane_hdr[b][l].client == client_t'(c));
      end
    end

    ask_one_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(d_ask[c]));
    one_beat_per_client :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mine));
  end

endmodule

bind pyl2_fabric pyl2_fabric_sva u_fabric_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .client_b_valid_o(client_b_valid_o),
    .client_b_ready_i(client_b_ready_i),
    .client_b_opcode_o(client_b_opcode_o),
    .client_b_address_o(client_b_address_o),
    .client_a_ready_o(client_a_ready_o),
    .client_c_ready_o(client_c_ready_o),
    .client_e_ready_o(client_e_ready_o),
    .cand_valid(cand_valid),
    .cand_req(cand_req),
    .cand_take(cand_take),
    .c_valid(c_valid),
    .c_ready(c_ready),
    .c_hdr(c_hdr),
    .c_data(c_data),
    .c_corrupt(c_corrupt),
    .c_last(c_last),
    .lane_valid(lane_valid),
    .lane_hdr(lane_hdr),
    .d_ask(d_ask)
);
