# Deliberate test bug: a client's D return takes an arriving beat's bank from the lane index.
# file: rtl/fabric/pyl2_d_return.sv
# run: unit fabric odd
# expect: beat_from_asked_bank
73s/arrive_bank = arrive_bank | bank_t'(b);/arrive_bank = arrive_bank | bank_t'(l);/
