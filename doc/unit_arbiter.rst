Credit manager, arbiter and flit packer
=======================================

The transmit side between the ingress stores and the link TX is built from three
units in ``clk_core``. The arbiter picks one TLP per cycle from the twelve class
queue heads, the credit manager keeps the far-side credits and the local
completion space that the arbiter checks, and the flit packer turns the granted
TLPs and the CTRL and MGMT messages into 64-byte beats for the link TX.

Credit manager
--------------

Far-side credits are cumulative counters modulo 2^12, one pair (header entries
and 16-byte data slots) per host and class. The available credit shown to the
arbiter is the latest accepted limit minus the consumed count. It is registered
from the next state, so a grant is already subtracted in the cycle after the
arbiter reports it. A received update is applied only when its epoch bit equals
the local epoch of its host. ``hs_ctrl[h].reinit`` flips that epoch and clears
the host's limits and consumed counts, so a channel has no credit until the far
die sends an update with the new epoch. ``link_reset`` sets every epoch to 0 and
clears every counter.

The advertised limit of each local channel starts at the egress ring size from
``cfg_egr_ring`` and grows by one header and the released slots for every
release reported by the egress (``eg_cm_rel``) or the deframer (``dfr_cm_rel``).
It is reloaded from the partition at reset, at ``link_reset`` and at the host's
re-initialization.

Each flit header carries two update fields. The 13 channels are the four hosts
times three classes plus the MGMT channel (channel 4, header limit only). The
fields are chosen by this rule:

* The first field carries a changed channel if there is one. Otherwise it carries
  a channel whose last update is older than half of ``cfg_credit_refresh``, and
  otherwise the next channel of the rotation.
* The second field always carries the rotation channel, and the rotation advances
  past it whenever the link TX takes the fields.

Every channel is therefore repeated within 13 flit headers whatever the traffic.
A channel stays marked as changed when its value moved after the fields were
built. The refresh period in cycles holds when the link TX takes a header at
least every ``cfg_credit_refresh`` / 13 cycles.

Completion space is tracked per host as a reservation of header entries and
data slots against the local egress Cpl ring. It grows by one header for every
NP written at ingress (``ing_cm_np_write``) and by the grant reservation
(``arb_cm_resv_*``). It shrinks by ``trk_cm_unreserve_*``. The ingress sees the
free space less the reservation, less ``ing_cm_np_promised`` (the NP header
credits given to the host and not yet written) and less the 65 headers of the
read spare, floored at zero, so it gives a later credit only by the rule of
the interface specification, Tags and completion tracking. This figure is
registered once, like the arbiter's. The arbiter sees the space less the
reservation and the promised credits, less two further headers. Promised
credits are left out of the arbiter's view because each one already owns a
ring entry, and a grant that took it would leave an NP written later without
room for its completion. The two headers are held back because the ingress can
give a credit in each of the two cycles before its count reaches the arbiter's
view.

The far target has two MGMT request buffers. ``cm_mg_credit_ok`` is high while
the far MGMT limit exceeds the requests sent. Every ``mg_cm_req_freed`` pulse
advances the local MGMT limit by one.

Arbiter
-------

A head is granted when all of these hold:

* the store shows it valid, and it was shown eligible in the cycle before,
* ``hs_ctrl[h].up`` is high, ``hs_ctrl[h].ing_flush`` is low and
  ``hs_ctrl[h].arb_hold[c]`` is low for its class c,
* its ring was not granted in the previous cycle,
* at least one header credit and ``data_slots`` data credits are available after
  the grants not yet counted,
* for an NP, the completion space covers its worst-case completions less the
  header taken at ingress, after the reservations not yet counted,
* no ``link_reset`` in the decision cycle.

Hosts are served by deficit round robin. A host with a positive deficit is served
in turn, one TLP per turn, and is charged its header and data slots. When every
host that can be served is in debt, each active host receives its quantum
(``cfg_drr_quantum[h]``) and a new round starts. A host that still holds a positive
deficit when a round starts, because it had no credit to spend it on, is given
its quantum in place of that deficit, and a host without a head drops a
positive deficit at once. Hosts that stay eligible with credits therefore
share the granted slots in proportion to their quanta, and a host held back by
far credits gets less than its share. A host whose eligible head has
waited ``cfg_starve_bound`` cycles is served ahead of the round (0 disables the
bound). Classes within a host are served round robin.

The arbiter is pipelined in two stages, and its decision reads flops only.

.. list-table:: Arbiter pipeline, decision in cycle t
   :header-rows: 1

   * - Cycle
     - Stage
     - Reads
     - Result
   * - t-1
     - checks
     - head and next entry of every ring with their eligibility, link credits,
       expired bits of the NP head and next, grant of cycle t-2
     - per ring and entry: send, discard, cost, refill cost, completion need
   * - t
     - decision
     - registered checks, pop register, store head flops, ``hs_ctrl``,
       ``cm_arb_hdr_avail``, ``cm_arb_cpl_*_avail``, deficits, pointers, open
       flags, ``ing_arb_close``, ``ing_arb_nullify``, ``link_reset``
     - grant outputs and the pop register
   * - t+1
     - outputs
     - \-
     - ``arb_st_pop``, ``arb_pk_*``, ``arb_cm_*``, ``arb_trk_grant_*``
   * - t+2
     - discard
     - \-
     - ``arb_trk_discard_*``

Each ingress store shows the head of every ring and the entry behind it
(``st_arb_next``) with the eligibility of both. The store pops in the cycle
after the decision, so in cycle t-1 it still shows a TLP granted in t-2 as the
head of its ring. A ring granted in cycle t-1 is not granted in t, so a ring
can be granted every second cycle while one grant per cycle across all rings
stays. In cycle t the decision takes the registered outcome of the entry behind
the head for a ring granted in t-2, and that of the head otherwise. Either way
the entry is the store's head in cycle t, and the granted entry, its
completeness and its validity are read from the head flops of the store.

The credit manager counts a grant from the second cycle after the decision, so
the checks of cycle t-1 see credits that hold every grant up to t-3. The grant
of t-2 is subtracted with its class and slots as recorded, whatever the expired
bit of its entry says by then. The grant of t-1 is never of the same ring. The
completion space is compared in the decision cycle, where it holds every
reservation up to t-2, so the need of the candidate alone is compared. The
decision also requires a header credit in cycle t, so a credit cleared by
re-initialization or a mute is honoured at once.

The store shows eligibility with the P pop of the same cycle counted, so an NP
or Cpl that waited only for a P granted in t-2 is granted in t at the earliest,
two cycles after the P. Eligibility never goes back before the pop, so a
registered eligibility is never too optimistic.

A head that was not checked in the previous cycle, such as the first commit to
an empty ring or a head that follows a pop before the entry behind it was shown,
can be granted one cycle after it appears. The packer sees the grant in the
cycle after the decision, together with the pop, and the output register holds
the next grant while the packer works on the current TLP.

The expired bit of the NP head and of the entry behind it is read in the checks
through the NP index and registered with them. The decision also compares the
expired bits of every tracker entry with their copy of the previous cycle. When
an entry of a host turned expired since the checks, no NP of that host is sent
in that cycle, so a grant never reaches the tracker for an entry that was
expired in the decision cycle. The decision still compares the NP index of the
chosen entry with the store's NP head.

A flush would empty a ring before the pop arrives, so no grant is made to a
host in a cycle of its ``hs_ctrl.ing_flush``, and none at all in a cycle of
``link_reset``. The pop of the previous decision then arrives together with the
flush, which the store handles as a pop before the flush.

A head that the ingress is still writing (``st_arb_head_complete`` low) is
checked like any other and its grant spends credits for the whole TLP, but it
goes only when no complete head of any host can go in that cycle, its host
has no open TLP and the ingress neither closes nor nullifies the host's open TLP
in that cycle (``ing_arb_close``, ``ing_arb_nullify``). The store settles such
an end before the pop arrives, and the grant would otherwise reach the packer
for an entry that the store no longer shows as open. Its grant sets the host's open flag (``arb_open``) with its
class and carries ``arb_pk_incomplete``. While the flag is set, nothing more of
that ring is granted, so segments of one ring leave in ring order, and no
second incomplete head of the host is granted. The packer clears the flag with
``pk_arb_done`` when it sends the TLP's last segment or nullify marker, or
drops the TLP at a link reset. ``arb_open`` also goes to the host state
manager, whose drain waits for it. The starvation bound counts waiting complete
heads only. ``pk_arb_charge`` subtracts the continuation prefixes and padding
of a host from its deficit.

An NP whose ``trk_arb_expired`` bit is set is popped without credits and passed
to the packer with ``arb_pk_discard``. It does not wait for the store to show
it eligible, because nothing of it is sent and its Completer Abort comes from
the tracker's expire operation. ``arb_trk_discard_*`` reports it to the
tracker one cycle later, from a register of its own, and ``arb_hs_granted``
stays low. A discard held in that register in a cycle of
``hs_ctrl[h].local_down`` is dropped, because the tracker clears the host in
that cycle and a later discard would carry its new generation.

Worst-case completion reservation
---------------------------------

The reservation of an NP is computed from its header one cycle ahead of the
decision. For a memory read of length L DW at DW offset a = A[5:2] inside its
64-byte block, with every division rounded down:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - completions n
     - (a + L + 15) / 16
   * - data slots, n = 1
     - ceil(L / 4)
   * - data slots, n > 1
     - (4 - a / 4) + ((a + L - 1) mod 16) / 4 + 1 + 4 (n - 2)

A length field of 0 means 1024 DW. Other requests take one completion:

.. list-table::
   :header-rows: 1

   * - Request
     - Data slots
   * - FetchAdd, Swap
     - ceil(L / 4)
   * - CAS
     - ceil(L / 8)
   * - IO or configuration read
     - 1
   * - IO or configuration write
     - 0

The grant reports n - 1 headers and all the data slots to both the credit
manager (``arb_cm_resv_*``) and the tracker (``arb_trk_grant_*``), because one
header was reserved at ingress.

Flit packer
-----------

A planner builds one beat per cycle. It continues the segment left from the
previous beat and then starts at most one new segment: CTRL first, then MGMT,
then a nullify marker, then a continuation with three data slots or its last
slot in the store, then the next grant, and last any other continuation. A new TLP is not started in a beat that holds a segment of
the same host in another class, and the rest of that beat is padded with zero
slots. The planner issues the store reads for the data slots of the beat in the
same cycle, one read per host. The tail of one TLP and the start of the next TLP
of the same host and class are neighbours in their ring, so a single read serves
both. Two cycles later the read data is merged with the header, prefix and
message slots and the beat is written to an output queue of eight beats.

A flit is started only when something is pending and the output queue has room
for all four beats, so beats 1 to 3 always follow beat 0 on consecutive cycles.
Once started, the remaining beats are planned without waiting, and beats with
nothing to carry are zero. ``ltx_pk_ready`` may therefore drop only at flit
boundaries. The grant is taken through a two-entry queue that is bypassed when
empty.

A grant with ``arb_pk_incomplete`` is sent as segments. Its first segment
carries the header and the data slots the store reports written
(``st_pk_open_written``) when the prefix is built. When that is not the whole
TLP, the segment stops, the rest of its beat is padded and the TLP waits in a
per-host register with its ring pointer and remaining slots. A continuation
(own prefix, ``cont`` set) carries what has been written since, and the one
that carries the last slot has ``end`` set. When the store reports the TLP
nullified (``st_pk_open_nullified``), a one-slot nullify marker ends it. A
waiting TLP never shares a beat with another segment of its host. A CTRL
message HOST_DOWN, DRAINED or STOPPED of a host waits while the host's
``arb_open`` and ``st_pk_open_nullified`` are both set, so a nullify marker
that is due goes out first. A TLP that is only paused holds back no message,
because the one message register serves every host. A grant that is complete
is sent as one segment with ``end`` set.

Each segment is released to its store (``pk_st_release``) one cycle after the
read data of its last slot returned, with a header count of one when it ends
its TLP. A nullify marker releases the TLP's remaining slots with its header.
A discarded NP is released in order with the other segments. The releases of
one host in one beat are of one class and merge into one release.

After ``link_reset`` the packer drops its planned beats, messages and pending
releases, closes every waiting TLP without a nullify marker and drains both
queues. Grants offered during the drain (up to ten cycles) are accepted and
dropped, and an incomplete one raises ``pk_arb_done`` for its host.
``pk_hs_ctrl_ready`` and ``pk_mg_ready`` are low in the link-reset cycle and
during the drain, so a CTRL or MGMT message offered then stays with its sender
and is taken in the first cycle after the drain.

Throughput of one host
----------------------

One host sending 256-byte posted writes alone is limited by its far egress P
ring, not by the transmit side. A host can have no more data in flight than the
far ring advertises, 256 slots (4,096 bytes) at the reset partition, and a slot
comes back only after the far controller has taken the TLP and a flit header in
the other direction has carried the new limit. About 65 Gb/s against 4,096
bytes means a credit round trip of about 500 ns at the 200 ns wire round trip.
A host at 16 GB/s would need about 8 KB, that is 512 slots, in the far P ring,
or a credit round trip near 250 ns. Four hosts use four rings, so together they
reach the link rate.

The transmit side carries more than one host needs. The ingress port takes one
256-bit beat per cycle, that is a 256-byte write every eight cycles (136 Gb/s).
One ring can be granted in every second cycle, and the packer fills 100 % of the slots
with back-to-back 256-byte writes. The ingress P ring frees a TLP's credits when
the packer has read it, which does not wait for the far die.

Measured results
----------------

The results come from ``lbn_flit_packer_tb`` and ``lbn_arbiter_tb``, run by
``make test``. The arbiter testbench checks every grant against the credits the
far model advertised and the completion space against its own ring model, so a
grant that spends a stale credit fails it. The bound assertion
``a_credit_not_negative`` checks in every build that the link credits seen with
a grant, which include every earlier grant, still cover it.
``a_reservation_not_negative`` checks an NP grant against the completion space
of its decision cycle, which must cover the grant together with the grant then
in flight. The completion space is not checked in the grant cycle, because a
completion written into the egress ring before its reservation is released
lowers it between the two cycles without any grant. The packer testbench sends
24 down, drained and stopped messages of all four hosts while one host's write
is paused for 2,000 cycles, and every message must leave during the pause. It
also holds the link so that a due nullify marker and a message of its host wait
in the packer together, and the marker must leave first. With two flits held
in the output queue by the link TX, a CTRL and a MGMT message are offered in
the link-reset cycle and in each of the 14 cycles after it, and each must leave
exactly once.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
   * - grant to beat 0, idle link, header only or one data slot
     - 3 cycles
   * - packing efficiency, 4 hosts x 100 back-to-back 256-byte writes, 4 DW header
     - 100.000 % (7200 slots in 480 flits, no bubble)
   * - packing efficiency, same with 3 DW headers
     - 99.853 % (6800 slots in 454 flits, the loss is the last flit)
   * - DRR shares, quanta 18, 36, 54 and 72 slots
     - 10.1 %, 20.0 %, 30.0 % and 39.9 % of granted slots
   * - longest wait against a quantum of 4095, bound 40 cycles
     - 44 cycles
   * - one ring of posted writes of 1 to 8 DW, ample credits, entry behind the head always shown
     - 1007 grants in 2000 cycles, 1006 of them two cycles after the previous one, none on the next cycle
   * - the same ring on 5 header and 20 data credits, released 5 to 60 cycles after use
     - 287 grants, 164 of them two cycles after the previous one, no credit overrun
   * - mixed traffic with NPs that expire while queued, often at the head
     - 421 such expiries, 6 of them met a grant already decided, no NP sent that was expired in its decision cycle
   * - completions held on rings of 96 headers, NP header credits given as the ingress gives them
     - no ring booked beyond its size, a ring within two headers of full with credits out for 5834 host cycles
   * - longest interval between updates of one channel, header taken every 4 cycles
     - 52 cycles (bound 64)
   * - incomplete heads among slow mixed traffic with expiries
     - 300 open grants, no grant of a ring behind its open TLP and no second open TLP of a host
   * - DRR with host 0 charged one slot every 4 cycles, equal quanta
     - host 0 granted 16344 and charged 4999 slots, the other hosts 21318 each
