# Deliberate test bug: the DMA port's RDATA is taken from the R register slice's input, not its output.
# file: rtl/fabric/pyl2_dma_read.sv
# run: unit dma min
# expect: u_dma_sva.u_r.payload_stable_until_ready
354s/assign dma_rdata_o = r_out.data;/assign dma_rdata_o = r_in.data;/
