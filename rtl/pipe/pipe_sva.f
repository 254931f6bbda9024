// pipe unit bound checkers
pyl2_pipe_sva.sv
pyl2_decide_sva.sv
