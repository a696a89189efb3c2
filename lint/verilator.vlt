`verilator_config
// The macro port lists share one file and have no bodies, because they stand in for hard macros.
lint_off -rule DECLFILENAME -file "*syn/asap7_macros.sv"
lint_off -rule UNUSEDSIGNAL -file "*syn/asap7_macros.sv"
lint_off -rule UNDRIVEN -file "*syn/asap7_macros.sv"
// The package holds the register map and error bits for software and the testbench, which the RTL reads only in part.
lint_off -rule UNUSEDPARAM -file "*rtl/hsd_pkg.sv"
