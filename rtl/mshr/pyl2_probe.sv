// Probe engine of one bank: queues one multicast ProbeS/ProbeI per MSHR onto B,
// keeps per MSHR the mask of acks still expected and reports when all are in.
// Acks come from the pipe after the ProbeAck's array writes are issued.

module pyl2_probe
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // a probe set to send for an MSHR (at most one live per MSHR)
    input logic     start_valid_i,
    input mshr_id_t start_mshr_i,
    input b_msg_t   start_msg_i,

    // B out of the bank
    output logic   b_valid_o,
    output b_msg_t b_msg_o,
    input  logic   b_ready_i,

    // ProbeAck handled by the pipe
    input logic     ack_valid_i,
    input mshr_id_t ack_mshr_i,
    input client_t  ack_client_i,

    output logic [MSHRS-1:0] done_o,  // the last expected ack of an MSHR came in (pulse)

    output logic    err_valid_o,  // ack from a client that was not probed
    output client_t err_client_o
);
  client_mask_t [MSHRS-1:0] expected_q;
  logic [MSHRS-1:0] done_q;
  logic ack_expected;
  client_mask_t ack_bit;
  logic fifo_in_ready;
  logic [$clog2(MSHRS+1)-1:0] fifo_count;

  // One probe per MSHR at a time, so an MSHRS-deep queue never fills
  pyl2_fifo #(
      .T(b_msg_t),
      .DEPTH(MSHRS)
  ) u_b_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(start_valid_i),
      .in_ready_o(fifo_in_ready),
      .in_data_i(start_msg_i),
      .out_valid_o(b_valid_o),
      .out_ready_i(b_ready_i),
      .out_data_o(b_msg_o),
      .count_o(fifo_count)
  );

  assign ack_bit = client_mask_t'(1) << ack_client_i;
  assign ack_expected = ack_valid_i && ((expected_q[ack_mshr_i] & ack_bit) != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expected_q <= '0;
      done_q <= '0;
    end else begin
      done_q <= '0;
      if (start_valid_i) expected_q[start_mshr_i] <= start_msg_i.targets;
      if (ack_expected) begin
        expected_q[ack_mshr_i] <= expected_q[ack_mshr_i] & ~ack_bit;
        if ((expected_q[ack_mshr_i] & ~ack_bit) == '0) done_q[ack_mshr_i] <= 1'b1;
      end
    end
  end

  assign done_o = done_q;
  assign err_valid_o = ack_valid_i && !ack_expected;
  assign err_client_o = ack_client_i;

  // The queue depth covers every MSHR; a full queue would be a sequencing fault
  logic unused_fifo;
  assign unused_fifo = ^{fifo_in_ready, fifo_count};

endmodule
