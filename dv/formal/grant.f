// Formal build of the grant-delivery harness: fill queue, grant-ack table, D pool and D lanes
-DPYL2_CLIENTS=2
-DPYL2_BANKS=4
-DPYL2_WAYS=2
-DPYL2_KIB=1
-DPYL2_DATA_BITS=256
-DPYL2_ADDR_BITS=32
-DPYL2_SOURCE_BITS=2
-DPYL2_FORMAL=1
../../rtl/pkg/pyl2_pkg.sv
../../rtl/pipe/pyl2_pipe_pkg.sv
../../rtl/if/pyl2_dslot_if.sv
../../rtl/if/pyl2_dlane_if.sv
../../rtl/common/pyl2_rr_arb.sv
../../rtl/mshr/pyl2_gack.sv
../../rtl/mshr/pyl2_fillq.sv
../../rtl/pipe/pyl2_pipe_dpool.sv
../../rtl/fabric/pyl2_d_order.sv
../../rtl/bank/pyl2_d_lanes.sv
pyl2_formal_grant.sv
