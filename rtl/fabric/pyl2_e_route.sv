// E routing: a small FIFO per client, and per bank a round-robin over the clients
// whose head E carries that bank in its sink. Banks sink one E every cycle.

module pyl2_e_route
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic  [CLIENTS-1:0] e_valid_i,
    output logic  [CLIENTS-1:0] e_ready_o,
    input  sink_t [CLIENTS-1:0] e_sink_i,

    output logic     [BANKS-1:0] bank_valid_o,
    output client_t  [BANKS-1:0] bank_client_o,
    output gack_id_t [BANKS-1:0] bank_entry_o
);
  localparam int unsigned E_DEPTH = 2;

  logic [CLIENTS-1:0] head_valid;
  sink_t [CLIENTS-1:0] head_sink;
  bank_t [CLIENTS-1:0] head_bank;
  logic [BANKS-1:0][CLIENTS-1:0] bank_grant;
  logic [CLIENTS-1:0] pop;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    logic [$clog2(E_DEPTH+1)-1:0] unused_count;

    pyl2_fifo #(
        .T(sink_t),
        .DEPTH(E_DEPTH)
    ) u_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(e_valid_i[c]),
        .in_ready_o(e_ready_o[c]),
        .in_data_i(e_sink_i[c]),
        .out_valid_o(head_valid[c]),
        .out_ready_i(pop[c]),
        .out_data_o(head_sink[c]),
        .count_o(unused_count)
    );

    // sink = {bank, grant-ack entry}; one bank has no bank bits
    if (BANK_BITS > 0) begin : g_bank_bits
      assign head_bank[c] = bank_t'(head_sink[c][SINK_W-1:GACK_ID_W]);
    end else begin : g_no_bank_bits
      assign head_bank[c] = '0;
    end

    always_comb begin
      pop[c] = 1'b0;
      for (int unsigned b = 0; b < BANKS; b++) pop[c] = pop[c] | bank_grant[b][c];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [ CLIENTS-1:0] request;
    logic [CLIENT_W-1:0] grant_index;

    for (genvar c = 0; c < CLIENTS; c++) begin : g_request
      assign request[c] = head_valid[c] && (head_bank[c] == bank_t'(b));
    end

    pyl2_rr_arb #(
        .N(CLIENTS)
    ) u_rr (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(request),
        .advance_i(1'b1),  // E is always sunk: every grant is used
        .grant_o(bank_grant[b]),
        .grant_index_o(grant_index)
    );

    assign bank_valid_o[b]  = request != '0;
    assign bank_client_o[b] = client_t'(grant_index);
    assign bank_entry_o[b]  = gack_id_t'(head_sink[grant_index]);
  end

endmodule
