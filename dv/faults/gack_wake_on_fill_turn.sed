# Deliberate test bug: a retry waiter is woken while the fill side is owed the next free entry, so the woken replay's keep takes the fill side's turn.
# file: rtl/mshr/pyl2_gack.sv
# run: top min rand_mix
# expect: no_wake_on_fill_turn
162s/beyond_kept \&\& !fill_owed \&\&/beyond_kept \&\&/
