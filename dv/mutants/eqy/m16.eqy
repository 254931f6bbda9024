# m16 (pyl2_fillq, free_pick default FILLQ-1): the default is taken only when no entry frees, and
# pyl2_mshr_unit reads the freed entry only as its wake event and grant-ack unchain, each with
# freed_o; the wrapper's outputs are those, gated the same way (min build). The fill-data flops are
# cut to a shared input in both designs (their write logic is the same text, away from the fault).
[gold]
read_slang -D PYL2_CLIENTS=2 -D PYL2_BANKS=1 -D PYL2_WAYS=4 -D PYL2_KIB=128 -D PYL2_MSHRS=4 -D PYL2_DATA_BITS=256 @GOLD@/rtl/pkg/pyl2_pkg.sv @GOLD@/rtl/common/pyl2_rr_arb.sv @GOLD@/rtl/mshr/pyl2_fillq.sv @GOLD@/dv/mutants/eqy/pyl2_fillq_eqy.sv --top pyl2_fillq_eqy
prep -top pyl2_fillq_eqy
flatten
expose -input w:u_fillq.data_q
opt_clean

[gate]
read_slang -D PYL2_CLIENTS=2 -D PYL2_BANKS=1 -D PYL2_WAYS=4 -D PYL2_KIB=128 -D PYL2_MSHRS=4 -D PYL2_DATA_BITS=256 @GATE@/rtl/pkg/pyl2_pkg.sv @GATE@/rtl/common/pyl2_rr_arb.sv @GATE@/rtl/mshr/pyl2_fillq.sv @GOLD@/dv/mutants/eqy/pyl2_fillq_eqy.sv --top pyl2_fillq_eqy
prep -top pyl2_fillq_eqy
flatten
expose -input w:u_fillq.data_q
opt_clean

# the faulty pick and the ungated freed-entry nets differ by design: only the wrapper outputs match
[match *]
gold-nomatch *free_pick*
gold-nomatch *freed_line*
gold-nomatch *freed_gack_open*
gold-nomatch *freed_gack_id*
gold-nomatch *freed_replay*

# wide vectors as one partition each (bit partitions cost more to run than to prove)
[partition *]
merge *d_data_o* *d_data_o*
merge *dma_rd_o* *dma_rd_o*
merge *fwd_data_i* *fwd_data_i*
merge *dir_o* *dir_o*
merge *lane_data* *lane_data*
merge *err_line_o* *err_line_o*
merge *d_hdr_o* *d_hdr_o*
merge *gack_entry_o* *gack_entry_o*
merge *rd_data_o* *rd_data_o*
merge *line_o* *line_o*
merge *r_data_i* *r_data_i*
merge *wr_data_i* *wr_data_i*
merge *mshr_line_i* *mshr_line_i*
merge *mshr_dma_tag_i* *mshr_dma_tag_i*
merge *mshr_source_i* *mshr_source_i*

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
