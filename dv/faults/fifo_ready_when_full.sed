# Deliberate test bug: the FIFO's full test is off by one, so it stays ready with every entry in use.
# file: rtl/common/pyl2_fifo.sv
# run: unit fabric min
# expect: full_means_not_ready
31s/assign in_ready_o = (count != COUNT_W'(DEPTH));/assign in_ready_o = (count <= COUNT_W'(DEPTH));/
