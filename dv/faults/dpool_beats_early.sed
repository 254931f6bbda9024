# Deliberate test bug: the first data beat of a D-pool message marks every beat written, so the fabric sends beats before they arrive.
# file: rtl/pipe/pyl2_pipe_dpool.sv
# run: unit pipe min
# expect: dpool_beat_only_while_due
79s/beat_valid\[beat_id_i\]\[beat_idx_i\] <= 1'b1;/beat_valid[beat_id_i] <= '1;/
