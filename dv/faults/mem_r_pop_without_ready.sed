# Deliberate test bug: the memory read side pops an R beat for an open fill whether or not its bank takes it.
# file: rtl/mem/pyl2_mem_rd.sv
# run: unit mem odd
# expect: u_lane.payload_stable_until_ready
206s/assign r_pop = r_head_valid \&\& !pad_q \&\& (!head_open || r_ready_i\[head_owner.bank\]);/assign r_pop = r_head_valid \&\& !pad_q;/
