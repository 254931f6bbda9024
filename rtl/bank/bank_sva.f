// bank unit bound checkers
pyl2_bank_dma_sva.sv
pyl2_bank_progress_sva.sv
