# Deliberate test bug: a freed line wakes its youngest waiter instead of the oldest.
# file: rtl/mshr/pyl2_mshr_wake.sv
# run: top odd rand_hot
# expect: line_waiters_in_arrival_order
50s/older_than\[i\]\[j\] = older_i\[j\]\[i\];/older_than[i][j] = older_i[i][j];/
