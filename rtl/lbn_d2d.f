rtl/lbn_pkg.sv
rtl/lbn_phy_pkg.sv
rtl/lbn_trk_pkg.sv
rtl/lbn_arbiter.sv
rtl/lbn_cpl_tracker.sv
rtl/lbn_crc32.sv
rtl/lbn_credit_mgr.sv
rtl/lbn_d2d.sv
rtl/lbn_deframer.sv
rtl/lbn_egress_local.sv
rtl/lbn_egress_track.sv
rtl/lbn_egress.sv
rtl/lbn_firewall.sv
rtl/lbn_flit_fifo.sv
rtl/lbn_flit_packer.sv
rtl/lbn_host_state.sv
rtl/lbn_ingress.sv
rtl/lbn_lane_align.sv
rtl/lbn_lane_map.sv
rtl/lbn_link_rx.sv
rtl/lbn_link_tx.sv
rtl/lbn_mgmt.sv
rtl/lbn_order_queue.sv
rtl/lbn_phy_rx.sv
rtl/lbn_phy_rx_watch.sv
rtl/lbn_phy_tx.sv
rtl/lbn_ram_1r1w.sv
rtl/lbn_ram_fifo.sv
rtl/lbn_ram_1rw.sv
rtl/lbn_regs.sv
rtl/lbn_regs_events.sv
rtl/lbn_replay_buf.sv
rtl/lbn_rst_sync.sv
rtl/lbn_sync_bit.sv
rtl/lbn_sync_fifo.sv
rtl/lbn_sync_handshake.sv
rtl/lbn_tlp_store.sv
rtl/lbn_tlp_store_core.sv
rtl/lbn_train_ctrl.sv
rtl/lbn_trk_free_list.sv
rtl/lbn_trk_host.sv
