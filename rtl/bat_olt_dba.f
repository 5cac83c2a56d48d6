rtl/bat_pkg.sv
rtl/bat_us1g_pkg.sv
rtl/bat_us1g_fec_pkg.sv
rtl/bat_ds_mac_pkg.sv
rtl/bat_us_mac_pkg.sv
rtl/bat_dba_pkg.sv
rtl/bat_ram_1p.sv
rtl/bat_ram_2p.sv
rtl/bat_fifo.sv
rtl/bat_sync.sv
rtl/bat_time.sv
rtl/bat_ds_mac_crc.sv
rtl/bat_ds_mac_ingress.sv
rtl/bat_ds_mac_mpcp.sv
rtl/bat_ds_mac_sched.sv
rtl/bat_ds_mac_tx.sv
rtl/bat_ds_mac.sv
rtl/bat_rs_enc.sv
rtl/bat_ds_pcs_enc.sv
rtl/bat_ds_pcs.sv
rtl/bat_us_sync_search.sv
rtl/bat_us_sync_win.sv
rtl/bat_us_sync_align.sv
rtl/bat_us_sync_arm.sv
rtl/bat_us_sync.sv
rtl/bat_us_fec_syn.sv
rtl/bat_us_fec_ribm.sv
rtl/bat_us_fec_chien.sv
rtl/bat_us_fec_track.sv
rtl/bat_us_fec_lane.sv
rtl/bat_us_fec.sv
rtl/bat_us_mac_rx.sv
rtl/bat_us_mac_frame.sv
rtl/bat_us_mac_buf.sv
rtl/bat_us_mac_merge.sv
rtl/bat_us_mac.sv
rtl/bat_us1g_pcs_align.sv
rtl/bat_us1g_pcs_dec.sv
rtl/bat_us1g_pcs_hist.sv
rtl/bat_us1g_pcs_frame.sv
rtl/bat_us1g_pcs_win.sv
rtl/bat_us1g_pcs.sv
rtl/bat_us1g_fec_syn.sv
rtl/bat_us1g_fec_kes.sv
rtl/bat_us1g_fec_chien.sv
rtl/bat_us1g_fec_dec.sv
rtl/bat_us1g_fec_enc.sv
rtl/bat_us1g_fec_store.sv
rtl/bat_us1g_fec.sv
rtl/bat_us1g_mac_frame.sv
rtl/bat_us1g_mac_buf.sv
rtl/bat_us1g_mac.sv
rtl/bat_disc_req.sv
rtl/bat_disc_quar.sv
rtl/bat_disc.sv
rtl/bat_regs_pkg.sv
rtl/bat_grant_rtt.sv
rtl/bat_grant_list.sv
rtl/bat_grant.sv
rtl/bat_dba_recip.sv
rtl/bat_dba_size.sv
rtl/bat_dba_rpt.sv
rtl/bat_dba_scan.sv
rtl/bat_dba_excess.sv
rtl/bat_dba_issue.sv
rtl/bat_dba.sv
rtl/bat_regs_win.sv
rtl/bat_regs.sv
rtl/bat_stats_port.sv
rtl/bat_olt.sv
