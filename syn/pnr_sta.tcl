# Worst setup and hold slack of a routed unit at every corner, with its extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

foreach corner $::env(CORNERS) {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}
foreach corner $::env(CORNERS) {
  puts "slack $corner setup [format %.1f [sta::worst_slack -max -corner $corner]]"
  puts "slack $corner hold [format %.1f [sta::worst_slack -min -corner $corner]]"
}
