# Deliberate test bug: victim choice ignores the ways the ops one and two stages ahead take, so two misses of a set back to back can pick one victim.
# file: rtl/pipe/pyl2_pipe_decide.sv
# run: top min victim_ahead_prefetch
# expect: inclusion
# known: doc/known_issues.rst victim-ahead: the lock cam already holds those ways
169s/candidates = part_ways & ~cam_i.set_locked_ways & ~ahead_ways;/candidates = part_ways \& ~cam_i.set_locked_ways;/
