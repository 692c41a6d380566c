Receive side
============

The receive side takes the flit beats that the link RX has accepted, unpacks
their slots, writes each TLP into the egress store of its host and sends it to
the host port under the controller's credits. Completions are matched against
the completion tracker on the way in. The tracker also keeps the timeout of
every non-posted request that the local hosts send to the far die.

The RTL is in ``lbn_deframer``, ``lbn_egress`` (one per host, with its local
completion unit ``lbn_egress_local``) and ``lbn_cpl_tracker`` with its parts
``lbn_trk_host``, ``lbn_trk_free_list`` and the package ``lbn_trk_pkg``.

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
       end and nullify of an open completion
   * - 1
     - Completion lookup request, end and nullify to the tracker from
       registers, host test of a completion
   * - 2
     - Register only
   * - 3
     - Tracker answer, data slots packed for the store, header entry built,
       commit or drop decided, CTRL and MGMT slots
   * - Output
     - Registered store writes, commits, credit returns and messages

Data slots of the continuing and the new segment of one host are packed into
one store write of up to four slots, since the packer keeps one host's
segments of a beat in one class. A beat can end one TLP and carry a whole
header-only TLP of the same host, so each host has a one-entry holding
register and the second commit goes to the store one cycle later. CTRL and
MGMT messages leave from stage 3, so they keep their place relative to the
TLPs around them.

The header entry of a completion that the tracker matches carries the tracker
index of its request (``trk_idx``), which is Tag[9] followed by Tag[7:0] of
the link tag as the tracker decodes it (header bit 23 and bits 79:72), and
the live bit of the lookup answer (``trk_live``). The egress uses both to
keep a Completer Abort behind the completions of its own request (see Local
completions).

Each host has one open TLP register: its class, the data slots not yet
carried, its header entry, whether its header is in the store and whether it
is being discarded. A first segment opens it, continuation segments carry
more of its data, and the segment with ``end`` set or a nullify marker closes
it. The header goes to the store as soon as it is whole, in the beat of the
prefix or, for a 4 DW header whose last word falls in the next beat, one beat
later. The data follows at the store's write pointer for the class, which is
right behind the header's allocation because no later TLP of the same ring is
sent while one is open.

.. list-table:: Segments against the open TLP of their host
   :header-rows: 1

   * - Segment
     - Host state
     - Action
   * - first
     - nothing open
     - open, header to the store, data written
   * - first
     - open
     - protocol error, dropped
   * - continuation
     - open, same class, no more slots than left
     - data written, closes on ``end``
   * - continuation
     - nothing open, other class, or too many slots
     - protocol error, dropped
   * - nullify
     - open, same class
     - closes the TLP, ``dfr_eg_abort`` for the host
   * - nullify
     - nothing open
     - dropped, not counted
   * - nullify
     - open, other class
     - protocol error, dropped

Protocol errors pulse ``dfr_proto_err``, which counts in SEGMENT_ERR_COUNT.
A nullify marker is handled in every host state, including while the host is
down, so the open TLP always closes.

A TLP is dropped without writing any of its data when its host is not up
(``hs_ctrl.up`` low) or when it is a completion that the tracker does not
match. A posted or non-posted TLP is tested in stage 0, and a completion in
stage 1, the cycle of its lookup, so no lookup reaches the tracker for a host
that is down. Its header credit and data slots are returned on
``dfr_cm_rel_*`` at once, and the host's open TLP is put in discard mode, so
its later segments are passed over without writing and without returning
credits. An open TLP that is being written is cut when its host goes down or
its far host is lost. ``dfr_eg_abort`` then pulses for the host and the TLP
enters discard mode. Each beat is judged by the host state of the cycle in
which it was in stage 1, where its lookup, end and nullify went to the
tracker. The beats decoded before the host event are written, and every later
beat of an open TLP is cut. An abort makes the store count the missing slots
of the TLP as written, so the egress frees the whole allocation when it ends
the TLP.
Credits of a cut TLP whose header had not yet reached the store are returned
by the deframer instead. Credit returns are counted per host and class and
sent one TLP per cycle.

The packer never puts data of another segment of the host in the beat of a
nullify marker, and an abort never meets a store write of its host.

``trk_dfr_cut`` asks the deframer to end the open completion of a host. The
open TLP goes into discard mode at once, so none of its later data is
written. Its ``dfr_eg_abort`` waits for a cycle in which the host has no store
write, no commit from the beat in stage 3 and no TLP of another class crossing
into the next beat, because the abort also ends every other TLP of the host
that still misses data. A header held over from the beat before does not
delay it, since that TLP misses no data unless it crosses into the next beat.
The abort must reach the store before the next completion of the host is
committed, or it would end that completion and leave the cut one counted as
whole, and the deframer checker asserts that no completion of the host is
committed while its abort is owed. A cut that finds no completion being
written for the host is ignored.

The wait is bounded by the cut completion itself. A beat that carries a
segment of it holds nothing else of the host, because the packer keeps one
host's segments of a beat in one class and no completion passes the open one.
The abort therefore leaves at the latest in the stage 3 cycle of the cut
completion's next segment, whether that is a continuation, its end or a
nullify marker. The tracker applies an end before a timeout of the same cycle,
so a cut arrives at the latest in the cycle after the end of its completion
was reported, while the ending beat is still in stage 2. When the last segment
runs from one beat into the next and the next completion of the host starts in
the second beat, that completion is committed after the abort. The checker
asserts both rules (``a_cut_abort_by_segment`` and ``a_cut_not_after_end``).

The host state manager takes a CTRL message 4 cycles after its prefix is
decoded and raises ``hs_ctrl.up`` 2 cycles later, while the far die may place
its first TLPs right behind its HOST_UP. The deframer therefore notes, per
host, whether the last CTRL message decoded for it was HOST_UP. A posted or
non-posted TLP that follows such a message is kept while ``hs_ctrl.up_armed``
is high. That flag is high from the moment this die has sent its own HOST_UP
while the host waits in DOWN, so it already holds when the far HOST_UP and the
TLPs behind it are decoded, and the host goes up on that message. A completion in that window can only
belong to the host's previous session and is dropped. A link reset clears the
notes.

On ``link_reset`` the beats in stages 0 and 1 are discarded, and no lookup,
end or nullify of theirs reaches the tracker. Stage 0 expects a prefix again,
starting with the next beat. The two beats already in stages 2 and 3 have had
their lookups made, so they are finished normally and their commits reach the egress up
to 3 cycles after ``link_reset``. Every TLP still open after them is cut, and
``dfr_eg_abort`` pulses for its host 3 cycles after ``link_reset``. No credit is returned for the TLPs of the old link,
because the credit manager restarts its counters. For the same reason CTRL and
MGMT messages that leave stage 3 in the cycle of ``link_reset`` or the next
one are dropped.

Egress
------

Each egress contains an ``lbn_tlp_store`` with 640 header entries and 1,024
data slots for the TLPs from the link, and an ``lbn_egress_local`` for the
completions made on this die (see Local completions). The deframer owns the
store write port. Its output registers drive the store write port, including
the abort, so the ring accounting of the store starts from a flop without a
register of its own in the egress.

The dispatcher picks one head per cycle, round robin over the classes whose
head is valid, eligible by the store's ordering rule and covered by the
controller's credits (one header, and data credits equal to the data slots),
and over the local completions. The pick takes the ordering rule from flops. A
P head is always eligible, and so is a local completion, because the ordering
rules bind only TLPs that crossed the link. Every other NP or Cpl head is
eligible when the store holds no P TLP, counted in a register from the commits
and P pops of the cycle before, or when the same head was eligible by the
store's rule in the cycle before and was not popped. A P TLP committed after a
head is younger than it, so the registered rule never lets a head pass a P TLP
that the store's rule holds it behind. A head that becomes eligible only
through a P pop, or that arrives while P TLPs are held, goes one cycle later
than the store's rule would allow. On an idle link no P TLP is held, so the
latency is that of the store's rule. A head is offered once its first port
beat (two slots, or all of a shorter TLP) is in the store. A local completion
has no data and is not held by this test, so it can follow a TLP whose header
has gone to the port while that TLP still waits for data. A class that lacks
credits does not block the others. The pick reads this test, and the test that
all data of the head is in the store (used when the head is dropped), from one
register per class. Both are formed a cycle ahead for the head of the next
cycle, from the written count of the next cycle, once for the case that the
class is popped and once for the case that it is not, and the pop selects. The
store supplies the data slots of the next cycle's head for both cases. The
registers hold exactly the result that the test would give in the next cycle,
so they add no latency and cost no pick. Credits are loaded from
``host_egr_cred_*_init`` in the first cycle of ``host_link_up``, a zero value
meaning infinite, and are cleared while the link is down. The header goes to a
registered output, and the data is read into a four-entry beat FIFO that feeds
the 256-bit data channel as it arrives, four slots at a time, or two when
fewer are in the store, so every port beat is whole. The next TLP is not
started before every data read of the current one has been issued, except a
local completion. Such a completion is not picked in a cycle in which the
current TLP ends. The pick reads this from a register that is set a cycle
ahead when at most one read of the current TLP is left and all of its slots
are in the store, and from the register that marks a discontinue beat as owed.
A local completion therefore never waits for data that has not arrived. The
exception is a completion in the reader with the requester ID and tag of the
local completion. The Completer Abort of a timed-out request must follow the
discontinue beat of its cut completion, and the deframer can hold that abort
back for a while, so the local completion waits until the reader has ended. A
local completion held this way does not hold the head of the other local
queue. The requester ID and tag of the TLP being read are kept in a register
from the start of its reads.

``lbn_egress_track`` follows the store writes. Per class it counts slots
committed, written and popped since the last partition load, and it keeps one
dead flag per header entry. An abort marks the last committed TLP of a class
dead when some of its slots are missing. A dead head is popped and released
without going to the port. The dead flag of each head is held in a register
for the pick. The flags at the current and at the next pop position are both
read, the flag writes of the cycle are applied to them, and the pop selects
one. A TLP whose reads have started and that dies stops
reading, and once its reads are back a beat with ``host_egr_data_last`` and
``host_egr_data_discontinue`` set and zero data goes into the beat FIFO.

A TLP is released in the store two cycles after its last data read or its
discontinue beat, or after its pop if it has no data or is dropped. The whole
allocation is released in every case. The release reported by the store becomes
``eg_cm_rel_*``. ``eg_cm_cpl_free_data`` is the free data space of the Cpl
ring, and ``eg_cm_cpl_free_hdr`` its free header entries less the local
completions held (see Local completions).

``hs_ctrl.egr_flush`` drains the store instead of clearing it. Every eligible
head is popped and released without going to the port, ignoring credits,
until the store is empty, so TLPs that crossed the link still return their
credits. The local heads are dropped in the same way until the local queues
are empty. A head whose data is still arriving is dropped only once all of it is
in the store or the TLP is dead, so its credits are never returned while its
sender still owes data. A TLP already handed to the port is finished, or ends
with a discontinue beat if it dies, unless the port itself has gone down.

When ``host_hot_reset`` is high or ``host_link_up`` is low, the TLP in progress
on the port is abandoned. From the next cycle the header and data valids are
held low, the remaining data reads still run, their beats are dropped, and the
TLP is released as usual. No new TLP starts until the last of those beats has
left the beat FIFO, so a controller that comes back never sees a beat of a TLP
from before its reset.

``hs_ctrl.reinit`` takes the partition into the store, which empties it. No
head is picked in that cycle, and a commit in that cycle is lost with the old
content. At the end of a quiesce the host state
manager pulses ``reinit`` in the cycle after it sees ``eg_hs_empty`` high, so
``eg_hs_empty`` is also low while a local completion is offered, which would
otherwise be taken in the reinit cycle. No link TLP of the host can arrive
then, because the far die has no credit of the new epoch before this die has
re-initialized. A release still in the two-cycle pipeline is dropped, and the
TLP still being read ends with a discontinue beat and without a release,
because the store no longer holds it. The slots that the last link TLP of a
class still missed at the reinit are counted, and that many slots are cut from
the front of the later writes of the class. The write that ends the old TLP
can also carry the first data of the next TLP of the ring, and that data then
lands at the start of the new ring, in line with its header. A count left from
an earlier reinit is kept, since the store no longer knows the TLP. An abort
of the host ends the old TLP and clears the count, and it still reaches the
store, where that class has no slot missing. Other classes write as usual,
since a whole TLP of another class may pass the open one.

A ``link_reset`` marks the store content as stale until the egress is empty.
It also lowers ``eg_hs_empty`` for 5 cycles, which covers the last commits
and the abort from the deframer. While the content is stale, P and NP heads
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

Local completions
~~~~~~~~~~~~~~~~~

The completions made on this die, the Unsupported Request of the ingress and
the Completer Abort of the tracker, are held in ``lbn_egress_local`` and never
enter the store, so the Cpl ring holds completions from the link only. A local
completion waits for no posted TLP and may pass the completions of other
requests. An abort must not pass a completion of its own request, so an abort
whose request still has a completion in the Cpl ring is parked until that
completion has been popped.

.. list-table:: Local completion storage per host
   :header-rows: 1

   * - Store
     - Contents
   * - Direct queue, RAM FIFO 640 x 96
     - URs, and aborts whose request has no completion left in the Cpl ring
   * - Released queue, RAM FIFO 640 x 96
     - Parked aborts whose completion has been popped
   * - Sequence RAM 512 x 32, and a valid flop per tracker entry
     - Ring sequence of the last completion of the entry's request written
       into the Cpl ring
   * - Park RAM 1024 x 96, and a valid flop per slot
     - Parked aborts, at the ring sequence of the completion they wait for,
       modulo 1024

Headers are held as their first three DW, and DW3 of a local completion is
zero at the port.

Every completion header that the deframer writes into the Cpl ring takes the
value of a 32-bit write sequence, which then advances, and every pop of the
Cpl ring head, sent or dropped, advances a 32-bit pop sequence. A completion
of sequence s has left the ring once s minus the pop sequence is negative as
a signed 32-bit number. Both sequences restart at 0 at a reinit, which
empties the ring.

A completion written with ``trk_live`` set sets the valid flop of its tracker
entry and writes its sequence into the sequence RAM, so the record names the
last completion of the request in the ring. A completion whose lookup ended its
request is not recorded, because no abort of that request can follow it. A
reinit clears every flop, and nothing else does. A record therefore outlives
its request, and the entry's next request reads it only when that request
matched a completion of its own, whose write replaced it. The abort says so
with ``trk_eg_ca_follows``, which the tracker sets when the entry was in a
state other than SENT, QUEUED and EXPIRED at the abort's decision. An abort
without it never reads the record. A completion matched but then dropped by
the deframer before its write leaves the earlier request's record in place,
so such an abort can wait for that request's completion, but never passes one
of its own.

The egress takes one local completion per cycle, in a cycle in which no header
from the link is written into the host's store and the direct queue has room
for it beside the completion in stage 1. URs and aborts are taken in turn when
both wait, and a full direct queue holds back the ingress's UR queue and the
tracker's Completer Abort queue. An abort comes with the entry index of its
request (``trk_eg_ca_idx``), and its take reads the entry's record. Every
completion of the request that the tracker matched before it decided the abort
has been written into the ring and recorded by then. The tracker gives the
entry to a new request only after the take, so no completion of a later
request can replace the record before the take reads it. The tracker's latency
gives this with a margin of only 1 to 3 cycles. The egress checker keeps the
requester ID and tag of every completion in the Cpl ring and asserts that no
local completion is sent while one with its requester ID and tag is still
there. A later completion of a request cannot be written into the ring, and
the host cannot reuse the tag of a request still waiting for its completion,
so a match is a completion of the same request.

In the cycle after the take, stage 1 parks an abort marked to follow whose
record is valid and
whose recorded completion has not left the ring by the end of that cycle, a
pop in that cycle included. Every UR and every other abort is written into the
direct queue. A parked abort is written into the park RAM at its recorded
sequence modulo 1024, and the slot's valid flop is set. Every pop of the Cpl
ring tests the slot of the popped sequence. When its flop is set, the slot is
read in the cycle of the pop, the abort is written into the released queue in
the next cycle and the flop is cleared, so the abort is offered two cycles
after the pop at the earliest. The ring holds at most 640 completions from the
link, and each of them gates at most one abort, so live slots never collide.

The heads of the direct and the released queue are offered to the pick
separately, and the pick takes them in turn when both can go. A local head
needs one Cpl header credit. Its pop uses no store release and returns no link
credit.

The unit counts the local completions it holds: the one in stage 1, both
queues, the parked aborts and an abort on its way from the park RAM to the
released queue.
``eg_cm_cpl_free_hdr`` is the Cpl ring's free header entries less this count,
and 0 when the count is larger, so the NP credit rule sees the local
completions as occupying Cpl header entries. ``eg_hs_empty`` needs the count
at zero. A flush releases a parked abort when it drops the abort's completion,
and then drops the abort as well. A reinit restarts the sequences and clears
the records. Outside a flush it comes only with the egress empty, which the
egress checker asserts. The reinit at a DOWN_ACK can come while the flush still
drops local completions. It empties the ring under the parked aborts, so they
are dropped at once, and the queued ones leave through the flush as before.

The bound checker of the unit also asserts that no queue is written while
full, that no abort is parked into a valid slot and that the count of parked
aborts equals the number of valid slots.

Completion tracker
------------------

The tracker has one ``lbn_trk_host`` per host. Each has 512 entries, a free
list, entry RAMs with one writer each, four abort queues and a side queue of
scan operations, and a flop array of entry states.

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
       PARTIAL, CLOSING and QUARANTINE
   * - Scan RAMs, 4 x 128 x 24
     - Allocation
     - Timestamp and allocation bucket, read only by the scanner, one RAM per
       scan lane
   * - Abort queue RAMs, 4 x 512 x 20
     - Scanner
     - Abort operations of one bucket modulo 4 wanted by one scan cycle:
       bucket, generation, lane mask, far-lost mask, offset
   * - Side queue RAM, 128 x 16
     - Scanner
     - Operations that send no abort wanted by one scan cycle: generation,
       lane mask, far-lost mask, offset
   * - Flops, 512 x 11
     - All
     - State, timed out, sweep mark, link-reset mark, scan operation queued,
       abort owed, push deferred, header kept
   * - Return queue, flops 4 x 10
     - Abort take
     - Generation and index of an entry freed while its abort was owed

.. list-table:: Entry states
   :header-rows: 1

   * - State
     - Meaning
   * - FREE
     - In the free list, or waiting for the take of its Completer Abort before
       it goes there
   * - QUEUED
     - Allocated at the ingress store write, not yet granted
   * - SENT
     - Granted, no completion yet
   * - PARTIAL
     - Granted, some completions arrived
   * - EXPIRED
     - Timed out before the grant, ``trk_arb_expired`` set, waits for the
       arbiter's discard. An entry discarded before its expire operation
       ran is EXPIRED with its timeout still owed, and that operation sends
       its abort and frees it
   * - QUARANTINE
     - Timed out after the grant, waits until the remaining bytes have arrived
   * - LATE_OWED
     - Timed out after the grant and met by a late completion before its
       Completer Abort was queued. The reservation is already released, and
       the dynamic word holds the abort's byte count beside the bytes still
       to come
   * - CLOSING
     - Its last completion is matched and still open on the link. The
       dynamic word holds the bytes the request waited for before it
   * - ENDING
     - Timed out with its completion open on the link, which was cut and
       aborted, or which is last and sent in one segment. Waits for the end
       or nullify segment of that completion
   * - ENDED
     - Ended, waits for its next scan visit, or for the scan operation it
       still has queued, to return to the free list

The free list hands out indices 0 to 511 from a counter after reset, so it
needs no fill. Freed indices go to a 512-entry RAM FIFO, and two prefetch
registers keep the head visible with back-to-back allocations. Reset and a
local-down clear load indices 0 and 1 into the prefetch registers, so the head
is valid in the first cycle. ``trk_ing_free_count`` counts the counter, the
RAM, a read in flight and the prefetch registers, and is never above zero
while the head is empty.

The egress parks a Completer Abort behind the completion recorded for its
entry, so an entry must not serve a new request before the egress has taken
its abort. The abort owed flop of an entry is set when stage 1 pushes the
entry's abort into the abort queue and cleared when the egress takes it
(``eg_trk_ca_ready`` with ``trk_eg_ca_valid``). The take is registered and
applied a cycle later. An entry is pushed into the free list at the later of
its own free in stage 1 and the take of its abort:

* When stage 1 frees an entry whose abort is owed, or pushes the abort in the
  same operation, the entry becomes FREE but its index is not pushed. Its
  push deferred flop is set instead.
* When a take is applied to an entry with push deferred set, the index is
  written into the return queue. The return queue pushes into the free list
  in every cycle in which stage 1 does not.
* When the take comes first (an entry still in QUARANTINE, EXPIRED, ENDING
  or ENDED), the later free pushes as usual. A take applied in the cycle of
  the free counts as first.

A FREE entry waiting for its take is not in the free list, so it is not
counted in ``trk_ing_free_count`` and holds back the NP credits of its host.
It is swept, timed out and looked up as any other FREE entry. The take needs
no pipeline cycle, so it never delays an abort. The return queue holds four
indices, and an abort is offered only while the queue and the registered take
leave room for the index its take may return. No other take comes while an
abort waits, so the offer is never withdrawn. A local-down clear empties the
abort queue and restarts the free list, so it also clears every abort owed and
push deferred flop, ignores a registered take and drops the return queue by
generation. A link reset leaves both flags and the return queue as they are,
because the abort queue and the free list keep their contents.

Grant
~~~~~

The tracker registers ``arb_trk_grant_*`` per host, because the index and
sizes arrive late from the arbiter and fan out to every entry. A host applies
a grant one cycle after the arbiter sends it, and finds the entry QUEUED. A
grant never reaches a host in the cycle of its ``hs_ctrl.local_down``, since
the arbiter grants only while the host is up. A grant that arrives in a cycle
of ``link_reset`` is not registered, because the credit manager drops its
reservation in that cycle.

``trk_arb_expired`` is set for an EXPIRED entry and for a QUEUED entry whose
timeout the scan has decided, from the cycle after the decision. The arbiter
sends an NP only when its bit was clear in the cycle of the decision, so the
timeout was decided no earlier than the cycle in which the grant reaches the
tracker. The expire operation of that timeout reaches stage 1 at least three
cycles after the decision, one cycle after the host has applied the grant,
and it quarantines the entry as a sent one. The arbiter discards an NP whose
bit is set. The discard can reach the entry before its expire operation, and
then moves it from QUEUED to EXPIRED and leaves the timeout owed. The expire
operation sends the abort and frees the entry, whose header entry is released
at the abort's take (see Reservation). Each case gives exactly one Completer
Abort.

Reservation
~~~~~~~~~~~

An entry holds one Cpl header entry from its allocation and adds
``arb_trk_grant_hdr`` and ``arb_trk_grant_slots`` at grant. The grant values
are taken as the reservation made at grant, the same amounts as
``arb_cm_resv_*``, without the header taken at ingress. Each matching
completion that is not the last unreserves its own header and data slots
(its share), limited to what the entry still holds. The last completion, the
Completer Abort of an expiry, nullify or far-lost, and a local-down release
the whole remainder, except that an abort keeps one header entry of it. The
egress counts an abort as a local completion only from its take, so that
header entry stays reserved until the take and is released with it, through
the same delay as the other releases. A late completion that takes an entry to
LATE_OWED releases the reservation except one header entry in the same way,
and the entry's abort then releases nothing more at its push. An entry that
holds no header entry any more (its reservation used up by its completions)
keeps none. The header kept flop of the entry records the kept header entry,
and a link reset clears every such flop, because the credit manager drops its
reservations. Releases of the four hosts are summed per host and leave on
``trk_cm_unreserve_*`` in turn, one host per cycle.

The egress store counts a completion's header when it is committed and its
slots as they are written, so a share must not return to the credit manager
before then, or the space could be granted twice. Every release made in stage 1
of the pipeline passes a three-cycle delay, so it reaches
``trk_cm_unreserve_*`` no earlier than 6 cycles after the lookup request or
end signal that caused it. The store counts the data of that beat from 4
cycles after it, and a header held for a cycle from 5. The share of a
completion open on the link is held until its last beat.

The credit manager counts a Cpl header entry of a host as in use or spoken
for through three inputs: the ring size less ``eg_cm_cpl_free_hdr``, the
reservation it builds from ``ing_cm_np_write``, ``arb_cm_resv_*`` and
``trk_cm_unreserve_*``, and ``ing_cm_np_promised``. In every cycle these must
count every entry in use or spoken for, so an entry that moves between them
must appear at its destination no later than it leaves its source. Each input
shows a move at a fixed depth.

.. list-table:: Credit manager inputs for Cpl header entries
   :header-rows: 1

   * - Input
     - Shows a move from
   * - ``ing_cm_np_promised``
     - The cycle after a credit is given, an NP is written into the store, or
       a UR or ingress Completer Abort is taken by the egress
   * - ``ing_cm_np_write``
     - The cycle of the store write, counted in the reservation at once
   * - ``arb_cm_resv_*``
     - The cycle of the grant
   * - ``trk_cm_unreserve_*``
     - 5 to 8 cycles after the stage-1 operation that releases it
   * - ``eg_cm_cpl_free_hdr``
     - The cycle after a header is committed to the store, a ring entry is
       released, or a local completion is taken or sent

``eg_cm_cpl_free_hdr`` is formed from the store's header count and the local
count without a further register. An NP write is therefore counted twice for
a cycle, and a UR or ingress Completer Abort leaves the promise in the cycle
in which the local count shows it. A far completion's header is counted from
4 cycles after its lookup request (5 if held), at least one cycle before its
share is released. The one exception is the tracker's Completer Abort, whose
reservation is released at its push while the local count shows it only from
the cycle after its take. A bound checker on the top level asserts this
accounting, allowing for that exception.

Completions open on the link
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A completion whose data goes past the beat of its first segment is open on
the link until its last data slot or its nullify marker arrives. It is
matched, and its tag restored, at its lookup. Its bytes are taken off the
remaining count at once, so a later completion of the request meets the right
count, and they are given back if the completion dies. The deframer reports
each beat in stage 1, in beat order with the lookups.

.. list-table:: Deframer and tracker signals for open completions
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``dfr_trk_req_open``
     - in
     - With a lookup, the completion's data goes past this beat
   * - ``dfr_trk_req_split``
     - in
     - With a lookup, the completion is sent in more than one segment
   * - ``dfr_trk_end[h]``
     - in
     - The completion of host ``h`` that went past its first beat receives its
       last data slot in this beat
   * - ``dfr_trk_null_valid``, ``dfr_trk_null_host``
     - in
     - A nullify marker of the completion class for the host
   * - ``trk_dfr_cut[h]``
     - out
     - End the open completion of host ``h``, registered

Each host keeps one open completion register: the entry, whether it is split,
its share and its byte count. Only a completion that the lookup matches sets
it. Signals for a host with no open completion register are ignored, because
the deframer reports unmatched and discarded completions as well.

.. list-table:: Open completion outcomes
   :header-rows: 1

   * - Event
     - Entry before
     - Entry after
     - Completion
   * - Lookup, open, not last
     - SENT or PARTIAL
     - PARTIAL, bytes taken off, share held
     - None
   * - Lookup, open, last
     - SENT or PARTIAL
     - CLOSING, rest of the reservation released, share held
     - None
   * - End
     - PARTIAL or CLOSING
     - Unchanged or ENDED, share released
     - The completion, delivered whole
   * - Nullify
     - PARTIAL or CLOSING
     - QUARANTINE with the bytes still to come, or FREE if none
     - Completer Abort with the bytes before the completion
   * - Expire, split completion
     - PARTIAL or CLOSING
     - QUARANTINE with the bytes still to come, or ENDING if none. Cut
       requested
     - Completer Abort with the bytes before the completion
   * - End or nullify
     - ENDING
     - ENDED or FREE
     - None
   * - End or nullify
     - QUARANTINE
     - Unchanged, the register is freed
     - None

The end of an open completion is applied in stage 1 ahead of the operation of
that cycle, so a completion of the same request in the same beat sees the
entry after it. A nullify marker is an operation of its own with the priority
of a lookup, since one beat carries one prefix. Its entry is that of the
register, or that of an open lookup in stage 1. Scan operations are issued only
while the abort queue has two free places, so the abort of a nullify always
finds room.

The deframer sees a cut one cycle after the expire operation, before any beat
of the completion that the tracker has not seen from deframer stage 1 reaches
deframer stage 3, so none of its later data is written. If the end arrives first, it
is applied and the expire operation treats the completion as delivered. A completion sent in one segment is never cut,
because its abort could end another TLP of the host that is still being
written, and its remaining data is already on the link. Its expire operation
counts it as delivered: one that is not last is followed by the usual abort
for the bytes after it, and a last one takes its entry to ENDING without an
abort, since it ends the request. A sweep that meets such an ENDING entry
sends the abort, because the deframer then ends the completion itself.

ENDED and ENDING entries are not timed out. A lookup that meets CLOSING,
ENDING or ENDED is stray.

Lookup and the read-modify-write pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every change to an entry after allocation and grant goes through one
two-stage pipeline per host. Stage 0 chooses an operation and reads the three
entry RAMs. Stage 1 reads the state flops, decides, writes the dynamic RAM and
the state, pushes the free list and the Completer Abort queue, and registers
the lookup answer, which reaches the deframer two cycles after its request.
Beside the match, the answer carries ``trk_dfr_rsp_live``, which is low when
the lookup ends the request (a last completion that is not open) and high
otherwise.
The dynamic RAM word written in stage 1 and a grant applied in the same or the
previous cycle are forwarded to the next operation. An allocation is not
forwarded. An entry goes back to the free list only when no scan operation of
it is queued. An operation that would free an entry whose scan operation is
still queued, or is queued by the visit in the same cycle, leaves it in ENDED
instead, and the queued operation frees it. A scan operation therefore never
meets a later use of its entry. A free of an entry whose Completer Abort the
egress has not taken leaves the index to the take (see Completion tracker).

.. list-table:: Pipeline operations, in priority order
   :header-rows: 1

   * - Operation
     - Source
     - Action in stage 1
   * - Lookup
     - Deframer, never delayed
     - Match, late or stray (table below)
   * - Nullify
     - Deframer, never delayed, never with a lookup
     - Table of open completion outcomes
   * - Discard
     - Arbiter, eight-entry queue
     - EXPIRED to FREE, QUEUED with its timeout decided to EXPIRED,
       otherwise nothing
   * - Expire
     - Scanner, through the abort queue of the scan, issued only with room
       for its abort
     - For a timed-out entry, QUEUED to EXPIRED, SENT or PARTIAL to
       QUARANTINE, LATE_OWED to QUARANTINE or FREE, EXPIRED (discarded
       first) to FREE, one Completer Abort.
       ENDED to FREE
   * - Far lost
     - Scanner during a sweep, same queues
     - Completer Abort for QUEUED, SENT, PARTIAL, CLOSING and LATE_OWED, then
       FREE for every state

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
       released except one header entry
     - ``late_cpl``, header logged
   * - SENT or PARTIAL, ID matches, last, not open
     - Match, original tag restored
     - FREE, whole reservation released
     - None
   * - SENT or PARTIAL, ID matches, not last, not open
     - Match, original tag restored
     - PARTIAL, remaining bytes reduced, share released
     - None
   * - SENT or PARTIAL, ID matches, open
     - Match, original tag restored
     - Table of open completion outcomes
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

A late or stray event leaves its host together with the lookup response, and
``trk_rg_log_hdr`` is the header of the response of that cycle. The register
file therefore logs the header of the event it logs, in the cycle of the
event.

Timeout scan
~~~~~~~~~~~~

The scanner has four lanes of 128 entries, lane ``i / 128`` at offset
``i mod 128``. A scan pointer common to all hosts and lanes visits offset
``cycle mod 128`` of the four lanes of every host, so each entry is visited
once per pass of 128 cycles. A time counter of 20 bits, in quarter units of
the timeout, advances at every wrap of the pointer, by 1, or by 64 with
``cfg_test_time``. An entry allocated at an offset that the pointer has not
passed in the current pass, or reads in the allocation cycle, gets the current
time as its timestamp, and one allocated at an offset already passed gets the
time of the next pass. The visit in the allocation cycle is skipped. An entry
in QUEUED, SENT, PARTIAL or CLOSING times out at the first visit where
``now - timestamp`` reaches ``4 x cfg_timeout``, plus 64 with
``cfg_test_time``. When ``k`` passes are needed (``4 x cfg_timeout``, or
``ceil(cfg_timeout / 16) + 1`` in test mode) the visit falls between
``128 x k + 1`` and ``128 x k + 128`` cycles after the allocation.

Every pass steps the counter, also in test mode, so the next pass's time is
always the one the pointer meets at a passed offset. Without the extra step in
test mode a timeout of 11 would be decided 129 to 256 cycles after the
allocation, below the specified 480 ns. An age with bit 19 set is never due.
The largest threshold (4 x 66667 + 64) is below 2^19, and an entry stamped
with the next pass's time just before ``cfg_test_time`` is cleared would
otherwise time out at once.

The timeout is decided at the visit itself, in the entry's flags, so neither
lookups nor a port that holds aborts back can delay it. CLOSING entries time
out like PARTIAL ones. From that cycle a lookup of the entry is late. A lookup
in stage 1 in the same cycle as the visit also counts as late, so exactly one
of the two wins.

The visits of one cycle that want an operation are written as words into the
scan queues of the host, with a bit per lane and a bit per lane for a sweep.
Timeouts, owed timeouts and sweeps of QUEUED, SENT, PARTIAL, CLOSING,
LATE_OWED and ENDING entries go to the four abort queues of 512 words each.
ENDED entries and sweeps of EXPIRED and QUARANTINE entries send no abort and
go to the side queue of 128 words, which stage 0 serves only when no abort
queue offers an operation, so they never delay an abort. A flag per entry
allows at most one queued operation per entry, and every word holds at least
one, so every abort queue always has room and no timeout is left for a later
visit. The flag is cleared when stage 0 takes the operation. The entry's
timeout and sweep flags change only in stage 1 a cycle later, so a visit of
the entry in that cycle queues nothing. A side operation that finds the side
queue full is queued at a later visit. Each queue is an ``lbn_ram_fifo``, a
RAM with two prefetch registers, in which a word written while the RAM is
empty goes straight to them. Stage 0 takes the lanes of the head word lowest
first and pops the word with its last lane. A word written before a
local-down clear carries the old generation and is dropped whole. The expire
operation sends the Completer Abort and moves the entry out of its live state.
A late completion that arrives before it takes the entry to LATE_OWED, which
keeps the abort's byte count, and the expire operation then sends that count.

The scan RAM word of an entry also holds the allocation bucket of its request,
the half pass in which it was allocated (2 x pass + bit 6 of the pointer),
counted modulo 16. The bucket also steps at a link reset, which restarts the
pointer, so it never steps back. A timeout goes to the abort queue of its
bucket modulo 4, in a word that carries the bucket, and the words of a visit
are written to the queues one cycle after the visit. The timeouts of bucket B
are decided in the 191 cycles that start 512 x T + 1 cycles after B begins,
so they end before those of bucket B + 4 begin, and each abort queue receives
its buckets in increasing order. The timeouts of one visit belong to at most
three adjacent buckets, so a queue takes at most one word per visit. The
abort of a far-lost or link-reset sweep is ordered with the oldest bucket that
has an abort owed. It joins the queue of that bucket with the bucket of the
last word written to that queue, or, with no abort owed, the queue and bucket
of the last abort word written.

Stage 0 chooses, among the abort operations waiting at the heads of the four
queues, the one of the oldest bucket. Bucket ``a`` is older than bucket ``b``
when ``b - a`` modulo 16 is between 1 and 7, and the head buckets are compared
in pairs. An operation already taken into the pipeline is never overtaken. The
choice is registered. It is made a cycle ahead from the heads that the next
cycle will show, once for the word in service kept and once for it taken, and
the select of stage 0 picks between the two, so the comparison adds no logic
in front of the entry RAM addresses. At the port, an abort never leaves after
an abort of a newer bucket that was still waiting when its own timeout was
decided, except an abort that the egress parks behind a completion of its own
request. This order holds while the aborts owed by the host span fewer than 8
buckets (512 cycles). Beyond that, with a port held back for hundreds of
cycles, every abort still leaves exactly once, but aborts 8 or more buckets
apart can leave in either order.

Aborts leave the tracker at one per cycle while the egress takes an abort in
every cycle and the host's pipeline has no lookups or discards. An abort with
no other abort of its host owed leaves at most 4 cycles after its timeout.

With one allocation per host per cycle the deadlines (allocation +
512 x T + 288) of a host's requests are distinct, and a timeout is decided
160 to 287 cycles before its deadline. A bucket holds at most 64 requests, so
at most 63 operations with a later deadline can be taken ahead of a request X.
Counting from the last cycle before X's operation in which no operation
ranked ahead of it was waiting, the abort of X leaves by ``D_X - 90 + H``,
where ``H`` is the number of cycles in which the host's pipeline was held
(port not taking aborts, lookup, nullify, discard or sweep operation). The
tracker's target is the abort leaving within ``512 x T + 288`` cycles of the
allocation, which leaves 192 cycles of the port window and 32 cycles for the
ingress and egress paths inside the specified bound of ``512 x (T + 1)``.
The target therefore holds with up to 90 held cycles of the host in that
span. ``a_abort_deadline`` checks it with the held cycles added, and the
deadline case of ``lbn_cpl_tracker_tb`` checks it without them, with 64 held
cycles and a stray lookup every 48 cycles. The shared timestamp case of
``lbn_cpl_tracker_deadline_tb`` checks it without them at the worst backlog.
A host that receives a dropped completion in nearly every beat misses the
target (see Known limits).

The Completer Abort has status CA, completer ID 0, no data, the request's
requester ID, original tag, TC, attributes and lower address, and the
remaining byte count (4,096 encoded as 0). It leaves on ``trk_eg_ca_hdr`` with
the entry index of its request on ``trk_eg_ca_idx``, and ``trk_eg_ca_follows``
is set when the request matched a completion before the abort was decided.
``trk_hs_expired_over``
is raised while the number of QUARANTINE entries is at least
``cfg_expired_limit``. A limit of 0 disables it.

Host and link events
~~~~~~~~~~~~~~~~~~~~

.. list-table:: Events
   :header-rows: 1

   * - Event
     - Action
   * - ``hs_ctrl.far_lost`` rising
     - Every entry that is not FREE, and an entry allocated in the same
       cycle, is marked. The scanner sweeps the marked entries within one
       pass, sending one Completer Abort for each QUEUED, SENT, PARTIAL or
       CLOSING entry, and frees them all. An entry whose abort the egress
       has not taken returns to the free list at the take. Entries allocated
       after the edge are not touched. An end or nullify that is in stage 1
       in the cycle of the edge or earlier counts, because the deframer
       decoded its beat before the loss and writes it. From the cycle after
       the edge end and nullify signals are ignored, since the deframer ends
       the open completion itself, and the abort of its entry counts its
       bytes. A completion that its lookup opens in the edge cycle is cut
       after its first beat, so it is treated as open at the edge. No lookup
       comes after the edge, because ``hs_ctrl.up`` falls in the cycle
       ``hs_ctrl.far_lost`` rises and the deframer looks a completion up only
       while its host is up at the prefix. A grant decided before the edge
       can be applied in the cycle after it. Its entry is marked as QUEUED
       and swept as SENT, with one abort, and its whole reservation is
       released by the time the abort is taken.
   * - ``hs_ctrl.local_down`` rising
     - Every entry of the host is freed at once with no completion, queued
       aborts are dropped, no abort is offered in the edge cycle, and the
       host's whole outstanding reservation is released, the header entries
       kept for aborts included. The free list restarts from its counter, so
       entries waiting for the take of their abort are free at once and the
       return queue is dropped.
   * - ``link_reset``
     - Every entry of every host that is not FREE, and an entry allocated in
       the same cycle, is marked and swept as for ``far_lost``. QUEUED, SENT,
       PARTIAL and CLOSING entries get exactly one Completer Abort each, which
       counts the bytes of a completion that was open on the link. EXPIRED and
       QUARANTINE entries are freed without one, since their late
       completions and discards can no longer arrive. An EXPIRED entry whose
       timeout is still owed gets its abort from its expire operation. A grant
       that reaches the tracker in the reset cycle is dropped, as in the
       credit manager, and its entry is swept as QUEUED. A grant applied in
       the reset cycle meets a marked entry and adds nothing to the host's
       reservation total, which the reset clears. The marked entries
       release no reservation, because the credit manager clears its own
       reservations at the reset, and reservations waiting to leave on
       ``trk_cm_unreserve_*`` and the header entries kept for aborts are
       dropped.

``trk_hs_sent_empty`` is driven from flops. It is high when the host has no
grant in the tracker's register or applied in the previous cycle, no entry in
SENT, PARTIAL or CLOSING, no entry waiting for a far-lost or link-reset sweep, no
timed-out entry whose abort is still owed, and no Completer Abort waiting for
the egress. The host state manager therefore sees
the host busy until every abort of a sweep has been handed to the egress,
which takes up to 512 cycles after the last visit of the sweep's pass.

Verification
------------

``make test`` runs the testbenches below. Each prints its seed and a PASS or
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
       held egress and the aborts that left before it. A deadline case
       allocates all 2,048 entries with the four lanes of each host in turn
       (entries 0, 128, 256, 384, 1, 129, and so on) from the start of a
       pass, so four timeouts of a host are decided in the same cycles, holds
       host 0's aborts for 64 cycles once 32 of them are owed and sends every
       host a stray completion every 48 cycles. Every abort must leave within
       512 x T + 288 cycles of its allocation, with no allowance for the
       hold, and the case fails unless more than 100 aborts of host 0 were
       owed at once. A test-mode case programs timeouts of 11, 16, 17 and 40
       on the four hosts, allocates at every scan position on both sides of
       the pointer, checks every timeout against 128 x n + 1 to 128 x n + 128
       cycles (n = ceil(T / 16) + 1), a timeout of 11 against the 480 ns
       minimum, and every abort against its deadline 128 x n + 288. Every
       timeout of every other test is checked against the window of
       512 x T + 1 to 512 x T + 128 cycles. Timeouts of sent and unsent
       entries, quarantine with entry reuse, discards, late completions. A
       completion sent at every offset across its own timeout window, each
       request allocated at the same scan position, exactly one outcome each,
       with the lookup in stage 1 in the cycle of the timeout at least once
       and the outcome checked against the cycle order at every offset.
       Sixteen requests of host 3 popped in the cycle in which the scan decides
       their timeout (sends only) or in the next, the first that shows the
       expired bit, alternately sent and discarded. A send must be
       quarantined by its timeout, and a discard must leave one abort and one
       header released. Far lost and local down. Link reset with queued,
       sent, partial, expired and quarantined entries on every host, an
       allocation in the reset cycle and grants at the pins in the cycle
       before it and in it, checked for exactly one Completer Abort per live entry, freed
       quarantine, no reservation release and ``trk_hs_sent_empty`` low
       while an abort is owed, and a local down of the granted host after the
       sweep that must release only what its entries hold. Completions open on the link: a share released
       no earlier than 6 cycles after the lookup of a whole completion or the
       end of an open one, and never before that end; an end and the next
       completion of the request in one beat; a stray lookup of a closing
       entry; a nullify in the middle of a split read and of a last
       completion, each with one abort counting the nullified bytes and the
       rest of the read late; a timeout cutting a split completion, not last
       and last, closed by its end or by a nullify; a timeout of completions
       sent in one segment, never cut, aborted for the bytes after them or
       ending their request at their last beat; local down and link reset
       with a completion open; a far-host loss in the cycle in which the
       lookup or the end of an open completion is in stage 1, for a
       completion that is not last and a last one, where a lookup in that
       cycle must leave one abort that counts the completion's bytes and an
       end in that cycle must count. Free counts, events,
       expired bits and reservation totals are compared with the model at
       quiet points. In the cycle of every late or stray event,
       ``trk_rg_log_hdr`` must be the header of its completion.
   * - ``lbn_cpl_tracker_deadline_tb``
     - The tracker testbench with only its shared timestamp case. Host 0
       allocates one request per cycle for two passes, to the offset just
       passed in the first and to the pointer's offset in the second, so 255
       requests share a timestamp, and its abort port is held for 64 cycles
       from the start of their timeout pass. Every abort must leave within
       ``512 x T + 288`` cycles of its allocation with no allowance, and the
       case fails unless more than 100 aborts were owed at once.
   * - ``lbn_cpl_tracker_stray_tb``
     - The tracker testbench with only its stray flood case, which the
       tracker does not meet yet. Host 0 gets a stray completion in every
       beat, alternately with a tag below 256 and with the tag of a free
       entry, while 128 of its requests time out. Every abort must leave
       within ``512 x T + 288`` cycles of its allocation with no allowance,
       and every stray must be modelled as stray.
   * - ``lbn_cpl_tracker_reuse_tb``
     - The tracker testbench with only its held abort case. Host 1's port
       holds its aborts while the host allocates until its free list is
       empty, in three rounds: a timeout discarded by the arbiter, a
       quarantine drained by late completions and a nullified last
       completion; a late-owed entry whose abort is queued after the port
       took one abort from a full abort queue; a far-host loss sweeping
       queued, sent and partial entries. No entry whose abort the model
       still owes may be handed out, the free count must stay at zero for
       two scan periods of the hold, and once the port has taken the aborts
       exactly those entries must come back. Free counts, events and
       reservation totals are compared with the model after every round.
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
       Traffic then resumes with fresh link credits. Four reinit phases pulse
       ``reinit`` for host 1 while a 256-byte write, then a completion, is
       open on the link, once with its header held at the port and once
       taken. The open TLP must not end good, its last segment must not be
       written, and an NP sent before that segment and the next TLP of the
       ring must arrive whole with one credit release each. In two of them
       the last segment ends in the middle of a beat that also carries the
       next TLP of the ring, with a 4 DW header for the write and a 3 DW
       header for the completion. One store write then holds the end of the
       old TLP together with the new header alone or with the first data of
       the new TLP as well.
       Without the slot count the new TLP arrives with the old data. A phase offers a
       UR, then a CA, to host 1 one cycle before, in and one cycle after the
       first cycle in which a host state model samples ``eg_hs_empty``. The
       model pulses ``reinit`` in the cycle after it sees the flag high, and
       every completion must reach the port without a link credit release.
       Without the local offers in ``eg_hs_empty`` the completion offered in
       the sampled cycle is lost. A further phase pauses a 32 DW write of
       host 1 after its header has been taken, with its last 2 or its last 4
       slots not yet sent, offers a UR to host 1 and requires it at the port
       within 40 cycles, while the write still waits. Against a copy of the
       RTL that lets a local completion pass the reader only while more than
       four slots are left to read, the UR waits for the rest of the write.
       The phase is repeated with a 32 DW completion of host 1 in place of
       the write. A Completer Abort
       with the requester ID and tag of that completion is then offered. It
       must still be held 40 cycles later, while the completion waits, and
       must reach the port once the rest of the completion has been sent.
       Against a copy of the RTL whose pick still needs the arrival test for
       a local completion, the UR is held behind the completion missing 2
       slots. Against a copy without the requester ID and tag compare (and
       with its assertion off), the abort passes the completion.
       The lookup's open
       and split flags and the end and nullify signals for the tracker are
       checked against the stream in every phase. A phase cuts completions
       the tracker model times out right after their first segment, and
       checks that they end with a discontinue beat or never reach the port,
       that their credits return once and that no other TLP is harmed.
       Another phase keeps host 1 writing in every cycle from such a cut to
       the last segment of the completion, whose beat meets a header held
       over from the beat before, and starts the next completion of host 1 in
       the following beat. The cut completion must not end good, the writes
       and the next completion must arrive whole, and exactly one abort must
       be issued. Against a copy of the RTL whose abort also waits out a held
       header, the cut completion reaches the port with stale data. In the
       next phase the last segment of a cut completion of host 1 runs from
       one beat into the next, where the next completion of the host starts
       and runs on into a third beat. The segment follows either a write of
       host 0 that puts it in the middle of its beat or a write of host 1
       that holds the abort a cycle, with 0 to 2 idle cycles before the
       ending beat. The cut comes in every cycle from the third after the
       lookup to the one after the end is reported, 18 runs in all. Each
       must give exactly one abort, ahead of the next completion's commit,
       and deliver the other TLPs whole, and the phase must see a cut in the
       cycle after the end and an abort held a cycle. With the cut one cycle
       later, which the tracker cannot send, the checker reports
       ``a_cut_abort_first`` and the cut completion reaches the port with
       stale data. A far-host loss phase drops ``hs_ctrl.up`` and raises
       ``hs_ctrl.far_lost`` for host 2 in the cycle after the lookup of a
       whole completion, while a write of host 2 is open. The completion must
       reach the port, and the write must be cut with one abort. Against a
       copy of the RTL that cuts on the loss seen in stage 3, the completion
       is dropped. A HOST_UP is followed in the next beats, back to back, by a
       request, a write, a completion and another write for a host whose model goes up 2 cycles
       after it takes the message, and by TLPs for a host that is not armed. The request and
       writes must reach the port and the others must be dropped. Against a
       copy of the RTL that judges every TLP on ``hs_ctrl.up`` alone, the
       three TLPs are lost. In a further phase the armed host goes down 1 to
       5 cycles after it takes HOST_UP (``egr_flush`` raised and
       ``host_link_up`` low), from 3 cycles on after being up for 2 cycles
       with its port stopped. Each of the five writes and requests behind the
       message is dropped by the deframer or kept and later flushed by the
       egress, or cleared by the re-initialization when that comes before
       the port is back. None may reach the port, and no TLP may return its
       credits twice. When the port is back first, every credit must return.
       Host 1's controller starts with two P header credits and returns
       none for 3,000 cycles while four 32-byte writes arrive, so two of them
       wait in the store. A Completer Abort and then a UR with IDO set, whose
       completer ID is the writes' requester ID, must each reach the port
       within 40 cycles of being taken, ahead of the held writes, which then
       arrive in order. Against a copy of the RTL that applies the store's
       posted ordering to local completions, the abort waits for the P
       credits.
       The far host of host 1 is lost 0 to 3 cycles
       after the beat that ends an open completion is in stage 1. The completion
       must be cut with one abort when the loss falls in that cycle, and must
       arrive whole otherwise.

Known limits
------------

The tracker's abort target of ``512 x T + 288`` cycles holds only with the
host's lookup cycles added. Lookups have priority over scan operations, so a
host that receives a dropped completion in every beat sends no abort until the
flood ends, while its port stays idle. With 3,584 strays in a row all 128
aborts of ``lbn_cpl_tracker_stray_tb`` left late, by up to 354 cycles, and the
testbench is listed as a known failure. Answering the lookups that cannot
match beside the pipeline needs a verdict from a flop, and so the lookup's tag
from the deframer one cycle ahead of its registered lookup, which is not
built. The bucket order has removed the other miss. With 255 timeouts of one
host sharing a timestamp and the abort port held for 64 cycles in their pass,
29 aborts left late, by up to 29 cycles, in decision order. In bucket order
none is late, and the least spare is 97 cycles (``lbn_cpl_tracker_deadline_tb``).

The discard queue holds eight entries. It can overflow only if one host's
completions fill every cycle while the arbiter discards more than eight
expired requests of that host, which the assertions report.
