# Deliberate test bug: a set free flagged while the MSHR is in the pipe is not remembered.
# file: rtl/mshr/pyl2_mshr_file.sv
# run: unit mshr min
# expect: the set waiter replays after the free (not lost)
394s/if (set_hit_i\[i\]) pend_set_q\[i\] <= 1'b1;/if (1'b0) pend_set_q[i] <= 1'b1;/
