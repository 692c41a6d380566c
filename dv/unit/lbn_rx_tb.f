rtl/lbn_pkg.sv
rtl/lbn_ram_1r1w.sv
rtl/lbn_sync_fifo.sv
rtl/lbn_ram_fifo.sv
rtl/lbn_order_queue.sv
rtl/lbn_tlp_store.sv
rtl/lbn_deframer.sv
rtl/lbn_egress_track.sv
rtl/lbn_egress_local.sv
rtl/lbn_egress.sv
rtl/lbn_ram_1r1w_chk.sv
rtl/lbn_sync_fifo_chk.sv
rtl/lbn_ram_fifo_chk.sv
rtl/lbn_tlp_store_chk.sv
rtl/lbn_deframer_chk.sv
rtl/lbn_egress_local_chk.sv
rtl/lbn_egress_chk.sv
dv/unit/lbn_rx_tb.sv
