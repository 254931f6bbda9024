# Deliberate test bug: a client's D return, past its last bank in the rotation, asks every ready bank instead of the first.
# file: rtl/fabric/pyl2_d_return.sv
# run: unit fabric odd
# expect: u_d_return_sva.ask_one_bank
94s/(ready_i & (~ready_i + 1'b1));/ready_i;/
