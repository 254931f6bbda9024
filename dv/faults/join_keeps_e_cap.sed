# Deliberate test bug: a join leaves the primary's cap at E, so the fill grants E to the primary and S to the joined clients.
# file: rtl/mshr/pyl2_mshr_file.sv
# run: top min merge_two
# expect: joins_only_under_an_s_lead
549s/cap_q\[i\] <= MESI_S;/cap_q[i] <= cap_q[i];/
