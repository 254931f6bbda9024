// Proof-only wrapper of pyl2_pipe_s0_arb for equivalence checks: the A candidates as flat
// ports. alloc_req_o is left open: it is read only with alloc_valid_o, where it equals op_o.req.

module pyl2_s0_arb_eqy
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input  logic    c_valid_i,
    input  c_hdr_t  c_hdr_i,
    input  cin_id_t c_id_i,
    input  logic    c_data_i,
    output logic    c_take_o,

    input  logic     work_valid_i,
    input  work_t    work_i,
    output logic     work_ready_o,
    input  logic     fill_hold_i,
    input  logic     victim_dirty_i,
    input  logic     hand_back_i,
    input  logic     can_alloc_i,
    input  logic     can_alloc_pf_i,
    input  mshr_id_t alloc_id_i,
    output logic     alloc_valid_o,

    input  logic [ACAND-1:0] acand_valid_i,
    input  req_t [ACAND-1:0] acand_req_i,
    output logic [ACAND-1:0] acand_take_o,
    input  logic             cmo_valid_i,
    input  req_t             cmo_req_i,
    output logic             cmo_take_o,

    input  logic pf_valid_i,
    input  req_t pf_req_i,
    output logic pf_take_o,

    input  logic       scrub_valid_i,
    input  logic       scrub_due_i,
    input  scrub_pos_t scrub_pos_i,
    output logic       scrub_take_o,

    input  logic      dslot_avail_i,
    input  dpool_id_t dslot_id_i,
    output logic      dslot_book_o,

    input logic s3_wr_valid_i,
    input set_t s3_wr_set_i,

    input logic                 unbook_i,
    input logic                 unbook_rmw_i,
    input logic                 unbook_line_rmw_i,
    input logic [SUBBANK_W-1:0] unbook_subbank_i,

    output op_t  op_o,
    output logic tag_rd_valid_o,
    output set_t tag_rd_set_o
);
  pyl2_acand_if acand ();

  assign acand.valid = acand_valid_i;
  assign acand.req = acand_req_i;
  assign acand_take_o = acand.take;

  pyl2_pipe_s0_arb u_s0 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_done_i(init_done_i),
      .c_valid_i(c_valid_i),
      .c_hdr_i(c_hdr_i),
      .c_id_i(c_id_i),
      .c_data_i(c_data_i),
      .c_take_o(c_take_o),
      .work_valid_i(work_valid_i),
      .work_i(work_i),
      .work_ready_o(work_ready_o),
      .fill_hold_i(fill_hold_i),
      .victim_dirty_i(victim_dirty_i),
      .hand_back_i(hand_back_i),
      .can_alloc_i(can_alloc_i),
      .can_alloc_pf_i(can_alloc_pf_i),
      .alloc_id_i(alloc_id_i),
      .alloc_valid_o(alloc_valid_o),
      .acand(acand),
      .cmo_valid_i(cmo_valid_i),
      .cmo_req_i(cmo_req_i),
      .cmo_take_o(cmo_take_o),
      .pf_valid_i(pf_valid_i),
      .pf_req_i(pf_req_i),
      .pf_take_o(pf_take_o),
      .scrub_valid_i(scrub_valid_i),
      .scrub_due_i(scrub_due_i),
      .scrub_pos_i(scrub_pos_i),
      .scrub_take_o(scrub_take_o),
      .dslot_avail_i(dslot_avail_i),
      .dslot_id_i(dslot_id_i),
      .dslot_book_o(dslot_book_o),
      .s3_wr_valid_i(s3_wr_valid_i),
      .s3_wr_set_i(s3_wr_set_i),
      .unbook_i(unbook_i),
      .unbook_rmw_i(unbook_rmw_i),
      .unbook_line_rmw_i(unbook_line_rmw_i),
      .unbook_subbank_i(unbook_subbank_i),
      .op_o(op_o),
      .tag_rd_valid_o(tag_rd_valid_o),
      .tag_rd_set_o(tag_rd_set_o)
  );

endmodule
