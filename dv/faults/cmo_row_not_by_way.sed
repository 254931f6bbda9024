# Deliberate test bug: the maintenance engine sends a walk's row op without its by-way flag (the two flag arguments swapped).
# file: rtl/cmo/pyl2_cmo.sv
# run: unit cmo min
# expect: row_ops_only_in_walks
222s/cmo_req(kind_q, 1'b1, 1'b1, /cmo_req(kind_q, 1'b0, 1'b1, /
