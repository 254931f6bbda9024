# Deliberate test bug: in an allocation's S1 cycle the wake unit matches the MSHR's old line.
# file: rtl/mshr/pyl2_mshr.sv
# run: unit mshr min
# expect: free_near_alloc_s1
# known: alloc-s1-bypass, no wake lost
339s/if (alloc_s1_valid) wake_line\[alloc_s1_id\] = pipe.alloc_req.line;/if (alloc_s1_valid) wake_line[alloc_s1_id] = mshr_line[alloc_s1_id];/
