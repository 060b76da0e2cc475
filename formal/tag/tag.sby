[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 20
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
prove: abc pdr

[script]
read_slang -D SYNTHESIS tdy_pkg.sv tdy_tag_pkg.sv fv_ram_1r1w.sv tdy_tag_req.sv tdy_tag_scan.sv tdy_tag_upd.sv tdy_tag_fwd.sv tdy_tag.sv tdy_tag_fv.sv --top tdy_tag_fv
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
