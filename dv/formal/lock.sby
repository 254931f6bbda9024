# One MSHR per request line, unbounded (k-induction), on the MSHR file, work issue and lock cam
[tasks]
lock2
lock4
cover
progress
progress_ind: progress
progress_cover
progress_fill

[options]
lock2: mode prove
lock4: mode prove
progress: mode prove
lock2: depth 4
lock4: depth 4
progress: depth 12
progress_fill: mode prove
progress_fill: depth 12
progress_cover: mode cover
progress_cover: depth 40
cover: mode cover
cover: depth 18
timeout 600
lock4: timeout 3000
progress: timeout 1800
progress_fill: timeout 3600
progress_cover: timeout 1800
cover: timeout 1800

[engines]
~progress_ind: smtbmc bitwuzla
progress_ind: smtbmc --induction bitwuzla

[script]
lock2: read_slang -DPYL2_MSHRS=2 -F dv/formal/lock.f --top pyl2_formal_lock
lock4: read_slang -DPYL2_MSHRS=4 -F dv/formal/lock.f --top pyl2_formal_lock
progress: read_slang -G PROGRESS=1 -DPYL2_MSHRS=2 -F dv/formal/lock.f --top pyl2_formal_lock
# the fill bound of the grant proof (FREE_BOUND, grant.sby) in place of FILL_WAIT 4
progress_fill: read_slang -G PROGRESS=1 -G FILL_WAIT=126 -DPYL2_MSHRS=2 -F dv/formal/lock.f --top pyl2_formal_lock
progress_cover: read_slang -G PROGRESS=1 -DPYL2_MSHRS=2 -F dv/formal/lock.f --top pyl2_formal_lock
cover: read_slang -DPYL2_MSHRS=4 -F dv/formal/lock.f --top pyl2_formal_lock
prep -top pyl2_formal_lock
memory_map
opt -fast
setundef -anyseq -undriven

[files]
dv/formal .
rtl ../../rtl
