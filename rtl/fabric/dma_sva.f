// I/O adapter bound checkers
pyl2_dma_sva.sv
