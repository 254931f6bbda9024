# Deliberate test bug: read beats for the D pool go to the slot after the one their message booked.
# file: rtl/pipe/pyl2_pipe_dpath.sv
# run: unit pipe min
# expect: dpool_beat_only_while_due
308s/assign dslot_id_o = tag_s5.dslot;/assign dslot_id_o = tag_s5.dslot + 1'b1;/
