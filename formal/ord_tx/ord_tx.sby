[tasks]
np
cpl
p
cover

[options]
timeout 900
np: mode prove
cpl: mode prove
p: mode prove
cover: mode cover
cover: depth 16

[engines]
np: abc pdr
cpl: abc pdr
p: abc pdr
cover: smtbmc bitwuzla

[script]
np: read_slang -D SYNTHESIS -D PROVE_NP -D LEMMAS tdy_pkg.sv tdy_p2p_pkg.sv tdy_ord_tx_pkg.sv tdy_fifo.sv fv_ram_1r1w.sv tdy_ord_tx_owe.sv tdy_ord_tx_drop.sv tdy_ord_tx_queue.sv tdy_ord_tx_ser.sv tdy_ord_tx_order.sv tdy_ord_tx_credit.sv tdy_ord_tx_arb.sv tdy_ord_tx_timer.sv tdy_ord_tx.sv tdy_ord_tx_fv.sv --top tdy_ord_tx_fv
cpl: read_slang -D SYNTHESIS -D PROVE_CPL -D LEMMAS tdy_pkg.sv tdy_p2p_pkg.sv tdy_ord_tx_pkg.sv tdy_fifo.sv fv_ram_1r1w.sv tdy_ord_tx_owe.sv tdy_ord_tx_drop.sv tdy_ord_tx_queue.sv tdy_ord_tx_ser.sv tdy_ord_tx_order.sv tdy_ord_tx_credit.sv tdy_ord_tx_arb.sv tdy_ord_tx_timer.sv tdy_ord_tx.sv tdy_ord_tx_fv.sv --top tdy_ord_tx_fv
p: read_slang -D SYNTHESIS -D PROVE_P tdy_pkg.sv tdy_p2p_pkg.sv tdy_ord_tx_pkg.sv tdy_fifo.sv fv_ram_1r1w.sv tdy_ord_tx_owe.sv tdy_ord_tx_drop.sv tdy_ord_tx_queue.sv tdy_ord_tx_ser.sv tdy_ord_tx_order.sv tdy_ord_tx_credit.sv tdy_ord_tx_arb.sv tdy_ord_tx_timer.sv tdy_ord_tx.sv tdy_ord_tx_fv.sv --top tdy_ord_tx_fv
cover: read_slang -D SYNTHESIS tdy_pkg.sv tdy_p2p_pkg.sv tdy_ord_tx_pkg.sv tdy_fifo.sv fv_ram_1r1w.sv tdy_ord_tx_owe.sv tdy_ord_tx_drop.sv tdy_ord_tx_queue.sv tdy_ord_tx_ser.sv tdy_ord_tx_order.sv tdy_ord_tx_credit.sv tdy_ord_tx_arb.sv tdy_ord_tx_timer.sv tdy_ord_tx.sv tdy_ord_tx_fv.sv --top tdy_ord_tx_fv
prep -top tdy_ord_tx_fv
memory_map
opt -fast

[files]
../../rtl/tdy_pkg.sv
../../rtl/tdy_p2p_pkg.sv
../../rtl/tdy_ord_tx_pkg.sv
../../rtl/tdy_fifo.sv
../tag/fv_ram_1r1w.sv
../../rtl/tdy_ord_tx_owe.sv
../../rtl/tdy_ord_tx_drop.sv
../../rtl/tdy_ord_tx_queue.sv
../../rtl/tdy_ord_tx_ser.sv
../../rtl/tdy_ord_tx_order.sv
../../rtl/tdy_ord_tx_credit.sv
../../rtl/tdy_ord_tx_arb.sv
../../rtl/tdy_ord_tx_timer.sv
../../rtl/tdy_ord_tx.sv
tdy_ord_tx_fv.sv
