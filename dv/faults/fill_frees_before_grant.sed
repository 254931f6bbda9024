# Deliberate test bug: a fill entry frees once its FILL pass is written, without waiting for its grant's D slot to be done.
# file: rtl/mshr/pyl2_fillq.sv
# run: top min d_lane_hold
# expect: slot_held_until_done
365s/(written_q\[f\] && (!grant_q\[f\] || d_done_q\[f\]))/written_q[f]/
