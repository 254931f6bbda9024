// Layout wrapper: pyl2_data with the pipe side of pyl2_data_if as flat ports, so the
// unit can be placed and routed on its own (a top level cannot have interface ports).

module pyl2_data_flat
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                         req_valid_i,
    input  data_op_e                     req_op_i,
    input  set_t                         req_set_i,
    input  way_t                         req_way_i,
    input  beat_t                        req_beat_i,
    input  beat_data_t                   req_wdata_i,
    input  beat_strb_t                   req_wstrb_i,
    input  word_mask_t                   req_wpoison_i,
    input  logic                         req_amo_i,
    input  amo_op_e                      req_amo_op_i,
    input  logic                         req_amo_double_i,
    input  logic       [OFFSET_BITS-1:0] req_amo_offset_i,
    input  logic       [   AMO_BITS-1:0] req_amo_operand_i,
    output logic                         rd_valid_o,
    output beat_data_t                   rd_data_o,
    output word_mask_t                   rd_ce_o,
    output word_mask_t                   rd_ue_o,
    input  logic                         inject_arm_i,
    input  logic                         inject_double_i,
    input  logic                         inject_tag_i,
    output logic                         injected_o
);
  pyl2_data_if data_bus ();

  assign data_bus.req_valid = req_valid_i;
  assign data_bus.req_op = req_op_i;
  assign data_bus.req_set = req_set_i;
  assign data_bus.req_way = req_way_i;
  assign data_bus.req_beat = req_beat_i;
  assign data_bus.req_wdata = req_wdata_i;
  assign data_bus.req_wstrb = req_wstrb_i;
  assign data_bus.req_wpoison = req_wpoison_i;
  assign data_bus.req_amo = req_amo_i;
  assign data_bus.req_amo_op = req_amo_op_i;
  assign data_bus.req_amo_double = req_amo_double_i;
  assign data_bus.req_amo_offset = req_amo_offset_i;
  assign data_bus.req_amo_operand = req_amo_operand_i;
  assign rd_valid_o = data_bus.rd_valid;
  assign rd_data_o = data_bus.rd_data;
  assign rd_ce_o = data_bus.rd_ce;
  assign rd_ue_o = data_bus.rd_ue;

  pyl2_data u_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .data(data_bus),
      .inject_arm_i(inject_arm_i),
      .inject_double_i(inject_double_i),
      .inject_tag_i(inject_tag_i),
      .injected_o(injected_o)
  );
endmodule
