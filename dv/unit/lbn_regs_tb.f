rtl/lbn_pkg.sv
rtl/lbn_sync_fifo.sv
rtl/lbn_sync_fifo_chk.sv
rtl/lbn_regs_events.sv
rtl/lbn_regs.sv
rtl/lbn_mgmt.sv
rtl/lbn_regs_events_chk.sv
rtl/lbn_regs_chk.sv
rtl/lbn_mgmt_chk.sv
dv/unit/lbn_regs_tb.sv
