# Deliberate test bug: a fill entry's grant is refused whenever a retry replay is due, on the fill side's turn too, so a free entry sits idle.
# file: rtl/mshr/pyl2_gack.sv
# run: unit mshr min
# expect: free_entry_idle_only_when_held
79s/assign fill_grant_o = fill_take_i && avail_q && !pipe_take_i && !fill_hold;/assign fill_grant_o = fill_take_i \&\& avail_q \&\& !pipe_take_i \&\& !retry_replay_i;/
