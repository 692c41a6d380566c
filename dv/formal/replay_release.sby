[tasks]
window4
window8

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
window4: read_slang -G REPLAY_FLITS=4 lbn_pkg.sv lbn_crc32.sv lbn_sync_fifo.sv lbn_link_tx.sv replay_buf_stub.sv replay_release_harness.sv --top lbn_replay_release_harness
window8: read_slang -G REPLAY_FLITS=8 lbn_pkg.sv lbn_crc32.sv lbn_sync_fifo.sv lbn_link_tx.sv replay_buf_stub.sv replay_release_harness.sv --top lbn_replay_release_harness
prep -top lbn_replay_release_harness

[files]
rtl/lbn_pkg.sv
rtl/lbn_crc32.sv
rtl/lbn_sync_fifo.sv
rtl/lbn_link_tx.sv
dv/formal/replay_buf_stub.sv
dv/formal/replay_release_harness.sv
