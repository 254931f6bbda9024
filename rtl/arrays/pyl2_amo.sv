// AMO ALU of the data array's read-modify-write path: takes the old corrected
// beat and returns, one cycle later (registered), the new value of the naturally
// aligned 32- or 64-bit field. One stage: lane select, extend, add/compare, select.

module pyl2_amo
  import pyl2_pkg::*;
#(
    parameter  int unsigned BEAT_BITS = DATA_BITS,
    localparam int unsigned LANES     = BEAT_BITS / 32,
    localparam int unsigned LANE_W    = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  logic                    clk_i,
    input  logic                    enable_i,   // load the result register
    input  logic    [BEAT_BITS-1:0] beat_i,     // old corrected beat
    input  amo_op_e                 op_i,
    input  logic                    double_i,   // .D: 64-bit field at an even lane
    input  logic    [   LANE_W-1:0] lane_i,     // 32-bit lane of the field
    input  logic    [ AMO_BITS-1:0] operand_i,
    output logic    [ AMO_BITS-1:0] result_o    // new field value; .W in [31:0]
);
  logic [LANES-1:0][31:0] lanes;
  logic [31:0] old_word;
  logic [63:0] old_double;
  logic is_signed;
  logic [AMO_BITS-1:0] old_value;
  logic [AMO_BITS-1:0] arg_value;
  logic [AMO_BITS-1:0] sum;
  logic less;
  logic [AMO_BITS-1:0] result;

  assign lanes = beat_i;
  assign old_word = lanes[lane_i];
  assign old_double = {lanes[{lane_i[LANE_W-1:1], 1'b1}], lanes[{lane_i[LANE_W-1:1], 1'b0}]};
  assign is_signed = (op_i == AMO_MIN) || (op_i == AMO_MAX);

  // .W operands are sign- or zero-extended so one 64-bit adder and comparator serve both sizes
  assign old_value = double_i ? old_double : {{32{is_signed && old_word[31]}}, old_word};
  assign arg_value = double_i ? operand_i : {{32{is_signed && operand_i[31]}}, operand_i[31:0]};
  assign sum = old_value + arg_value;
  assign less = is_signed ? ($signed(old_value) < $signed(arg_value)) : (old_value < arg_value);

  always_comb begin
    case (op_i)
      AMO_SWAP: result = arg_value;
      AMO_ADD: result = sum;
      AMO_AND: result = old_value & arg_value;
      AMO_OR: result = old_value | arg_value;
      AMO_XOR: result = old_value ^ arg_value;
      AMO_MIN, AMO_MINU: result = less ? old_value : arg_value;
      AMO_MAX, AMO_MAXU: result = less ? arg_value : old_value;
      default: result = old_value;  // not issued (the pipe denies bad opcodes)
    endcase
  end

  // Data-path register: no reset, qualified by the RMW pipe's valid
  always_ff @(posedge clk_i) begin
    if (enable_i) result_o <= result;
  end

endmodule
