// bank unit sources, in dependency order
pyl2_bank_dma.sv
pyl2_bank.sv
