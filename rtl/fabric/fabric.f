// fabric unit sources, in dependency order
pyl2_client_a.sv
pyl2_client_c.sv
pyl2_c_arb.sv
pyl2_e_route.sv
pyl2_b_deliver.sv
pyl2_d_order.sv
pyl2_d_return.sv
pyl2_fabric.sv
