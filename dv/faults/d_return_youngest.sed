# Deliberate test bug: each client's D return takes the youngest ready slot of a bank instead of the oldest.
# file: rtl/fabric/pyl2_d_order.sv
# run: top min release_ack_order_deep
# expect: release_acks_in_release_order
70s/older\[t\]\[s\]/older[s][t]/
