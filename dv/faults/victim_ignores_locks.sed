# Deliberate test bug: victim choice ignores the ways that lock holders of the set hold, so a second miss can pick a victim already being evicted.
# file: rtl/pipe/pyl2_pipe_decide.sv
# run: unit bank min
# expect: directory_includes_holders
169s/candidates = part_ways & ~cam_i.set_locked_ways & ~ahead_ways;/candidates = part_ways \& ~ahead_ways;/
