set sdc [file join [file dirname [info script]] tdy_rc.sdc]

# DESIGN
set handle [open libs.txt r]
foreach lib [split [string trim [read $handle]] "\n"] {
  read_liberty $lib
}
close $handle
read_verilog netlist.v
link_design $::env(SYNTH_TOP)
read_sdc $sdc

# REPORTS
# The synthesized netlist has no wires, so these are cell delays with pin loads only.
check_setup -verbose > check_setup.txt
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -format summary > endpoints.txt
report_checks -path_delay max -group_path_count 50 -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > paths.txt
report_wns > summary.txt
report_tns >> summary.txt
