# Deliberate test bug: a due retry replay holds the fill side even when the fill side holds its turn.
# file: rtl/mshr/pyl2_gack.sv
# run: unit mshr min
# expect: fill_held_off_its_turn
78s/assign fill_hold = retry_replay_i && !fill_turn_q;/assign fill_hold = retry_replay_i;/
