# Deliberate test bug: the maintenance engine's row credit is not spent when a row op is loaded, so row answers can outrun the row queue.
# file: rtl/cmo/pyl2_cmo.sv
# run: unit cmo default
# expect: row_answer_has_a_place
186s/row_credit_q\[b\] <= ROW_CREDIT_W'(32'(row_credit_q\[b\]) - 32'(load_row) +/row_credit_q[b] <= ROW_CREDIT_W'(32'(row_credit_q[b]) +/
