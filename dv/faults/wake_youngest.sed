# Deliberate test bug: a freed line wakes the waiter that arrived last at the line instead of the first.
# file: rtl/mshr/pyl2_mshr_wake.sv
# run: top odd rand_hot
# expect: line_waiters_in_arrival_order
51s/arrived_before\[i\]\[j\] = arrived_i\[j\]\[i\];/arrived_before[i][j] = arrived_i[i][j];/
