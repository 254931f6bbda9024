# Deliberate test bug: the beat count of a message in progress does not advance, so a lane sends beat 0 again.
# file: rtl/bank/pyl2_d_lanes.sv
# run: top min load_miss_hit
# expect: lane_beat_in_order
135s/prog_beat_q\[go_client\[l\]\] <= go_beat\[l\] + 1'b1;/prog_beat_q[go_client[l]] <= go_beat[l];/
