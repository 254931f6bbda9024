// Pyay-L2 RTL, in compile order (paths relative to this file)
pkg/pyl2_pkg.sv
if/pyl2_acand_if.sv
if/pyl2_c_if.sv
if/pyl2_e_if.sv
if/pyl2_b_if.sv
if/pyl2_dslot_if.sv
if/pyl2_dlane_if.sv
if/pyl2_mem_if.sv
if/pyl2_tagdir_if.sv
if/pyl2_data_if.sv
if/pyl2_pipe_mshr_if.sv
if/pyl2_cmo_if.sv
if/pyl2_dma_if.sv
common/pyl2_fifo.sv
common/pyl2_rr_arb.sv
common/pyl2_sram_1p.sv
common/pyl2_sram_1r1w.sv
-F arrays/arrays.f
-F pipe/pipe.f
-F mshr/mshr.f
-F pf/pf.f
-F bank/bank.f
-F fabric/fabric.f
-F fabric/dma.f
-F mem/mem.f
-F csr/csr.f
-F cmo/cmo.f
// D lane select of each bank, beside it in pyl2_top
bank/pyl2_d_lanes.sv
top/pyl2_top.sv
