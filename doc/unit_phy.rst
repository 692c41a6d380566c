PHY side and training units
===========================

The PHY side is four modules. ``lbn_phy_tx`` runs in ``clk_tx`` and sends
training words, idle flits and flits. ``lbn_phy_rx`` runs in ``clk_rx`` and
aligns, deskews and maps the lanes, frames flits, folds their CRC and writes
them to the RX FIFO. ``lbn_train_ctrl`` runs in ``clk_core`` and sequences
training, decides the lane maps and raises ``tc_link_up``. ``lbn_lane_map``
is the combinational lane map used in both directions. Inside the receiver,
``lbn_lane_align`` aligns one lane and ``lbn_phy_rx_watch`` watches the
framed link for parity errors, lost lane valids and far training sets. Their shared types are in
``lbn_phy_pkg``. Patterns, sequence and rules are given in "PHY interface and
link training".

Transmitter
-----------

The transmitter reads beat 0 of a flit only at a flit boundary and only when
``fifo_ptx_flit_avail`` is high, then takes one beat per word clock (one per
two word clocks in x8). A core reset does not cut the flit being read. The
read side of the TX FIFO is reset only by the transmit word reset. A core
reset reaches it as a flush, raised at a word clock edge and applied at the
next flit boundary, and the write side stays closed until that flit has left.
A beat missing in the middle of a flit, which
no reset sequence should cause, goes out as zeros. The lane map is taken with
word 0 of a flit and held to its last word, because a retrain can change the
map while a flit is on the lanes. The stripe, lane
map and spare parity are computed in one word clock and registered at the
output, so a beat reaches the lanes one word clock after it is read.

The advertisement of an ordered set (state, ``fresh`` and decision) is loaded
into a register in word 0 and held to word 3, so words 1 and 3 always carry
the same info and a control word taken inside a set takes effect with the
next set. ``fresh`` is not part of the command. It comes from the training
control as a level, high from the core reset until the link first comes up,
and has its own synchronizer. Both synchronizers hold their reset values for
two word clocks after a transmit word reset, so the lanes stay invalid for
those two word clocks. A command found pending in the second one was issued
before the reset. It is acknowledged without being taken, and the transmitter
advertises ``TS_HUNT`` without a decision until the core's next command.

.. list-table::
   :header-rows: 1

   * - Word of the set
     - Content
     - Source
   * - 0
     - marker A
     - constant, advertisement register loaded
   * - 1
     - info
     - advertisement register, lane number, tag
   * - 2
     - marker B
     - constant
   * - 3
     - complement of the info
     - advertisement register, lane number, tag

Receiver
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Word clocks
   * - input word and two-word window
     - 1
   * - aligned word (bit offset applied)
     - 1
   * - deskew and lane map into logical lanes
     - 1
   * - CRC fold and FIFO write
     - 1

The CRC verdict (``prx_fifo_crc_ok``) is written with the last beat of the
flit, one word clock after that beat left the lane map. Idle flits are
written to the RX FIFO like any other flit, because their kind field cannot be
trusted before the CRC verdict, and the link RX drops those with a good CRC.
A flit that finds no room in the RX FIFO is dropped, which cannot happen in
normal operation because the core reads faster than the link writes.

Status
------

``tc_rg_status`` reports the receive side of this die. A separate 16-bit
output, ``tc_rg_far_retrain_count``, counts the times the link left the up
state with ``lrx_tc_far_retrain`` among the triggers of that cycle, and stops
at its maximum. No other trigger moves it.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``link_up``
     - both directions carry flits
   * - ``training``
     - the link is not up
   * - ``width_x8``, ``x8_upper``
     - receive map width and half
   * - ``spare_used``, ``spare_for``
     - receive map spare substitution
   * - ``lane_good``
     - good-lane mask of the last accepted lane check
   * - ``retrain_count``
     - times the link left the up state, saturating
   * - ``lane_err``
     - per-lane errors (pattern errors in lane checks and parity errors),
       16 bits saturating, cleared by a receive domain reset

Verification
------------

``dv/unit/lbn_phy_tb.sv`` connects two dies (transmitter, receiver, training
control and both flit FIFOs each) through a serial lane model with per-lane
delay, bit errors, stuck lanes and dropped valids. A simple link layer model
sends numbered flits with zlib CRCs and checks that every flit arrives whole,
in order and with the right verdict. It replays from the far receiver's
expected sequence number after a retrain or a bad flit. The test runs the
lane-repair build and, in parallel, a build without lane repair.

A monitor on each die's transmit lanes finds every ordered set (marker A,
then marker B two words later, all four words valid) and checks on every lane
that word 3 is the complement of word 1. It also checks that the advertised
``fresh`` is what the testbench tracks for that core (high from its core
reset until its link first comes up), and that the advertised state belongs
to the training control state (hunt in the start and hunt states,
``TS_DECIDED``, ``TS_READY``, and ``TS_READY`` or ``TS_SOD`` while the
start-of-data set is due). Each is allowed to lag the core by 16 word clocks,
the crossing of the control word. The monitor runs through every case below,
power-up, retrains and the word domain resets included.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - bring-up, random skew, 400 flits each way
     - up in 398 core cycles, no flit lost, idle flits reach the link layer
       with a good CRC and the exact idle content
   * - kind field of one data flit turned into idle on lane 0
     - the flit arrives as a bad flit and is replayed
   * - start-of-data set toward die 1 removed on every lane
     - die 1 restarts after the 1,024-cycle wait, link up in 1,819 core
       cycles
   * - bit offsets 0 to 31 on every lane, skew 0 to 16 UI
     - all 32 trainings clean
   * - lane 5 stuck, spare substitution
     - link stalled 578 core cycles
   * - lane 11 valid dropped
     - spare substitution
   * - spare lane stuck
     - x16 with the spare marked bad and parity off, no further retrain
   * - lanes 2 and 6 stuck, lanes 9 and 14 stuck
     - x8 upper, x8 lower
   * - transmit domain reset, receive domain reset
     - retrain without link reset, replay
   * - core reset on one die
     - link reset on both dies
   * - every case above, no far retrain request driven
     - ``tc_rg_far_retrain_count`` stays 0 on both dies
   * - random bit errors
     - bad flits recovered in order, lane error counts move
   * - no lane repair, lane stuck then released
     - link stays down, then returns without link reset

The stall is counted from the fault to both dies being up again and must stay
under 4,000 core cycles. The lost start-of-data case must come up within
1,024 core cycles plus three bring-up times. Run the test with::

  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl \
    -LDFLAGS -lz --top-module lbn_phy_tb -Mdir build/lbn_phy_tb -o sim \
    -f dv/unit/lbn_phy_tb.f && build/lbn_phy_tb/sim

``lbn_wrappers_tb`` also drives a TX flit FIFO wired as ``lbn_d2d`` wires it.
The write side is reset by the core reset and the read side by the transmit
word reset, and each side is flushed by a reset of the other. One and
then three beats of a flit are left in the FIFO and the core reset and then the
transmit word reset is pulsed. No beat of the cut flit may be read, and six
whole flits must pass afterwards. The core reset is then pulsed four times
while whole flits stream, each time with the reader inside a flit. That flit
must be read to its end without a gap, and six whole flits must pass
afterwards. Last, the reader is stalled inside a flit and the core reset is
pulsed for less than a clock period, so the flush request ends long before
the flit. Once the reader resumes it must read exactly that flit to its end
and no older flit, and six whole flits must pass afterwards. The receive FIFO
is flushed the same way on a receive reset.
