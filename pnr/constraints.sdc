# CLOCK
# ASAP7 libraries work in picoseconds. 384 MHz.
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# Every unit is laid out alone, so its neighbours take a fixed share of the
# period on each port: a fifth for their clock-to-output or setup and the
# wire, as in the block's synthesis. The earliest a neighbour's output can
# change is a fiftieth of the period after the edge, and a neighbour's
# register needs its input held for a hundredth of the period.
set io_max_delay [expr {0.2 * $clock_period}]
set input_min_delay [expr {0.02 * $clock_period}]
set output_min_delay [expr {-0.01 * $clock_period}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min $input_min_delay -clock clk $data_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# The reset net gets its buffers in placement, so its recovery and removal
# checks are cut here and restored by the clock tree step's hook. Before
# that the unbuffered fan-out of rst_n would swamp every report.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}
