// C channel into one bank, one beat a cycle: the fabric keeps a message's beats
// together and the messages of one client in arrival order.
// A data message (ProbeAckData, ReleaseData) is BEATS beats with the same hdr.

interface pyl2_c_if;
  import pyl2_pkg::*;

  logic valid;
  logic ready;
  c_hdr_t hdr;
  beat_data_t data;
  logic corrupt;  // poison of this beat
  logic last;  // last beat of the message (the only beat of a dataless one)

  modport fabric(output valid, output hdr, output data, output corrupt, output last, input ready);
  modport bank(input valid, input hdr, input data, input corrupt, input last, output ready);
endinterface
