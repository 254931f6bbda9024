// mem unit bound checkers
pyl2_id_pool_sva.sv
pyl2_mem_rd_sva.sv
pyl2_mem_wr_sva.sv
pyl2_mem_sva.sv
