// Bound checker for pyl2_d_return: client D valid/ready rules, one bank asked a
// cycle, a message's beats from one bank and together at the port, never a beat
// into a full buffer, last by the opcode.

module pyl2_d_return_sva
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                   d_valid_o,
    input logic                   d_ready_i,
    input logic [ D_OPCODE_W-1:0] d_opcode_o,
    input logic [  D_PARAM_W-1:0] d_param_o,
    input logic [SOURCE_BITS-1:0] d_source_o,
    input logic [     SINK_W-1:0] d_sink_o,
    input logic                   d_denied_o,
    input logic                   d_corrupt_o,
    input logic [  DATA_BITS-1:0] d_data_o,

    input logic [BANKS-1:0] ask_o,
    input logic             arrive,
    input logic             arrive_last,
    input bank_t            arrive_bank,
    input d_hdr_t           arrive_hdr,
    input logic             head_valid_q,
    input logic             second_valid_q,
    input logic             pop
);
  localparam int unsigned D_PAYLOAD_W = D_OPCODE_W + D_PARAM_W + SOURCE_BITS + SINK_W + 2 +
      DATA_BITS;

  pyl2_handshake_sva #(
      .WIDTH(D_PAYLOAD_W)
  ) u_d_handshake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid  (d_valid_o),
      .ready  (d_ready_i),
      .payload({d_opcode_o, d_param_o, d_source_o, d_sink_o, d_denied_o, d_corrupt_o, d_data_o})
  );

  // Beats counted independently at the lanes and at the port
  logic [BEAT_W:0] in_count_q;
  bank_t in_bank_q;
  d_hdr_t in_hdr_q;
  logic [BEAT_W:0] out_count_q;
  logic [D_OPCODE_W+SOURCE_BITS+SINK_W-1:0] out_hdr_q;
  logic [BANKS-1:0] ask_q;
  logic [BEAT_W:0] in_last_index;
  logic [BEAT_W:0] out_last_index;

  assign in_last_index = (BEAT_W + 1)'(d_beats(arrive_hdr.opcode) - 1);
  assign out_last_index = (d_opcode_o == D_GRANT_DATA) ? (BEAT_W + 1)'(BEATS - 1) : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_count_q <= '0;
      out_count_q <= '0;
      ask_q <= '0;
    end else begin
      ask_q <= ask_o;
      if (arrive) begin
        in_count_q <= arrive_last ? '0 : in_count_q + 1'b1;
        if (in_count_q == '0) begin
          in_bank_q <= arrive_bank;
          in_hdr_q  <= arrive_hdr;
        end
      end
      if (d_valid_o && d_ready_i) begin
        out_count_q <= (out_count_q == out_last_index) ? '0 : out_count_q + 1'b1;
        if (out_count_q == '0) out_hdr_q <= {d_opcode_o, d_source_o, d_sink_o};
      end
    end
  end

  ask_one_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ask_o));
  beat_from_asked_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arrive |-> ask_q[arrive_bank]);
  beat_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arrive |-> !(head_valid_q && !pop && second_valid_q));
  lane_beats_of_one_message :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arrive && (in_count_q != '0) |->
                       (arrive_bank == in_bank_q) && (arrive_hdr == in_hdr_q));
  lane_last_by_opcode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arrive |-> (arrive_last == (in_count_q == in_last_index)));
  d_beats_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d_valid_o && (out_count_q != '0) |->
                       ({d_opcode_o, d_source_o, d_sink_o} == out_hdr_q));

endmodule

bind pyl2_d_return pyl2_d_return_sva u_d_return_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .d_valid_o(d_valid_o),
    .d_ready_i(d_ready_i),
    .d_opcode_o(d_opcode_o),
    .d_param_o(d_param_o),
    .d_source_o(d_source_o),
    .d_sink_o(d_sink_o),
    .d_denied_o(d_denied_o),
    .d_corrupt_o(d_corrupt_o),
    .d_data_o(d_data_o),
    .ask_o(ask_o),
    .arrive(arrive),
    .arrive_last(arrive_last),
    .arrive_bank(arrive_bank),
    .arrive_hdr(arrive_beat.hdr),
    .head_valid_q(head_valid_q),
    .second_valid_q(second_valid_q),
    .pop(pop)
);
