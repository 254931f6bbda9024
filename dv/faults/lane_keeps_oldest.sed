# Deliberate test bug: a client's message in progress adds its slot to the oldest ready slot's select instead of replacing it.
# file: rtl/bank/pyl2_d_lanes.sv
# run: unit fabric min
# expect: lane_one_slot
72s/cand_sel\[c\] = DSLOTS'(1) << prog_slot_q\[c\];/cand_sel[c] = cand_sel[c] | (DSLOTS'(1) << prog_slot_q[c]);/
