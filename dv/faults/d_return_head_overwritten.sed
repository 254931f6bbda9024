# Deliberate test bug: a beat arriving while the client holds D ready low is written over the waiting head, not into the second entry.
# file: rtl/fabric/pyl2_d_return.sv
# run: unit fabric min
# expect: u_d_return_sva.u_d_handshake.payload_stable_until_ready
137s/second_q <= arrive_beat;/head_q <= arrive_beat;/
