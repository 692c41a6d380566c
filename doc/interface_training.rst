PHY interface and link training
===============================

Each direction of the link has 17 lanes of 32 bits per word clock. Lanes 0 to
15 carry flit data and lane 16 is the spare. Bit 0 of a lane word is sent
first. The receive word clock is the far die's transmit clock, forwarded with
the data, so the receiver sees every lane at the same rate but with its own
bit offset and up to 16 UI of skew against the other lanes. Training finds the
offsets, removes the skew, checks every lane and agrees on a lane map with the
far die before any flit is sent.

Flit transmission
-----------------

A 512-bit beat is striped one 32-bit word per logical lane, with logical lane
``l`` carrying beat bits ``[32l+31:32l]``. A flit of four beats takes four word
clocks in x16 mode. In x8 mode a beat takes two word clocks on eight logical
lanes. Logical lane ``l`` carries beat word ``l`` in the first word clock and
beat word ``l+8`` in the second, so a flit takes eight word clocks.

After training, flits are sent back to back with no gap. A flit is read from
the TX FIFO only when all four of its beats are there. Otherwise an idle flit
is sent. Its slot 0 holds a flit header with ``kind`` = ``FLIT_IDLE`` and every
other field zero, bytes 12 to 15 hold the CRC ``0xA190A937`` (little-endian)
and the other 240 bytes are zero. The receiver drops an idle flit only once its
CRC is known to be good. A flit whose CRC fails is a bad flit whatever its
kind field holds, and it is answered with a NAK, so a real flit whose kind
was corrupted into ``FLIT_IDLE`` is replayed rather than lost. Flits in the TX
FIFO while the link trains are discarded, because the link layer replays them
afterwards.

The lane map turns logical lanes into physical lanes:

.. list-table::
   :header-rows: 1

   * - Map
     - Logical lane ``l`` is sent on
     - Spare lane 16
   * - x16
     - physical lane ``l``
     - parity
   * - x16, spare for lane ``b``
     - lane ``l`` for ``l < b``, lane ``l+1`` for ``l >= b``
     - logical lane 15
   * - x8 lower
     - lane ``l`` (``l`` = 0 to 7)
     - parity
   * - x8 upper
     - lane ``l+8`` (``l`` = 0 to 7)
     - parity

Lanes that carry no flit data send zero words with ``phy_tx_valid`` low. The
spare is always driven. When it is not substituted, bits ``[2p+1:2p]`` of its
word are the parity of physical lane ``p`` in the same word clock: bit ``2p``
is the XOR of the even bits of the lane word and bit ``2p+1`` the XOR of its
odd bits. Unused lanes send zero words, so their parity bits are zero.

Training words
--------------

During training every one of the 17 lanes carries a repeating ordered set of
four words, sent in the same word clock on all lanes:

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - marker A, ``0x24EDE6A4``
   * - 1
     - info word of the lane
   * - 2
     - marker B, ``0x8A6A63EC``
   * - 3
     - bitwise complement of word 1

The markers were chosen so that neither appears at a wrong bit offset in any
error-free stream of ordered sets, whatever the info words hold.

.. list-table:: Info word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 4:0
     - ``lane``
     - physical lane number, 0 to 16
   * - 7:5
     - ``state``
     - training state of the sender (table below)
   * - 8
     - ``fresh``
     - the sender's core has not brought the link up since its core reset
   * - 13:9
     - ``spare_for``
     - decision: lane replaced by the spare
   * - 14
     - ``spare_used``
     - decision: spare substituted
   * - 15
     - ``x8_upper``
     - decision: x8 on lanes 8 to 15
   * - 16
     - ``width_x8``
     - decision: x8 mode
   * - 17
     - ``valid``
     - decision fields are meaningful
   * - 31:18
     - ``tag``
     - constant ``0x0789``

The decision fields carry the lane map that the sender's receiver chose for
the reverse direction, that is for the far transmitter.

.. list-table:: Training states
   :header-rows: 1

   * - Code
     - State
     - Meaning
   * - 0
     - ``TS_HUNT``
     - the sender's receiver is aligning and checking lanes
   * - 1
     - ``TS_DECIDED``
     - the sender advertises its decision
   * - 2
     - ``TS_READY``
     - the sender has its own decision and the far one
   * - 3
     - ``TS_SOD``
     - start of data, sent in exactly one ordered set

Receiver procedure
------------------

Alignment runs on every lane independently. Each word clock the last two
words of the lane are searched for marker A at all 32 bit offsets. From a hit,
the lane verifies marker B two words later, then A, B and A again at the same
offset. After these four confirmations the lane is locked. A lane whose valid
is low does not lock. The hunt ends when every valid lane is locked or 128
word clocks after the first lane locked.

Each locked lane records the word clock, modulo 4, in which it found marker
A. A skew of at most 16 UI leaves the lanes on at most two adjacent phases.
The reference phase ``R`` is the one that maximizes the number of lanes on
``R`` or ``R-1``, with ties going to the phase with fewer lanes on ``R-1``.
Lanes on ``R-1`` are delayed by one word and lanes on any other phase are
treated as bad.

The lane check then runs for 256 word clocks, starting at a marker A word. On
each lane a word counts as an error when marker A or B is wrong, when word 3 is
not the complement of word 1, when the info tag or lane number is wrong, or
when the lane valid is low. A lane is good when it is locked and deskewed, its
valid is high and it has fewer than 4 errors in the window.

The far die's info is read at every word 3. Lanes whose ordered set checked
out vote, and the info is accepted when more than half of the deskewed lanes
voted. Each field bit is then decided by majority of the voters.

Lane map decision
-----------------

The receiver decides its own map from the good-lane mask of one lane check.
Rules are tried in order:

.. list-table::
   :header-rows: 1

   * - Good lanes
     - Map
   * - all 16 data lanes
     - x16 without spare
   * - 15 data lanes and the spare
     - x16 with the spare for the bad lane
   * - lanes 0 to 7
     - x8 lower
   * - lanes 8 to 15
     - x8 upper
   * - anything else
     - training fails and restarts at once

Without lane repair (``LANE_REPAIR_EN`` = 0) only the first rule applies and
any bad data lane makes training restart. Spare parity is checked only when
the spare was good in the lane check and is not substituted.

Sequence
--------

Each die runs the sequence below from its core domain. Both directions train
at once.

#. The transmitter sends ordered sets with ``TS_HUNT`` and ``fresh``, and the
   receiver aligns, deskews and checks its lanes.
#. When the check ends, the receiver decides its map, arms its framing with
   that map and the transmitter advertises the decision with ``TS_DECIDED``.
#. When a valid far decision has been received, it becomes the transmit map
   and the transmitter advertises ``TS_READY``.
#. When the far die advertises ``TS_READY`` or ``TS_SOD``, or flits are already
   arriving, the transmitter finishes the current ordered set, sends one
   ordered set with ``TS_SOD`` and starts flits with the word clock after it.
#. The receiver starts framing when more than half of the lanes of its map
   carry a checked ``TS_SOD`` set. The first flit word is the word after that
   set's word 3.
#. The link is up in the core domain once this die sends flits and receives
   flits.

If either die reported ``fresh``, or this die's own core was reset, the link
layer reset (``tc_link_reset``) pulses for one cycle just before the link comes
up. Otherwise the link layer kept its state and a replay request
(``tc_ltx_replay_req``) pulses in the cycle the link comes up.

Training restarts from the first step when it has not finished within 8,192
core cycles, when the decision fails, or when the die is sending flits and
the far die advertises ``TS_HUNT`` or ``TS_DECIDED``.

It also restarts when the die has spent 1,024 core cycles in step 4 or later
without receiving flits, counted from the cycle in which it decided to send
its ``TS_SOD`` set. This covers a start-of-data set lost on the lanes. The far
die then sends flits that this receiver does not frame, and the training
words of the restart make the far die retrain as well. The round trip of the
lanes must be well below this wait, or a healthy link will restart.

Retrain
-------

A running link retrains when any of these happens:

.. list-table::
   :header-rows: 1

   * - Trigger
     - Seen by
   * - ``lrx_tc_retrain_req``, repeated CRC failures
     - link RX
   * - ``lrx_tc_far_retrain``, retrain bit in a far flit header
     - link RX
   * - ``ltx_tc_retrain_req``, software request announced to the far die
     - link TX
   * - 16 parity errors on one used lane within 4,096 word clocks
     - receiver
   * - a used lane, or the parity spare, dropping ``phy_rx_valid``
     - receiver
   * - marker A on most used lanes, marker B two words later and marker A
       again two words after that
     - receiver (far die started training)
   * - the transmitter stopped sending flits (transmit domain reset)
     - core
   * - the receiver stopped receiving flits (receive domain reset)
     - core

A retrain starts the sequence again. The far die joins when its receiver sees
the training words or, for a software request, the retrain bit. The link layer
keeps its sequence numbers, replay buffer and credits, and replays when the
link is back.

A software request (LINK_CTRL.RETRAIN) is announced to the far die before the
requesting die leaves the link. The request is opened only if the link is up
in the cycle it reaches the link TX, one cycle after the register write, and
an open request is cleared in every cycle in which the link is down. A write
while the link trains therefore has no effect, and so has a second write while
a request is open. A write in the last cycle of training is the exception,
because its request reaches the link TX when the link is up and opens. While the request is open, every DATA, replayed DATA and
NOP flit the die launches carries the retrain bit, and a NOP is launched when
no DATA flit is ready. The die leaves the link one cycle after the fourth
flit with the bit starts into the TX FIFO. The TX FIFO holds three flits, so
the first flit with the bit has then been sent on the lanes in full.
The die leaves at most six flit times of its lanes (4 word clocks each in x16,
8 in x8) plus 24 core cycles after the write. If another trigger takes the
link down first, the request is dropped and the far die joins from the
training words. The other triggers never set the bit.

A receiver takes a request only while its link is up, from a good DATA or NOP
flit whose retrain bit is set when the bit of the last good flit received since
its link came up was clear. That last bit is cleared in every cycle in which
the link is down and by a link reset, so the up to four flits of one request
cause exactly one retrain, flits of that request that arrive after the
receiver left the link are ignored, and a request made at once after the link
is back is seen. The far die counts the retrains that a request caused in
FAR_RETRAIN_COUNT. It normally leaves because of the bit, because the first
flit with the bit arrives at least one flit time before the requesting die's
training words, and recognising those words takes five words plus the receive
status crossing. If both dies request at about the same time, each can leave
on the far bit, and each still retrains once. The far die can come up a little
after the requesting die. Flits with the bit that arrive before the far die's
link is up are ignored, and the far die then takes a later one or joins from
the training words.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset alone
     - Effect
   * - core
     - Link reset. Both flit FIFOs are emptied, the die reports ``fresh`` and
       both dies pulse ``tc_link_reset`` before the link comes up.
   * - transmit word domain
     - The TX FIFO is emptied and the transmitter sends training words from
       the second word clock after its reset, with ``TS_HUNT`` and no
       decision until the core's next command. It sends no flit until the core has issued a training command,
       so both dies retrain with the link layer kept.
   * - receive word domain
     - The RX FIFO is emptied, alignment and the per-lane error counts are
       cleared and the core sees the receiver stop, so both dies retrain with
       the link layer kept.

A flit that the receiver is writing when the RX FIFO is reset is dropped whole.

Domain crossings
----------------

The core drives one control word (``ptx_ctrl_t``) to both word domains. Its
fields change only when both word domains have acknowledged the previous
value, and the ``req`` bit toggles one core cycle after the fields settle.
Each word domain synchronizes ``req`` and takes the fields when it differs
from its own acknowledge bit. The ``fresh`` bit is the exception. It is a
level that the transmit domain synchronizes on its own, high from the core
reset until the link first comes up. The transmit domain returns its acknowledge and
a sending flag as two synchronized bits (``ptx_stat_t``). The receive domain
returns a snapshot of its status (``prx_stat_t``) with its own ``snap_req``
toggle and keeps the snapshot still until the core echoes the toggle in
``rx_snap_ack``. The snapshot carries the receive acknowledge, and that
acknowledge moves only once the receiver state has followed the command.
