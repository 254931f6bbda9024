// cmo unit bound checkers
pyl2_cmo_sva.sv
