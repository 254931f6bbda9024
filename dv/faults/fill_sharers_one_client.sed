# Deliberate test bug: the FILL pass of a merged fill writes only the client of the grant in its D slot as sharer, not every requester.
# file: rtl/mshr/pyl2_fillq.sv
# run: top min merge_two
# expect: fill_sharers_cover_requesters
565s/sharers: sharers_q\[f\],/sharers: client_mask_t'(1) << client_q[f],/
