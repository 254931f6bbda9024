# Deliberate test bug: a walk's row op leaves out the ways that lock holders of the set hold, so a line granted before the command is not flushed.
# file: rtl/pipe/pyl2_pipe_decide.sv
# run: unit pipe min
# expect: held 1: set
255s/assign cmo_row_ways_o = row_work_ways | cam_i.set_locked_ways | ahead_ways | parity_err_i;/assign cmo_row_ways_o = row_work_ways | ahead_ways | parity_err_i;/
