set flist [lindex $argv 0]
set platform [lindex $argv 1]
set top [lindex $argv 2]
set unit_file [lindex $argv 3]

# LIBRARIES
# RVT cells at the slow corner, and the macros named in macros.f as black boxes
set cell_libs [lsort [glob $platform/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_*]]
set macro_libs {}
set handle [open [file dirname $flist]/macros.f r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {(fake\w+)\.sv} $line -> macro]} {
    lappend macro_libs $platform/lib/NLDM/$macro.lib
  }
}
close $handle
set libs [concat $cell_libs $macro_libs]
set handle [open libs.txt w]
puts $handle [join $libs "\n"]
close $handle
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
yosys read_liberty -overwrite -setattr liberty_cell -lib {*}$libs

# READ
# A fourth argument names one unit's RTLIL file from syn/units.py, which is
# read in place of the sources. SYNTH_PARAMS overrides top parameters
# (NAME=VALUE ...), as the layout build does.
if {$unit_file ne ""} {
  yosys read_rtlil $unit_file
  yosys hierarchy -check -top $top
} else {
  set param_args {}
  if {[info exists ::env(SYNTH_PARAMS)]} {
    foreach param $::env(SYNTH_PARAMS) {
      lappend param_args -G $param
    }
  }
  yosys read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions -F $flist --top $top {*}$param_args
  yosys hierarchy -check -top $top
  yosys setattr -unset init
}

# SYNTH_SPLIT stops after reading and leaves the design to syn/units.py.
if {[info exists ::env(SYNTH_SPLIT)] && $::env(SYNTH_SPLIT) ne ""} {
  yosys write_rtlil design.il
  exit
}

# Module names carry their instance path, by which SYNTH_UNIT is found.
yosys tee -q -o modules.txt ls

# UNIT SELECTION
# SYNTH_UNIT names one instance path below the top. Only that instance is kept,
# with the parameters it has inside the top, renamed after its module and
# flattened, so the layout of one unit sees its own logic alone.
if {[info exists ::env(SYNTH_UNIT)] && $::env(SYNTH_UNIT) ne ""} {
  set unit_module ""
  set handle [open modules.txt r]
  foreach line [split [read $handle] "\n"] {
    set name [string trim $line]
    set suffix "\$$top.$::env(SYNTH_UNIT)"
    if {[string range $name end-[expr {[string length $suffix] - 1}] end] eq $suffix} {
      set unit_module $name
    }
  }
  close $handle
  if {$unit_module eq ""} {
    error "no instance $::env(SYNTH_UNIT) below $top"
  }
  set top [lindex [split $unit_module \$] 0]
  yosys hierarchy -top $unit_module
  yosys rename $unit_module $top
  yosys flatten
  yosys hierarchy -top $top
  yosys tee -q -o unit.txt ls
}

# A unit keeps its child units as black boxes and takes its wrappers in.
if {$unit_file ne ""} {
  yosys flatten
  yosys hierarchy -top $top
}

# GENERIC SYNTHESIS
yosys synth -top $top -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
yosys chformal -remove
yosys delete t:\$print
yosys rename -wire
yosys opt -purge

# MAPPING
yosys dfflibmap {*}$lib_args {*}$dont_use
yosys opt
yosys setundef -zero
set constr [open abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
yosys abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args {*}$dont_use -constr abc.constr -D 3125
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# RESULTS
set handle [open top.txt w]
puts $handle $top
close $handle
yosys tee -q -o stat.txt stat -top $top {*}$lib_args
yosys check -assert -mapped
yosys write_verilog -noattr -noexpr -nohex -nodec netlist.v
