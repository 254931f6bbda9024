// bank unit bound checkers (and the directory checker, which needs protocol-legal rows: the
// arrays bench writes any row)
pyl2_bank_dma_sva.sv
pyl2_bank_progress_sva.sv
../arrays/pyl2_dir_sva.sv
