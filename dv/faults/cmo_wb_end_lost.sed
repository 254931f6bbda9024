# Deliberate test bug: a CMO writeback's end (its VICTIM pass done) is never reported to the maintenance engine, so the operation never ends.
# file: rtl/mshr/pyl2_mshr_file.sv
# run: top min cmo_all
# expect: op_ends_in_bound
704s/assign cmo_done_o\[1\] = vdone_valid_i && (state_q\[vdone_mshr_i\] == M_CMO_WB);/assign cmo_done_o[1] = 1'b0;/
