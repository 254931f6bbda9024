// Bound checker modules (simulation and formal only), paths relative to this file
sva/pyl2_handshake_sva.sv
sva/pyl2_fifo_sva.sv
-F arrays/arrays_sva.f
-F pipe/pipe_sva.f
-F mshr/mshr_sva.f
-F pf/pf_sva.f
-F bank/bank_sva.f
-F fabric/fabric_sva.f
-F fabric/dma_sva.f
-F mem/mem_sva.f
-F csr/csr_sva.f
-F cmo/cmo_sva.f
bank/pyl2_d_lanes_sva.sv
-F top/top_sva.f
