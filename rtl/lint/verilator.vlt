`verilator_config
// Waivers for Verilator -Wall, each with its reason.
// Unit files follow the one-module-per-file rule; the package file holds the package only.
// The package holds constants for every unit and build; a build uses a subset.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/pyl2_pkg.sv"
// Address helpers take a whole line address and return one field of it.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pkg/pyl2_pkg.sv"
