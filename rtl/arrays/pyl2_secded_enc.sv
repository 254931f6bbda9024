// (72,64) Hsiao SECDED encoder: check bits of one 64-bit word, or the poison
// pattern (check bits inverted) when poison_i is set. Combinational XOR trees.

module pyl2_secded_enc
  import pyl2_secded_pkg::*;
(
    input  logic   [DATA_W-1:0] data_i,
    input  logic                poison_i,
    output check_t              check_o
);
  check_t check;

  always_comb begin
    check = '0;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      check = check ^ (DATA_COLUMN[j] & {CHECK_W{data_i[j]}});
    end
  end

  assign check_o = check ^ (POISON_MASK & {CHECK_W{poison_i}});

endmodule
