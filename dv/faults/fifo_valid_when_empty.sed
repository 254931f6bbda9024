# Deliberate test bug: the FIFO shows an arriving entry at its output while empty, a fall-through without the data bypass.
# file: rtl/common/pyl2_fifo.sv
# run: unit fabric min
# expect: empty_means_not_valid
32s/assign out_valid_o = (count != '0);/assign out_valid_o = (count != '0) || in_valid_i;/
