rtl/lbn_pkg.sv
rtl/lbn_phy_pkg.sv
rtl/lbn_sync_bit.sv
rtl/lbn_rst_sync.sv
rtl/lbn_flit_fifo.sv
rtl/lbn_crc32.sv
rtl/lbn_lane_map.sv
rtl/lbn_lane_align.sv
rtl/lbn_phy_tx.sv
rtl/lbn_phy_rx_watch.sv
rtl/lbn_phy_rx.sv
rtl/lbn_train_ctrl.sv
rtl/lbn_flit_fifo_chk.sv
rtl/lbn_crc32_chk.sv
rtl/lbn_sync_bit_chk.sv
rtl/lbn_rst_sync_chk.sv
rtl/lbn_phy_tx_chk.sv
rtl/lbn_phy_rx_chk.sv
rtl/lbn_phy_rx_watch_chk.sv
rtl/lbn_train_ctrl_chk.sv
dv/dpi/lbn_zlib_dpi.c
dv/unit/lbn_phy_tb.sv
