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

   lanes -> PHY RX -> RX FIFO -> link RX -> deframer -> egress x4 (store, ordering, port credits) -> host ports x4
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
     - ``lbn_egress`` (with its own ``lbn_tlp_store``)
     - core
     - per-class controller credits, ordering, local completions, link credit
       release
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
it. The TX FIFO depth adds directly to the ACK, NAK and credit loops. Training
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
   * - deframer
     - 2
   * - tracker lookup (completions only)
     - 2
   * - egress bypass and dispatch
     - 3
   * - total
     - 43.2 (45.2 for completions)

At a flit error rate of 1e-4 each error costs about one round trip of replayed
flits, about 35 flits at a 200 ns round trip, a goodput loss near 0.35%.
