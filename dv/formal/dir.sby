# Single writer in the directory, unbounded: every row write and grant of the S2 decision
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 1
timeout 600

[engines]
smtbmc yices

[script]
read_slang -F dv/formal/dir.f --top pyl2_formal_dir
prep -top pyl2_formal_dir
memory_map
opt -fast
setundef -anyseq -undriven

[files]
dv/formal .
rtl ../../rtl
