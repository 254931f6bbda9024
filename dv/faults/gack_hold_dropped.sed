# Deliberate test bug: a fill entry's grant ignores the entry kept for a woken retry waiter's replay, so a fill entry takes it.
# file: rtl/mshr/pyl2_gack.sv
# run: unit mshr min
# expect: kept_entry_is_free
95s/assign fill_grant_o = fill_take_i && avail_q && !pipe_take_i && !fill_hold;/assign fill_grant_o = fill_take_i \&\& avail_q \&\& !pipe_take_i;/
