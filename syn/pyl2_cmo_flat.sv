// Layout wrapper: pyl2_cmo with the engine side of each bank's pyl2_cmo_if as flat ports,
// one row per bank, so the unit can be placed and routed on its own.

module pyl2_cmo_flat
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     start_i,
    input  cmo_cmd_t cmd_i,
    output logic     finish_o,
    output logic     error_o,

    // engine side of pyl2_cmo_if, one row per bank
    output logic     [BANKS-1:0]                 req_valid_o,
    output req_t     [BANKS-1:0]                 req_o,
    input  logic     [BANKS-1:0]                 take_i,
    input  logic     [BANKS-1:0][           1:0] done_i,
    input  logic     [BANKS-1:0]                 row_valid_i,
    input  cmo_row_t [BANKS-1:0]                 row_i,
    input  logic     [BANKS-1:0]                 error_i,
    input  logic     [BANKS-1:0][WB_ENTRIES-1:0] wb_await_b_i,
    input  logic     [BANKS-1:0][WB_ENTRIES-1:0] wb_b_done_i
);
  pyl2_cmo_if cmo_bus[BANKS] ();

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign req_valid_o[b] = cmo_bus[b].req_valid;
    assign req_o[b] = cmo_bus[b].req;
    assign cmo_bus[b].take = take_i[b];
    assign cmo_bus[b].done = done_i[b];
    assign cmo_bus[b].row_valid = row_valid_i[b];
    assign cmo_bus[b].row = row_i[b];
    assign cmo_bus[b].error = error_i[b];
    assign cmo_bus[b].wb_await_b = wb_await_b_i[b];
    assign cmo_bus[b].wb_b_done = wb_b_done_i[b];
  end

  pyl2_cmo u_cmo (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (start_i),
      .cmd_i   (cmd_i),
      .finish_o(finish_o),
      .error_o (error_o),
      .bank_cmo(cmo_bus)
  );
endmodule
