# m14 (pyl2_fillq, d_done_q reset to ones): equivalence from reset, min build. d_done_q is read only with
# live_q and taking an entry clears it, so both stay unmatched and the free logic is amended into them.
# The fill-data flops are cut to a shared input in both designs; their write inputs are match points.
[gold]
read_slang -D PYL2_CLIENTS=2 -D PYL2_BANKS=1 -D PYL2_WAYS=4 -D PYL2_KIB=128 -D PYL2_MSHRS=4 -D PYL2_DATA_BITS=256 @GOLD@/rtl/pkg/pyl2_pkg.sv @GOLD@/rtl/common/pyl2_rr_arb.sv @GOLD@/rtl/mshr/pyl2_fillq.sv --top pyl2_fillq
prep -top pyl2_fillq
flatten
expose -input w:data_q
opt_clean
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[gate]
read_slang -D PYL2_CLIENTS=2 -D PYL2_BANKS=1 -D PYL2_WAYS=4 -D PYL2_KIB=128 -D PYL2_MSHRS=4 -D PYL2_DATA_BITS=256 @GATE@/rtl/pkg/pyl2_pkg.sv @GATE@/rtl/common/pyl2_rr_arb.sv @GATE@/rtl/mshr/pyl2_fillq.sv --top pyl2_fillq
prep -top pyl2_fillq
flatten
expose -input w:data_q
opt_clean
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[match *]
gold-nomatch d_done_q*
gold-nomatch live_q*

[partition *]
amend live_o*
amend free_onehot*
amend freeable*
# wide vectors as one partition each (bit partitions cost more to run than to prove)
merge d_data_o d_data_o
merge lane_data lane_data
merge line_o line_o
merge dir_o dir_o
merge d_hdr_o d_hdr_o

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
