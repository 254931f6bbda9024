// top unit bound checkers
pyl2_top_sva.sv
pyl2_bank_d_sva.sv
