// A bank's D lane select: its D slots (pipe pool and fill queue) reach the fabric
// through DLANES registered beat lanes. Each asking client is served its next beat
// (message in progress) or beat 0 of its oldest ready slot, round-robin over clients.

module pyl2_d_lanes
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    pyl2_dslot_if.fabric slots,  // SLOTS = DSLOTS
    pyl2_dlane_if.bank   lanes
);
  typedef logic [DSLOT_W-1:0] dslot_id_t;
  typedef logic [CLIENT_W-1:0] client_idx_t;

  // Message in progress per client: its slot and the next beat
  logic        [CLIENTS-1:0]              prog_q;
  dslot_id_t   [CLIENTS-1:0]              prog_slot_q;
  beat_t       [CLIENTS-1:0]              prog_beat_q;

  logic        [ DSLOTS-1:0]              busy;
  logic        [ DSLOTS-1:0]              beat0_valid;
  logic        [CLIENTS-1:0][ DSLOTS-1:0] oldest;
  logic        [CLIENTS-1:0][ DSLOTS-1:0] cand_sel;  // slot each client would take now
  beat_t       [CLIENTS-1:0]              cand_beat;
  logic        [CLIENTS-1:0]              want;  // asked and its beat is written

  logic        [CLIENTS-1:0]              prio_mask_q;  // ones above the last client served
  logic        [ DLANES-1:0][CLIENTS-1:0] grant;
  logic        [ DLANES-1:0]              go;
  client_idx_t [ DLANES-1:0]              go_client;
  logic        [ DLANES-1:0][ DSLOTS-1:0] go_sel;
  dslot_id_t   [ DLANES-1:0]              go_slot;
  beat_t       [ DLANES-1:0]              go_beat;
  d_hdr_t      [ DLANES-1:0]              go_hdr;
  beat_data_t  [ DLANES-1:0]              go_data;
  logic        [ DLANES-1:0]              go_corrupt;
  logic        [ DLANES-1:0]              go_last;

  always_comb begin
    busy = '0;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      if (prog_q[c]) busy[prog_slot_q[c]] = 1'b1;
    end
  end

  for (genvar s = 0; s < DSLOTS; s++) begin : g_beat0
    assign beat0_valid[s] = slots.beat_valid[s][0];
  end

  pyl2_d_order #(
      .SLOTS(DSLOTS)
  ) u_d_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slot_valid_i(slots.valid),
      .slot_hdr_i(slots.hdr),
      .slot_beat0_valid_i(beat0_valid),
      .slot_done_i(slots.done),
      .slot_busy_i(busy),
      .oldest_o(oldest)
  );

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    assign lanes.ready[c] = (oldest[c] != '0);
    always_comb begin
      cand_sel[c] = oldest[c];
      cand_beat[c] = '0;
      want[c] = lanes.ask[c] && (oldest[c] != '0);
      if (prog_q[c]) begin
        cand_sel[c] = DSLOTS'(1) << prog_slot_q[c];
        cand_beat[c] = prog_beat_q[c];
        want[c] = lanes.ask[c] && slots.beat_valid[prog_slot_q[c]][prog_beat_q[c]];
      end
    end
  end

  // Lanes in round-robin order over the wanting clients, all from one rotation
  always_comb begin
    logic [CLIENTS-1:0] left;
    logic [CLIENTS-1:0] masked;
    left = want;
    for (int unsigned l = 0; l < DLANES; l++) begin
      masked = left & prio_mask_q;
      grant[l] = (masked != '0) ? (masked & (~masked + 1'b1)) : (left & (~left + 1'b1));
      left = left & ~grant[l];
    end
  end

  for (genvar l = 0; l < DLANES; l++) begin : g_lane
    always_comb begin
      go[l] = (grant[l] != '0);
      go_client[l] = '0;
      go_sel[l] = '0;
      go_beat[l] = '0;
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        if (grant[l][c]) begin
          go_client[l] = client_idx_t'(c);
          go_sel[l] = go_sel[l] | cand_sel[c];
          go_beat[l] = go_beat[l] | cand_beat[c];
        end
      end
      go_slot[l] = '0;
      for (int unsigned s = 0; s < DSLOTS; s++) begin
        if (go_sel[l][s]) go_slot[l] = go_slot[l] | dslot_id_t'(s);
      end
      // one read of (slot, beat) per lane; go_sel is one-hot under go
      go_hdr[l] = slots.hdr[go_slot[l]];
      go_data[l] = slots.data[go_slot[l]][go_beat[l]];
      go_corrupt[l] = slots.corrupt[go_slot[l]][go_beat[l]];
      go_last[l] = (go_beat[l] == beat_t'(d_beats(go_hdr[l].opcode) - 1));
    end
  end

  // A slot is done when its last beat leaves on a lane: the client has room for it
  always_comb begin
    slots.done = '0;
    for (int unsigned l = 0; l < DLANES; l++) begin
      if (go[l] && go_last[l]) slots.done = slots.done | go_sel[l];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prog_q <= '0;
      prog_slot_q <= '0;
      prog_beat_q <= '0;
      prio_mask_q <= '1;
    end else begin
      for (int unsigned l = 0; l < DLANES; l++) begin
        if (go[l]) begin
          prog_q[go_client[l]] <= !go_last[l];
          prog_slot_q[go_client[l]] <= go_slot[l];
          prog_beat_q[go_client[l]] <= go_beat[l] + 1'b1;
          // ones strictly above this client; the last lane served is latest in the rotation
          prio_mask_q <= ~((CLIENTS'(1) << go_client[l]) - 1'b1) & ~grant[l];
        end
      end
    end
  end

  // Lane registers; payload read only under valid
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lanes.valid <= '0;
    end else begin
      lanes.valid <= go;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < DLANES; l++) begin
      if (go[l]) begin
        lanes.hdr[l] <= go_hdr[l];
        lanes.data[l] <= go_data[l];
        lanes.corrupt[l] <= go_corrupt[l];
        lanes.last[l] <= go_last[l];
      end
    end
  end

endmodule
