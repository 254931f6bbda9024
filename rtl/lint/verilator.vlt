`verilator_config
// Waivers for Verilator -Wall, each with its reason.
// Unit files follow the one-module-per-file rule; the package file holds the package only.
// The package holds constants for every unit and build; a build uses a subset.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/pyl2_pkg.sv"
// Address helpers take a whole line address and return one field of it.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pkg/pyl2_pkg.sv"
// The shift's carry bit of the round-robin mask is dropped by design.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/common/pyl2_rr_arb.sv" -match "*at_or_below_winner*"
// Banks count R beats themselves; r_last is checked against that count by the memory checker.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/pyl2_mem_if.sv" -match "*r_last*"
// The MSHR unit does not need the ack's param (the pipe already applied it to the row).
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/pyl2_pipe_mshr_if.sv" -match "*'ack'*"
// The I/O adapter's beat helpers take a whole burst record and use some of its fields.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/fabric/pyl2_dma_pkg.sv"
