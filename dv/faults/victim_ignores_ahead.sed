# Deliberate test bug: victim choice ignores the ways the ops one and two stages ahead keep, so a miss right behind a CMO writeback of its set can pick the line being written back.
# file: rtl/pipe/pyl2_pipe_decide.sv
# run: top min victim_ahead_cmo
# expect: one_evictor_per_victim
169s/candidates = part_ways & ~cam_i.set_locked_ways & ~ahead_ways;/candidates = part_ways \& ~cam_i.set_locked_ways;/
