rtl/lbn_pkg.sv
rtl/lbn_credit_mgr.sv
rtl/lbn_arbiter.sv
rtl/lbn_credit_mgr_chk.sv
rtl/lbn_arbiter_chk.sv
dv/unit/lbn_arbiter_tb.sv
