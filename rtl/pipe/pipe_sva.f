// pipe unit bound checkers
pyl2_pipe_sva.sv
