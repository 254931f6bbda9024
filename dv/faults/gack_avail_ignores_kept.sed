# Deliberate test bug: the pipe's answer for an op other than the due replay ignores the kept entry, so a clean hit already in the pipe takes the entry kept for the replay.
# file: rtl/mshr/pyl2_gack.sv
# run: unit mshr min
# expect: other_op_takes_beyond_kept
183s/((kept_next ? spare_next : any_free_next) \&\& !fill_turn_d);/(any_free_next \&\& !fill_turn_d);/
