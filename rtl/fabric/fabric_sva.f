// fabric unit bound checkers
pyl2_fabric_sva.sv
pyl2_d_return_sva.sv
