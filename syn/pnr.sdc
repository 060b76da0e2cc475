# 320 MHz, times in picoseconds as in the ASAP7 libraries
create_clock -name clk -period 3125 [get_ports i_clk]

# PORT DELAYS
# A unit's neighbours register their outputs, so every port sees a flip-flop
# and a route outside. The maximum delays leave 2.2 ns inside, as at the top
# level, and the minimum delays stand for a clock-to-output with no route.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max 900 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 900 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
