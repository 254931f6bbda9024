// Bound checker for pyl2_d_return: client D valid/ready rules, the beats of one
// message contiguous and in order from one slot, done once with the last beat.

module pyl2_d_return_sva
  import pyl2_pkg::*;
#(
    parameter int unsigned SLOTS = DSLOTS
) (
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

    input logic [BANKS-1:0][SLOTS-1:0] out_sel_q,
    input logic                        out_last_q,
    input logic [BANKS-1:0][SLOTS-1:0] start_sel,
    input logic                        start,
    input logic                        load,
    input logic [BANKS-1:0][SLOTS-1:0] slot_busy_o,
    input logic [BANKS-1:0][SLOTS-1:0] slot_done_o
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

  // Count beats at the client port, independently of the arbiter's own counter
  logic [BEAT_W:0] beat_count_q;
  logic [BANKS-1:0][SLOTS-1:0] msg_sel_q;
  logic [D_OPCODE_W+SOURCE_BITS+SINK_W-1:0] msg_hdr_q;
  logic [BEAT_W:0] last_index;
  logic accept;

  assign accept = d_valid_o && d_ready_i;
  assign last_index = (d_opcode_o == D_GRANT_DATA) ? (BEAT_W + 1)'(BEATS - 1) : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
    end else if (accept) begin
      beat_count_q <= (beat_count_q == last_index) ? '0 : beat_count_q + 1'b1;
      if (beat_count_q == '0) begin
        msg_sel_q <= out_sel_q;
        msg_hdr_q <= {d_opcode_o, d_source_o, d_sink_o};
      end
    end
  end

  d_sel_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_valid_o |-> $onehot(out_sel_q));
  d_beats_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d_valid_o && (beat_count_q != '0) |->
                       (out_sel_q == msg_sel_q) && ({d_opcode_o, d_source_o, d_sink_o} == msg_hdr_q));
  d_last_by_opcode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d_valid_o |-> (out_last_q == (beat_count_q == last_index)));
  d_done_with_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (slot_done_o != '0) == (accept && out_last_q));
  d_done_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slot_done_o));
  // No slot sent twice: a new message never comes from a slot still held
  d_start_fresh_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start && load |-> ((start_sel & slot_busy_o) == '0) && $onehot(
      start_sel
  ));

endmodule

bind pyl2_d_return pyl2_d_return_sva #(
    .SLOTS(SLOTS)
) u_d_return_sva (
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
    .out_sel_q(out_sel_q),
    .out_last_q(out_last_q),
    .start_sel(start_sel),
    .start(start),
    .load(load),
    .slot_busy_o(slot_busy_o),
    .slot_done_o(slot_done_o)
);
