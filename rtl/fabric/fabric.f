// fabric unit sources, in dependency order
pyl2_fabric.sv
