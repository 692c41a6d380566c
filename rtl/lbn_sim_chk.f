rtl/lbn_arbiter_chk.sv
rtl/lbn_cpl_acct_chk.sv
rtl/lbn_cpl_tracker_chk.sv
rtl/lbn_crc32_chk.sv
rtl/lbn_credit_mgr_chk.sv
rtl/lbn_deframer_chk.sv
rtl/lbn_egress_chk.sv
rtl/lbn_egress_local_chk.sv
rtl/lbn_flit_fifo_chk.sv
rtl/lbn_flit_packer_chk.sv
rtl/lbn_host_state_chk.sv
rtl/lbn_ingress_chk.sv
rtl/lbn_link_rx_chk.sv
rtl/lbn_link_tx_chk.sv
rtl/lbn_mgmt_chk.sv
rtl/lbn_phy_rx_chk.sv
rtl/lbn_phy_rx_watch_chk.sv
rtl/lbn_phy_tx_chk.sv
rtl/lbn_ram_1r1w_chk.sv
rtl/lbn_ram_fifo_chk.sv
rtl/lbn_ram_1rw_chk.sv
rtl/lbn_regs_chk.sv
rtl/lbn_regs_events_chk.sv
rtl/lbn_replay_buf_chk.sv
rtl/lbn_rst_sync_chk.sv
rtl/lbn_sync_bit_chk.sv
rtl/lbn_sync_fifo_chk.sv
rtl/lbn_sync_handshake_chk.sv
rtl/lbn_tlp_store_chk.sv
rtl/lbn_train_ctrl_chk.sv
rtl/lbn_trk_host_chk.sv
