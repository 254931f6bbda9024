// Per-bank D slot order: an age matrix over the bank's slots (order in which each
// slot's message appeared) and, for each client, the oldest of its ready slots.

module pyl2_d_order
  import pyl2_pkg::*;
#(
    parameter int unsigned SLOTS = DSLOTS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   [SLOTS-1:0] slot_valid_i,
    input d_hdr_t [SLOTS-1:0] slot_hdr_i,
    input logic   [SLOTS-1:0] slot_beat0_valid_i,
    input logic   [SLOTS-1:0] slot_done_i,         // last beat taken by its client this cycle
    input logic   [SLOTS-1:0] slot_busy_i,         // being sent or waiting for its done

    output logic [CLIENTS-1:0][SLOTS-1:0] oldest_o  // one-hot per client, or zero
);
  logic [SLOTS-1:0] valid_q;
  logic [SLOTS-1:0] done_q;
  logic [SLOTS-1:0] new_message;
  logic [SLOTS-1:0][SLOTS-1:0] older_q;  // [i][j]: slot i's message is older than slot j's
  logic [SLOTS-1:0][SLOTS-1:0] older;
  logic [CLIENTS-1:0][SLOTS-1:0] ready_slot;

  // A message is new when valid rises, or when a slot stays valid with a new
  // message right after its done.
  assign new_message = slot_valid_i & (~valid_q | done_q);

  // New messages are younger than every existing one; among messages that
  // appear together the lower slot counts as older.
  always_comb begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      for (int unsigned j = 0; j < SLOTS; j++) begin
        if (i == j) older[i][j] = 1'b0;
        else if (new_message[i] && new_message[j]) older[i][j] = (i < j);
        else if (new_message[i]) older[i][j] = 1'b0;
        else if (new_message[j]) older[i][j] = 1'b1;
        else older[i][j] = older_q[i][j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
      done_q  <= '0;
      older_q <= '0;
    end else begin
      valid_q <= slot_valid_i;
      done_q  <= slot_done_i;
      older_q <= older;
    end
  end

  // Slots each client may start now: addressed to it, first beat written, not
  // already in flight
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign ready_slot[c][s] = slot_valid_i[s] && slot_beat0_valid_i[s] && !slot_busy_i[s] &&
          (slot_hdr_i[s].client == client_t'(c));
    end

    // Oldest: no other ready slot of this client is older
    always_comb begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        oldest_o[c][s] = ready_slot[c][s];
        for (int unsigned t = 0; t < SLOTS; t++) begin
          if (ready_slot[c][t] && older[t][s]) oldest_o[c][s] = 1'b0;
        end
      end
    end
  end

endmodule
