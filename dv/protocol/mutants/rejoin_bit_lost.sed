# Deliberate test bug: the fill entry records released clients and the FILL pass subtracts them, so a client that released and joined again is missing from the row (design review R23).
# model: races
s/^    sharer: array\[client_t\] of boolean;  -- live sharer vector (until the FILL pass)$/&\n    released: array[client_t] of boolean;/
s/^              e\.sharer\[c\] := false;$/&\n              e.released[c] := true;/
s/^    for t: client_t do way\.sharer\[t\] := e\.sharer\[t\]; end;$/    for t: client_t do way.sharer[t] := e.sharer[t] \& !e.released[t]; end;/
s/^    for t: client_t do e\.sharer\[t\] := false; end;$/    for t: client_t do e.sharer[t] := false; e.released[t] := false; end;/
