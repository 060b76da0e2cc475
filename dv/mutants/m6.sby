[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS gold/tdy_pkg.sv gold/tdy_regs_pkg.sv gold/tdy_regs.sv --top tdy_regs
hierarchy -top tdy_regs
rename tdy_regs tdy_eq_regs_gold
design -stash gold
read_slang -D SYNTHESIS gate/tdy_pkg.sv gate/tdy_regs_pkg.sv gate/tdy_regs.sv --top tdy_regs
hierarchy -top tdy_regs
rename tdy_regs tdy_eq_regs_gate
design -copy-from gold -as tdy_eq_regs_gold tdy_eq_regs_gold
read_slang -D SYNTHESIS gate/tdy_pkg.sv gate/tdy_regs_pkg.sv tdy_eq_regs_frame.sv --top tdy_eq_regs_frame
prep -top tdy_eq_regs_frame
flatten
opt -full

[files]
gold/tdy_pkg.sv gold/rtl/tdy_pkg.sv
gold/tdy_regs_pkg.sv gold/rtl/tdy_regs_pkg.sv
gold/tdy_regs.sv gold/rtl/tdy_regs.sv
gate/tdy_pkg.sv rtl/tdy_pkg.sv
gate/tdy_regs_pkg.sv rtl/tdy_regs_pkg.sv
gate/tdy_regs.sv rtl/tdy_regs.sv
tdy_eq_regs_frame.sv dv/mutants/tdy_eq_regs_frame.sv
