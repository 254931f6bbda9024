# One bank at formal sizes (2 clients, 2 sets, 2 ways, 256-bit beats), bounded model checks
# safety: MSHRS=2, memory and clients may idle one cycle; mshr4: MSHRS=4, no idle cycles;
# progress: MSHRS=2, one line, no idle cycles, every accepted A answered within DONE_BOUND
# progress_deep, progress3: the same, bounds above the longest waits seen (1 line: 53, 3 lines: 90)
# reach_one, reach_two: the two-evict-refill cover as an assertion (bmc3 has no cover mode), with
# the last client quiet or both on an A budget; the engines with scorr first merge and drop the
# constant and equivalent registers (the data stand-in's) before bmc3
# victim_ahead: 3 lines, maintenance operations by address; a failure of victim_same_without_ahead
# is a trace in which victim choice without the ahead ways (the fault victim_ignores_ahead) differs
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
reach_one
reach_two
progress_deep
progress3
victim_ahead

[options]
safety: mode bmc
safety: depth 21
mshr4: mode bmc
mshr4: depth 18
owner: mode bmc
owner: depth 26
progress: mode bmc
progress: depth 28
progress_deep: mode bmc
progress_deep: depth 40
progress3: mode bmc
progress3: depth 48
progress_ind: mode prove
progress_ind: depth 24
progress_pdr: mode prove
reach_one: mode bmc
reach_one: depth 90
reach_two: mode bmc
reach_two: depth 90
cover: mode cover
cover: depth 16
cover_deep: mode cover
cover_deep: depth 30
cover_evict: mode cover
cover_evict: depth 80
victim_ahead: mode bmc
victim_ahead: depth 26
multiclock off
timeout 1500
cover_evict: timeout 7200
progress_ind: timeout 1800
progress_pdr: timeout 1800
progress_deep: timeout 2100
progress3: timeout 4200
reach_one: timeout 7200
reach_two: timeout 7200

[engines]
safety: abc scleanup; dc2; scorr; dc2; bmc3
mshr4: abc scleanup; dc2; scorr; dc2; bmc3
owner: abc bmc3
progress: abc scleanup; dc2; scorr; dc2; bmc3
progress_deep: abc scleanup; dc2; scorr; dc2; bmc3
progress3: abc scleanup; dc2; scorr; dc2; bmc3
progress_ind: smtbmc bitwuzla
progress_pdr: abc pdr
reach_one: abc scleanup; dc2; scorr; dc2; bmc3
reach_two: abc scleanup; dc2; scorr; dc2; bmc3
cover: smtbmc yices
cover_deep: smtbmc yices
cover_evict: btor btormc
victim_ahead: abc scleanup; dc2; scorr; dc2; bmc3

[script]
safety: read_slang -G MEM_WAIT=2 -G CLIENT_WAIT=2 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
mshr4: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -DPYL2_MSHRS=4 -F dv/formal/build.f --top pyl2_formal_bank
owner: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=1 -G ATOMICS=0 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
cover_deep: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=1 -G ATOMICS=0 -G COVER_DEEP=1 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
cover_evict: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=3 -G ATOMICS=0 -G COVER_DEEP=1 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
progress: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=1 -G ATOMICS=0 -G DONE_BOUND=22 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
progress_deep: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=1 -G ATOMICS=0 -G DONE_BOUND=53 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
progress3: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=3 -G ATOMICS=0 -G DONE_BOUND=90 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
progress_ind: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=1 -G ATOMICS=0 -G DONE_BOUND=22 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
progress_pdr: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=1 -G ATOMICS=0 -G DONE_BOUND=22 -DPYL2_MSHRS=2 -F dv/formal/build.f rtl/mshr/pyl2_mshr_file_sva.sv --top pyl2_formal_bank
reach_one: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=3 -G ATOMICS=0 -G COVER_DEEP=1 -G REACH=2 -G QUIET_AFTER=1 -G A_BUDGET=5 -G C_BUDGET=2 -G DONE_BOUND=255 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
reach_two: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=3 -G ATOMICS=0 -G COVER_DEEP=1 -G REACH=2 -G A_BUDGET=3 -G C_BUDGET=1 -G DONE_BOUND=255 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
cover: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -DPYL2_MSHRS=2 -F dv/formal/build.f --top pyl2_formal_bank
victim_ahead: read_slang -G MEM_WAIT=1 -G CLIENT_WAIT=1 -G LINES_USED=3 -G CMO_OPS=1 -DPYL2_MSHRS=2 -F dv/formal/build.f dv/formal/pyl2_formal_victim_check.sv --top pyl2_formal_bank
prep -top pyl2_formal_bank
memory_map
opt -fast
# registers without reset start at 0 (reset is applied in the first cycle either way)
setundef -zero -init

[files]
dv/formal .
rtl ../../rtl
