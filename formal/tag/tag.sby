[tasks]
prove2 prove small
prove4 prove
kind2 kind small
kind4 kind
bmc
cover

[options]
prove: mode prove
kind: mode prove
kind2: depth 10
kind4: depth 14
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
kind: smtbmc yices
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
small: read_slang -G ENTRIES=2 tdy_pkg.sv tdy_tag_pkg.sv fv_ram_1r1w.sv tdy_tag_req.sv tdy_tag_scan.sv tdy_tag_upd.sv tdy_tag_fwd.sv tdy_tag.sv tdy_tag_fv.sv --top tdy_tag_fv
~small: read_slang -G ENTRIES=4 tdy_pkg.sv tdy_tag_pkg.sv fv_ram_1r1w.sv tdy_tag_req.sv tdy_tag_scan.sv tdy_tag_upd.sv tdy_tag_fwd.sv tdy_tag.sv tdy_tag_fv.sv --top tdy_tag_fv
prep -top tdy_tag_fv
memory_map
opt -fast

[files]
../../rtl/tdy_pkg.sv
fv_ram_1r1w.sv
../../rtl/tdy_tag_pkg.sv
../../rtl/tdy_tag_req.sv
../../rtl/tdy_tag_scan.sv
../../rtl/tdy_tag_upd.sv
../../rtl/tdy_tag_fwd.sv
../../rtl/tdy_tag.sv
tdy_tag_fv.sv
