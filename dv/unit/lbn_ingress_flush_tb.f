rtl/lbn_pkg.sv
rtl/lbn_sync_fifo.sv
rtl/lbn_firewall.sv
rtl/lbn_ingress.sv
rtl/lbn_sync_fifo_chk.sv
rtl/lbn_ingress_chk.sv
dv/unit/lbn_ingress_flush_tb.sv
