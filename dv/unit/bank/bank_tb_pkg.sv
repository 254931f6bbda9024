// Bank testbench helpers: self-describing line contents (every 64-bit word carries the
// line's version), so any line seen on D, C or memory can be checked against the golden memory.

package bank_tb_pkg;
  import pyl2_pkg::*;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [BEATS-1:0] beat_mask_t;

  typedef struct packed {
    line_t line;
    line_data_t data;
    beat_mask_t poison;
  } write_rec_t;

  typedef struct packed {
    line_t line;
    beat_mask_t corrupt;
  } read_rec_t;

  localparam int unsigned LINE_WORDS = LINE_BITS / 64;
  localparam int VERSION_BAD = -1;  // a word does not match the pattern
  localparam int VERSION_NONE = -2;  // every beat was skipped (poisoned)

  function automatic logic [31:0] mix32(input logic [31:0] x);
    logic [31:0] h;
    h = x;
    h = h ^ (h >> 16);
    h = h * 32'h7feb_352d;
    h = h ^ (h >> 15);
    h = h * 32'h846c_a68b;
    h = h ^ (h >> 16);
    return h;
  endfunction

  // word k = {version, hash(line, k, version)}
  function automatic logic [63:0] pattern_word(input line_t line, input int version, input int k);
    logic [31:0] seed;
    seed = mix32(32'(line) ^ (32'(k) << 27) ^ mix32(32'(version) ^ 32'h5bd1_e995));
    return {32'(version), seed};
  endfunction

  function automatic line_data_t pattern(input line_t line, input int version);
    line_data_t data;
    for (int k = 0; k < LINE_WORDS; k++) data[k*64+:64] = pattern_word(line, version, k);
    return data;
  endfunction

  function automatic int unsigned beat_of_word(input int k);
    return k / WORDS;
  endfunction

  // The version a line holds; beats set in skip are not looked at
  function automatic int decode_version(input line_t line, input line_data_t data,
                                        input beat_mask_t skip);
    int version;
    version = VERSION_NONE;
    for (int k = 0; k < LINE_WORDS; k++) begin
      if (!skip[beat_of_word(k)]) begin
        if (version == VERSION_NONE) version = int'(data[k*64+32+:32]);
        if (version < 0 || data[k*64+:64] != pattern_word(line, version, k)) return VERSION_BAD;
      end
    end
    return version;
  endfunction

  function automatic beat_data_t beat_of(input line_data_t data, input int beat);
    return data[beat*DATA_BITS+:DATA_BITS];
  endfunction

endpackage
