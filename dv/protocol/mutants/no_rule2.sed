# Deliberate test bug: rule (2) dropped; a grant-ack entry no longer holds the line lock, so the next transaction may probe a client whose grant is not yet acknowledged.
# model: races
/if grant_ack\[g\].valid & grant_ack\[g\].line = l then return true; end;/d
s/assert !(exists g: ga_t do grant_ack\[g\].valid & grant_ack\[g\].client = t &/assert true | !(exists g: ga_t do grant_ack[g].valid \& grant_ack[g].client = t \&/
s/if exists g: ga_t do grant_ack\[g\].valid & grant_ack\[g\].line = l end then return false; end;/-- lock check of grant-ack entries removed/
s/return fills <= 1 & acks <= 1;/return fills <= 1;/
