// top unit bound checkers
pyl2_dma_stub_sva.sv
