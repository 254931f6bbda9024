// Client-side fabric: per-client A, B, C, D and E adapters between the flat client
// ports and the per-bank channel interfaces (A candidates, C, E, B, D slots).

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
    pyl2_dslot_if.fabric d_in [BANKS],

    input  logic     [BANKS-1:0] bank_ready_i,  // tag initialisation done
    output err_rpt_t             err_o          // client protocol errors seen here
);

  // Body under construction: outputs idle
  assign client_a_ready_o = '0;
  assign client_b_valid_o = '0;
  assign client_b_opcode_o = '0;
  assign client_b_address_o = '0;
  assign client_c_ready_o = '0;
  assign client_d_valid_o = '0;
  assign client_d_opcode_o = '0;
  assign client_d_param_o = '0;
  assign client_d_source_o = '0;
  assign client_d_sink_o = '0;
  assign client_d_denied_o = '0;
  assign client_d_corrupt_o = '0;
  assign client_d_data_o = '0;
  assign client_e_ready_o = '0;
  assign err_o = '0;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign acand[b].valid = '0;
    assign acand[b].req = '0;
    assign c_out[b].valid = 1'b0;
    assign c_out[b].hdr = '0;
    assign c_out[b].data = '0;
    assign c_out[b].corrupt = 1'b0;
    assign c_out[b].last = 1'b0;
    assign e_out[b].valid = 1'b0;
    assign e_out[b].client = '0;
    assign e_out[b].entry = '0;
    assign b_in[b].ready = 1'b0;
    assign d_in[b].done = '0;
  end

endmodule
