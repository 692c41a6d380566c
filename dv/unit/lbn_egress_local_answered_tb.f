-f dv/unit/lbn_egress_local_tb.f
dv/unit/lbn_egress_local_answered_tb.sv
