// Formal build of the line-lock harness: MSHR file, work issue and lock cam at formal sizes
-DPYL2_CLIENTS=2
-DPYL2_BANKS=4
-DPYL2_WAYS=2
-DPYL2_KIB=1
-DPYL2_DATA_BITS=256
-DPYL2_ADDR_BITS=32
-DPYL2_SOURCE_BITS=2
-DPYL2_FORMAL=1
../../rtl/pkg/pyl2_pkg.sv
../../rtl/common/pyl2_rr_arb.sv
../../rtl/mshr/pyl2_mshr_lock.sv
../../rtl/mshr/pyl2_mshr_work.sv
../../rtl/mshr/pyl2_mshr_file.sv
../../rtl/mshr/pyl2_mshr_file_sva.sv
pyl2_formal_lock.sv
