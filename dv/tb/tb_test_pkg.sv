// Test side of the testbench: helpers and every test as methods of one runner class
// (class methods compile to separate functions, so the tests stay small in C++).

`include "tb_miss_phases.sv"

package tb_test_pkg;
  import tb_pkg::*;

  class tb_runner;
`include "tb_tasks.svh"
`include "tests_directed.svh"
`include "tests_random.svh"
`include "tests_errors.svh"
`include "tests_bench.svh"
`include "tests_review.svh"
`include "tests_dma.svh"
`include "tests_cmo.svh"
`include "tests_pf.svh"
`include "tests_races.svh"
`include "tests_faults.svh"
`include "tests_merge.svh"
`include "tests_faults2.svh"
`include "tests_review_cmo.svh"
`include "tests_review_pf.svh"
`include "tests_faults3.svh"
`include "tests_starve.svh"
`include "tests_sizes.svh"
`include "tests_cmo_traffic.svh"
`include "tests_memfault.svh"
`include "tests_c_corrupt.svh"
`include "tests_c_stream.svh"
`include "tests_amo_park.svh"
`include "tests_scrub_rate.svh"
`include "tests_set_wait.svh"
`include "tests_gack_wait.svh"
  endclass

endpackage
