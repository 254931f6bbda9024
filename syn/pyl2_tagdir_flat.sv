// Layout wrapper: pyl2_tagdir with the pipe side of pyl2_tagdir_if as flat ports, so the
// unit can be placed and routed on its own (a top level cannot have interface ports).

module pyl2_tagdir_flat
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic      rd_valid_i,
    input  set_t      rd_set_i,
    output tag_row_t  rd_row_o,
    output way_mask_t rd_parity_err_o,
    input  logic      wr_valid_i,
    input  set_t      wr_set_i,
    input  tag_row_t  wr_row_i,
    output logic      init_done_o,

    input  logic       inject_arm_i,
    input  logic [3:0] inject_way_i,
    output logic       injected_o
);
  pyl2_tagdir_if tagdir_bus ();

  assign tagdir_bus.rd_valid = rd_valid_i;
  assign tagdir_bus.rd_set = rd_set_i;
  assign rd_row_o = tagdir_bus.rd_row;
  assign rd_parity_err_o = tagdir_bus.rd_parity_err;
  assign tagdir_bus.wr_valid = wr_valid_i;
  assign tagdir_bus.wr_set = wr_set_i;
  assign tagdir_bus.wr_row = wr_row_i;
  assign init_done_o = tagdir_bus.init_done;

  pyl2_tagdir u_tagdir (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tagdir(tagdir_bus),
      .inject_arm_i(inject_arm_i),
      .inject_way_i(inject_way_i),
      .injected_o(injected_o)
  );
endmodule
