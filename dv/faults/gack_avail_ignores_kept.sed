# Deliberate test bug: the pipe's answer for an op other than a woken replay ignores the kept entries, so a clean hit already in the pipe takes an entry kept for a replay.
# file: rtl/mshr/pyl2_gack.sv
# run: unit mshr min
# expect: other_op_takes_beyond_kept
192s/((retry_wake_d ? beyond_kept_and_one : beyond_kept) \&\& !fill_turn_d);/(any_free_next \&\& !fill_turn_d);/
