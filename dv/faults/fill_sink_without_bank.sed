# Deliberate test bug: a fill's grant carries the grant-ack entry as its sink without the bank bits.
# file: rtl/mshr/pyl2_fillq.sv
# run: top odd rand_mix
# expect: grant_sink_names_bank
547s/sink: sink_t'({bank_id_i, gack_id_q\[f\]}),/sink: sink_t'(gack_id_q[f]),/
