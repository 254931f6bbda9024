# Deliberate test bug: the fill queue writes a fill's first beat at allocation but leaves its valid flag clear.
# file: rtl/mshr/pyl2_fillq.sv
# run: top min load_miss_hit
# expect: beats_valid_in_order
499s/beat_in_q\[alloc_id\[l\]\] <= BEATS'(1);/beat_in_q[alloc_id[l]] <= '0;/
