rtl/lbn_pkg.sv
rtl/lbn_host_state.sv
rtl/lbn_host_state_chk.sv
dv/unit/lbn_host_state_tb.sv
