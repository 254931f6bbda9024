# Deliberate test bug: the client silently drops a line it is upgrading (AcquireM fromS outstanding).
# model: races
s/^    (ln\.state = L1_S | ln\.state = L1_E) & ln\.pend = P_NONE$/    (ln.state = L1_S | ln.state = L1_E) \& (ln.pend = P_NONE | ln.pend = P_ACQ_M_S)/
