# Deliberate test bug: a D lane's slot number is encoded over the pipe pool's slots only, so a fill slot reads as slot 0.
# file: rtl/bank/pyl2_d_lanes.sv
# run: unit fabric min
# expect: lane_reads_its_slot
105s/for (int unsigned s = 0; s < DSLOTS; s++) begin/for (int unsigned s = 0; s < DPOOL; s++) begin/
