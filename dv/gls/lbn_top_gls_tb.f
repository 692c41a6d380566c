+incdir+dv/tb
+define+LBN_GATE_LEVEL
--timescale 1ps/1ps
rtl/lbn_pkg.sv
dv/macro/fakeregfile_128x64.sv
dv/macro/fakeram7_256x256.sv
dv/dpi/lbn_zlib_dpi.c
dv/tb/lbn_tb_pkg.sv
dv/tb/lbn_tb_ref.sv
dv/tb/lbn_tb_scoreboard.sv
dv/tb/lbn_tb_phy.sv
dv/tb/lbn_tb_flit_mon.sv
dv/tb/lbn_tb_train_mon.sv
dv/tb/lbn_tb_host.sv
dv/tb/lbn_top_tb.sv
