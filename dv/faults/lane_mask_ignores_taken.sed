# Deliberate test bug: each D lane's round-robin mask starts from every wanting client, not those the earlier lanes left, so two lanes can serve one client.
# file: rtl/bank/pyl2_d_lanes.sv
# run: unit fabric min
# expect: lanes_distinct_clients
85s/masked = left & prio_mask_q;/masked = want \& prio_mask_q;/
