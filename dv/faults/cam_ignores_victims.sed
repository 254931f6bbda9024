# Deliberate test bug: the line-lock cam leaves out the victim lines of MSHRs still evicting, so a request for a line being evicted is served as if the line were free.
# file: rtl/mshr/pyl2_mshr_lock.sv
# run: top min acquire_during_eviction
# expect: u_mshr_sva.one_mshr_per_line:
144s/blockers = blockers | (vic_eq & mshr_vheld_i & ~self);/blockers = blockers;/
