// A bank's D beat lanes to the fabric. Each cycle a client's D return asks one
// bank for one beat; the bank serves up to DLANES asks into registered lanes, and
// a served beat reaches its client's D return register in the next cycle.

interface pyl2_dlane_if;
  import pyl2_pkg::*;

  logic       [CLIENTS-1:0] ready;  // client has a message whose beat 0 may go (none in progress)
  logic       [CLIENTS-1:0] ask;  // fabric -> bank: take one beat for this client this cycle
  logic       [ DLANES-1:0] valid;  // registered: one beat, to hdr.client
  d_hdr_t     [ DLANES-1:0] hdr;
  beat_data_t [ DLANES-1:0] data;
  logic       [ DLANES-1:0] corrupt;
  logic       [ DLANES-1:0] last;  // last beat of its message

  modport bank(
      output ready,
      input ask,
      output valid,
      output hdr,
      output data,
      output corrupt,
      output last
  );
  modport fabric(
      input ready,
      output ask,
      input valid,
      input hdr,
      input data,
      input corrupt,
      input last
  );
endinterface
