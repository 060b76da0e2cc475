tdy_pkg.sv
tdy_axi_out_pkg.sv
tdy_ord_tx_pkg.sv
tdy_regs_pkg.sv
tdy_tag_pkg.sv
tdy_inb_rd_pkg.sv
tdy_p2p_pkg.sv
tdy_rxq_pkg.sv
tdy_axi_out.sv
tdy_axi_out_bord.sv
tdy_axi_out_dec.sv
tdy_axi_out_issue.sv
tdy_axi_out_lcfg.sv
tdy_axi_out_rd_split.sv
tdy_axi_out_rd_free.sv
tdy_axi_out_rd_hdr.sv
tdy_axi_out_rd_entry.sv
tdy_axi_out_rd_answer.sv
tdy_axi_out_rd.sv
tdy_axi_out_refq.sv
tdy_axi_out_rr.sv
tdy_axi_out_rret.sv
tdy_axi_out_share.sv
tdy_axi_out_wpack_scan.sv
tdy_axi_out_wpack_bank.sv
tdy_axi_out_wpack_line.sv
tdy_axi_out_wpack.sv
tdy_axi_out_wr_cmd.sv
tdy_axi_out_wr_beat.sv
tdy_axi_out_wr_npq.sv
tdy_axi_out_wr_bdone.sv
tdy_axi_out_wr.sv
tdy_axi_mst.sv
tdy_axi_mst_arb.sv
tdy_cfg.sv
tdy_cpl.sv
tdy_crc16.sv
tdy_crc32.sv
tdy_dll_rx.sv
tdy_dll_peer.sv
tdy_dll_tx.sv
tdy_dll_ctl.sv
tdy_dll_sched.sv
tdy_dll_out.sv
tdy_dll.sv
tdy_dpc.sv
tdy_ecrc_gen.sv
tdy_err.sv
tdy_fifo.sv
tdy_fifo_pair.sv
tdy_fifo_ram.sv
tdy_id_list.sv
tdy_inb_chk.sv
tdy_inb_chk_dec.sv
tdy_inb_chk_ecrc.sv
tdy_inb_chk_fence.sv
tdy_inb.sv
tdy_inb_wr.sv
tdy_inb_wr_ret.sv
tdy_inb_wr_w.sv
tdy_inb_wr_xlat.sv
tdy_inb_cplgen.sv
tdy_inb_rd_req.sv
tdy_inb_rd_split.sv
tdy_inb_rd_slot.sv
tdy_inb_rd_rbeat.sv
tdy_inb_rd.sv
tdy_mac_pack.sv
tdy_mac_unpack.sv
tdy_msg_irq.sv
tdy_tx_merge.sv
tdy_msg_tx.sv
tdy_msg.sv
tdy_ord_rx_sb.sv
tdy_ord_rx_p.sv
tdy_ord_rx_judge.sv
tdy_ord_rx_np.sv
tdy_ord_rx_cpl.sv
tdy_ord_rx.sv
tdy_ord_tx_order.sv
tdy_ord_tx_credit.sv
tdy_ord_tx_arb.sv
tdy_ord_tx_timer.sv
tdy_ord_tx.sv
tdy_ord_tx_drop.sv
tdy_ord_tx_owe.sv
tdy_ord_tx_queue.sv
tdy_ord_tx_ser.sv
tdy_p2p_conv.sv
tdy_p2p_merge.sv
tdy_p2p_ans.sv
tdy_p2p_skid.sv
tdy_p2p.sv
tdy_port_rx.sv
tdy_port_tx.sv
tdy_port_req.sv
tdy_port_ctl.sv
tdy_port.sv
tdy_ram_1p.sv
tdy_ram_1r1w.sv
tdy_rc.sv
tdy_regs.sv
tdy_rxq_wr.sv
tdy_rxq_desc.sv
tdy_rxq_rd.sv
tdy_rxq_head.sv
tdy_rxq_mark.sv
tdy_rxq_fc.sv
tdy_rxq_room.sv
tdy_rxq.sv
tdy_tag.sv
tdy_tag_fwd.sv
tdy_tag_lines.sv
tdy_tag_req.sv
tdy_tag_scan.sv
tdy_tag_upd.sv
