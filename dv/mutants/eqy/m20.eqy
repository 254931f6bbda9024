# m20 (pyl2_evict, b_seen_q reset to ones): equivalence from reset on the min build. b_seen_q is read
# only with live_q and a reservation clears it, so live_q and b_seen_q stay unmatched and their
# partitions take in the live_q next-state logic (amend) instead of cutting at it.
[gold]
read_slang -D PYL2_CLIENTS=2 -D PYL2_BANKS=1 -D PYL2_WAYS=4 -D PYL2_KIB=128 -D PYL2_MSHRS=4 -D PYL2_DATA_BITS=256 @GOLD@/rtl/pkg/pyl2_pkg.sv @GOLD@/rtl/common/pyl2_fifo.sv @GOLD@/rtl/common/pyl2_sram_1r1w.sv @GOLD@/rtl/common/pyl2_rr_arb.sv @GOLD@/rtl/mshr/pyl2_evict.sv --top pyl2_evict
prep -top pyl2_evict
flatten
opt_clean
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[gate]
read_slang -D PYL2_CLIENTS=2 -D PYL2_BANKS=1 -D PYL2_WAYS=4 -D PYL2_KIB=128 -D PYL2_MSHRS=4 -D PYL2_DATA_BITS=256 @GATE@/rtl/pkg/pyl2_pkg.sv @GATE@/rtl/common/pyl2_fifo.sv @GATE@/rtl/common/pyl2_sram_1r1w.sv @GATE@/rtl/common/pyl2_rr_arb.sv @GATE@/rtl/mshr/pyl2_evict.sv --top pyl2_evict
prep -top pyl2_evict
flatten
opt_clean
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[match *]
gold-nomatch b_seen_q*
gold-nomatch live_q*

[partition *]
merge *data*
merge line_*
merge w_*
merge *_q*
amend live_o*
amend live_d*
amend free_onehot*

[strategy pdr]
use sby
engine abc pdr
