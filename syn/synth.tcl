set flist [lindex $argv 0]
set platform [lindex $argv 1]
set top [lindex $argv 2]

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
yosys read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions -F $flist --top $top
yosys hierarchy -check -top $top
yosys setattr -unset init

# Module names carry their instance path, which the report uses to group endpoints.
yosys tee -q -o modules.txt ls

# GENERIC SYNTHESIS
# The hierarchy is kept through mapping, so ABC optimises one unit instance at
# a time. Its run time grows much faster than the size of the logic it is
# given, and the flattened block did not map in two hours.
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
yosys tee -q -o stat.txt stat -top $top {*}$lib_args
yosys check -assert -mapped
yosys write_verilog -noattr -noexpr -nohex -nodec netlist.v
