Receive side
============

The receive side takes the flit beats that the link RX has accepted, unpacks
their slots, writes each TLP into the egress store of its host and sends it to
the host port under the controller's credits. Completions are matched against
the completion tracker on the way in. The tracker also keeps the timeout of
every non-posted request that the local hosts send to the far die.

The RTL is in ``lbn_deframer``, ``lbn_egress`` (one per host) and
``lbn_cpl_tracker`` with its parts ``lbn_trk_host``, ``lbn_trk_free_list`` and
the package ``lbn_trk_pkg``.

Deframer
--------

The deframer decodes one beat per cycle and never stalls. Slot 0 of beat 0 is
the flit header and is skipped. A segment in progress continues from the first
slot of the next beat, across flit boundaries, first with the fourth header
word of a 4 DW header and then with its data slots. At most one prefix is
decoded per beat. It is taken from the first slot after the segment in
progress, and every slot after the end of the segment it opens is padding.

.. list-table:: Deframer pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Slot positions of the continuing and the new segment, prefix decode,
       completion lookup request to the tracker
   * - 1
     - Register only
   * - 2
     - Tracker answer, data slots packed for the store, header entry built,
       commit or drop decided, CTRL and MGMT slots
   * - Output
     - Registered store writes, commits, credit returns and messages

Data slots of the continuing and the new segment of one host are packed into
one store write of up to four slots, since the packer keeps one host's
segments of a beat in one class. A beat can end one TLP and carry a whole
header-only TLP of the same host, so each host has a one-entry holding
register and the second commit goes to the store one cycle later. CTRL and
MGMT messages leave from stage 2, so they keep their place relative to the
TLPs around them.

A TLP is dropped without writing any of its data when its host is not up at
the prefix (``hs_ctrl.up`` low) or when it is a completion that the tracker
does not match. Its header credit and data slots are returned on
``dfr_cm_rel_*`` when its last slot has passed. The drop decision is known
before the first data slot is written, so a dropped TLP never needs an abort.

The host state manager takes a CTRL message 3 cycles after its prefix is
decoded and raises ``hs_ctrl.up`` 2 cycles later, while the far die may place
its first TLPs right behind its HOST_UP. The deframer therefore notes, per
host, whether the last CTRL message decoded for it was HOST_UP. A posted or
non-posted TLP that follows such a message is kept while ``hs_ctrl.up_armed``
shows that the host will go up on it. A completion in that window can only
belong to the host's previous session and is dropped. A link reset clears the
notes.

On ``link_reset`` the beat of that cycle is discarded and no lookup is issued
for it. Stage 0 expects a prefix again, starting with the next beat. The two
beats already in stages 1 and 2 have had their lookups answered by the
tracker, so they are finished normally and their commits reach the egress up
to 3 cycles after ``link_reset``. A segment still open after them is cut, and
``dfr_eg_abort`` pulses for its host 3 cycles after ``link_reset`` to drop the
data it has written. No credit is returned for the TLPs of the old link,
because the credit manager restarts its counters. For the same reason CTRL and
MGMT messages that leave stage 2 in the cycle of ``link_reset`` or the next
one are dropped.

Egress
------

Each egress contains an ``lbn_tlp_store`` with 640 header entries and 1,024
data slots. The deframer owns the store write port. Local completions
(Unsupported Request from the ingress, Completer Abort from the tracker) are
committed in cycles without a deframer commit, alternating between the two
sources, with ``local_cpl`` set and no data. The write port, including the
abort, is registered at the egress input, so the ring accounting of the store
starts from a flop. This adds one cycle to every TLP from the link.

The dispatcher picks one head per cycle, round robin over the classes whose
head is valid, eligible by the store's ordering rule and covered by the
controller's credits (one header, and data credits equal to the data slots).
A class that lacks credits does not block the others. Credits are loaded from
``host_egr_cred_*_init`` in the first cycle of ``host_link_up``, a zero value
meaning infinite, and are cleared while the link is down. The header goes to
a registered output, and the data is read four slots at a time into a
four-entry beat FIFO that feeds the 256-bit data channel. The header and the
data of the next TLP are not started before every data read of the current one
has been issued.

A TLP is released in the store two cycles after its last data read, or after
its pop if it has no data. The release reported by the store becomes
``eg_cm_rel_*``, except for local completions, which did not cross the link.
``eg_cm_cpl_free_*`` is the free space of the Cpl ring.

``hs_ctrl.egr_flush`` drains the store instead of clearing it. Every eligible
head is popped and released without going to the port, ignoring credits,
until the store is empty, so TLPs that crossed the link still return their
credits. A TLP already handed to the port is finished, unless the port itself
has gone down.

When ``host_hot_reset`` is high or ``host_link_up`` is low, the TLP in progress
on the port is abandoned. From the next cycle the header and data valids are
held low, the remaining data reads still run, their beats are dropped, and the
TLP is released as usual. No new TLP starts until the last of those beats has
left the beat FIFO, so a controller that comes back never sees a beat of a TLP
from before its reset.

``hs_ctrl.reinit`` takes the partition into the store, which empties it. No
head is picked in that cycle. A release still in the two-cycle pipeline is
dropped, and the TLP still being read is read to its end without a release,
because the store no longer holds it. A TLP from the link whose data writes
began before the reinit is not written further, and its commit is dropped,
so the new rings start with aligned data and header tails.

A ``link_reset`` marks the store content as stale until the egress is empty.
It also lowers ``eg_hs_empty`` for 5 cycles, which covers the last commits
and the abort from the deframer and the input register. While the content is stale, P and NP heads
are popped and released without going to the port as soon as they are
eligible, and controller credits are not needed for them. Cpl heads still go
to the port under the usual rules. These completions were matched by the
tracker on arrival, so their entries are already closed and dropping them
would leave the request with no completion at all. Local completions take the
same path. A TLP already handed to the port is finished. Releases of stale
TLPs are not reported on ``eg_cm_rel_*``, because the link credits restarted
from the ring sizes at the reset. The host state manager keeps the host down
until ``eg_hs_empty``, so no TLP of the new link is written while stale
content remains.

.. list-table:: Measured latency
   :header-rows: 1

   * - Path
     - Cycles
   * - Beat 0 at the deframer to header valid at the port, header-only posted
       TLP, idle port
     - 6

Completion tracker
------------------

The tracker has one ``lbn_trk_host`` per host. Each has 512 entries, a free
list, four RAMs with one writer each and a flop array of entry states.

.. list-table:: Entry storage per host
   :header-rows: 1

   * - Store
     - Written by
     - Contents
   * - Static RAM, 512 x 52
     - Allocation
     - Original tag, requester ID, TC, IDO, RO, NS, lower address, byte count
   * - Grant RAM, 512 x 21
     - Grant
     - Reservation given at grant (header entries, data slots)
   * - Dynamic RAM, 512 x 34
     - Lookup pipeline
     - Remaining byte count and remaining reservation, valid in states
       PARTIAL and QUARANTINE
   * - Scan RAMs, 2 x 256 x 19
     - Allocation
     - Timestamp, read only by the scanner, one RAM per scan lane
   * - Flops, 512 x 7
     - All
     - State, timed out, sweep mark, link-reset mark, scan operation queued

.. list-table:: Entry states
   :header-rows: 1

   * - State
     - Meaning
   * - FREE
     - In the free list
   * - QUEUED
     - Allocated at the ingress store write, not yet granted
   * - SENT
     - Granted, no completion yet
   * - PARTIAL
     - Granted, some completions arrived
   * - EXPIRED
     - Timed out before the grant, ``trk_arb_expired`` set, waits for the
       arbiter's discard
   * - QUARANTINE
     - Timed out after the grant, waits until the remaining bytes have arrived
   * - LATE_OWED
     - Timed out after the grant and met by a late completion before its
       Completer Abort was queued. The reservation is already released, and
       the dynamic word holds the abort's byte count beside the bytes still
       to come

The free list hands out indices 0 to 511 from a counter after reset, so it
needs no fill. Freed indices go to a 512-entry RAM FIFO, and two prefetch
registers keep the head visible with back-to-back allocations. Reset and a
local-down clear load indices 0 and 1 into the prefetch registers, so the head
is valid in the first cycle. ``trk_ing_free_count`` counts the counter, the
RAM, a read in flight and the prefetch registers, and is never above zero
while the head is empty.

Reservation
~~~~~~~~~~~

An entry holds one Cpl header entry from its allocation and adds
``arb_trk_grant_hdr`` and ``arb_trk_grant_slots`` at grant. The grant values
are taken as the reservation made at grant, the same amounts as
``arb_cm_resv_*``, without the header taken at ingress. Each matching
completion that is not the last unreserves its own header and data slots,
limited to what the entry still holds. The last completion, the Completer
Abort of an expiry or far-lost, and a local-down release the whole remainder.
Releases of the four hosts are summed per host and leave on
``trk_cm_unreserve_*`` in turn, one host per cycle.

Lookup and the read-modify-write pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every change to an entry after allocation and grant goes through one
two-stage pipeline per host. Stage 0 chooses an operation and reads the three
entry RAMs. Stage 1 reads the state flops, decides, writes the dynamic RAM and
the state, pushes the free list and the Completer Abort queue, and registers
the lookup answer, which reaches the deframer two cycles after its request.
The dynamic RAM word written in stage 1 and a grant of the same or the
previous cycle are forwarded to the next operation. An allocation is not
forwarded. A scan operation left over from an entry's previous use that meets
its new allocation in stage 0 is dropped instead, and a sweep mark on the new
entry is queued again at its next visit.

.. list-table:: Pipeline operations, in priority order
   :header-rows: 1

   * - Operation
     - Source
     - Action in stage 1
   * - Lookup
     - Deframer, never delayed
     - Match, late or stray (table below)
   * - Discard
     - Arbiter, eight-entry queue
     - EXPIRED to FREE, otherwise nothing
   * - Expire
     - Scanner, one 256-entry queue per lane, issued only with room for its
       abort
     - For a timed-out entry, QUEUED to EXPIRED, SENT or PARTIAL to
       QUARANTINE, LATE_OWED to QUARANTINE or FREE, one Completer Abort
   * - Far lost
     - Scanner during a sweep, same queues
     - Completer Abort for QUEUED, SENT, PARTIAL and LATE_OWED, then FREE for
       every state

A tag matches an entry when Tag[9] and Tag[8] differ (tags 256 to 767), the
entry index is Tag[9] followed by Tag[7:0], and the completion's requester ID
equals the request's. A completion carries ``4 x length - lower address[1:0]``
bytes. It is the last one when its status is not successful, when it has no
data, or when it carries at least the remaining byte count.

.. list-table:: Completion outcomes
   :header-rows: 1

   * - Entry state and ID check
     - Response
     - Entry
     - Event
   * - SENT or PARTIAL and timed out, or LATE_OWED, ID matches
     - No match, TLP dropped
     - LATE_OWED, remaining bytes reduced (to zero if last), reservation
       released
     - ``late_cpl``, header logged
   * - SENT or PARTIAL, ID matches, last
     - Match, original tag restored
     - FREE, whole reservation released
     - None
   * - SENT or PARTIAL, ID matches, not last
     - Match, original tag restored
     - PARTIAL, remaining bytes reduced, own header and slots released
     - None
   * - QUARANTINE, ID matches, last
     - No match, TLP dropped
     - FREE
     - ``late_cpl``, header logged
   * - QUARANTINE, ID matches, not last
     - No match, TLP dropped
     - Remaining bytes reduced
     - ``late_cpl``, header logged
   * - Any other state, tag outside 256 to 767, or ID differs
     - No match, TLP dropped
     - Unchanged
     - ``stray_cpl``, header logged

Timeout scan
~~~~~~~~~~~~

The scanner has two lanes, for indices 0 to 255 and 256 to 511. A scan
pointer common to all hosts and lanes visits offset ``cycle mod 256`` of both
lanes of every host, so each entry is visited every 256 cycles. A time counter
in half units advances when the pointer wraps, by 1, or by 64 with
``cfg_test_time``. An entry allocated at an offset that the scanner has not
passed in the current half period, or reads in the allocation cycle, gets the
current time as its timestamp, and one allocated at an offset already passed
gets the next one. The visit in the allocation cycle is skipped. An entry in
QUEUED, SENT or PARTIAL times out at the first visit where ``now - timestamp
>= 2 x cfg_timeout``, which falls between ``512 x cfg_timeout + 1`` and
``512 x cfg_timeout + 256`` cycles after the allocation. The time counter has
19 bits, so the largest programmable timeout still compares correctly.

The timeout is decided at the visit itself, in the entry's flags, so neither
lookups nor a port that holds aborts back can delay it. From that cycle a
lookup of the entry is late. A lookup in stage 1 in the same cycle as the
visit also counts as late, so exactly one of the two wins. The visit queues an
expire operation in its lane's queue. A flag per entry allows at most one
queued operation per entry, so a lane queue of 256 always has room and no
operation is left for a later visit. The pipeline takes the two lanes' queues
in turn. The expire operation sends the Completer Abort and moves the entry out
of its live state. A late completion that arrives before it takes the entry to
LATE_OWED, which keeps the abort's byte count, and the expire operation then
sends that count.

Aborts leave the tracker at one per cycle while the egress takes an abort in
every cycle and the host's pipeline has no lookups or discards. An abort with
no other abort of its host owed leaves at most 4 cycles after its timeout.

The Completer Abort has status CA, completer ID 0, no data, the request's
requester ID, original tag, TC, attributes and lower address, and the
remaining byte count (4,096 encoded as 0). ``trk_hs_expired_over`` is raised
while the number of QUARANTINE entries is at least ``cfg_expired_limit``. A
limit of 0 disables it.

Host and link events
~~~~~~~~~~~~~~~~~~~~

.. list-table:: Events
   :header-rows: 1

   * - Event
     - Action
   * - ``hs_ctrl.far_lost`` rising
     - Every entry that is not FREE is marked. The scanner sweeps the marked
       entries within one pass, sending one Completer Abort for each QUEUED,
       SENT or PARTIAL entry, and frees them all. Entries allocated after the
       edge are not touched.
   * - ``hs_ctrl.local_down`` rising
     - Every entry of the host is freed at once with no completion, queued
       aborts are dropped, and the host's whole outstanding reservation is
       released.
   * - ``link_reset``
     - Every entry of every host that is not FREE, and an entry allocated in
       the same cycle, is marked and swept as for ``far_lost``. QUEUED, SENT
       and PARTIAL entries get exactly one Completer Abort each. EXPIRED and
       QUARANTINE entries are freed without one, since their late
       completions and discards can no longer arrive. The marked entries
       release no reservation, because the credit manager clears its own
       reservations at the reset, and reservations waiting to leave on
       ``trk_cm_unreserve_*`` are dropped.

``trk_hs_sent_empty`` is registered. It is high when the host has no entry in
SENT or PARTIAL, no entry waiting for a far-lost or link-reset sweep, no
timed-out entry whose abort is still owed, and no Completer Abort waiting for
the egress. The host state manager therefore sees
the host busy until every abort of a sweep has been handed to the egress,
which takes up to one scan period.

Verification
------------

``make test`` runs both testbenches below. Each prints its seed and a PASS or
FAIL line.

.. list-table:: Unit tests
   :header-rows: 1

   * - Testbench
     - Coverage
   * - ``lbn_cpl_tracker_tb``
     - Random allocation, grant and completion with splits at 64-byte
       boundaries, error status, header-only and stray completions. 512
       outstanding reads on all four hosts at once. All 2,048 entries timing
       out within one scan period, twice: with the aborts held back by the
       egress for the whole period and a late completion sent to every sent
       entry of host 0 just past its bound, and with the egress taking an
       abort in every cycle, where an abort with none owed before it must
       leave within 4 cycles of its timeout. Every abort is checked against
       its timeout plus the cycles its host spent on lookups, discards, a
       held egress and the aborts that left before it. Every timeout of every
       test is checked against the window of 512 x T + 1 to 512 x T + 256
       cycles. Timeouts of sent and unsent
       entries, quarantine with entry reuse, discards, late completions. A
       completion sent at every offset across its own timeout window, exactly
       one outcome each, with the lookup in stage 1 in the cycle of the
       timeout at least once and the outcome checked against the cycle order
       at every offset. Far
       lost and local down. Link reset with queued, sent, partial, expired and
       quarantined entries on every host and an allocation in the reset
       cycle, checked for exactly one Completer Abort per live entry, freed
       quarantine, no reservation release and ``trk_hs_sent_empty`` low
       while an abort is owed. Free counts, events, expired bits and
       reservation totals are compared with the model at quiet points.
   * - ``lbn_rx_tb``
     - Deframer and four egress ports fed with a slot stream built from the
       packer rules, with link credits, random controller credits and
       backpressure, local completions, stray completions and a host that is
       down. Per-class order, posted ordering, payload, last markers,
       credit returns and messages are checked. A link reset phase stops the
       ports with local completions queued, cuts a segment in the middle and
       checks that one abort is issued, that only completions and at most one
       TLP per port already handed over reach the ports, that no credit is
       returned after the reset and that every ring is back to its full size.
       Traffic then resumes with fresh link credits. A HOST_UP is followed
       in the next beats by a request, a write, a completion and another
       write for a host whose model goes up 2 cycles after it takes the
       message, and by TLPs for a host that is not armed. The request and
       writes must reach the port and the others must be dropped. Against a
       copy of the RTL that judges every TLP on ``hs_ctrl.up`` alone, the
       three TLPs are lost.

Known limits
------------

A completion is matched, and its tracker entry updated, when its prefix is
decoded. If a link reset cuts such a completion before its last data slot,
its data is lost and the request receives no completion for those bytes. When
the cut completion was the last one of its request, the request receives no
completion at all.

The discard queue holds eight entries. It can overflow only if one host's
completions fill every cycle while the arbiter discards more than eight
expired requests of that host, which the assertions report.
