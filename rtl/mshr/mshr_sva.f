// mshr unit bound checkers
pyl2_mshr_sva.sv
