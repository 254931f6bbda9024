// prefetcher bound checkers
pyl2_pf_sva.sv
