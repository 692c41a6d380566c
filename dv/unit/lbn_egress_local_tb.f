rtl/lbn_pkg.sv
rtl/lbn_ram_1r1w.sv
rtl/lbn_ram_fifo.sv
rtl/lbn_sync_fifo.sv
rtl/lbn_egress_local.sv
rtl/lbn_ram_1r1w_chk.sv
rtl/lbn_ram_fifo_chk.sv
rtl/lbn_sync_fifo_chk.sv
rtl/lbn_egress_local_chk.sv
dv/unit/lbn_egress_local_tb.sv
