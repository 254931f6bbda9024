// Formal build of one bank: the RTL bank sources with the data arrays replaced by
// the stand-in here, the formal checkers and the harness (paths relative to this file)
../../rtl/pkg/pyl2_pkg.sv
../../rtl/if/pyl2_acand_if.sv
../../rtl/if/pyl2_c_if.sv
../../rtl/if/pyl2_e_if.sv
../../rtl/if/pyl2_b_if.sv
../../rtl/if/pyl2_dslot_if.sv
../../rtl/if/pyl2_mem_if.sv
../../rtl/if/pyl2_tagdir_if.sv
../../rtl/if/pyl2_data_if.sv
../../rtl/if/pyl2_pipe_mshr_if.sv
../../rtl/if/pyl2_dma_if.sv
../../rtl/common/pyl2_fifo.sv
../../rtl/common/pyl2_rr_arb.sv
../../rtl/common/pyl2_sram_1p.sv
../../rtl/common/pyl2_sram_1r1w.sv
../../rtl/arrays/pyl2_secded_pkg.sv
../../rtl/arrays/pyl2_plru_pick.sv
../../rtl/arrays/pyl2_plru_touch.sv
../../rtl/arrays/pyl2_tagdir.sv
pyl2_data.sv
-F ../../rtl/pipe/pipe.f
-F ../../rtl/mshr/mshr.f
-F ../../rtl/pf/pf.f
-F ../../rtl/bank/bank.f
pyl2_formal_dir_check.sv
pyl2_formal_mshr_check.sv
pyl2_formal_bank.sv
