# Deliberate test bug: the grant-ack table's next free entry ignores this cycle's take, so a taken entry can be offered again.
# file: rtl/mshr/pyl2_gack.sv
# run: unit bank min
# expect: gack_taken_only_when_free
128s/pick_next = take ? pick_other : pick_any;/pick_next = pick_any;/
