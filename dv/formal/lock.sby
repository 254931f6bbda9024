# One MSHR per request line, unbounded (k-induction), on the MSHR file, work issue and lock cam
[tasks]
lock2
lock4
cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 18
timeout 600
lock4: timeout 3000
cover: timeout 1800

[engines]
smtbmc bitwuzla

[script]
lock2: read_slang -DPYL2_MSHRS=2 -F dv/formal/lock.f --top pyl2_formal_lock
lock4: read_slang -DPYL2_MSHRS=4 -F dv/formal/lock.f --top pyl2_formal_lock
cover: read_slang -DPYL2_MSHRS=4 -F dv/formal/lock.f --top pyl2_formal_lock
prep -top pyl2_formal_lock
memory_map
opt -fast
setundef -anyseq -undriven

[files]
dv/formal .
rtl ../../rtl
