// (72,64) Hsiao SECDED code of the data arrays: the check-bit column of each
// data bit, and the fixed poison pattern.

package pyl2_secded_pkg;

  // The encoder and the decoder each use part of this package
  /* verilator lint_off UNUSEDPARAM */

  parameter int unsigned DATA_W = 64;
  parameter int unsigned CHECK_W = 8;

  typedef logic [CHECK_W-1:0] check_t;

  // Data bits 0..55: the 56 weight-3 columns in lexicographic order of their
  // bit positions; bits 56..63: weight-5 columns {k..k+4 mod 8}, k = 0..7.
  // Every check row covers 26 data bits. Check bit i has column 1 << i.
  parameter check_t [DATA_W-1:0] DATA_COLUMN = '{
      8'h8f,
      8'hc7,
      8'he3,
      8'hf1,
      8'hf8,
      8'h7c,
      8'h3e,
      8'h1f,  // 63..56
      8'he0,
      8'hd0,
      8'hb0,
      8'h70,
      8'hc8,
      8'ha8,
      8'h68,
      8'h98,  // 55..48
      8'h58,
      8'h38,
      8'hc4,
      8'ha4,
      8'h64,
      8'h94,
      8'h54,
      8'h34,  // 47..40
      8'h8c,
      8'h4c,
      8'h2c,
      8'h1c,
      8'hc2,
      8'ha2,
      8'h62,
      8'h92,  // 39..32
      8'h52,
      8'h32,
      8'h8a,
      8'h4a,
      8'h2a,
      8'h1a,
      8'h86,
      8'h46,  // 31..24
      8'h26,
      8'h16,
      8'h0e,
      8'hc1,
      8'ha1,
      8'h61,
      8'h91,
      8'h51,  // 23..16
      8'h31,
      8'h89,
      8'h49,
      8'h29,
      8'h19,
      8'h85,
      8'h45,
      8'h25,  // 15..8
      8'h15,
      8'h0d,
      8'h83,
      8'h43,
      8'h23,
      8'h13,
      8'h0b,
      8'h07  // 7..0
  };

  // Poison: all check bits inverted. Its syndrome 8'hff has even weight, so it
  // decodes as uncorrectable for any data. Of the even-weight patterns it is the
  // one that aliases least: a poisoned word with one more flipped bit reads as
  // correctable for 16 of the 72 bit positions (for weight 2, 52).
  parameter check_t POISON_MASK = 8'hff;
  /* verilator lint_on UNUSEDPARAM */

endpackage
