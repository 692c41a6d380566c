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
- Locally made completions (UR and Completer Abort) wait in queues of their own
  beside the egress store and pass completions of other requests that posted
  ordering holds. An abort waits only behind an earlier completion of its own
  request.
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
  visits every entry every 240 ns and synthesized Completer Abort completions,
  served in the order of the half pass in which their requests were allocated.
- Per-host bring-up, hot reset, quiesce and credit re-initialization, shadow
  configuration committed at a flit boundary, APB4 register file and remote
  register access through the flits. A quiesce holds P credits only once the
  far die reports its requests answered, so it finishes while a controller
  keeps completions behind posted writes. During a far host loss the ingress
  takes and drops what the controller presents, so nothing of the lost tunnel
  crosses after the re-initialization. Ring partitions without header entries or
  with a data ring that is 0 or not a multiple of 4, and an egress Cpl ring below
  193 headers or 256 slots, are refused.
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
`read_slang` and zlib, and compiles through ccache when it is installed.
`make test` also runs a subset of the top-level tests against each option
build. `make perf` prints the throughput and latency
figures. `make formal` runs the SymbiYosys jobs in `dv/formal/`, `make model`
runs the protocol models (Rumur), and `make synth` and `make pnr` run the
OpenROAD flow. `make pnr UNIT=<module>` places and routes one unit module,
because the full top is far too large for the flow on these machines, and ends
with `syn/pnr_report.py`, which prints the layout figures and fails when a
report is missing or sign-off is not met, the bound of every clock crossing
included. The constraints give every clock crossing a maximum delay, every
clock uncertainty and every port a drive and a load (Implementation,
Constraints). `make gls UNIT=<module>` checks in
Icarus that the synthesized netlist leaves reset with every control output
known. `make gls-smoke` runs the `smoke` top-level test on the full top's
netlist in Verilator, with functional cell models written from the liberty
files (`dv/gls/`), and `make gls-cells` checks those models against the
platform's cell models. These run outside CI.

### CI steps

The table gives the wall and processor time of each step of `.ci/run` in a clean
clone with an empty HOME on 8 cores, on the sources of this landing (only
documents changed after it). A full-size synthesis ran beside it for its whole
length.

| Step | Wall time | Processor time (user) | Run |
|---|---|---|---|
| `make lint` | 24 s | 135 s | `.ci/run` before landing |
| `make elab` | 69 s | 410 s | same |
| `make test` | 2,673 s | 18,543 s | same, 200 passed and 7 listed known failures |
| `make mutants` | 256 s | 1,209 s | same, 38 killed, 0 survived, 6 retired rows not run |
| all steps | 3,025 s | about 20,300 s | same |

Within `make test` the default top-level build took 645 s of wall time and
1,444 s of processor time, and each of the five option builds about 1,590 s of
wall and 1,510 s of processor time, at about 2.0 GB each, with the compiler
cache of the empty HOME. The run before the
previous landing took 2,030 s and 12,902 s of processor time on a quieter
machine. On 2 cores 21,849 s of processor time alone would take at least 182
minutes, above the 120-minute limit.

`COVERAGE=1 make test` builds every testbench with line and user coverage and
keeps the coverage file of each case in `build/coverage/<label>.dat`, so that one
build can serve both the tests and the coverage report. It is not the default.
On `lbn_arbiter_tb` the coverage build took 162 s of processor time against
133 s, and a run 3.7 to 4.6 s against 3.4 to 3.7 s, both measured on the shared
machine at a load average of 30 to 50. The cost on the top-level build was not
measured.

## Measured results

Figures from the runs of this landing and of the previous ones. This landing
holds locally made completions in queues of their own beside the egress store,
keeps a read spare of 65 Cpl header entries free of later NP credits, refuses
an egress Cpl ring below 193 headers or 256 slots, and returns a tracker entry
whose request was aborted only when the egress takes the abort. The top-level
figures below come from the `make test` run of a clean clone before landing, on
these sources, where the table says so, and from earlier landings where they
are named. Each figure names the make target that measured it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| TLP data throughput, four hosts, 256-byte posted writes, 200 ns round trip, 4 DW headers | at least 205 Gb/s | 213.3 Gb/s | `make test` (`perf`) |
| same, 3 DW headers | at least 205 Gb/s | 226.1 Gb/s | `make test` (`perf`) |
| same, with every fourth write of hosts 0 and 1 pausing mid-TLP | at least 205 Gb/s | 225.3 Gb/s (3 DW), 213.8 Gb/s (4 DW) | `make test` (`perf_cut`) |
| idle-link latency, header to header, every TLP type and size (241 types and sizes up to 512 bytes) | at most 48 cycles | 45 cycles worst (CplD of 372 bytes), none above 48 | `make test` (`perf_cut`) |
| idle-link latency, the types and sizes of `perf` | at most 48 cycles | 44 cycles worst | `make test` (`perf`) |
| other hosts' throughput during one host's hot reset and rejoin, four hosts both ways | within 5% of steady state | met on every other host and direction, reset on die A, on die B and twice (57.2 to 57.5 Gb/s steady, 64.4 to 76.7 Gb/s during) | `make test` (`perf_hot_reset`, `perf_hot_reset_die_b`, `perf_hot_reset_two`, first reset) |
| flit packing, back-to-back 256-byte writes | | 100.0% (4 DW), 99.85% (3 DW) | `make test` (`lbn_flit_packer_tb`) |
| link goodput at a 1e-4 flit error rate | loss under 2% | loss 0.46% | `make test` (`lbn_link_tx_tb`) |
| same, two dies, four hosts both ways, 200 ns round trip, single bit errors spread at 1e-4 | loss under 2% | loss 0.36% and 0.54% (seeds 1 and 3) | `make test` (`top_perf_error_random_1`, `_3`) |
| same, 8-word bursts spread at 1e-4 | loss under 2% | loss 0.18% (seed 1) | `make test` (`top_perf_error_burst_1`) |
| spare-lane swap stall | under 4,000 cycles | 577 cycles | `make test` (`lbn_phy_tb`) |
| spare-lane swap stall, two dies under traffic | under 4,000 cycles | 606 cycles | `make test` (`top_lane_swap_1`) |
| spare-lane swap stall, writes at full rate both ways | under 4,000 cycles | 586 cycles | `make test` (`top_lane_spare_traffic_1`) |
| small TLPs, host 0 alone, 200 ns round trip: 3 DW reads of 64 bytes, 64-byte writes, 128-byte completions | none (one Gen5 x4 controller carries 128 Gb/s) | 92.2 Mreq/s, 87.1 Gb/s, 94.7 Gb/s | `make test` (`perf_small`) |
| same, four hosts | none (link target 205 Gb/s) | 357.4 Mreq/s, 192.0 Gb/s, 213.3 Gb/s | `make test` (`perf_small`) |
| 256-byte writes, host 0 alone, 3 DW and 4 DW headers | none (128 Gb/s per controller) | 85.5 and 85.5 Gb/s | `make test` (`perf_one_host`) |
| replay protocol model | no violation | 1,693,184 states, no violation | `make model` |
| quiesce and hot-reset model with the answer round, host 0 alone, with host 1 live and without hot resets | no violation | 420,015, 1,820,778 and 384,856 states, no violation (38 s, 161 s and 29 s at a load average of 19 to 21) | `make model` |
| worst post-synthesis setup slack, 533 MHz, slow corner, units changed for the core clock | 0 ps or more | between registers: `lbn_arbiter` +441.8 ps, ingress `lbn_tlp_store_core` +575.9 ps, `lbn_deframer` +593.8 ps, `lbn_egress` +16.9 ps. Unit port paths: `lbn_arbiter` -0.0 ps, `lbn_tlp_store_core` -105.6 ps, `lbn_deframer` +219.1 ps, `lbn_egress` -460.7 ps (see the known issues) | `make synth UNIT=<unit>` |
| layout of `lbn_phy_tx` at 500 MHz, slow and fast corners, with clock uncertainty, port drive and load | every net routed, no DRC violation, no negative slack | met: 13,643 cells with fill and tap, 737.5 um2 at 45.9%, 6,092 nets all routed, 0 DRC violations, worst slack WC setup +593.7 ps, WC hold +15.9 ps, BC setup +781.8 ps, BC hold +15.2 ps | `make pnr UNIT=lbn_phy_tx` |
| gate-level reset check, `lbn_phy_tx` netlist of that layout | every control output known after reset | met (2 control outputs, no output at X) | `make gls UNIT=lbn_phy_tx` |
| functional cell models against the platform's cell models, every cell and the `lbn_phy_tx` netlist, random stimulus | every output equal in every cycle | met (202 cells over 20,000 cycles, `lbn_phy_tx` over 5,000 cycles, also with the cells expanded and in Verilator, no difference) | `make gls-cells UNIT=lbn_phy_tx` |
| gate-level reset check, full top's netlist | every control output known after reset | not run: Icarus passed the 6 GB limit (6,660 MB) 51 s in, while compiling the netlist | `make gls UNIT=lbn_d2d` |
| `smoke` top-level test on the full top's netlist, both dies | pass, as `top_smoke_1` | not run: the Verilator build of the 1,327,609-cell netlist passed the 8 GB limit (8,378 MB) after 339 s, before writing C++ | `make gls-smoke` |
| full-size synthesis, run time and worst setup slack at the slow corner, this landing's sources, with crossing bounds, clock uncertainty, port drive and load | within an hour, 0 ps or more | 80 min beside the `.ci/run` before landing (missed the hour). Core -180.0 ps internal (tracker host stage-1 entry index into its reservation totals), -117.0 ps port (`psel` into the host event counters), every crossing met (worst +1,101.0 ps), transmit word +968.5 ps, receive word +729.3 ps, BC hold -16.3 ps left to hold repair after clock tree synthesis, 1,533,555 cells, 456 `fakeregfile_128x64` and 2 `fakeram7_256x256` macros, 328,072 um2. A run at the start of the work on the local completion queues alone took 50 min: core -226.6 ps internal (same tracker path), -21.9 ps port, 1,488,092 cells, 322,298 um2 | `make synth` |
| full-size synthesis, run time and worst setup slack at the slow corner, the previous landing before its hot reset tail repair, with crossing bounds, clock uncertainty, port drive and load | within an hour, 0 ps or more | 57 min beside the test run before landing. Core -189.9 ps internal (tracker host stage-1 entry index into its free list RAM count), -63.7 ps port (`psel` into the host event counters), every crossing met (worst +1,101.0 ps), transmit word +979.4 ps, receive word +841.0 ps, BC hold -16.3 ps left to hold repair after clock tree synthesis | `make synth` |
| same, final sources of the previous landing, rerun at the start of this session | within an hour, 0 ps or more | 51 min beside test builds. Core -107.5 ps internal (tracker host stage-1 entry index into its reservation totals), -5.8 ps port (`psel` into the host event counters), every crossing met (worst +1,101.0 ps), transmit word +968.5 ps, receive word +704.9 ps, BC hold -16.3 ps left to hold repair after clock tree synthesis, 1,403,283 cells, 296 `fakeregfile_128x64` and 2 `fakeram7_256x256` macros, 267,736 um2 | `make synth` |
| same, final sources of the previous landing | within an hour, 0 ps or more | 44.5 min beside eight test builds. Core -183.1 ps internal (tracker host stage-1 entry index into its free list read pointer), -19.1 ps port (`paddr` into the host event counters), every crossing met (worst +1,101.0 ps), transmit word +979.4 ps, receive word +685.6 ps, BC hold -16.3 ps left to hold repair after clock tree synthesis | `make synth` |
| same, previous landing before its quiesce, flit FIFO pointer and egress entry changes | within an hour, 0 ps or more | 46 min beside test builds. Core -154.8 ps internal (tracker host stage-1 entry index into its reservation totals), -97.0 ps port (`host_hot_reset` into the egress Cpl queue), every crossing met (worst +1,101.0 ps), transmit word +979.4 ps, receive word +753.3 ps, BC hold -16.3 ps left to hold repair after clock tree synthesis | `make synth` |
| same, sources two landings back with their egress change, their constraints (no crossing bounds, no uncertainty, ideal ports) | within an hour, 0 ps or more | 28 min on the idle machine. Core -69.3 ps internal (same tracker path), -12.8 ps port (`paddr` into the host event counters), both word clocks met | `make synth` |
| same, sources two landings back without their egress change | within an hour, 0 ps or more | 88 min beside a layout run and test builds. Core -69.3 ps internal, 65 failing endpoints, +30.1 ps port, transmit word +1,064.2 ps, receive word +817.7 ps | `make synth` |
| same, sources three landings back (core-clock changes, before the abort queues and held link-up credits) | within an hour, 0 ps or more | 146 min beside eight builds. Core -357.8 ps internal (host state re-initialization flag through the register file and the ingress partition apply to the ID-based ordering tables of the ingress stores), 3,130 failing endpoints, +12.7 ps port, transmit word +1,076.3 ps, receive word +773.2 ps | `make synth` |
| same, sources before the core-clock changes | | 96 min. Core -966.2 ps internal (grant loop), 15,061 failing endpoints, -123.9 ps port (`host_link_up`) | `make synth` |
| full-size cells and area, the previous landing before its hot reset tail repair | | 1,408,404 cells, 296 `fakeregfile_128x64` and 2 `fakeram7_256x256` macros, 268,451 um2 (final sources of the previous landing 1,401,108 cells and 267,738 um2, that landing before its last merges 1,400,435 cells and 267,700 um2, two landings back 1,397,878 cells and 267,324 um2, before the core-clock changes 1,084,633 cells and 215,660 um2) | `make synth` |

The top-level figures were measured by the top-level testbench on fixed seeds
with the PHY model at zero delay (latency) or at a 200 ns round trip
(throughput), in the `make test` run of a clean clone before landing, on these
sources. `make perf` runs the same tests.

The small-TLP figures have these limits. The arbiter grants one ring in every
second cycle at most (`lbn_arbiter_tb`). Four hosts reading 64 bytes measured
357.4 Mreq/s with it, against 373.7 Mreq/s with the earlier arbiter that
granted a ring on consecutive cycles.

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

The synthesis figures are post-synthesis on ASAP7 with the RAM macros. The
first full-size run of the previous landing started before its hot reset tail
repair of the ingress was merged, and the rerun at the start of this session
covers its final sources. The `lbn_egress` and
`lbn_regs` unit figures after the port path change are in the implementation
notes. The units not changed by the core-clock work were not synthesized again
on their own, and their unit figures in the implementation notes are from
earlier landings. The layout of `lbn_phy_tx` was run on the previous landing's
sources after its last change to that unit, the training-word repair, and
that unit has not changed since. A layout of `lbn_phy_rx` in an earlier landing
was stopped by the out-of-memory killer in detailed routing and was not run
again. No other unit has been placed and routed to sign-off.

## Known issues

Every top-level test listed here is in `dv/tests/cases/known_failures.txt` with
the reason seen in the last run, and runs in `make test` without failing it.

| Issue | Reason |
|---|---|
| `cpl_timeout_max` (the 64 ms end of the timeout range, on the test time base) and `perf_error_burst` are the longest tests | `cpl_timeout_max` took 624 s and `perf_error_burst` 539 s in the rerun before landing, with other jobs on the machine, against the runner's 1,200 s wall-clock limit. In the full `make test` run before landing both ran into that limit, because the tracker checker then marked the owed scan operations in a loop over every entry, which also took the tracker unit testbench to 1,193 s. The checker now uses word operations, and the tracker unit testbench took 338 s in the rerun. |
| `lbn_cpl_tracker_stray_tb` fails: the completion deadline (timeout plus one scan period) can be missed when a host receives a dropped completion in nearly every beat, even with the requester's port idle in the last 192 cycles | Lookups of dropped completions take priority over the tracker's scan operations, so with a stray completion in every beat none of 128 aborts of host 0 leaves during 3,584 strays, and all leave late, by up to 354 cycles. Answering lookups that cannot match beside the pipeline was reviewed and is not built, because its verdict must come from a flop and so needs the lookup's tag from the deframer one cycle ahead. The tracker now serves the aborts of a host by the half pass in which their requests were allocated, in four abort queues, with the operations that send no abort in a queue of their own. `lbn_cpl_tracker_deadline_tb` (255 timeouts of host 0 sharing a timestamp, a 64-cycle hold) then has no abort late, with 97 cycles to spare, where decision order left 29 late by up to 29 cycles. The deadline case of `lbn_cpl_tracker_tb` (all 2,048 entries timing out in one pass, a 64-cycle hold on one host and a stray completion every 48 cycles) meets the target of 512 x T + 288 cycles with 81 cycles to spare. `cpl_deadline_full` (all 2,048 entries timing out, ports taking everything) met the deadline in decision order and has not been run in bucket order. |
| `make formal` proves the replay property without a bound, but the tracker's exactly-once job is a bounded check, its end-bound task does not reach the sweep bound, and the job is longer than the one-hour limit of `dv/formal/run.sh` | `make formal` runs the five default tasks of the tracker job two processes at a time: at-most-one end and no late delivery to depth 14, the timeout window to depth 13, the covers to depth 24, the unreached covers to depth 15 and the end bound to depth 28. The end-bound constants were rederived for the abort-queue push one cycle after the visit (24 cycles, 20 in test mode, and 27 cycles after a far-host loss or link reset), and the end-bound task now passes at depth 28 with `smtbmc --syn --nopresat bitwuzla` in 2,902 s of wall time at a load average of 18 to 24. Depth 28 reaches the end bound of requests allocated in the first two steps after reset (six in test mode), but the sweep bound can fail no earlier than step 30, so it is not checked. A run to depth 31 took 27 minutes for step 27 and was stopped in step 28. The at-most-one-end task now runs with `smtbmc --nopresat bitwuzla` and passed in 857 s of wall time at a load average of 6 to 14 (851 s of process time, against 1,438 s before, when it took about 83 minutes of wall time at a load average of 30 to 50). The window, cover and unreached tasks took about 47, 12 and 25 minutes of wall time on this tracker at that higher load and were not run again, so from these single-task runs the job is expected to stay above the one-hour limit and a 20-minute CI slot on 2 cores. The harness holds the invariants for k-induction of the at-most-one-end task, and the task `induct` runs that proof outside `make formal`. Its base case passes at depth 6, its induction step still fails, last in the scan stamp invariants, and its scan queue group still describes the tracker with one decision queue beside the side queue. The harness reads some of the tracker's internal signals, so a tracker that renames them needs the harness changed. |
| The 90% coverage goal is not met, and `make coverage` and `make formal` are not run by CI | The goal is 90% of the line and branch points of every design file and a nonzero count on every cover point of the test plan. `make coverage COVER_TOP=1 VJOBS=2 JOBS=2` built the 17 unit testbenches and the default and `lbn_d2d_minimal` top-level testbenches and ran the unit cases, and the 25 top-level cases that `dv/coverage/top_tests.txt` then held ran on the same binaries (`cpl_timeout_max` needed 2,590 s, above the 2,400 s limit, on the loaded machine). The six cases added to the list since (`hot_reset_replay_late` is new) run only on the rebuild with the fixed host-loop points. With all the data merged by `dv/coverage/report.sh`, the design files reach 98.1% (2,555 of 2,604 points), and every file except `lbn_mgmt.sv` (88.6%) is at 90% or more. Its missing points need a link loss while the management channel is busy, which no test makes yet. 40 of the 41 cover points are reached. The five host state cover points added since (a down in DOWN, in the far drain, in the far acknowledge, while the link trains, and a crossed down) were counted in `lbn_host_state_tb` only, where each is reached. The host-loop points of the first build compared every host with host 0 (`$past` in that loop, as Verilator 5.052 builds it), so they were dropped from its data and measured on a rebuild with registers instead, where 15 of the 16 are reached. `c_hot_reset_replay` stays at zero because its register sampled the monitor's count on the edge that updates it, although `hot_reset_replay_late` saw 6 host 1 TLPs replayed during the hot reset. Its fix has only been linted. Coverage and formal join CI once the feature set is complete. |
| A host stops within a band of outstanding reads of more than one completion, and at the reset ring sizes reaches 479 reads of one completion instead of its 512 tracker entries (interface, Tags and completion tracking) | Later NP header credits stop when 65 header entries of the egress Cpl ring would stay free, the spare for a 4 KB read, and each read sent after the last credit takes its further entries, so where a host stops depends on how many reads were queued then. Reads of one completion reach all 512 entries only with EGR_RING_CPL.HDR of at least 577, which needs a smaller egress P or NP ring to fit the store. |
| A Completer Abort can wait behind a completion of the previous request of its tracker entry when its own matched completion was dropped before its header was written | A completion matched by the tracker but dropped before its header was written into the egress store (a link reset) leaves the record of the entry's earlier request in place, so its request's abort can wait behind that request's completion. No top-level test reaches it (design review, Local completion queue change). |
| A tracker entry whose request ended with a Completer Abort returns to the free list only when the egress takes the abort | The egress finds the completion an abort must follow by the entry index, so the entry is not reused before the take. While far headers are written into the host's egress store in every cycle, or its local queue is full, such entries are not counted free and hold back NP header credits. |
| `lq_storm` fails on seeds 1 to 6 (random reads, writes, unanswered reads and reads across 4 KB on every port with P and Cpl credit holds switched at random) | Between 227 and 368 answers per seed, far completions and local completions alike, are offered up to 926 cycles past the deadline of Interface, Tags and completion tracking, every one after a random Cpl or P credit hold ends. While the egress drains the backlog of the hold the port is idle in one-cycle gaps between headers and in gaps of up to 7 cycles between data beats, with Cpl and P credits available, and the specification counts such cycles as idle, so under its present wording these are design faults. The port trace cannot tell a gap between TLPs from one inside a TLP whose data is still arriving. If a port that is draining a backlog was meant to count as occupied, the wording is what must change. In 3 to 33 misses per seed the only idle cycle with credits is the first cycle after a credit return, and the specification does not say from which cycle a returned credit counts as available. Two scoreboard faults were fixed on the way (a window one cycle too long, and a completion dropped as late after its request's timeout that was still expected in order).
| The Cpl ring accounting checker `lbn_cpl_acct_chk` has not been shown to catch an abort that keeps no header of its reservation | A copy of the RTL in which the tracker gives the whole reservation back at the abort's push made only the tracker's own `a_keep_header` fire in `lq_ring_limit` and `cpl_timeout` and 14 more cases, never `a_cpl_entry_counted`. The tests take each abort within the few cycles the release needs to reach the credit manager, so a header given back too early still looks counted there. No test holds the abort take back for longer. The checker's credit rule did fire first on the earlier design's UR take (`lq_ring_limit` and `lq_flood_small_ring` on those sources). |
| A tracker entry that ended goes back to the free list at its next scan visit, up to 128 cycles later | Slightly fewer usable entries under heavy read traffic. |
| The registers check each ring partition alone, not the rules that span registers | A ring write with HDR 0 or DATA 0 or not a multiple of 4, and an EGR_RING_CPL below 193 headers or 256 slots, is refused, but the sum of a store's rings and a P or Cpl data ring smaller than one TLP of MAX_PAYLOAD are accepted. The register reference states these rules for software. A ring below them stalls its host or, for the sum, overruns the store. While a link-up is held for popped TLPs, the ingress unit testbench leaves out its check that the NP promise fits the free NP ring. The ingress checker tests the promise only when an NP credit is given (`a_promise_backed`), which did not fire in the held link-ups of `lbn_ingress_tb`, and no rule for the promise during the hold is written. |
| The quiesce model does not cover the crossed host down, the drain after a flagged DOWN_ACK or a QUIESCE kept during the finish step | These were fixed in the RTL and have unit tests in `lbn_host_state_tb`. |
| The quiesce model is cut down to stay under five minutes, and only its run without hot resets shows the quiesce deadlock by liveness | The longest run, with host 1 live, takes up to 161 s at a load average of 19 to 23. In the runs with hot resets the quiesce deadlock of a controller that keeps completions behind posted writes is caught only by an invariant on the P credit hold, because a hot reset always ends the wait, and the old protocol passes their liveness properties. The run without hot resets fails both liveness properties on the old protocol, but it leaves out the hot reset and every cover that only a hot reset reaches. The deadlock check cannot fail, because a credit update can always be sent. The run with host 1 live checks the liveness of host 0, and host 1 has no liveness property of its own. All runs send the stray completion only in the drained round and have no reads from die A or writes from die B, so that direction of the P hold is checked only in `lbn_host_state_tb`. An NP still in the ingress when ANSWERED is sent costs one more round, and between two quiesces P credits are released for one cycle in UP. |
| A flit FIFO side reopens 15 to 20 cycles later after a reset of one domain, and the pointer clear after a reset rests on timing margins of 1.3 to 3 ns | Each side is reset by its own domain and learns of the other side's reset through a catcher and a synchronizer, with a busy handshake before it reopens. The margins, which depend on the 533 and 500 MHz clocks, are written out in the wrapper notes. The "NAK during a replay" cover point of `lbn_link_tx_tb` is sensitive to this timing. A half-written flit that a late-resolving synchronizer could let through (design review, H26) is prevented by holding the published pointer through the reset, which simulation cannot show. |
| The host state checker follows a local down in every state, but does not require an owed HOST_DOWN to be sent in the end | Its assertions check what an owed HOST_DOWN forbids (HOST_UP, DOWN_ACK and a return to UP), and `lbn_host_state_tb` and the repair tests check that their downs end in an exchange. A down in the cycle in which HOST_DOWN or DOWN_ACK is sent, a flagged DOWN_ACK is received or the far host is declared lost need not owe HOST_DOWN. The egress flush is required from a down after HOST_UP was sent, not while HOST_UP still waits in the output register. A down while HOST_UP was never sent still owes nothing and flushes nothing. Its cover points of a down in DOWN, in the far drain, in the far acknowledge and during training have been counted in `lbn_host_state_tb` only. |
| A read that the controller presents during a far host loss can be left to `host_far_hot_reset` instead of a Completer Abort, and then ends later than the completion deadline | From a far host loss until `host_far_link_up` rises the ingress takes and drops what the controller presents. A read taken early in the drain gets one Completer Abort before the reset. A read taken in the drain's last cycle, after its timer, with the reset high or after a local down gets no completion and is ended by the reset, which can come up to 2 x DRAIN_TIME + 1 cycles after the loss plus the wait for an open TLP. No register rule keeps DRAIN_TIME below the controller's completion timeout (design review, H43). Headers held behind 511 owed data tails are dropped after the window without an abort, and the two-die scoreboard would expect them forwarded, but no test reaches that case. The scoreboard takes a TLP offered while the far host is lost as optional and does not wait for the completion of such an NP, so a missing abort is caught only by the loss window tests (`farloss_*`, `np_window_end`), which check every NP of the window themselves. The ingress ready flop now sees the drain timer compare and the class of the presented header, which the full-size synthesis of these sources measures (Implementation, Results). |
| The core clock misses 533 MHz in the full top by 180.0 ps between registers and 117.0 ps at the ports with the sign-off constraints (last run, on this landing's sources), after two full attempts at the tracker path | Between registers the same tracker path fails in every run (best figure -69.3 ps without uncertainty, -154.8, -183.1, -189.9, -107.5, -226.6 and -180.0 ps in the runs with the sign-off constraints): in each tracker host the stage-1 entry index decides the entry's release through its index decode and state read, which feeds the reservation totals and the free list's read pointer and RAM count in the same cycle. At the ports the `host_hot_reset` path into the egress Cpl queue (-97.0 ps) and the `paddr` path into the host event counters (-49.1 and -19.1 ps) are gone after the port path change, and `psel` now reaches the host event counters through the access grant, the decode and the write strobes (-63.7 ps, and -117.0 ps on this landing's sources, where the register file also checks the Cpl ring minimum on a write; the path was not examined further). Every clock crossing meets its bound and both word clocks meet. Failing endpoints were not counted. Implementation, Results, Full top. |
| A NAK started by a corrupted flit stays outstanding until the next expected DATA flit arrives, so while the far die sends no DATA flit a later lost DATA flit raises no new NAK and is resent only by the far die's replay timer | Seen in `nak_in_replay`, where die A counted 24 CRC errors and one NAK event because die B sent no DATA flit. It follows the flit format's NAK rule and costs one replay timer period, 512 cycles, per such loss. |
| The full CI run is above the half-hour aim on 8 cores, and on 2 cores it would pass the 120-minute limit | The `.ci/run` before this landing took 3,067 s on 8 cores (51.1 minutes) beside a synthesis run, with 21,849 s of processor time, and the one before the previous landing 2,030 s with 12,902 s on a quieter machine, both above the half-hour aim, and would take longer with coverage and formal added (see CI steps). The six top-level builds are the largest cost, and their size comes from the way Verilator 5.052 generates code rather than from the design. A flat build of `lbn_top_tb` generates 216 files and 173.7 MB of C++: 83.1 MB for the testbench module, because every call of a testbench task or function is inlined where it is made (`fill_payload` 2,443 times, `wait_core` 2,162 times, `apb_access` 243 times), 45.7 MB for the eight tracker hosts, whose code is generated once per instance, and 37.4 MB for the two dies. The verilation of that build took 172 s of processor time at a load average of 30 to 50, and its compile had finished 47 of 216 files after 70 minutes, so it was stopped and the processor time of a whole top-level build was not measured again. Three ways out were tried and none is in the build. A control file cannot stop task inlining (Verilator 5.052 rejects `no_inline` for tasks), so the `/*verilator no_inline_task*/` metacomment would have to go into the testbench sources, and there Verilator refuses it (IMPURE) on every module-level task that reads a module variable, which covers `wait_core`, `apb_access` and nearly every test task. Keeping the testbench units out of line saves 1.3% of the C++ only. A tracker host made a hierarchical block compiles to a model of 6.7 MB, whose C++ is the same in the default and the `lbn_d2d_minimal` build except for two small files. Through the ccache of the default build its compile in the minimal build hit 34 of 36 files and took 8.3 s of processor time instead of 191 s. But with `--hierarchical`, and with either `lbn_trk_host` or `lbn_cpl_tracker` named as the block in a control file, the parent model still contained the 45.7 MB of tracker hosts, so the block was not used and the change was not kept. `make test` now prints the wall and processor time of every top-level build and the sum over all builds, and `.ci/run` the wall and processor time of every step. |
