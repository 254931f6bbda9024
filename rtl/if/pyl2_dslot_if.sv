// D messages a bank offers its clients' return arbiters. A slot holds one whole
// message; beats become valid in order (a fill's GrantData may start at its
// first beat). The fabric sends a slot's beats together, to hdr.client, and
// pulses done with the last beat; the slot may then be reused from the next cycle.
// Slot order inside a bank is the order in which valid rose.

interface pyl2_dslot_if #(
    parameter int unsigned SLOTS = pyl2_pkg::DSLOTS
);
  import pyl2_pkg::*;

  logic [SLOTS-1:0] valid;
  d_hdr_t [SLOTS-1:0] hdr;  // stable while valid
  logic [SLOTS-1:0][BEATS-1:0] beat_valid;  // only beat 0 for dataless messages
  beat_data_t [SLOTS-1:0][BEATS-1:0] data;
  logic [SLOTS-1:0][BEATS-1:0] corrupt;
  logic [SLOTS-1:0] done;  // fabric -> bank

  modport bank(output valid, output hdr, output beat_valid, output data, output corrupt, input done);
  modport fabric(input valid, input hdr, input beat_valid, input data, input corrupt, output done);
endinterface
