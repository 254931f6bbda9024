// B channel out of one bank: one multicast probe for one line; the fabric
// delivers one B message to each target client.

interface pyl2_b_if;
  import pyl2_pkg::*;

  logic valid;
  logic ready;
  b_msg_t msg;

  modport bank(output valid, output msg, input ready);
  modport fabric(input valid, input msg, output ready);
endinterface
