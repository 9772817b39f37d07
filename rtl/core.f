rtl/common/cpn_pkg.sv
rtl/rs/cpn_rs_pkg.sv
rtl/common/cpn_fifo.sv
rtl/common/cpn_ram_1p.sv
rtl/common/cpn_ram_1r1w.sv
rtl/common/cpn_rst_sync.sv
rtl/common/cpn_sync_bit.sv
rtl/common/cpn_tmr_reg.sv
rtl/rs/cpn_rs_gf_inv.sv
rtl/rs/cpn_rs_syndrome.sv
rtl/rs/cpn_rs_bm.sv
rtl/rs/cpn_rs_chien.sv
rtl/rs/cpn_rs_dec.sv
rtl/rs/cpn_rs_enc.sv
rtl/framer/cpn_crc32.sv
rtl/framer/cpn_hdr_check.sv
rtl/framer/cpn_verdict.sv
rtl/framer/cpn_framer.sv
rtl/framer/cpn_pkt_buf.sv
rtl/framer/cpn_dispatch.sv
rtl/resp/cpn_ctl_resp.sv
rtl/resp/cpn_resp_arb.sv
rtl/resp/cpn_resp_framer.sv
rtl/net/cpn_node.sv
rtl/net/cpn_host_log.sv
rtl/net/cpn_prpg.sv
rtl/net/cpn_lbist.sv
rtl/net/cpn_host_wsp.sv
rtl/net/cpn_scan_host.sv
rtl/net/cpn_busy_tree.sv
rtl/net/cpn_lbist_root.sv
rtl/net/cpn_net_root.sv
rtl/net/cpn_resp_merger.sv
rtl/net/cpn_scan_net.sv
rtl/mem/cpn_mem_steer.sv
rtl/mem/cpn_mem_bist_port.sv
rtl/mem/cpn_mem_wrap.sv
rtl/mem/cpn_repair_bus.sv
rtl/mem/cpn_repair_writer.sv
rtl/repair/cpn_repair_scrub.sv
rtl/repair/cpn_repair_loader.sv
rtl/repair/cpn_soft_repair.sv
rtl/mbist/cpn_bira_capture.sv
rtl/mbist/cpn_bira_search.sv
rtl/mbist/cpn_bira.sv
rtl/mbist/cpn_mbist_engine.sv
rtl/mbist/cpn_mbist.sv
rtl/regs/cpn_mailbox.sv
rtl/regs/cpn_regs.sv
rtl/top/cpn_core.sv
