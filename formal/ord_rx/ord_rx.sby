[tasks]
np
cpl
msi
p
cover

[options]
timeout 900
np: mode prove
cpl: mode prove
msi: mode prove
p: mode prove
cover: mode cover
cover: depth 24

[engines]
np: abc pdr
cpl: abc pdr
msi: abc pdr
p: abc pdr
cover: smtbmc bitwuzla

[script]
np: read_slang -D SYNTHESIS -D PROVE_NP tdy_pkg.sv tdy_ord_rx_sb.sv tdy_ord_rx_p.sv tdy_ord_rx_judge.sv tdy_ord_rx_np.sv tdy_ord_rx_cpl.sv tdy_ord_rx.sv tdy_ord_rx_fv.sv --top tdy_ord_rx_fv
cpl: read_slang -D SYNTHESIS -D PROVE_CPL tdy_pkg.sv tdy_ord_rx_sb.sv tdy_ord_rx_p.sv tdy_ord_rx_judge.sv tdy_ord_rx_np.sv tdy_ord_rx_cpl.sv tdy_ord_rx.sv tdy_ord_rx_fv.sv --top tdy_ord_rx_fv
msi: read_slang -D SYNTHESIS -D PROVE_MSI tdy_pkg.sv tdy_ord_rx_sb.sv tdy_ord_rx_p.sv tdy_ord_rx_judge.sv tdy_ord_rx_np.sv tdy_ord_rx_cpl.sv tdy_ord_rx.sv tdy_ord_rx_fv.sv --top tdy_ord_rx_fv
p: read_slang -D SYNTHESIS -D PROVE_P tdy_pkg.sv tdy_ord_rx_sb.sv tdy_ord_rx_p.sv tdy_ord_rx_judge.sv tdy_ord_rx_np.sv tdy_ord_rx_cpl.sv tdy_ord_rx.sv tdy_ord_rx_fv.sv --top tdy_ord_rx_fv
cover: read_slang -D SYNTHESIS tdy_pkg.sv tdy_ord_rx_sb.sv tdy_ord_rx_p.sv tdy_ord_rx_judge.sv tdy_ord_rx_np.sv tdy_ord_rx_cpl.sv tdy_ord_rx.sv tdy_ord_rx_fv.sv --top tdy_ord_rx_fv
prep -top tdy_ord_rx_fv
memory_map
opt -fast

[files]
../../rtl/tdy_pkg.sv
../../rtl/tdy_ord_rx_sb.sv
../../rtl/tdy_ord_rx_p.sv
../../rtl/tdy_ord_rx_judge.sv
../../rtl/tdy_ord_rx_np.sv
../../rtl/tdy_ord_rx_cpl.sv
../../rtl/tdy_ord_rx.sv
tdy_ord_rx_fv.sv
