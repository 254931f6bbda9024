# Deliberate test bug: the engine never leaves its run phase once every operation has ended, so BUSY never drops.
# file: rtl/cmo/pyl2_cmo.sv
# run: unit cmo min
# expect: busy_in_bound
253s/PH_RUN:   if (all_idle) phase_q <= PH_DRAIN;/PH_RUN:   if (1'b0) phase_q <= PH_DRAIN;/
