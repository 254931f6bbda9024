# Deliberate test bug: victim choice ignores the ways the ops one and two stages ahead keep, so a miss right behind a CMO writeback of its set can pick the line being written back.
# file: rtl/pipe/pyl2_pipe_decide.sv
# run: top min victim_ahead_prefetch
# expect: one_mshr_per_line
# known: doc/known_issues.rst victim-ahead: not equivalent (make formal-deep, victim-ahead: a CMO writeback one stage ahead); no test forms the case
169s/candidates = part_ways & ~cam_i.set_locked_ways & ~ahead_ways;/candidates = part_ways \& ~cam_i.set_locked_ways;/
