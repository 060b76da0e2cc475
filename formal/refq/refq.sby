[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 36
cover: mode cover
cover: depth 28

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -G NUM_PORTS_FV=1 -G ID_W_FV=1 -G TRACK_ENTRIES_FV=64 tdy_pkg.sv tdy_axi_out_pkg.sv tdy_fifo.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tdy_ram_1r1w.sv tdy_id_list.sv tdy_axi_out_rr.sv tdy_axi_out_dec.sv tdy_axi_out_share.sv tdy_axi_out_issue.sv tdy_axi_out_refq.sv tdy_axi_out_rd_split.sv tdy_axi_out_rd_free.sv tdy_axi_out_rd_hdr.sv tdy_axi_out_rd_entry.sv tdy_axi_out_rd_answer.sv tdy_axi_out_rd.sv tdy_axi_out_rret.sv tdy_refq_fv.sv --top tdy_refq_fv
prep -top tdy_refq_fv
memory_map
opt -fast

[files]
../../rtl/tdy_pkg.sv
../../rtl/tdy_axi_out_pkg.sv
../../rtl/tdy_fifo.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/tdy_ram_1r1w.sv
../../rtl/tdy_id_list.sv
../../rtl/tdy_axi_out_rr.sv
../../rtl/tdy_axi_out_dec.sv
../../rtl/tdy_axi_out_share.sv
../../rtl/tdy_axi_out_issue.sv
../../rtl/tdy_axi_out_refq.sv
../../rtl/tdy_axi_out_rd_split.sv
../../rtl/tdy_axi_out_rd_free.sv
../../rtl/tdy_axi_out_rd_hdr.sv
../../rtl/tdy_axi_out_rd_entry.sv
../../rtl/tdy_axi_out_rd_answer.sv
../../rtl/tdy_axi_out_rd.sv
../../rtl/tdy_axi_out_rret.sv
tdy_refq_fv.sv
