// csr unit sources, in dependency order
pyl2_csr.sv
