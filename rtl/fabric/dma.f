// I/O adapter sources, in dependency order
pyl2_dma_pkg.sv
pyl2_dma_write.sv
pyl2_dma_read.sv
pyl2_dma_issue.sv
pyl2_dma.sv
