# Deliberate test bug: an E for a grant-ack entry that is not live is dropped without an error report.
# file: rtl/mshr/pyl2_gack.sv
# run: top min e_unknown_sink
# expect: e_always_sunk
163s/assign err_valid_o = e_valid_i && !e_hit;/assign err_valid_o = e_valid_i \&\& !e_hit \&\& live_q[e_entry_i];/
