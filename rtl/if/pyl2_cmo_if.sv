// CMO engine <-> one bank: line and walk row operations into S0 (an A candidate that
// reserves an MSHR), their completions and row answers, and the writeback entries a
// command's DONE waits for.

interface pyl2_cmo_if;
  import pyl2_pkg::*;

  logic req_valid;
  req_t req;  // REQ_CMO_*; stable while valid
  logic take;  // bank: S0 took the operation this cycle
  logic [1:0] done;  // bank: operations ended this cycle (at S2, after a VICTIM pass)
  logic row_valid;  // bank: a walk row op ended at S2 (registered); row below
  cmo_row_t row;  // bank: its set and the ways that get a set/way operation
  logic error;  // bank: tag parity error on a CMO operation, or a BRESP error
  logic [WB_ENTRIES-1:0] wb_await_b;  // bank: writeback entries without their B yet
  logic [WB_ENTRIES-1:0] wb_b_done;  // bank: entries whose B came (or freed unused) now

  modport engine(
      output req_valid,
      output req,
      input take,
      input done,
      input row_valid,
      input row,
      input error,
      input wb_await_b,
      input wb_b_done
  );
  modport bank(
      input req_valid,
      input req,
      output take,
      output done,
      output row_valid,
      output row,
      output error,
      output wb_await_b,
      output wb_b_done
  );
endinterface
