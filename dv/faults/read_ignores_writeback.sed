# Deliberate test bug: an acquire miss ignores the writeback buffer's match and reads memory, while the victim write of its line is still outstanding.
# file: rtl/pipe/pyl2_pipe_decide.sv
# run: top min wb_forward
# expect: one_read_burst_per_line
459s/outcome_o.wb_hit = cam_i.wb_match;/outcome_o.wb_hit = 1'b0;/
