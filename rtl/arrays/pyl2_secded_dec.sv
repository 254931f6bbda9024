// (72,64) Hsiao SECDED decoder: corrects one flipped bit (data or check) and
// flags two flipped bits or any other non-code syndrome, poison included.
// Combinational: syndrome XOR trees, column match, correction.

module pyl2_secded_dec
  import pyl2_secded_pkg::*;
(
    input  logic   [DATA_W-1:0] data_i,
    input  check_t              check_i,
    output logic   [DATA_W-1:0] data_o,     // corrected; raw data when uncorrectable
    output logic                ce_o,       // one bit corrected
    output logic                ue_o,       // uncorrectable (double error or poison)
    output check_t              syndrome_o
);
  check_t syndrome;
  logic [DATA_W-1:0] data_flip;
  logic check_flip;

  always_comb begin
    syndrome = check_i;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      syndrome = syndrome ^ (DATA_COLUMN[j] & {CHECK_W{data_i[j]}});
    end
  end

  // A single error gives the column of the flipped bit: one data column or a
  // one-hot check column. Anything else nonzero is uncorrectable.
  always_comb begin
    for (int unsigned j = 0; j < DATA_W; j++) begin
      data_flip[j] = (syndrome == DATA_COLUMN[j]);
    end
    check_flip = 1'b0;
    for (int unsigned i = 0; i < CHECK_W; i++) begin
      check_flip = check_flip || (syndrome == check_t'(1 << i));
    end
  end

  assign data_o = data_i ^ data_flip;
  assign ce_o = (|data_flip) || check_flip;
  assign ue_o = (syndrome != '0) && !ce_o;
  assign syndrome_o = syndrome;

endmodule
