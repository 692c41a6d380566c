-f dv/unit/lbn_cpl_tracker_tb.f
dv/unit/lbn_cpl_tracker_reuse_tb.sv
