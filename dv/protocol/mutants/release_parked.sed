# Deliberate test bug: a Release or ReleaseData that meets a locked line waits instead of being absorbed.
# model: races
s/^     cl\[c\]\.d\.count < D_DEPTH)$/     cl[c].d.count < D_DEPTH \& !line_held(cl[c].c.entry[0].line))/
