# Deliberate test bug: ProbeAckData counts as an ack but its data is not written into the line's way.
# model: races
s/^                way\.data := msg\.data;  -- probe data goes into the line's way before the ack counts$/                -- probe data dropped/
