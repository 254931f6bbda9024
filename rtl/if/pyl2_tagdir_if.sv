// Pipe <-> tag/directory arrays of one bank (four set-interleaved one-port
// sub-banks, sub-bank = subbank_of(set)).
// Read: rd_valid/rd_set in S0; rd_row and rd_parity_err come from the macro in
// the next cycle (S1), unregistered. Write: wr_* in S3, whole row; parity is
// made inside. The pipe never reads and writes one sub-bank in the same cycle.
// After reset the arrays write every row invalid; init_done rises when finished.

interface pyl2_tagdir_if;
  import pyl2_pkg::*;

  logic rd_valid;
  set_t rd_set;
  tag_row_t rd_row;
  way_mask_t rd_parity_err;

  logic wr_valid;
  set_t wr_set;
  tag_row_t wr_row;

  logic init_done;

  modport pipe(output rd_valid, output rd_set, input rd_row, input rd_parity_err,
               output wr_valid, output wr_set, output wr_row, input init_done);
  modport arrays(input rd_valid, input rd_set, output rd_row, output rd_parity_err,
                 input wr_valid, input wr_set, input wr_row, output init_done);
endinterface
