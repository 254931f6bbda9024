# Deliberate test bug: a secondary that joins a miss in flight also issues its own memory read of the line.
# file: rtl/mshr/pyl2_mshr_file.sv
# run: top min merge_two
# expect: one_memory_read_per_line
286s/assign new_read = out_valid_i && (outcome_i.kind == OUT_MISS) && !outcome_i.wb_hit;/assign new_read = out_valid_i \&\& ((outcome_i.kind == OUT_MISS) || (outcome_i.kind == OUT_JOIN)) \&\& !outcome_i.wb_hit;/
