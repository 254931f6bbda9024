# Deliberate test bug: a done clears the beat flags of every D-pool slot, not only its own.
# file: rtl/pipe/pyl2_pipe_dpool.sv
# run: unit pipe min
# expect: dpool_beats_only_added_until_done
70s/beat_valid\[i\] <= '0;/beat_valid <= '0;/
