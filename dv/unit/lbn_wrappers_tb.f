rtl/lbn_pkg.sv
rtl/lbn_ram_1r1w.sv
rtl/lbn_ram_1rw.sv
rtl/lbn_sync_bit.sv
rtl/lbn_rst_sync.sv
rtl/lbn_sync_handshake.sv
rtl/lbn_sync_fifo.sv
rtl/lbn_flit_fifo.sv
rtl/lbn_ram_1r1w_chk.sv
rtl/lbn_ram_1rw_chk.sv
rtl/lbn_sync_bit_chk.sv
rtl/lbn_rst_sync_chk.sv
rtl/lbn_sync_handshake_chk.sv
rtl/lbn_sync_fifo_chk.sv
rtl/lbn_flit_fifo_chk.sv
dv/unit/lbn_wrappers_tb.sv
