`verilator_config
// The macro port lists share one file and have no bodies, because they stand in for hard macros.
lint_off -rule DECLFILENAME -file "*syn/asap7_macros.sv"
lint_off -rule UNUSEDSIGNAL -file "*syn/asap7_macros.sv"
lint_off -rule UNDRIVEN -file "*syn/asap7_macros.sv"
// The package holds the register map and error bits for software and the testbench, which the RTL reads only in part.
lint_off -rule UNUSEDPARAM -file "*rtl/hsd_pkg.sv"
// The look-ahead package holds the latencies and widths that the unit's framing and testbench read, which its datapath reads only in part.
lint_off -rule UNUSEDPARAM -file "*rtl/hsd_lookahead_pkg.sv"
// The synchronizer's flops are cleared asynchronously and released through the clock, which is its purpose.
lint_off -rule SYNCASYNCNET -file "*rtl/hsd_reset_sync.sv"
// BITS selects the macro mapping, which only the macro build reads.
lint_off -rule UNUSEDPARAM -file "*rtl/hsd_ram_*.sv" -match "*BITS*"
