// Bank D pool: DPOOL whole D messages. A slot is booked at S0, opened with its
// header at S2 (or released if unused), filled beat by beat from S5 and freed
// by the fabric's done pulse. A slot is offered once its header and beat 0 are in.

module pyl2_pipe_dpool
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    pyl2_dslot_if.bank d_out,

    // S0 booking
    output logic      avail_o,
    output dpool_id_t book_id_o,
    input  logic      book_i,

    // S2: header of a used slot, or release of an unused one
    input logic      open_i,
    input dpool_id_t open_id_i,
    input d_hdr_t    open_hdr_i,
    input logic      open_dataless_i,  // beat 0 carries no data: offer at once
    input logic      release_i,
    input dpool_id_t release_id_i,

    // S5: data beats
    input logic       beat_i,
    input dpool_id_t  beat_id_i,
    input beat_t      beat_idx_i,
    input beat_data_t beat_data_i,
    input logic       beat_corrupt_i,

    output logic [DPOOL-1:0] booked_o  // slots not free (checker)
);
  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_BOOKED,
    SLOT_OPEN
  } slot_state_e;

  slot_state_e [DPOOL-1:0] state;
  d_hdr_t [DPOOL-1:0] hdr;
  logic [DPOOL-1:0][BEATS-1:0] beat_valid;
  beat_data_t [DPOOL-1:0][BEATS-1:0] data;
  logic [DPOOL-1:0][BEATS-1:0] corrupt;

  always_comb begin
    avail_o   = 1'b0;
    book_id_o = '0;
    for (int i = DPOOL - 1; i >= 0; i--) begin
      booked_o[i] = (state[i] != SLOT_FREE);
      if (state[i] == SLOT_FREE) begin
        avail_o   = 1'b1;
        book_id_o = dpool_id_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < DPOOL; i++) begin
        state[i] <= SLOT_FREE;
        beat_valid[i] <= '0;
      end
    end else begin
      for (int i = 0; i < DPOOL; i++) begin
        if (d_out.done[i]) begin
          state[i] <= SLOT_FREE;
          beat_valid[i] <= '0;
        end
      end
      if (book_i) state[book_id_o] <= SLOT_BOOKED;
      if (release_i) state[release_id_i] <= SLOT_FREE;
      if (open_i) begin
        state[open_id_i] <= SLOT_OPEN;
        if (open_dataless_i) beat_valid[open_id_i][0] <= 1'b1;
      end
      if (beat_i) beat_valid[beat_id_i][beat_idx_i] <= 1'b1;
    end
  end

  // Payload needs no reset: offered only under beat_valid
  always_ff @(posedge clk_i) begin
    if (open_i) begin
      hdr[open_id_i] <= open_hdr_i;
      if (open_dataless_i) begin
        data[open_id_i][0] <= '0;
        corrupt[open_id_i][0] <= 1'b0;
      end
    end
    if (beat_i) begin
      data[beat_id_i][beat_idx_i] <= beat_data_i;
      corrupt[beat_id_i][beat_idx_i] <= beat_corrupt_i;
    end
  end

  for (genvar i = 0; i < DPOOL; i++) begin : g_out
    assign d_out.valid[i] = (state[i] == SLOT_OPEN) && beat_valid[i][0];
  end
  assign d_out.hdr = hdr;
  assign d_out.beat_valid = beat_valid;
  assign d_out.data = data;
  assign d_out.corrupt = corrupt;

endmodule
