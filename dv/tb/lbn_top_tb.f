-f rtl/lbn_d2d.f
+incdir+dv/tb
-f rtl/lbn_sim_chk.f
--timescale 1ps/1ps
dv/dpi/lbn_zlib_dpi.c
dv/tb/lbn_tb_pkg.sv
dv/tb/lbn_tb_ref.sv
dv/tb/lbn_tb_scoreboard.sv
dv/tb/lbn_tb_phy.sv
dv/tb/lbn_tb_flit_mon.sv
dv/tb/lbn_tb_train_mon.sv
dv/tb/lbn_tb_host.sv
dv/tb/lbn_top_tb.sv
