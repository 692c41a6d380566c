rtl/lbn_pkg.sv
rtl/lbn_sync_fifo.sv
rtl/lbn_flit_packer.sv
rtl/lbn_sync_fifo_chk.sv
rtl/lbn_flit_packer_chk.sv
dv/unit/lbn_flit_packer_tb.sv
