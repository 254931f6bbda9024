// E channel into one bank. Always sunk: the bank takes one E every cycle.

interface pyl2_e_if;
  import pyl2_pkg::*;

  logic valid;
  client_t client;
  gack_id_t entry;  // sink without the bank bits

  modport fabric(output valid, output client, output entry);
  modport bank(input valid, input client, input entry);
endinterface
