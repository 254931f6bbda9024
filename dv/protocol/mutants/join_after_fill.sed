# Deliberate test bug: AcquireS secondaries still join a fill after its FILL pass has written the row (design review R22).
# model: races
s/^          if r\.phase = PH_WAIT & e\.valid & e\.line = r\.line & !e\.written then$/          if r.phase = PH_WAIT \& e.valid \& e.line = r.line then/
