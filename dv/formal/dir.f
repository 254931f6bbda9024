// Formal build of the directory harness: the pipe's S2 decision at formal sizes
-DPYL2_CLIENTS=2
-DPYL2_BANKS=4
-DPYL2_WAYS=2
-DPYL2_KIB=1
-DPYL2_DATA_BITS=256
-DPYL2_ADDR_BITS=32
-DPYL2_SOURCE_BITS=2
-DPYL2_FORMAL=1
-DPYL2_MSHRS=2
../../rtl/pkg/pyl2_pkg.sv
../../rtl/arrays/pyl2_plru_pick.sv
../../rtl/arrays/pyl2_plru_touch.sv
../../rtl/pipe/pyl2_pipe_pkg.sv
../../rtl/pipe/pyl2_pipe_decide.sv
pyl2_formal_dir.sv
