# Deliberate test bug: the per-MSHR last-beat bit is set by every first beat, so a 4-beat fill reports its last beat at beat 1.
# file: rtl/mshr/pyl2_fillq.sv
# run: top odd load_miss_hit
# expect: u_fillq_sva.*lane_last_by_count
470s/next_last_q\[lane_tag\[l\]\] <= got\[l\] ? (BEATS == 2) : lane_prelast\[l\];/next_last_q[lane_tag[l]] <= got[l] ? 1'b1 : lane_prelast[l];/
