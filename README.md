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
- Cut-through forwarding: a TLP with data is granted once its header and first
  beat are stored and is offered at the far port once its first beat arrives.
  A paused TLP continues in later beats behind continuation prefixes, and a
  TLP that cannot finish ends with a nullify marker on the link and a
  discontinue flag at the port. Both data channels carry the discontinue flag.
- Deficit round robin across hosts with programmable weights and a starvation
  bound, cumulative link credits with per-host epochs, completion space
  reserved at NP grant.
- 256-byte flits of 16 slots with a 4-byte tunnel prefix per segment, 10-bit
  sequence numbers, a 64-flit replay buffer, zlib-compatible CRC-32.
- Word alignment, deskew up to 16 UI, spare-lane substitution and x8 degrade by
  in-band retrain.
- Completion tracker with tag remap (tags 256 to 767), a timeout scan that
  visits every entry every 240 ns and synthesized Completer Abort completions.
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
| TLP data throughput, four hosts, 256-byte posted writes, 200 ns round trip, 4 DW headers | at least 205 Gb/s | 213.3 Gb/s | `make perf` (`perf`) |
| same, 3 DW headers | at least 205 Gb/s | 226.2 Gb/s | `make perf` (`perf`) |
| same, with every fourth write of hosts 0 and 1 pausing mid-TLP | at least 205 Gb/s | 224.7 Gb/s (3 DW), 213.3 Gb/s (4 DW) | `make perf` (`perf_cut`) |
| idle-link latency, header to header, every TLP type and size (241 types and sizes up to 512 bytes) | at most 48 cycles | 48 cycles worst (CplD of 316 bytes), none above | `make perf` (`perf_cut`) |
| idle-link latency, the types and sizes of `perf` | at most 48 cycles | 43 cycles worst | `make perf` (`perf`) |
| other hosts' throughput during one host's hot reset and rejoin, four hosts both ways | within 5% of steady state | met on every other host and direction, reset on die A, on die B and twice (55.2 to 55.9 Gb/s steady, 63.0 to 75.7 Gb/s during) | `make perf` (`perf_hot_reset`, `perf_hot_reset_die_b`, `perf_hot_reset_two`, first reset) |
| flit packing, back-to-back 256-byte writes | | 100.0% (4 DW), 99.85% (3 DW) | `make test` (`lbn_flit_packer_tb`) |
| link goodput at a 1e-4 flit error rate | loss under 2% | loss 0.28% | `make test` (`lbn_link_tx_tb`) |
| same, two dies, four hosts both ways, 200 ns round trip, single bit errors spread at 1e-4 | loss under 2% | loss 0.36% and 0.18% (seeds 1 and 3), one error on each link | `make perf` (`top_perf_error_random_3`, `_1`) |
| same, 8-word bursts spread at 1e-4 | loss under 2% | loss 0.12% (one burst on each link, seed 1) | `make perf` (`top_perf_error_burst_1`) |
| spare-lane swap stall | under 4,000 cycles | 578 cycles | `make test` (`lbn_phy_tb`) |
| spare-lane swap stall, two dies under traffic | under 4,000 cycles | 594 cycles | `make test` (`top_lane_swap_1`) |
| spare-lane swap stall, writes at full rate both ways | under 4,000 cycles | 595 cycles | `make test` (`top_lane_spare_traffic_1`) |
| small TLPs, host 0 alone, 200 ns round trip: 3 DW reads of 64 bytes, 64-byte writes, 128-byte completions | none (one Gen5 x4 controller carries 128 Gb/s) | 92.4 Mreq/s, 84.9 Gb/s, 95.0 Gb/s | `make perf` (`perf_small`) |
| same, four hosts | none (link target 205 Gb/s) | 373.7 Mreq/s, 192.0 Gb/s, 213.3 Gb/s | `make perf` (`perf_small`) |
| 256-byte writes, host 0 alone, 3 DW and 4 DW headers | none (128 Gb/s per controller) | 85.6 and 84.7 Gb/s | `make perf` (`perf_one_host`) |
| replay protocol model | no violation | 1,693,184 states, no violation | `make model` |
| quiesce and hot-reset model, host 0 alone and with host 1 live | no violation | 3,494,624 and 15,008,016 states, no violation | `make model` |
| worst post-synthesis setup slack, 533 MHz, slow corner, `lbn_arbiter`, `lbn_deframer`, `lbn_egress`, `lbn_ingress` and `lbn_tlp_store` | 0 ps or more | -86.6 ps between registers in `lbn_egress` (16 endpoints). Unit port paths miss by 401.3 ps (`lbn_arbiter`), 184.3 ps (`lbn_deframer`) and 122.0 ps (`lbn_ingress`). `lbn_tlp_store` meets with 92.5 ps | `make synth UNIT=<unit>` |
| full-size synthesis, run time and worst setup slack at the slow corner | within an hour, 0 ps or more | 96 min. Core -966.2 ps internal (ingress store ordering check through the arbiter pick to the ID-based ordering tables of the ingress stores) and -123.9 ps port (`host_link_up`), transmit word +1,075.8 ps, receive word +811.9 ps | `make synth` |
| full-size cells and area | | 1,084,633 cells, 137,517 flops, 248 `fakeregfile_128x64` and 2 `fakeram7_256x256` macros, 215,660 um2 | `make synth` |

The top-level figures were measured by the top-level testbench on fixed seeds
with the PHY model at zero delay (latency) or at a 200 ns round trip
(throughput), by `make perf` and `make test` on the sources of this landing.

The small-TLP figures have these limits. The arbiter grants one ring on
consecutive cycles (`lbn_arbiter_tb`), so it limits none of them.

- One host is held by its credit round trip of about 350 to 400 ns with the
  200 ns PHY round trip. Reads are bounded by the 32 NP header entries of the
  far egress ring, writes of any size by the 4,096 bytes (256 slots) of the far
  egress P ring, and the 128-byte completions by the reads from die B that
  they answer, which meet the 32 NP entries of die A's egress ring. These are
  the reset partitions, and a larger partition raises them.
- Four hosts writing 64 bytes are bound by the flit format. A 64-byte write
  with a 3 DW header takes five of the 15 payload slots of a flit (the prefix
  and header slot and four data slots), which leaves 192 Gb/s of TLP data on
  the 256 Gb/s of the lanes. A 128-byte completion takes nine slots, eight of
  them data, which gives 213.3 Gb/s. Four hosts reading are bound by each
  host's far NP ring as above.

The synthesis figures are post-synthesis on ASAP7 with the RAM macros, on the
sources of this landing. The completion tracker and the units not named above
were not synthesized again on their own, and their unit figures in the
implementation notes (Implementation, Results) are from an earlier landing. No unit has been placed
and routed to sign-off.

## Known issues

Every top-level test listed here is in `dv/tests/cases/known_failures.txt` with
the reason seen in the last run, and runs in `make test` without failing it.

| Issue | Reason |
|---|---|
| `reinit_tail_beat` fails: no tail of a paused write ends in the beat where the next write of its ring starts (170 tails, 70 of them behind pauses of four ports that end together), so the case it is for is not reached | Whether the arbiter and packer can produce that beat at all is not settled. The packer and arbiter rules allow it only for a tail of enough slots with no other host's continuation pending at its end (see Verification, Edge tests). The egress case itself (the tail of a TLP open at a re-initialization sharing a beat with a new TLP of its ring) is fixed and covered by the receive unit test. |
| `cpl_timeout_max` (the 64 ms end of the timeout range, on the test time base) is the longest test | It took 492 s in the `make test` run before landing, against the runner's 1,200 s wall-clock limit, and 2,452 s on a machine loaded by other builds. |
| The completion deadline (timeout plus one scan period) can be missed when 255 timeouts of one host are decided in one scan pass while its tracker pipeline is held, or when the host receives a dropped completion in nearly every beat, even with the requester's port idle in the last 192 cycles | The tracker scans four lanes of 128 entries and serves its aborts in the order their timeouts were decided, with the operations that send no abort in a queue of their own. The tracker unit case (all 2,048 entries timing out in one pass, a 64-cycle hold on one host and a stray completion every 48 cycles) meets the tracker's abort target of 512 x T + 288 cycles with 80 cycles to spare. A review model of 255 timeouts of one host sharing a timestamp with a 64-cycle hold puts the last abort about 33 cycles past that target; it was not simulated. Lookups of dropped completions take priority over aborts, so a stray completion in nearly every beat delays them past the bound. `cpl_deadline_full` (all 2,048 entries timing out, ports taking everything) meets the deadline. |
| `make formal` proves the replay property without a bound, but the tracker's exactly-once job is a bounded check: at-most-one end and no late delivery to depth 14, which reaches the first abort after a timeout, the timeout window to depth 13, the end bound shown to depth 27 of the 28 asked, so `make formal` fails on that task, and the covers to depth 24 | On the four-lane tracker the at-most-one-end, window and cover tasks passed, with the test-mode bit free in the window, bound and cover tasks and held clear in the at-most-one-end task. The end-bound task passed every step to depth 27, and its last step had not ended after 45 minutes at a load average of 40, so depth 28 is not shown. A request can find the operation of every other entry ahead of it in the decision queue, so the end bound is counted by entries, and the sweep bound after a far-host loss or link reset (25 cycles) is reached at depth 28 only for an edge in the first cycle after reset. k-induction of the at-most-one-end task fails in its induction step, because invariants for the free list, the scan and abort queues, the open completion register and the entry states are not written. The harness reads some of the tracker's internal signals, so a tracker that renames them needs the harness changed. |
| The 90% coverage goal is not met, and `make coverage` and `make formal` are not run by CI | `make coverage` on the unit testbenches measured 97.9% of the line and branch points of the design files it reached (2,384 of 2,436, every design file but `lbn_d2d.sv`). `lbn_d2d.sv` is compiled by no unit testbench and the top-level tests were not run with coverage, so its points are unknown. There are no cover points yet. Coverage and formal join CI once the feature set is complete. |
| The outstanding-NP rule leaves a header-limited host at N or N - 1 reads (doc/interface.rst states the band) | The ingress and the arbiter race for the last completion header entries, so an exact count cannot hold. |
| A tracker entry that ended goes back to the free list at its next scan visit, up to 128 cycles later | Slightly fewer usable entries under heavy read traffic. |
| The quiesce model does not cover the crossed host down, the drain after a flagged DOWN_ACK or a QUIESCE kept during the finish step | These were fixed in the RTL and have unit tests in `lbn_host_state_tb`. |
| A request with data whose beat is still owed at a far-host loss holds the far drain until the beat arrives, and is answered only if the beat arrives before the drain timer ends | `farnp_data_owed` and `farnp_malformed` show the Completer Abort for requests whose beat came within the 400-cycle pause of the write in front of them, against a DRAIN_TIME of 4,096. A controller that sends the beat later, or never, holds the drain until DRAIN_TIME. The egress flush that follows is a discard in the sense of Host ingress and TLP stores (Credits to the controller), so the abort is dropped and that request gets no completion. No test sends the beat after DRAIN_TIME, and no top-level test loses the far host by a link-down without hot reset. |
| `retrain_far_bit` fails: no flit of either die carries the far retrain request bit | Eleven LINK_CTRL.RETRAIN writes, three under traffic and eight on an idle link at stepped phases against the flit boundary, each gave exactly one retrain on both dies (`retrain_far_once` checks this and passes), and none put the bit on the lanes. A request written while the link trained gave neither the bit nor an extra retrain. The path through the flit header is exercised by `lbn_link_tx_tb` only, and whether any top-level event puts the bit on the lanes is not settled. |
| The core clock misses 533 MHz after synthesis, by 966.2 ps in the full top and by 86.6 ps in `lbn_egress` alone, and the full-size run took 96 minutes | The worst full-top path (72 cells) runs from the ordering check of a class queue in one ingress store through the arbiter's class and host pick to `arb_st_pop`, which updates the ID-based ordering tables of all four ingress stores in the same cycle. `host_link_up` reaches the same tables without a register (-123.9 ps). 15,061 core endpoints fail in all, most of them in the class queues of the ingress stores, and the deframer's stage-0 parse reaches the tracker hosts' entry state in the same cycle (-300.0 ps, 2,036 endpoints). In `lbn_egress` the ordering check of a class queue decides the class pick, whose pop adds the popped slot count in the queue counters (44 cells), and the void count of a re-initialization sets the store write count in front of the tracking adders of `lbn_egress_track`, which end in `void_slots_q` and `cur_dead_q` (41 cells). The pick through the 640-entry dead-flag mux keeps 18.1 ps in the unit run. `make pnr` has not been run on the full top. |
| A NAK started by a corrupted flit stays outstanding until the next expected DATA flit arrives, so while the far die sends no DATA flit a later lost DATA flit raises no new NAK and is resent only by the far die's replay timer | Seen in `nak_in_replay`, where die A counted 24 CRC errors and one NAK event because die B sent no DATA flit. It follows the flit format's NAK rule and costs one replay timer period, 512 cycles, per such loss. |
| A scan visit in the cycle after the tracker selects an entry's operation can queue a second operation for it, which does nothing but take a pipeline cycle | The queued flag clears at the select and the pending flag only at the commit a cycle later. The bound argument of the receive-side notes leaves these cycles out, and the tracker checker counts them as held cycles. The queued flag is also not cleared when the entry is freed, so such a repeat can meet the entry's next use. The proof's at-most-one-end task passes with it, and it was not analysed further. Found by the proof harness's cover. |
| The full CI run is above the half-hour aim on 8 cores | Measured in a clean clone of these sources with an empty HOME before landing: `make lint` 69 s, `make elab` 769 s (on a machine also running a proof), `make test` 2,561 s (117 passed, 2 listed known failures), `make mutants` 851 s (30 killed, 0 survived, 4 retired rows not run), about 4,250 s in all. |
