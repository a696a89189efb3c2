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
# The reset nets get their buffers in placement, so recovery and removal
# are only timed from there on. Before that the unbuffered fan-out of
# rst_sync_n would swamp every report, which is why the asynchronous pins
# are cut unless the layout sets HSD_TIME_RESET to 1.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0
    && (![info exists ::env(HSD_TIME_RESET)] || $::env(HSD_TIME_RESET) != 1)} {
  set_false_path -to $async_pins
}
