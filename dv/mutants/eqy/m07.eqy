# m07: reset value of the open line buffer's burst pointer, read only while the buffer is open.
# Line-buffer storage is cut in both designs; its write inputs are match points proved here.
[gold]
read_slang -D PYL2_CLIENTS=2 -D PYL2_BANKS=1 -D PYL2_WAYS=4 -D PYL2_KIB=128 -D PYL2_MSHRS=4 -D PYL2_DATA_BITS=256 @GOLD@/rtl/pkg/pyl2_pkg.sv @GOLD@/rtl/fabric/pyl2_dma_pkg.sv @GOLD@/rtl/fabric/pyl2_dma_write.sv --top pyl2_dma_write
hierarchy -top pyl2_dma_write
proc
delete r:MEMID=\buf_data_q r:MEMID=\buf_strb_q
prep -top pyl2_dma_write
memory_map
opt_clean

[gate]
read_slang -D PYL2_CLIENTS=2 -D PYL2_BANKS=1 -D PYL2_WAYS=4 -D PYL2_KIB=128 -D PYL2_MSHRS=4 -D PYL2_DATA_BITS=256 @GATE@/rtl/pkg/pyl2_pkg.sv @GATE@/rtl/fabric/pyl2_dma_pkg.sv @GATE@/rtl/fabric/pyl2_dma_write.sv --top pyl2_dma_write
hierarchy -top pyl2_dma_write
proc
delete r:MEMID=\buf_data_q r:MEMID=\buf_strb_q
prep -top pyl2_dma_write
memory_map
opt_clean

# The pointer, the open flag and the close strobe are proved as one sequential unit
[match pyl2_dma_write]
gold-nomatch open_burst_q
gate-nomatch open_burst_q
gold-nomatch open_valid_q
gate-nomatch open_valid_q
gold-nomatch close
gate-nomatch close

[collect *]
join *
bind op_valid_o

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
