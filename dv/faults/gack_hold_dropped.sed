# Deliberate test bug: a fill entry's grant ignores the entries kept for woken retry waiters' replays, so a fill entry takes one.
# file: rtl/mshr/pyl2_gack.sv
# run: unit mshr min
# expect: kept_entries_are_free
96s/assign fill_grant_o = fill_take_i && avail_q && !pipe_take_i && !fill_hold;/assign fill_grant_o = fill_take_i \&\& avail_q \&\& !pipe_take_i;/
