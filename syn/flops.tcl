set flist [lindex $argv 0]
set stat [lindex $argv 1]

# READ
# Hierarchy is kept, so every flop stays in the module of its own instance.
# The RAM wrappers choose macros as in synthesis, and a macro counts as RAM.
yosys read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions -F $flist -F [file dirname $flist]/macros.f --top tdy_rc
yosys hierarchy -check -top tdy_rc
yosys blackbox =fakeram7_* =fakeregfile_*

# PROCESSES AND MEMORIES
# No optimisation runs, so a register that is constant or never read still counts.
yosys proc
yosys memory_collect
yosys memory_map
yosys tee -q -o $stat stat -width
