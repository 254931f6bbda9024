// csr unit bound checkers
pyl2_csr_sva.sv
