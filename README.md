# Lambarene-D2D

Lambarene-D2D is a die-to-die adapter that tunnels four PCIe Gen5 x4
hierarchies between two dies over 16 lanes plus a spare at 16 GT/s. The same
SystemVerilog block, `lbn_d2d`, sits on both dies. It carries TLPs in 256-byte
flits with CRC-32 and go-back-N replay, keeps PCIe ordering per host, and
tracks 2,048 non-posted requests for completion timeout.

```
 host ports x4 -> ingress x4 -> ingress store x4 -> arbiter -> packer -> link TX -> TX FIFO -> PHY TX -> lanes
                  parse,        per-host banks,      DRR,       slots,    seq, CRC,   core to    stripe, idle,
                  firewall      class queues         credits    prefix    replay      word clk   parity, training

 lanes -> PHY RX -> RX FIFO -> link RX -> deframer -> egress x4 -> host ports x4
          align,    word clk   seq, ACK,  slots,      store, ordering,
          deskew,   to core    NAK        routing     port credits
          lane map, CRC

 completion tracker (512 entries per host), credit manager, host state manager,
 APB4 registers and the management channel sit beside the data path
```

## Features

- Four host ports per die, each a 256-bit TLP stream with separate header and
  data channels, valid/ready handshakes and per-class PCIe credits.
- P, NP and Cpl classification, malformed and poisoned TLP handling, a
  requester-ID and address-window firewall, Unsupported Request completions for
  dropped requests.
- Per-host ingress and egress stores with P/NP/Cpl rings, PCIe ordering with
  relaxed ordering and ID-based ordering.
- Deficit round robin across hosts with programmable weights and a starvation
  bound, cumulative link credits with per-host epochs, completion space
  reserved at NP grant.
- 256-byte flits of 16 slots with a 4-byte tunnel prefix per segment, 10-bit
  sequence numbers, a 64-flit replay buffer, zlib-compatible CRC-32.
- Word alignment, deskew up to 16 UI, spare-lane substitution and x8 degrade by
  in-band retrain.
- Completion tracker with tag remap (tags 256 to 767), timeout scan every
  960 ns and synthesized Completer Abort completions.
- Per-host bring-up, hot reset, quiesce and credit re-initialization, shadow
  configuration committed at a flit boundary, APB4 register file and remote
  register access through the flits.
- Build options that remove lane repair, the firewall, ID-based ordering and
  relaxed ordering (`rtl/lbn_d2d_*.f`).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, one module per file, and its `.f` file lists |
| `dv/unit/` | unit testbenches |
| `dv/tb/` | the two-die top-level testbench, reference model and scoreboard |
| `dv/tests/cases/` | the top-level test list and the known failures |
| `doc/` | specification (`interface.rst`), architecture, design review, unit notes |
| `model/` | Rumur models of the replay and quiesce protocols |
| `syn/` | synthesis and layout configuration |
| `sw/` | C register header |

## Running

The test command is `make lint elab test mutants`, which `.ci/run` calls after
installing its packages. It needs Verilator 5.052, slang, Yosys with
`read_slang` and zlib. `make test` also runs a subset of the top-level tests
against each option build. `make perf` prints the throughput and latency
figures. `make formal` runs the SymbiYosys jobs in `dv/formal/`, `make model`
runs the protocol models (Rumur), and `make synth` and `make pnr` run the
OpenROAD flow. These four run outside CI.

## Measured results

Figures from the runs of this landing. Each names the make target that measured
it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| TLP data throughput, four hosts, 256-byte posted writes, 200 ns round trip, 4 DW headers | at least 205 Gb/s | 213.3 Gb/s | `make perf` |
| same, 3 DW headers | at least 205 Gb/s | 225.7 Gb/s | `make perf` |
| idle-link latency, reads of any size and other TLPs with up to 64 bytes | at most 48 cycles | 39 to 44 cycles | `make perf` |
| idle-link latency, worst over every type and size | at most 48 cycles | 64 cycles (512-byte writes and MsgD) | `make perf` |
| flit packing, back-to-back 256-byte writes | | 100.0% (4 DW), 99.85% (3 DW) | `make test` (`lbn_flit_packer_tb`) |
| link goodput at a 1e-4 flit error rate | loss under 2% | loss 0.28% | `make test` (`lbn_link_tx_tb`) |
| same, two dies, four hosts both ways, 200 ns round trip, single bit errors | loss under 2% | loss 0.54% (3 errors, seed 3) | `make perf` (`top_perf_error_random_3`) |
| same, 8-word bursts | loss under 2% | loss 0.18% (one burst, seed 1) | `make perf` (`top_perf_error_burst_1`) |
| spare-lane swap stall | under 4,000 cycles | 578 cycles | `make test` (`lbn_phy_tb`) |
| spare-lane swap stall, two dies under traffic | under 4,000 cycles | 607 cycles | `make test` (`top_lane_swap_1`) |
| spare-lane swap stall, writes at full rate both ways | under 4,000 cycles | 594 cycles | `make test` (`top_lane_spare_traffic_1`) |
| small TLPs, host 0 alone, 200 ns round trip: 3 DW reads of 64 bytes, 64-byte writes, 128-byte completions | none (one Gen5 x4 controller carries 128 Gb/s) | 92.6 Mreq/s, 84.6 Gb/s, 94.9 Gb/s | `make perf` (`perf_small`) |
| same, four hosts | none (link target 205 Gb/s) | 345.2 Mreq/s, 191.9 Gb/s, 213.3 Gb/s | `make perf` (`perf_small`) |
| 256-byte writes, host 0 alone, 3 DW and 4 DW headers | none (128 Gb/s per controller) | 84.4 and 84.5 Gb/s | `make perf` (`perf_one_host`) |
| replay protocol model | no violation | 1,693,184 states, no violation | `make model` |
| quiesce and hot-reset model, host 0 alone and with host 1 live | no violation | 3,494,624 and 15,008,016 states, no violation | `make model` |
| worst post-synthesis setup slack, 533 MHz, slow corner, 21 units (not `lbn_cpl_tracker`) | 0 ps or more | -34 ps (`lbn_egress` input port path, +260.8 ps in the full top); register-to-register paths all positive | `make synth UNIT=<unit>` |
| full-size synthesis, run time and worst setup slack at the slow corner | within an hour, 0 ps or more | 58 min; core +21.8 ps (port) and +31.5 ps (internal), transmit word +1,122 ps, receive word +768 ps | `make synth` |
| full-size cells and area | | 746,095 cells, 248 `fakeregfile_128x64` and 2 `fakeram7_256x256` macros, 172,013 um2 | `make synth` |
| `lbn_cpl_tracker` worst setup slack, slow corner | 0 ps or more | +44.2 ps internal, -0.1 ps port | `make synth UNIT=lbn_cpl_tracker` |

The top-level figures were measured by the top-level testbench on fixed seeds
with the PHY model at zero delay (latency) or at a 200 ns round trip
(throughput). Synthesis ran unit by unit on ASAP7 with the RAM macros. The
full-size top and the tracker were synthesized with ABC's area script on the
sources of an earlier commit of this landing, before the receive, transmit and
control changes were merged. No unit has been placed and routed to sign-off.

## Known issues

| Issue | Reason |
|---|---|
| Latency above 48 cycles for writes and MsgD of 256 bytes and more (50 to 64 cycles) | Ingress is store-and-forward per TLP, so each further 32-byte port beat adds a cycle. |
| `top_np_2048_mixed_1` fails: with mixed read sizes a host holds about 250 reads outstanding, not 512 | Each read reserves its worst-case completion space at grant; the default completion ring covers 512 single-completion reads, not 512 reads of mixed sizes. The test expectation and the capacity rule in the specification must be reconciled. |
| `top_reset_core_1` fails: after one die's core reset in mid-traffic a completion already counted by the tracker is lost, and once the tunnels return the reset die's NPs are accepted but never delivered | Not fully diagnosed. In a run of seed 1 every NP that die A sends after the tunnels return, on all four hosts, stays undelivered at die B while die A's posted writes arrive. A matched completion that the link reset cuts in the deframer loses its data, and when it was the last one its freed entry gets no Completer Abort, which fits the lost completion but was not seen in that run. |
| `top_hot_reset_1` fails: the store checkers `a_release_used` and `a_pop_order` fire during a hot reset under traffic | The ingress flush used to empty the rings under TLPs that the packer still released, which is fixed here: a flush now keeps popped TLPs until their release. While it flushes, `lbn_egress` still pops the heads of its store whether or not they are eligible. The test was not rerun on this branch. |
| One host sending alone reaches about 65 Gb/s | A host can have no more in flight than its far egress P ring, 4,096 bytes at the reset partition, against a credit round trip of about 500 ns. About 512 slots or a round trip near 250 ns would be needed for 16 GB/s. Four hosts together meet the throughput target. |
| One host sending alone reaches 65 to 85 Gb/s of the 128 Gb/s of its Gen5 x4 controller (84.4 Gb/s for 256-byte writes in `perf_one_host`, 92.6 million 3 DW reads per second in `perf_small`) | Four hosts together meet the throughput target. |
| `top_ur_atomic_1` fails: a UR completion for a refused atomic carries the operand size as byte count (8 for an 8-byte Swap, 16 for a 32-byte CAS), the reference model expects 4 | The specification gives the UR byte count for non-memory requests (4) and memory reads only, not for atomics. |
| At 1e-4 the top-level goodput tests draw only zero to three errors per run, and `top_perf_error_random_1` fails because it draws none | 3,000 writes per host give about 1.5 expected errors per direction, so the top-level loss figures rest on a few errors. |
| Input-port path of `lbn_egress` missed 533 MHz by 34 ps after synthesis; the unit has not been synthesized again since its store write port was registered | The register adds one cycle to every TLP from the link, and the latency figures above were measured before it. |
| Mutants: the full table has not been run to its end on the current sources, so `make mutants` is not shown to pass; rows 1, 2 and 3 were killed, row 27 is retired and row 31 replaces it | Two runs on the shared machine were stopped by their time limits, mostly in the unit builds. Rows are now placed by their text and recorded neighbours, so a moved row goes to its own statement and a vanished or ambiguous one fails the step. |
| Full-size `make synth` has not been repeated on the current sources, so the synthesis figures above are from an earlier commit | A run was started on the current sources and stopped after 40 minutes, still in Yosys, because the shared machine was out of memory and the run would not have finished in the time available. |
| `make pnr` has not been run on the full top, and the full top and `lbn_cpl_tracker` are mapped with ABC's area script | The speed script spends over 8 minutes of processor time per tracker host on its per-entry index decodes; the area script costs margin (egress ordering path 31.5 ps against 269 ps). |
| The full CI run (`.ci/run`) has not been timed to its end, so the half-hour aim is not shown | The test step stops on failing top-level tests. The testbench builds now compile every generated C++ file on its own; on the shared machine one top-level build then took 17 minutes of processor time and 22.5 minutes of wall time, while the earlier grouped build, run at the same time, had not finished after 60 minutes. |
| The cut-through data path is specified (architecture, "Cut-through forwarding") and reviewed, but not built | The RTL is still store-and-forward per TLP. |
| Three of the quiesce model's five counterexamples (write in the far ring, second quiesce while the far die waits, completion queued at HOST_DOWN) are not directed tests | The model finished after the RTL was integrated. The epoch in DOWN_ACK and the credit mute are in the RTL and covered by `lbn_host_state_tb` and `lbn_credit_mgr_tb`. The ingress flush on HOST_DOWN drops queued completions with every other queued TLP, covered by `lbn_ingress_tb`. |
| The tracker's exactly-once formal job (`dv/formal/trk_exactly_once.sby`) is bounded to 13 cycles, so it reaches no timeout and does not check that every request ends | Unbounded runs of `abc pdr` did not finish within about 25 minutes; the bounded depth is the one that finished on this machine. |
| No coverage target, and `make formal` is not run by CI | Coverage joins once the top-level regression is complete, formal once its first jobs pass. |
| `top_cpl_timeout_race_1` and `top_cpl_timeout_flood_1` fail: Completer Aborts are offered at the port up to 111 cycles (race, ports always ready) and 11 cycles (flood, ports ready half the time) after the timeout plus one scan period | Not yet diagnosed. The specification gives this bound without a condition on the requester's port. |
| `top_hot_reset_replay_1` fails: the controller model reports a data beat taken in the cycle its hot reset starts, then the ingress store checker `a_release_used` fires on die A host 1 | The controller model clears its ingress queues before it counts the handshake of that cycle. The checker failure is not yet diagnosed. |
| `top_tx_fifo_reset_core_1` fails: a core reset of die A in mid-flit leaves a flit with a zero fourth word and a bad CRC on the lanes (3 of 4 resets), and after the last reset the writes queued at die A are never sent | Not yet diagnosed. The specification does not say what the lanes carry while the sending die's core is in reset. |
| `top_error_stress_1` failed as run because its requests ran out before the stuck-lane phase | The test now starts fresh requests in every phase; that version has not been run. |
| The 64 ms end of the completion timeout range has no top-level test | Even on the test time base it takes about 533,000 core cycles, far more than the run time of one test. |
| An ingress partition change at link-down drops popped TLPs that the packer has not yet released | Their later release is not counted. It needs a partition change and a popped TLP held by the packer for the whole link-down time. |
| `top_perf_hot_reset_die_b_1`, `top_core_reset_after_hot_reset_1`, `top_model_ring_write_hot_reset_1` and `top_model_cpl_at_host_down_1` fail: the store checker `a_release_used` fires on the host's ingress or egress store at a hot reset | Seen with the reset on either die, with writes held in the far egress ring, and during a quiesce; same area as the `a_pop_order` failure of `top_hot_reset_1`. |
| `top_model_reset_after_reinit_1`, `top_model_update_during_reset_1`, `top_model_second_quiesce_1`, `top_quiesce_partition_1` and `top_quiesce_quarantined_1` fail on the arbiter checker `a_reservation_not_negative` | The quiesce, hot reset and rejoin steps of these tests pass, and the checker then fires in the traffic that follows (in `quiesce_partition` before its partition checks). The same checker fails `top_mgmt_ctrl_mix_1` without any quiesce or reset, on this branch and on the design it started from. |
| `top_commit_drr_1` fails: with DRR_QUANTUM committed as 64, 64, 64 and 48 under full traffic, host 3 keeps a 0.240 share instead of 3/15 | Not yet diagnosed. COMMIT_STATUS.PENDING clears, and the per-host ceiling of the single-host row may be involved. |
| `top_lane_degrade_x8_1` fails: a flit with a bad CRC is seen on die B's transmit lanes just after a second lane toward die A sticks; the link then runs at x8 (113.0 Gb/s die B to A) without loss | Not yet diagnosed. |
| `top_perf_hot_reset_1` and `top_perf_hot_reset_two_1` are listed as failing | Their last run failed on a controller model fault that was corrected afterwards; they have not been run again. |
