# Deliberate test bug: the bank's C arbiter never grants the last client.
# file: rtl/fabric/pyl2_c_arb.sv
# run: top min c_stream_wait
# expect: not taken in 2000 cycles
36s/(in_bank_i\[c\] == bank_t'(BANK));/(in_bank_i[c] == bank_t'(BANK)) \&\& (c != CLIENTS - 1);/
