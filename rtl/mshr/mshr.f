// mshr unit sources, in dependency order
pyl2_gack.sv
pyl2_probe.sv
pyl2_fillq.sv
pyl2_evict.sv
pyl2_mshr_lock.sv
pyl2_mshr_wake.sv
pyl2_mshr_work.sv
pyl2_mshr_file.sv
pyl2_mshr_dma.sv
pyl2_mshr_wr_mux.sv
pyl2_mshr.sv
