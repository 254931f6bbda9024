# m03 (pyl2_cmo, error_q reset to one): equivalence from reset on the min build, as pyl2_csr reads
# the engine: cmo_error_i is used only as cmo_finish_i && cmo_error_i (IRQ and CMO_STATUS set
# terms; pyl2_top wires error_o to nothing else), so the wrapper's outputs are finish and
# finish && error. error_q differs only in PH_IDLE before the first start, which reloads it.
[gold]
read_slang -D PYL2_CLIENTS=2 -D PYL2_BANKS=1 -D PYL2_WAYS=4 -D PYL2_KIB=128 -D PYL2_MSHRS=4 -D PYL2_DATA_BITS=256 @GOLD@/rtl/pkg/pyl2_pkg.sv @GOLD@/rtl/if/pyl2_cmo_if.sv @GOLD@/rtl/common/pyl2_fifo.sv @GOLD@/rtl/cmo/pyl2_cmo.sv @GOLD@/dv/mutants/eqy/pyl2_cmo_eqy.sv --top pyl2_cmo_eqy
prep -top pyl2_cmo_eqy
flatten
opt_clean
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[gate]
read_slang -D PYL2_CLIENTS=2 -D PYL2_BANKS=1 -D PYL2_WAYS=4 -D PYL2_KIB=128 -D PYL2_MSHRS=4 -D PYL2_DATA_BITS=256 @GATE@/rtl/pkg/pyl2_pkg.sv @GATE@/rtl/if/pyl2_cmo_if.sv @GATE@/rtl/common/pyl2_fifo.sv @GATE@/rtl/cmo/pyl2_cmo.sv @GOLD@/dv/mutants/eqy/pyl2_cmo_eqy.sv --top pyl2_cmo_eqy
prep -top pyl2_cmo_eqy
flatten
opt_clean
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

# error_q holds different values in PH_IDLE: it and the phase and finish flops that gate it
# are proved as one sequential unit
[match *]
gold-nomatch *error_q*
gold-nomatch *phase_q*
gold-nomatch *finish_q*
gold-nomatch engine_error
gold-nomatch u_cmo.error_o
gold-nomatch u_cmo.finish_o

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
