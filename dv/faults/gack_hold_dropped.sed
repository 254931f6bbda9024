# Deliberate test bug: the grant-ack table keeps no free entry for a woken retry waiter's replay, so fill entries take every entry freed for it.
# file: rtl/mshr/pyl2_gack.sv
# run: unit mshr min
# expect: one_fill_grant_per_pipe_take_while_replay_due
78s/assign fill_hold = retry_replay_i && !fill_turn_q;/assign fill_hold = 1'b0;/
