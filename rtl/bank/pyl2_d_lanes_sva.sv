// Bound checker for pyl2_d_lanes: one beat per lane and per client a cycle, only
// to a client that asked, from a written beat of a slot addressed to it; each
// slot's beats sent once and in order, a client's message whole before its next;
// each lane reads the (slot, beat) it was granted.

module pyl2_d_lanes_sva
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   [DSLOTS-1:0]            slot_valid,
    input d_hdr_t [DSLOTS-1:0]            slot_hdr,
    input logic   [DSLOTS-1:0][BEATS-1:0] slot_beat_valid,
    input logic   [DSLOTS-1:0]            slot_done,

    input logic [CLIENTS-1:0]                        ask,
    input logic [CLIENTS-1:0][DSLOTS-1:0]            oldest,
    input logic [ DLANES-1:0][CLIENTS-1:0]           grant,
    input logic [ DLANES-1:0]                        go,
    input logic [ DLANES-1:0][DSLOTS-1:0]            go_sel,
    input logic [ DLANES-1:0][CLIENT_W-1:0]          go_client,
    input logic [ DLANES-1:0][ DSLOT_W-1:0]          go_slot,
    input beat_t [DLANES-1:0]                        go_beat,
    input logic [ DLANES-1:0]                        go_last
);
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  localparam int unsigned COUNT_W = BEAT_W + 1;

  // Independent beat count per slot and the slot of each client's open message
  logic [DSLOTS-1:0][COUNT_W-1:0] sent_q;
  logic [CLIENTS-1:0] open_q;
  logic [CLIENTS-1:0][DSLOTS-1:0] open_sel_q;
  logic [DSLOTS-1:0] slot_taken_twice;

  always_comb begin
    slot_taken_twice = '0;
    for (int l = 0; l < DLANES; l++) begin
      for (int m = l + 1; m < DLANES; m++) begin
        if (go[l] && go[m]) slot_taken_twice = slot_taken_twice | (go_sel[l] & go_sel[m]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sent_q <= '0;
      open_q <= '0;
      open_sel_q <= '0;
    end else begin
      for (int l = 0; l < DLANES; l++) begin
        if (go[l]) begin
          for (int s = 0; s < DSLOTS; s++) begin
            if (go_sel[l][s]) sent_q[s] <= go_last[l] ? '0 : sent_q[s] + 1'b1;
          end
          open_q[go_client[l]] <= !go_last[l];
          open_sel_q[go_client[l]] <= go_sel[l];
        end
      end
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    oldest_one_hot :
    assert property ($onehot0(oldest[c]));
  end

  for (genvar l = 0; l < DLANES; l++) begin : g_lane
    lane_one_client :
    assert property ($onehot0(grant[l]));
    lane_one_slot :
    assert property (go[l] |-> $onehot(go_sel[l]));
    lane_reads_its_slot :
    assert property (go[l] |-> (int'(go_slot[l]) < DSLOTS) && go_sel[l][go_slot[l]]);
    lane_only_when_asked :
    assert property ((grant[l] & ~ask) == '0);
    for (genvar m = l + 1; m < DLANES; m++) begin : g_other
      lanes_distinct_clients :
      assert property ((grant[l] & grant[m]) == '0);
    end

    for (genvar s = 0; s < DSLOTS; s++) begin : g_slot
      lane_beat_written :
      assert property (go[l] && go_sel[l][s] |->
                       slot_valid[s] && slot_beat_valid[s][go_beat[l]] &&
                       (slot_hdr[s].client == client_t'(go_client[l])));
      lane_beat_in_order :
      assert property (go[l] && go_sel[l][s] |-> (COUNT_W'(go_beat[l]) == sent_q[s]));
      lane_last_by_opcode :
      assert property (go[l] && go_sel[l][s] |->
                       (go_last[l] == (COUNT_W'(go_beat[l]) ==
                                       COUNT_W'(d_beats(slot_hdr[s].opcode) - 1))));
    end

    // A client's open message gets its next beat before any other slot's
    for (genvar c = 0; c < CLIENTS; c++) begin : g_open
      message_whole :
      assert property (go[l] && (go_client[l] == CLIENT_W'(c)) && open_q[c] |->
                       (go_sel[l] == open_sel_q[c]));
    end
  end

  slot_one_lane :
  assert property (slot_taken_twice == '0);
  for (genvar s = 0; s < DSLOTS; s++) begin : g_done
    done_after_every_beat :
    assert property (slot_done[s] |-> slot_valid[s] &&
                     (sent_q[s] == COUNT_W'(d_beats(slot_hdr[s].opcode) - 1)));
  end

endmodule

bind pyl2_d_lanes pyl2_d_lanes_sva u_d_lanes_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .slot_valid(slots.valid),
    .slot_hdr(slots.hdr),
    .slot_beat_valid(slots.beat_valid),
    .slot_done(slots.done),
    .ask(lanes.ask),
    .oldest(oldest),
    .grant(grant),
    .go(go),
    .go_sel(go_sel),
    .go_client(go_client),
    .go_slot(go_slot),
    .go_beat(go_beat),
    .go_last(go_last)
);
