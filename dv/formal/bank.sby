# One bank at formal sizes (2 clients, 2 sets, 2 ways, 256-bit beats), bounded model checks
# safety: MSHRS=2, memory and clients may idle one cycle; mshr4: MSHRS=4, no idle cycles;
# progress: MSHRS=2, one line, no idle cycles, every accepted A answered within DONE_BOUND
[tasks]
safety
mshr4
owner
progress
cover
cover_deep
cover_evict
progress_ind
progress_pdr

[options]
safety: mode bmc
safety: depth 21
mshr4: mode bmc
mshr4: depth 18
owner: mode bmc
owner: depth 26
progress: mode bmc
progress: depth 28
progress_ind: mode prove
progress_ind: depth 24
progress_pdr: mode prove
cover: mode cover
cover: depth 16
cover_deep: mode cover
cover_deep: depth 30
cover_evict: mode cover
cover_evict: depth 80
multiclock off
timeout 1500
cover_evict: timeout 7200
progress_ind: timeout 1800
progress_pdr: timeout 1800

[engines]
safety: abc bmc3
mshr4: abc bmc3
owner: abc bmc3
progress: abc bmc3
progress_ind: smtbmc bitwuzla
progress_pdr: abc pdr
cover: smtbmc yices
cover_deep: smtbmc yices
cover_evict: btor btormc

[script]
safety: read_slang -G MEM_WAIT=2 -G CLIENT_WAIT=2 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
mshr4: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -DPYL2_MSHRS=4 -F dv/formal/build.f --top pyl2_formal_bank
owner: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=1 -G ATOMICS=0 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
cover_deep: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=1 -G ATOMICS=0 -G COVER_DEEP=1 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
cover_evict: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=3 -G ATOMICS=0 -G COVER_DEEP=1 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
progress: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=1 -G ATOMICS=0 -G DONE_BOUND=22 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
progress_ind: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=1 -G ATOMICS=0 -G DONE_BOUND=22 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
progress_pdr: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=1 -G ATOMICS=0 -G DONE_BOUND=22 -DPYL2_MSHRS=2 -F dv/formal/build.f rtl/mshr/pyl2_mshr_file_sva.sv --top pyl2_formal_bank
cover: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
prep -top pyl2_formal_bank
memory_map
opt -fast
# registers without reset start at 0 (reset is applied in the first cycle either way)
setundef -zero -init

[files]
dv/formal .
rtl ../../rtl
