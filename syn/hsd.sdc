# CLOCK
# ASAP7 libraries work in picoseconds. 384 MHz.
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# A fifth of the period is left outside the block on every port, for the
# neighbour's clock-to-output or setup and the wire.
set io_max_delay [expr {0.2 * $clock_period}]
set input_min_delay 50
set output_min_delay -20

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min $input_min_delay -clock clk $data_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# The reset net is not buffered until placement, so its recovery and removal
# checks are cut in synthesis. The layout's own constraints and hook time
# them from the clock tree step on.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}
