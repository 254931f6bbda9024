// Bound checker for pyl2_bank, simulation side of the formal port properties: every accepted A
// gets one D within a bound (20,000 cycles), Releases are acknowledged within it, a grant of E or
// M finds no other holder, and the directory (rows as written) or a live fill entry's image
// names every holder (holders tracked from grants, probe answers and releases).

module pyl2_bank_progress_sva
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [ACAND-1:0] a_take,
    input req_t [ACAND-1:0] a_req,

    input logic   c_valid,
    input logic   c_ready,
    input logic   c_last,
    input c_hdr_t c_hdr,

    input logic   b_valid,
    input logic   b_ready,
    input b_msg_t b_msg,

    input logic   [DSLOTS-1:0] d_done,
    input d_hdr_t [DSLOTS-1:0] d_hdr,

    input bank_t                  bank_id,
    input logic                   dir_wr_valid,
    input set_t                   dir_wr_set,
    input tag_row_t               dir_wr_row,
    input logic       [FILLQ-1:0] fill_live,
    input line_t      [FILLQ-1:0] fill_line,
    input dir_entry_t [FILLQ-1:0] fill_dir
);
  localparam int unsigned SOURCES = 1 << SOURCE_BITS;
  localparam int unsigned AGE_W = 16;

  // a hang bound, ten times the min build's worst-wait target (which bench_worst_wait measures):
  // hot-line and one-set tests of larger builds wait past 2,000 by design; +sva_done_bound=N
  // sets another (selftest)
  int unsigned done_bound;
  initial if (!$value$plusargs("sva_done_bound=%d", done_bound)) done_bound = 20000;
  // +sva_incl_no_fill: leave the fill entries out of inclusion (selftest: the check must fire)
  bit incl_no_fill;
  initial incl_no_fill = $test$plusargs("sva_incl_no_fill");

  logic [CLIENTS-1:0][SOURCES-1:0] pending_q;
  logic [CLIENTS-1:0][SOURCES-1:0][AGE_W-1:0] age_q;
  line_t [CLIENTS-1:0][SOURCES-1:0] line_q;
  logic [CLIENTS-1:0][AGE_W-1:0] releases_q;  // Releases taken, not yet acknowledged
  logic [CLIENTS-1:0][AGE_W-1:0] release_wait_q;  // cycles since the last ReleaseAck

  client_mask_t holders[line_t];
  b_opcode_e last_probe[CLIENTS][line_t];

  logic late_q;
  logic unexpected_q;
  logic second_writer_q;
  logic not_included_q;

  // directory rows as written (reset clears the array); fill entries a cycle ago
  tag_row_t dir_rows[SETS];
  logic [FILLQ-1:0] fill_live_q;
  line_t [FILLQ-1:0] fill_line_q;

  // clients of `mask` not named for `line` by the directory row or a live fill entry's image
  function automatic client_mask_t uncovered(input line_t line, input client_mask_t mask,
                                             input tag_row_t row);
    client_mask_t named = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (row.ways[w].state != L2_INVALID && row.ways[w].tag == tag_of(line))
        named = named | row.ways[w].sharers;
    end
    for (int f = 0; f < FILLQ; f++) begin
      if (fill_live[f] && fill_line[f] == line && !incl_no_fill) named = named | fill_dir[f].sharers;
    end
    return mask & ~named;
  endfunction

  function automatic client_mask_t bit_of(input int unsigned client);
    return client_mask_t'(1) << client;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
      age_q <= '0;
      for (int c = 0; c < CLIENTS; c++) line_q[c] <= '0;  // per client: under the replication limit
      releases_q <= '0;
      release_wait_q <= '0;
      late_q <= 1'b0;
      unexpected_q <= 1'b0;
      second_writer_q <= 1'b0;
      not_included_q <= 1'b0;
      for (int t = 0; t < SETS; t++) dir_rows[t] = '0;
      fill_live_q <= '0;
      holders.delete();
      for (int c = 0; c < CLIENTS; c++) last_probe[c].delete();
    end else begin
      automatic logic late = 1'b0;
      automatic logic unexpected = 1'b0;
      automatic logic second_writer = 1'b0;
      automatic logic [CLIENTS-1:0] release_added = '0;
      automatic logic [CLIENTS-1:0] release_acked = '0;
      for (int c = 0; c < CLIENTS; c++) begin
        for (int s = 0; s < SOURCES; s++) begin
          if (pending_q[c][s]) age_q[c][s] <= age_q[c][s] + 1'b1;
          if (pending_q[c][s] && 32'(age_q[c][s]) >= done_bound) late = 1'b1;
        end
        release_wait_q[c] <= (releases_q[c] != '0) ? release_wait_q[c] + 1'b1 : '0;
        if (releases_q[c] != '0 && 32'(release_wait_q[c]) >= done_bound) late = 1'b1;
      end

      for (int i = 0; i < CLIENTS; i++) begin
        if (a_take[i]) begin
          pending_q[i][a_req[i].source] <= 1'b1;
          age_q[i][a_req[i].source] <= '0;
          line_q[i][a_req[i].source] <= a_req[i].line;
        end
      end

      if (b_valid && b_ready) begin
        for (int c = 0; c < CLIENTS; c++)
        if (b_msg.targets[c]) last_probe[c][b_msg.line] = b_msg.opcode;
      end

      // C taken at its last beat: probe answers and releases give lines up
      if (c_valid && c_ready && c_last) begin
        automatic int c = int'(c_hdr.client);
        automatic line_t l = c_hdr.line;
        automatic logic gives_up;
        if (c_hdr.opcode == C_RELEASE || c_hdr.opcode == C_RELEASE_DATA) begin
          gives_up = 1'b1;
          release_added[c] = 1'b1;
        end else begin
          automatic b_opcode_e op = last_probe[c].exists(l) ? last_probe[c][l] : B_PROBE_I;
          gives_up = (op == B_PROBE_I) || (c_hdr.param == MESI_I);  // ProbeS leaves a sharer
        end
        if (gives_up && holders.exists(l)) holders[l] = holders[l] & ~bit_of(c);
      end

      // D done: answers a pending A or Release; a grant of E or M finds no other holder
      for (int s = 0; s < DSLOTS; s++) begin
        if (d_done[s]) begin
          automatic d_hdr_t h = d_hdr[s];
          automatic int c = int'(h.client);
          if (h.opcode == D_RELEASE_ACK) begin
            if (releases_q[c] == '0) unexpected = 1'b1;
            else release_acked[c] = 1'b1;
            release_wait_q[c] <= '0;
          end else begin
            automatic line_t l = line_q[c][h.source];
            if (!pending_q[c][h.source]) unexpected = 1'b1;
            pending_q[c][h.source] <= 1'b0;
            if ((h.opcode == D_GRANT_DATA || h.opcode == D_GRANT) && !h.denied) begin
              automatic client_mask_t others = holders.exists(l) ? (holders[l] & ~bit_of(c)) : '0;
              if ((h.param == MESI_E || h.param == MESI_M) && others != '0) second_writer = 1'b1;
              holders[l] = (holders.exists(l) ? holders[l] : '0) | bit_of(c);
            end
          end
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        releases_q[c] <= releases_q[c] + AGE_W'(release_added[c]) - AGE_W'(release_acked[c]);
      end
      // inclusion, checked where it can first break: a row write that drops sharers (against
      // the row after it), a grant done, and a fill entry freeing
      begin
        automatic logic not_included = 1'b0;
        if (dir_wr_valid) begin
          automatic tag_row_t old_row = dir_rows[dir_wr_set];
          dir_rows[dir_wr_set] = dir_wr_row;
          for (int w = 0; w < WAYS; w++) begin
            if (old_row.ways[w].state != L2_INVALID) begin
              automatic line_t l = line_of_tag(bank_id, old_row.ways[w].tag, dir_wr_set);
              if (holders.exists(l) && uncovered(l, holders[l], dir_wr_row) != '0)
                not_included = 1'b1;
            end
          end
        end
        for (int s = 0; s < DSLOTS; s++) begin
          if (d_done[s] && (d_hdr[s].opcode == D_GRANT_DATA || d_hdr[s].opcode == D_GRANT) &&
              !d_hdr[s].denied) begin
            automatic line_t l = line_q[int'(d_hdr[s].client)][d_hdr[s].source];
            if (uncovered(l, bit_of(int'(d_hdr[s].client)), dir_rows[set_of(l)]) != '0)
              not_included = 1'b1;
          end
        end
        for (int f = 0; f < FILLQ; f++) begin
          if (fill_live_q[f] && !fill_live[f]) begin
            automatic line_t l = fill_line_q[f];
            if (holders.exists(l) && uncovered(l, holders[l], dir_rows[set_of(l)]) != '0)
              not_included = 1'b1;
          end
        end
        not_included_q <= not_included;
      end
      fill_live_q <= fill_live;
      fill_line_q <= fill_line;

      late_q <= late;
      unexpected_q <= unexpected;
      second_writer_q <= second_writer;
    end
  end

  acquire_done_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !late_q);
  d_answers_an_outstanding_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !unexpected_q);
  single_writer_at_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !second_writer_q);
  directory_includes_holders :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !not_included_q);

endmodule

bind pyl2_bank pyl2_bank_progress_sva u_bank_progress_sva (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .a_take (acand.take),
    .a_req  (acand.req),
    .c_valid(c_in.valid),
    .c_ready(c_in.ready),
    .c_last (c_in.last),
    .c_hdr  (c_in.hdr),
    .b_valid(b_out.valid),
    .b_ready(b_out.ready),
    .b_msg  (b_out.msg),
    .d_done (d_out.done),
    .d_hdr  (d_out.hdr),
    .bank_id(bank_id_i),
    .dir_wr_valid(tagdir_bus.wr_valid),
    .dir_wr_set(tagdir_bus.wr_set),
    .dir_wr_row(tagdir_bus.wr_row),
    .fill_live(u_mshr.fill_live),
    .fill_line(u_mshr.fill_line),
    .fill_dir(u_mshr.fill_dir)
);
