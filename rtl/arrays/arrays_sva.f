// arrays unit bound checkers
pyl2_tagdir_sva.sv
pyl2_data_sva.sv
