// Flat ports onto the pipe side of pyl2_data_if for the lint shell (the op
// enum is reached through the interface port, as tools require).

module pyl2_arrays_lint_data_port
  import pyl2_pkg::*;
(
    input  logic                         req_valid_i,
    input  logic       [            1:0] req_op_i,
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

    pyl2_data_if.pipe data
);
  typedef data.data_op_e data_op_t;

  assign data.req_valid = req_valid_i;
  assign data.req_op = data_op_t'(req_op_i);
  assign data.req_set = req_set_i;
  assign data.req_way = req_way_i;
  assign data.req_beat = req_beat_i;
  assign data.req_wdata = req_wdata_i;
  assign data.req_wstrb = req_wstrb_i;
  assign data.req_wpoison = req_wpoison_i;
  assign data.req_amo = req_amo_i;
  assign data.req_amo_op = req_amo_op_i;
  assign data.req_amo_double = req_amo_double_i;
  assign data.req_amo_offset = req_amo_offset_i;
  assign data.req_amo_operand = req_amo_operand_i;
  assign rd_valid_o = data.rd_valid;
  assign rd_data_o = data.rd_data;
  assign rd_ce_o = data.rd_ce;
  assign rd_ue_o = data.rd_ue;

endmodule
