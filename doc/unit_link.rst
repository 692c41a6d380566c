Link layer units
================

The link layer is three modules in ``clk_core``. ``lbn_link_tx`` numbers the
DATA flits from the packer, keeps them in the replay buffer, fills slot 0,
computes the CRC and writes whole flits to the TX FIFO. ``lbn_replay_buf``
places the 64-flit replay buffer on one ``lbn_ram_1rw`` of 256 x 512 bits.
``lbn_link_rx`` reads flits from the RX FIFO, checks their sequence numbers,
passes accepted flits to the deframer and hands the far ACK, NAK, credit and
retrain fields to the rest of the core. The protocol and the slot 0 layout are
those of the flit format (sections "Flit header" and "Link layer").

Link TX
-------

A flit is launched from one of three sources, one flit at a time: a new DATA
flit from the packer, a replayed DATA flit read from the replay buffer, or a
NOP flit. A launched flit occupies four consecutive cycles. Its beats pass a
source multiplexer, where slot 0 of beat 0 is built from the state of that
cycle, and a register stage that feeds both the ``lbn_crc32`` engine and an
eight-beat ``lbn_sync_fifo``. The CRC value goes into a two-entry FIFO. A flit
is written to the TX FIFO once its CRC is known and ``fifo_ltx_flit_space`` is
high, beat 0 first with the CRC in bytes 12 to 15 and beats 1 to 3 on the next
three cycles. At most two launched flits wait for the TX FIFO, which is enough
for one flit every four cycles while the TX FIFO drains.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - packer beat 0 to slot 0 built (register stage)
     - 1
   * - CRC over beats 0 to 3 and CRC FIFO
     - 5
   * - packer beat 0 to TX FIFO write of beat 0, idle link
     - 6

New flits take the next sequence number and are written to the replay buffer
at beats ``4*(seq%64)`` to ``4*(seq%64)+3`` as they arrive, with slot 0 left as
the packer sent it. ``ltx_pk_ready`` is high for beat 0 when the link is up, no
replay is running, fewer than 64 flits are unacknowledged and the output has
room, and it stays high for beats 1 to 3. A replayed flit reads its four beats
one cycle ahead of the multiplexer. One idle cycle is left after a replayed
flit, because the next packer beat would meet the last replay read in the
multiplexer.

Slot 0 takes ``local_ack_seq``, ``local_nak`` and ``local_nak_id`` from the link
RX, both credit fields from ``cm_ltx_upd`` (``ltx_cm_upd_taken`` pulses in the
same cycle) and the retrain bit. A NOP flit has kind NOP, the next DATA
sequence number and zero payload. It is not numbered or stored.

An ``rg_retrain_req`` pulse that arrives while ``tc_link_up`` is high opens a
retrain request, and an open request is cleared in every cycle in which
``tc_link_up`` is low. Every flit built while the request is open carries the
retrain bit. The bit of each flit that starts into the TX FIFO is counted.
When the fourth one starts, the request closes and ``ltx_tc_retrain_req``
pulses for one cycle in the next cycle, and the training control takes the
link down on that pulse. The
TX FIFO holds three flits, so by then the first flit with the bit has left it
for the lanes.

When no DATA flit can be launched, a NOP is launched if any of these holds:

* the link RX pulsed ``ack_due`` or ``nak_due`` since the last flit,
* at least ``cfg_ack_coalesce`` accepted flits have not been acknowledged in a
  flit header yet,
* ``cfg_ack_timer`` cycles passed without a flit (0 disables this),
* a retrain request waits.

``ltx_flit_boundary`` is high in every launch cycle and in every cycle in which
the link is down and no flit is being launched. ``ltx_rg_replay`` pulses once
per replay started.

Replay
------

A far ACK is applied when it releases between 1 and the number of
unacknowledged flits, and ignored otherwise. Flits are released in sequence
order. A replay starts from the oldest unacknowledged flit when a far NAK
carries an identifier other than the last one acted on, when the replay timer
expires, or when ``tc_ltx_replay_req`` pulses, in each case only if flits are
unacknowledged after the ACK of the same cycle. A NAK that finds nothing
unacknowledged only updates the identifier. A new start during a replay
restarts it from the oldest flit after the flit being launched has finished.
An ACK that releases flits the replay has not reached yet moves the replay on
to the oldest unacknowledged flit. The replay ends when it reaches the next new
sequence number.

The replay timer counts cycles while the link is up and flits are
unacknowledged. It clears on ACK progress, on a replay start and when nothing
is unacknowledged.

Nothing is launched while ``tc_link_up`` is low. Flits already launched still
go to the TX FIFO, and the PHY side drops them while the link trains. A
``link_reset`` clears the sequence numbers, the window, the replay state, the
NAK identifier and the NOP triggers. The flit being launched is completed with
zero beats if the packer stops, and it is dropped at the output together with
every other launched flit that has not started into the TX FIFO. If the TX FIFO
stops taking beats in the middle of a flit, which only a FIFO reset can cause,
the rest of that flit is dropped so the next flit starts at beat 0.

Link RX
-------

``lrx_fifo_ready`` is always high, so a published flit is read in four
consecutive cycles. Beat 0 is classified in the cycle it is read:

.. list-table::
   :header-rows: 1

   * - Beat 0
     - Action
   * - CRC good, DATA, sequence number equal to the expected one
     - accept, deliver beats 0 to 3 one cycle later, advance ``local_ack_seq``,
       clear the outstanding NAK
   * - CRC good, DATA, sequence number 1 to 511 ahead
     - gap (``seq_error``), NAK event
   * - CRC good, DATA, sequence number behind
     - ``duplicate``, dropped
   * - CRC bad, any kind
     - ``crc_error``, NAK event
   * - CRC good, NOP
     - header fields only
   * - CRC good, IDLE
     - dropped

A NAK event with no NAK outstanding sets ``local_nak``, increments
``local_nak_id`` and pulses ``nak_due`` and the ``nak_sent`` event. From every
flit with a good CRC and kind DATA or NOP (duplicates included) the link RX
pulses ``lrx_ltx.ack_valid``, ``lrx_cm_upd_valid`` with both credit fields and,
if the NAK bit is set, ``lrx_ltx.nak_valid``. ``ack_seq`` and ``nak_id`` hold
their last values. While ``tc_link_up`` is high, a good flit pulses
``lrx_tc_far_retrain`` when its retrain bit is set and the bit of the last good
flit was clear. The last bit is cleared while ``tc_link_up`` is low and by
``link_reset``, so a far die that holds the bit over several flits asks for one
retrain each time the link is up. ``ack_due`` pulses each time
``cfg_ack_coalesce`` more flits have been accepted. ``cfg_crc_retrain_limit``
consecutive bad flits pulse ``lrx_tc_retrain_req`` (0 disables it). A good
DATA or NOP flit whose NAK bit is set and whose ``nak_id`` differs from the last
one taken pulses the ``replay`` bit of ``lrx_rg_event``, which RX_REPLAY_COUNT
counts, so each NAK event of the far die counts once however many flits carry
it. The last identifier is cleared by reset and by ``link_reset``, where the
far die restarts its identifiers.

Hand-offs at a link reset
-------------------------

``tc_link_reset`` pulses for one cycle when the training ends, and
``tc_link_up`` rises in the next cycle. It is low from the start of the
training, so no flit is launched and no credit update or ACK leaves this die
before the link reset. Every unit that hands work to a unit that a link reset
empties is listed below with the reason that nothing is lost or counted
twice.

.. list-table::
   :header-rows: 1

   * - Hand-off
     - At a link reset
   * - host state manager to packer (``hs_pk_ctrl``)
     - The packer takes no message in the link-reset cycle or during its drain.
       The manager drops the message it holds at the link reset and keeps a
       later one until the packer takes it.
   * - management channel to packer (``mg_pk``)
     - Same ready rule. The output register is cleared at the link reset, and
       the requester ends the access it was waiting for with an error.
   * - arbiter to packer (``arb_pk``)
     - A grant shown in the link-reset cycle or during the drain is dropped.
       It was decided before the reset, because every host leaves UP then and
       no host is UP again before a HOST_UP, which waits for the drain. The
       store empties on ``flush_all``, the credit manager clears its counters
       and drops a grant of the link-reset cycle, and the tracker ends the NP
       in its sweep.
   * - tracker operations
     - The deframer masks lookups, ends and nullifies in the link-reset cycle,
       and the tracker loads no grant then. An entry allocated by the ingress
       in that cycle is ended by ``far_lost`` in the next cycle.
   * - deframer outputs
     - The deframer drops the beats in its pipeline and holds back credit
       returns and messages for one more cycle. An output in the link-reset
       cycle comes from a flit that the far die sent after its own link reset
       and replays, because no ACK left this die. Such a flit carries no TLP
       and no MGMT message, since no host is UP and no MGMT credit has been
       advertised yet. The host state manager drops a CTRL message of that
       cycle, because its link reset goes first.
   * - credit manager updates
     - The link reset goes ahead of every update of its cycle and clears the
       counters, and the advertisement is reloaded in the next cycle. A
       ``mg_cm_req_sent`` or ``mg_cm_req_freed`` pulse of that cycle belongs
       to a MGMT message that the link reset removes from the output register.
       The far die repeats every update channel within 13 flit headers.
   * - link TX to TX FIFO
     - No flit is being written when the link reset comes, because nothing
       was launched during the training. Launched flits that have not started
       into the TX FIFO are dropped.
   * - packer to ingress store (reads and releases)
     - Planned beats and pending releases are cleared at the link reset, so
       nothing reaches a store after ``flush_all`` has emptied it.

Timers and limits
-----------------

.. list-table::
   :header-rows: 1

   * - Register
     - Reset value
     - Unit
     - Use
   * - ACK_COALESCE
     - 8
     - flits
     - NOP when this many accepted flits are unacknowledged
   * - ACK_TIMER
     - 64
     - core cycles
     - longest gap between two flits while the link is up
   * - REPLAY_TIMER
     - 512
     - core cycles
     - replay when this long without ACK progress
   * - CRC_RETRAIN_LIMIT
     - 16
     - flits
     - consecutive bad flits that request a retrain

REPLAY_TIMER must exceed the ACK round trip including the coalescing delay,
or a clean link will replay. The testbench sees no replay on a clean link at
the reset values with a 200 ns wire round trip.

Verification
------------

``lbn_link_tx_tb`` connects two link TX and RX pairs through two pairs of
``lbn_flit_fifo`` (core at 1.875 ns, word clock at 2 ns) and a behavioral PHY
that sends one flit or idle slot every four word clocks over a wire of 100 ns
each way. It can corrupt (CRC bad), drop, block or delay flits per direction
and inject forged NOP flits with a good CRC. Every flit leaving a die is checked
against zlib's ``crc32`` over DPI and its slot 0 is checked. Every delivered flit
must be the next one sent, and at the end of each phase every sent flit must be
delivered and acknowledged. In every cycle the ``replay`` event of each link
RX must match a model that reads slot 0 of every good flit at the RX FIFO
output. The checkers ``lbn_link_tx_chk``,
``lbn_link_rx_chk`` and ``lbn_replay_buf_chk`` are bound. Run it with
``make test``. The phases and the scenarios each must reach are:

.. list-table::
   :header-rows: 1

   * - Phase
     - Checked
   * - clean traffic with random gaps
     - delivery, NOP flits while idle
   * - retrain requests on an idle link, under full traffic, and at once
       after a retrain in which the far die's last good flit carried the bit
     - exactly one ``lrx_tc_far_retrain`` at the far die and exactly one
       ``ltx_tc_retrain_req`` per request, a whole flit with the bit taken by
       the PHY before that pulse, pulse within six flit times plus 24 core
       cycles (50 cycles here)
   * - 1 % corrupted and 0.2 % dropped flits
     - CRC error count equals corrupted flits, NAK during a replay, duplicates
   * - one dropped flit
     - one sequence error and exactly one NAK replay, no timer replay, one
       far NAK event at the sender
   * - far flits blocked for 3,000 cycles
     - window full at 64, timer replay, ACK releasing flits ahead of a replay
   * - lost NAK
     - recovery
   * - ACKs delayed by a further 1.2 µs
     - sequence wrap with 64 flits unacknowledged
   * - forged ACKs outside the window
     - ignored
   * - 100 % corruption for 200 cycles
     - ``lrx_tc_retrain_req``
   * - 12 retrains, some with FIFO resets and a TX FIFO reset inside a flit
     - replay after retrain, flit cut at the TX FIFO
   * - link restarts and core resets of one die
     - delivery restarts with the first new flit
   * - goodput, both directions saturated
     - loss under 2 % at a flit error rate of 1e-4
   * - one DATA flit arriving with kind IDLE and a bad CRC
     - one CRC error and exactly one NAK replay
   * - retrain bit set by the testbench in every flit of one die, before and
       after the retrain that the testbench runs on the first far request
     - exactly one ``lrx_tc_far_retrain`` in each link period
   * - ``link_reset`` on both dies in the cycle after a launch, link down
     - the first eight flits written to each TX FIFO afterwards number from
       0, so no flit launched before the reset is sent
   * - ACK timer at 0 on a quiet link after the last ACK went out
     - no NOP flit for 1,000 cycles

Measured with seed ``0x1b5a0d2d``:

.. list-table::
   :header-rows: 1

   * - Flit error rate
     - Flits delivered
     - Goodput (fraction of link flit slots)
   * - 0
     - 200,016
     - 1.000
   * - 1e-4 (22 corrupted flits)
     - 200,022
     - 0.996 (loss 0.42 %)

Each error costs about 38 flits, one round trip of replayed flits. The
shortest time from packer beat 0 to the TX FIFO write of beat 0 is 6 cycles.
