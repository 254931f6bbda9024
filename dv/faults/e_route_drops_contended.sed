# Deliberate test bug: an E reaches its bank only when no other client's E asks for that bank in the same cycle; the winner is popped all the same, so its grant-ack entry never frees.
# file: rtl/fabric/pyl2_e_route.sv
# run: top min rand_evict
# expect: gack_entry_freed_in_bound
76s/assign bank_valid_o\[b\]  = request != '0;/assign bank_valid_o[b]  = $onehot(request);/
