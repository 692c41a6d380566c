Verification
============

The top-level testbench connects two ``lbn_d2d`` instances, die A and die B,
back to back through a behavioral PHY model. Every host port of both dies is
driven by a PCIe controller model, and one transaction-level reference model
predicts what each port may see. The reference model, the controller models and
the tests are written from the interface specification and the top-level port
list only. Expected values never come from the design.

Environment
-----------

.. list-table:: Clocks
   :header-rows: 1

   * - Clock
     - Die A
     - Die B
   * - ``clk_core``
     - 1.875 ns
     - 1.876 ns, offset by 0.411 ns
   * - ``clk_tx``
     - 2.0 ns
     - 2.0 ns, offset by 0.733 ns
   * - ``clk_rx``
     - die B ``clk_tx``
     - die A ``clk_tx``

.. list-table:: Components
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/lbn_top_tb.sv``
     - clocks, resets, the two dies, PHY and monitor instances, the cycle
       watchdog, APB master, bring-up and drain, and the tests
   * - ``dv/tb/lbn_tb_phy.sv``
     - PHY model for one direction
   * - ``dv/tb/lbn_tb_flit_mon.sv``
     - flit monitor on the transmit lanes of one die
   * - ``dv/tb/lbn_tb_host.sv``
     - PCIe controller model for one host port
   * - ``dv/tb/lbn_tb_pkg.sv``
     - TLP class, header field helpers, request generators, controller knobs
   * - ``dv/tb/lbn_tb_ref.sv``
     - reference model (ingress checks, ordering rules, adapter completions)
   * - ``dv/tb/lbn_tb_scoreboard.sv``
     - scoreboard, request tracking and latency samples

PHY model
~~~~~~~~~

One instance carries the 17 lanes from one die to the other, clocked by the
sending die's ``clk_tx``, which is also the receiving die's ``clk_rx``. Each
lane has a fixed skew of 0 to 16 UI. A lane with skew ``k`` delivers the last
``k`` bits of the previous word followed by the first ``32 - k`` bits of the
current one, so bit 0 stays first on the wire. A whole-word delay of up to 127
words applies to all lanes. Set to 50 words in both directions it gives the
200 ns round trip of the throughput measurement. At zero delay the lanes behave
as wires.

Bit errors are injected at a flit error rate (one flipped bit in a random data
lane with probability rate / 4 per word clock) or as a burst of a given number
of words with several flipped bits each. A lane can be stuck at 0 or 1 and its
valid can be dropped.

Controller model
~~~~~~~~~~~~~~~~

Each host port has its own controller model. It reads the adapter's ingress
credits from ``host_ing_cred_*_init`` two cycles after it raises
``host_link_up``, adds every increment and never sends a TLP without header and
data credits for it. It sends only while ``host_far_link_up`` is high. Requests
get their tag when they are committed to the port, from a pool of 1,024 tags per
host. Headers and payload beats are offered on their own channels with a
programmable valid rate, and the data of a TLP may go before its header is
taken.

On egress the model applies random ready backpressure, checks every TLP for a
supported Fmt and Type, payload length against data beats and
``host_egr_data_last``, zero unused bytes in the last beat, zero DW3 in a 3 DW
header, and that the adapter never sends a TLP without egress credits. Its own
egress credits are programmable (0 is infinite) and are returned after a
programmable delay.

A received NP is answered from a memory model after a programmable delay.
Memory reads are split at a programmable completion boundary (64 bytes by
default). IO and configuration reads return one DW, writes get a completion
without data, and atomics return the operand size. A controller can be made
silent, can hold its completions until released and can hold its egress
credits.

Reference model
---------------

The reference model runs at the header transfer of every TLP on an ingress
port and predicts one of three outcomes.

* Forwarded: the TLP is expected exactly once at the port with the same index
  on the other die. Everything is unchanged except the tag of an NP, which must
  lie in 256 to 767 and be unique among the outstanding NPs of that host. A
  completion is expected with the tag of its request restored.
* Dropped with UR: an NP that fails an ingress check is expected back at its
  own port as a UR completion (completer ID 0, requester ID and tag of the
  request, byte count 4 for non-memory requests and the request's byte count
  for memory reads).
* Dropped: a P or Cpl that fails an ingress check, and a completion that
  matches no outstanding request (stray), are expected nowhere.

The ingress checks are those of the specification's table, applied in order,
with a Max_Payload_Size of 512 bytes and the firewall disabled.

At the requester, every completion must match an outstanding tag and the
requester ID of its request. For successful completions the byte count must
equal the bytes still expected, the lower address must be that of the next
byte and the last completion's length must cover exactly the remaining bytes.
A request ends with the completion carrying its last bytes, with a completion
without data, or with any completion whose status is not Successful
Completion. A second completion for an ended request is an error, so every NP
gets exactly one answer.

Ordering
~~~~~~~~

For each egress port the scoreboard keeps the TLPs expected there in the order
their headers entered the far port. A TLP seen at egress is matched to the
oldest expected TLP with the same content, and every older TLP still pending
must be one that it may pass:

* a TLP never passes one of its own class,
* a P TLP may pass NP and Cpl TLPs,
* NP and Cpl TLPs may pass each other,
* a completion with RO set may pass a P TLP,
* an NP or completion with IDO set may pass a P TLP whose requester ID
  differs from its own requester or completer ID.

Egress order is the order of header transfers, because the header of one TLP
may be transferred before the payload of the one before it.

Completer aborts
~~~~~~~~~~~~~~~~

A Completer Abort is accepted for an outstanding request only when its far host
was lost (``host_far_hot_reset`` rose or ``host_far_link_up`` fell) or is
silent. It must carry the remaining byte count and the original tag. With a
silent far host it must arrive no earlier than the programmed timeout and no
later than the timeout plus 960 ns plus 200 cycles, measured from the header
transfer of the request.

Resets
~~~~~~

A core reset of one die empties its requests and tracker. TLPs in flight in
either direction at that moment, and TLPs accepted while a tunnel is down, may
be lost but must not be duplicated or reordered. Every request toward the reset
die must still end with exactly one completion. A hot reset of one host is
treated the same way for that host only. In every other case a falling
``host_far_link_up`` is an error, so the transmit and receive domain resets,
bit errors and the lane swap must lose nothing.

Flit monitor and CRC
~~~~~~~~~~~~~~~~~~~~

At start every test checks the zlib CRC-32 over DPI against the check value of
"123456789", a bitwise model of the specification's CRC over flit bytes 0 to 11
and 16 to 255, and the idle flit CRC 0xA190A937. A monitor on the transmit
lanes of each die frames flits after the start-of-data ordered set, finds the
lane map (x16 with or without spare) from the first good flit, and checks the
CRC of every flit and the exact content of every idle flit. It starts again at
every retrain. The monitor does not follow the x8 maps.

Tests
-----

Every test prints its seed, has a cycle watchdog, stops at 20 errors, and ends
with ``PASS <test>`` or ``FAIL <test>: <reason>`` and a nonzero exit code. At the
end the scoreboard must be empty after a drain timeout.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``smoke``
     - Link training, then one MWr and one MRd on every host of both dies.
       Every port must receive a TLP of each class.
   * - ``traffic_random``
     - 300 requests per host on all eight ports, every type and size the
       specification accepts (reads up to 4 KB, payloads up to 512 bytes), 2%
       malformed or unsupported NPs, random valid and ready rates, finite or
       infinite egress credits, random completion boundary and delays.
   * - ``isolation``
     - Hosts 1 to 3 send 256-byte writes alone, then again while host 0 has
       writes queued and no egress credits. Their throughput must stay within
       5% and their order must hold. Host 0 then drains.
   * - ``np_2048``
     - 520 reads of one DW per host of die A while die B holds its
       completions. Exactly 512 per host must reach die B, with unique tags,
       before the completions are released.
   * - ``np_2048_mixed``
     - As ``np_2048`` with reads of 4 to 64 bytes.
   * - ``stray_cpl``
     - 100 stray completions from die A host 1. None may arrive, die B
       STRAY_CPL_COUNT of host 1 must read 100 and the Cpl ingress credits of
       die A host 1 must return to their initial value. Then 400 reads answered
       by that host.
   * - ``mgmt_ctrl_mix``
     - 150 requests per host on all ports while both dies make remote register
       reads and writes through the 0x8000 window, including a write to a RO
       register and a read of a hole, which must return PSLVERR.
   * - ``reset_core``, ``reset_tx``, ``reset_rx``
     - The reset of one domain of die A for 20 cycles in mid-traffic, then an
       APB read of ID in the first cycle after the synchronized reset ends,
       and 100 more requests per host once the tunnels are up. For a core
       reset the die A controllers hold ``host_link_up`` low until that APB
       read, so they read fresh ingress credits.
   * - ``perf``
     - Throughput of 256-byte writes (3 DW and 4 DW headers) from the four
       hosts of die A with a 200 ns round trip, then idle-link latency at zero
       delay for every TLP type and size.
   * - ``error_rate``
     - ``traffic_random`` traffic with a flit error rate of 1e-4 in both
       directions and four bursts. Nothing may be lost and the CRC error
       counters must be nonzero.
   * - ``lane_swap``
     - Lane 5 from die A to die B stuck at 0 during 256-byte writes. Nothing
       may be lost, LINK_STATUS must show the spare for lane 5, and the
       longest gap in delivery is printed.
   * - ``hot_reset``
     - Die A host 1 goes through hot reset for 300 cycles while all four hosts
       send 256-byte writes with a 200 ns round trip. The throughput of hosts
       0, 2 and 3 must stay within 5% of their steady rate and they must lose
       nothing. Host 1 traffic is then checked again without losses.
   * - ``cpl_timeout``
     - Die B host 2 is silent and die A host 2 has a timeout of 11 units. 40
       NPs of every kind must each end with one Completer Abort in the
       timeout window, and TIMEOUT_COUNT must read 40.
   * - ``perf_small``
     - With a 200 ns round trip, host 0 alone and then all four hosts of die
       A send 1,500 3 DW reads of 64 bytes, then 1,500 64-byte writes, and
       die A answers 1,500 aligned 128-byte reads from die B with one CplD
       each. The rate at the die B ports is printed in requests per second
       or Gb/s beside the 128 Gb/s (16 GB/s) of one Gen5 x4 controller.
   * - ``perf_one_host``
     - 800 256-byte writes from die A host 0 alone, 3 DW and 4 DW headers,
       200 ns round trip, rate printed as above.
   * - ``order_pass``
     - Die B host 0 holds its P credits while die A host 0 sends 24 writes
       from requester 0x1000. Die A then sends 16 reads with IDO from
       requester 0x1001, and die B sends 16 reads with RO that die A answers.
       The scoreboard counts the NPs and completions that leave die B ahead
       of a pending write. The count must be nonzero with the option built
       in and zero without it, and every pass must be one the ordering rules
       permit.
   * - ``firewall``
     - Die A host 1 gets the requester ID range 0x1100 to 0x1103, a 32-bit
       window up to 0x3FFFF7FF and a 64-bit window, applied by COMMIT. 300
       random requests other than atomics from function IDs 0 to 7,
       completions toward die B,
       a write ending on the window limit and one crossing it. Refused P are
       dropped and refused NP answered with UR, FIREWALL_COUNT must equal
       the refusals of the reference model, and the ingress log must hold
       the crossing write with VALID and FIREWALL set.
   * - ``ur_atomic``
     - Die A host 3 refuses every requester ID. FetchAdd and Swap of 4 and 8
       bytes and CAS of 8, 16 and 32 bytes must each get one UR completion
       as the reference model builds it, and FIREWALL_COUNT must read 7.
   * - ``ingress_errors``
     - Groups of bad TLPs on die A host 2 between good traffic: MRdLk,
       malformed writes (above 512 bytes, 4 KB crossing, a data beat too
       many), malformed requests (4 KB crossing read, IO and configuration
       reads of 2 DW) and poisoned writes. After each group its counter must equal
       the group size, the other counter named for it must read 0, and the
       ingress log must show the group's bit and the last TLP's header (the
       bit alone for poisoned writes, for which the ingress table logs no
       header).

Replay release proof
--------------------

``dv/formal/replay_release.sby`` proves with SymbiYosys that ``lbn_link_tx``
releases replay entries in order, exactly once, and only on an ACK that covers
them. The harness ``lbn_replay_release_harness`` instantiates the unit with
4-bit sequence numbers (``SEQ_W``) and a window (``REPLAY_FLITS``) of 4 flits
in task ``window4`` and 8 flits in task ``window8``. A stub replaces the replay
buffer, because flit contents play no part in the release. Every other input is
free, which covers link up and down, link resets, replay requests, NAKs, ACK
and NAK due pulses, packer beats and TX FIFO backpressure. The replay and ACK
timers are set to 0, because the free replay request and due pulses already
start a replay or a NOP flit in any cycle.

The channel is modelled in the harness. A launched flit reaches the far
receiver or is lost, and a corrupted flit counts as lost because it fails its
CRC there. The far receiver takes only the flit it expects next. ACKs return
in order and may be lost or repeated, and a corrupted ACK counts as lost, so an
ACK never runs ahead of the far receiver.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``released_were_live``
     - an entry is released only while it is stored and not yet released
   * - ``release_on_ack``
     - the ACK pointer moves only to the value of the ACK taken in the cycle
       before
   * - ``window_ack_taken``
     - an ACK that lies inside the window releases every entry up to its
       value
   * - ``release_received``
     - no entry is released that the far receiver has not accepted
   * - ``oldest_first``
     - the stored entries are exactly those after the ACK pointer, at most
       ``REPLAY_FLITS`` of them
   * - ``store_free``
     - a new flit never overwrites a stored entry
   * - ``pointers_in_window``
     - the next sequence number, the far receiver, the last ACK on the
       channel, the ACK in the input register and the replay pointer stay
       inside the window

Both tasks were proven by k-induction (``smtbmc yices``, depth 12), an
unbounded proof, in under 10 s each. The proof was also run on three faulty
copies, and each failed in its base case: mutant rows 18 and 19 of
``lbn_link_tx`` and a channel that lets an ACK run one flit ahead of the far
receiver. Every rule except ``release_received`` and ``pointers_in_window``,
which need the channel model, is also a concurrent assertion in
``lbn_link_tx_chk`` at the default 10-bit sequence numbers and 64-flit window,
so every simulation that binds the checker runs it. Run the
proof from the repository root with ``sby -f dv/formal/replay_release.sby``.

Running
-------

``make test`` runs ``dv/run_tests.sh``, which builds every unit testbench and
every top-level testbench needed by the lines of
``dv/tests/cases/top_tests*.txt``, then runs them. A line holds a test name, a
seed and optional plusargs. A line with ``build=<name>`` runs against a build
with the defines of ``rtl/<name>.f``, and its label gets the option as a
suffix (``top_order_pass_1_no_ro``). ``make perf`` runs only the lines whose
test name starts with ``perf``. ``TESTS`` selects cases by a regular expression
on their labels (unit testbench names and ``top_<test>_<seed>``).

.. list-table:: Runner settings
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``JOBS``
     - ``nproc``
     - testbenches built, and tests run, at once
   * - ``VJOBS``
     - 4
     - C++ compile jobs of one Verilator build
   * - ``TESTS``
     - every case
     - regular expression on the labels

The top-level builds are started first because they take longest. Every
simulation, unit and top-level, starts from random state
(``+verilator+rand+reset+2 +verilator+seed+7``) and has a wall-clock limit of
1200 s. A case passes when it exits with 0, prints a ``PASS`` line and no
``FAIL`` line. A failing case listed in ``dv/tests/cases/known_failures.txt``
is reported as ``XFAIL`` and does not fail the run.

One test is built and run from the repository root with::

   verilator --binary -j 4 --timing --assert -Wno-fatal -Wno-lint -Wno-style \
     -Irtl -LDFLAGS -lz -CFLAGS -O1 --x-assign unique --x-initial unique \
     --top-module lbn_top_tb -Mdir build/lbn_top_tb -o sim -f dv/tb/lbn_top_tb.f
   build/lbn_top_tb/sim +verilator+rand+reset+2 +verilator+seed+7 \
     +test=traffic_random +seed=7

An option build adds the ``+define+`` lines of its ``rtl/lbn_d2d_*.f`` file,
and the reference model follows the same defines (relaxed ordering, ID-based
ordering and the firewall). The option builds run these tests:

.. list-table::
   :header-rows: 1

   * - Build
     - Tests
   * - ``lbn_d2d_no_lane_repair``
     - ``smoke``, ``traffic_random``
   * - ``lbn_d2d_no_firewall``
     - ``firewall``, ``ingress_errors``
   * - ``lbn_d2d_no_ido``, ``lbn_d2d_no_ro``
     - ``order_pass``, ``traffic_random``
   * - ``lbn_d2d_minimal``
     - ``order_pass``, ``firewall``, ``traffic_random``

``+verbose`` prints every TLP at ingress and egress and ``+watchdog=<cycles>``
changes the watchdog.

``.ci/run`` runs ``make lint``, ``make elab``, ``make test`` and ``make
mutants`` on a clean clone, with ``VJOBS`` set to 2. Verilator groups the C++
of one build into ``VJOBS`` units, and a CI run holds six top-level builds,
so two jobs each already fill the cores. On the shared 8-core machine (load
average 8 to 25) one top-level build with ``VJOBS=3`` took 7 to 16 minutes
of wall time and about 14 minutes of processor time, and 27 minutes at the
highest load. Before every test got its own fork branch, a build had not
finished after 43 minutes, 27 of them spent on one C++ file. The whole CI run
was not timed, because the machine is shared. ``make formal`` runs every ``dv/formal/*.sby`` job
with SymbiYosys from the repository root, so file paths in a job are
relative to the root. It passes only when every job, and every default task
of a job with tasks, ends in ``PASS``. An undecided or failed proof, an error,
a time-out (``TIMEOUT``, default 3600 s) or an empty ``dv/formal`` fails it.
It is not part of CI yet. Run on the ``replay_release`` job, both of its tasks
ended in ``PASS`` within 12 s.

Results
-------

The results below were run on the integrated design with the build command
above (without ``-CFLAGS -O1 --x-assign unique --x-initial unique``), one run
per test and seed. ``smoke``, ``traffic_random`` (seed 1), ``perf`` and
``lane_swap`` were run again on the final design and testbench, the other tests
on the design as integrated shortly before.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Result
   * - ``smoke``
     - 1
     - pass
   * - ``traffic_random``
     - 1, 7
     - pass (about 3,000 TLPs per port and seed)
   * - ``isolation``
     - 1
     - pass
   * - ``np_2048``
     - 1
     - pass, 2,048 requests outstanding
   * - ``np_2048_mixed``
     - 1
     - fail, 251 to 256 requests per host reach die B
   * - ``stray_cpl``
     - 1
     - pass
   * - ``mgmt_ctrl_mix``
     - 1
     - pass
   * - ``reset_core``
     - 1
     - fail, see below
   * - ``reset_tx``, ``reset_rx``
     - 1
     - pass, one retrain each
   * - ``hot_reset``
     - 1
     - fail, checker ``a_pop_order`` of the die B host 1 ingress store fires
   * - ``perf``
     - 1
     - measured, see below
   * - ``error_rate``
     - 1
     - pass, 3 CRC errors counted on each die
   * - ``lane_swap``
     - 1
     - pass, die B LINK_STATUS reads 0x511 (spare for lane 5)
   * - ``cpl_timeout``
     - 1
     - pass, 40 Completer Aborts in the window

The tests below, and ``smoke``, ``traffic_random``, ``stray_cpl``,
``reset_tx`` and ``cpl_timeout`` again, were run from random state with the
runner as it is now (seed 1, ``+verilator+rand+reset+2 +verilator+seed+7``).
The five older tests passed. The default-build tests were run again after
the cut-through and link changes were merged, with the same results and
figures. On ``lbn_d2d_no_ro``, ``order_pass`` passed with
16 NPs and 0 completions passing a write, and ``traffic_random`` passed.
``lbn_d2d_minimal`` was run only before the reset checks skipped their first
clock edge. There ``order_pass`` counted 0 NPs and 0 completions passing a
write and ``traffic_random`` showed no ordering error, but both failed on
those first-edge checks. ``lbn_d2d_no_lane_repair``, ``lbn_d2d_no_firewall``
and ``lbn_d2d_no_ido`` were not run.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Result
   * - ``perf_small``, ``perf_one_host``
     - 1
     - measured, see the README
   * - ``order_pass``
     - 1
     - pass, 16 NPs with IDO and 32 completions with RO passed a write
   * - ``firewall``
     - 1
     - pass, 214 requests refused and 398 forwarded
   * - ``ingress_errors``
     - 1
     - pass, UNSUPPORTED_COUNT stays 0 for malformed requests answered with
       UR
   * - ``ur_atomic``
     - 1
     - fail, the URs carry the operand size as byte count (8 for FetchAdd
       and Swap of 8 bytes and CAS of 16 bytes, 16 for CAS of 32 bytes),
       where the reference model expects 4

In ``reset_core`` two faults are seen. A 4 KB read of die B host 3 that had
received its first 128-byte completion when die A was reset gets a Completer
Abort with byte count 3483, although 3611 bytes are still missing at the
requester. After the tunnels are back, NPs accepted on every host of die A are
never delivered to die B, while P TLPs are.

.. list-table:: Measurements (``perf``, seed 1)
   :header-rows: 1

   * - Measurement
     - Result
     - Target
   * - throughput, 256-byte writes, 3 DW headers
     - 225.7 Gb/s
     - 205 Gb/s, met
   * - throughput, 256-byte writes, 4 DW headers
     - 213.3 Gb/s
     - 205 Gb/s, met
   * - latency, reads of any size, and other TLPs with up to 64 bytes
     - 39 to 44 cycles
     - 48 cycles, met
   * - latency, 256-byte writes and MsgD
     - 50 to 51 cycles
     - 48 cycles, missed
   * - latency, 512-byte writes and MsgD
     - 64 cycles
     - 48 cycles, missed
   * - longest delivery gap during the lane swap
     - 607 cycles
     - 4,000 cycles, met

Latency is measured from the ingress header transfer, so a write includes the
time its payload takes to enter the store (16 cycles for 512 bytes).

With three hosts sending and host 0 blocked, hosts 1 to 3 reach 196.3 Gb/s
against 195.8 Gb/s on their own.
