rtl/lbn_pkg.sv
rtl/lbn_ram_1rw.sv
rtl/lbn_replay_buf.sv
rtl/lbn_crc32.sv
rtl/lbn_sync_bit.sv
rtl/lbn_sync_fifo.sv
rtl/lbn_flit_fifo.sv
rtl/lbn_link_tx.sv
rtl/lbn_link_rx.sv
rtl/lbn_ram_1rw_chk.sv
rtl/lbn_replay_buf_chk.sv
rtl/lbn_crc32_chk.sv
rtl/lbn_sync_bit_chk.sv
rtl/lbn_sync_fifo_chk.sv
rtl/lbn_flit_fifo_chk.sv
rtl/lbn_link_tx_chk.sv
rtl/lbn_link_rx_chk.sv
dv/dpi/lbn_zlib_dpi.c
dv/unit/lbn_link_tx_tb.sv
