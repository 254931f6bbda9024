// Coverage builds: count the RTL, not the testbench or its bound checkers
`verilator_config
coverage_off -file "*/dv/tb/*"
coverage_off -file "*_sva.sv"
