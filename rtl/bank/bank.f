// bank unit sources, in dependency order
pyl2_bank.sv
