Lambarene-D2D architecture
==========================

The adapter is one block, ``lbn_d2d``, built from the units below. A TLP
entering a host port is checked and stored whole, waits in its host's class
queue until the ordering rules and the far die's credits allow it, is packed
into 256-byte flits, protected by a CRC and a replay buffer, striped over the
lanes, and unpacked on the far die into that host's egress store, from which it
leaves the far port when the controller has credits for it.

.. code-block:: text

   host ports x4 -> ingress x4 -> ingress store x4 -> arbiter -> packer -> link TX -> TX FIFO -> PHY TX -> lanes
                    (parse,       (per-host banks,    (DRR,      (slots,   (seq,      (core to    (stripe,
                     firewall)     class queues)       credits)   prefix)   replay,    word clock) idle, parity,
                                                                            CRC)                   training)

   lanes -> PHY RX -> RX FIFO -> link RX -> deframer -> egress x4 (store, local completions, ordering, port credits) -> host ports x4
           (align,    (word      (seq, ACK,  (slots,
            deskew,    clock to   NAK)        routing)
            lane map,  core)
            CRC)

   completion tracker: entry at ingress NP store write, lookup after the deframer, timeout scan
   credit manager: far credits for the arbiter, local limits and epochs for slot 0
   host state, registers, management channel: CTRL and MGMT slots, APB4

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Clock
     - Job
   * - host ingress (x4)
     - ``lbn_ingress``, ``lbn_firewall``
     - core
     - header parse, classification, malformed and firewall checks, UR for
       dropped NPs, credit release to the controller, tracker allocation and
       tag rewrite
   * - ingress store (x4)
     - ``lbn_tlp_store``, ``lbn_order_queue``
     - core
     - per-host header and slot-interleaved data banks, P/NP/Cpl rings,
       ordering eligibility, head prefetch
   * - credit manager
     - ``lbn_credit_mgr``
     - core
     - far-side link credits, credit epochs, local limits and their rotation
       into slot 0, completion space reservation, management channel credits
   * - arbiter
     - ``lbn_arbiter``
     - core
     - one grant per cycle, deficit round robin across hosts with a starvation
       bound, round robin across classes
   * - flit packer
     - ``lbn_flit_packer``
     - core
     - tunnel prefixes, slot packing across flits, padding rules, CTRL and MGMT
       slots
   * - link layer TX
     - ``lbn_link_tx``, ``lbn_replay_buf``, ``lbn_crc32``
     - core
     - sequence numbers, 64-flit replay buffer, slot 0, CRC, NOP flits, replay
   * - link layer RX
     - ``lbn_link_rx``
     - core
     - sequence check, duplicate drop, NAK events, ACK coalescing, retrain
       trigger
   * - deframer
     - ``lbn_deframer``
     - core
     - slot unpacking, routing to the egress stores, CTRL and MGMT delivery,
       credit return for discarded TLPs
   * - egress (x4)
     - ``lbn_egress`` (with its own ``lbn_tlp_store`` and
       ``lbn_egress_local``)
     - core
     - per-class controller credits, ordering, local completion queues and
       abort parking, link credit release
   * - completion tracker
     - ``lbn_cpl_tracker``
     - core
     - 512 entries per host, tag remap, completion matching, timeout scan,
       synthesized completions
   * - PHY TX
     - ``lbn_phy_tx``
     - tx
     - idle flits, lane striping, spare-lane parity, training words
   * - PHY RX
     - ``lbn_phy_rx``, ``lbn_lane_map``
     - rx
     - word alignment, deskew, lane map, CRC check, flit framing
   * - training control
     - ``lbn_train_ctrl``
     - core
     - training sequence, lane map decision, retrain, link reset on a fresh
       far link layer
   * - host state manager
     - ``lbn_host_state``
     - core
     - per-host bring-up, hot reset, quiesce and credit re-initialization
   * - registers and management
     - ``lbn_regs``, ``lbn_mgmt``
     - core
     - APB4 register file, shadow configuration, remote register access

Clock domains
-------------

The core domain runs at 533.33 MHz and the two word domains at 500 MHz. Beats
cross between them through two dual-clock FIFOs (``lbn_flit_fifo``) of three
flits each that publish whole flits. A reset of either side of a FIFO empties
it, except that a core reset lets the PHY TX finish the flit it is sending
first. The TX FIFO depth adds directly to the ACK, NAK and credit loops. Training
control and status cross through handshake synchronizers.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Size per die
   * - replay buffer
     - 1RW, 256 x 512
     - 16 KB
   * - ingress data store
     - per host 4 x (128 x 128) 1R1W
     - 4 x 8 KB
   * - egress data store
     - per host 4 x (256 x 128) 1R1W
     - 4 x 16 KB
   * - ingress header store
     - per host 128 entries 1R1W
     - 4 x 3 KB
   * - egress header store
     - per host 640 entries 1R1W
     - 4 x 15 KB
   * - egress local completion queues (direct and released)
     - per host 2 x (640 x 96) 1R1W
     - 4 x 15 KB
   * - egress park store
     - per host 1024 x 96 1R1W
     - 4 x 12 KB
   * - egress completion sequence record
     - per host 512 x 32 1R1W
     - 4 x 2 KB
   * - tracker entries and timestamps
     - per host 512 entries, lookup and scan in separate RAMs
     - about 20 KB
   * - flit FIFOs
     - dual-clock, three flits
     - 2 x 768 bytes

Every RAM sits behind ``lbn_ram_1r1w`` or ``lbn_ram_1rw``. In simulation they
are behavioral arrays. For synthesis they tile ASAP7 ``fakeregfile_128x64``
(1R1W) and ``fakeram7_256x256`` (1RW) macros.

Budgets
-------

A 256-byte write with a 4 DW header takes 18 slots, and 15 of the 16 slots of a
flit carry payload, so the ceiling is 213.3 Gb/s of TLP data (225.9 Gb/s with a
3 DW header) against the 205 Gb/s target. Pad slots, early-closed flits, idle
flits, NOP flits and bubbles may cost at most 3.9%.

.. list-table:: Idle-link latency budget, core cycles
   :header-rows: 1

   * - Stage
     - Cycles
   * - ingress parse, firewall, store write
     - 3
   * - queue head visible
     - 1
   * - credit check and grant
     - 2
   * - header and data read
     - 2
   * - packer
     - 2
   * - link TX slot 0
     - 1
   * - beats 1 to 3 and CRC
     - 5
   * - TX FIFO crossing
     - 4.3
   * - wait for the current idle flit (worst)
     - 4.3
   * - PHY TX
     - 1.1
   * - PHY RX align, deskew, lane map
     - 3.2
   * - beats 1 to 3 on the wire and receive CRC
     - 4.3
   * - RX FIFO crossing
     - 4
   * - link RX
     - 1
   * - deframer, stage 0 to output register
     - 4
   * - tracker lookup (completions, in deframer stages 1 to 3)
     - 0
   * - egress store bypass and dispatch to the header register
     - 2
   * - total
     - 44.2

The queue head of a TLP committed in cycle c is visible in c+1. The arbiter
checks it in c+1, decides in c+2 and presents it to the packer in c+3. The pop
to the store and the discard to the tracker leave from registers beside that
path and add no cycle to it.

At a flit error rate of 1e-4 each error costs about one round trip of replayed
flits, about 35 flits at a 200 ns round trip, a goodput loss near 0.35%.

Cut-through forwarding
----------------------

A data path that stores and forwards each TLP makes a 512-byte write wait for
its last port beat at the ingress and misses the 48-cycle latency target. This
section specifies the cut-through data path that replaces it. The sending side
(host ingress, ingress store, arbiter and packer), the receiving side
(deframer and egress) and the completion tracker rules below are in the RTL.

Host ports
~~~~~~~~~~

Both data channels gain a discontinue flag, ``host_ing_data_discontinue`` (in)
and ``host_egr_data_discontinue`` (out), one bit per host. It is valid only on
a beat with the last marker set. A TLP whose last beat carries discontinue is
abandoned by its sender: the receiver discards it whole, header included, and
it may carry fewer data beats than its Length implies. A discontinued TLP never
counts as malformed.

A controller never sends a TLP again after it has discontinued it. A
discontinued egress TLP consumes the controller's credits when its header is
taken, like any TLP, and the controller returns them when it discards it.

An NP whose only data beat carries discontinue is dropped before it takes a
tracker entry, with no completion and no counter, and its credits are
returned.

A pause in the controller's data is legal and never ends a TLP. On egress the
adapter may leave gaps in ``host_egr_data_valid`` between the beats of one TLP.
A TLP that the adapter ends early on egress gets one more beat with
``host_egr_data_last`` and ``host_egr_data_discontinue`` set and zero data. A
beat already offered stays offered until it is taken, except while the host's
``host_hot_reset`` is high, when the adapter may drop valid at once.

Ingress
~~~~~~~

A TLP with data enters its class ring once its header and its first data beat
are in the ingress store. It is marked incomplete until its last beat is
written. An NP carries at most one beat of data and enters its ring complete.
Ingress data credits of an incomplete TLP are released as its slots are read
by the packer, and its header credit with its last segment. When a TLP ends
with a nullify, its unread slots are freed and every data credit of its Length
not yet released is returned with its header credit. Later beats of the TLP
are taken from the port and dropped up to its last marker and are never
written. A down of its own host ends this, because the controller then starts
afresh with a header and the ingress takes data only after a header, so beats
of a TLP cut by the host's own down are never taken.

An open TLP is one that has entered its ring and whose last segment has not
been sent. It ends with a nullify marker only in these cases:

* its controller discontinues it,
* its host goes down or hot-resets,
* the far host is lost,
* its data count disagrees with its Length. Too few beats (last marker early)
  or too many (no last marker on the beat its Length ends with) is logged as
  malformed, and beats up to the last marker are then dropped.

A TLP that has not been granted yet when it ends this way is discarded from
its ring and never sent. Its credits return to the controller, and its place
in the host's posted order retires at the discard. A link reset closes every
open TLP without a nullify. The packer drops every TLP it holds, and the link
reset frees the whole allocation of every TLP in the ingress store, open and
popped ones included. The ingress returns their credits. A nullify marker
that is due when the packer holds a HOST_DOWN, DRAINED or STOPPED message of
the same host precedes that message in the flit stream. An open TLP that is
only paused holds back no message.

Arbiter
~~~~~~~

Complete heads are granted first. An incomplete head is eligible only when no
complete head of any host is eligible and its host has no open TLP in the
packer, so each host has at most one incomplete TLP open at a time. No later
TLP of a ring is granted while that ring has an open TLP, so the segments of
one ring reach the far die in allocation order. An NP or Cpl stamped behind
an open P becomes eligible when that P is popped, one cycle after its grant,
and can be granted one cycle later. The starvation bound applies to
complete heads. Ordering, credits and completion
space are checked at grant exactly as for a complete TLP, and the grant
consumes the far die's header and data credits for the whole TLP. Grants still
in flight count against the credit and completion-space checks of the next
grant. The pop reaches the store from a register, so a ring granted in one
cycle is not granted in the next, while one grant per cycle across all rings
stays.

Packer and flit format
~~~~~~~~~~~~~~~~~~~~~~

The packer never waits on a host. The first segment of an open TLP carries its
prefix, its header and the data slots that are in the store when the prefix is
built. When the next data of an open TLP is not yet in the store, the packer
pads the rest of the beat and carries other traffic. It resumes the TLP in a
later beat with a continuation segment, which has its own prefix and carries
the data slots in the store when that prefix is built. A pending continuation
goes ahead of new grants once three of its data slots, or its last slot, are
in the store. Continuation prefixes and the padding they cause are charged to
the host's DRR deficit. TLPs still start on slot boundaries and may span
flits.

The tunnel prefix gains four fields in its reserved bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 17
     - cont
     - continuation segment, no header slots; host and class name the open
       TLP, and ``length_dw`` is zero
   * - 18
     - end
     - this segment carries the last data slot of its TLP
   * - 19
     - nullify
     - the TLP ends here and must be discarded; the segment carries no data
   * - 25:20
     - seg_slots
     - data slots carried by this segment, 0 to 32

The first segment's ``length_dw`` is the whole TLP's Length, and
``seg_slots`` counts data slots only, never header slots. A nullify marker has
``cont`` and ``nullify`` set, ``end`` clear and ``seg_slots`` and ``hdr_4dw``
zero. ``end`` and ``nullify`` are never both set. A segment that ends its TLP
with no data left to carry, and a nullify marker, are prefix-only slots. The beat rules gain one case: a segment that stops
before the end of its TLP is followed by padding to the end of its beat, so
the data written to one host's ring in one beat stays contiguous. A
continuation or nullify prefix counts against the one prefix per beat. A TLP
that is complete at grant is sent as one segment with ``end`` set, as before.

Deframer and egress
~~~~~~~~~~~~~~~~~~~

The deframer allocates the whole TLP's header entry and data slots in the
egress ring at its first segment, so later TLPs of the same ring are written
behind the space held for it. Per host it keeps the open TLP's class, next slot
and remaining slots, and writes each continuation segment there. A
continuation for a host with no open TLP, or one that names another class, is
a protocol error that is counted and dropped. A nullify marker is handled
whatever the state of the host it names, and one that names a host with no
open TLP is dropped without counting.

The egress offers a header once the header and the first data beat are in the
egress store and every earlier TLP of its port has all its data in the store
or has ended. Local completions without data are exempt. So at most one TLP
per port is waiting for data from the link, and a later TLP never waits
behind a paused one on the data channel. Its data follows as it arrives.
Completions made on the die (UR and Completer Abort) wait beside the store in
queues of their own, and an abort is held back only by an earlier completion
of its own request (Receive side, Local completions).
Egress ordering applies to the order in which headers are offered. A TLP ends on the port with
discontinue on its last data beat when it ends nullified, or when its
remainder can no longer arrive (link reset, far host lost) after its header
has been taken. One whose header has not been taken is dropped silently. When
the local host goes down, a TLP in progress on its port is abandoned at once
and one that has not started is dropped. When such a TLP is dropped, the
whole space allocated for it is freed and its link credits are returned once.
The deframer keeps that host's open state in a discard mode until the TLP's
end or nullify segment arrives, writing none of its data and returning no
further credits.

A host's drain, before DRAINED or HOST_DOWN_ACK, also waits until the host has
no open TLP in the packer and none in progress on its egress port. The drain
timer bounds only the wait for the egress port, where a TLP in progress is
abandoned when it expires. The timer never nullifies a TLP. A drain with a
timer starts with a far host loss, which nullifies the host's open TLP at
once, or with a link reset, which closes it. The nullify marker leaves within
a few beats, so the drain waits for the open TLP to end even after the timer
has expired.

Completion tracker
~~~~~~~~~~~~~~~~~~

A completion is matched, and its tag restored, when its header arrives. Its
bytes count against the entry when its last beat arrives good. A nullified
completion ends its request at once with a Completer Abort, its bytes come off
what the entry still waits for, and later completions of that request are
dropped as late, so the entry leaves quarantine as usual. If an entry expires
while one of its completions is in progress on the port, the egress ends that
completion with discontinue and the Completer Abort follows it. Either way the
request gets exactly one completion that ends it, by its timeout plus one scan
period. An entry whose completion is still open on the link stays out of the
free list until that completion's end or nullify segment arrives. The expiry
counts in the timeout counter, and the remainder of the ended completion is
dropped without counting as late.

Deframer protocol errors are counted in a per-die counter of their own, and
a malformed TLP ended after its grant logs its header as any malformed TLP
does.

Latency
~~~~~~~

With cut-through the latency budget of every TLP type and size is the one
above for a TLP with at most one port beat of data, 44.2 cycles for every
type.
