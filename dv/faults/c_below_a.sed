# Deliberate test bug: S0 takes a C message only when no A candidate is offered, so A traffic holds C back.
# file: rtl/pipe/pyl2_pipe_s0_arb.sv
# run: top min rand_mix
# expect: c_head_taken_in_bound
236s/assign c_ok = init_done_i && c_valid_i && /assign c_ok = init_done_i \&\& c_valid_i \&\& (acand.valid == '0) \&\& /
