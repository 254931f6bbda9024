// Per-bank C arbiter: round-robin over the clients whose head beat is for this
// bank, switching only on message boundaries so a message's beats stay together.

module pyl2_c_arb
  import pyl2_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       [CLIENTS-1:0] in_valid_i,
    output logic       [CLIENTS-1:0] in_ready_o,
    input  bank_t      [CLIENTS-1:0] in_bank_i,
    input  c_hdr_t     [CLIENTS-1:0] in_hdr_i,
    input  beat_data_t [CLIENTS-1:0] in_data_i,
    input  logic       [CLIENTS-1:0] in_corrupt_i,
    input  logic       [CLIENTS-1:0] in_last_i,

    output logic       c_valid_o,
    input  logic       c_ready_i,
    output c_hdr_t     c_hdr_o,
    output beat_data_t c_data_o,
    output logic       c_corrupt_o,
    output logic       c_last_o
);
  logic [CLIENTS-1:0] request;
  logic [CLIENTS-1:0] rr_grant;
  logic [CLIENTS-1:0] grant;
  logic [CLIENTS-1:0] owner_q;  // client holding the bank for the rest of its message
  logic owner_valid_q;
  logic start;
  logic [CLIENT_W-1:0] unused_grant_index;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_request
    assign request[c] = in_valid_i[c] && (in_bank_i[c] == bank_t'(BANK));
  end

  pyl2_rr_arb #(
      .N(CLIENTS)
  ) u_rr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(request),
      .advance_i(start),
      .grant_o(rr_grant),
      .grant_index_o(unused_grant_index)
  );

  // A beat shown and not taken, or a taken beat that is not the last, keeps the
  // owner: the payload stays stable and no other client cuts into the message.
  assign grant = owner_valid_q ? owner_q : rr_grant;
  assign start = !owner_valid_q && (request != '0);
  assign c_valid_o = (grant & request) != '0;
  assign in_ready_o = (grant & request) & {CLIENTS{c_ready_i}};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owner_valid_q <= 1'b0;
      owner_q <= '0;
    end else if (c_valid_o && c_ready_i && c_last_o) begin
      owner_valid_q <= 1'b0;
    end else if (c_valid_o) begin
      owner_valid_q <= 1'b1;
      owner_q <= grant;
    end
  end

  // One-hot AND-OR select of the granted client's beat
  always_comb begin
    c_hdr_o = '0;
    c_data_o = '0;
    c_corrupt_o = 1'b0;
    c_last_o = 1'b0;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      if (grant[c]) begin
        c_hdr_o = c_hdr_o | in_hdr_i[c];
        c_data_o = c_data_o | in_data_i[c];
        c_corrupt_o = c_corrupt_o | in_corrupt_i[c];
        c_last_o = c_last_o | in_last_i[c];
      end
    end
  end

endmodule
