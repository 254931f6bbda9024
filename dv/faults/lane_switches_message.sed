# Deliberate test bug: a client with a message in progress takes its next beat from its oldest ready slot when it has one, so messages interleave.
# file: rtl/bank/pyl2_d_lanes.sv
# run: top min rand_mix
# expect: message_whole
72s/cand_sel\[c\] = DSLOTS'(1) << prog_slot_q\[c\];/cand_sel[c] = (oldest[c] != '0) ? oldest[c] : DSLOTS'(1) << prog_slot_q[c];/
