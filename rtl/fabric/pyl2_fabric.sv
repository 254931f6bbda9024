// Client-side fabric: per-client A, B, C, D and E adapters between the flat client
// ports and the per-bank channel interfaces (A candidates, C, E, B, D lanes).

module pyl2_fabric
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Client A: acquires and atomics
    input  logic [CLIENTS-1:0]                  client_a_valid_i,
    output logic [CLIENTS-1:0]                  client_a_ready_o,
    input  logic [CLIENTS-1:0][ A_OPCODE_W-1:0] client_a_opcode_i,
    input  logic [CLIENTS-1:0][  A_PARAM_W-1:0] client_a_param_i,
    input  logic [CLIENTS-1:0][   A_SIZE_W-1:0] client_a_size_i,
    input  logic [CLIENTS-1:0][SOURCE_BITS-1:0] client_a_source_i,
    input  logic [CLIENTS-1:0][  ADDR_BITS-1:0] client_a_address_i,
    input  logic [CLIENTS-1:0][   AMO_BITS-1:0] client_a_data_i,

    // Client B: probes
    output logic [CLIENTS-1:0]                 client_b_valid_o,
    input  logic [CLIENTS-1:0]                 client_b_ready_i,
    output logic [CLIENTS-1:0][B_OPCODE_W-1:0] client_b_opcode_o,
    output logic [CLIENTS-1:0][ ADDR_BITS-1:0] client_b_address_o,

    // Client C: probe acks and voluntary releases
    input  logic [CLIENTS-1:0]                 client_c_valid_i,
    output logic [CLIENTS-1:0]                 client_c_ready_o,
    input  logic [CLIENTS-1:0][C_OPCODE_W-1:0] client_c_opcode_i,
    input  logic [CLIENTS-1:0][ C_PARAM_W-1:0] client_c_param_i,
    input  logic [CLIENTS-1:0][ ADDR_BITS-1:0] client_c_address_i,
    input  logic [CLIENTS-1:0][ DATA_BITS-1:0] client_c_data_i,
    input  logic [CLIENTS-1:0]                 client_c_corrupt_i,

    // Client D: grants and acks
    output logic [CLIENTS-1:0]                  client_d_valid_o,
    input  logic [CLIENTS-1:0]                  client_d_ready_i,
    output logic [CLIENTS-1:0][ D_OPCODE_W-1:0] client_d_opcode_o,
    output logic [CLIENTS-1:0][  D_PARAM_W-1:0] client_d_param_o,
    output logic [CLIENTS-1:0][SOURCE_BITS-1:0] client_d_source_o,
    output logic [CLIENTS-1:0][     SINK_W-1:0] client_d_sink_o,
    output logic [CLIENTS-1:0]                  client_d_denied_o,
    output logic [CLIENTS-1:0]                  client_d_corrupt_o,
    output logic [CLIENTS-1:0][  DATA_BITS-1:0] client_d_data_o,

    // Client E: grant acks
    input  logic [CLIENTS-1:0]             client_e_valid_i,
    output logic [CLIENTS-1:0]             client_e_ready_o,
    input  logic [CLIENTS-1:0][SINK_W-1:0] client_e_sink_i,

    // Per-bank channels
    pyl2_acand_if.fabric acand[BANKS],
    pyl2_c_if.fabric     c_out[BANKS],
    pyl2_e_if.fabric     e_out[BANKS],
    pyl2_b_if.fabric     b_in [BANKS],
    pyl2_dlane_if.fabric d_in [BANKS],

    input  logic     [  BANKS-1:0] bank_ready_i,  // tag initialisation done
    output err_rpt_t [CLIENTS-1:0] err_o          // client protocol errors, one source per client
);

  // ---------------------------------------------------------------------------
  // Bank interfaces as flat arrays
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0][ACAND-1:0] acand_take;
  logic [BANKS-1:0] b_valid;
  logic [BANKS-1:0] b_ready;
  b_msg_t [BANKS-1:0] b_msg;
  logic [BANKS-1:0] c_valid;
  logic [BANKS-1:0] c_ready;
  c_hdr_t [BANKS-1:0] c_hdr;
  beat_data_t [BANKS-1:0] c_data;
  logic [BANKS-1:0] c_corrupt;
  logic [BANKS-1:0] c_last;
  logic [BANKS-1:0] e_valid;
  client_t [BANKS-1:0] e_client;
  gack_id_t [BANKS-1:0] e_entry;
  logic [BANKS-1:0][DLANES-1:0] lane_valid;
  d_hdr_t [BANKS-1:0][DLANES-1:0] lane_hdr;
  beat_data_t [BANKS-1:0][DLANES-1:0] lane_data;
  logic [BANKS-1:0][DLANES-1:0] lane_corrupt;
  logic [BANKS-1:0][DLANES-1:0] lane_last;

  // Per-client signals
  logic [CLIENTS-1:0][BANKS-1:0] cand_valid;
  req_t [CLIENTS-1:0][BANKS-1:0] cand_req;
  logic [CLIENTS-1:0][BANKS-1:0] cand_take;
  logic [CLIENTS-1:0] a_bad;
  line_t [CLIENTS-1:0] a_bad_line;
  logic [CLIENTS-1:0] c_head_valid;
  logic [CLIENTS-1:0] c_head_ready;
  logic [BANKS-1:0][CLIENTS-1:0] c_bank_ready;
  bank_t [CLIENTS-1:0] c_head_bank;
  c_hdr_t [CLIENTS-1:0] c_head_hdr;
  beat_data_t [CLIENTS-1:0] c_head_data;
  logic [CLIENTS-1:0] c_head_corrupt;
  logic [CLIENTS-1:0] c_head_last;
  logic [CLIENTS-1:0][BANKS-1:0] d_ready_in_bank;
  logic [CLIENTS-1:0][BANKS-1:0] d_ask;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_if
    // The I/O candidate (index CLIENTS) stays idle: the pipe takes the I/O adapter's request
    for (genvar c = 0; c < CLIENTS; c++) begin : g_acand
      assign acand[b].valid[c] = cand_valid[c][b];
      assign acand[b].req[c]   = cand_req[c][b];
      assign cand_take[c][b]   = acand[b].take[c];
    end
    assign acand[b].valid[CLIENTS] = 1'b0;
    assign acand[b].req[CLIENTS] = '0;
    assign acand_take[b] = acand[b].take;

    assign c_out[b].valid = c_valid[b];
    assign c_out[b].hdr = c_hdr[b];
    assign c_out[b].data = c_data[b];
    assign c_out[b].corrupt = c_corrupt[b];
    assign c_out[b].last = c_last[b];
    assign c_ready[b] = c_out[b].ready;

    assign e_out[b].valid = e_valid[b];
    assign e_out[b].client = e_client[b];
    assign e_out[b].entry = e_entry[b];

    assign b_valid[b] = b_in[b].valid;
    assign b_msg[b] = b_in[b].msg;
    assign b_in[b].ready = b_ready[b];

    assign lane_valid[b] = d_in[b].valid;
    assign lane_hdr[b] = d_in[b].hdr;
    assign lane_data[b] = d_in[b].data;
    assign lane_corrupt[b] = d_in[b].corrupt;
    assign lane_last[b] = d_in[b].last;
    for (genvar c = 0; c < CLIENTS; c++) begin : g_d_client
      assign d_ready_in_bank[c][b] = d_in[b].ready[c];
      assign d_in[b].ask[c] = d_ask[c][b];
    end
  end

  // Only the client candidates' take bits are used
  logic [BANKS-1:0] unused_io_take;
  for (genvar b = 0; b < BANKS; b++) begin : g_unused_take
    assign unused_io_take[b] = acand_take[b][CLIENTS];
  end

  // ---------------------------------------------------------------------------
  // A
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client_a
    pyl2_client_a #(
        .CLIENT(c)
    ) u_client_a (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .a_valid_i(client_a_valid_i[c]),
        .a_ready_o(client_a_ready_o[c]),
        .a_opcode_i(client_a_opcode_i[c]),
        .a_param_i(client_a_param_i[c]),
        .a_size_i(client_a_size_i[c]),
        .a_source_i(client_a_source_i[c]),
        .a_address_i(client_a_address_i[c]),
        .a_data_i(client_a_data_i[c]),
        .bank_ready_i(bank_ready_i),
        .cand_valid_o(cand_valid[c]),
        .cand_req_o(cand_req[c]),
        .cand_take_i(cand_take[c]),
        .bad_o(a_bad[c]),
        .bad_line_o(a_bad_line[c])
    );
  end

  // Protocol errors: each client reports on its own source (at most one a cycle),
  // so errors of several clients in one cycle are all logged
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        err_o[c] <= '0;
        if (a_bad[c]) begin
          err_o[c].valid <= 1'b1;
          err_o[c].kind <= ERR_PROTOCOL;
          err_o[c].client <= client_t'(c);
          err_o[c].set <= set_of(a_bad_line[c]);
          err_o[c].line <= a_bad_line[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // C
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client_c
    pyl2_client_c #(
        .CLIENT(c)
    ) u_client_c (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .c_valid_i(client_c_valid_i[c]),
        .c_ready_o(client_c_ready_o[c]),
        .c_opcode_i(client_c_opcode_i[c]),
        .c_param_i(client_c_param_i[c]),
        .c_address_i(client_c_address_i[c]),
        .c_data_i(client_c_data_i[c]),
        .c_corrupt_i(client_c_corrupt_i[c]),
        .out_valid_o(c_head_valid[c]),
        .out_ready_i(c_head_ready[c]),
        .out_bank_o(c_head_bank[c]),
        .out_hdr_o(c_head_hdr[c]),
        .out_data_o(c_head_data[c]),
        .out_corrupt_o(c_head_corrupt[c]),
        .out_last_o(c_head_last[c])
    );

    // A head beat is offered to its own bank only
    always_comb begin
      c_head_ready[c] = 1'b0;
      for (int unsigned b = 0; b < BANKS; b++)
      c_head_ready[c] = c_head_ready[c] | c_bank_ready[b][c];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_c_arb
    pyl2_c_arb #(
        .BANK(b)
    ) u_c_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(c_head_valid),
        .in_ready_o(c_bank_ready[b]),
        .in_bank_i(c_head_bank),
        .in_hdr_i(c_head_hdr),
        .in_data_i(c_head_data),
        .in_corrupt_i(c_head_corrupt),
        .in_last_i(c_head_last),
        .c_valid_o(c_valid[b]),
        .c_ready_i(c_ready[b]),
        .c_hdr_o(c_hdr[b]),
        .c_data_o(c_data[b]),
        .c_corrupt_o(c_corrupt[b]),
        .c_last_o(c_last[b])
    );
  end

  // ---------------------------------------------------------------------------
  // E
  // ---------------------------------------------------------------------------
  pyl2_e_route u_e_route (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .e_valid_i(client_e_valid_i),
      .e_ready_o(client_e_ready_o),
      .e_sink_i(client_e_sink_i),
      .bank_valid_o(e_valid),
      .bank_client_o(e_client),
      .bank_entry_o(e_entry)
  );

  // ---------------------------------------------------------------------------
  // B
  // ---------------------------------------------------------------------------
  pyl2_b_deliver u_b_deliver (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_valid_i(b_valid),
      .bank_ready_o(b_ready),
      .bank_msg_i(b_msg),
      .client_b_valid_o(client_b_valid_o),
      .client_b_ready_i(client_b_ready_i),
      .client_b_opcode_o(client_b_opcode_o),
      .client_b_address_o(client_b_address_o)
  );

  // ---------------------------------------------------------------------------
  // D
  // ---------------------------------------------------------------------------
  // Each client's return sees only the banks' lanes (DLANES x BANKS beats)
  for (genvar c = 0; c < CLIENTS; c++) begin : g_d_return
    pyl2_d_return #(
        .CLIENT(c)
    ) u_d_return (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .ready_i(d_ready_in_bank[c]),
        .ask_o(d_ask[c]),
        .lane_valid_i(lane_valid),
        .lane_hdr_i(lane_hdr),
        .lane_data_i(lane_data),
        .lane_corrupt_i(lane_corrupt),
        .lane_last_i(lane_last),
        .d_valid_o(client_d_valid_o[c]),
        .d_ready_i(client_d_ready_i[c]),
        .d_opcode_o(client_d_opcode_o[c]),
        .d_param_o(client_d_param_o[c]),
        .d_source_o(client_d_source_o[c]),
        .d_sink_o(client_d_sink_o[c]),
        .d_denied_o(client_d_denied_o[c]),
        .d_corrupt_o(client_d_corrupt_o[c]),
        .d_data_o(client_d_data_o[c])
    );
  end

endmodule
