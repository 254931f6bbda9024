# Deliberate test bug: an AcquireS joins a fill although another request is parked on the line (design review R24).
# model: races
s/^              if waiters\[r\.line\]\.count = 0 then$/              if true then/
