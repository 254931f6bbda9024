# Deliberate test bug: a fill entry's grant is refused whenever an entry is kept for a retry replay, also with a free entry beyond the kept ones, so that entry sits idle.
# file: rtl/mshr/pyl2_gack.sv
# run: unit mshr min
# expect: free_entry_idle_only_when_held
96s/assign fill_grant_o = fill_take_i && avail_q && !pipe_take_i && !fill_hold;/assign fill_grant_o = fill_take_i \&\& avail_q \&\& !pipe_take_i \&\& !kept;/
