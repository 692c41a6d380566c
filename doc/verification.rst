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
   * - ``dv/tb/lbn_tb_train_mon.sv``
     - training word monitor on the transmit lanes of one die, on with
       ``+train_mon``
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
of words with several flipped bits each. Bursts can also start at random, with a
start probability per word chosen so that the rate of flits hit is about the
given flit error rate (a burst of ``n`` words hits ``n / 4 + 1`` flits on
average). A lane can be stuck at 0 or 1 and its valid can be dropped.

Controller model
~~~~~~~~~~~~~~~~

Each host port has its own controller model. It reads the adapter's ingress
credits from ``host_ing_cred_*_init`` in the second cycle of ``host_link_up``
high, because the adapter may still load them in the first. It adds every
increment and never sends a TLP without header and data credits for it. It
sends only while ``host_far_link_up`` is high, except the TLPs that a test
queues to be offered whatever ``host_far_link_up`` shows. Requests get their tag when they
are committed to the port, from a pool of 1,024 tags per host. Headers and
payload beats are offered on their own channels with a programmable valid rate,
and the data of a TLP may go before its header is taken.

On egress the model applies random ready backpressure, checks every TLP for a
supported Fmt and Type, payload length against data beats and
``host_egr_data_last``, zero unused bytes in the last beat, zero DW3 in a 3 DW
header, and that the adapter never sends a TLP without egress credits. Its own
egress credits are programmable (0 is infinite) and are returned after a
programmable delay.

A test can make any TLP pause its data after a chosen beat for a chosen number
of cycles, or until a chosen cycle of the controller's clock, so that the
pauses of several ports end in the same cycle whenever each one began. It can end it with ``host_ing_data_discontinue`` on its last beat (which
may come before the beat its Length ends with), or send it with too few or too
many data beats. A completer can pause or discontinue the next completions it
builds, skipping a given number first, so that one completion in the middle of
a split read is ended. A TLP is decided once, before it is committed to the
port, so a discontinued TLP is never sent again. The tag of a discontinued NP
is free again once its header has been taken, because no completion will come.

On egress the model accepts gaps in ``host_egr_data_valid`` between the beats
of one TLP and checks that an offered beat stays offered, unchanged, until it
is taken, except while the model holds its ``host_hot_reset`` high. A beat with
``host_egr_data_last`` and ``host_egr_data_discontinue`` ends the TLP it
belongs to, whatever data it has received. That beat must carry zero data. The
model discards the TLP, header included, reports it to the scoreboard as
discontinued, and returns its header credit and the data credits of its whole
Length after the usual release delay.

A hot reset with ``host_link_up`` held high leaves the adapter's egress credit
counts as they are, so the model still returns every credit it owes. This
includes the credits of the TLPs it had taken when the reset began and those
whose data the reset cut off, which it returns for the whole Length. A
link-down or a core reset clears the counts on both sides, and the owed
credits are dropped.

A received NP is answered from a memory model after a programmable delay.
Memory reads are split at a programmable completion boundary (64 bytes by
default). IO and configuration reads return one DW, writes get a completion
without data, and atomics return the operand size. A controller can be made
silent, can hold its completions until released and can hold its egress
credits. It can also keep the completions that a far host loss would drop, so
that a test offers them later.

When ``host_far_hot_reset`` rises, the model drops every completion it still
owes for NPs taken before the rise, in every test mode and including those
queued behind posted requests, and it answers no NP taken while the signal is
high. Completions already committed to the port are still offered, because the
adapter takes and drops them until ``host_far_link_up`` rises.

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
  request, and the byte count that the specification gives for its request
  type). An NP that the flush of a far host loss cuts off before it is dropped
  gets a Completer Abort with the same fields instead, and is neither counted
  nor logged. The model cannot tell the cycle, so once the far host is lost it
  accepts that Completer Abort in place of the UR and then expects no UR.
* Dropped: a P or Cpl that fails an ingress check, and a completion that
  matches no outstanding request (stray), are expected nowhere.
* Abandoned: a TLP that its controller discontinues is never delivered. A P or
  Cpl, and a P or Cpl whose data count disagrees with its Length, may still
  reach the far port ended with discontinue, carrying at most a prefix of the
  payload that was sent. An NP abandoned on its only beat is expected nowhere
  and gets no completion. An abandoned completion ends its request at once: the
  requester must get exactly one Completer Abort with the bytes it still
  expects, and later completions of that request are expected nowhere.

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
may be transferred before the payload of the one before it. A TLP ended with
discontinue is placed in that order by its header as well.

An older pending NP whose request may have timed out, and an older pending
completion whose request may have timed out by the time the matched TLP's
header was offered, are skipped. The tracker may drop such a completion as
late, and the request's Completer Abort then removes it from the list.

A TLP ended with discontinue at a port must match an expected TLP by header
and by the payload it carried so far. It is accepted only when the expected TLP
was abandoned by its sender, when its loss is allowed (a hot reset of either
host, a lost far host or a core reset, as below), or when it is a completion
whose request has reached its earliest timeout. Any other TLP ended early is an
error, and a TLP delivered whole after it was abandoned is an error.

Completer aborts
~~~~~~~~~~~~~~~~

A Completer Abort is accepted for an outstanding request only when its far host
was lost (``host_far_hot_reset`` rose or ``host_far_link_up`` fell) or is
silent, when one of its completions was abandoned, or when the request has
reached the earliest cycle of its timeout window. A request taken at its port
after such a loss and before ``host_far_link_up`` rises again counts as lost.
One taken in the last cycle before ``host_far_hot_reset`` rises, or while it
is high, is ended by that reset and closed then, so a completion for it is an
error. It must carry the remaining byte count and the original tag. With a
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

A TLP that a controller offers while ``host_far_link_up`` is low after a far
host loss, with its own host up when it fell, belongs to the lost tunnel. It
may be lost, and an NP among them may end with a Completer Abort or, once
``host_far_hot_reset`` has ended it, with no completion at all.

Flit monitor and CRC
~~~~~~~~~~~~~~~~~~~~

At start every test checks the zlib CRC-32 over DPI against the check value of
"123456789", a bitwise model of the specification's CRC over flit bytes 0 to 11
and 16 to 255, and the idle flit CRC 0xA190A937. A monitor on the transmit
lanes of each die frames flits after the start-of-data ordered set, finds the
lane map (x16 with or without spare) from the first good flit, and checks the
CRC of every flit and the exact content of every idle flit. It starts again at
every retrain. The monitor does not follow the x8 maps.

The monitor also follows the link layer of every good flit it frames. It keeps
the newest DATA sequence number, counts sequence wraps, and counts a replay
whenever a DATA flit does not follow the one before it, and a nested replay when
that happens before the replay has reached the newest flit again. It takes the
ACK sequence number from every flit and counts NAK events by their identifier.
It parses the tunnel prefixes of every DATA flit, carrying the open segment from
one sequence number to the next (a segment with the cut-through fields set
carries its header slots, none for a continuation, and ``seg_slots`` data
slots), so it knows which flits open with the rest of a
TLP and which hosts' TLPs a replayed flit carries. A test reads these counts to
prove that the event it aims at took place.

Completion deadline
~~~~~~~~~~~~~~~~~~~

The scoreboard follows every APB write of CPL_TIMEOUT and COMMIT on both dies,
directly or through the remote window, and gives each NP a deadline of its
host's committed timeout plus one scan period after its header transfer. The
completion that ends the request, real or synthesized, must be offered at the
port (``host_egr_hdr_valid`` first high) by that deadline. For an NP with data,
whose entry into the store waits for its last beat, 64 cycles are added because
the scoreboard does not pair ingress data beats with headers. The host model
records the cycles in which its egress port offers neither a header nor a data
beat. A completion offered after the deadline is an error when the port was
idle with a Cpl header credit in any of the last 192 cycles before it, and is
otherwise counted as held by the port, as the specification's port condition
allows. For a completion from the far die, and for a local completion whose
request had a far completion offered within that window, an idle cycle counts
only when the controller also had Cpl data credits for the largest completion
and no posted TLP expected at the port was short of P credits. With
``+verbose`` every answer offered after its deadline is followed by the port
state of each cycle from 199 cycles before the deadline up to the offer.

Local completion tests
~~~~~~~~~~~~~~~~~~~~~~

The tests of ``dv/tests/cases/top_tests_localq.txt`` and
``top_tests_lqedge.txt`` hold P credits at die A so that completions from die
B wait behind posted writes, and check that URs and Completer Aborts pass them.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and checks
   * - ``lq_behind_held_cpl``
     - Die A host 1 gives 2 P header credits and no more. A read answered by
       die B's controller behind four writes waits at die A. A read that is
       never answered and a read across 4 KB must get their abort and UR by
       the deadline while P credits are held. After the credits return, the
       writes and then the CplD, each once. Also on lbn_d2d_minimal.
   * - ``lq_same_request``
     - A 256-byte read answered by two CplDs, of which only the first is sent,
       behind held writes, and a later read across 4 KB. The UR must come
       while P credits are held, the abort (byte count 128) only after the
       first CplD.
   * - ``lq_abort_passes_other``
     - An abort and a UR must pass two held CplDs of other reads.
   * - ``lq_entry_reuse``
     - Die A's Cpl ring of the host is set to 585 headers (P ring 23) by a
       hot reset, so that 40 later reads still get NP credits while 480 CplDs
       wait in it. 480 reads keep most tracker entries in use and their CplDs
       wait behind held writes. 40 later reads that die B never answers must get their
       aborts by the deadline, at least one on a link tag whose earlier CplD
       still waits.
   * - ``lq_flood``, ``lq_flood_small_ring``
     - 40 reads across 4 KB and 40 timeouts while Cpl and P credits are held.
       Each must be answered within 1,024 cycles of the Cpl credit return,
       with P credits still held. The second runs with EGR_RING_CPL.HDR 193,
       the smallest value the registers take.
   * - ``cpl_ring_smallest``
     - A write of 34 headers to EGR_RING_CPL of die A's host must get PSLVERR
       and leave the reset value, and a quiesce and a hot reset follow. The
       host keeps its 32 initial NP credits and sends a 32-DW read at a
       64-byte boundary and a 16-DW read at DW offset 3 (two completions
       each). Both must end with their data from die B by their deadline,
       not with a Completer Abort.
   * - ``cpl_ring_later_credits``
     - Die A's host gets ingress rings of 32, 64 and 32 headers (P, NP, Cpl)
       and EGR_RING_CPL.HDR 193. With die B holding its completions, the
       host sends 100 one-DW reads and keeps every later NP credit. It must
       then hold exactly 193 - 65 - 100 = 28 credits. A 4 KB read at a 4 KB
       boundary must reach die B within 5,000 cycles while the 100 reads are
       outstanding, and once die B answers, it and a 16-DW read at DW offset
       1 must end with their data by their deadlines.
   * - ``lq_host_down_parked``, ``lq_link_down_parked``,
       ``lq_far_down_parked``
     - An abort parked behind its own request's CplD when the local host goes
       down (hot reset, link-down) or the far host is lost. No old completion
       may reach the host after it returns, every other read ends exactly once.
       The ``+lq_keep_link`` case keeps ``host_link_up`` high through the hot
       reset.
   * - ``lq_storm``
     - Random reads of 1 to 4 completions, writes, unanswered reads and reads
       across 4 KB on all eight ports for 200,000 cycles with P and Cpl
       credit holds switched at random, checked by the scoreboard.
   * - ``lq_ring_limit``
     - EGR_RING_CPL.HDR 193 to 200. Die A's controller gives 1 to 4 Cpl header
       credits and returns none for 3,000 to 5,000 cycles. It sends 16 reads
       of 4 to 8 completions that die B answers, then more 8 DW reads across
       4 KB than the ring has later NP credits for, then a mix of such reads
       and 4-byte reads that die B never answers (CPL_TIMEOUT 11 to 50, test
       time base). Every cycle, the NP credits the controller holds plus the
       completions its open requests can still bring must not exceed the
       ring, and must reach the ring size less 10. Every request must end
       once, every read across 4 KB with a UR, and TIMEOUT_COUNT must match
       the aborts the scoreboard accepted.

``lbn_cpl_acct_chk`` is bound to the top level. It checks for each host that
the credit manager's inputs count every Cpl header entry in use or spoken for,
and that no NP header credit and no NP with n > 1 leaves while the entries
spoken for would exceed the ring. It rebuilds the entries spoken for from the
units' own counts in the cycle of each move (see Receive side, Reservation).

``lbn_egress_local_tb`` checks the local completion unit against its own model
of the Cpl ring and of each tracker entry with directed cases and 60,000
random cycles. ``lbn_egress_local_answered_tb`` runs its case of entries
handed to new requests only after their aborts were taken, as the tracker
does, with the new requests answered before the old completions pop.

Completion ring tests
~~~~~~~~~~~~~~~~~~~~~

The tests of ``dv/tests/cases/top_tests_ring.txt`` check the Cpl ring
accounting of one host of die A, picked by the seed, with the completion
timeout on the test time base.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and checks
   * - ``ring_local_behind_held``
     - Die A's controller gives 2 P header credits and 32 P data credits and
       returns no P credit. A read answered by die B waits behind two of four
       writes held at die A, which die B's controller sends just ahead of the
       answer so that it arrives before the shortest timeout. A read that die
       B never answers (CPL_TIMEOUT 11 to 50) and an 8-DW read across 4 KB must be offered their abort and UR
       by the abort's deadline while P credits are held, each once. After the
       return, the writes come before the CplD. Seed 1 sends 4-byte reads and
       32-byte writes, the other seeds vary the held read and the writes.
   * - ``ring_min_read``
     - EGR_RING_CPL writes with HDR 34, HDR 192 and DATA 252 must be refused
       with ``pslverr`` and leave the register unchanged. At HDR 193 and DATA
       256 the controller sends one read at a time and keeps its other NP
       credits: reads of two completions (32 DW at a 64-byte boundary, 16 DW
       at each DW offset 1 to 15), a 4 KB read at a 4 KB boundary and reads
       of one completion must each end with all their data by the deadline.
       The round runs again with ING_RING_NP.HDR 126, the most that the
       ingress store holds beside one-entry P and Cpl rings, after the
       controller has collected every later NP credit the adapter gives.
   * - ``ring_np_credit``
     - EGR_RING_CPL.HDR 193 to 200. The controller gives 1 to 4 Cpl header
       credits and returns none for 3,000 to 5,000 cycles, while it sends 100
       to 200 NPs: 8-DW reads across 4 KB, 4-byte reads that die B never
       answers and reads of one to four completions that die B answers. The
       controller stops presenting NPs early enough that every deadline
       passes while the credits are held, and once the backlog has left it
       sends the rest with at most eight open at a time. In
       every cycle the unused NP credits and the header entries held by the
       host's requests, counted from the ports, must not pass the ring. A
       request holds one entry from its credit until it is sent and n entries
       less the completions taken after that, a UR one entry until it is
       taken, and a request that ends with an abort is counted only up to
       its earliest timeout. Every request must end once (UR, abort, or all
       its data or an abort for the answered reads), and TIMEOUT_COUNT must
       match the aborts.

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
       completions. A hot reset first sets die A's egress Cpl ring to 577
       headers and its egress P ring to 31 on every host, because later NP
       credits reach every tracker entry only from 577 headers. Exactly 512
       per host must reach die B, with unique tags, before the completions
       are released.
   * - ``np_2048_mixed``
     - Reads of one size and offset per host of die A (4 bytes, 64 bytes
       aligned, 64 bytes one DW past a 64-byte boundary, 32 bytes at DW 12)
       while die B holds its completions. Once nothing more arrives, the
       reads at die B, the reads accepted at die A and not sent, and the NP
       header credits die A's host still holds must fit the reset ring sizes
       and the tracker, and a host with a read still queued must have too
       little room left for it. A host with none queued and reads still to
       send must have its tracker full or no more than the 65 headers of the
       read spare free. Once the completions are released every read must
       complete without a UR.
   * - ``np_2048_sizes``
     - 520 reads per host of die A while die B holds its completions, each of
       1 to 4 DW at a DW offset that keeps it inside one 16-byte slot of its
       64-byte block (one completion, one slot), through 32-bit and 64-bit
       headers, with die A's Cpl ring at 577 headers as in ``np_2048``. By
       the capacity rule every host must reach exactly 512 reads at die B,
       2,048 in all, and the held entries must fit the ring and
       the tracker as in ``np_2048_mixed``. Every read must then complete
       without a UR.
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

Recovery tests
~~~~~~~~~~~~~~

These tests are listed in ``dv/tests/cases/top_tests_recovery.txt``. Each one
must see its event in a count that is nonzero, from the flit monitor or from
the registers.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``perf_error_random``, ``perf_error_burst``
     - 3,000 256-byte writes per host on all eight ports with a 200 ns round
       trip, first error-free and then with a flit error rate of 1e-4 in both
       directions, as single bit errors placed in a random word of every
       block of 40,000 words, or as random 8-word bursts. Nothing may be lost,
       duplicated or reordered, CRC errors and replays must be counted (on
       both dies for the single bit errors), and the goodput of both directions together may drop by less
       than 2%. Both print a ``GOODPUT`` line.
   * - ``error_stress``
     - A 200 ns round trip and a flit error rate of 1e-2 both ways, then a
       600-word burst toward die B (longer than a full replay), lane 9 toward
       die A stuck at 1 and the valid of lane 3 toward die B dropped. Every
       phase starts 100 random requests per port, and TLPs must be delivered
       in each. Nothing may be lost, both dies must count CRC errors and
       replays, and LINK_STATUS must show the spare for lanes 9 and 3.
   * - ``nak_mid_replay``
     - A single bit error starts a replay on die A and a flit of that replay is
       corrupted. When that does not give a nested replay, a burst of two
       flipped bits per word toward die A hides its acknowledgements until
       its replay timer fires, and a flit of that replay is corrupted.
       CRC_RETRAIN_LIMIT of die A is set to 255 for this. The monitor must
       count a replay restarted in the middle of a replay and die B at least
       two NAK events.
   * - ``seq_wrap_full``
     - 254 ns each way, writes and 256-byte completions toward die B, and a bit
       error when die A's newest sequence number is between 975 and 1000. Die A
       must never hold more than 64 flits unacknowledged, must hold 64 with the
       window across the wrap, and a replay must cross the wrap.
   * - ``cpl_timeout_race``
     - Timeout of 11 units on die A under mixed traffic. Die A queues one
       request per host every 12 cycles, and die B's completers hold each
       answer for 5,332 to 5,891 cycles, a delay that falls by one every
       cycle and wraps. A completer answers in order, so a rising delay would
       hold every answer behind the longest before it. The falling one
       releases the answers of one period together, spread over the whole
       span. The completions therefore leave die B from before the
       earliest timeout of their request to well after the latest, whether
       the tracker decides within 128 or within 256 cycles of the window's
       start. The ports give the cycles from a request's entry at die A to
       its completion's entry at die B. Every 32-cycle bin from 5,568 to
       5,951 cycles must hold a completion, as must the span from 5,585 to
       5,760 cycles (the first 128 cycles of the window, less up to 48
       cycles for the path from die B's port to die A's tracker). Each
       request must end once, by its deadline, some real completions must
       arrive after the earliest timeout of their request, LATE_CPL_COUNT and
       TIMEOUT_COUNT must be nonzero, and TIMEOUT_COUNT must equal the
       Completer Aborts seen.
   * - ``hot_reset_replay``
     - Die A host 1 enters hot reset in the cycle a bit error is injected
       toward die B. The monitor must see host 1 TLPs replayed after the
       reset, hosts 0, 2 and 3 must lose nothing, and host 1 is checked again
       without losses once its tunnel is back.
   * - ``hot_reset_replay_late``
     - Die A host 1 sends 256-byte writes alone, a bit error is injected
       toward die B and host 1 enters hot reset 40 cycles later, before the
       NAK can return with a 200 ns round trip. The replay must start after
       the reset, and the monitor must see host 1 TLPs replayed in clock
       cycles in which host 1 is still in hot reset. Host 0 must lose nothing,
       and host 1 is checked again without losses once its tunnel is back.
   * - ``split_crc``
     - A bit error in four flits that open with the rest of a TLP. Die B must
       count at least four CRC errors and die A a replay.
   * - ``lane_swap_replay``
     - Lane 5 toward die B sticks at 0 as soon as a replay starts on die A.
       Both dies must retrain, the spare must replace lane 5 and nothing may
       be lost.
   * - ``tx_fifo_reset_tx``, ``tx_fifo_reset_core``
     - Four transmit word domain resets, or four core resets, of die A while
       it streams DATA flits, at a different clock phase each time. No flit
       with a bad CRC may leave die A. With the transmit domain reset nothing
       may be lost. With the core reset TLPs in flight may be lost, and 200
       writes per port are then checked without losses.
   * - ``cpl_timeout_flood``
     - Die B silent, 512 one-DW reads per host of die A with a timeout of 11
       units and EXPIRED_LIMIT above 512 while die A's ports take headers at
       50%. TIMEOUT_COUNT must read
       512 on every host and every request must end by its deadline, unless
       its port stayed occupied through the last 192 cycles of the deadline.
   * - ``cpl_timeout_min``
     - 30 NPs of every kind from die A host 3 to a silent host with a timeout
       of 11 units (10 us), on the real time base (TEST_CTRL clear). Each
       must end with a Completer Abort no earlier than the timeout and by its
       deadline, and TIMEOUT_COUNT must read 30.
   * - ``idle_kind_crc``
     - Writes at full rate from die A with a 200 ns round trip. Six DATA flits
       toward die B have the kind field of their first word turned into IDLE
       on the wire (the test checks that the word it changes holds bytes 0 to
       3 of the flit it saw good). Die B must count exactly one CRC error per
       changed flit and at least as many NAK events, die A must replay, and
       nothing may be lost.
   * - ``burst_whole_replay``
     - Writes both ways with a 200 ns round trip and CRC_RETRAIN_LIMIT 0 on
       die B. For 1,200 words every word toward die B has bits 0 and 2 of one
       lane flipped, a different lane each word, so the CRC fails and the
       lane parity holds. A replay of die A that starts and reaches its newest
       flit inside the burst, as seen on die A's lanes, was corrupted whole,
       and there must be at least one. Die A must recover on its replay
       timer, neither die may retrain, and nothing may be lost.
   * - ``nak_in_replay``
     - Four rounds of 120 256-byte writes per host from die A, each started
       on an idle link, with a 40 ns wire delay each way and
       CRC_RETRAIN_LIMIT 255 on die A. The third fresh DATA flit of a round
       is corrupted toward die B. Every flit of die B that carries the NAK is
       corrupted toward die A until die A has sent 56 flits past the hit one
       or 320 cycles have passed, so die A holds a long run of unacknowledged
       flits when the NAK gets through. When die A resends the flit after the
       hit one, that flit is corrupted too. A NAK that reaches die A at once
       gives a replay of about one round trip, and the NAK for a resent flit
       then arrives after the replay has ended. Die A must restart the replay
       before it ends, with a new NAK event on die B's lanes before the
       restart, within one REPLAY_TIMER period of the first replay and from
       the corrupted flit or an earlier one. At least one round must show
       this. Each die's CRC_ERR_COUNT must equal the flits corrupted toward
       it, neither die may retrain, and nothing may be lost.

The 64 ms end of the timeout range is tested by ``cpl_timeout_max`` on the
test time base (see the corner tests). The scoreboard follows TEST_CTRL writes
and commits, and the reference model gives the timeout window on both time
bases.

The recovery tests were run once each with seed 1 (and ``perf_error_random``
also with seeds 2 and 3) from a build of the
testbench that differs from the committed one in two tests: ``error_stress``
then queued 400 requests per port once, at the start, and ``cpl_timeout_min``
did not exist. Neither of those two versions has been run as committed. The
runs used the design as it was before the tracker quarantine and register
access changes were merged, and have not been repeated on the merged design.

.. list-table:: Recovery results
   :header-rows: 1

   * - Test
     - Result
   * - ``retrain_once``
     - pass, RETRAIN_COUNT moved by 1 on both dies
   * - ``lane_spare_traffic``
     - pass, longest delivery gap 594 cycles, die A LINK_STATUS 0x911
   * - ``mgmt_retry_limit``
     - pass, PSLVERR after 2,577 cycles and 5 attempts
   * - ``mgmt_link_down``
     - pass, PSLVERR after 7 cycles
   * - ``perf_hot_reset``, ``perf_hot_reset_two``
     - fail, the controller model lost a data beat taken in the cycle it
       entered hot reset (since fixed, not run again)
   * - ``perf_hot_reset_die_b``, ``core_reset_after_hot_reset``,
       ``model_ring_write_hot_reset``, ``model_cpl_at_host_down``
     - fail, checker ``a_release_used`` of a host's ingress or egress store
       at the hot reset
   * - ``model_reset_after_reinit``, ``model_update_during_reset``
     - fail, host 0 carries no TLP after the rejoin; no credit update was
       seen inside die A's HOST_DOWN window
   * - ``quiesce_quarantined``
     - fail on the earlier check: the quiesce finished in 134 cycles, and
       LATE_CPL_COUNT read 39 for 20 reads split at the completion boundary
   * - ``mgmt_retry_traffic``
     - fail on the earlier probe: retries were seen (44 requests for 37
       accesses from die A), and the remote LINK_CTRL.RETRAIN write ended
       with PSLVERR because the retrain outlasted the retries
   * - ``quiesce_cross_drained``, ``quiesce_stopped_crc``,
       ``model_second_quiesce``
     - fail, every quiesce finishes (163 to 1,081 cycles, 6 STOPPED flits
       corrupted each way), then a controller keeps requests it never sends
       and the drain times out with nothing pending
   * - ``quiesce_partition``
     - fail, die B host 2's ingress credit init values change while it is up
       at the first quiesce, then the drain times out as above
   * - ``commit_drr``
     - fail with the earlier 200 ns round trip, shares 0.251, 0.255, 0.254
       and 0.240 after the commit. Not run since the round trip was removed.
   * - ``lane_degrade_x8``
     - fail, a flit with a bad CRC on die B's transmit lanes after the
       second stuck lane; die A then reports x8 lower (0x005), 113.0 Gb/s
       die B to A, nothing lost. With the lane map held to the end of a flit
       it passes: die A reports x8 lower (0x005), 113.0 Gb/s die B to A.
   * - ``perf_error_random``
     - Seed 1 fails. No error was drawn in the errored phase in either
       direction, because 3,000 writes per host give only about 1.5 expected
       errors per direction at 1e-4. Seed 3 passes with three errors, goodput
       451.8 Gb/s error-free and 449.3 Gb/s errored, a loss of 0.54%. Seed 2,
       which is not in the list, passed with one error and no measurable
       loss. The single-bit errors are now spread one per block of 4 / rate
       words, not run since.
   * - ``perf_error_burst``
     - pass. One 8-word burst toward die A, 2 CRC errors on die A, goodput
       451.8 Gb/s error-free and 450.9 Gb/s errored, a loss of 0.18%.
   * - ``error_stress``
     - fail as run. The requests had all been delivered before the lane 9
       phase, so no TLP was delivered in the last two phases. The link
       otherwise recovered: 71 and 72 CRC errors, 15 and 16 replays, 3
       retrains per die, LINK_STATUS 0x911 on die A and 0x311 on die B, and
       nothing lost.
   * - ``nak_mid_replay``
     - pass, one nested replay after three attempts. The burst of the third
       attempt also caused one retrain, so the run does not tell whether the
       NAK or the retrain restarted the replay.
   * - ``seq_wrap_full``
     - pass. 5 wraps, window at most 64 flits, full for 228 word clocks (36
       of them across the wrap), one replay across the wrap.
   * - ``cpl_timeout_race``
     - pass with the falling delay, seeds 1, 2 and 3, on the tracker of this
       tree (decisions within 256 cycles of the window's start). On seed 1,
       of 336 completions sent by die B, 18 left before 5,568 cycles, 176 in
       the 12 bins (5 to 28 each) and 142 after 5,951 cycles, and 60 in the
       span of the shorter window. 250 completions late, 250 timeouts and
       250 Completer Aborts, 66 real completions after the earliest timeout,
       675 requests answered by their deadline, none held by a busy port.
       Seeds 2 and 3 gave 7 and 6 in their smallest bin and 265 and 281
       timeouts. 16 to 23 s of wall time each. An earlier version with a
       rising delay (5,492 to 5,931 cycles) left no completion before 5,568
       cycles, 1 or 2 in each of the first six bins and 243 after 5,951
       cycles. The test has not been run against a tracker that decides
       within 128 cycles.
   * - ``hot_reset_replay``
     - fail, see the known failures.
   * - ``split_crc``
     - pass. 4 errors placed, 4 CRC errors on die B, 4 replays on die A.
   * - ``lane_swap_replay``
     - pass. One retrain per die, die A transmits with the spare for lane 5.
   * - ``tx_fifo_reset_tx``
     - pass. 4 resets, all while DATA flits streamed, no bad flit.
   * - ``tx_fifo_reset_core``
     - fail. A flit with a zero fourth word leaves die A at a core reset.
       With the TX FIFO flushed at a flit boundary no bad flit leaves die A,
       but the drain after the resets times out with nothing pending.
   * - ``cpl_timeout_flood``
     - Before the two-lane scan, fail, Completer Aborts offered 4 to 11
       cycles after the deadline, stopped at the error limit. On the two-lane
       scan with EXPIRED_LIMIT raised, pass. 2048 timeouts, 2048 requests answered
       by their deadline, 0 held by a busy port, 0 late.
   * - ``cpl_timeout_min``
     - pass. 30 Completer Aborts, all by their deadline.

``smoke``, ``cpl_timeout`` and ``error_rate`` (seed 1) pass with the
completion deadline check and the extended flit monitor.

Corner tests
------------

These tests are listed in ``dv/tests/cases/top_tests_corner.txt``. They cover
the longest completion timeout and races between the tracker, the ingress and
the host state manager that other tests reach only by chance. Where the ports
cannot place an event on an exact cycle, the test sweeps its stimulus over a
window of cycles and prints how often the window was hit.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``cpl_timeout_max``
     - Die B host 1 is silent. Die A sets TEST_CTRL.TRK_TEST_TIME and a host 1
       timeout of 66,667 units (64 ms on the real time base), commits, and
       sends one 64-byte read. On the test time base the reference model puts
       the Completer Abort between 533,504 and 534,016 cycles after the
       header transfer. Exactly one completion, a Completer Abort, must be
       offered in that window, no other may follow within four scan periods,
       and TIMEOUT_COUNT must read 1. The run takes about 536,000 core cycles,
       so its list line raises the watchdog to 600,000.
   * - ``cpl_overcommit``
     - Die A host 0 sends 150 aligned 512-byte reads (32 slots each, at most
       22 outstanding by the capacity rule) while its port takes completions
       in 5% of cycles and die B answers in 64-byte completions. In every
       cycle the testbench counts 32 slots for each read seen at die B, less
       two slots for each data beat taken at die A's port. This is a lower
       bound on the reserved and used slots of die A's egress completion ring
       and must not exceed the ring's 704 slots by more than 16, the slack
       for beats that have left the store but not the port. The test prints
       how many completions die B sent while the ring had fewer than 32 free
       slots, because each is a chance for a grant between a completion's
       lookup and its write.
   * - ``np_far_flush``
     - Die A host 1 sends 4-byte reads to die B host 1 at the port's header
       rate, and die B host 1 goes through 16 hot resets at start times that
       step by 3 cycles and a fraction of a cycle. After each rejoin every
       read taken before die A's ``host_far_link_up`` fell must have ended
       with one completion. The gap between the last read taken and that fall
       is printed.
   * - ``ur_at_reinit``
     - Die A host 2 quiesces 160 times with no other traffic, and every
       second quiesce changes the host's egress P partition, which applies at
       the re-initialization. In each quiesce one MRdLk is sent at a delay
       that steps over 59 cycles around the time at which a first quiesce
       read UP again in HOST_STATE. Every MRdLk must get its UR. The offsets
       of the MRdLk from the first UP read are printed, with the count of
       those 1 to 10 cycles before it.
   * - ``quiesce_not_up``
     - HOST_CTRL.QUIESCE is written on die A host 3 while the host is DOWN
       (its controller in hot reset) and while it is in DRAIN (die B host 3 in
       hot reset and die A's port stalled). The specification does not say
       what such a write does, so the test accepts PSLVERR or a quiesce
       started once the host is UP again (a QUIESCE message from die A within
       20,000 cycles), and fails when neither is seen.

The corner tests were run once each with seed 1 through ``dv/run_tests.sh``,
except ``cpl_timeout_max``, whose binary was run directly because on a loaded
machine it could not finish within the runner's 1,200-second limit.

.. list-table:: Corner results
   :header-rows: 1

   * - Test
     - Result
   * - ``cpl_timeout_max``
     - pass. The Completer Abort was offered 533,762 cycles after the read,
       one completion in all, TIMEOUT_COUNT 1. The run took 2,452 s of wall
       time and 818 s of CPU time.
   * - ``cpl_overcommit``
     - pass. The bound peaked at 720 of 704 slots, inside the slack, with
       1,178 completions sent while the ring had fewer than 32 free slots.
       With 64-byte completions a grant between a lookup and the write of
       its completion can over-commit by 4 slots at most, which the slack
       hides, so the test does not tell whether that race exists.
   * - ``np_far_flush``
     - pass. Every read got one completion. In all 16 resets the last read
       was taken 0 or 1 cycles before ``host_far_link_up`` fell.
   * - ``ur_at_reinit``
     - pass. Every MRdLk got its UR. 14 requests fell 1 to 10 cycles before
       the first UP read, two of them 5 to 8 cycles before it, where the
       earlier design lost a UR that the egress took in the cycle before the
       quiesce re-initialization.
   * - ``quiesce_not_up``
     - fail, see the known failures. Neither the write in DOWN (HOST_STATE
       0x0C0) nor the one in DRAIN (0x043) gave PSLVERR or a quiesce.

Edge tests
----------

These tests are listed in ``dv/tests/cases/top_tests_edge.txt``. Each one
places two events close together that other tests bring together only by
chance, proves in a nonzero count that they met, and keeps the checks of every
top-level test. Lane positions come from a decoder of the fresh DATA flits
that each die transmits. It follows every segment to its last slot, so it
knows in which beat a TLP ends, which hosts have a TLP open and how far apart
two events are in lane time, one beat per word clock (2 ns at x16). A beat is
about one core cycle at the receiver.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``cpl_at_far_loss``
     - Die A host 1 sends 100 reads of 64 to 256 bytes at a time to die B
       host 1, which answers them in 64-byte completions. Once the last read
       has been taken, die B host 1 goes through a hot reset after 60 cycles,
       plus 3 cycles and a fraction of a cycle more in each of 16 rounds, so
       its HOST_DOWN follows a stream of completions on die B's lanes. No read
       may be taken at die A within 8 cycles of its ``host_far_link_up``
       falling, which keeps the request flush of ``np_far_flush`` out of the
       test. After each rejoin every read must have ended with exactly one
       completion that ends it, real or a Completer Abort with the bytes
       still missing. The rounds in which HOST_DOWN came at most two beats
       after the end of a completion on die B's lanes are counted, and the
       count must be nonzero.
   * - ``cpl_behind_nullify``
     - In each of 8 rounds die A host 3 sends a 256-byte read and at once a
       second request (a read of 4 to 512 bytes, CfgWr0, IOWr or CfgRd0).
       Die B host 3 answers the read with one completion that pauses after one
       to three beats and is discontinued after two to seven, so die B ends
       it with a nullify marker, and the answer to the second request follows
       it in the same completion ring. Die A's port must take exactly one
       Completer Abort for the read and the real completion, and no abort, for
       the second request. Die B's lanes must carry a nullify marker in every
       round. The rounds in which the next completion of the host started at
       most four beats after the marker are counted, and the count must be
       nonzero. LATE_CPL_COUNT, STRAY_CPL_COUNT
       and TIMEOUT_COUNT must read 0 and die B's ingress credits must return.
   * - ``reinit_tail_beat``
     - Six quiesces of host 2, started alternately on die A and die B, each
       while die A host 2 holds a 512-byte write paused for 1,200 cycles
       after two beats with writes queued behind it. Every second quiesce also
       commits a new egress P partition on die B (32 headers and 128 slots,
       then the reset values), which applies at its re-initialization. After
       each quiesce die A host 2 sends 16 writes of 256 to 512 bytes that
       pause after one or two beats for 8 to 40 cycles, each followed by two
       writes of 16 to 96 bytes. After every second quiesce hosts 1 and 3 of
       die A send the same pattern at the same time, so that the continuations
       of three hosts compete for the packer, collect data while they wait and
       end in long segments. Sixteen steps without host 3 follow. In each,
       die A hosts 0 and 1 send a 512-byte write and host 2 a write of 448,
       464, 480 or 496 bytes, in turn, followed by a 16-byte write. Every
       write pauses after its first beat and is held until all three ports
       have paused, and the three ports resume in the same cycle, 120 to 137
       cycles after the last of the pauses started (the delay grows by 4
       cycles every four steps and by 1 cycle every round), which the
       controllers must confirm. Twelve more steps follow before the next
       quiesce, in which the pauses of four ports end together. Die A hosts
       1 and 3, and host 0 in two steps of three, each send a 512-byte write
       that pauses after its first beat, and host 2 sends a write of 320 to
       480 bytes that pauses after its first beat and resumes in the same
       cycle as the others or up to five cycles later, followed by a write of
       16 or 32 bytes. The rest of the writes arrives faster than the packer
       takes it, so host 2's rest collects in its ring and can leave as one
       continuation of several beats, with its next write complete behind it
       and no other host left with data. The scoreboard checks every payload, and
       die A must never send DRAINED for host 2 while its lanes show a TLP of
       the host open. The quiesces started with a write open on the lanes,
       and the continuation segments that end their TLP in the beat where a
       new TLP of the same host and class starts, counted after the
       re-initializations, must both be nonzero.
   * - ``host_up_bounce``
     - Die A host 0 goes through 12 hot resets. Each one is raised 0 to 3
       cycles, plus a fraction of a cycle in the later rounds, after die A's
       ``host_far_link_up`` is seen high at the end of the one before, which
       puts it at the port 2 to 5 cycles after the rise, while the
       controllers of both dies have writes and reads queued, so that TLPs
       taken at die A follow its HOST_UP. The writes carry their sender and a
       sequence number in a 64-bit address. No such write may be taken at a
       port after that port's host went through a hot reset that started
       after the far die took it, or after its sender's tunnel came up again,
       and the writes of one sender must be taken in order. The TLPs taken at
       die A between the rise of ``host_far_link_up`` and the hot reset are
       counted, and the count must be nonzero. Afterwards both directions
       carry 120 TLPs without loss and the ingress credits of both dies, NP
       header credits included, return to their advertised values. The writes
       that each die's port takes while the far port is stopped, and the
       64-byte reads that die A sends while die B holds its completions, are
       measured before the first reset and after the last one, and must be
       equal, and the reads must meet the capacity rule.
   * - ``cpl_deadline_full``
     - Die B is silent on all four hosts. Die A has a timeout of 11 units on
       the real time base, EXPIRED_LIMIT 1023 and ports that take every
       completion at once. Die A's ingress rings are set to 16, 96 and 16
       headers (P, NP, Cpl), die A's egress P and Cpl rings to 31 and 577
       headers and die B's egress NP and Cpl rings to 256 and 320 headers,
       applied by a hot reset of die A's four hosts, so that a host's
       reads enter at the rate of its port rather than that of the NP link
       credits. Completed warm-up reads (128 for host 1, 256 for host 2, 384
       for host 3) then move each host's next free tracker entry. Each host
       sends 512 one-DW reads back to back, the hosts 600 cycles apart, and
       its reads must all be taken within two and an eighth scan periods, so
       its entries time out within about two scan periods of each other. Every host must reach 512 requests outstanding, and
       TIMEOUT_COUNT and the Completer Aborts seen must both read 512 on
       every host. Every abort must be offered by its deadline unless the
       port offered a header or a data beat in each of the last 192 cycles
       before it.

   * - ``partition_popped_down``
     - Die A host 2 sends 150 writes of 64 bytes to die B host 2, whose port
       takes nothing. Die A's port must take exactly as many as die B's
       egress P ring and die A's ingress P ring hold, plus one whose header
       die B's port offers. This is measured on the reset partition (48
       headers, 256 slots) and after each of two link-downs of die A host 2,
       each with a new ingress partition due (P 40 headers and 128 slots with
       Cpl 32 and 128, then P 24 and 160 with the reset Cpl ring). Before the
       first link-down a quiesce makes the partition active, so the ingress
       chooses it in the first cycle of the link-down and the store applies
       it in the second. Before the second it is
       only committed and becomes active with the host-down exchange, and the
       controller stays down until die B's DOWN_ACK has been sent. Each
       link-down comes 100 cycles after a 512-byte write of die A host 2,
       paused after its second beat, was seen open on die A's lanes, so the
       packer holds it popped and unreleased. After each link-up the initial
       P credits must equal the new partition, and all ingress credits of die
       A host 2, NP header credits included, must return to their initial
       values when idle, before and after the fill. The link-downs with the
       write open must be nonzero. Afterwards both directions carry 200 TLPs
       without loss.

``cpl_timeout_flood`` comes closest to ``cpl_deadline_full``. It sends the
reads of the four hosts at once, to a tracker that has served no request
before, into ports that take headers at 50%.

The beat that ``reinit_tail_beat`` looks for can be produced. This was derived
by reading the RTL of the arbiter, the ingress store and the flit packer, and
the steps without host 3 described below reach it. The packer plans one beat
per cycle and starts at most one new segment in it, so a tail whose own prefix
is in the beat leaves no place for the prefix of the next TLP. The tail must
be a continuation that was started in an earlier beat and still has data to
place. The packer raises ``pk_arb_done`` in the cycle t in which it plans the
tail's prefix, the arbiter can grant the next head of the ring in t+1, and the
packer sees that grant in t+2. The next TLP of the ring starts in the beat of
the tail's last slot exactly when all of these hold:

* the tail's last slot is not the last slot of its beat,
* that beat is planned in cycle t+2 or later, which within a flit means at
  least two beats after the tail's prefix beat, or the first beat of the next
  flit when that flit's start waited at least one cycle for room in the output
  queue,
* when that beat is planned, the grant of the next TLP of the ring is at the
  head of the packer's grant queue (in t+2 at the earliest, which needs that
  TLP at the head of its ring with its link credits in cycle t and no other
  head granted in t+1),
* when that beat is planned, no CTRL or MGMT message is held, no nullify
  marker is due and no other host has a continuation with three slots or its
  last slot in the store, because each of these goes ahead of a grant.

The tail carries only the data that is in the store when its prefix is
planned, and a continuation is planned at the first beat that can take it,
with a single slot when nothing else is pending. The rest of the TLP
therefore collects only while segments that rank ahead take every beat, or
while the planner waits at a flit start. Continuations are ranked by host
number, so the hosts that fill the beats must have lower numbers than the
tail's host, and they must be completely sent before the tail ends. In the
lined-up steps that were run, host 3 also paused a 512-byte write. It ranks
below host 2, so unless it had been sent in full earlier, its rest was still
waiting when host 2's tail ended and its continuation went ahead of the grant.
This is the likely reason that none of those steps produced the beat.

The test therefore runs lined-up steps without host 3 after each
re-initialization. Die A hosts 0 and 1 each send a 512-byte write, and host 2
sends a write of 448, 464, 480 or 496 bytes followed by a 16-byte write.
Every write pauses after its first beat, and the three ports resume in the
same cycle, at least 120 cycles after the pause started. Host 3 sends nothing,
no quiesce or far register access is running, and die B's ports take every
write. The packer is idle when the rests arrive, so its first flit starts in
the first cycle with resumed data in the store and the flit boundary needs no
alignment of its own. From then on one of hosts 0 and 1 has data waiting at
every beat that can start a segment, three slots or more after the first
beat, so every segment belongs to them until both writes are sent. Host 2's
rest (26 to 29 slots) is in its ring by then and leaves as one continuation
of about seven beats. Its 16-byte write is complete behind it, reaches the
packer two cycles after the tail's prefix and is the only thing pending. For
a given start of the tail, its last slot moves by one slot for every 16 bytes
of host 2's write, so at least two of the four sizes leave a free slot behind
it, where the 16-byte write starts. The sizes are cycled through the
steps of every round, because a flit start that waits for the link moves the
start of the tail. In the run of ``dv/run_tests.sh`` with
``TESTS='^top_reinit_tail_beat_1$'`` these steps produced the beat in 72 of
their 96 steps, with resume delays of 120 to 137 cycles. It came in all 24
steps with a write of 448 bytes and all 24 with 496 bytes, in 23 of the 24
with 464 bytes and in 1 of the 24 with 480 bytes. In the other 24 steps the
16-byte write started one beat after the tail.

The edge tests were run with seed 1 through ``dv/run_tests.sh`` on the RTL of
the previous landing.

.. list-table:: Edge results
   :header-rows: 1

   * - ``credit_popped_held``
     - Die A's lanes toward die B lose valid on every lane, so the
       die-to-die link stays down. Die A host 2 then sends eight 512-byte
       writes, and its link goes down for 300 cycles and comes back while
       the packer still holds the writes it popped. The ingress store must
       not be empty at the rise, the advertised P credits must be the whole
       reset ring (48 headers, 256 slots), and the controller model must
       never hold more P credits than that ring. After the lanes return,
       the controller must hold exactly the ring, and a fill with die B's
       port stopped must take exactly as many writes as die B's egress P ring
       and die A's ingress P ring hold.
   * - ``credit_ring_refused``
     - Both dies write ring values with HDR 0, with DATA 0 or 3 and with
       DATA 258 to the ingress and egress rings of host 1. Each write must
       get PSLVERR and the register must read back its reset value. A 1/4
       NP ring is accepted. After a commit and a down and up of die A host 1
       the initial credits must be those of the reset partition, and random
       traffic of the host must pass.
   * - Test
     - Result
   * - ``cpl_at_far_loss``
     - pass. In all 16 resets HOST_DOWN left die B at most two beats after the
       end of a completion (0 to 4 ns), the last read was taken 94 to 139
       cycles before die A's ``host_far_link_up`` fell, and each reset ended
       50 to 65 reads with a Completer Abort. No read was left without a
       completion.
   * - ``cpl_behind_nullify``
     - pass. Every cut read got one Completer Abort and every second request
       its real completion. The next completion started three beats after
       the nullify marker in 7 rounds and five beats after it in one.
       LATE_CPL_COUNT, STRAY_CPL_COUNT and TIMEOUT_COUNT read 0.
   * - ``reinit_tail_beat``
     - pass, run with ``TESTS='^top_reinit_tail_beat_1$'`` on the RTL of this
       tree. All six quiesces started with a write open on the lanes. Of 254
       continuation segments that ended a write of host 2, 72 ended in the
       beat where the next write of its ring started, 12 in every round and
       all of them in the steps without host 3. None of the steps with four
       lined-up ports produced the beat. Every port of the steps without
       host 3 resumed in the cycle set for it, every payload matched, and
       die A sent no DRAINED with a write open. The run took 221 s.
   * - ``host_up_bounce``
     - fail on that RTL, pass in the run of ``make test`` before landing
       (with the ingress answering NPs that a far-host flush cuts off). The
       hot resets reached the port 2 to 5
       cycles after the rise, and die A took 18 TLPs in those windows, none
       of which was sent before HOST_DOWN. On the earlier RTL three reads of
       die B host 0, each the last TLP it took while its own tunnel was up,
       got no completion. No write crossed a hot reset or a rejoin, 61 and 79 marked writes
       arrived in order, the ingress credits returned, and the ring fills
       (113 writes each way) and the completion space (176 reads) were the
       same before the resets and after them.
   * - ``cpl_deadline_full``
     - pass. Each host's 512 reads were taken over 1,023 cycles, one every
       two cycles, which is the rate at which the port took them, so the
       entries of a host expire over about two scan periods and not one.
       All 2,048 Completer Aborts were offered by their deadline, none held by
       a busy port, although the ports offered aborts in up to 256
       consecutive cycles.
   * - ``partition_popped_down``
     - pass. An ingress partition change waits until the store is empty. The
       fill on the reset partition took 113 writes (64 in die B's egress ring,
       48 in die A's ingress ring and one offered at die B's port). In both
       rounds the store took the new partition during the link-down with
       ``a_release_used`` and ``a_apply_empty`` silent, the P credits after
       link-up were 40/128 and then 24/160, the ingress credits came home,
       and the fills took 97 and 89 writes (32 and 24 in die A's ingress
       ring). The random traffic of host 2 that ends the test passed. Before
       the test wrote the Cpl ring's reset value (48 headers, 192 slots) whole,
       its DATA field was cut off, the ingress advertised 0 Cpl data credits,
       which the controller reads as infinite, and the first CplD overran the
       empty ring (``a_write_space``).
   * - ``credit_popped_held``, ``credit_ring_refused``
     - not run. They were written with the held link-down and ring check
       changes, and their top-level build did not finish in the time of the
       change, so neither their failure on the sources before it nor their
       pass after it has been seen.

Far-host loss tests
-------------------

These tests are listed in ``dv/tests/cases/top_tests_farnp.txt``. Die A host 2
sends requests that fail an ingress check and requests with data while die B
host 2 goes through 20 hot resets. The other hosts of both dies carry random
traffic, and die B host 2 sends requests of its own. Twice in every round the
controller model of die A host 2 queues a 512-byte write that pauses for 400
cycles after its first, second or third beat, a request with data behind it,
and 24 requests without data. Of those 24, six are 4-byte reads and the others
fail a check (MRdLk, IO and configuration reads of 2 DW, a 128-byte read
crossing 4 KB, an IOWr of 2 DW and a FetchAdd of 12 bytes). The request with
data is an IOWr, CfgWr0, CfgWr1, FetchAdd, Swap or CAS, and in every third
pattern the failing IOWr or FetchAdd.

A monitor on die A host 2's ports records, for every request the test
watches, the cycle its header was taken, the completion that ends it, and
whether it was outstanding when die A's ``host_far_link_up`` fell. It pairs
data beats with headers by order, so it knows which requests with data still
owed their last beat at that fall. The checks are the same in both tests:

* ``host_far_link_up`` of die A host 2 falls exactly once per hot reset.
* Every watched request ends with exactly one completion.
* A request that passes the checks gets a successful completion, or a
  Completer Abort if it was outstanding at a loss. It must get a Completer
  Abort if its data beat was owed at the loss.
* A request that fails a check gets a UR, or a Completer Abort if it was
  outstanding at a loss.
* MALFORMED_COUNT and UNSUPPORTED_COUNT of die A host 2 must equal the failing
  requests of their kind answered with UR. After every round the ingress log
  must hold VALID, the MALFORMED or UNSUPPORTED bit and the header of the last
  request answered with UR.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``farnp_data_owed``
     - Die B host 2 enters hot reset 0 to 21 cycles, plus a fraction of a
       cycle, after die A takes the header of the first request with data of
       the round, so the loss falls in the pause in front of its beat. The
       good requests with data that owed their beat at the loss and got a
       Completer Abort, and the failing requests with data that owed their
       beat, must both be nonzero.
   * - ``farnp_malformed``
     - The first round measures the cycles from the hot reset to die A's
       fall, and every later round places the fall 2 to 38 cycles after the
       expected end of the pause, in the burst of failing requests. The
       failing requests that owed no beat at the loss and were answered with
       a Completer Abort must be nonzero.

Three further tests cover a request with data whose beat is still owed when
the drain timer of the far host loss ends. The controller model of die A host
2 queues a 512-byte write that pauses after its first, second or third beat
and one request with data behind it (in every third round the failing IOWr or
FetchAdd), and nothing after them, and the loss comes once the request's header
is taken. The drain timer is the reset DRAIN_TIME of 4,096 cycles. A request
whose last beat is not taken by 64 cycles after the timer, counted from die
A's fall of ``host_far_link_up``, owed its beat at the timer. It must get
exactly one Completer Abort, built as its UR would be (byte count from the
reference model), by those 64 cycles and before its beat. The beats of such
requests taken later must equal LATE_BEAT_COUNT, and the ingress credits of
the host, NP header credits included, must return to their initial values.
The abandon at the drain timer and LATE_BEAT_COUNT (host offset 0x08) are a
change of the far-host loss rules that is not in the specification of this
tree, so the three tests fail on its design.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``farnp_late_beat``
     - Six hot resets of die B host 2, the write paused for DRAIN_TIME plus
       1,500 cycles, so the request's beat comes long after the timer. The
       requests that owed their beat at the timer, and their late beats, must
       both be nonzero. Afterwards die A host 2 carries 100 TLPs each way
       without loss.
   * - ``farnp_beat_never``
     - Three hot resets of die B host 2 with the write paused for good. After
       the abort the credits must be back and LATE_BEAT_COUNT must read 0
       while the beat is still withheld. A hot reset of die A host 2 then
       ends the wait at the port. The requests answered with their beat never
       sent must be nonzero.
   * - ``farnp_far_core_reset``
     - Die B's completers hold their completions while die A sends 12 reads
       of 64 to 256 bytes on each host, and die A host 2 then queues the
       pattern with the write paused for DRAIN_TIME plus 6,000 cycles. A core
       reset of die B is a link reset for die A, which loses the far host of
       every host without a hot reset at any port. Every host of die A must
       get exactly as many Completer Aborts as it had requests outstanding at
       the reset, with the bytes still missing, and no request may be left
       without a completion. The requests outstanding and the requests that
       owed their beat at the timer must both be nonzero, and the ingress
       credits of every host of die A must return.

The far-host loss tests were run with seed 1 from the committed testbench on
the RTL of this tree, whose tracker decides a timeout within 256 cycles of the
window's start, by running the testbench binary directly. Seeds 2 and 3, which
are not in the list, also passed.

.. list-table:: Far-host loss results
   :header-rows: 1

   * - Test
     - Result
   * - ``farnp_data_owed``
     - pass. 20 losses, each 37 to 53 cycles after the hot reset and 38 to 63
       cycles after the request with data was taken, so every one fell in the
       pause. 14 good requests with data and 6 failing ones owed their beat,
       and all 20 got a Completer Abort. 625 malformed requests and 102 MRdLk
       got their UR, and the counters read the same. 35 s of wall time.
   * - ``farnp_malformed``
     - pass. The losses fell 415 to 454 cycles after the request with data was
       taken. 10 failing requests got a Completer Abort, 8 of them without an
       owed beat, and 2 good and 2 failing requests owed their beat and got
       one. 622 malformed requests and 101 MRdLk got their UR, and the
       counters read the same. 49 s of wall time.
   * - ``farnp_late_beat``
     - pass. Each of the six requests with data was taken 43 to 55 cycles
       before its far host loss and owed its beat at the drain timer, got one
       Completer Abort 4,102 cycles after the loss, and had its beat taken
       about 5,560 cycles after it. LATE_BEAT_COUNT read 6.
   * - ``farnp_beat_never``
     - pass. All three requests owed their beat at the timer and got one
       Completer Abort each, and the NP header credits of die A host 2 came
       home.
   * - ``farnp_far_core_reset``
     - pass. 49 requests of die A were outstanding at die B's core reset (12
       reads per host and the IOWr of host 2), and each got one Completer
       Abort. The IOWr owed its beat at the drain timer and LATE_BEAT_COUNT
       read 1.

These three results are from a ``make test`` run in a clean clone before
landing, on these sources less the last tracker checker and ingress partition
changes.

Alignment tests
---------------

These tests are listed in ``dv/tests/cases/top_tests_align.txt``. Each one
lands a host event on the cycle of a decision of the core clock, found from
the ports, the lanes and the APB port only, sweeps it over the cycles around
that decision, and counts the rounds that landed there. A probe on both dies
records the cycle of every port edge the tests need.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``align_partition``
     - Die A host 1 alternates between two ingress partitions, X (P 48/256,
       NP 16/64, Cpl 64/192) and Y (P 24/128, NP 32/64, Cpl 72/320), written
       and committed over APB while the host is up. Each round takes the
       host's link down, and die B's DOWN_ACK then re-initializes the host
       with the committed partition. While the link is down the initial
       credits follow the partition the ingress store holds, so the cycle in
       which they change marks the take. The first round measures that cycle
       from DOWN_ACK on die B's lanes (15 cycles), and 16 rounds then raise
       the link 4 cycles before to 3 cycles after it. The initial credits
       may change up to the second cycle of link-up and not later, and must
       be those of the new partition if they changed and of the old one if
       not. A partition left at link-up must be taken at the next
       link-down. After every link-up the credits must come home, and with
       die B's port stopped die A must take exactly as many 64-byte writes
       as die B's egress P ring and die A's ingress P ring hold, and as
       many 4-byte reads as die B's egress NP ring (32 headers) and die A's
       ingress NP ring hold, plus one offered at die B. Because X has the
       larger P ring and Y the larger NP ring, credits of either partition
       over a store of the other overrun one of the two fills. 30 random
       TLPs each way follow every round. Rounds with the credits changed 1
       cycle after to 3 cycles before link-up, and rounds with the
       partition left at a link-up within 4 cycles of the change, must both
       be nonzero.
   * - ``align_np_grant``
     - Die A host 2 sends one NP at a time (64-byte reads at DW 0 and DW 1,
       a 1 KB read, a CfgRd0) and its link goes down 2 to 40 cycles after
       the port took the header. An NP that was granted shows as a segment
       on die A's lanes, and the first offset from which every NP went out
       marks the grant. Fifteen more rounds land on the offset before it
       and the four from it. The reads die A can send with die B's
       completions held are measured before and after, 300 of 64 bytes and
       520 of 4 bytes, and must meet the capacity rule of the interface
       specification exactly (176, and 512 for the tracker), with none
       refused. TIMEOUT_COUNT, LATE_CPL_COUNT, STRAY_CPL_COUNT,
       UNSUPPORTED_COUNT and MALFORMED_COUNT of die A host 2 are cleared
       before the capacity runs and must then equal the reference model's
       counts. Each of the four offsets 0 to 3 after the grant must be hit.
   * - ``align_egress_cut``
     - Die B host 3's port is held while die A sends six 512-byte writes
       and die B's two 256-byte reads are answered, so TLPs with data wait
       in die B's egress. The port is then released to take every beat,
       and die B host 3 goes into hot reset 0 to 47 cycles later, one round
       per cycle, while die A host 0 streams 512-byte writes to die B that
       must all arrive. A header is offered at the port when the egress has
       picked its TLP, and the resets 1, 2, 3 and 4 cycles after such an
       offer, and those with a TLP open at the port, must be nonzero. Eight
       quiesces of host 3 follow, started from either die while die B's
       port takes 20% of the beats of 512-byte writes and the other three
       hosts stream 512-byte writes to die B. No TLP may end with
       discontinue or be lost, and the quiesces started with a TLP of host 3
       open at die B and those ended with another host's TLP open there
       must be nonzero. Before the resets and after the quiesces the write
       fill with die B's port stopped must take exactly die B's egress P
       ring and die A's ingress P ring (113 writes), and die B must send
       exactly the 176 reads of 64 bytes that its egress Cpl ring allows.

The alignment tests were run with seed 1 through ``dv/run_tests.sh`` on the RTL
of this tree, together with ``smoke``, ``host_up_bounce``,
``partition_popped_down``, ``credit_popped_held`` and ``quiesce_partition``.
``hot_reset``, ``reset_core``, ``np_2048``, ``partition_old_credits``,
``credit_ring_refused``, ``model_ring_write_hot_reset``,
``model_cpl_at_host_down``, ``cpl_drop_host_down``, ``cut_hot_reset_receiver``,
``ur_at_reinit``, ``quiesce_not_up`` and ``quiesce_cross_drained`` were run
from the same binary with seed 1. All of them passed with the controller model
reading its ingress credits in the second cycle of link-up. The other
top-level tests were not run with that model. The three alignment tests also
passed, with the same counts, on the RTL in which the ingress store applies a
partition from a register one cycle after the ingress chose it, built from a
copy of that RTL with this testbench. The tracker and egress changes of that
step were not in it.

.. list-table:: Alignment results
   :header-rows: 1

   * - Test
     - Result
   * - ``align_partition``
     - pass. The initial credits changed 15 cycles after DOWN_ACK was seen
       on die B's lanes, give or take one cycle. Ten rounds took the new
       partition, with the credits changed 1 cycle after link-up in 2, in
       the cycle of link-up in 2, and 1 and 2 cycles before it in 4 and 2.
       Six rounds, with link-up 2 to 4 cycles before the change, kept the
       old partition and took the new one at the next link-down. Every
       fill took what the advertised rings hold (113 or 89 writes, 65 or 49
       reads). Before the controller model read its credits in the second
       cycle of link-up, the round with the change 1 cycle after link-up
       failed: the model held the old partition's credits and overran the
       NP ring (``a_commit_space``). 447 s of wall time.
   * - ``align_np_grant``
     - pass. The NP went out from a link-down 5 cycles after its header
       and not before, in every round. Each of the offsets 5 to 8 was hit
       3 times. Die A sent 176 reads of 64 bytes before and after the
       link-downs and 512 reads of 4 bytes after them, as the capacity rule
       gives, none refused, and all five counters read 0. 105 s.
   * - ``align_egress_cut``
     - pass. Of 48 resets, 4, 5, 2 and 2 came 1, 2, 3 and 4 cycles after
       a header with data was offered, and 44 with a TLP open at the port.
       Seven of the eight quiesces started with a TLP of host 3 open at die
       B, all eight ended with another host's TLP open there, and no TLP
       was cut. The fills took 113 writes and 176 reads before and after.
       198 s.

Repair tests
------------

These tests are listed in ``dv/tests/cases/top_tests_repair.txt``. Each one
sets up a case in which the adapter broke a rule of the specification. Each
failed on the design before its repair except ``host_up_far_reset``, whose
first sweeps did not hit the case there, and its finer sweep and the stalled
training sweep of ``host_down_training`` were run only on the repaired
design. The controller model has three
switches for them, all off in other tests: a link-down alone resets it as a
hot reset does, it keeps presenting queued completions after
``host_far_link_up`` falls until ``host_far_hot_reset`` rises, and it keeps
completions behind the posted writes queued before them.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``host_down_short``
     - Die A host 1 has a read held at die B's controller and goes down for one
       cycle, first by host_link_up low and then by host_hot_reset high, then
       die B host 2 likewise. Each down must give HOST_DOWN, DOWN_ACK and a
       pulse of the far host_far_hot_reset, both dies must read HOST_STATE UP
       with TUNNEL_UP again, and no completion may be offered at the port from
       the first down cycle until 3,000 cycles after the tunnel is back. 100
       random TLPs each way close each round.
   * - ``host_down_two``
     - As host_down_short with downs of two cycles.
   * - ``host_down_training``
     - Die A host 2 goes down while a held receive reset stalls the training,
       and the link must still be down when it goes down. Fourteen rounds
       hold the host down 324 cycles with the receiver released after the
       return or 160 to 640 cycles before it. Six rounds release it at the
       down and bring the host back 0 to 150 cycles after LINK_UP reads 1,
       and six more hold the host down for the shortest training time seen,
       from 40 cycles less to 4 cycles more. Each round logs whether
       LINK_UP first read 1 more than 8 cycles before the host's return,
       within 8 cycles of it, or later, and every ordering must be reached.
       After each round both dies must read HOST_STATE UP with TUNNEL_UP and
       have host_far_link_up high, and 40 writes each way must all arrive. A
       last round puts die A host 1 down while die B's core is in reset. No
       completion of a read made before a down may be offered after it, and
       every tunnel comes back.
   * - ``host_down_far_drain``
     - Die A host 0 has a read held at die B. Die B's host 0 hot-resets, and
       die A's host 0 hot-resets for 39 cycles starting 0 to 35 cycles after
       die B's HOST_DOWN is seen on the lanes. Nothing of the old requests may
       be offered at die A's port after its reset.
   * - ``crossed_down``
     - Host h of both dies goes down with offsets swept over 20 cycles, so that
       one offset makes the far HOST_DOWN arrive in the cycle the near one is
       taken. Both come back 100 to 150 cycles later, and 150 writes each way
       must all arrive.
   * - ``host_up_link_reset``
     - Die B's core is reset and, while the link is down, die A host 1 goes
       down and comes back. After the link returns both dies must read the same
       HOST_STATE for every host and carry traffic.
   * - ``host_up_far_reset``
     - Die A host 0 goes down and, 34 to 160 cycles later, die A's core is
       reset. Both dies must come back to the same HOST_STATE and carry
       traffic.
   * - ``far_loss_cpl``
     - Die B's controller holds four reads of die A host h and presents their
       completions while die B drains for die A's host down, until
       host_far_hot_reset rises. Then 24 new reads reuse tracker entries. No
       completion of an abandoned read may reach a later read.
   * - ``np_window_end``
     - Die A host 1 goes down 24 times while die B's controller presents
       three reads in die B's loss window, the first 0 to 23 cycles after
       host_far_link_up falls. Reads must be taken before the drain's last
       cycle, in it and with host_far_hot_reset high. Every read must end with
       its Completer Abort before the reset rises or be ended by the reset,
       and no completion may reach die B host 1 while the reset is high.
   * - ``local_cpl_held_writes``
     - Die A host h gives 2 P header credits and then none for 3,000 cycles
       while four writes of die B arrive. A read that the far function never
       answers (test time base) and a read across a 4 KB boundary must get
       their Completer Abort and UR within the completion deadline, with the
       idle-port condition checked. Also on lbn_d2d_minimal.
   * - ``mgmt_retrain_write``
     - A remote write to offset 0x740 with a receive-domain reset of 5 to 35
       cycles, 0 to 12 cycles after the request is on the lanes. No PSLVERR
       unless the specification's conditions hold, the far register must hold
       the value exactly once, and no late copy may overwrite a later local
       write.
   * - ``unused_dw``
     - Writes whose last ingress beat carries nonzero DWs past the Length. The
       far port must see zero in the unused bytes of the last beat.
   * - ``ing_log_poisoned``
     - ING_LOG_INFO and ING_LOG_HDR0 to 3 after one poisoned write on a die
       fresh from reset. Also on lbn_d2d_minimal.
   * - ``trk_log_header``
     - TRK_LOG_INFO and TRK_LOG_HDR after each of two stray completions. Each
       must show its own header.
   * - ``rx_replay_count``
     - RX_REPLAY_COUNT of die A against the NAK events of die B counted on its
       lanes.
   * - ``quiesce_held_cpl``
     - Host 0 of die B has two reads held by die A's controller, whose P data
       credits are all returned. QUIESCE is written on die A, die B's
       controller (two P header credits) stops returning credits, and die A's
       controller queues 24 writes of 512 bytes with the completions behind
       them, keeping PCIe order. From the credits given at die A's port and
       the headers taken there, the controller must be seen stalled on P data
       credits with writes left and no completion sent, in a cycle where die
       A reads HOST_STATE QUIESCE. Die B returns its credits after 300 such
       cycles. The quiesce must finish within 20,000 cycles with both dies
       reading UP, and die B must receive every write and completion once,
       in an order that PCIe allows. Also on lbn_d2d_minimal.

On the sources before the far-loss repair, the tests above except
``far_loss_cpl`` and ``np_window_end``, and ``train_words``, were also run
with the plusargs of their list lines on seeds 2, 3 and 4 in the default build
and on seeds 1 and 2 in ``lbn_d2d_minimal``, and all 75 cases passed. These
seeds have not been run again after that repair. In ``crossed_down``,
``mgmt_retrain_write``, ``local_cpl_held_writes``, ``unused_dw``,
``ing_log_poisoned``, ``trk_log_header`` and ``rx_replay_count`` the seed
changes the header fields and payloads of the TLPs but not their sizes or
timing, and these tests printed the same counts on every seed. Each case was
run on the runner's binaries (``build/lbn_top_tb@lbn_d2d_minimal/sim`` for the
minimal build) with::

   build/lbn_top_tb/sim +verilator+rand+reset+2 +verilator+seed+7 \
     +test=<test> +seed=<seed> [plusargs]

The host state checker (``lbn_host_state_chk``) follows a local down in every
state of the host. It keeps, from the CTRL messages, the window in which the
far die may take the host for up. The window runs from the load of HOST_UP
until the die sends HOST_DOWN or DOWN_ACK, receives a flagged DOWN_ACK or
declares the far host lost, which the checker recognizes as a ``far_lost``
pulse that no received HOST_DOWN, flagged DOWN_ACK or link reset explains.
Every cycle of local down inside the window records an owed HOST_DOWN. A down
in the cycle that ends the window is not required to be recorded, and a down
is judged one cycle after it, when a declared loss has become visible. The
checker takes an exchange as crossed when HOST_DOWN is sent while a received
HOST_DOWN is unanswered, or received while the die's own has no DOWN_ACK yet,
including both in one cycle.

.. list-table:: Host-down assertions of the host state checker
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_no_host_up_while_open``
     - No HOST_UP is loaded while HOST_DOWN is owed or its DOWN_ACK is
       awaited, or in the cycle after a local down.
   * - ``a_down_ahead_of_ack``
     - No DOWN_ACK is loaded while HOST_DOWN is owed.
   * - ``a_not_up_while_open``
     - ``up`` and ``up_armed`` stay low from a recorded down until HOST_DOWN
       has been sent and a DOWN_ACK without the flag has been received.
   * - ``a_flush_until_up``
     - ``egr_flush`` holds from a down of a host that was up or draining or
       had sent HOST_UP until the host is UP again, also across a link reset.
   * - ``a_mute_after_down``
     - ``credit_mute`` holds from HOST_DOWN sent until the ``reinit`` that
       follows its DOWN_ACK.
   * - ``a_mute_while_down``
     - ``credit_mute`` is never set while the host is up.
   * - ``a_crossed_ack_sent_epoch``, ``a_crossed_ack_rcvd_epoch``
     - In a crossed exchange the DOWN_ACK sent and the DOWN_ACK received
       carry epoch 0.
   * - ``a_crossed_epoch``
     - After a crossed exchange the host stays in epoch 0 until it is up
       again or another exchange starts.

In a coverage run of ``lbn_host_state_tb`` the checker's cover points
``c_down_in_down``, ``c_down_far_drain``, ``c_down_far_ack``,
``c_down_training`` and ``c_crossed_down`` were hit 1, 3, 2, 3 and 18 times.
The unit case ``down_after_up_sent`` reaches the first. Die 1's host stays in
hot reset after its exchange, and die 0's host goes down for one cycle in DOWN
with HOST_UP sent while another host's HOST_DOWN holds the output register.
It must then send exactly one HOST_DOWN and receive one DOWN_ACK before both
dies rejoin.

Every new assertion was shown to fire on a planted fault. One copy of the tree
has the host state manager from before the local down became an event, with
``stop_posted_credits`` tied low because that file predates the field. A
second copy has the current manager with the credit mute again ended by a
``reinit`` while HOST_DOWN is owed. The unit cases were run one at a time with
a raised error limit.

.. list-table:: Host-down assertions on the planted faults, ``lbn_host_state_tb``
   :header-rows: 1

   * - Case
     - New assertions that fired
   * - ``short_down_hot_1``, ``short_down_hot_2``, ``short_down_link_1``,
       ``short_down_link_2``, ``down_link_down``
     - ``a_not_up_while_open``, ``a_flush_until_up``, case fails
   * - ``down_link_reset``
     - ``a_not_up_while_open``, ``a_flush_until_up``, case fails
   * - ``down_in_link_drain``
     - ``a_flush_until_up``, case fails
   * - ``down_in_far_drain_0``, ``down_in_far_drain_1``,
       ``down_in_far_drain_20``, ``down_at_ack_waiting``
     - ``a_down_ahead_of_ack``, ``a_no_host_up_while_open``,
       ``a_not_up_while_open``, ``a_flush_until_up``, case fails
   * - ``down_at_ack_loaded``
     - ``a_no_host_up_while_open``, ``a_not_up_while_open``,
       ``a_flush_until_up``, case fails. With the early end of the mute,
       ``a_mute_after_down``
   * - ``crossed_same_cycle``
     - ``a_crossed_ack_sent_epoch``, ``a_crossed_ack_rcvd_epoch``,
       ``a_crossed_epoch``, ``a_flush_until_up``, case fails
   * - ``crossed_loaded``
     - ``a_crossed_ack_sent_epoch``, ``a_crossed_ack_rcvd_epoch``, case
       fails
   * - ``down_after_up_sent``
     - ``a_not_up_while_open``, ``a_flush_until_up``, case fails
   * - ``hot_reset``, ``crossed_down``, ``crossed_taken_first``,
       ``reset_after_reinit``, ``crossed_unequal``
     - ``a_flush_until_up``, case passes

The same tests ran at the top level (seed 1) on a build of the first copy.
The error limit was raised there as well, so a test that fails ran on until
its own error limit or that of the simulator.

.. list-table:: Host-down assertions on the earlier host state manager, top level
   :header-rows: 1

   * - Test
     - New assertions that fired
     - Result
   * - ``host_down_short``
     - ``a_not_up_while_open``, ``a_flush_until_up``
     - fail, a completion of an old read offered at die A
   * - ``host_down_two``
     - ``a_not_up_while_open``, ``a_flush_until_up``
     - fail, no HOST_DOWN sent for a two-cycle hot reset
   * - ``host_down_training``
     - ``a_flush_until_up``
     - fail, a completion of an old read offered at die A
   * - ``host_down_far_drain``
     - ``a_down_ahead_of_ack``, ``a_no_host_up_while_open``,
       ``a_not_up_while_open``, ``a_flush_until_up``,
       ``a_crossed_ack_sent_epoch``, ``a_crossed_ack_rcvd_epoch``,
       ``a_crossed_epoch``
     - fail, error limit
   * - ``crossed_down``
     - ``a_crossed_ack_sent_epoch``, ``a_crossed_ack_rcvd_epoch``,
       ``a_crossed_epoch``, ``a_flush_until_up``
     - fail, a write of die B never received
   * - ``host_up_link_reset``, ``hot_reset``, ``perf_hot_reset``,
       ``perf_hot_reset_two``, ``epoch_down_ack``, ``quiesce_partition``
     - ``a_flush_until_up``
     - pass
   * - ``host_up_far_reset``, ``quiesce_held_cpl``,
       ``model_second_quiesce``, ``smoke``
     - none
     - pass
   * - ``quiesce_cross_count``
     - none
     - fail, because that file's quiesce has no answer round

On the current RTL ``lbn_host_state_tb`` passes, and so do these 16 tests and
``quiesce_quarantined``, ``cpl_drop_host_down``, ``model_cpl_at_host_down``,
``host_up_bounce``, ``cpl_at_far_loss``, ``farnp_far_core_reset``,
``perf_hot_reset_die_b``, ``core_reset_after_hot_reset``,
``model_reset_after_reinit``, ``cut_hot_reset_receiver``,
``quiesce_not_up``, ``np_far_flush``, ``quiesce_stopped_crc``,
``quiesce_cross_drained`` and ``model_ring_write_hot_reset`` (seed 1), with no
assertion firing.

Loss window tests
-----------------

These tests are listed in ``dv/tests/cases/top_tests_farloss.txt``. Die B's
controller offers a write or an NP (MRd or FetchAdd) in every cycle it can,
from before a far host loss of host h until ``host_far_link_up`` rises again,
each with a 64-bit address that carries a sequence number. A monitor records
the phase of the window in which each header was first offered: the first two
cycles, the drain, ``host_far_hot_reset`` high before DOWN_ACK, after
DOWN_ACK, after a local down and the last 16 cycles. No TLP offered in the
window may reach die A's port and every one must be taken. An NP taken before
the last cycle of the drain, before the drain timer ends and with the local
host up since the loss must get exactly one Completer Abort before
``host_far_hot_reset`` rises, and every later NP of the window must get none.
Each phase that a test needs must see a write and an NP (the first cycles one
TLP), the ingress credits must be back once idle, and strict random traffic
follows every window. ``farloss_phases`` loses the far host by hot reset and
by link-down for 300 to 2,500 cycles, ``farloss_core_reset`` by a core reset
of die A, ``farloss_local_down`` adds a hot reset of die B's host in the drain
or a link-down of it after DOWN_ACK, and ``farloss_cpl_full`` holds die B's
egress Cpl credits (4 headers) from before the loss until 300 or 1,500 cycles
into the window. In ``farloss_cpl_reuse`` die B's controller offers the
completions of die A's held reads (12 to 3,000 bytes, split at 128 or 256
bytes) in five groups across the window with a completer ID that no other TLP
uses, and the new reads of die A reuse the old tags. None of those
completions may reach die A, and die A's STRAY_CPL_COUNT and LATE_CPL_COUNT
must not change. All five fail on a design that closes the port in the
window, because the first TLP offered there is forwarded after the
re-initialization.

Host storm test
---------------

``host_storm`` is listed in ``dv/tests/cases/top_tests_storm.txt``. Every host
of both dies carries random two-way traffic of every class, with split
completions, for 30,000 cycles while events start every 1 to 600 cycles and
overlap: downs of one host for 1, 2 or 3 to 400 cycles by link-down, hot reset
or both, crossed downs of one host on both dies within 6 cycles, QUIESCE
writes, core resets of one die, ``rst_tx_n`` or ``rst_rx_n`` of one die alone,
remote window accesses, and controllers that hold their egress credits for 100
to 2,500 cycles. The seed draws the events, their times and the weight of each
kind. The controller model resets on a link-down, and every host runs the test
time base with a completion timeout of 1,264 units. The scoreboard also
rejects every completion of a request taken before the requester's last down
or core reset. Losses of a host are allowed from its first event until its
tunnel has stayed up for 3,000 cycles after its last one, so a transmit or
receive reset outside such a window must lose nothing, and a remote access may
end with PSLVERR only within two training times of a reset. After the last
event every host on both dies must read HOST_STATE UP with TUNNEL_UP and
``host_far_link_up`` high within two drain times, the longest test-mode
timeout and two training attempts (37,420 cycles), and then 40 random TLPs
each way on every host must all arrive. ``+storm_cycles``, ``+storm_events``
and ``+storm_kinds`` (a hexadecimal mask of the event kinds in their order
above) shorten the storm to reduce a failing case. Every listed seed fails on
the design, because a down that cuts a TLP with data at the ingress port
corrupts the ingress of that host after the rejoin, and is listed as a known
failure. ``+storm_whole_tlps`` makes each down wait until the port has
finished the TLPs it started, which keeps a run clear of that fault.

Training word tests
-------------------

A training word monitor on the transmit lanes of each die finds every ordered
set by marker A and marker B two words later on the same lane. Sets that
overlap a sample with the die's ``rst_tx_n`` low are counted apart and not
checked. Each set is checked as follows:

* all 17 lanes carry it in the same word clock with their valid high,
* word 3 is the complement of word 1 on every lane,
* the info word has the tag 0x0789, the lane's own number and the same other
  fields as on lane 0,
* the first set after a transmit domain reset and the set after a
  ``TS_SOD`` set are ``TS_HUNT``,
* the state never goes back other than to ``TS_HUNT``, and ``valid`` is set
  in every state after ``TS_HUNT``.

``fresh`` is judged against the sending die's core. The test reads
LINK_STATUS of each die every few cycles and passes LINK_UP to the monitor,
and the monitor sees the core reset. A set is expected to carry ``fresh`` 1
when it starts at least 16 word clocks before the last read of LINK_UP 0 since
the core reset, and ``fresh`` 0 when it starts at least 16 word clocks after
the first read of LINK_UP 1. The specification gives no latency from the core
to the lanes, so sets between the two are not judged. The same margin applies
after a core reset of a die whose link had been up. The monitor prints its
counts at the end of the test.

The test is listed in ``dv/tests/cases/top_tests_train.txt``, once in the
default build and once without lane repair.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``train_words``
     - Power-up and first bring-up of both dies, random traffic, then under
       traffic a pulse of die A's ``rst_tx_n``, a LINK_CTRL.RETRAIN of die
       A, a pulse of die B's ``rst_rx_n`` and, with lane repair, lane 5
       toward die B stuck at 0, after which die B must use the spare for
       lane 5. After every event both dies must be up again and the
       scoreboard must have seen every TLP once and in order. No bring-up
       may add to LANE_ERR0 to LANE_ERR16 of either die, apart from lane 5
       of die B after the stuck lane. The counts start from 0 at power-up.
       After the other events they are taken once both dies send
       ``TS_HUNT`` again, because a die that joins from the far training
       words counts spare parity errors on them until its own receiver is
       told to train. Each die must have sets judged as ``fresh`` 1 and as
       ``fresh`` 0, and at least one ``TS_SOD`` set for every link-up.

Cut-through tests
-----------------

These tests cover the cut-through data path and are listed in
``dv/tests/cases/top_tests_cut.txt``. Each must see its event in a nonzero
count. A long pause is 12,000 cycles and a short one 300.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``cut_pause_long``
     - 256-byte writes from die A hosts 1 to 3 at full rate with a 200 ns
       round trip, alone and then while host 0 pauses a 512-byte write after
       two beats for a long pause. The paused write must arrive whole. Hosts 1
       to 3 lose, duplicate and reorder nothing, keep 95% of their rate and
       their mean latency rises by at most 10% and 4 cycles.
   * - ``cut_hot_reset_sender``, ``cut_hot_reset_receiver``
     - Die A host 1 pauses a 512-byte write after three beats while the other
       hosts write both ways. Once die B host 1 has taken its header and some
       data, die A host 1 (sender) or die B host 1 (receiver) goes through a
       hot reset. For the sender, die B host 1 must see the write ended with
       discontinue. For the receiver, die B host 1 must have held a partly
       delivered write at its port when the reset came. Host 1 then rejoins
       and carries random traffic without loss.
   * - ``cut_core_reset_sender``, ``cut_core_reset_receiver``
     - As above with random traffic on the other hosts, and a core reset of
       die A or die B while the write is partly delivered at die B host 1.
       After a reset of die A, die B host 1 must see the write ended with
       discontinue, and after a reset of die B it must have held a partly
       delivered write at its port. Every tunnel returns and random traffic then passes
       without loss.
   * - ``cut_split_crc``
     - Die A host 0 sends 512-byte writes that pause after one to four beats
       while hosts 1 to 3 write at full rate. Four flits that carry a
       continuation segment are corrupted on the lanes toward die B. Die B
       must count the CRC errors, die A a replay, and nothing may be lost.
   * - ``cut_discontinue``
     - Die A host 2 discontinues 12 writes of 512 bytes after three beats
       (with a pause after the first), writes and a MsgD on their natural
       last beat, and an IOWr, a CfgWr0, a FetchAdd and a CAS on their only
       beat, between good requests. Die B host 2 discontinues the completion
       of a 256-byte read after four beats. Nothing abandoned may be
       delivered, the read gets exactly one Completer Abort, MALFORMED_COUNT
       and UNSUPPORTED_COUNT stay 0, and the P and Cpl ingress credits and NP
       data credits return to their initial values.
   * - ``cut_cpl_nullify``, ``cut_cpl_nullify_split``
     - Four reads from die A host 3, each answered by die B host 3 with a
       discontinued completion: a single 256-byte completion ended after six
       beats, or the fourth of eight 64-byte completions. Each read must end
       with exactly one Completer Abort and nothing after it.
       LATE_CPL_COUNT must read 16 for the split reads and 0 otherwise,
       STRAY_CPL_COUNT 0.
   * - ``cut_cpl_timeout_partial``
     - Die A host 2 has a timeout of 11 units. Three 512-byte reads, one at a
       time, are answered after 1,500 cycles by one completion whose data
       pauses after two beats for a long pause. Each completion must be ended
       with discontinue at die A after the request's earliest timeout and be
       followed by one Completer Abort by the deadline. TIMEOUT_COUNT must
       read 3 and LATE_CPL_COUNT 0.
   * - ``cut_cpl_behind_paused``
     - Die B host 2 has a timeout of 11 units. In each of four rounds die A
       host 2 pauses a 512-byte write after two beats for 9,000 cycles, and
       die B host 2 sends one request (CfgWr0, IOWr, a 4-byte read, a 64-byte
       read) whose answer lands behind the paused write at die B. The answers
       without data must enter die A during the pause. Each request must end
       with exactly one Completer Abort by its deadline and nothing after it,
       the write must arrive whole and TIMEOUT_COUNT must read 4.
       LATE_CPL_COUNT must lie between 4 and the number of completions that
       die A host 2 returns for the four requests. The controller model splits
       a read at every 64-byte boundary, so the 64-byte read may take two
       completions, and each one that arrives after the timeout counts.
   * - ``cut_abort_behind_paused``, ``cut_abort_behind_whole``
     - Die A host 1 has a timeout of 11 units. A 64-byte read that die B
       host 1 never answers is taken first, and 3,000 cycles later a 512-byte
       read that die B answers with two 256-byte completions. In
       ``cut_abort_behind_paused`` the first completion pauses after one beat
       for 4,200 cycles, so its data is held at die A from before the
       unanswered read times out until after that read's bound, and still
       ends before the answered read's own timeout. In
       ``cut_abort_behind_whole`` nothing pauses. The Completer Abort of the
       unanswered read must be offered at die A host 1 within 6,144 cycles
       (512 x (T + 1)) of its header handshake, with the port idle in the last
       192 cycles before that bound, and the answered read must receive all
       512 bytes with no completion cut. TIMEOUT_COUNT must read 1 and
       LATE_CPL_COUNT 0. The test prints the cycle of the abort and the bound.
   * - ``cut_last_credits``
     - Die B host 1 takes nothing while die A host 1 sends 400 writes of 4 to
       64 bytes back to back. Die A host 1 may take at most the writes that
       fit die B's egress P ring and its own ingress P ring, plus one write
       offered at the stopped port. The ring is then drained at 4% while 300
       more writes follow. Die A host 3 then sends 300 reads of 64 bytes while
       die B host 3 holds its completions, and exactly the number of reads
       given by the capacity rule may reach die B. The completions are then
       released while die A host 3 takes 4% of them and 300 more reads
       follow. Everything must arrive whole and in order.
   * - ``cut_malformed``
     - Three rounds from die A host 1 of a 256-byte write with three beats
       after a pause, a 64-byte write with three beats, a 512-byte write with
       20 beats after a pause, a 96-byte MsgD with one beat, and an IOWr and
       a CfgWr0 with two beats. MALFORMED_COUNT must read 18, the six NPs get
       a UR each, no bad P is delivered, and the credits return.
   * - ``perf_cut``
     - Throughput of 256-byte writes from the four hosts of die A with 3 DW
       and then 4 DW headers and a 200 ns round trip, where every fourth write
       of hosts 0 and 1 pauses 40 cycles after two beats. Each must reach
       205 Gb/s. Then idle-link latency at zero delay of every TLP type, with
       writes, MsgD, reads and their single completions of every size from
       4 to 64 bytes in DW steps and from 80 to 512 bytes in 16-byte steps.
       Every type and size must take at most 48 cycles.

``perf_cut`` holds the latency check over every type and size, and ``make
perf`` runs it with ``perf``.

``cut_abort_behind_paused`` and ``cut_abort_behind_whole`` were run with seed
1 (the test runner with ``TESTS`` naming both). Both pass. In each the abort is
offered 5,769 cycles after the read's header handshake, against the bound of
6,144, so the pause no longer delays it. The paused read receives its 512
bytes whole, with no completion cut, and TIMEOUT_COUNT reads 1 and
LATE_CPL_COUNT 0. On the sources before the pick change,
``cut_abort_behind_paused`` failed with the abort at 7,297 cycles, 12 cycles
before the last data beat of the paused read.

On the cut-through RTL, in the run of ``make test`` before landing (seed 1),
every cut-through test passed except ``cut_cpl_behind_paused``. Its bound on
LATE_CPL_COUNT assumed one completion per request, while the 64-byte read of
that seed starts 16 bytes into its block and is answered by two completions,
so the register read 5 for five late completions. With the bound corrected and
the deframer changes to the abort of a cut completion and to host losses,
every cut-through test passes with seed 1 (the test runner with
``TESTS='^top_cut_|^top_perf_cut_1$'``). ``perf_cut`` measures 224.7 Gb/s
(3 DW) and 213.3 Gb/s (4 DW) with hosts 0 and 1 pausing, and 48 cycles worst
over 241 types and sizes, none above 48. The results below were taken earlier
on the store-and-forward RTL.

The cut-through tests were run once each with seed 1 on the store-and-forward
RTL, from a build of the testbench before three later changes (the partly
delivered TLP that a reset test waits for must now stay open for 200 cycles, a
port reset no longer queues a discontinued TLP again, and the controller model
drops what its egress takes during its own hot reset). The later build was not
finished, and ``cut_hot_reset_sender``, ``cut_core_reset_sender`` and
``cut_core_reset_receiver`` have not been run to their end.

.. list-table:: Cut-through results, store-and-forward RTL
   :header-rows: 1

   * - Test
     - Result
   * - ``cut_pause_long``
     - pass. Hosts 1 to 3 at 191.6 Gb/s alone and 196.6 Gb/s during the
       12,000-cycle pause, mean latency 348.4 and 346.2 cycles.
   * - ``cut_malformed``
     - pass. MALFORMED_COUNT 18, 6 UR completions.
   * - ``cut_discontinue``
     - fail. Writes and a MsgD discontinued on their natural last beat are
       delivered good, and the discontinued NPs reach die B and are answered.
   * - ``cut_cpl_nullify_split``
     - fail. The discontinued fourth completion is delivered good and the
       four after it follow.
   * - ``cut_cpl_nullify``
     - fail. The completion discontinued after six of its eight beats is
       dropped as malformed, and each read waits for its 10 ms timeout.
   * - ``cut_hot_reset_receiver``
     - fail. When die A host 1's paused write resumes after the rejoin, its
       remaining beats are paired with the headers of the next writes, which
       reach die B with the wrong payload. The build ran lacked the 200-cycle
       open check, so the hot reset hit a short write in flight.
   * - ``cut_cpl_timeout_partial``
     - fail. No completion is ended with discontinue, 3 Completer Aborts,
       TIMEOUT_COUNT 3 and LATE_CPL_COUNT 3.
   * - ``cut_split_crc``
     - fail. No flit carries a continuation segment.
   * - ``perf_cut``
     - fail on latency. With hosts 0 and 1 pausing, 225.3 Gb/s (3 DW) and
       213.3 Gb/s (4 DW). 85 of 241 types and sizes take more than 48 cycles,
       from 240 bytes for MWr32, 192 for MWr64, 160 for MsgD and 176 for
       CplD, up to 66 cycles at 512 bytes.

Reconfiguration tests
---------------------

The reconfiguration tests change the state of one host, the lanes or the
configuration while the other hosts carry traffic, and are listed in
``dv/tests/cases/top_tests_reconfig.txt``. They share the checks of every
top-level test. Two extra testbench hooks serve them. The flit monitor
publishes every flit with a good CRC, and the tests decode its segments
(CTRL type and flag, MGMT class and tag, the credit update fields of slot 0).
The PHY model can flip a bit of a word it has taken but not yet delivered, so
with a word delay of at least 8 a chosen flit arrives with a bad CRC. A flit is
chosen by its content (for example the first flit that carries a STOPPED for
host 2), and its replayed copies can be corrupted as well.

A quiesce counts as finished when both dies have sent a STOPPED with a clear
flag since it was started and both read HOST_STATE.STATE as UP. It must finish
within 50,000 cycles. A hot reset holds ``host_hot_reset`` high and
``host_link_up`` low for 300 cycles, and the tunnel must be up again on both
dies within 100,000 cycles. After every hot reset the host is checked again
with 150 to 300 requests per die and no loss allowed.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``perf_hot_reset``
     - 256-byte writes at full rate on all hosts of both dies with a 200 ns
       round trip. Host 1 mixes in 512-byte reads. Die A host 1 goes through
       hot reset. Each other host's payload rate in each direction is taken
       over 6,000 cycles of steady state and over the window from the hot
       reset to the tunnel being up again, which must be at least 95% of the
       steady rate. A ``THROUGHPUT`` line is printed per host and direction.
       The other hosts must lose, duplicate and reorder nothing.
   * - ``perf_hot_reset_die_b``
     - As ``perf_hot_reset`` with the hot reset on die B.
   * - ``perf_hot_reset_two``
     - As ``perf_hot_reset`` with hosts 1 and 2 of die A reset back to back.
       Hosts 0 and 3 are measured.
   * - ``quiesce_partition``
     - Hosts 0, 1 and 3 send writes at full rate, host 2 writes and reads.
       New ingress (P 24 headers, 128 slots) and egress (P 32 headers,
       128 slots) partitions for host 2 are committed, and host 2 is quiesced
       from die B and then from die A. Nothing may be lost and the ingress
       credit init values must not change while the host is up. After a hot
       reset of die B host 2, its P credit init values must equal the new
       partition.
   * - ``quiesce_cross_drained``
     - Writes at full rate on all hosts. Both dies quiesce host 2 in the same
       cycle, three times, so that writes granted before the quiesce cross the
       DRAINED messages. A crossing is a host 2 TLP of one die that is on the
       wire while a DRAINED for host 2 from the other die is on the wire,
       that is a TLP launched less than one wire delay before that DRAINED,
       or after it but before it arrived. The crossings are counted from the
       lanes and must be nonzero.
   * - ``quiesce_cross_count``
     - Hosts 0, 1 and 3 write at full rate both ways, with a word delay of
       100 (200 ns) each way. In each of three quiesces of host 2, started on
       both dies in the same cycle, host 2 of one die sends four 64-byte reads
       to the other die, whose function answers 800 cycles after it takes a
       read. The answering die therefore sends its DRAINED first and grants
       the completions after it, because completion credits keep flowing in
       a quiesce. When that DRAINED is seen on the lanes, the reading die's
       controller sends six 64-byte writes on P credits it was given before
       the quiesce. The dies swap roles every round. In every round the
       writes must cross the answering die's DRAINED (count as in
       ``quiesce_cross_drained``), at least one TLP must follow that DRAINED
       and the answering die's next STOPPED must be flagged, both dies must
       send DRAINED at least twice, and exactly six writes must arrive.
       Every STOPPED sent after a TLP that followed its die's DRAINED must be
       flagged. Host 2 is then checked again without losses.
   * - ``quiesce_stopped_crc``
     - As ``quiesce_cross_drained``, with the first flit that carries a
       STOPPED for host 2 corrupted twice in each direction in every round.
       The crossing count is printed but not checked.
   * - ``core_reset_after_hot_reset``
     - Die A host 1 goes through hot reset under random traffic and rejoins,
       then die B has a core reset in mid-traffic. Every tunnel must return
       and 100 requests per host then pass without loss.
   * - ``quiesce_quarantined``
     - Die B host 3 holds its completions. 20 reads from die A host 3 with a
       timeout of 11 units each end with one Completer Abort in the timeout
       window. Host 3 is then quiesced from die A while only these entries
       wait for their late completions. Die A must send a DOWN_ACK and no
       DRAINED, ``host_far_link_up`` must fall and rise on both dies within
       50,000 cycles, die B must raise ``host_far_hot_reset`` and both must
       read UP. After the completions are released, none may cross and
       LATE_CPL_COUNT must read 0, because die B's function was held in
       reset. 100 requests per die then pass without loss.
   * - ``model_ring_write_hot_reset``
     - First quiesce model counterexample. Die B host 0 has 2 P header credits
       and holds them, so 22 writes from die A host 0 wait in die B's egress
       ring. Die A host 0 goes through hot reset. After the rejoin die B host 0
       takes 10% of the offered beats while 600 writes arrive, so the ring
       fills to the size die B advertises. Nothing may be lost.
   * - ``model_second_quiesce``
     - Second counterexample. Die B host 0 takes 5% of the offered beats while
       die A host 0 writes. Both dies quiesce host 0, and die A starts a second
       quiesce as soon as it reads UP again. Both quiesces must finish.
   * - ``model_reset_after_reinit``
     - Third counterexample. Both dies quiesce host 0 with no traffic and a
       200 ns round trip. When die B sends its STOPPED, die A host 0 enters hot
       reset, before that STOPPED arrives. Host 0 must rejoin and carry
       traffic in both directions.
   * - ``model_update_during_reset``
     - Fourth counterexample, as above. Die A must send no credit update for
       host 0 from its HOST_DOWN until die B sends DOWN_ACK.
   * - ``model_cpl_at_host_down``
     - Fifth counterexample. Die A host 0 holds its egress credits and its
       completions, so die A's rings for host 0 fill with 300 reads' completions
       and die B's reads. A stray completion from die B host 0 queues behind
       them. Die B quiesces host 0 and die A host 0 enters hot reset. Host 0
       must rejoin.
   * - ``cpl_drop_host_down``
     - Die A host 0 sends 256-byte reads to die B host 0 with 2 completion
       header credits that it never returns, so die B's completions queue at
       die A. Die A host 0 then goes through hot reset without requests
       left to send. At the reset, die B must have taken more completions
       than die A delivered, no completion may reach die A host 0 from the
       end of its hot reset until 5,000 cycles after the tunnel is up, and
       die B host 0's Cpl ingress credits must return to their initial
       values. Host 0 is then checked again without losses.
   * - ``epoch_down_ack``
     - Twice, on die A and then on die B, host 1 is quiesced by both dies and
       then goes through hot reset under random traffic. The first STOPPED
       each way and the far die's DOWN_ACK are each corrupted on the wire
       twice. The far die must send a DOWN_ACK, and from the flit after it
       until the next quiesce every credit update for host 1 from either die
       must carry the epoch of that DOWN_ACK. Each die must send at least one
       such update.
   * - ``partition_old_credits``
     - A smaller ingress P partition for die B host 2 (24 headers, 128
       slots) is committed and both dies quiesce host 2. Die A host 2 then
       takes nothing while die B host 2 sends 200 64-byte writes, so die B's
       ingress ring fills on the credits of the old partition. More than 24
       P header credits must be in use at once, the advertised init values
       must not change while the host is up, and nothing may be lost. After
       a hot reset of die B host 2 the init values must equal the new
       partition.
   * - ``lane_spare_traffic``
     - Writes at full rate both ways. Lane 9 toward die A sticks at 1. The
       longest gap in delivery to die A must stay under 4,000 cycles,
       LINK_STATUS must show the spare for lane 9 and RETRAIN_COUNT must move.
       Nothing may be lost.
   * - ``lane_degrade_x8``
     - As ``lane_spare_traffic``, then lane 12 toward die A sticks at 0.
       LINK_STATUS must show x8 on the lower lanes, nothing may be lost, and
       the die B to A throughput at x8 is printed.
   * - ``sod_lost``
     - A retrain requested by die A under traffic both ways, and every word
       of die A's first start-of-data set afterwards changed on the wire. Die
       A must send a second set, die B's LINK_STATUS.LINK_UP must return
       within 8,192 cycles of the lost set, and nothing may be lost.
   * - ``retrain_once``
     - One write of LINK_CTRL.RETRAIN on die A under traffic. Die A's
       RETRAIN_COUNT must move by exactly 1.
   * - ``mgmt_retry_traffic``
     - ``mgmt_ctrl_mix`` remote accesses from both dies under full traffic,
       with six MGMT request flits toward die B and six MGMT response flits
       toward die A each corrupted twice, which holds them past the
       management retry timer. A retry must be seen on the lanes. A remote
       write of HOST_CTRL.QUIESCE for host 1, with its request flit corrupted
       twice, must make die B send exactly one QUIESCE.
   * - ``mgmt_retry_limit``
     - Every copy of the first MGMT response flit toward die A is corrupted.
       The remote read must end with PSLVERR after exactly 5 request attempts
       on the lanes and no earlier than five REPLAY_TIMER periods. A remote
       read then succeeds.
   * - ``retrain_far_once``
     - Three LINK_CTRL.RETRAIN writes, from die A, die B and die A, each with
       1,200 fresh writes per host queued both ways, which must still be
       sending 3,000 cycles after the write. Then eight writes on an idle
       link, alternately from die A and die B, with a wait before each write
       that grows by 3 cycles from one write to the next. For each write, RETRAIN_COUNT
       must move by exactly 1 on both dies and each die must send exactly
       one start-of-data set. The DATA and NOP flits of both dies with the
       retrain bit set, and the rising edges of that bit, are counted from
       the lanes, and no request may raise the bit twice.
   * - ``retrain_far_bit``
     - As ``retrain_far_once``, and at least one flit must carry the
       retrain bit. For each request FAR_RETRAIN_COUNT must move by 1 on the
       far die and stay on the requesting die.
   * - ``mgmt_link_down``
     - Die B held in core reset until die A's LINK_UP falls. A remote read
       from die A must end with PSLVERR within one REPLAY_TIMER period. After
       die B returns, a remote read succeeds.
   * - ``commit_drr``
     - 256-byte writes at full rate from the four hosts of die A with no
       added wire delay, so that far credits hold no host below its share.
       Shares are taken over 8,000 cycles with the reset
       quanta (25% each within 10%), then DRR_QUANTUM is set to 64, 64, 64
       and 48 and committed. COMMIT_STATUS.PENDING must clear within
       1,000 cycles and the shares must be 4/15, 4/15, 4/15 and 3/15, each
       within 10%.

The reconfiguration tests were run once each on seed 1 from one build with
the test runner's build options, on the RTL before the DOWN_ACK epoch and the
credit mute were merged. They have not been run on the current RTL. The controller model fix at hot reset and the changed checks of
``quiesce_quarantined`` and ``mgmt_retry_traffic`` came after that run and
have not been run.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``retrain_once``
     - pass, RETRAIN_COUNT moved by 1 on both dies
   * - ``lane_spare_traffic``
     - pass, longest delivery gap 594 cycles, die A LINK_STATUS 0x911
   * - ``mgmt_retry_limit``
     - pass, PSLVERR after 2,577 cycles and 5 attempts
   * - ``mgmt_link_down``
     - pass, PSLVERR after 7 cycles
   * - ``perf_hot_reset``, ``perf_hot_reset_two``
     - fail, the controller model lost a data beat taken in the cycle it
       entered hot reset (since fixed, not run again)
   * - ``perf_hot_reset_die_b``, ``core_reset_after_hot_reset``,
       ``model_ring_write_hot_reset``, ``model_cpl_at_host_down``
     - fail, checker ``a_release_used`` of a host's ingress or egress store
       at the hot reset
   * - ``model_reset_after_reinit``, ``model_update_during_reset``
     - fail, host 0 carries no TLP after the rejoin; no credit update was
       seen inside die A's HOST_DOWN window
   * - ``quiesce_quarantined``
     - fail on the earlier check: the quiesce finished in 134 cycles, and
       LATE_CPL_COUNT read 39 for 20 reads split at the completion boundary
   * - ``mgmt_retry_traffic``
     - fail on the earlier probe: retries were seen (44 requests for 37
       accesses from die A), and the remote LINK_CTRL.RETRAIN write ended
       with PSLVERR because the retrain outlasted the retries
   * - ``quiesce_cross_drained``, ``quiesce_stopped_crc``,
       ``model_second_quiesce``
     - fail, every quiesce finishes (163 to 1,081 cycles, 6 STOPPED flits
       corrupted each way), then a controller keeps requests it never sends
       and the drain times out with nothing pending
   * - ``quiesce_partition``
     - fail, die B host 2's ingress credit init values change while it is up
       at the first quiesce, then the drain times out as above
   * - ``commit_drr``
     - fail with the earlier 200 ns round trip, shares 0.251, 0.255, 0.254
       and 0.240 after the commit. Not run since the round trip was removed.
   * - ``lane_degrade_x8``
     - fail, a flit with a bad CRC on die B's transmit lanes after the
       second stuck lane; die A then reports x8 lower (0x005), 113.0 Gb/s
       die B to A, nothing lost. With the lane map held to the end of a flit
       it passes: die A reports x8 lower (0x005), 113.0 Gb/s die B to A.

The tests below were run again with seed 1 from one build of the testbench
with the runner's options, on the design with the host state and ingress
credit changes of the control plane (flagged DOWN_ACK drain, crossed host-down
epoch, kept QUIESCE, credits of a flush). ``quiesce_cross_drained``,
``quiesce_stopped_crc``, ``model_reset_after_reinit``,
``model_second_quiesce``, ``quiesce_partition``, ``mgmt_retry_traffic`` and
``mgmt_ctrl_mix`` were also run on the design before those changes, with the
same outcome.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``smoke``, ``mgmt_retry_limit``, ``mgmt_link_down``
     - pass
   * - ``quiesce_cross_drained``
     - pass, three quiesces of 443 to 463 cycles
   * - ``quiesce_stopped_crc``
     - pass, three quiesces of 1,072 and 1,073 cycles
   * - ``mgmt_retry_traffic``
     - pass
   * - ``quiesce_quarantined``
     - fail. The quiesce ends in the far host loss and both tunnels are up
       again after 498 cycles, with one DOWN_ACK, no DRAINED, die B's far hot
       reset and both dies UP. The arbiter checker ``a_reservation_not_negative``
       then fires on die B at 14.7 us, before the late completion check.
   * - ``model_reset_after_reinit``, ``model_update_during_reset``
     - fail. Host 0 is up again 90 cycles after the hot reset and no credit
       update is sent in die A's HOST_DOWN window, then
       ``a_reservation_not_negative`` fires on die A at 3.57 us.
   * - ``model_second_quiesce``
     - fail. Both quiesces finish (the second in 2,508 cycles), then
       ``a_reservation_not_negative`` fires on die A at 21.8 us.
   * - ``quiesce_partition``
     - fail. ``a_reservation_not_negative`` fires on die B at 5.19 us, under
       traffic and before the partition checks.
   * - ``mgmt_ctrl_mix``
     - fail. ``a_reservation_not_negative`` fires on die B at 4.36 us, with no
       quiesce or reset.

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
unbounded proof. On the sources of the previous landing they passed again, in 16 s
and 37 s of wall time on a loaded machine. The proof was also run on three faulty
copies, and each failed in its base case: mutant rows 18 and 19 of
``lbn_link_tx`` and a channel that lets an ACK run one flit ahead of the far
receiver. Every rule except ``release_received`` and ``pointers_in_window``,
which need the channel model, is also a concurrent assertion in
``lbn_link_tx_chk`` at the default 10-bit sequence numbers and 64-flit window,
so every simulation that binds the checker runs it. Run the
proof from the repository root with ``sby -f dv/formal/replay_release.sby``.

Completion tracker proof
------------------------

``dv/formal/trk_exactly_once.sby`` checks one host of the completion tracker
(``lbn_trk_host``) at 8 entries (parameter ``ENTRIES``, 512 by default) with
the harness ``trk_exactly_once``. At 8 entries each of the four scan lanes
holds 2 entries, so every entry is visited every 2 cycles. The harness drives
the scan pointer and time base as ``lbn_cpl_tracker`` does, so a timeout unit
is 8 cycles where it is 512 in the full tracker. The timeout is 1 unit
(harness parameter ``TIMEOUT``), so a request times out 9 to 10 cycles after
its allocation. With ``cfg_test_time`` set the time base steps 64 quarter
units a pass and the threshold is 68, so a request times out after two passes,
5 to 6 cycles after its allocation. The test bit is free in the ``window``,
``bound`` and ``cover`` tasks (harness parameter ``TEST_TIME``) and held clear
in ``once``.

The harness gives every allocation an original tag made of the entry index
and an incarnation count. It keeps ghost state of the open requests, their
remaining byte counts, their ages and the cycles their host spent on other
work, and of the completion open on the link as the requester sees it. A
completion delivered whole counts when it is matched. A completion open on
the link offers its header when it is matched and counts at its end, unless
the tracker has cut it by the cycle after its end.

The deframer judges every beat by the host state of the cycle in which it
reports that beat to the tracker. The harness therefore kills an open
completion at a nullify marker, at a cut, and at a far-lost edge or link reset
in any cycle after its lookup up to and including the cycle of its end. An end
reported before the edge counts, and so does a whole completion whose lookup
came before the edge. The tracker follows the same rule, because a completion
whose lookup is in its stage 1 in the edge cycle does not enter its open
completion register as live.

The harness assumes the following:

* one reset in the first cycle,
* allocation only from a non-empty free list, and never with an original tag
  whose request is still open (a requester does not reuse a tag before its
  completion),
* a grant only of an entry queued for at least two cycles whose expired bit
  was clear two cycles before the grant, and which is either not expired or
  QUEUED with its timeout pending in the grant cycle (the host applies a
  grant two cycles after the arbiter decides it),
* a discard only of a queued and expired entry, and never of the entry
  granted in the same cycle,
* a local-down edge at least 8 cycles after the previous one, because the
  queues tell their entries apart by a one-bit generation,
* a change of the test bit only while no request is open and not in the cycle
  of an allocation, because the age of an open request would grow at the new
  rate,
* requester IDs of one bit, byte counts below 16, grants of fewer than 4
  header entries and slots, and lookup headers with only the format, tag,
  length, status, requester ID and lower address bits free,
* a lookup only while the host has no completion open on the link, or in the
  beat of that completion's end,
* a lookup only while the host is up, which it is not from a far-lost edge or
  link reset, that cycle included, until the next local-down edge (the
  deframer looks a completion up only while ``hs_ctrl.up`` is high, which
  falls in the cycle ``far_lost`` rises),
* ``lookup_split`` only with ``lookup_open``,
* an end or a nullify marker only while a completion of the host is open, and
  a nullify marker never in the beat of a lookup or an end,
* no lookup, end or nullify in the cycle of a link reset.

Link reset, far lost, local down, lookups and their open and split flags, end
and nullify within these rules, the abort ready and the release take are free
in every cycle. The deframer reports unmatched completions as well, so the
open completion of the rules above need not be one the tracker matched. A
completion may be looked up as soon as the tracker can match it, even before
its request was granted, which is more than the link allows.

The harness leaves out a host that comes back up after a link reset without
a local-down edge, because it makes no lookup from the reset until such an
edge. It does not check the byte count or other fields of an abort apart from
its status and tag, nor the reservation releases.

.. list-table::
   :header-rows: 1

   * - Group
     - Rule
   * - ``ABORT``
     - a Completer Abort is given only to an open request, so a request gets
       at most one and none after the completion that ended it
   * - ``MATCH``
     - a completion is matched only to the open request of its entry and
       incarnation, and never in or after the cycle in which the scan decided
       the request's timeout, so a late completion is never delivered. The
       last beat of an open completion that counts finds its request open
   * - ``WINDOW``
     - the scan decides a timeout 9 to 10 cycles after the allocation (2k + 1
       to 2k + 2 with k = 4T passes, and 128k + 1 to 128k + 128 in the full
       tracker), or 5 to 6 cycles in test mode (k = ceil(T / 16) + 1), and no
       request older than its latest timeout is still waiting for it
   * - ``BOUND``
     - every request whose last completion is not open on the link has ended
       (a Completer Abort taken or its last completion counted) 24 cycles
       after its allocation (20 in test mode), plus one cycle for every cycle
       in which the abort ready was low or the host's pipeline took a lookup,
       a nullify marker or a discard. When an open completion of the request
       dies, the bound is at least 6 cycles after that. At a far-lost edge or
       link reset the bound of every request is at least 27 cycles after the
       edge

The ``BOUND`` constants follow the path of one abort through the host at 8
entries. A request allocated in cycle A is ``t - A`` cycles old in cycle t,
and it ends in the cycle in which its Completer Abort is taken, so its bound
is its age in that cycle. The held cycles are left out of the count below,
because the property adds them.

.. list-table:: Cycles from the allocation to the abort taken
   :header-rows: 1

   * - Step
     - Cycles
   * - Latest visit that decides the timeout
     - 10 (6 in test mode)
   * - Word of the visit pushed into the abort queue of its bucket
     - 1
   * - Word at the head of its queue and named by the registered choice
     - 1
   * - Operations of the other 7 entries taken first
     - 7
   * - Stage 1 pushes the abort
     - 1
   * - Abort at the head of the abort queue
     - 1
   * - Aborts waiting ahead of it
     - 3
   * - End bound
     - 24 (20 in test mode)

The words of a visit are written one cycle after the visit. A word written
into an empty queue goes straight to its prefetch registers, and the choice of
the next cycle is made from the heads that cycle will show, so stage 0 can
take the operation 2 cycles after the visit. Every entry has at most one scan
operation queued. Without an edge, an entry whose operation is taken in the
wait cannot queue a second abort operation in it, because a new request of
that entry times out no earlier than 5 cycles after its allocation. At most the operations
of the other 7 entries are therefore taken first. The count does not depend
on the order of the queues, which matters at 8 entries: a bucket is a half
pass, here one cycle, so the bucket order holds only across 8 cycles. The
choice is made a cycle ahead for both outcomes of the word in service, so
stage 0 takes an operation in every cycle while one waits in any abort queue,
and operations of the side queue are taken only in cycles in which none
does. Scan operations are issued only while two places of the abort queue are
free, so at most 3 aborts wait ahead of the new one while the port takes one
in every cycle. The wait from the visit to stage 0 is 2 + 7 = 9 cycles, and
from stage 0 to the abort taken 1 + 1 + 3 = 5 cycles. Both figures are one
cycle more than on the tracker with one decision queue, whose bounds were 23,
19 and 25 cycles, because the push now follows the visit by a cycle.

The count given in Receive side, Timeout scan (at most 127 operations ahead of
a timeout in the full tracker, and 1 at 8 entries) is not used. An entry
visited in the cycle after its operation was taken queues nothing, because
that operation is then in stage 1 on the entry, and an entry is freed only
when none of its operations is queued. The ``unreached`` task holds two covers
that must never be reached: a second operation queued for a timeout whose
operation was taken in the cycle before, and an operation queued, or still
queued, for an entry freed in the same cycle. On the tracker before this rule
the first was reached at step 8.

After a far-lost edge or link reset in cycle E every live entry is marked in
cycle E + 1. An operation of the entry queued before the edge is taken up to 9
cycles after its visit, which came no later than E, and it can end without an
abort, for example the expire operation of a CLOSING entry whose completion
died with the edge. The entry is not visited in the stage 1 cycle of that
operation, and the next visit comes within a pass of 2 cycles. The sweep
operation then waits as a timeout does. The sweep bound is 1 + 9 + 1 + 2 + 9 +
5 = 27 cycles after the edge. Requests met by an edge, and those allocated
while the host is down at the deframer, are all inside ``BOUND``.

A request allocated in step 1, the first step after reset, is 24 cycles old in
step 25, so a late abort fails at step 26 in normal mode and at step 22 in
test mode. ``bound`` runs to depth 28 (steps 0 to 27), which reaches the end
bound of requests allocated in steps 1 and 2, or 1 to 6 in test mode. A
request allocated in step 1 and met by an edge in step 2 has the bound 1 + 27
= 28, so a late sweep abort could fail no earlier than step 30. The longest
sweep path, with an operation queued before the edge, needs a timeout decided
before the edge, which comes no earlier than step 6, so it could fail no
earlier than step 34. At depth 28 the sweep bound therefore only widens the
end bound of requests met by an edge and is not checked itself. Depth 31 would
reach its shorter paths, but step 27 alone took 27 minutes, so it was not run
to the end (see below).

The tracker now registers the arbiter's grant, so a host applies a grant two
cycles after the arbiter decided it, and a timeout decided in between finds
the entry QUEUED with its timeout pending when the grant arrives. The harness
therefore checks the grant against the expired bit of two cycles before and
has a cover for such a grant. Each task was then run on its own with
``nice -n 10`` at a load average of 18 to 26. ``cover`` passed (11 covers by
step 11, the new one at step 7, 319 s of wall time), and so did ``window``
(354 s) and ``once`` (814 s, of which step 13 took 9 minutes). On a copy of
the harness without the condition of the grant cycle, a check that no grant
meets an EXPIRED entry passed at depth 18 (1,271 s), so that condition removes
no trace of that depth. The same check with the expired bit of two cycles
before also left out failed at step 10. ``bound`` and ``unreached`` were not
run on this tracker, and the end-bound figures below were measured on the
tracker before the grant register. These runs used the harness before the
rederived end-bound constants below, and the two changes were merged after
them. On the merged harness ``cover`` (366 s), ``window`` (335 s) and
``once`` (851 s) were run again, one process each at the lowest priority
beside the test builds, and passed. ``bound`` and ``unreached`` were not run
on it.

``make formal`` runs five tasks of the job, ``bound`` with ``smtbmc --syn
--nopresat bitwuzla``, ``once`` with ``smtbmc --nopresat bitwuzla`` and the
others with ``smtbmc bitwuzla``. Three are
bounded checks, where a depth of N checks every trace of N cycles from reset.
``cover`` must reach every cover statement of its group within its depth, and
``unreached`` must reach none of its own. ``dv/formal/run.sh`` passes ``unreached`` only
when the engine ends with every one of its covers listed as unreached, and
reports how many covers and steps that was. A reached cover, an error or a
timeout fails it.

.. list-table::
   :header-rows: 1

   * - Task
     - Groups
     - Depth
     - Reaches
   * - ``once``
     - ``ABORT``, ``MATCH``
     - 14
     - the first timeout decisions and the first aborts taken after a
       timeout (two are taken by step 13 in the cover trace), and the end and
       nullify of completions open on the link around a far-lost edge
   * - ``window``
     - ``WINDOW``
     - 13
     - every timeout of requests allocated in the first 2 cycles after
       reset, or in the first 6 in test mode
   * - ``bound``
     - ``BOUND``
     - 28
     - the end bound of requests allocated in steps 1 and 2, or 1 to 6 in
       test mode, but not the sweep bound
   * - ``cover``
     - covers
     - 24
     - two aborts of timed-out requests, a cut after such an abort, two
       aborts after nullify markers, a counted and a killed last completion
       open on the link, a match that reads a forwarded dynamic word, the
       abort of a request swept after an edge, a last completion counted with
       a far-lost edge one or two cycles after its end, a last completion
       killed by a far-lost edge, a timeout decided in test mode and a grant
       that meets a QUEUED entry with its timeout pending, all by step 11
       and none in the cycle of a local-down edge
   * - ``unreached``
     - covers that must stay unreached
     - 15
     - no second operation queued for an entry whose operation was taken
       in the cycle before, and no operation queued for an entry in the
       cycle it is freed

With ``--syn`` the model passes through logic synthesis before it reaches the
solver, and ``--nopresat`` drops the check at every step that the assumptions
can still be met. That check cannot fail in this harness, because every
assumption is conditioned on an input that can stay quiet (allocation, grant,
discard, lookup, end, nullify, a change of the test bit and a local-down edge),
so every trace can be continued. On ``once`` the synthesis did not pay: with
both options it passed at depth 14 in 2,893 s of wall time and 1,713 s of
process time at a load average of 18 to 24, and with ``--nopresat`` alone in
1,161 s of wall time and 987 s of process time at a load average of 11 to 18,
against 1,438 s of process time (about 83 minutes of wall time) with
``smtbmc bitwuzla`` on this tracker. ``once`` therefore runs with
``--nopresat`` only, and with the job file as committed it passed in 857 s of
wall time and 851 s of process time at a load average of 6 to 14. ``window``, ``cover`` and ``unreached`` were not tried
with either option.

On this tracker ``bound`` passed at depth 28 (``sby -f -j 2 --prefix
build/formal/trk_exactly_once dv/formal/trk_exactly_once.sby bound`` at
``nice -n 10``) in 2,902 s of wall time and 1,736 s of process time, at a load
average of 18 to 24. Steps 0 to 25 took 12 minutes, step 26 8 minutes and
step 27 28 minutes. A run to depth 31 with the same engine passed steps 0 to
27 in 46 minutes (step 26 7 minutes, step 27 27 minutes) and was stopped in
step 28. Other engines were compared on the same task at depth 21 or 31 at a
load average of 5 to 24. ``smtbmc --syn --nopresat bitwuzla`` took 211 s to
depth 21. ``smtbmc yices`` took 62 s for step 14 alone and ``btor btormc`` 111 s
for step 17, both about twice as long at every further step.
``smtbmc --syn --nopresat yices`` was faster up to step 24 but took 330 s for
step 25 against 155 s, ``smtbmc --syn --nopresat boolector`` ran level with
bitwuzla to step 22, and ``abc pdr`` in prove mode reached frame 10 in 8
minutes and was stopped. With the ``WINDOW`` group added to ``bound`` step 11
took 105 s against 12 s without it, so that run was stopped.

After the rule of one scan operation per entry, each task was run on its own
with ``sby -f`` at a load average of 23 to 44. ``cover`` passed (10 covers by
step 10, 1,022 s of wall time and 192 s of solver time). ``unreached`` ended
with both covers listed as unreached in steps 0 to 14, which
``dv/formal/run.sh`` reports as a pass (1,446 s, 228 s of solver time).
``window`` passed (1,589 s, 406 s of solver time). ``once`` passed (6,102 s,
1,505 s of solver time, of which step 13 took 61 minutes of wall time). On a
copy of the tracker before the rule, ``unreached`` at depth 12 reached the
cover of an operation queued for an entry freed in the same cycle at step 4
and the repeated operation at step 8. ``bound`` was not run on this tree.

Before that rule, ``once``, ``window`` and ``cover`` ended in ``PASS`` on the
four-lane tracker, and again after its scan queues were moved into
``lbn_ram_fifo`` (``once`` 1,121 s, ``window`` 355 s and ``cover`` 229 s, the
last two side by side).
``bound`` passed every step up to step 26 (depth 27), and step 27 had not
ended after 45 minutes when the run was stopped, so depth 28 is not shown
and ``make formal`` fails on that task. At
depth 27 the sweep bound is not reached at all, and the end bound only for
requests allocated in the first 2 cycles after reset, or the first 6 in test
mode. Each task was run on its own with ``sby -f -j 2 --prefix
<build>/trk_exactly_once dv/formal/trk_exactly_once.sby <task>`` from the
repository root, two at a time on the shared 8-core machine at a load average
between 4 and 45. ``once`` took 1297 s of wall time, of which step 12 took 4.8
minutes and step 13 13.5 minutes. ``window`` took 87 s and ``cover`` 193 s.
In ``bound`` step 25 took 10 minutes and step 26 17 minutes. The covers of the
test mode and of the repeated operation were added after ``once``,
``window`` and ``bound`` had started, and the harness builds its covers only
in ``cover``. ``make formal`` runs at most two processes of a job at once
(``FORMAL_JOBS`` in ``dv/formal/run.sh``, 2 by default). The
harness reads only the packages' ``ScanLanes``, ``ScanTsW``, ``TsW`` and
``TestTimeStep`` for the scan geometry, but it also reads tracker signals
inside ``lbn_trk_host`` (``state_q``, ``pending_q``, ``doomed_q``,
``scan_set_pending``, ``s1_ptr_q``, ``select_discard``, and ``rec_valid_q``,
``p1_dyn_fwd_q``, ``lane_push``, ``queued_q``, ``free_push`` and ``p1_idx_q``
for the covers), so a tracker that renames
them needs the harness changed. It takes the lane of entry i as i / P, the top
bits of the index.

No property of the tracker is proven without a bound yet. The harness holds
the invariants that k-induction of ``once`` needs, in groups under the
parameter ``INVARIANT``, and the sixth task ``induct`` runs that proof
(``mode prove``, depth 6, ``smtbmc yices``). ``make formal`` does not run it,
because its induction step still fails. Run it with ``sby -f
dv/formal/trk_exactly_once.sby induct``.

.. list-table::
   :header-rows: 1

   * - Group
     - Invariant
   * - free list
     - the prefetch registers, the read in flight, the RAM between its
       pointers and the fresh indices hold every FREE entry exactly once and
       no other entry, and the prefetch is full while an index waits behind it
   * - scan queues
     - every entry with its queued flag set has exactly one operation in the
       two queues, each word of the current generation owes at least one
       operation, the served lanes belong to the head word, a sweep operation
       is queued only for an entry marked by the loss, and words of the old
       generation come first and leave before the next clear
   * - scan stamps and ages
     - the stamp of every entry whose timeout is not yet decided lies exactly the
       passes of its age behind the time base, no such entry is older than
       its latest timeout, a timeout flag is set only after the earliest
       timeout, an EXPIRED entry is at least two cycles older, and no entry
       is older than the time since the last clear
   * - discard queue
     - every current discard names an EXPIRED entry that the arbiter no
       longer holds, once, and no discard of the old generation is left
       while one of the current generation is queued
   * - abort queue
     - every current abort is a Completer Abort of an open request, no two
       belong to the same request, no live entry has one, and aborts of the
       old generation come first and leave within 4 cycles
   * - open completion register
     - the register names a PARTIAL, CLOSING, ENDING or QUARANTINE entry, is
       live only while the deframer has the completion open, and is dead
       only while the host is down, and a last completion open on the link
       that can still count is the one in the live register, uncut, of a
       CLOSING or ENDING entry
   * - entry states
     - a FREE entry has no flags, every other entry holds the tag of its
       current request in the static RAM, a live entry's request is open,
       the doomed and stale flags are set only while the host is down, a
       timed-out QUEUED, SENT or PARTIAL entry has its timeout flag, and the
       byte count in the static or dynamic RAM is the one the requester
       still expects

On this tree the base case of ``induct`` passed (depth 6, 16 to 343 s of wall
time at a load average of 35 to 44). Each run of the induction step moved its
counterexample to another group: the abort queue, the free list pointers, the
open completion register, the discard queue after a clear, the scan queues
and last the stamps, where a CLOSING entry whose timeout had been decided
while its completion was open still counted as waiting. With such entries
left out, the last run (148 s) still failed in the stamp group, at the stamp
and the test bit of an entry whose timeout is not decided, and that
counterexample was not analysed. A proof that closes replaces the bounded
``once`` task.

The abort queue group is the one that names the queue's internals
(``u_ca_fifo`` with its ``mem``, ``rd_ptr_q``, ``wr_ptr_q`` and
``count_q``, and ``gen_q``), so a tracker with one abort queue per allocation
bucket needs only that group rewritten, one word list per queue. The other
groups read ``u_free_list``, ``g_queue``, ``u_discard_fifo``, the scan stamp
RAMs in ``g_lane``, the static and dynamic RAMs, ``served_q``, the entry
flags and the open completion register. On the tracker with four abort
queues the scan queue group is out of date as well. It still reads
``g_queue`` 0 and 1 as a decision queue of 8 words and a side queue of 2,
while ``g_queue`` now holds the four abort queues, whose words carry a bucket,
and the side queue is ``u_side_queue``. ``induct`` was not run on this
tracker.

Other engines were tried on the same tree. ``abc pdr`` on ``once`` reached
frame 8 in 156 s and was stopped. ``abc bmc3`` on ``bound`` checked depth 25
(steps 0 to 24) in 210 s, and step 25 alone took 813 s, so depth 26 took
1,022 s and depth 28 is out of reach with it as well. On ``once`` and
``window``, ``abc bmc3`` took 23 s and 15 s for step 8, slower than
``smtbmc bitwuzla`` (the whole of ``window`` took 87 s), so both stay on
``smtbmc bitwuzla``.

``dv/formal/mutate.sh`` runs the job on faulty copies of ``lbn_trk_host``
listed in ``dv/formal/trk_mutants.tsv`` and fails unless every copy fails the
job. The two faults are deliberate test bugs and never part of the product.

.. list-table::
   :header-rows: 1

   * - Fault
     - Task
     - Result
   * - A late last completion of a quarantined entry queues a second
       Completer Abort
     - ``once``
     - FAIL at step 6 in 12 s, an abort given to a request that had already
       ended
   * - The expire operation of a queued or sent entry queues no abort
     - ``bound``
     - FAIL at step 22 in 277 s, a request still open past its end bound

Each fault is run against the task that must catch it (column Task of the
table file), to keep the run time down. With the end bound of 24 cycles (20 in
test mode) and ``smtbmc --syn --nopresat bitwuzla`` for ``bound``, both fault
texts matched the tracker with four abort queues exactly once, the first
fault failed ``once`` (``smtbmc --nopresat bitwuzla``) at step 6 in 12 s and
the second ``bound`` at step 22, and the script took 5 minutes at a load
average of 5 to 9. The script runs the faulty copies without writing traces, because a
27-step trace took longer to write than the search.

The same rules run in simulation in ``lbn_trk_host_chk`` at any size.
``a_end_once``, ``a_end_once_open`` and ``a_one_abort_per_entry`` cover the
at-most-one end, and ``a_no_late_delivery`` the late completion.
``a_timeout_window`` checks every timeout decision against its window, and
``a_timeout_taken`` checks at every visit that no live entry past its window
is still waiting. ``a_end_bound`` checks at every visit that a request with no
sweep since its allocation, and not in CLOSING, ENDING or ENDED, has ended or
has its abort queued P x (k + 2) + 28 cycles after its allocation, where P is
the number of entries in a scan lane and k the passes of its timeout (512T +
284 in the full tracker), plus the cycles its host spent on other work. These include, besides those
counted above, the pipeline cycles of sweep operations and of expire
operations that find no timeout. ``a_abort_deadline`` checks the same bound
at the expire operation that queues the abort. ``a_scan_op_once`` keeps a
shadow of the operations owed by every entry, from the push to the cycle after
the select, and fails when a second one is pushed. ``a_free_not_owed`` and
``a_alloc_not_owed`` fail when an entry with an operation owed is freed or
allocated, and ``a_timeout_queued`` when a timeout decided at a visit does not
have its operation queued at that visit. ``a_abort_oldest_bucket`` fails
when stage 0 takes an abort operation while the head of another abort queue
is of an older bucket, whenever the waiting heads lie within 8 buckets of the
oldest. ``a_abort_queue_bucket`` and ``a_abort_queue_order`` keep the
allocation bucket of every entry without wrap and fail when a timeout reaches
a queue other than that of its bucket modulo 4, or a queue receives a bucket
older than one it received before. ``a_abort_queue_no_overflow`` fails when a
word is written to a full abort queue. The checks skip a request
allocated under another timeout or time step than the current one. They
were not simulated as part of the proof runs below.

Running
-------

``make test`` runs ``dv/run_tests.sh``, which builds every unit testbench and
every top-level testbench needed by the lines of
``dv/tests/cases/top_tests*.txt`` and runs each case as soon as its own
testbench is built. A line holds a test name, a
seed and optional plusargs. A line with ``build=<name>`` runs against a build
with the defines of ``rtl/<name>.f``, and its label gets the option as a
suffix (``top_order_pass_1_no_ro``). ``make perf`` runs only the lines whose
test name starts with ``perf``. ``TESTS`` selects cases by a regular expression
on their labels (unit testbench names and ``top_<test>_<seed>``).
``np_2048_sizes``, ``idle_kind_crc``, ``burst_whole_replay``,
``nak_in_replay``, ``sod_lost``, ``retrain_far_once``,
``quiesce_cross_count``, ``cpl_drop_host_down``, ``epoch_down_ack`` and
``partition_old_credits`` are described with the tests of their area and
listed in ``dv/tests/cases/top_tests_audit.txt``.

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
   * - ``TOP_VJOBS``
     - ``JOBS``
     - C++ compile jobs of the default top-level build
   * - ``TESTS``
     - every case
     - regular expression on the labels

The default top-level build is started first with ``TOP_VJOBS`` compile jobs,
because most cases wait for it, and the option builds and unit testbenches
follow with ``VJOBS`` each. Builds take a free slot before cases do. Among the
cases whose testbench is ready, those with the longest expected time in
``dv/tests/durations.txt`` start first and the rest follow in list order. The
table holds rough times of the long cases and is kept by hand. Every run writes
the time of each case to ``build/logs/durations.txt``, from which the table can
be refreshed, and the labels that passed to ``build/logs/results.txt``. A line
whose ``build=`` names no file list fails. When ``ccache`` is installed, every
compile goes through it with the cache in ``build/ccache``. Builds of
different sources share only the objects of the Verilator runtime, because
every generated file includes the headers of all modules of its build. Every
simulation, unit and top-level, starts from random state
(``+verilator+rand+reset+2 +verilator+seed+7``) and has a wall-clock limit of
1200 s. A case passes when it exits with 0, prints a ``PASS`` line and no
``FAIL`` line. A failing case listed in ``dv/tests/cases/known_failures.txt``
is reported as ``XFAIL`` and does not fail the run.

One test is built and run from the repository root with::

   verilator --binary --build-jobs 4 --output-groups 0 --timing --assert \
     -Wno-fatal -Wno-lint -Wno-style -Irtl -LDFLAGS -lz \
     -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
     --x-assign unique --x-initial unique \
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

Verilator 5.052 takes ``-j N`` as both its own thread count and the number
of C++ compile jobs, and with it also concatenates the generated C++ into
``N`` files for the run-often code and ``N`` for the run-once code. The
top-level testbench generates 134 files and 97 MB of C++ (the largest file
2.7 MB), so ``-j 2`` left it four translation units, of which the two
run-often ones took 1.3 to 1.8 GB of memory each in ``cc1plus``. The runner
therefore gives ``--build-jobs`` and ``--output-groups 0``, so every file is
compiled on its own, and compiles the run-once code (``OPT_SLOW``) without
optimization. The run-often code and the Verilator runtime keep ``-O1``.

The two forms were compared on ``lbn_top_tb`` by running Verilator and then
the generated makefile with two jobs, both at the same time on the shared
8-core machine (load average 24 to 40, memory nearly full). Verilation took
94 to 100 s of processor time either way. With every file on its own, the
compile took 971 s user and 53 s system time, 22.5 minutes of wall time and
at most 500 MB in one compiler process. The grouped compile had not finished
after 60 minutes of wall time, when its time limit stopped it, so its
processor time was not measured.

``.ci/run`` runs ``make lint``, ``make elab``, ``make test`` and ``make
mutants`` on a clean clone, with ``VJOBS`` set to 2, and prints the wall and
processor time of each step and of the whole run. ``make test`` prints the wall
time, processor time and peak memory of every top-level build and the processor
time of all builds together, from ``build/logs/builds.txt``. The whole CI run was
not timed on this machine, because it is shared.

``COVERAGE=1`` makes the test build a coverage build (``--coverage-line
--coverage-user``, as ``make coverage``), and every case then writes
``build/coverage/<label>.dat``. It is off by default. ``make formal`` runs every ``dv/formal/*.sby`` job
with SymbiYosys from the repository root, so file paths in a job are
relative to the root. It passes only when every job, and every default task
of a job with tasks, ends in ``PASS``. An undecided or failed proof, an error,
a time-out (``TIMEOUT``, default 3600 s) or an empty ``dv/formal`` fails it.
It is not part of CI yet. With the ``replay_release`` depth lowered to 1 in a
scratch copy, both tasks ended in ``UNKNOWN`` and the target failed, as it did
with a 15 s time limit. ``dv/formal/mutate.sh`` runs the faulty copies of the
tracker (see Completion tracker proof) and is not part of ``make formal``.

On the sources as they were before the harness modelled the completions open
on the link, both ``replay_release`` tasks passed and ``trk_exactly_once``
failed at step 9, in 29 s for the target. That harness left
``lookup_open``, ``lookup_split``, ``end_valid`` and ``null_valid``
unconnected, so they were free, and took a last completion as ended at its
match. A nullify marker then killed such a completion, and the Completer Abort
that followed counted as a second end. With the current harness the target
passes (see Completion tracker proof). Both ``replay_release`` tasks were
proven by k-induction again in that run, in 16 s and 37 s.

Results
-------

In the run of ``make test`` before this landing, in a clean clone with an
empty HOME, 113 tests passed, among them every unit testbench and the option
builds' subsets, and the three tests of the known-failure list failed
(``reinit_tail_beat``, ``quiesce_cross_count`` and ``nak_in_replay``). The
results tables of the sections above and below record earlier runs, and a
"fail" in them describes the design of that run.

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
     - pass, hosts 0 to 2 reach 512, 176 and 140, host 3 reaches 257 with
       30 queued and no header entry free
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
     - pass, every UR carries the operand size as byte count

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

The tests of ``dv/tests/cases/top_tests_audit.txt`` were run once each with
seed 1 on the RTL of the previous landing, from a build with the runner's options
except that the run-often code was compiled at ``-O0``
(``OPT_FAST=-O0``), with the binary started with the runner's arguments and a
limit of 3,000 s of wall time.
``retrain_far_once`` and ``quiesce_cross_count`` were run again with seed 1
on the RTL of this landing, from a build with the runner's options, together
with ``quiesce_cross_drained`` and ``quiesce_stopped_crc`` of
``dv/tests/cases/top_tests_reconfig.txt``. Their rows below come from that
run.

The earlier stimulus of ``quiesce_cross_count`` (every host writing at full
rate, host 2 also reading, the far function answering 600 or 150 cycles late)
could not reach the crossing. A die sends DRAINED only with its ingress
empty, and the answering function kept its die's ingress busy with
completions until the last one, so that die's DRAINED always followed its
last completion. The lane decoder was not at fault, because the same decoder
counts the TLPs that follow a DRAINED under the stimulus described above.

.. list-table:: Results of the added tests
   :header-rows: 1

   * - Test
     - Result
   * - ``idle_kind_crc``
     - pass. 6 flits changed in 6 tries, 6 CRC errors and 6 NAK events on
       die B, 6 replays on die A's lanes, 228 sequence gaps counted by die B.
   * - ``burst_whole_replay``
     - pass. 3 replays of die A started inside the burst and 2 of them
       reached their newest flit inside it. Die B counted 301 CRC errors and
       one NAK event, and neither die retrained.
   * - ``sod_lost``
     - pass. Die B's link was up 1,528 cycles after the lost set, die A sent
       a second set, RETRAIN_COUNT moved by 2 on die A and by 1 on die B.
   * - ``retrain_far_once``, ``retrain_far_bit``
     - pass. Each of the 11 requests moved RETRAIN_COUNT by 1 and gave one
       start-of-data set on each die, one rising edge of the retrain bit and
       3 or 4 flits with the bit on the lanes of the requesting die, and
       moved FAR_RETRAIN_COUNT by 1 on the far die only.
   * - ``np_2048_sizes``
     - pass. 512 reads outstanding on every host, 2,048 in all, with 32
       header entries and 192 slots of each ring left free.
   * - ``quiesce_cross_count``
     - pass. Three quiesces of 1,430 to 1,450 cycles, each repeated once
       after a flagged STOPPED, with two DRAINED from each die. In every
       round the six writes crossed the answering die's DRAINED, all of them
       launched after it and before it arrived, 7 or 8 completions followed
       that DRAINED, and each write arrived once.
   * - ``quiesce_cross_drained``
     - pass. Three quiesces of 463 cycles. Three host 2 writes of each die
       were on the wire with the far DRAINED, one of them launched after it
       and before the die's own DRAINED.
   * - ``quiesce_stopped_crc``
     - pass. Three quiesces of 1,072 to 1,081 cycles, 6 STOPPED flits
       corrupted each way. One host 2 write of die A and four of die B were on
       the wire with the far DRAINED (the count is printed, not checked).
   * - ``nak_in_replay``
     - pass, run on the RTL of this landing from the runner's build (15 s of
       wall time). In each of the four rounds 6 flits of die B carrying the
       NAK were corrupted, die A resent 62 or 63 flits, and the NAK for the
       corrupted resent flit restarted the replay from that flit 98 to 103
       cycles after the corruption. Die A's lanes showed 8 replays, 4 of them restarted in the
       middle of a replay. Die B counted 8 CRC errors and 8 NAK events, die A
       24 CRC errors, neither die retrained, and all 1,920 writes arrived.
       Seeds 2 and 3 gave the same counts.
   * - ``epoch_down_ack``
     - pass. Each DOWN_ACK carried epoch 0, and 43 and 53, then 427 and 405,
       credit updates for host 1 from dies A and B carried it.
   * - ``cpl_drop_host_down``
     - pass. Die B had taken 207 completions more than die A delivered at the
       hot reset, none reached die A host 0 after it, and the Cpl credits of
       die B host 0 returned.
   * - ``partition_old_credits``
     - pass. 48 P header credits of the old partition were in use at once
       after the quiesce, and the init values read 24 and 128 after the
       next link-up.

Coverage
--------

``make coverage`` measures the line and branch coverage of the design and the
cover points of the test plan with Verilator's own coverage.
``dv/coverage/run.sh`` builds every unit testbench, and with ``COVER_TOP`` the
top-level testbench in the default build and in the option builds its list
names, with ``--coverage-line`` and ``--coverage-user`` added to the options of
the test runner. Three build settings differ from the test runner, to keep the
top-level coverage build within reach of a loaded machine. The fast code is
compiled with ``-Og`` instead of ``-O1``, which halves its compile time. The
test sequences of the top-level testbench (the C++ of the ``lbn_top_tb``
module) are compiled like the slow code, without optimization, through
``dv/coverage/build.mk``, because they run once per case. A Verilator control
file written by the runner turns off the line points of every testbench and
checker file that holds no cover point, which makes the C++ of the top-level
build 7% smaller (191 MB instead of 204 MB). The coverage builds
use their own ``ccache`` (``build/coverage/ccache``). It gave no hit on the
model files of a second verilation of the top-level testbench, because every
object depends on the precompiled header, which is built again. Each
case runs once with the test runner's plusargs
(``+verilator+rand+reset+2 +verilator+seed+7``) and hands the data to
``dv/coverage/report.sh``, which merges the data of all runs, unit and
top-level together, with ``verilator_coverage --write``.

The goal is 90% of the line and branch points of every design file on its
own, with a written reason for every exclusion, and a nonzero count on every
cover point. The design files are ``rtl/*.sv`` without the bound checkers
(``rtl/*_chk.sv``). A line point is a block of statements and a branch point is
one arm of an ``if``, a ``case`` or a conditional operator, as Verilator counts
them. The RAM macro models and the files that keep line points for their
cover points (``dv/tb/lbn_top_tb_cover.svh``, ``rtl/lbn_trk_host_chk.sv``)
are measured but left out of the figures. Code that a build define removes, or a
generate branch that an option turns off, has points only in a build that
keeps it, so the option builds of ``rtl/lbn_d2d_*.f`` run with coverage
measure the code that only they reach (``lbn_ram_macro_tb`` defines
``LBN_RAM_MACROS`` for the macro wrappers).

Verilator keys every point by the instance path of its run and by the
parameter set of its module. The report drops both from the key before the
merge, so a source point counts once and is hit when any run, instance or
parameter set reached it. A cover point written once and instantiated per die,
host or class is therefore one point with the sum of its counts.

.. list-table:: Coverage settings
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``JOBS``, ``VJOBS``, ``TESTS``
     - as for ``make test``
     - builds and runs at once, compile jobs per build, labels selected
   * - ``COVER_TIMEOUT``
     - 2400 s
     - wall-clock limit of one run, twice the runner's because the counters
       slow the simulation
   * - ``COVER_TOP``
     - 0
     - 1 adds the top-level tests of ``dv/coverage/top_tests.txt``, ``all``
       those of ``make test``
   * - ``COVER_KEEP``
     - 0
     - 1 keeps the data of earlier runs in ``build/coverage/dat``, so that the
       unit and top-level cases can be run in parts and reported together

``dv/coverage/top_tests.txt`` holds the top-level tests chosen to reach the
cover points and the option-only code, in the format of the runner's lists.
The full top-level list is not run with coverage, because the long tests run
several times slower under the counters. With the settings above the default
top-level coverage build took 1,397 s of wall time at a load average of about
20 on 8 cores, and its verilation peaked at 1.46 GB. Before them, with
``-O1`` for all fast code, the same build had compiled 50 of its 243 C++ files
after 20 minutes and was stopped.

The target fails when a tool is missing, a build or a run fails, a run that
passed writes no data, or ``verilator_coverage`` cannot merge the data. The
report fails on a data line that is neither the header nor a point with a
file and a line, on a line of the ``verilator_coverage`` summary it does not
recognize, and on a line of the exclusion table without a file, a range and a
reason. A listed known failure of a top-level test does not fail the target,
and its data is kept if the run wrote any. When every step ran, the target
still exits with status 2 if any design file is below 90%, has no point, or
was compiled by no run that wrote data, or if any cover point has a count of
zero. It is not part of CI.

``dv/coverage/exclusions.txt`` lists every exclusion with its reason, as a
line range or as a whole file. A whole file may only be excluded while it has
no point, so that the report fails once code that Verilator counts appears in
it. The table holds the body of ``fold_matrix`` in ``lbn_crc32``, which only
sets two localparams and so runs at elaboration, the three packages, in which
Verilator places no point (their functions are therefore not measured), and
``lbn_tlp_store.sv``, which holds only the instance of
``lbn_tlp_store_core``.

The annotated sources are written to ``build/coverage/annotated`` (a line that
starts with ``%`` holds a point never reached), the merged design data to
``build/coverage/merged/rtl.dat`` and the cover points with their counts to
``build/coverage/merged/covers.txt``. ``dv/coverage/report.sh <folder>``
repeats the report on the data in ``<folder>/dat``.

Cover points
~~~~~~~~~~~~

Every cover point is a named ``cover property``. Verilator writes each one to
the coverage data with its file, line, hierarchy and label, and the report
lists it by label with its count, the file and line, and the runs that reached
it. The points of the corner cases that need both dies or the lane monitor are
written in the top-level testbench (``dv/tb/lbn_top_tb_cover.svh``) on the
internal signals of each die, and are reached only by top-level tests.

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Event
   * - ``c_nak_mid_replay``
     - the link transmitter takes a new NAK while a replay is active
   * - ``c_seq_wrap_full``
     - 64 flits unacknowledged, the window spanning the sequence wrap
   * - ``c_cpl_at_timeout``
     - (tracker checker) a completion for an entry looked up in the cycle the
       scan decides that entry's timeout
   * - ``c_hot_reset_replay``
     - a TLP of a host leaves the replay buffer again while that host is in
       hot reset (lane monitor)
   * - ``c_split_crc``
     - a flit with a CRC error arrives while the deframer holds a segment that
       continues from the flit before it
   * - ``c_lane_swap_replay``
     - the transmit map takes the spare lane while a replay is active
   * - ``c_boundary_p_3dw`` to ``c_boundary_cpl_4dw``
     - a fresh TLP of each class (P, NP, Cpl) and header size (3 DW, 4 DW)
       continues into the next flit, in its first segment or in a
       continuation (lane monitor)
   * - ``c_ingress_malformed``, ``c_ingress_poisoned``,
       ``c_ingress_firewall``, ``c_ingress_unsupported``
     - an ingress error event of each kind
   * - ``c_down_in_down``, ``c_down_far_drain``, ``c_down_far_ack``,
       ``c_down_training``
     - (host state checker) a local down starts in DOWN with HOST_UP sent,
       in the far drain, in the far acknowledge, and while the link is down
       for a host that was up, draining or had sent HOST_UP
   * - ``c_crossed_down``
     - (host state checker) a host-down exchange becomes crossed
   * - ``c_host_down_up`` to ``c_host_quiesce_far_drain``
     - the transitions of the host state manager: DOWN to UP, UP to
       quiesce notify, UP to quiesce answer (far request), notify to answer,
       answer to drain, drain to hold, hold to drain (another round), hold to finish, finish to
       UP, UP to DOWN, UP to far drain, far drain to far ack, far drain to
       DOWN, far ack to DOWN, and from any quiesce state to DOWN and to far
       drain
   * - ``c_pass_ro_cpl``
     - a completion leaves its queue ahead of an earlier posted request by
       relaxed ordering
   * - ``c_pass_ido_np``, ``c_pass_ido_cpl``
     - a non-posted request or a completion leaves ahead of an earlier posted
       request by ID-based ordering
   * - ``c_partition_change``
     - a host's reinit pulse applies a ring partition that differs from the
       one in use
   * - ``c_spare_swap``, ``c_degrade_x8``
     - the receive map takes the spare lane, or drops to x8
   * - ``c_mgmt_retry``, ``c_mgmt_retry_answered``
     - a management request is sent again after its retry timer, and a
       response matches a request that was retried
   * - ``c_cpl_timeout_10us``, ``c_cpl_timeout_64ms``
     - a completion timeout decided with CPL_TIMEOUT at 11 (10 us) and at
       66667 (64 ms)

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from ``make coverage COVER_TOP=1 VJOBS=2 JOBS=2`` on
the shared 8-core machine at a load average of about 20, with ``nice -n 5``.
It built the 17 unit testbenches and the two top-level builds of
``dv/coverage/top_tests.txt`` (default and ``lbn_d2d_minimal``) and ran the
unit cases. To save time the 25 top-level cases that the list then held ran
on the same binaries with the same plusargs, two at a time, while the unit
testbenches were still being built, and ``dv/coverage/report.sh`` merged all
the data. The six cases added to the list since then (``hot_reset_replay_late``,
``mgmt_link_down``, ``quiesce_cross_count``, ``quiesce_stopped_crc``,
``model_cpl_at_host_down`` and ``core_reset_after_hot_reset``) run only on the
rebuild described below.
``lbn_cpl_tracker_stray_tb`` failed as listed in the known failures and wrote
no data. Every other unit case and every top-level case passed.
``cpl_timeout_max`` was stopped by the 2,400 s limit on its first run, after
939 s of processor time, and passed on a second run with a 6,000 s limit
(2,590 s of wall time).

The cover points of the host loop in ``dv/tb/lbn_top_tb_cover.svh`` used
``$past`` on signals declared in the loop, and the C++ of Verilator 5.052
compares every host with the previous value of host 0. In the first build
``c_host_*`` and ``c_hot_reset_replay`` therefore counted coincidences
between hosts (``c_host_up_drain`` 11,547 times in four runs) and missed
real events (``c_hot_reset_replay`` stayed at zero although
``hot_reset_replay`` saw a host 1 TLP replayed after the hot reset began). The
previous values are now kept in registers of their own, the points of the
host loop are removed from the data of the first build, and the tests that
reach them run again on a rebuild of the default top-level testbench
(``hot_reset_replay``, ``hot_reset_replay_late``, ``mgmt_link_down``,
``quiesce_partition``, ``quiesce_quarantined``, ``model_second_quiesce``,
``quiesce_cross_count``, ``quiesce_stopped_crc``, ``model_cpl_at_host_down``,
``core_reset_after_hot_reset``, ``model_ring_write_hot_reset``,
``reset_core`` and ``hot_reset``).

The design files reach 2,555 of 2,604 line and branch points (98.1%). Every
file is at 90% or more except ``lbn_mgmt.sv``. 40 of the 41 cover points are
reached. The five host state cover points added after this run were counted in
``lbn_host_state_tb`` only, where each is reached.

.. list-table:: Line and branch coverage of the design files (``make coverage``)
   :header-rows: 1

   * - File
     - Line points hit
     - Branch points hit
     - Lines and branches
   * - ``lbn_arbiter.sv``
     - 68 of 68
     - 87 of 88
     - 99.4%
   * - ``lbn_cpl_tracker.sv``
     - 9 of 9
     - 8 of 8
     - 100.0%
   * - ``lbn_crc32.sv``
     - 6 of 6
     - 10 of 10
     - 100.0%
   * - ``lbn_credit_mgr.sv``
     - 52 of 52
     - 61 of 62
     - 99.1%
   * - ``lbn_d2d.sv``
     - 1 of 1
     - 2 of 2
     - 100.0%
   * - ``lbn_deframer.sv``
     - 70 of 71
     - 87 of 88
     - 98.7%
   * - ``lbn_egress.sv``
     - 76 of 77
     - 62 of 62
     - 99.3%
   * - ``lbn_egress_track.sv``
     - 22 of 23
     - 26 of 26
     - 98.0%
   * - ``lbn_firewall.sv``
     - 5 of 5
     - 10 of 10
     - 100.0%
   * - ``lbn_flit_fifo.sv``
     - 12 of 12
     - 20 of 20
     - 100.0%
   * - ``lbn_flit_packer.sv``
     - 77 of 77
     - 84 of 86
     - 98.8%
   * - ``lbn_host_state.sv``
     - 110 of 111
     - 101 of 102
     - 99.1%
   * - ``lbn_ingress.sv``
     - 84 of 84
     - 109 of 122
     - 93.7%
   * - ``lbn_lane_align.sv``
     - 15 of 16
     - 8 of 8
     - 95.8%
   * - ``lbn_lane_map.sv``
     - 11 of 11
     - 10 of 10
     - 100.0%
   * - ``lbn_link_rx.sv``
     - 26 of 26
     - 26 of 26
     - 100.0%
   * - ``lbn_link_tx.sv``
     - 40 of 40
     - 84 of 84
     - 100.0%
   * - ``lbn_mgmt.sv``
     - 28 of 32
     - 34 of 38
     - 88.6%, below 90%
   * - ``lbn_order_queue.sv``
     - 33 of 33
     - 54 of 54
     - 100.0%
   * - ``lbn_phy_pkg.sv``
     - no point
     - no point
     - excluded
   * - ``lbn_phy_rx.sv``
     - 69 of 72
     - 84 of 84
     - 98.1%
   * - ``lbn_phy_rx_watch.sv``
     - 17 of 17
     - 12 of 12
     - 100.0%
   * - ``lbn_phy_tx.sv``
     - 26 of 30
     - 40 of 40
     - 94.3%
   * - ``lbn_pkg.sv``
     - no point
     - no point
     - excluded
   * - ``lbn_ram_1r1w.sv``
     - 5 of 5
     - 12 of 12
     - 100.0%
   * - ``lbn_ram_1rw.sv``
     - 4 of 4
     - 10 of 10
     - 100.0%
   * - ``lbn_ram_fifo.sv``
     - 4 of 4
     - 16 of 16
     - 100.0%
   * - ``lbn_regs.sv``
     - 75 of 76
     - 61 of 62
     - 98.6%
   * - ``lbn_regs_events.sv``
     - 23 of 23
     - 25 of 26
     - 98.0%
   * - ``lbn_replay_buf.sv``
     - 0 of 0
     - 2 of 2
     - 100.0%
   * - ``lbn_rst_sync.sv``
     - 1 of 1
     - 2 of 2
     - 100.0%
   * - ``lbn_sync_bit.sv``
     - 1 of 1
     - 2 of 2
     - 100.0%
   * - ``lbn_sync_fifo.sv``
     - 8 of 8
     - 16 of 16
     - 100.0%
   * - ``lbn_sync_handshake.sv``
     - 7 of 7
     - 10 of 10
     - 100.0%
   * - ``lbn_tlp_store.sv``
     - no point
     - no point
     - excluded
   * - ``lbn_tlp_store_core.sv``
     - 33 of 33
     - 44 of 44
     - 100.0%
   * - ``lbn_train_ctrl.sv``
     - 34 of 34
     - 31 of 34
     - 95.6%
   * - ``lbn_trk_free_list.sv``
     - 6 of 6
     - 14 of 14
     - 100.0%
   * - ``lbn_trk_host.sv``
     - 101 of 101
     - 132 of 136
     - 98.3%
   * - ``lbn_trk_pkg.sv``
     - no point
     - no point
     - excluded

.. list-table:: Cover points (``make coverage``)
   :header-rows: 1

   * - Cover point
     - Count
     - Runs that reached it
   * - ``c_boundary_cpl_3dw``
     - 16108
     - 31 runs
   * - ``c_boundary_cpl_4dw``
     - 62
     - 31 runs
   * - ``c_boundary_np_3dw``
     - 190
     - 31 runs
   * - ``c_boundary_np_4dw``
     - 337
     - 31 runs
   * - ``c_boundary_p_3dw``
     - 76580
     - 31 runs
   * - ``c_boundary_p_4dw``
     - 7356
     - 31 runs
   * - ``c_cpl_at_timeout``
     - 1
     - lbn_cpl_tracker_tb
   * - ``c_cpl_timeout_10us``
     - 336
     - cpl_timeout_min, cpl_timeout_race, quiesce_quarantined
   * - ``c_cpl_timeout_64ms``
     - 1
     - cpl_timeout_max
   * - ``c_degrade_x8``
     - 1
     - lane_degrade_x8
   * - ``c_host_down_up``
     - 144
     - 13 runs
   * - ``c_host_drain_hold``
     - 26
     - model_second_quiesce, quiesce_cross_count, quiesce_partition, quiesce_stopped_crc
   * - ``c_host_far_ack_down``
     - 8
     - 8 runs
   * - ``c_host_far_drain_ack``
     - 8
     - 8 runs
   * - ``c_host_far_drain_down``
     - 13
     - core_reset_after_hot_reset, mgmt_link_down, quiesce_quarantined, reset_core
   * - ``c_host_finish_up``
     - 20
     - model_second_quiesce, quiesce_cross_count, quiesce_partition, quiesce_stopped_crc
   * - ``c_host_hold_drain``
     - 6
     - quiesce_cross_count
   * - ``c_host_hold_finish``
     - 20
     - model_second_quiesce, quiesce_cross_count, quiesce_partition, quiesce_stopped_crc
   * - ``c_host_notify_drain``
     - 19
     - model_cpl_at_host_down, model_second_quiesce, quiesce_cross_count, quiesce_partition, quiesce_quarantined, quiesce_stopped_crc
   * - ``c_host_quiesce_down``
     - 1
     - model_cpl_at_host_down
   * - ``c_host_quiesce_far_drain``
     - 3
     - model_cpl_at_host_down, quiesce_quarantined
   * - ``c_host_up_down``
     - 6
     - core_reset_after_hot_reset, hot_reset, hot_reset_replay, hot_reset_replay_late, model_ring_write_hot_reset, quiesce_partition
   * - ``c_host_up_drain``
     - 5
     - model_cpl_at_host_down, model_second_quiesce, quiesce_partition, quiesce_quarantined
   * - ``c_host_up_far_drain``
     - 18
     - 8 runs
   * - ``c_host_up_notify``
     - 19
     - model_cpl_at_host_down, model_second_quiesce, quiesce_cross_count, quiesce_partition, quiesce_quarantined, quiesce_stopped_crc
   * - ``c_hot_reset_replay``
     - 0
     - none
   * - ``c_ingress_firewall``
     - 217
     - firewall
   * - ``c_ingress_malformed``
     - 337
     - ingress_errors, traffic_random, traffic_random (minimal)
   * - ``c_ingress_poisoned``
     - 1782
     - 25 runs
   * - ``c_ingress_unsupported``
     - 186
     - ingress_errors, traffic_random, traffic_random (minimal)
   * - ``c_lane_swap_replay``
     - 3
     - lane_degrade_x8, lane_spare_traffic, lane_swap_replay
   * - ``c_mgmt_retry``
     - 16
     - mgmt_retry_limit, mgmt_retry_traffic
   * - ``c_mgmt_retry_answered``
     - 8
     - mgmt_retry_traffic
   * - ``c_nak_mid_replay``
     - 9
     - lane_degrade_x8, lane_spare_traffic, lane_swap_replay, mgmt_retry_traffic, nak_mid_replay
   * - ``c_partition_change``
     - 2
     - quiesce_partition
   * - ``c_pass_ido_cpl``
     - 37
     - 9 runs
   * - ``c_pass_ido_np``
     - 29
     - 10 runs
   * - ``c_pass_ro_cpl``
     - 213
     - 7 runs
   * - ``c_seq_wrap_full``
     - 745
     - mgmt_retry_traffic, seq_wrap_full
   * - ``c_spare_swap``
     - 3
     - lane_degrade_x8, lane_spare_traffic, lane_swap_replay
   * - ``c_split_crc``
     - 121
     - 11 runs

Of the reruns on the rebuild, ``core_reset_after_hot_reset``, ``hot_reset``,
``hot_reset_replay``, ``hot_reset_replay_late``, ``mgmt_link_down``,
``model_cpl_at_host_down``, ``model_ring_write_hot_reset``,
``model_second_quiesce``, ``quiesce_cross_count``, ``quiesce_partition``,
``quiesce_quarantined``, ``quiesce_stopped_crc`` and ``reset_core`` passed and
wrote data. With them 15 of the 16 points of the host loop are reached, and
``c_hot_reset_replay`` stayed at zero.

``c_hot_reset_replay`` stays at zero because its previous count was taken on
the same rising edge on which the flit monitor counts with blocking updates,
so the register already held the new count. The event itself is reached:
``hot_reset_replay_late`` counted 6 host 1 TLPs replayed in clock cycles in
which host 1 was in hot reset. The count is now taken on the falling edge.
That change has passed a lint run of the top-level testbench only and has
not been run with coverage.

``lbn_mgmt.sv`` misses 8 of its 70 points. Two are the ``default`` arms of the
requester's and the target's state ``case``, whose enum values all have their
own arm, so they cannot be reached. The others need a link loss while the
management channel is busy, which no test of the list makes: a link reset or
a link down while a request waits for the packer, a link reset while the
target's response waits for the packer, and the purge of requests queued in
the target at a link reset. ``mgmt_link_down`` takes the link down before
the remote read is sent. A test that retrains the link while remote accesses
stream both ways would reach them, and is not written yet.

.. list-table:: Builds of the measurement (``make coverage``)
   :header-rows: 1

   * - Build
     - Wall time
     - Processor time
     - Peak memory
   * - ``lbn_top_tb@lbn_d2d_minimal``
     - 1,362 s
     - 811 s
     - 1,450 MB
   * - ``lbn_top_tb``
     - 1,397 s
     - 836 s
     - 1,464 MB
   * - ``lbn_arbiter_tb``
     - 54 s
     - 46 s
     - 343 MB
   * - ``lbn_cpl_tracker_deadline_tb``
     - 426 s
     - 222 s
     - 1,043 MB
   * - ``lbn_cpl_tracker_stray_tb``
     - 443 s
     - 224 s
     - 1,044 MB
   * - ``lbn_cpl_tracker_tb``
     - 3,150 s
     - 326 s
     - 1,044 MB
   * - ``lbn_crc32_tb``
     - 300 s
     - 30 s
     - 342 MB
   * - ``lbn_credit_mgr_tb``
     - 309 s
     - 30 s
     - 338 MB
   * - ``lbn_flit_packer_tb``
     - 362 s
     - 42 s
     - 343 MB
   * - ``lbn_host_state_tb``
     - 374 s
     - 43 s
     - 339 MB
   * - ``lbn_ingress_flush_tb``
     - 348 s
     - 42 s
     - 337 MB
   * - ``lbn_ingress_tb``
     - 1,719 s
     - 217 s
     - 1,707 MB
   * - ``lbn_link_tx_tb``
     - 304 s
     - 53 s
     - 348 MB
   * - ``lbn_phy_tb``
     - 387 s
     - 118 s
     - 393 MB
   * - ``lbn_ram_macro_tb``
     - 43 s
     - 8 s
     - 244 MB
   * - ``lbn_regs_tb``
     - 217 s
     - 63 s
     - 354 MB
   * - ``lbn_rx_tb``
     - 317 s
     - 148 s
     - 390 MB
   * - ``lbn_tlp_store_tb``
     - 184 s
     - 101 s
     - 383 MB
   * - ``lbn_wrappers_tb``
     - 23 s
     - 33 s
     - 342 MB

The default top-level build reused the objects of the test sequences that a
stopped build with the same flags had compiled, so its processor time is
below that of a build from nothing. The rebuild with the fixed cover points,
which compiled every file, took 1,298 s of wall time and 1,227 s of processor
time at 1,470 MB. The unit builds took up to 10 times their
processor time in wall time because the machine was loaded.

.. list-table:: Cover points and the tests expected to reach them
   :header-rows: 1

   * - Cover point
     - Test
   * - ``c_nak_mid_replay``
     - ``nak_mid_replay``
   * - ``c_seq_wrap_full``
     - ``seq_wrap_full``
   * - ``c_cpl_at_timeout``
     - ``cpl_timeout_race``, ``lbn_cpl_tracker_tb``
   * - ``c_hot_reset_replay``
     - ``hot_reset_replay``, ``hot_reset_replay_late``
   * - ``c_split_crc``
     - ``split_crc``
   * - ``c_lane_swap_replay``
     - ``lane_swap_replay``
   * - ``c_boundary_*``
     - ``traffic_random``, ``split_crc``
   * - ``c_ingress_*``
     - ``ingress_errors``, ``firewall``
   * - ``c_host_*``
     - ``hot_reset``, ``reset_core``, ``quiesce_partition``,
       ``quiesce_quarantined``, ``model_second_quiesce``,
       ``quiesce_cross_count``, ``quiesce_stopped_crc``,
       ``model_cpl_at_host_down``, ``core_reset_after_hot_reset``,
       ``model_ring_write_hot_reset``
   * - ``c_pass_*``
     - ``order_pass``
   * - ``c_partition_change``
     - ``quiesce_partition``
   * - ``c_spare_swap``, ``c_degrade_x8``
     - ``lane_spare_traffic``, ``lane_degrade_x8``
   * - ``c_mgmt_retry``, ``c_mgmt_retry_answered``
     - ``mgmt_retry_traffic``, ``mgmt_retry_limit``
   * - ``c_cpl_timeout_10us``, ``c_cpl_timeout_64ms``
     - ``cpl_timeout_min``, ``cpl_timeout_max``

These are the tests of ``dv/coverage/top_tests.txt``, together with
``order_pass``, ``firewall`` and ``traffic_random`` in ``lbn_d2d_minimal`` for
the code that only the option builds reach.
