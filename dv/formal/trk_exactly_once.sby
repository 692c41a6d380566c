[options]
mode bmc
depth 13
multiclock off

[engines]
abc bmc3

[script]
read_slang lbn_pkg.sv lbn_trk_pkg.sv lbn_ram_1r1w.sv lbn_sync_fifo.sv lbn_trk_free_list.sv lbn_trk_host.sv trk_exactly_once.sv --top trk_exactly_once
prep -top trk_exactly_once

[files]
rtl/lbn_pkg.sv
rtl/lbn_trk_pkg.sv
rtl/lbn_ram_1r1w.sv
rtl/lbn_sync_fifo.sv
rtl/lbn_trk_free_list.sv
rtl/lbn_trk_host.sv
dv/formal/trk_exactly_once.sv
