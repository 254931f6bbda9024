// A-side request candidates offered by the fabric to one bank's S0.
// One candidate per client (its oldest A for this bank) plus the I/O port.
// S0 takes at most one per cycle: take is one-hot and only where valid is set.

interface pyl2_acand_if;
  import pyl2_pkg::*;

  logic [ACAND-1:0] valid;
  req_t [ACAND-1:0] req;  // stable while valid
  logic [ACAND-1:0] take;  // bank -> fabric: S0 took this candidate this cycle

  modport fabric(output valid, output req, input take);
  modport bank(input valid, input req, output take);
endinterface
