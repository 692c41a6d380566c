rtl/lbn_pkg.sv
rtl/lbn_credit_mgr.sv
rtl/lbn_credit_mgr_chk.sv
dv/unit/lbn_credit_mgr_tb.sv
