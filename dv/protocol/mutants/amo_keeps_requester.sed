# Deliberate test bug: an AMO recalls every copy except the requester's own.
# model: races
s/r\.to_probe\[t\] := true;                          -- recall every copy, the requester's too/r.to_probe[t] := t != r.client | r.kind = M_DMA_WR;/
