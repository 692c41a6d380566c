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

The test command is `make lint elab test`, which `.ci/run` calls after
installing its packages. It needs Verilator 5.052, slang, Yosys with
`read_slang` and zlib. `make perf` prints the throughput and latency figures.
`make model` runs the protocol models (Rumur), and `make synth` and `make pnr`
run the OpenROAD flow. These three run outside CI.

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
| replay protocol model | no violation | 1,693,184 states, no violation | `make model` |
| quiesce and hot-reset model, host 0 alone and with host 1 live | no violation | 3,494,624 and 15,008,016 states, no violation | `make model` |
| worst post-synthesis setup slack, 533 MHz, slow corner, 21 units (not `lbn_cpl_tracker`) | 0 ps or more | -34 ps (`lbn_egress` input port path); register-to-register paths all positive | `make synth UNIT=<unit>` |

The top-level figures were measured by the top-level testbench on fixed seeds
with the PHY model at zero delay (latency) or at a 200 ns round trip
(throughput). Synthesis ran unit by unit on ASAP7 with the RAM macros. The
full-size top was not synthesized to the end and no unit has been placed and
routed to sign-off.

## Known issues

| Issue | Reason |
|---|---|
| Latency above 48 cycles for writes and MsgD of 256 bytes and more (50 to 64 cycles) | Ingress is store-and-forward per TLP, so each further 32-byte port beat adds a cycle. |
| `top_np_2048_mixed_1` fails: with mixed read sizes a host holds about 250 reads outstanding, not 512 | Each read reserves its worst-case completion space at grant; the default completion ring covers 512 single-completion reads, not 512 reads of mixed sizes. The test expectation and the capacity rule in the specification must be reconciled. |
| `top_reset_core_1` fails: after one die's core reset in mid-traffic a completion already counted by the tracker is lost, and once the tunnels return the reset die's NPs are accepted but never delivered | Not yet diagnosed; the far-host-lost drain on a link reset is new in this landing. |
| `top_hot_reset_1` fails: the ingress store checker `a_pop_order` fires on the far die during a hot reset under traffic | The host-down flush pops queue heads without regard to ordering. |
| One host sending alone reaches about 65 Gb/s | Seen in the top-level testbench and not yet diagnosed; four hosts together meet the throughput target. |
| At 1e-4 the top-level goodput tests draw only zero to three errors per run, and `top_perf_error_random_1` fails because it draws none | 3,000 writes per host give about 1.5 expected errors per direction, so the top-level loss figures rest on a few errors. |
| Mutants: 1 of 30 survives (row 30 of `dv/mutants/mutants.tsv`), and `make mutants` is not yet run by CI | Rows 2, 8, 4 and 20 are killed by new unit cases (`dv/mutants/run.sh 2 8 4 20`); row 30 needs the case listed in the mutant notes. |
| Full-size synthesis, synthesis of `lbn_cpl_tracker` and `make pnr` not completed | The full top spent over 70 minutes in technology mapping; one unit layout (`lbn_link_tx`) reached global routing with +3.9 ps worst setup slack. |
| Input-port path of `lbn_egress` misses 533 MHz by 34 ps after synthesis | `dfr_eg_hdr_valid` feeds the ring accounting directly; it closes when the deframer drives it from a flop. |
| The top-level tests start from zero state, not random state | The top-level testbench does not yet initialize all of its own variables; unit tests do start from random state. |
| The drop of queued completions on HOST_DOWN found by the quiesce model is not in the RTL, and three of its five counterexamples (write in the far ring, second quiesce while the far die waits, completion queued at HOST_DOWN) are not directed tests | The model finished after the RTL was integrated. The epoch in DOWN_ACK and the credit mute are in the RTL and covered by `lbn_host_state_tb` and `lbn_credit_mgr_tb`. |
| Coverage and formal targets are not built | They join once the top-level regression is complete. |
| A quiesce re-initialization applies the ingress partition while the controller still holds credits from the old one | The ingress partition should change only at the host's next link-up. |
| `top_cpl_timeout_race_1` and `top_cpl_timeout_flood_1` fail: Completer Aborts are offered at the port up to 111 cycles (race, ports always ready) and 11 cycles (flood, ports ready half the time) after the timeout plus one scan period | Not yet diagnosed. The specification gives this bound without a condition on the requester's port. |
| `top_hot_reset_replay_1` fails: the controller model reports a data beat taken in the cycle its hot reset starts, then the ingress store checker `a_release_used` fires on die A host 1 | The controller model clears its ingress queues before it counts the handshake of that cycle. The checker failure is not yet diagnosed. |
| `top_tx_fifo_reset_core_1` fails: a core reset of die A in mid-flit leaves a flit with a zero fourth word and a bad CRC on the lanes (3 of 4 resets), and after the last reset the writes queued at die A are never sent | Not yet diagnosed. The specification does not say what the lanes carry while the sending die's core is in reset. |
| `top_error_stress_1` failed as run because its requests ran out before the stuck-lane phase | The test now starts fresh requests in every phase; that version has not been run. |
| The 64 ms end of the completion timeout range has no top-level test | Even on the test time base it takes about 533,000 core cycles, far more than the run time of one test. |
| A quiesce still does not end on quarantined tracker entries at the top level | The host state manager declares the far host lost when a quiesce is left with only quarantined entries (`lbn_host_state_tb`), but the tracker has no per-host quarantine output yet, so `lbn_d2d` ties `trk_quarantine` to 0. |
| A crossed host down that starts with unequal epochs (a quiesce finished on one die only) can leave the epochs unequal | Each DOWN_ACK carries its sender's flipped epoch; this case was not in the quiesce model and has no test. |
