# Deliberate test bug: a client's E FIFO pops on the last bank's grant only, not on any bank's.
# file: rtl/fabric/pyl2_e_route.sv
# run: unit fabric odd
# expect: e_waits_only_for_another_client
53s/pop\[c\] = pop\[c\] | bank_grant\[b\]\[c\];/pop[c] = bank_grant[b][c];/
