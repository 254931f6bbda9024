// Bound checker for each pyl2_bank's D slots: a slot's header held until done, beats
// valid in order, done only with the last beat, every grant offered only with its
// grant-ack entry live for that client, and ReleaseAcks in Release order per client.

module pyl2_bank_d_sva
  import pyl2_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input bank_t bank_id,

    input logic   [DSLOTS-1:0]            slot_valid,
    input d_hdr_t [DSLOTS-1:0]            slot_hdr,
    input logic   [DSLOTS-1:0][BEATS-1:0] slot_beat_valid,
    input logic   [DSLOTS-1:0]            slot_done,

    input logic        [GACK_ENTRIES-1:0] gack_live,
    input gack_entry_t [GACK_ENTRIES-1:0] gack_entry,

    // Releases arriving (C ingress) and ReleaseAcks opened in the pipe pool (S2)
    input logic                     c_valid,
    input logic                     c_ready,
    input logic                     c_last,
    input c_hdr_t                   c_hdr,
    input logic                     ack_open,
    input d_hdr_t                   ack_open_hdr,
    input pyl2_pipe_pkg::dpool_id_t ack_open_slot,
    input line_t                    ack_open_line
);
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // ReleaseAcks of one bank leave for a client in the order of its Releases (the
  // client matches them by order: C has no source). Per client, the lines of its
  // Releases in arrival order; a ReleaseAck's done must be for the oldest.
  // ---------------------------------------------------------------------------
  localparam int unsigned REL_DEPTH = 16;  // C ingress, S0..S2 and the D pool hold fewer
  localparam int unsigned REL_PTR_W = $clog2(REL_DEPTH);

  line_t [CLIENTS-1:0][REL_DEPTH-1:0] rel_line;
  logic [CLIENTS-1:0][REL_PTR_W-1:0] rel_head;
  logic [CLIENTS-1:0][REL_PTR_W:0] rel_count;
  line_t [DPOOL-1:0] ack_line;
  logic rel_in;
  logic [CLIENTS-1:0] ack_out;
  logic [CLIENTS-1:0] ack_out_ok;
  logic [CLIENTS-1:0] ack_out_twice;

  assign rel_in = c_valid && c_ready && c_last &&
      ((c_hdr.opcode == C_RELEASE) || (c_hdr.opcode == C_RELEASE_DATA));

  always_comb begin
    ack_out = '0;
    ack_out_ok = '0;
    ack_out_twice = '0;
    for (int s = 0; s < DPOOL; s++) begin
      if (slot_done[s] && (slot_hdr[s].opcode == D_RELEASE_ACK)) begin
        ack_out_twice[slot_hdr[s].client] = ack_out[slot_hdr[s].client];
        ack_out[slot_hdr[s].client] = 1'b1;
        ack_out_ok[slot_hdr[s].client] = (rel_count[slot_hdr[s].client] != '0) &&
            (rel_line[slot_hdr[s].client][rel_head[slot_hdr[s].client]] == ack_line[s]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rel_head  <= '0;
      rel_count <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        logic push;
        push = rel_in && (c_hdr.client == client_t'(c));
        if (push) begin
          rel_line[c][REL_PTR_W'(rel_head[c]+rel_count[c])] <= c_hdr.line;
        end
        if (ack_out[c]) rel_head[c] <= rel_head[c] + 1'b1;
        rel_count[c] <= rel_count[c] + (REL_PTR_W + 1)'(push) - (REL_PTR_W + 1)'(ack_out[c]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ack_open && (ack_open_hdr.opcode == D_RELEASE_ACK))
      ack_line[ack_open_slot] <= ack_open_line;
  end

  release_acks_in_release_order :
  assert property ((ack_out & ~ack_out_ok) == '0)
  else
    $error(
        "bank %0d: ReleaseAck out of Release order for clients %b", bank_id, ack_out & ~ack_out_ok
    );
  one_release_ack_per_client_at_a_time :
  assert property (ack_out_twice == '0);
  release_order_no_overflow :
  assert property (rel_in |-> rel_count[c_hdr.client] < (REL_PTR_W + 1)'(REL_DEPTH));

  for (genvar s = 0; s < DSLOTS; s++) begin : g_slot
    gack_id_t entry;
    logic grant;
    logic [BEATS-1:0] beats;

    assign entry = slot_hdr[s].sink[GACK_ID_W-1:0];
    assign grant = slot_valid[s] && !slot_hdr[s].denied &&
        ((slot_hdr[s].opcode == D_GRANT_DATA) || (slot_hdr[s].opcode == D_GRANT));
    assign beats = slot_beat_valid[s];

    slot_held_until_done :
    assert property (slot_valid[s] && !slot_done[s] |=> slot_valid[s] && $stable(slot_hdr[s]));
    beats_valid_in_order :
    assert property (slot_valid[s] |-> ((beats & (beats + 1'b1)) == '0));
    done_only_when_valid :
    assert property (slot_done[s] |-> slot_valid[s] && beats[d_beats(slot_hdr[s].opcode)-1]);

    grant_holds_its_entry :
    assert property (grant |-> gack_live[entry] && (gack_entry[entry].client == slot_hdr[s].client))
    else
      $error(
          "bank %0d slot %0d: grant with sink entry %0d not live for client %0d",
          bank_id,
          s,
          entry,
          slot_hdr[s].client
      );

    if (BANK_BITS > 0) begin : g_sink_bank
      grant_sink_names_bank :
      assert property (grant || (slot_valid[s] && (slot_hdr[s].opcode == D_RELEASE_ACK)) |->
                       slot_hdr[s].sink[SINK_W-1:GACK_ID_W] == bank_id[BANK_BITS-1:0]);
    end
  end

endmodule

bind pyl2_bank pyl2_bank_d_sva u_bank_d_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .bank_id(bank_id_i),
    .slot_valid(d_out.valid),
    .slot_hdr(d_out.hdr),
    .slot_beat_valid(d_out.beat_valid),
    .slot_done(d_out.done),
    .gack_live(u_mshr.gack_live),
    .gack_entry(u_mshr.gack_entry),
    .c_valid(c_in.valid),
    .c_ready(c_in.ready),
    .c_last(c_in.last),
    .c_hdr(c_in.hdr),
    .ack_open(u_pipe.dslot_open),
    .ack_open_hdr(u_pipe.dslot_hdr),
    .ack_open_slot(u_pipe.op_s2.dslot),
    .ack_open_line(u_pipe.op_s2.line)
);
