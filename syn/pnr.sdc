# 320 MHz, times in picoseconds as in the ASAP7 libraries
# A unit without a clock port (the DLLP CRC) is timed from a virtual clock
if {[llength [get_ports -quiet i_clk]]} {
  create_clock -name clk -period 3125 [get_ports i_clk]
} else {
  create_clock -name clk -period 3125
}

# PORT DELAYS
# The maximum delays leave 2.2 ns inside, as at the top level, and the minimum
# delays stand for a clock-to-output with no route. They hold only where the
# neighbour registers its side of the port. Paths joined through unregistered
# boundaries and the reset distribution are not covered here.
# The neighbours hang on the same clock tree, so the delays are taken from the
# clock at one of the unit's own flip-flops. Taken from the clock port, every
# short input path would miss hold by the whole insertion delay of the tree.
# A unit without flip-flops takes them from the clock itself.
set data_inputs [delete_from_list [all_inputs] [get_ports -quiet i_clk]]
set registers [all_registers -clock_pins]
set reference {}
if {[llength $registers]} {
  set reference [list -reference_pin [lindex $registers 0]]
}
set_input_delay -max 900 -clock clk {*}$reference $data_inputs
set_input_delay -min 50 -clock clk {*}$reference $data_inputs
set_output_delay -max 900 -clock clk {*}$reference [all_outputs]
set_output_delay -min 50 -clock clk {*}$reference [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
