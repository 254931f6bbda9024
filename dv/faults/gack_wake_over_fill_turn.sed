# Deliberate test bug: a retry waiter is woken while the fill side is owed the next free entry, so the kept entry takes the fill side's turn.
# file: rtl/mshr/pyl2_gack.sv
# run: unit mshr min
# expect: one_fill_grant_per_retry_wake
154s/assign retry_wake_d = retry_wait_i && !kept && any_free_next && !fill_owed;/assign retry_wake_d = retry_wait_i \&\& !kept \&\& any_free_next;/
