// Bound checker for pyl2_pipe, simulation side of the directory single-writer proof: the row
// S2 reads and every row it writes keep one sharer on an owned line; E or M only to a sole holder.

module pyl2_decide_sva
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input op_t       op,
    input tag_row_t  row,
    input way_mask_t parity_err,
    input logic      row_wr,
    input tag_row_t  row_new,
    input logic      dslot_open,
    input d_hdr_t    dslot_hdr
);
  function automatic logic row_single_writer(input tag_row_t r);
    logic ok = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if ((r.ways[w].state != L2_INVALID) && r.ways[w].owned && !$onehot(r.ways[w].sharers))
        ok = 1'b0;
    end
    return ok;
  endfunction

  client_mask_t line_sharers;
  client_mask_t requester_bit;
  logic exclusive_grant;
  logic checked;
  always_comb begin
    line_sharers = '0;
    for (int w = 0; w < WAYS; w++) begin
      if ((row.ways[w].state != L2_INVALID) && (row.ways[w].tag == tag_of(op.line)))
        line_sharers |= row.ways[w].sharers;
    end
    requester_bit = client_mask_t'(1) << op.req.client;
    exclusive_grant = dslot_open && ((dslot_hdr.opcode == D_GRANT) ||
        (dslot_hdr.opcode == D_GRANT_DATA)) && ((dslot_hdr.param == MESI_E) ||
        (dslot_hdr.param == MESI_M));
    checked = op.valid && (parity_err == '0);  // a parity error leaves the row as it is
  end

  dir_read_single_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checked |-> row_single_writer(row));
  dir_write_single_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checked && row_wr |-> row_single_writer(
      row_new
  ));
  grant_exclusive_to_sole_holder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked && exclusive_grant |-> ((line_sharers & ~requester_bit) == '0));

endmodule

bind pyl2_pipe pyl2_decide_sva u_decide_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .op(op_s2),
    .row(row_s2),
    .parity_err(parity_s2),
    .row_wr(row_wr),
    .row_new(row_new),
    .dslot_open(dslot_open),
    .dslot_hdr(dslot_hdr)
);
