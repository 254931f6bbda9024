# Deliberate test bug: a dataless C message's ingress entry is never freed after S0 takes it, so the ingress fills up and refuses C.
# file: rtl/pipe/pyl2_pipe_cin.sv
# run: top min rand_mix
# expect: c_accepted_in_bound
114s/state\[order_head\] <= head_data_o ? ENTRY_DRAIN : ENTRY_FREE;/state[order_head] <= ENTRY_DRAIN;/
