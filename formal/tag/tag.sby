[tasks]
kind2 kind small
kind4 kind
cover small
retry

[options]
kind: mode prove
kind2: depth 10
kind4: depth 14
cover: mode cover
cover: depth 24
retry: mode bmc
retry: depth 16

[engines]
kind: smtbmc yices
cover: smtbmc yices
retry: smtbmc yices

[script]
small: read_slang -D FORMAL -G ENTRIES=2 tdy_pkg.sv tdy_tag_pkg.sv fv_ram_1r1w.sv tdy_tag_req.sv tdy_tag_scan.sv tdy_tag_upd.sv tdy_tag_fwd.sv tdy_tag_lines.sv tdy_tag.sv tdy_tag_fv.sv --top tdy_tag_fv
kind4: read_slang -D FORMAL -G ENTRIES=4 tdy_pkg.sv tdy_tag_pkg.sv fv_ram_1r1w.sv tdy_tag_req.sv tdy_tag_scan.sv tdy_tag_upd.sv tdy_tag_fwd.sv tdy_tag_lines.sv tdy_tag.sv tdy_tag_fv.sv --top tdy_tag_fv
retry: read_slang -D FORMAL -D TAG_RETRY_CHECK -G ENTRIES=2 tdy_pkg.sv tdy_tag_pkg.sv fv_ram_1r1w.sv tdy_tag_req.sv tdy_tag_scan.sv tdy_tag_upd.sv tdy_tag_fwd.sv tdy_tag_lines.sv tdy_tag.sv tdy_tag_fv.sv --top tdy_tag_fv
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
../../rtl/tdy_tag_lines.sv
../../rtl/tdy_tag.sv
tdy_tag_fv.sv
