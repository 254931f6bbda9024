// Proof-only wrapper of pyl2_cmo for equivalence checks: bank interfaces as flat ports, and
// the error bit as the register block reads it (cmo_error_i is used only with cmo_finish_i).

module pyl2_cmo_eqy
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     start_i,
    input  cmo_cmd_t cmd_i,
    output logic     finish_o,
    output logic     finish_error_o, // finish && error: all pyl2_csr reads of the error bit

    output logic [BANKS-1:0] req_valid_o,
    output req_t [BANKS-1:0] req_o,
    input logic [BANKS-1:0] take_i,
    input logic [BANKS-1:0][1:0] done_i,
    input logic [BANKS-1:0] row_valid_i,
    input cmo_row_t [BANKS-1:0] row_i,
    input logic [BANKS-1:0] error_i,
    input logic [BANKS-1:0][WB_ENTRIES-1:0] wb_await_b_i,
    input logic [BANKS-1:0][WB_ENTRIES-1:0] wb_b_done_i
);
  logic engine_error;

  pyl2_cmo_if bank_cmo[BANKS] ();

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign req_valid_o[b] = bank_cmo[b].req_valid;
    assign req_o[b] = bank_cmo[b].req;
    assign bank_cmo[b].take = take_i[b];
    assign bank_cmo[b].done = done_i[b];
    assign bank_cmo[b].row_valid = row_valid_i[b];
    assign bank_cmo[b].row = row_i[b];
    assign bank_cmo[b].error = error_i[b];
    assign bank_cmo[b].wb_await_b = wb_await_b_i[b];
    assign bank_cmo[b].wb_b_done = wb_b_done_i[b];
  end

  pyl2_cmo u_cmo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .cmd_i(cmd_i),
      .finish_o(finish_o),
      .error_o(engine_error),
      .bank_cmo(bank_cmo)
  );

  assign finish_error_o = finish_o && engine_error;

endmodule
