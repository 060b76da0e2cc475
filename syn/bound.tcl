set flist [lindex $argv 0]
set unit_list [lindex $argv 1]
set out_dir [lindex $argv 2]

# READ
# The layout build as syn/synth.tcl reads it, SYNTH_PARAMS overriding top
# parameters, with the macros read so that they can be made black boxes.
set param_args {}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach param $::env(SYNTH_PARAMS) {
    lappend param_args -G $param
  }
}
yosys read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions -F $flist \
  -F [file dirname $flist]/macros.f --top tdy_rc {*}$param_args
yosys hierarchy -check -top tdy_rc
yosys chformal -remove
yosys delete t:\$print
yosys tee -q -o $out_dir/modules.txt ls

# REGISTERED READ DATA
# The RAM wrappers register their read data, or take it from a macro whose
# read is clocked, so a wrapper and a macro stand for flip-flops.
yosys blackbox fake* tdy_ram_1p\$* tdy_ram_1r1w\$*

# UNITS
# A listed path stands for the same path at every index of its generate
# loops, because the odd port and the second instances are listed by their
# first. Module names carry the instance path, and brackets are matched by
# ? in a selection.
set listed {}
set handle [open $unit_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  regsub -all {\[[0-9]+\]} [lindex $line 0] {[]} path
  dict set listed $path 1
}
close $handle

set units {}
set handle [open $out_dir/modules.txt r]
foreach line [split [read $handle] "\n"] {
  set name [string trim $line]
  if {![regexp {^([^$ ]+)\$tdy_rc\.(\S+)$} $name -> type path]} {
    continue
  }
  if {[string match fake* $type] || [string match tdy_ram_1* $type]} {
    continue
  }
  regsub -all {\[[0-9]+\]} $path {[]} generic
  if {[dict exists $listed $generic]} {
    lappend units [string map {\[ ? \] ?} $name]
  }
}
close $handle
if {[llength $units] == 0} {
  error "no unit of $unit_list in the design"
}
foreach unit $units {
  yosys setattr -mod -set keep_hierarchy 1 $unit
}

# Everything else goes into the unit above it, the top taking what is left.
yosys proc
yosys flatten -noscopeinfo
yosys hierarchy -top tdy_rc

# GATES
# One module at a time, bit by bit, and then emptied to a black box so that
# the design never holds more than one unit at gate level.
set index 0
foreach module [concat $units tdy_rc] {
  yosys opt_clean $module
  yosys memory_collect $module
  yosys memory_map $module
  yosys opt -fast $module
  yosys techmap $module
  yosys opt -fast $module
  yosys opt_clean $module
  yosys select $module
  yosys write_json -selected $out_dir/modules/[format %03d $index].json
  yosys select -clear
  yosys blackbox $module
  incr index
}
