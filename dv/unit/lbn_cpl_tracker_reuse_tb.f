rtl/lbn_pkg.sv
rtl/lbn_trk_pkg.sv
rtl/lbn_ram_1r1w.sv
rtl/lbn_ram_fifo.sv
rtl/lbn_sync_fifo.sv
rtl/lbn_trk_free_list.sv
rtl/lbn_trk_host.sv
rtl/lbn_cpl_tracker.sv
rtl/lbn_ram_1r1w_chk.sv
rtl/lbn_ram_fifo_chk.sv
rtl/lbn_sync_fifo_chk.sv
rtl/lbn_trk_host_chk.sv
rtl/lbn_cpl_tracker_chk.sv
dv/unit/lbn_cpl_tracker_tb.sv
dv/unit/lbn_cpl_tracker_reuse_tb.sv
