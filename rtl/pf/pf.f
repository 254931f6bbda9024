// prefetcher sources
pyl2_pf.sv
