// cmo unit sources
pyl2_cmo.sv
