// C ingress buffer: CINGRESS whole messages per bank. S0 sees a message only when
// all of its beats are in; its entry frees after the pipe has read the data beats.

module pyl2_pipe_cin
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    pyl2_c_if.bank c_in,

    // Oldest complete message, for S0
    output logic    head_valid_o,
    output c_hdr_t  head_hdr_o,
    output cin_id_t head_id_o,
    output logic    head_data_o,  // carries BEATS data beats
    input  logic    take_i,

    // Entry release once its beats were read (dataless messages free on take)
    input logic    free_i,
    input cin_id_t free_id_i,

    // Beat read for the data requests of the op holding an entry
    input  cin_id_t    rd_id_i,
    input  beat_t      rd_beat_i,
    output beat_data_t rd_data_o,
    output logic       rd_corrupt_o
);
  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_FILL,
    ENTRY_READY,  // complete, in the order queue
    ENTRY_DRAIN   // taken by S0, data still to be read
  } entry_state_e;

  entry_state_e [CINGRESS-1:0] state;
  c_hdr_t [CINGRESS-1:0] hdr;
  beat_data_t [CINGRESS-1:0][BEATS-1:0] data;
  logic [CINGRESS-1:0][BEATS-1:0] corrupt;

  logic filling;  // a message is partly in
  cin_id_t fill_id;
  beat_t fill_beat;

  logic [CINGRESS-1:0] free_vec;
  cin_id_t free_pick;
  logic any_free;
  logic beat_in;
  logic msg_done;
  cin_id_t write_id;

  // Arrival order of complete messages
  logic order_valid;
  logic order_ready;
  cin_id_t order_head;
  logic [$clog2(CINGRESS+1)-1:0] order_count;

  always_comb begin
    free_pick = '0;
    for (int i = CINGRESS - 1; i >= 0; i--) begin
      free_vec[i] = (state[i] == ENTRY_FREE);
      if (free_vec[i]) free_pick = cin_id_t'(i);
    end
  end
  assign any_free = |free_vec;

  assign c_in.ready = filling || any_free;
  assign beat_in = c_in.valid && c_in.ready;
  assign write_id = filling ? fill_id : free_pick;
  assign msg_done = beat_in && c_in.last;

  pyl2_fifo #(
      .T(cin_id_t),
      .DEPTH(CINGRESS)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(msg_done),
      .in_ready_o(order_ready),
      .in_data_i(write_id),
      .out_valid_o(order_valid),
      .out_ready_i(take_i),
      .out_data_o(order_head),
      .count_o(order_count)
  );

  assign head_valid_o = order_valid;
  assign head_id_o = order_head;
  assign head_hdr_o = hdr[order_head];
  assign head_data_o = (hdr[order_head].opcode == C_PROBE_ACK_DATA) ||
      (hdr[order_head].opcode == C_RELEASE_DATA);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      filling   <= 1'b0;
      fill_id   <= '0;
      fill_beat <= '0;
      for (int i = 0; i < CINGRESS; i++) state[i] <= ENTRY_FREE;
    end else begin
      if (beat_in) begin
        if (c_in.last) begin
          filling <= 1'b0;
          fill_beat <= '0;
          state[write_id] <= ENTRY_READY;
        end else begin
          filling <= 1'b1;
          fill_id <= write_id;
          fill_beat <= fill_beat + 1'b1;
          state[write_id] <= ENTRY_FILL;
        end
      end
      if (take_i) begin
        state[order_head] <= head_data_o ? ENTRY_DRAIN : ENTRY_FREE;
      end
      if (free_i) state[free_id_i] <= ENTRY_FREE;
    end
  end

  // Payload needs no reset: read only where state says it was written
  always_ff @(posedge clk_i) begin
    if (beat_in) begin
      if (!filling) hdr[write_id] <= c_in.hdr;
      data[write_id][fill_beat] <= c_in.data;
      corrupt[write_id][fill_beat] <= c_in.corrupt;
    end
  end

  assign rd_data_o = data[rd_id_i][rd_beat_i];
  assign rd_corrupt_o = corrupt[rd_id_i][rd_beat_i];

  // order_ready is always high: an entry was free to take the message
  logic unused_order;
  assign unused_order = order_ready ^ (|order_count);

endmodule
