# Deliberate test bug: the bank's C arbiter grants the lowest-numbered client at each message start.
# file: rtl/fabric/pyl2_c_arb.sv
# run: top min c_stream_wait
# expect: not taken in 2000 cycles
52s/: rr_grant;/: (request \& ~(request - 1'b1));/
