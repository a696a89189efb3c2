# RESET TIMING
# Placement has buffered the reset by now, so its recovery and removal
# checks join the timing from the clock tree step on.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
}
