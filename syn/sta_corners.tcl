# Setup and hold timing at the WC and BC corners (OpenSTA in OpenROAD), run by ORFS's
# run target; writes one report per corner and check into PYL2_STA_DIR.
source $::env(SCRIPTS_DIR)/load.tcl

set sta_dir $::env(PYL2_STA_DIR)
set stage $::env(PYL2_STA_STAGE)
file mkdir $sta_dir

if { $stage == "netlist" } {
  load_design 1_2_yosys.v 1_2_yosys.sdc
  # No buffer trees before placement: the reset net reaches every control flop
  # from one port, so time data paths only (the layout times reset too)
  set_false_path -from [get_ports rst_ni]
} else {
  # PYL2_STA_SDC: another SDC in the results folder, to time a finished layout again
  load_design 6_final.odb [expr {[info exists ::env(PYL2_STA_SDC)] ? $::env(PYL2_STA_SDC) : "6_final.sdc"}]
  set_propagated_clock [all_clocks]
  if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
    read_spef $::env(RESULTS_DIR)/6_final.spef
  } else {
    estimate_parasitics -global_routing
  }
  # Signal nets with two or more pins and no detailed-route wire
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] != "SIGNAL" } { continue }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } { continue }
    if { [$net getWire] == "NULL" } {
      incr unrouted
      if { $unrouted <= 20 } { puts "unrouted: [$net getName]" }
    }
  }
  set fh [open $sta_dir/route_unrouted.txt w]
  puts $fh "unrouted_nets $unrouted"
  close $fh
}

set fields {fanout cap slew}
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set name [expr { $check == "max" ? "setup" : "hold" }]
    set report_file $sta_dir/${stage}_${name}_${corner}.rpt
    # Ten worst paths to distinct endpoints
    report_checks -corner $corner -path_delay $check -group_path_count 10 \
      -endpoint_path_count 1 -fields $fields -digits 1 > $report_file
    puts "wrote $report_file"
  }
  # Register to register (macros included): the ports carry a fixed 30% budget; on a whole
  # netlist the hold report holds the paths between units
  foreach check {max min} {
    set name [expr { $check == "max" ? "setup" : "hold" }]
    set report_file $sta_dir/${stage}_${name}_internal_${corner}.rpt
    report_checks -corner $corner -path_delay $check -from [all_registers] -to [all_registers] \
      -group_path_count 10 -endpoint_path_count 1 -fields $fields -digits 1 > $report_file
    puts "wrote $report_file"
  }
}
