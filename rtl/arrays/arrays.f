// arrays unit sources, in dependency order
pyl2_secded_pkg.sv
pyl2_secded_enc.sv
pyl2_secded_dec.sv
pyl2_plru_pick.sv
pyl2_plru_touch.sv
pyl2_amo.sv
pyl2_tagdir.sv
pyl2_data.sv
