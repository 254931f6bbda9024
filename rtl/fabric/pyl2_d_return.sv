// Per-client D return: asks one bank a cycle for one beat (the next beat of the
// message in progress, else beat 0 from the next bank round-robin that has one
// ready) while its two-entry D return buffer has room; a served beat arrives on
// one of the banks' lanes a cycle later. The head entry drives the client port.

module pyl2_d_return
  import pyl2_pkg::*;
#(
    parameter int unsigned CLIENT = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       [BANKS-1:0]             ready_i,  // this client has a message ready in bank b
    output logic       [BANKS-1:0]             ask_o,
    input  logic       [BANKS-1:0][DLANES-1:0] lane_valid_i,
    input  d_hdr_t     [BANKS-1:0][DLANES-1:0] lane_hdr_i,
    input  beat_data_t [BANKS-1:0][DLANES-1:0] lane_data_i,
    input  logic       [BANKS-1:0][DLANES-1:0] lane_corrupt_i,
    input  logic       [BANKS-1:0][DLANES-1:0] lane_last_i,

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
  typedef struct packed {
    d_hdr_t     hdr;
    beat_data_t data;
    logic       corrupt;
  } d_beat_t;

  logic [BANKS-1:0][DLANES-1:0] match;
  logic arrive;
  logic arrive_last;
  bank_t arrive_bank;
  d_beat_t arrive_beat;

  logic active_q;  // a message in progress: its later beats come from active_bank_q
  bank_t active_bank_q;
  logic active;
  bank_t active_bank;
  logic [BANKS-1:0] prio_mask_q;  // ones above the bank of the last message started
  logic [BANKS-1:0] prio_mask;
  logic [BANKS-1:0] masked_ready;
  logic [BANKS-1:0] rr_pick;
  logic room;

  // D return buffer: head drives the port, second entry takes a beat the head cannot
  logic head_valid_q;
  logic second_valid_q;
  d_beat_t head_q;
  d_beat_t second_q;
  logic pop;

  // At most one lane carries a beat for this client: it asked one bank last cycle
  always_comb begin
    arrive = 1'b0;
    arrive_last = 1'b0;
    arrive_bank = '0;
    arrive_beat = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned l = 0; l < DLANES; l++) begin
        match[b][l] = lane_valid_i[b][l] && (lane_hdr_i[b][l].client == client_t'(CLIENT));
        if (match[b][l]) begin
          arrive = 1'b1;
          arrive_last = arrive_last | lane_last_i[b][l];
          arrive_bank = arrive_bank | bank_t'(b);
          arrive_beat.hdr = arrive_beat.hdr | lane_hdr_i[b][l];
          arrive_beat.data = arrive_beat.data | lane_data_i[b][l];
          arrive_beat.corrupt = arrive_beat.corrupt | lane_corrupt_i[b][l];
        end
      end
    end
  end

  assign active = arrive ? !arrive_last : active_q;
  assign active_bank = arrive ? arrive_bank : active_bank_q;

  assign pop = head_valid_q && d_ready_i;
  // a beat asked now arrives next cycle: room if the buffer keeps a free entry then
  assign room = (2'(head_valid_q) + 2'(second_valid_q) + 2'(arrive) - 2'(pop)) <= 2'd1;

  // a message that starts arriving now moves the priority past its bank at once
  assign prio_mask = (arrive && !active_q) ?
      (~((BANKS'(1) << arrive_bank) - 1'b1) & ~(BANKS'(1) << arrive_bank)) : prio_mask_q;
  assign masked_ready = ready_i & prio_mask;
  assign rr_pick = (masked_ready != '0) ? (masked_ready & (~masked_ready + 1'b1)) :
      (ready_i & (~ready_i + 1'b1));

  always_comb begin
    ask_o = '0;
    if (room) ask_o = active ? (BANKS'(1) << active_bank) : rr_pick;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      active_bank_q <= '0;
      prio_mask_q <= '1;
    end else begin
      active_q <= active;
      active_bank_q <= active_bank;
      prio_mask_q <= prio_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_valid_q   <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      if (!head_valid_q || pop) begin
        head_valid_q   <= second_valid_q || arrive;
        second_valid_q <= second_valid_q && arrive;
      end else if (arrive) begin
        second_valid_q <= 1'b1;
      end
    end
  end

  // Payload needs no reset: read only under its valid
  always_ff @(posedge clk_i) begin
    if (!head_valid_q || pop) begin
      if (second_valid_q) begin
        head_q <= second_q;
        if (arrive) second_q <= arrive_beat;
      end else if (arrive) begin
        head_q <= arrive_beat;
      end
    end else if (arrive) begin
      second_q <= arrive_beat;
    end
  end

  // The client field chose this return; it is not sent
  client_t unused_client;
  assign unused_client = head_q.hdr.client;

  assign d_valid_o = head_valid_q;
  assign d_opcode_o = head_q.hdr.opcode;
  assign d_param_o = head_q.hdr.param;
  assign d_source_o = head_q.hdr.source;
  assign d_sink_o = head_q.hdr.sink;
  assign d_denied_o = head_q.hdr.denied;
  assign d_corrupt_o = head_q.corrupt;
  assign d_data_o = head_q.data;

endmodule
