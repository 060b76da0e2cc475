[tasks]
msg
wr wr_files
wr_cover wr_files

[options]
msg: mode prove
wr: mode prove
wr: depth 2
wr_cover: mode cover
wr_cover: depth 20

[engines]
msg: abc pdr
wr: smtbmc bitwuzla
wr_cover: smtbmc yices

[script]
msg: read_slang -D SYNTHESIS tdy_pkg.sv tdy_regs_pkg.sv tdy_fifo.sv tdy_msg_irq.sv tdy_msg_tx.sv tdy_msg.sv tdy_msi_msg_fv.sv --top tdy_msi_msg_fv
msg: prep -top tdy_msi_msg_fv
wr_files: read_slang -D SYNTHESIS tdy_pkg.sv fv_ram_1r1w.sv tdy_fifo.sv tdy_inb_wr_xlat.sv tdy_inb_wr_w.sv tdy_inb_wr_ret.sv tdy_inb_wr.sv tdy_msi_wr_fv.sv --top tdy_msi_wr_fv
wr_files: prep -top tdy_msi_wr_fv
memory_map
opt -fast

[files]
../../rtl/tdy_pkg.sv
../../rtl/tdy_regs_pkg.sv
../../rtl/tdy_fifo.sv
../../rtl/tdy_msg_irq.sv
../../rtl/tdy_msg_tx.sv
../../rtl/tdy_msg.sv
../../rtl/tdy_inb_wr_xlat.sv
../../rtl/tdy_inb_wr_w.sv
../../rtl/tdy_inb_wr_ret.sv
../../rtl/tdy_inb_wr.sv
../tag/fv_ram_1r1w.sv
tdy_msi_msg_fv.sv
tdy_msi_wr_fv.sv
