// Formal harness for single writer in the directory: the S2 decision of the pipe with every
// input free. Each row it writes, and each grant it opens, is checked against the row it read;
// each miss's way, and each way a hit comes to hold, against the ways the cam found claimed.

module pyl2_formal_dir
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
(
    input logic                                clk_i,
    input bank_t                               bank_id,
    input logic        [CLIENTS-1:0][WAYS-1:0] part_mask,
    input op_t                                 op,
    input tag_row_t                            row,
    input way_mask_t                           parity_err,
    input cam_result_t                         cam,
    input ahead_lock_t [        1:0]           ahead,
    input logic                                gack_avail,
    input gack_id_t                            gack_id,
    input logic                                merge_join_ok,
    input logic                                merge_adopt_ok
);
  ahead_lock_t ahead_stages[2];
  assign ahead_stages[0] = ahead[0];
  assign ahead_stages[1] = ahead[1];

  logic        row_wr;
  tag_row_t    row_new;
  logic        dslot_open;
  d_hdr_t      dslot_hdr;
  logic        out_valid;
  outcome_t    outcome;
  logic        gack_take;
  gack_entry_t gack_entry;
  ahead_lock_t lock;

  pyl2_pipe_decide u_decide (
      .bank_id_i(bank_id),
      .part_mask_i(part_mask),
      .op_i(op),
      .row_i(row),
      .parity_err_i(parity_err),
      .cam_i(cam),
      .ahead_i(ahead_stages),
      .gack_avail_i(gack_avail),
      .gack_id_i(gack_id),
      .join_ok_i(merge_join_ok),
      .adopt_ok_i(merge_adopt_ok),
      .row_wr_o(row_wr),
      .row_o(row_new),
      .out_valid_o(out_valid),
      .outcome_o(outcome),
      .gack_take_o(gack_take),
      .gack_entry_o(gack_entry),
      .late_o(),
      .dslot_open_o(dslot_open),
      .dslot_hdr_o(dslot_hdr),
      .dslot_dataless_o(),
      .dslot_release_o(),
      .burst_o(),
      .unbook_o(),
      .unbook_rmw_o(),
      .unbook_line_rmw_o(),
      .cin_free_o(),
      .hit_o(),
      .miss_dirty_o(),
      .c_dirty_mshr_o(),
      .scrub_retry_o(),
      .scrub_issue_o(),
      .cmo_err_o(),
      .cmo_row_ways_o(),
      .lock_o(lock),
      .err_o(),
      .evt_o()
  );

  // an owned line has exactly one sharer
  function automatic logic entry_single_writer(input dir_entry_t entry);
    return (entry.state == L2_INVALID) || !entry.owned ||
        ((entry.sharers != '0) && ((entry.sharers & (entry.sharers - 1'b1)) == '0));
  endfunction

  function automatic logic row_single_writer(input tag_row_t r);
    logic ok = 1'b1;
    for (int w = 0; w < WAYS; w++) ok &= entry_single_writer(r.ways[w]);
    return ok;
  endfunction

  // the line's entry in the row read, and its sharers other than the requester
  client_mask_t line_sharers;
  client_mask_t requester_bit;
  always_comb begin
    line_sharers = '0;
    for (int w = 0; w < WAYS; w++) begin
      if ((row.ways[w].state != L2_INVALID) && (row.ways[w].tag == tag_of(op.line)))
        line_sharers |= row.ways[w].sharers;
    end
    requester_bit = client_mask_t'(1) << op.req.client;
  end

  // an acquire or atomic that comes to hold a way of its hit: probe (an atomic's recall), retry,
  // or a grant from the pipe (the grant-ack entry holds it)
  logic hit_holds;
  way_t hit_held_way;
  assign hit_holds = op.valid && ((op.kind == OPK_ACQUIRE) || (op.kind == OPK_ATOMIC)) &&
      ((out_valid && ((outcome.kind == OUT_PROBE) || (outcome.kind == OUT_RETRY))) || gack_take);
  assign hit_held_way = gack_take ? gack_entry.way : outcome.way;

  logic exclusive_grant;
  assign exclusive_grant = dslot_open && ((dslot_hdr.opcode == D_GRANT) ||
      (dslot_hdr.opcode == D_GRANT_DATA)) && ((dslot_hdr.param == MESI_E) ||
      (dslot_hdr.param == MESI_M));

  always_comb begin
    // the row read keeps the rule (every write below keeps it; reset clears every row), and
    // a FILL pass's entry is built with at most one sharer (pyl2_fillq dir_o)
    assume (row_single_writer(row));
    assume (entry_single_writer(op.work.fill_dir));
    if (row_wr) dir_write_single_writer : assert (row_single_writer(row_new));
    // E or M goes only to a requester no other client shares the line with
    if (exclusive_grant)
      grant_exclusive_to_sole_holder : assert ((line_sharers & ~requester_bit) == '0);
    // a miss that takes a way (not a DMA read) takes none the cam found claimed ahead of it
    if (out_valid && (outcome.kind == OUT_MISS) && lock.way_valid)
      miss_way_not_claimed : assert (!cam.claimed_ways[outcome.way]);
    // an acquire or atomic hit holds its way after S2 only where the cam found no claim
    if (hit_holds) hit_way_not_claimed : assert (!cam.claimed_ways[hit_held_way]);
  end

  // reachability: an exclusive grant, and a write of an owned line
  logic owned_write;
  always_comb begin
    owned_write = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (row_wr && (row_new.ways[w].state != L2_INVALID) && row_new.ways[w].owned)
        owned_write = 1'b1;
    end
    cover_exclusive_grant : cover (exclusive_grant);
    cover_owned_write : cover (owned_write);
    cover_miss_beside_claim :
    cover (out_valid && (outcome.kind == OUT_MISS) && lock.way_valid && (cam.claimed_ways != '0));
    cover_hit_parks_on_claim :
    cover (out_valid && (outcome.kind == OUT_PARK_SET) && (outcome.claim_ways == '0));
  end

  logic unused_clk;
  assign unused_clk = clk_i;

endmodule
