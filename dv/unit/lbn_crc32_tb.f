rtl/lbn_pkg.sv
rtl/lbn_crc32.sv
rtl/lbn_crc32_chk.sv
dv/dpi/lbn_zlib_dpi.c
dv/unit/lbn_crc32_tb.sv
