+define+LBN_RAM_MACROS
rtl/lbn_pkg.sv
dv/macro/fakeregfile_128x64.sv
dv/macro/fakeram7_256x256.sv
rtl/lbn_ram_1r1w.sv
rtl/lbn_ram_1rw.sv
rtl/lbn_ram_1r1w_chk.sv
rtl/lbn_ram_1rw_chk.sv
dv/unit/lbn_ram_macro_tb.sv
