// Per-client D return: round-robin over banks, oldest slot first within a bank,
// all beats of a message before the next, into the D return register that
// drives the client port.

module pyl2_d_return
  import pyl2_pkg::*;
#(
    parameter int unsigned SLOTS = DSLOTS
) (
    input logic clk_i,
    input logic rst_ni,

    // Slots of every bank; oldest_i marks this client's oldest ready slot per bank
    input logic       [BANKS-1:0][SLOTS-1:0]            oldest_i,
    input d_hdr_t     [BANKS-1:0][SLOTS-1:0]            slot_hdr_i,
    input logic       [BANKS-1:0][SLOTS-1:0][BEATS-1:0] slot_beat_valid_i,
    input beat_data_t [BANKS-1:0][SLOTS-1:0][BEATS-1:0] slot_data_i,
    input logic       [BANKS-1:0][SLOTS-1:0][BEATS-1:0] slot_corrupt_i,

    output logic [BANKS-1:0][SLOTS-1:0] slot_done_o,  // last beat taken by the client
    output logic [BANKS-1:0][SLOTS-1:0] slot_busy_o,  // slot held by this client

    output logic                   d_valid_o,
    input  logic                   d_ready_i,
    output logic [ D_OPCODE_W-1:0] d_opcode_o,
    output logic [  D_PARAM_W-1:0] d_param_o,
    output logic [SOURCE_BITS-1:0] d_source_o,
    output logic [     SINK_W-1:0] d_sink_o,
    output logic                   d_denied_o,
    output logic                   d_corrupt_o,
    output logic [  DATA_BITS-1:0] d_data_o
);
  typedef logic [BANKS-1:0][SLOTS-1:0] slot_sel_t;  // one-hot over all slots of all banks

  // Message in progress: its slot and the next beat to load
  logic active_q;
  slot_sel_t active_sel_q;
  beat_t next_beat_q;
  beat_t last_beat_q;

  // D return register
  logic out_valid_q;
  slot_sel_t out_sel_q;
  logic out_last_q;  // holds the last beat of its message
  d_hdr_t out_hdr_q;
  beat_data_t out_data_q;
  logic out_corrupt_q;

  logic out_free;
  logic [BANKS-1:0] bank_request;
  logic [BANKS-1:0] bank_grant;
  logic [BANK_W-1:0] unused_grant_index;
  slot_sel_t start_sel;
  logic start;
  slot_sel_t sel;
  beat_t beat;
  logic beat_ready;
  logic load;
  d_hdr_t sel_hdr;
  beat_data_t sel_data;
  logic sel_corrupt;
  beat_t sel_last_beat;

  assign out_free = !out_valid_q || d_ready_i;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_request
    assign bank_request[b] = oldest_i[b] != '0;
  end

  pyl2_rr_arb #(
      .N(BANKS)
  ) u_bank_rr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(bank_request),
      .advance_i(start),
      .grant_o(bank_grant),
      .grant_index_o(unused_grant_index)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_start_sel
    assign start_sel[b] = bank_grant[b] ? oldest_i[b] : '0;
  end

  assign start = !active_q && out_free && (bank_request != '0);

  // One select for both cases: a new message's beat 0, or the next beat of the
  // message in progress once the bank has written it
  assign sel   = active_q ? active_sel_q : start_sel;
  assign beat  = active_q ? next_beat_q : '0;

  always_comb begin
    sel_hdr = '0;
    sel_data = '0;
    sel_corrupt = 1'b0;
    beat_ready = 1'b0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (sel[b][s]) begin
          sel_hdr = sel_hdr | slot_hdr_i[b][s];
          sel_data = sel_data | slot_data_i[b][s][beat];
          sel_corrupt = sel_corrupt | slot_corrupt_i[b][s][beat];
          beat_ready = beat_ready | slot_beat_valid_i[b][s][beat];
        end
      end
    end
  end

  assign sel_last_beat = beat_t'(d_beats(sel_hdr.opcode) - 1);
  assign load = out_free && (active_q ? beat_ready : start);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      active_sel_q <= '0;
      next_beat_q <= '0;
      last_beat_q <= '0;
    end else if (load) begin
      if (active_q) begin
        if (next_beat_q == last_beat_q) active_q <= 1'b0;
        next_beat_q <= next_beat_q + 1'b1;
      end else if (sel_last_beat != '0) begin
        active_q <= 1'b1;
        active_sel_q <= start_sel;
        next_beat_q <= beat_t'(1);
        last_beat_q <= sel_last_beat;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_sel_q   <= '0;
      out_last_q  <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
      out_sel_q   <= sel;
      out_last_q  <= active_q ? (next_beat_q == last_beat_q) : (sel_last_beat == '0);
    end else if (d_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  // Payload registers need no reset: read only while out_valid_q is set
  always_ff @(posedge clk_i) begin
    if (load) begin
      out_hdr_q <= sel_hdr;
      out_data_q <= sel_data;
      out_corrupt_q <= sel_corrupt;
    end
  end

  assign slot_done_o = (out_valid_q && d_ready_i && out_last_q) ? out_sel_q : '0;
  assign slot_busy_o = (active_q ? active_sel_q : '0) | (out_valid_q ? out_sel_q : '0);

  // The client field chose this arbiter; it is not sent
  client_t unused_client;
  assign unused_client = out_hdr_q.client;

  assign d_valid_o = out_valid_q;
  assign d_opcode_o = out_hdr_q.opcode;
  assign d_param_o = out_hdr_q.param;
  assign d_source_o = out_hdr_q.source;
  assign d_sink_o = out_hdr_q.sink;
  assign d_denied_o = out_hdr_q.denied;
  assign d_corrupt_o = out_corrupt_q;
  assign d_data_o = out_data_q;

endmodule
