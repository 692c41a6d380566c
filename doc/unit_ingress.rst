Host ingress and TLP stores
===========================

Each host port feeds one ``lbn_ingress``, which parses the TLP, applies the
malformed and firewall checks and writes the TLP into that host's ingress
``lbn_tlp_store``. The store keeps one ring per class (P, NP, Cpl) in a header
RAM and a slot-granular data bank, and presents the head of every ring to the
arbiter with its ordering eligibility. ``lbn_egress`` uses the same store with
the egress sizes.

Ingress
-------

A header accepted on the header channel is decoded in the next cycle and then
moves to the write stage, which owns the data channel until the TLP's last
beat. Data beats are written to the store as they arrive, two slots per
256-bit beat and one or two for the last beat, and the data words of the last
beat past the Length are written as zero. A P or Cpl whose header passes
its checks and whose first beat neither carries the last marker nor ends its
Length is committed with that first beat (``ing_st_hdr_open``), so it enters
its ring before its data is complete. The store allocates its whole Length at
the commit, and its later beats fill that allocation. Its last beat either
closes it (``ing_st_close``) or, when it carries discontinue or the beat count
disagrees with the Length, ends it with ``ing_st_nullify``. A TLP without a
last marker on the beat its Length ends with is nullified on that beat, and
its remaining beats are taken and dropped up to the last marker. Every other
TLP, NPs included, is committed in the cycle of its last data write, or at
once for a header-only TLP, so a header-only TLP reaches the store write three
cycles after it is accepted. When a flush cuts a TLP off, the rest of its
beats are still taken and dropped up to its last marker while the local host
stays up, so they are never read as the data of the next header. The port takes one data beat per cycle and one
header every other cycle. Both ready outputs are flops that reset low. While
``hs_ctrl.ing_accept`` is low they are high only to take owed beats and the
TLPs of a far host loss (below).

Classes follow PCIe. MWr, Msg and MsgD are posted. MRd, IORd, IOWr, CfgRd0/1,
CfgWr0/1, FetchAdd, Swap and CAS are non-posted. Cpl and CplD are completions.
An NP that is written to the store takes the free-list head of the tracker
(``trk_ing_alloc_idx``) and its tag is rewritten to 256 plus that index, with
Tag[9:8] in DW0 bits 23 and 19 and Tag[7:0] in DW1[15:8]. The original tag,
requester ID, attributes, expected byte count and lower address go to the
tracker in ``ing_trk_alloc``. The index is used whenever
``trk_ing_free_count`` is nonzero, so the tracker must present a valid head
then. Because the index only moves on after the allocation edge, two NP
commits are always at least one cycle apart.

The entry carries ``ro`` for a completion with RO set and ``ido`` for an NP or
completion with IDO set. The store ignores either when its ``RO_EN`` or
``IDO_EN`` parameter is 0. ``ido_hash`` is the XOR of the four nibbles of the
requester ID of a request or the completer ID of a completion.

Malformed, unsupported and filtered TLPs
----------------------------------------

A TLP whose last beat carries ``host_ing_data_discontinue`` is dropped
silently: no event, no log, no UR completion, and its credits go back to the
controller. A discontinued NP takes no tracker entry.

A TLP that fails a check is dropped. Data already written is removed with
``ing_st_abort``, the event is counted, the header is placed in
``ing_rg_log_hdr`` and the TLP's header and data credits go back to the
controller. A dropped NP receives an Unsupported Request completion through
``ing_eg_ur_*`` (3 DW, status UR, completer ID 0, the request's requester ID,
tag, traffic class and attributes). Its byte count is that of the request for
memory reads, the operand size for FetchAdd and Swap, half the operand size
for CAS and 4 otherwise, and its lower address is taken from the request for
memory reads and is 0 otherwise. When several checks fail, only the first of
unsupported, malformed and firewall is counted. A TLP that fails a check is
counted and logged in the cycle it is dropped, which for an NP is the cycle its
UR is queued. A TLP that a flush cuts off before that cycle is neither counted
nor logged, and an NP cut off this way gets a Completer Abort instead of its
UR, as described under the flush. From the cycle of every event pulse,
poisoned included, ``ing_rg_log_hdr`` holds the header of that TLP as the port
carried it (DW3 of a 3 DW header included), and it resets to zero.

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
     - Counter
     - Completion
   * - Fmt 1xxb, MRdLk, CplLk or a reserved type
     - drop
     - ``unsupported``
     - UR if MRdLk
   * - data beats fewer or more than the header length (seen at the last beat, or at the beat the length ends without a last marker)
     - drop, or nullify when committed at its first beat
     - ``malformed``
     - UR if NP
   * - length above Max_Payload_Size (``cfg_max_payload`` 0, 1, 2 = 128, 256, 512 bytes) with data
     - drop
     - ``malformed``
     - UR if NP
   * - MRd or MWr crossing a 4 KB boundary
     - drop
     - ``malformed``
     - UR if MRd
   * - IO or Cfg request with a length other than 1
     - drop
     - ``malformed``
     - UR
   * - IO, Cfg or completion with a 4 DW header, message with a 3 DW header
     - drop
     - ``malformed``
     - UR if NP
   * - atomic without data, FetchAdd or Swap operand other than 4 or 8 bytes, CAS operand other than 8, 16 or 32 bytes
     - drop
     - ``malformed``
     - UR
   * - firewall enabled and requester ID outside [``rid_lo``, ``rid_hi``]
     - drop
     - ``firewall``
     - UR if NP
   * - firewall enabled and a memory request (MRd, MWr, atomics) not inside one enabled window
     - drop
     - ``firewall``
     - UR if NP
   * - EP set on an otherwise good TLP
     - forward with EP
     - ``poisoned``
     - none

Credits of a dropped TLP are returned to the class the controller charged:
NP for MRdLk, Cpl for CplLk and P for any other unsupported TLP.

Firewall
--------

``lbn_firewall`` is present when ``FIREWALL_EN`` is 1 and checks requests
only. The address range is taken at DW granularity, from the address with
bits [1:0] cleared to that address plus four times the length, less one, and
must lie inside ``[base, limit]`` of an enabled window (both inclusive). The
check runs in two register stages that line up with the decode and write
stages, so it adds no latency.

Credits to the controller
-------------------------

The initial credits are loaded in the first cycle after reset and in every
cycle while ``host_link_up`` is low, and they hold from the rising edge of
``host_link_up``. The store takes ``cfg_ring`` in the first cycle after
reset. Afterwards the ingress chooses a new partition in a cycle in which ``host_link_up`` is low,
``cfg_ring`` differs from the partition last chosen, the store is empty
(``st_ing_empty``) and no store write is issued. In that cycle it takes
``cfg_ring`` and loads the initial credits from it. In the next cycle it
pulses ``ing_st_apply`` from a register, and the store takes the ring on
``ing_st_ring``, which is the one chosen. The apply can therefore fall in the
first cycle of ``host_link_up`` high. The initial credits are those of the
partition the store holds, except in the apply cycle, in which they already
show the partition the store is taking. The controller can sample them then,
but none of its TLPs reaches the store before the store holds that partition.
The credit state is held in reload in
the apply cycle as well, because the store's free counts still describe the
old partition then. The values reloaded are those of the cycle before, so
the initial credits do not change. A store write issued in the apply cycle
would be lost, but none is issued in the die, because ``hs_ctrl.ing_flush`` is
high whenever ``host_link_up`` is low and every write is suppressed in the
cycle after a flush cycle. A partition change drops every TLP in the store, the
popped ones included, so it must wait until the packer has released or
nullified every TLP it popped. Otherwise a TLP popped before the change would
be released into the new partition, which frees store space and returns
controller credits that the new partition never gave out. The flush is held
while the host is down, so the store is normally empty a few cycles after the
link-down, once the packer has sent the nullify marker of a TLP cut off at the
port. Whenever the link comes up while the store still holds TLPs popped
before the link-down, the store keeps its partition and the controller is
given the credits of that whole partition. The port then stays closed
(``host_ing_hdr_ready`` and ``host_ing_data_ready`` low) and the ingress keeps
reloading its credit state as while the link is down, up to and including the
cycle in which the store is first seen empty. The releases of those TLPs are
therefore not returned, and the controller's credits equal the free space of
the store when its first TLP can enter. The NP promise count is reloaded as
well, so during the wait it can exceed the free NP header entries. ``cfg_ring`` is then chosen at a later
link-down, never while ``host_link_up`` is high. The wait is normally hidden,
because ``hs_ctrl.ing_accept`` stays low until the host-up exchange with the
far die is done, and a link reset ends it because ``flush_all`` empties the
store. Giving the controller only the free part of the ring instead is not
possible in general, because the popped TLPs can hold every header entry or
every data slot of a class and an initial credit of 0 means infinite. The
controller samples its credits at link-up and keeps
them until its link goes down, so no credit of an old partition can be spent
against a new one. A quiesce re-initialization (``hs_ctrl.reinit``) does not
touch the ingress. A partition written during a quiesce is therefore applied
while the host's link is next down.

.. list-table::
   :header-rows: 1

   * - Output
     - Value
   * - ``host_ing_cred_hdr_init`` P, Cpl
     - header ring size (at most 255)
   * - ``host_ing_cred_hdr_init`` NP
     - smaller of 32 and the NP header ring size
   * - ``host_ing_cred_data_init``
     - data ring size in slots, rounded down to a multiple of 4

P and Cpl header credits and all data credits are released when the store
reports a release (``st_ing_rel_*``) and when a TLP is dropped. A release
carries the data slots of the segments that left and the number of TLPs that
ended with them (``st_ing_rel_hdrs``), so data credits of a forwarded TLP
return segment by segment and its header credit with its last segment. When
the store reports that a nullified TLP was removed before its pop
(``st_ing_discarded``), every data credit of its Length and its header credit
are returned. While
``hs_ctrl.stop_req_credits`` is high, NP releases are counted and held, and
while ``hs_ctrl.stop_posted_credits`` is high, P releases are. Cpl releases
always continue.

NP header credits follow the promise count ``ing_cm_np_promised``, which is
the number of NP header credits released and not yet used. It starts at the NP
initial credit. One more NP header credit is released only when promised + 1
is no more than each of the free tracker entries, the free NP header entries of
the store, and ``cm_ing_cpl_hdr_free`` + promised. The credit manager
leaves the read spare of the interface specification (Tags and completion
tracking) out of ``cm_ing_cpl_hdr_free``. A committed NP uses its
promise at the tracker allocation edge. A dropped NP, and an NP that a flush
cuts off, keeps it until its UR or Completer Abort enters the egress, where
it then counts as one header entry of the egress Cpl ring, or until that
completion is discarded. An NP
that gets no completion gives its promise back at once. This is a discontinued
NP, a cut-off NP whose owed beat carries discontinue or ends after a
discard, and a cut-off NP whose beat is still owed when the local host goes
down. An abandoned NP (below) keeps its promise until its abort enters the
egress or is discarded, whatever its later beats carry. At most
one NP header credit leaves every other cycle, so a free count that the tracker
or credit manager registers one cycle late cannot be spent twice. No NP header
credit leaves while ``hs_ctrl.ing_accept`` is low. The initial promise assumes
that the tracker and the egress Cpl ring have at least that many free entries
when the host comes up.

``hs_ctrl.ing_flush`` clears the decode and write stages, and the store drops
every queued TLP, Cpl TLPs included. The beats of every TLP with data that
the flush cuts off are still taken from the port and dropped up to their last
marker. The first flush cycle can cut off two such TLPs: the one in the write
stage, and one whose header is in the decode register or is taken in that
cycle. No header is taken while beats of a cut-off TLP are still owed. A
link-down or hot reset of the local host forgets them, also those of a flush
before it, because the controller starts afresh with a header after a down.
The ingress sees the hot reset as ``host_hot_reset``, registered like
``host_link_up``. TLPs that the arbiter popped before the
flush are still sent and released. The host state manager raises the flush while the
local host is down and while the die drains after a HOST_DOWN from the far die,
so no TLP queued for a lost far host is sent later. A controller that goes
through link-down gets fresh credits at its link-up. A controller whose link
stays up (the far host was lost) keeps the credits it holds, so the credits of
the dropped TLPs are returned to it. The ingress counts the data credits of
every class and the P and Cpl header credits taken at the port and not yet
released. In the two cycles after each flush cycle the store holds only popped
TLPs and nothing new reaches it, and the credits taken that are neither in the
store, in a release report nor pending are added to the pending releases. NP
header credits are left out of this recovery, because every NP taken keeps its
promise until the rule above gives it back. P and NP releases stay held while
``hs_ctrl.stop_req_credits`` is high.

Every NP that a flush cuts off in the decode or write stage, or whose header is
taken in the first flush cycle, is answered with a Completer Abort through
``ing_eg_ur_*`` unless it was discontinued. The abort is built like the UR
completion of the request but with status CA. A far host loss, a link reset
included, raises ``hs_ctrl.ing_flush`` in the cycle of the
``hs_ctrl.far_lost`` pulse. An NP whose tracker allocation comes in that cycle
or earlier is aborted by the far-lost sweep of the tracker, which also marks an
entry allocated in the cycle of the edge. Every later NP is in the write stage
or the decode register in that cycle or is taken in it, so the ingress answers
it. Without stalls this is a header-only NP taken in the first flush cycle or
up to two cycles before it. The flush does not touch the local completions
already queued for the egress. Every queued completion is discarded while
``hs_ctrl.egr_flush`` is high or ``host_link_up`` is low, because the egress
would drop it then, and the completions queued up to the last such cycle are
discarded after it as well. An NP whose data beat is still owed is answered
one cycle after its last beat is taken, unless that beat carries discontinue or
a discard came in the meantime. The completion queue holds four entries. A UR
is queued only while fewer than two wait and a header is taken only while at
most two wait, so the two NPs that one flush can cut off never wait for room.

Such an NP whose owed beat has not been taken can hold the far drain, so the
ingress reports it on ``ing_hs_np_owed``. The flag is high while a cut-off NP
of the write stage or the decode register still owes its last beat and no
discard has come since the flush. When the drain timer ends with the flag
high or recently high, the host state manager pulses ``hs_ing_abandon`` (see
the control plane). In that cycle every such NP whose last beat is not taken
in the same cycle is abandoned. Its Completer Abort, built as above, is
queued in the next cycle, or one cycle later for the second of two abandoned
NPs or behind the abort of a beat taken in the pulse cycle, so it is queued
two or three cycles after the timer ends. The NP's owed beats are still
taken and dropped up to its last marker, as for every tail, and from the
cycle after the pulse each of them raises ``ing_rg_late_beat`` for one cycle
(counted in LATE_BEAT_COUNT). A discontinue on such a beat is ignored,
because the abort has already been queued. Late beats write nothing to the
store and release no credit, because the recovery after the flush cycle
already returned the data credits of the NP's whole Length. A link-down or
hot reset of the host forgets the abandoned tails like any other, and a tail that ends in
the pulse cycle is answered at its beat as before.

Far host loss
~~~~~~~~~~~~~

A TLP that the controller presents after a far host loss must never cross the
link once the host is up again, because a completion of an abandoned request
could then match a newer request with the same tag. The ``hs_ctrl.far_lost``
pulse therefore opens a loss window, which closes only when
``hs_ctrl.ing_accept`` rises. A local link-down or hot reset does not close
it, because the drain still ends with ``host_far_hot_reset``, which resets
the function that presented the TLP. A header that is valid in a cycle of the
window and not taken in it is marked stale, and the mark holds until the
header is taken, also after the window. The header taken in the cycle of the
pulse is not stale and is cut off by the flush as described above.

A stale NP is owed a Completer Abort only when it is taken while the window is
open, ``hs_ing_far_reset`` (the host's ``host_far_hot_reset``) and
``hs_ctrl.egr_flush`` are low, and ``hs_ctrl.drain_late`` has not been seen
high since the window opened. Every other stale header, P, Cpl or NP, is
quiet and gets nothing. The far hot reset ends the requests of the function,
so an NP taken once it is high, after the drain timer or while completions are
discarded needs no answer.

The header ready output is raised for a stale header with the link up once no
reload holds the port closed, at most two completions wait in the local
completion queue and no abandoned NP still waits for its abort. A quiet header
is taken even while beats are owed, because a TLP cut off by the loss can
pause its data for longer than the window lasts. An NP that is owed its abort
waits until no beat is owed. When a stale header carries data it adds one
owed tail, so its beats are taken and dropped up to its last marker and the
next header waits for them unless it is also quiet. The owed tail count is 9
bits wide and a quiet header is not taken while it is full.

A stale TLP raises no event, writes nothing to the store and takes no tracker
entry. A quiet header never enters the decode register, which may still hold
an NP whose abort is owed, and a quiet NP gives its promise back in the cycle
after it is taken. An NP that is owed its abort is loaded into the decode
register and handled as an NP that the flush cut off there. One without data
gets its Completer Abort in the cycle after it is taken, and one with data
after its last beat unless that beat carries a discontinue, or at the drain
timer if the beat is still owed then. Its promise is kept until the abort
enters the egress or is discarded, and a discontinued one gives it back at
once. The local completion queue is discarded while ``hs_ing_far_reset`` is
high, as while the egress is flushed. This drops the abort of an NP taken in
the last cycle of the drain, which the drain could not see yet, and an owed
tail then ends without an abort. In the cycle after any stale header is taken,
its header credit (P and Cpl) and the data credits of its whole Length are
added to the pending releases, from the class and Length registered when it
was taken. These credits are added in the same cycle as the ingress starts to
count them as taken, so the recovery after a flush does not return them
twice.

.. list-table::
   :header-rows: 1

   * - Window event
     - Effect
   * - ``hs_ctrl.far_lost``
     - opens the window, also with the local host down
   * - ``hs_ctrl.ing_accept`` rising
     - closes it; a header valid in that cycle is not marked
   * - ``host_link_up`` low or ``host_hot_reset`` high
     - port idle, stale mark and owed beats forgotten, window kept
   * - ``hs_ctrl.drain_late`` high
     - stale NPs quiet until the window closes
   * - ``hs_ing_far_reset`` or ``hs_ctrl.egr_flush`` high
     - stale NPs quiet, queued completions discarded

TLP store
---------

The data bank is four ``lbn_ram_1r1w`` of 128-bit slots, DATA_SLOTS/4 deep,
and slot j of the bank is in RAM j mod 4. Any four consecutive slots of a ring
are written or read in one cycle at any alignment. The header RAM is one
``lbn_ram_1r1w`` of ``hdr_entry_t`` width and HDR_DEPTH deep. HDR_DEPTH need
not be a power of two.

Rings are placed in class order P, NP, Cpl, each starting where the previous
one ends. The sizes are taken from ``cfg_ring`` in the first cycle after reset
and when ``cfg_apply`` pulses. Both events empty every ring. ``flush`` drops
every entry that was not popped, and the entries already popped keep their
header and data space until they are released, so the reader can finish them.
The tails move back to the end of the last popped entry. ``flush_all`` of
``lbn_tlp_store_core`` drops every entry, the popped ones included, and keeps
the partition. The die drives it with ``link_reset``, because the packer then
discards every TLP it holds, so those TLPs are never released. Any write in the
cycle of a flush or a partition change is lost. Data ring sizes are rounded down to a
multiple of 4 so that every ring starts in bank 0. The sum of the sizes must
not exceed HDR_DEPTH and DATA_SLOTS. Every ring must hold at least one header
entry and four data slots, and the registers refuse smaller rings.

.. list-table:: Default partitions
   :header-rows: 1

   * - Store
     - Header P / NP / Cpl
     - Data slots P / NP / Cpl
   * - ingress (128 headers, 512 slots)
     - 48 / 32 / 48
     - 256 / 64 / 192
   * - egress (640 headers, 1024 slots)
     - 64 / 32 / 544
     - 256 / 64 / 704

Write side
~~~~~~~~~~

``wr_data_valid`` appends ``wr_data_count`` slots, packed from slot 0 of
``wr_data``, at the speculative tail of ``wr_data_class``. ``wr_hdr_valid``
commits one entry. The store fills in ``data_ptr`` (the committed data tail of
the class, as a slot index inside the ring) and ``stamp``, and the committed
tail advances by ``data_slots``. A data write and a commit in the same cycle
are applied in that order, so the last beat of a TLP and its header can be
written together. ``wr_abort`` drops all speculative data, including a write
in the same cycle. ``free_hdr`` and ``free_data`` count committed and
speculative use until ``rd_release``.

A commit with ``wr_hdr_open`` marks the entry open. The store then allocates
its whole ``data_slots`` at once, its later writes (always of the same class)
fill the allocation, and ``free_data`` does not change with them. At most one
entry of a store is open, and it is always the last one committed.
``wr_close`` ends it normally. ``wr_nullify`` ends it early: when the entry
has not been popped it is removed from its ring as if never committed (header
entry, data allocation, posted count and IDO counter), and ``wr_discarded``
pulses in the same cycle. A pop in the cycle of the nullify counts as before
it. ``rd_head_complete`` is low while the head is the open entry.
``rd_open_writing``, ``rd_open_nullified`` and ``rd_open_written`` describe the
last entry popped while open: still being written with that many data slots
stored, ended by a nullify (or by a flush while it was being written), or
neither once it closed. They hold until the next open entry is popped.
With ``POP_REGISTERED`` set (the ingress store) the reader sees a grant in the
cycle of its pop, so in the cycle that pops an open entry ``rd_open_writing``
is already high and ``rd_open_nullified`` low. ``rd_open_written`` always
belongs to the open entry, because it is loaded at the open commit and
advanced by each write of that entry. The pop of an open entry never comes in
the cycle after its ``wr_close`` or ``wr_nullify``, because the arbiter grants
no incomplete head in the cycle of its end.

Read side
~~~~~~~~~

Each ring prefetches up to ``PREFETCH`` entries into flops, four in the
ingress store and two in the egress store. ``rd_head`` is the oldest, with
``rd_head_valid`` and ``rd_head_eligible``. ``rd_next`` is the entry behind it,
valid with ``rd_next_valid`` when both are in flops and eligible with
``rd_next_eligible``, and it is the head in the cycle after ``rd_pop``. A refill reaches the flops three cycles after the pop
that made room for it, so four entries let a ring with a backlog be popped in
every cycle. ``lbn_tlp_store_core`` has the ``rd_next`` outputs, and
``lbn_tlp_store`` is the two-entry wrapper without them that the egress uses.
A commit to an empty ring is visible as head in the next cycle. After ``rd_pop`` the next head is valid one
cycle later when it was already prefetched, and otherwise once the shared
header read port serves the ring (round robin over the rings). The header RAM
is not read for an entry that bypasses it.

``rd_data_req`` reads ``rd_data_count`` slots from slot ``rd_data_ptr`` of the
ring of ``rd_data_class``. The pointer may run up to one TLP past the ring end
and the store wraps it. The slots arrive two cycles later with
``rd_data_valid``, slot 0 of the read in ``rd_data[127:0]`` and unread slots
zero. One request can be issued every cycle. ``rd_release`` frees
``rd_release_hdrs`` header entries (0 to 2) and ``rd_release_slots`` data
slots of a class, in pop order within the class, and is reported on ``rel_*``
one cycle later. The egress wrapper releases one header with every release. A
TLP popped before a partition change or a ``flush_all`` must not be released
after it, while one popped before a flush is released as usual. ``empty`` is
high when no ring holds committed,
speculative or popped and unreleased content. It is taken from the registered
occupancy, so it rises in the cycle of the release report of the last entry.

Ordering
~~~~~~~~

The store counts P commits and P pops modulo 2^11. An NP or Cpl entry is
stamped with the P commit count. Its head is eligible when every P committed
before it has been popped, that is when the stamp minus the pop count is zero
or larger than the number of P entries still queued. It is also eligible when
``RO_EN`` and ``ro`` are set on a completion, or when ``IDO_EN`` and ``ido``
are set and the IDO filter counter at ``ido_hash`` is zero. The filter has 16
counters of queued P entries, indexed by the P entry's ``ido_hash``. P heads
are always eligible and each ring is FIFO. The entry behind the head is judged
by the same rules.

The ingress store is built with ``POP_REGISTERED``, because its pop comes from
the arbiter's pop register. The eligibility it shows then counts the P pop of
the same cycle, both in the P pop count and in the IDO counter of the popped
entry's hash, so an NP or Cpl that waited only for that P is shown eligible in
the cycle of the pop. A P commit of the same cycle is not counted, because it
is younger than every queued entry. A ring is then never popped in two
consecutive cycles, and a pop never comes in the cycle after a partition
change, a flush or a ``flush_all``.

Once a head has been found in order, it stays eligible until popped. If more
than about a thousand P TLPs pass an entry that is still behind the head of its
ring, the modulo stamp can make that entry look blocked when it reaches the
head. It then waits for further P pops or for the P ring to drain. Order is
never violated by this, only delayed.

Verification
------------

The store testbench (``dv/unit/lbn_tlp_store_tb.sv``) runs six stores at once:
ingress sizes with two and with four prefetched entries, the ingress store with
``POP_REGISTERED``, egress sizes (640 and 1024) with two seeds, and a build
without RO and IDO. For the registered pop it also checks, in the cycle of each
pop, the eligibility of the other heads and of the entry behind the popped one
against the model after the pop. A reference model written
from the rules above checks every head, the entry behind it, its eligibility,
the free counts, the empty flag, every data read and every release report.
Traffic has random classes and sizes, aborts (alone and with a write), commits
with the last write, random partitions including sizes that are not multiples
of 4, flushes, partition changes and resets in mid-traffic, full flushes with
popped TLPs not yet released (stores with four prefetched entries, which have
``flush_all``), and a phase that holds NP and Cpl while more than 2,048 P TLPs
pass.

The ingress testbench (``dv/unit/lbn_ingress_tb.sv``) drives two ingress
ports, with and without the firewall, each into a real store. A controller
model sends every TLP type and every malformed and unsupported case within its
credits, with backpressure on all channels. Small tracker and egress Cpl models
answer the NP side and check the promise rule against their real occupancy.
Phases change Max_Payload_Size, firewall windows and partitions, hold credits
for quiesce (NP first, P only in the later part of the NP hold, with P credits
required to flow while only NP is held), close the port, and reset the port or the whole unit in
mid-traffic. At the end of every phase all credits must be back. A quiesce
re-initialization with a new partition is applied in mid-traffic and must leave
the initial credits and the store partition alone, and the new partition must
appear at the next link-up. In two phases the host's link goes down and up
while TLPs popped before it are still to be released. The initial credits must
be those of the whole partition, the port must not be ready while any of those
TLPs is left, and no credit of theirs may come back. A far host loss flushes the port while TLPs are
queued, at least once with a P, an NP and a Cpl at the ring heads together and
once with a popped TLP still to be released. The popped TLPs are read and
released after the flush, the store must then be empty, and no flushed TLP may
be shown again. Another far host loss flushes the port with the link up, right
after the controller's last data beat so that a TLP may still be in the decode
or write stage, and every header and data credit must then come back to the
controller, with the NP header credits equal to the promise count. Against a
copy of the RTL that returns nothing at a flush this check fails at the first
such flush. A link reset comes in mid-traffic with the link up, preferably
while a TLP that entered its ring at its first beat is still being written at
the port (in all six link resets of the two seeds, none with that TLP already
popped). As in the die, ``flush_all`` comes
one cycle before the flush of the drain, and the arbiter model releases
nothing it popped before it. The store must then be empty and every credit
must come back. Every TLP with data may end with discontinue, some with fewer
beats than its Length, and none of them may produce an event, a UR completion
or a tracker allocation. In every other phase the arbiter model also pops
incomplete heads, reads only the slots the store reports written, releases
them segment by segment, and releases the rest with the header once the TLP
closes or is nullified (discontinue, a wrong beat count or a flush).
Every NP taken at the port must end with exactly one tracker allocation or
local completion, and the completions must come in request order. In the two
flushes with the link up (the far host loss and the link reset), an NP that
was cut off before its allocation or its drop event must get a Completer
Abort, a UR is accepted only for an NP whose drop event was seen, and the
credit check waits for every such completion. Against the RTL without the
aborts the first flush with the link up fails. Both flushes pulse
``hs_ctrl.far_lost`` in their first cycle, and from the next cycle until the
port opens again the controller model keeps offering TLPs, which must all be
taken and dropped with their credits back. Each NP among them that is not
discontinued must get one Completer Abort. Every store read also checks that
the data words past the Length read zero.

The ingress flush testbench (``dv/unit/lbn_ingress_flush_tb.sv``) drives one
port without a store. A write of two beats is cut off by a flush of 8 cycles in
the cycle its header is taken, while the header is in the decode register, and
before and after its first beat. Two more cases cut off a write in the write
stage together with the next write, whose header is in the decode register or
is taken in the flush cycle. The controller model keeps offering every beat of
a header it has handed over, and the one-beat write sent after the flush must
reach the store alone, with its own beat and no malformed event. On the RTL
without the owed-tail count the first case fails.

Further cases cut off requests. A 4-byte read is flushed 0 to 4 cycles after
its header is taken and must get a Completer Abort up to 2 cycles and a
tracker entry from 3 cycles on. A read or a FetchAdd is cut off in decode or as
it is taken behind a write in the write stage. FetchAdds whose beat is still
owed are cut off alone, in pairs and with a read behind them, with and without
discontinue, and a FetchAdd is cut off as its beat is taken. A malformed
request is held in the write stage by two queued URs while the egress takes
none, with a read in decode behind it. Three cases flush with
``hs_ctrl.egr_flush`` high, one of them with a beat that arrives after it
falls, and nothing may be answered there. The expected completion is built by
the testbench from the request. Every request must end with the listed
tracker entry, Completer Abort, UR or nothing, exactly once, and the
controller's NP header credits must then equal the promise count. On the RTL
without the aborts 13 of these cases fail, and without the discard of a late
tail the last one fails.

Eight cases pulse ``hs_ing_abandon`` during a longer flush, six cycles after
its start or in the cycle the owed last beat is taken. FetchAdds whose beat
comes 40 cycles after the header are abandoned alone, discontinued, in pairs,
in a pair whose aborts the egress holds until after the flush, and behind a
write whose beats are paused, and each must get exactly one abort before its
first beat and count each of its beats as late. A FetchAdd whose beat is
taken in the pulse cycle gets its abort, or nothing when discontinued, and
counts no late beat. A FetchAdd whose controller went down in the flush is
neither reported as owed nor answered. On the RTL with the abandon taken out
the first of these cases fails.

Six cases raise ``host_hot_reset`` in a flush, and the controller model then
forgets every header and beat it still owed. In four of them the hot reset
comes with the flush, after the first beat of a write, with a write in the
write stage and another in decode, and with one or two FetchAdds whose beat is
still owed. In the other two it comes three cycles into a flush that has
already left tails owed, behind a paused write with a write in decode and
behind two FetchAdds.
The one-beat write sent after the flush must reach the store alone with its
own beat, no cut-off request may be answered, and the NP header credits must
equal the promise count. On the RTL that keeps the tails over a hot reset the
first of these cases fails.

Ten cases run a far host loss with ``hs_ctrl`` and ``hs_ing_far_reset``
driven as in the die (a far-lost pulse with the flush, the drain ending once
the ingress is empty, the far hot reset from the cycle after, and
``ing_accept`` rising later). Completions, two reads, a write and two
FetchAdds (one discontinued) are presented in the drain, and two completions
after it. A write whose beats come only after the host is up is presented once
with a read behind it, and once with a write and two completions behind it.
In two cases the local link goes down, once after the drain and once before
the loss (with the egress flushed), and TLPs are presented after its link-up.
A read, and a FetchAdd whose beat comes after the reset, are taken in the
cycle in which the drain ends. A read waits behind a FetchAdd whose beat is
owed until the drain timer ends, and a read and a FetchAdd are presented in
the far hot reset behind a paused write. Without a link-down every TLP of the
window must be taken before the port opens. No TLP of the window may be
stored, raise an event or get a tracker entry or a UR. An NP of the window
must get exactly one Completer Abort, and none when it is discontinued or
taken in the last cycle of the drain, with the far hot reset high, after the
drain timer or with the egress flushed. The write sent once the host is up
must be stored alone, and every credit must come back. Against the RTL that
ignores the far hot reset the case of the read behind a paused write fails.

Three cases send a 3 DW write of 3 DW, a write of 11 DW and a FetchAdd whose
last beat carries nonzero words past the Length, and the store must see them
as zero. Three cases read the header log after reset (zero) and at the event
of a poisoned write of one beat, of a poisoned write committed at its first
beat and of a malformed read, where it must hold the whole header.

.. list-table::
   :header-rows: 1

   * - Test
     - Command
     - Result
   * - store
     - ``build/lbn_tlp_store_tb/sim`` (built as for ``make test``)
     - PASS
   * - ingress
     - ``build/lbn_ingress_tb/sim`` (built as for ``make test``)
     - PASS
   * - ingress flush
     - ``build/lbn_ingress_flush_tb/sim`` (built as for ``make test``)
     - PASS

The bound checkers ``lbn_tlp_store_chk`` and ``lbn_ingress_chk`` assert the
pop and order rules against a shadow of the posted count, write and commit
space, read latency, port readiness in reset and while closed, tracker
allocation and tag rewrite, the promise count and the backing of every NP
header credit, the credit hold, and a single source and free room for every
local completion. An NP that the arbiter pops as a discard
(``rd_pop_discard``, formed in ``lbn_d2d`` from the pop and ``arb_pk_discard``)
is exempt from the order rule, and the checker asserts that such a pop is of
the NP ring. For the partition, ``lbn_ingress_chk`` asserts that no
partition is chosen while ``host_link_up`` is high, that the apply comes
exactly in the cycle after a choice made with the link down, the store empty
and no store write, that the store is then given the ``cfg_ring`` of the
choice and sees no other ring change, that no NP header credit leaves in the
cycle after an apply, and that the initial credits hold while the link is
up.
