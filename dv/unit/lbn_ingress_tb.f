rtl/lbn_pkg.sv
rtl/lbn_ram_1r1w.sv
rtl/lbn_sync_fifo.sv
rtl/lbn_firewall.sv
rtl/lbn_ingress.sv
rtl/lbn_order_queue.sv
rtl/lbn_tlp_store.sv
rtl/lbn_tlp_store_core.sv
rtl/lbn_ram_1r1w_chk.sv
rtl/lbn_sync_fifo_chk.sv
rtl/lbn_ingress_chk.sv
rtl/lbn_tlp_store_chk.sv
dv/unit/lbn_ingress_harness.sv
dv/unit/lbn_ingress_tb.sv
// the harness compiles to one C++ function of several megabytes, which gcc takes
// far longer to optimize than the testbench takes to run unoptimized
-MAKEFLAGS OPT_FAST=-O0
