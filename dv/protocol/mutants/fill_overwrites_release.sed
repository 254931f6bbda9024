# Deliberate test bug: a ReleaseData that meets an unwritten fill is acknowledged but its data is not merged into the fill entry, so the FILL pass writes the memory data over the store (the race in the protocol findings).
# model: races
s/^                e\.data := msg\.data;$/                -- release data dropped/
