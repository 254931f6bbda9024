// Bound checker modules (simulation and formal only)
sva/pyl2_handshake_sva.sv
sva/pyl2_fifo_sva.sv
