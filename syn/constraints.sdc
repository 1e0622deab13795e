# Paisley-VENC timing constraints

# Clock
create_clock -name core_clock -period 2500 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port budgets
set input_delay_max  500
set input_delay_min  40
set output_delay_max 500
set output_delay_min -10

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Pick a reference flop
# Count the port delays from the clock at a flop of this unit, because every
# port faces a flop of another unit on the same clock tree. After clock tree
# synthesis both ends of a path through a port then carry the insertion of the
# corner, and with the ideal clock of synthesis the reference adds nothing.
# The minimum delays are the clock-to-output (40 ps) and hold (10 ps) of the
# neighbouring flop at the fast corner.
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
set reference {}
if {[llength $reference_pin] > 0} {
  set reference [list -reference_pin $reference_pin]
}

# Apply input and output delays
set_input_delay -max $input_delay_max -clock core_clock {*}$reference $data_inputs
set_input_delay -min $input_delay_min -clock core_clock {*}$reference $data_inputs
set_output_delay -max $output_delay_max -clock core_clock {*}$reference $data_outputs
set_output_delay -min $output_delay_min -clock core_clock {*}$reference $data_outputs

# Model the drivers and loads at the boundary
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# The ISP row toggle is asynchronous and enters through pv_sync, so no timing
# relation to i_clk exists on its first flop.
set row_toggle [get_ports -quiet i_isp_row_toggle]
if {[llength $row_toggle] > 0} {
  set_false_path -from $row_toggle
}
