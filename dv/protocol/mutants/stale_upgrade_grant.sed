# Deliberate test bug: rule (5) dropped; AcquireM fromS always gets a dataless Grant, even when the requester lost its copy.
# model: races
s/if r\.op = A_ACQ_M_S & way\.sharer\[c\] then/if r.op = A_ACQ_M_S then/
