# S0 reservations of C and MSHR work taken whether or not that op goes: @GOLD@ is the tree before
# the change, @GATE@ the tree with it, min build. Equivalent because A, prefetch and scrub issue
# only when neither C nor the work op does. Run: git archive f84a99d rtl dv/mutants/eqy | tar -x -C
# <gold>; sed the two paths in; eqy -j 1 -f -d run s0.eqy (equivalent, about 80 s).
[gold]
read_slang -D PYL2_CLIENTS=2 -D PYL2_BANKS=1 -D PYL2_WAYS=4 -D PYL2_KIB=128 -D PYL2_MSHRS=4 -D PYL2_DATA_BITS=256 @GOLD@/rtl/pkg/pyl2_pkg.sv @GOLD@/rtl/pipe/pyl2_pipe_pkg.sv @GOLD@/rtl/if/pyl2_acand_if.sv @GOLD@/rtl/common/pyl2_rr_arb.sv @GOLD@/rtl/pipe/pyl2_pipe_s0_arb.sv @GATE@/dv/mutants/eqy/pyl2_s0_arb_eqy.sv --top pyl2_s0_arb_eqy
prep -top pyl2_s0_arb_eqy
memory_map
flatten
opt_clean
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[gate]
read_slang -D PYL2_CLIENTS=2 -D PYL2_BANKS=1 -D PYL2_WAYS=4 -D PYL2_KIB=128 -D PYL2_MSHRS=4 -D PYL2_DATA_BITS=256 @GATE@/rtl/pkg/pyl2_pkg.sv @GATE@/rtl/pipe/pyl2_pipe_pkg.sv @GATE@/rtl/if/pyl2_acand_if.sv @GATE@/rtl/common/pyl2_rr_arb.sv @GATE@/rtl/pipe/pyl2_pipe_s0_arb.sv @GATE@/dv/mutants/eqy/pyl2_s0_arb_eqy.sv --top pyl2_s0_arb_eqy
prep -top pyl2_s0_arb_eqy
memory_map
flatten
opt_clean
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

# only the ports are compared: the reservations inside differ in cycles that issue C or work,
# and so do the A-side terms built on them, in one partition from reset
[match *]
gold-nomatch u_s0.*

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
