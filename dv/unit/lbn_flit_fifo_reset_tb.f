rtl/lbn_sync_bit.sv
rtl/lbn_rst_sync.sv
rtl/lbn_flit_fifo.sv
rtl/lbn_sync_bit_chk.sv
rtl/lbn_rst_sync_chk.sv
rtl/lbn_flit_fifo_chk.sv
dv/unit/lbn_flit_fifo_reset_tb.sv
