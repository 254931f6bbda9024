# Deliberate test bug: a client's bank FIFO pops its A candidate whenever the bank is ready, not when the bank takes it.
# file: rtl/fabric/pyl2_client_a.sv
# run: unit fabric min
# expect: u_cand_handshake.payload_stable_until_ready
200s/.out_ready_i(cand_take_i\[b\] \&\& cand_valid_o\[b\]),/.out_ready_i(bank_ready_i[b]),/
