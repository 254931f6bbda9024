// mem unit sources, in dependency order
pyl2_mem_slice.sv
pyl2_id_pool.sv
pyl2_mem_rd.sv
pyl2_mem_wr.sv
pyl2_mem.sv
