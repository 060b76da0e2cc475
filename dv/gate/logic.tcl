set netlist [lindex $argv 0]
set top [lindex $argv 1]
set out [lindex $argv 2]
set cell_libs [lrange $argv 3 end]

# NETLIST
# Cells as black boxes first, to count them, then with their functions. RAM
# macros are not read, so they stay instances for their simulation models.
yosys read_liberty -lib {*}$cell_libs
yosys read_verilog $netlist
yosys hierarchy -top $top
yosys tee -q -o [file rootname $out].stat stat -top $top
yosys read_liberty -ignore_miss_func {*}$cell_libs

# CELLS TO LOGIC
# Child units stay instances, and only the cells are taken in.
yosys setattr -mod -set keep_hierarchy 1 tdy_*
yosys flatten
yosys select -assert-none t:*_ASAP7_75t_R
yosys opt_clean -purge
yosys hierarchy -top $top
yosys write_verilog -noattr $out
