# Deliberate test bug: a D-pool slot keeps its beat flags when its done frees it, so the next message in the slot is offered with stale beats.
# file: rtl/pipe/pyl2_pipe_dpool.sv
# run: unit pipe min
# expect: dpool_done_after_all_beats
70s/beat_valid\[i\] <= '0;/beat_valid[i] <= beat_valid[i];/
