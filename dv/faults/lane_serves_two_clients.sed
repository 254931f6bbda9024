# Deliberate test bug: a D lane's grant keeps every wanting client of the rotation instead of the first, so one lane serves two clients in a cycle.
# file: rtl/bank/pyl2_d_lanes.sv
# run: top min rand_mix
# expect: lane_one_client
86s/grant\[l\] = (masked != '0) ? (masked & (~masked + 1'b1)) : (left & (~left + 1'b1));/grant[l] = (masked != '0) ? masked : left;/
