// mshr unit bound checkers
pyl2_mshr_sva.sv
pyl2_fillq_sva.sv
pyl2_mshr_line_sva.sv
pyl2_mshr_file_sva.sv
pyl2_mshr_dma_sva.sv
pyl2_evict_sva.sv
pyl2_gack_sva.sv
pyl2_gack_turn_sva.sv
