# 320 MHz, times in picoseconds as in the ASAP7 libraries
create_clock -name clk -period 3125 [get_ports i_clk]

# PORT DELAYS
# The SoC side of every port is assumed to be a flip-flop behind a top-level
# route, so clock-to-output plus the route take 900 ps (about 30 % of the
# period) outside the block and 2.2 ns stay inside for the first or last stage.
# The minimum delays stand for a flip-flop's clock-to-output with no route
# and matter only once the clock tree exists.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max 900 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 900 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# A small buffer drives every input and every output sees about one gate load.
# The reset net reaches every control flip-flop of the block and has no buffer
# tree before placement, so it is timed as an ideal net with a buffered slew,
# as the clock is. Its logic after the port is still timed. The layout builds
# its tree and times it with wires.
set reset_port [get_ports i_rst_n]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list $data_inputs $reset_port]
set_input_transition 20 $reset_port
set_load 3.898 [all_outputs]
