rtl/lbn_pkg.sv
rtl/lbn_ram_1r1w.sv
rtl/lbn_order_queue.sv
rtl/lbn_tlp_store.sv
rtl/lbn_tlp_store_core.sv
rtl/lbn_ram_1r1w_chk.sv
rtl/lbn_tlp_store_chk.sv
dv/unit/lbn_tlp_store_harness.sv
dv/unit/lbn_tlp_store_tb.sv
