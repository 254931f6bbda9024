# Deliberate test bug: the FIFO count takes a push and a pop in the same cycle as a push alone.
# file: rtl/common/pyl2_fifo.sv
# run: unit fabric min
# expect: count_moves_by_handshakes
50s/count <= count + COUNT_W'(push) - COUNT_W'(pop);/count <= push ? count + 1'b1 : count - COUNT_W'(pop);/
