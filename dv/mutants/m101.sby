[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS gold/tdy_pkg.sv tdy_eq_crc32_free.sv gold/tdy_inb_chk_ecrc.sv --top tdy_inb_chk_ecrc
hierarchy -top tdy_inb_chk_ecrc
flatten
expose tdy_inb_chk_ecrc/cov_r tdy_inb_chk_ecrc/digest1_r tdy_inb_chk_ecrc/digest2_r
rename tdy_inb_chk_ecrc tdy_eq_ecrc_gold
design -stash gold
read_slang -D SYNTHESIS gate/tdy_pkg.sv tdy_eq_crc32_free.sv gate/tdy_inb_chk_ecrc.sv --top tdy_inb_chk_ecrc
hierarchy -top tdy_inb_chk_ecrc
flatten
expose tdy_inb_chk_ecrc/cov_r tdy_inb_chk_ecrc/digest1_r tdy_inb_chk_ecrc/digest2_r
rename tdy_inb_chk_ecrc tdy_eq_ecrc_gate
design -copy-from gold -as tdy_eq_ecrc_gold tdy_eq_ecrc_gold
read_slang -D SYNTHESIS gate/tdy_pkg.sv tdy_eq_ecrc_frame.sv --top tdy_eq_ecrc_frame
prep -top tdy_eq_ecrc_frame
flatten
opt -full

[files]
gold/tdy_pkg.sv gold/rtl/tdy_pkg.sv
gold/tdy_inb_chk_ecrc.sv gold/rtl/tdy_inb_chk_ecrc.sv
gate/tdy_pkg.sv rtl/tdy_pkg.sv
tdy_eq_crc32_free.sv dv/mutants/tdy_eq_crc32_free.sv
gate/tdy_inb_chk_ecrc.sv rtl/tdy_inb_chk_ecrc.sv
tdy_eq_ecrc_frame.sv dv/mutants/tdy_eq_ecrc_frame.sv
