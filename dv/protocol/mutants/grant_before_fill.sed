# Deliberate test bug: a fill's GrantData completes before the fill is written into the array (the race recorded in the protocol findings).
# model: eviction
s/return fillq\[f\]\.written & free_ga_exists()/return free_ga_exists()/
