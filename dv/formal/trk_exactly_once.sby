[tasks]
once default
window default
bound default
cover default
unreached default
induct

[options]
once: mode bmc
once: depth 14
window: mode bmc
window: depth 13
bound: mode bmc
bound: depth 28
cover: mode cover
cover: depth 24
unreached: mode cover
unreached: depth 15
induct: mode prove
induct: depth 6
multiclock off

[engines]
once: smtbmc --nopresat bitwuzla
window: smtbmc bitwuzla
cover: smtbmc bitwuzla
unreached: smtbmc bitwuzla
bound: smtbmc --syn --nopresat bitwuzla
induct: smtbmc yices

[script]
once: read_slang -G TIMEOUT=1 -G ABORT=1 -G MATCH=1 -G WINDOW=0 -G BOUND=0 lbn_pkg.sv lbn_trk_pkg.sv lbn_ram_1r1w.sv lbn_ram_fifo.sv lbn_sync_fifo.sv lbn_trk_free_list.sv lbn_trk_host.sv trk_exactly_once.sv --top trk_exactly_once
induct: read_slang -G TIMEOUT=1 -G ABORT=1 -G MATCH=1 -G INVARIANT=1 -G WINDOW=0 -G BOUND=0 lbn_pkg.sv lbn_trk_pkg.sv lbn_ram_1r1w.sv lbn_ram_fifo.sv lbn_sync_fifo.sv lbn_trk_free_list.sv lbn_trk_host.sv trk_exactly_once.sv --top trk_exactly_once
window: read_slang -G TIMEOUT=1 -G TEST_TIME=1 -G ABORT=0 -G MATCH=0 -G WINDOW=1 -G BOUND=0 lbn_pkg.sv lbn_trk_pkg.sv lbn_ram_1r1w.sv lbn_ram_fifo.sv lbn_sync_fifo.sv lbn_trk_free_list.sv lbn_trk_host.sv trk_exactly_once.sv --top trk_exactly_once
bound: read_slang -G TIMEOUT=1 -G TEST_TIME=1 -G ABORT=0 -G MATCH=0 -G WINDOW=0 -G BOUND=1 lbn_pkg.sv lbn_trk_pkg.sv lbn_ram_1r1w.sv lbn_ram_fifo.sv lbn_sync_fifo.sv lbn_trk_free_list.sv lbn_trk_host.sv trk_exactly_once.sv --top trk_exactly_once
cover: read_slang -G TIMEOUT=1 -G TEST_TIME=1 -G ABORT=0 -G MATCH=0 -G WINDOW=0 -G BOUND=0 -G COVER=1 lbn_pkg.sv lbn_trk_pkg.sv lbn_ram_1r1w.sv lbn_ram_fifo.sv lbn_sync_fifo.sv lbn_trk_free_list.sv lbn_trk_host.sv trk_exactly_once.sv --top trk_exactly_once
unreached: read_slang -G TIMEOUT=1 -G TEST_TIME=1 -G ABORT=0 -G MATCH=0 -G WINDOW=0 -G BOUND=0 -G UNREACHED=1 lbn_pkg.sv lbn_trk_pkg.sv lbn_ram_1r1w.sv lbn_ram_fifo.sv lbn_sync_fifo.sv lbn_trk_free_list.sv lbn_trk_host.sv trk_exactly_once.sv --top trk_exactly_once
prep -top trk_exactly_once
memory_map
opt -full

[files]
rtl/lbn_pkg.sv
rtl/lbn_trk_pkg.sv
rtl/lbn_ram_1r1w.sv
rtl/lbn_ram_fifo.sv
rtl/lbn_sync_fifo.sv
rtl/lbn_trk_free_list.sv
rtl/lbn_trk_host.sv
dv/formal/trk_exactly_once.sv
