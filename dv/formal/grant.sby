# Grant delivery on the fill queue, grant-ack table, D pool and D lanes (MSHRS 2): every grant of
# a fill entry and every opened pool slot reaches its client within a bound, unbounded (pdr)
[tasks]
lemmas
prove
prove_fast
pool_fast
pool_ind
pool_cover
fill_pdr
fill_ind
fill_cover
cover
tight_fill
tight_pool
wait_ind
fill_retry_ind
fill_retry_cover

[options]
lemmas: mode prove
lemmas: depth 4
prove: mode prove
prove_fast: mode prove
pool_fast: mode prove
pool_ind: mode prove
pool_ind: depth 3
pool_cover: mode cover
pool_cover: depth 20
fill_pdr: mode prove
fill_ind: mode prove
fill_ind: depth 3
fill_cover: mode cover
fill_cover: depth 20
cover: mode cover
cover: depth 30
tight_fill: mode bmc
tight_fill: depth 16
tight_pool: mode bmc
tight_pool: depth 16
wait_ind: mode prove
wait_ind: depth 4
fill_retry_ind: mode prove
fill_retry_ind: depth 3
fill_retry_cover: mode cover
fill_retry_cover: depth 20
multiclock off
timeout 1800

[engines]
lemmas: smtbmc bitwuzla
prove: abc scleanup; dc2; scorr; dc2; pdr
prove_fast: abc scleanup; dc2; scorr; dc2; pdr
pool_fast: abc scleanup; dc2; scorr; dc2; pdr
pool_ind: smtbmc bitwuzla
pool_cover: smtbmc bitwuzla
fill_pdr: abc scleanup; dc2; scorr; dc2; pdr
fill_ind: smtbmc bitwuzla
fill_cover: smtbmc bitwuzla
tight_fill: abc bmc3
tight_pool: abc bmc3
cover: smtbmc bitwuzla
wait_ind: smtbmc bitwuzla
fill_retry_ind: smtbmc bitwuzla
fill_retry_cover: smtbmc bitwuzla

[script]
lemmas: read_slang -G CHECK_BOUNDS=0 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
prove: read_slang -G RETRY_REPLAY=0 -G ASSUME_LEMMAS=1 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
prove_fast: read_slang -G RETRY_REPLAY=0 -G ASSUME_LEMMAS=1 -G BEAT_WAIT=1 -G HANDOFF_WAIT=1 -G LOAD_WAIT=1 -G POOL_BEAT_WAIT=1 -G ASK_WAIT=1 -G E_WAIT=1 -G DMA_WAIT=1 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
pool_fast: read_slang -G CHECK_BOUNDS=4 -G CHECK_SAFETY=0 -G ASSUME_LEMMAS=1 -G BEAT_WAIT=1 -G HANDOFF_WAIT=1 -G LOAD_WAIT=1 -G POOL_BEAT_WAIT=1 -G ASK_WAIT=1 -G E_WAIT=1 -G DMA_WAIT=1 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
pool_ind: read_slang -G CHECK_BOUNDS=4 -G CHECK_SAFETY=0 -G POOL_INVARIANTS=1 -G POOL_BOUND=20 -G ASSUME_LEMMAS=1 -G BEAT_WAIT=1 -G HANDOFF_WAIT=1 -G LOAD_WAIT=1 -G POOL_BEAT_WAIT=1 -G ASK_WAIT=1 -G E_WAIT=1 -G DMA_WAIT=1 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
fill_ind: read_slang -G RETRY_REPLAY=0 -G CHECK_BOUNDS=5 -G CHECK_SAFETY=0 -G POOL_INVARIANTS=1 -G FILL_INVARIANTS=1 -G STARVE_WAIT=0 -G AGE_W=10 -G FILL_BOUND=664 -G POOL_BOUND=20 -G ASSUME_LEMMAS=1 -G BEAT_WAIT=1 -G HANDOFF_WAIT=1 -G LOAD_WAIT=1 -G POOL_BEAT_WAIT=1 -G ASK_WAIT=1 -G E_WAIT=1 -G DMA_WAIT=1 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
fill_retry_ind: read_slang -G RETRY_REPLAY=1 -G REPLAY_WAIT=1 -G CHECK_BOUNDS=5 -G CHECK_SAFETY=0 -G POOL_INVARIANTS=1 -G FILL_INVARIANTS=1 -G STARVE_WAIT=0 -G AGE_W=12 -G FILL_BOUND=2260 -G POOL_BOUND=20 -G ASSUME_LEMMAS=1 -G BEAT_WAIT=1 -G HANDOFF_WAIT=1 -G LOAD_WAIT=1 -G POOL_BEAT_WAIT=1 -G ASK_WAIT=1 -G E_WAIT=1 -G DMA_WAIT=1 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
fill_retry_cover: read_slang -G RETRY_REPLAY=1 -G REPLAY_WAIT=1 -G CHECK_BOUNDS=5 -G CHECK_SAFETY=0 -G POOL_INVARIANTS=1 -G FILL_INVARIANTS=1 -G STARVE_WAIT=0 -G AGE_W=12 -G FILL_BOUND=2260 -G POOL_BOUND=20 -G ASSUME_LEMMAS=1 -G BEAT_WAIT=1 -G HANDOFF_WAIT=1 -G LOAD_WAIT=1 -G POOL_BEAT_WAIT=1 -G ASK_WAIT=1 -G E_WAIT=1 -G DMA_WAIT=1 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
fill_cover: read_slang -G RETRY_REPLAY=0 -G CHECK_BOUNDS=5 -G CHECK_SAFETY=0 -G POOL_INVARIANTS=1 -G FILL_INVARIANTS=1 -G STARVE_WAIT=0 -G AGE_W=10 -G FILL_BOUND=664 -G POOL_BOUND=20 -G ASSUME_LEMMAS=1 -G BEAT_WAIT=1 -G HANDOFF_WAIT=1 -G LOAD_WAIT=1 -G POOL_BEAT_WAIT=1 -G ASK_WAIT=1 -G E_WAIT=1 -G DMA_WAIT=1 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
pool_cover: read_slang -G CHECK_BOUNDS=4 -G CHECK_SAFETY=0 -G POOL_INVARIANTS=1 -G POOL_BOUND=20 -G ASSUME_LEMMAS=1 -G BEAT_WAIT=1 -G HANDOFF_WAIT=1 -G LOAD_WAIT=1 -G POOL_BEAT_WAIT=1 -G ASK_WAIT=1 -G E_WAIT=1 -G DMA_WAIT=1 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
fill_pdr: read_slang -G RETRY_REPLAY=0 -G CHECK_BOUNDS=1 -G CHECK_SAFETY=0 -G ASSUME_LEMMAS=1 -G ASSUME_POOL_INVARIANTS=1 -G POOL_BOUND=20 -G BEAT_WAIT=1 -G HANDOFF_WAIT=1 -G LOAD_WAIT=1 -G POOL_BEAT_WAIT=1 -G ASK_WAIT=1 -G E_WAIT=1 -G DMA_WAIT=1 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
cover: read_slang -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
tight_fill: read_slang -G FILL_BOUND=3 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
tight_pool: read_slang -G POOL_BOUND=2 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
wait_ind: read_slang -G CHECK_BOUNDS=0 -G CHECK_SAFETY=0 -G ASSUME_LEMMAS=1 -G WAIT_INVARIANTS=1 -DPYL2_MSHRS=2 -F dv/formal/grant.f --top pyl2_formal_grant
prep -top pyl2_formal_grant
memory_map
opt -fast
setundef -anyseq -undriven

[files]
dv/formal .
rtl ../../rtl
