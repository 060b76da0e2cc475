[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL tdy_pkg.sv tdy_regs_pkg.sv tdy_rxq_pkg.sv fv_ram_1r1w.sv tdy_fifo.sv tdy_inb_chk_dec.sv tdy_inb_chk_fence.sv tdy_inb_chk.sv tdy_rxq_wr.sv tdy_rxq_desc.sv tdy_rxq_rd.sv tdy_rxq_head.sv tdy_rxq_mark.sv tdy_rxq_fc.sv tdy_rxq.sv tdy_dpc.sv tdy_fence_fv.sv --top tdy_fence_fv
prep -top tdy_fence_fv
memory_map
opt -fast

[files]
../../rtl/tdy_pkg.sv
../../rtl/tdy_regs_pkg.sv
../../rtl/tdy_rxq_pkg.sv
../tag/fv_ram_1r1w.sv
../../rtl/tdy_fifo.sv
../../rtl/tdy_inb_chk_dec.sv
../../rtl/tdy_inb_chk_fence.sv
../../rtl/tdy_inb_chk.sv
../../rtl/tdy_rxq_wr.sv
../../rtl/tdy_rxq_desc.sv
../../rtl/tdy_rxq_rd.sv
../../rtl/tdy_rxq_head.sv
../../rtl/tdy_rxq_mark.sv
../../rtl/tdy_rxq_fc.sv
../../rtl/tdy_rxq.sv
../../rtl/tdy_dpc.sv
tdy_fence_fv.sv
