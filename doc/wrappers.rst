Wrappers, synchronizers, FIFOs and CRC
======================================

Every RAM, synchronizer and clock-domain FIFO in the adapter is instantiated
through one of the ``lbn_`` wrappers below, so the technology mapping and the
crossing rules live in one place. The RAM wrappers are behavioral arrays in
simulation. With ``LBN_RAM_MACROS`` defined (synthesis), arrays over 4,096 bits
are tiled onto the ASAP7 ``fakeregfile_128x64`` and ``fakeram7_256x256`` macros
behind the same ports, as described in the implementation notes. The CRC engine is kept with them because both
the link TX and the PHY RX instantiate it.

Control state in every wrapper is reset by an active-low asynchronous reset.
Storage arrays and data registers are never reset, and their outputs are
qualified by a valid signal. A wrapper with a ready output holds it low during
reset and for the first cycle after reset ends, so no transfer is taken while
the logic behind it is in reset.

RAMs
----

``lbn_ram_1r1w`` has a write port and a read port on separate clocks. The
write port has a bit mask (``wr_mask``), and only the bits whose mask bit is set
are written. ``rd_data`` is registered. It is valid in the cycle after
``rd_en`` and holds its value while ``rd_en`` is low. A read and a write of the
same address in the same cycle return the old word.

``lbn_ram_1rw`` has one port. A write (``en`` and ``wr``) has no read data, and
``rd_data`` keeps the word of the last read through writes and idle cycles.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``DEPTH``
     - 128 (1R1W), 256 (1RW)
     - words, any value (not only powers of two)
   * - ``WIDTH``
     - 64 (1R1W), 512 (1RW)
     - bits per word
   * - ``AW``
     - ``$clog2(DEPTH)``
     - address width (local)

.. list-table:: ``lbn_ram_1r1w`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``wr_clk``
     - in
     - 1
     - write clock
   * - ``wr_en``
     - in
     - 1
     - write request
   * - ``wr_addr``
     - in
     - ``AW``
     - write address, below ``DEPTH``
   * - ``wr_data``
     - in
     - ``WIDTH``
     - write data
   * - ``wr_mask``
     - in
     - ``WIDTH``
     - bit write enable
   * - ``rd_clk``
     - in
     - 1
     - read clock
   * - ``rd_en``
     - in
     - 1
     - read request
   * - ``rd_addr``
     - in
     - ``AW``
     - read address, below ``DEPTH``
   * - ``rd_data``
     - out
     - ``WIDTH``
     - read data, valid the cycle after ``rd_en``

.. list-table:: ``lbn_ram_1rw`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``en``
     - in
     - 1
     - access request
   * - ``wr``
     - in
     - 1
     - 1 for a write, 0 for a read
   * - ``addr``
     - in
     - ``AW``
     - address, below ``DEPTH``
   * - ``wr_data``
     - in
     - ``WIDTH``
     - write data
   * - ``rd_data``
     - out
     - ``WIDTH``
     - read data, valid the cycle after a read

Synchronizers
-------------

``lbn_sync_bit`` is a chain of ``STAGES`` flops per bit. ``q`` follows ``d``
after ``STAGES`` clock edges and is ``RESET_VALUE`` in reset. Each bit is
synchronized on its own, so a multi-bit ``d`` must be Gray coded or otherwise
change one bit at a time.

``lbn_rst_sync`` asserts ``rst_n_out`` as soon as ``rst_n_in`` falls, with no
clock needed, and releases it on the ``STAGES``-th rising edge of ``clk`` after
``rst_n_in`` rises.

Both modules need ``STAGES`` of at least 2, and elaboration stops otherwise.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameter
     - Default
     - Meaning
   * - ``lbn_sync_bit``
     - ``WIDTH``
     - 1
     - bits
   * - ``lbn_sync_bit``
     - ``STAGES``
     - 2
     - flops per bit
   * - ``lbn_sync_bit``
     - ``RESET_VALUE``
     - ``'0``
     - value of every stage in reset
   * - ``lbn_rst_sync``
     - ``STAGES``
     - 2
     - flops in the release chain

.. list-table::
   :header-rows: 1

   * - Module
     - Port
     - Dir
     - Description
   * - ``lbn_sync_bit``
     - ``clk``, ``rst_n``
     - in
     - destination clock and reset
   * - ``lbn_sync_bit``
     - ``d``
     - in
     - ``WIDTH`` bits from another domain
   * - ``lbn_sync_bit``
     - ``q``
     - out
     - synchronized value
   * - ``lbn_rst_sync``
     - ``clk``
     - in
     - clock of the domain being reset
   * - ``lbn_rst_sync``
     - ``rst_n_in``
     - in
     - raw asynchronous reset
   * - ``lbn_rst_sync``
     - ``rst_n_out``
     - out
     - reset for the domain

Handshake synchronizer
----------------------

``lbn_sync_handshake`` moves one word at a time between unrelated clocks with a
four-phase request and acknowledge, each crossing through ``lbn_sync_bit``. A
word is taken when ``src_valid`` and ``src_ready`` are both high. It is held in
a source register until the acknowledge returns, and ``src_ready`` stays low
for that time. The destination captures the held word when it sees the request
and pulses ``dst_valid`` for one cycle. ``dst_data`` holds the last word
delivered.

``dst_valid`` rises on the third destination edge after the word is taken.
``src_ready`` returns after the full four-phase cycle, about six destination and
five source cycles after the word was taken, so the module suits control and
status words, not streams. Both resets must be asserted together, otherwise a
word in flight can be lost or delivered twice.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``src_clk``, ``src_rst_n``
     - in
     - 1
     - source clock and reset
   * - ``src_valid``
     - in
     - 1
     - word offered
   * - ``src_ready``
     - out
     - 1
     - synchronizer idle, word can be taken
   * - ``src_data``
     - in
     - ``WIDTH`` (8)
     - word
   * - ``dst_clk``, ``dst_rst_n``
     - in
     - 1
     - destination clock and reset
   * - ``dst_valid``
     - out
     - 1
     - one-cycle pulse per word delivered
   * - ``dst_data``
     - out
     - ``WIDTH``
     - word, valid with ``dst_valid``

Synchronous FIFO
----------------

``lbn_sync_fifo`` is a flop FIFO of ``DEPTH`` words (any value from 1) with
first-word fall-through. ``rd_data`` shows the oldest word whenever
``rd_valid`` is high, and a word written in one cycle can be read in the next.
``wr_ready`` is low when the FIFO holds ``DEPTH`` words, even if a word is read
in the same cycle, so no path runs from ``rd_ready`` to ``wr_ready``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and reset
   * - ``wr_valid``
     - in
     - 1
     - word offered
   * - ``wr_ready``
     - out
     - 1
     - room for a word
   * - ``wr_data``
     - in
     - ``WIDTH`` (32)
     - word
   * - ``rd_valid``
     - out
     - 1
     - FIFO not empty
   * - ``rd_ready``
     - in
     - 1
     - reader takes the head word
   * - ``rd_data``
     - out
     - ``WIDTH``
     - head word
   * - ``count``
     - out
     - ``CW``
     - words held, ``CW = $clog2(DEPTH+1)``

RAM FIFO
--------

``lbn_ram_fifo`` keeps ``DEPTH`` words in an ``lbn_ram_1r1w`` and shows the
oldest word from two prefetch registers. A word written while the RAM holds
none goes straight to the prefetch registers when they have room, otherwise
it is written to the RAM and read back in order, one cycle per read. The
prefetch is refilled first from a RAM read that arrives, then from a direct
write, then by a new RAM read. ``wr_ready`` is low only when the RAM holds
``DEPTH`` words, so the FIFO holds up to ``DEPTH + 3`` words counting the read
in flight. The ports are those of ``lbn_sync_fifo``, with ``count`` of
``CW = $clog2(DEPTH) + 3`` bits, and two more. ``rd_next_data`` and
``rd_next_valid`` give the word that will be at the head in the next cycle if
the head is taken now, or, while the FIFO shows no word, the one that will be
shown next cycle. It comes from the second prefetch register, the RAM read
that arrives or a direct write, so a reader can prepare a decision on the next
head a cycle ahead. Its bound checker checks the count, the hold
of the head word and that no word is shown while the FIFO is empty.

Flit FIFO
---------

``lbn_flit_fifo`` carries flits of ``BEATS`` beats from one clock domain to
another. It holds ``FLITS`` flits in flops and moves whole flits only. Beats
are written in order, and every ``BEATS`` beats make a flit. ``wr_side`` is
sampled with the last beat of a flit. When that beat is written the flit is
published to the read side through a Gray-coded flit pointer and
``lbn_sync_bit``. The reader sees ``rd_valid`` only for a published flit, can
take its beats with gaps, and gets the flit's side band on every beat,
beat 0 included. A slot returns to the write side, through the other Gray
pointer, after the last beat of its flit has been read.

``wr_ready`` is high while the slot under the current flit is free.
``wr_flit_space`` is high when one more whole flit fits after the flit being
written. A writer that must send a flit without gaps checks ``wr_flit_space``
before beat 0, and ``wr_ready`` then stays high for all beats of that flit.

``rd_valid`` rises on the second read edge after the last beat of a flit is
written. A freed slot reaches the write side on the second write edge after the
last beat of its flit is read.

Each side is reset by the synchronized reset of its own domain, and the two
can be reset together or apart. A reset of one side reaches the other only at
a clock edge of the other side. A catcher (``lbn_rst_sync``, 6 stages, clocked
by this side, reset by the other side's reset) feeds a two-stage
``lbn_sync_bit``. The catcher is the only flop of one side reset from the
other domain, and its output goes to nothing but that synchronizer. It makes
sure that a reset shorter than a clock period is seen. The resulting flush is
high from the second or third edge after the other side's reset falls to at
least the 11th edge after it rises, which includes a tail of 3 edges after the
synchronizer falls. Edge counts here are minimums, and a metastable sample
adds one.

.. list-table::
   :header-rows: 1

   * - Other side reset
     - This side
     - Outputs
   * - read side
     - write side flushed: nothing is taken and the write pointers return to
       zero at every edge of the flush
     - ``wr_ready`` and ``wr_flit_space`` low
   * - write side
     - read side flushed: the flit whose beat 0 was read is read to its end,
       then the read pointers return to zero
     - ``rd_valid`` low from the flit boundary

The reader may finish a flit it has started because its beats stay in
storage, which no reset touches, and the write side does not open before the
flush is done. A flush seen inside a flit is kept until the boundary even when
the flush falls first. A writer that is cut inside a flit by a flush must drop
the rest of that flit.

The Gray pointer that a side shows the other is not cleared by its reset and
is held through it, because a clear then would reach the other side as a
multi-bit jump, possibly an edge before that side's flush. After its own reset
a side clears it once it has seen the other side's busy flag high, which is
then flushing. The flush for a reset of the other side clears it only while
this side is open. The busy flag of the write
side is its flush, and that of the read side is its kept flush request, each
registered. A side opens after its own reset only when it has seen the other
side's busy flag high and then low for 3 edges in a row. By then the other
side's pointers are zero and its pointer has crossed. While the other side's
clock is stopped the flag does not move and the side stays closed. A side in
reset or not yet open shows ``rd_valid``, or ``wr_ready`` and
``wr_flit_space``, low, and ``rd_valid`` is low in the first read cycle after
reset ends.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``BEAT_W``
     - 512
     - bits per beat
   * - ``SIDE_W``
     - 1
     - side-band bits per flit
   * - ``BEATS``
     - 4
     - beats per flit, at least 2
   * - ``FLITS``
     - 3
     - flits stored

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``wr_clk``, ``wr_rst_n``
     - in
     - 1
     - write clock and reset
   * - ``wr_valid``
     - in
     - 1
     - beat offered
   * - ``wr_ready``
     - out
     - 1
     - room for the beat
   * - ``wr_beat``
     - in
     - ``BEAT_W``
     - beat
   * - ``wr_side``
     - in
     - ``SIDE_W``
     - side band, sampled with the last beat of a flit
   * - ``wr_flit_space``
     - out
     - 1
     - room for one more whole flit
   * - ``rd_clk``, ``rd_rst_n``
     - in
     - 1
     - read clock and reset
   * - ``rd_valid``
     - out
     - 1
     - a beat of a published flit is available
   * - ``rd_ready``
     - in
     - 1
     - reader takes the beat
   * - ``rd_beat``
     - out
     - ``BEAT_W``
     - beat
   * - ``rd_side``
     - out
     - ``SIDE_W``
     - side band of the flit, on every beat
   * - ``rd_beat_idx``
     - out
     - ``$clog2(BEATS)``
     - position of the beat in its flit
   * - ``rd_flit_avail``
     - out
     - 1
     - a whole flit is published

CRC-32 engine
-------------

``lbn_crc32`` computes the flit CRC over the four 64-byte beats of a flit, one
beat per cycle. Byte ``b`` of a beat is ``in_data[8*b+7:8*b]``. The message is
flit bytes 0 to 11 followed by bytes 16 to 255 (252 bytes), because bytes 12 to
15 carry the CRC itself. The result equals zlib's ``crc32(0, message, 252)``:
reflected polynomial 0xEDB88320, initial value and final XOR 0xFFFFFFFF.

A beat with ``in_first`` set starts a new flit and drops any partial one. Beats
may have idle cycles between them. ``out_valid`` pulses in the cycle after the
fourth beat and ``out_crc`` is valid with it.

Each beat is folded by an XOR network. Its matrix is built at elaboration by a
constant function that runs the bit-serial CRC on term masks, so each result
bit is a single XOR tree over the data and state bits it depends on (about ten
gate levels).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core or receive word clock and reset
   * - ``in_valid``
     - in
     - 1
     - beat present
   * - ``in_first``
     - in
     - 1
     - beat 0 of a flit
   * - ``in_data``
     - in
     - 512
     - beat
   * - ``out_valid``
     - out
     - 1
     - result, one cycle after the fourth beat
   * - ``out_crc``
     - out
     - 32
     - CRC, valid with ``out_valid``

The reference for testbenches is ``lbn_zlib_crc32`` in
``dv/dpi/lbn_zlib_dpi.c``, imported as
``import "DPI-C" function int unsigned lbn_zlib_crc32(input byte unsigned buf_data[], input int len);``
and linked with ``-lz``. It returns zlib's CRC of the first ``len`` bytes of the
array, and of the whole array when ``len`` is larger. Verilator accepts only a
fixed-size unpacked array as the argument, not a dynamic array or a queue.

Bound checkers
--------------

Each wrapper has a checker, ``lbn_<name>_chk``, bound to every instance from the
same file. The checkers cover address range and hold of RAM read data, the
delay of the synchronizers, overflow, underflow and head stability of both
FIFOs, whole-flit publication and side-band constancy in the flit FIFO, the
held source word of the handshake, and the one-cycle result of the CRC engine.
The two-sided reset of the flit FIFO and the handshake is stated as an
assumption.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Testbench
     - Coverage
   * - ``lbn_wrappers_tb``
     - Both RAMs (1R1W at 128 x 64 and 80 x 24, 1RW at 256 x 512) against
       model arrays with random masks and same-address reads. Sync FIFOs of
       depth 1, 3, 4 and 5 against reference queues, with a reset in mid
       traffic. Bit and reset synchronizers at 2 and 3 stages, with the clock
       stopped. Handshakes and flit FIFOs in both directions between a
       1.875 ns and a 2.0 ns clock, with random gaps on both sides, gap-free
       flits started on ``wr_flit_space``, long read stalls that must leave
       exactly ``FLITS`` flits stored, and resets of both sides in mid
       traffic.
   * - ``lbn_flit_fifo_reset_tb``
     - Both flit FIFOs wired as ``lbn_d2d`` wires them, with 90 resets of one
       domain at a time (transmit, receive, core) in mid traffic, each
       falling at a random point of the core cycle and lasting from 10 ps to
       12 ns. Every output of each side may move only at an edge of that
       side's clock, except under that side's own reset. Flits must leave
       whole, in order, at most once, and flow again after each reset. Last, a
       core reset with the receive clock stopped must show no flit to the
       core until the clock runs again.
   * - ``lbn_crc32_tb``
     - All-zero, all-one and constant flits, single set bits across the first
       24 bytes and the last byte of every beat plus random positions, random
       flits with and without gaps, abandoned partial flits and a reset in
       mid flit, each checked against zlib through DPI, including the exact
       cycle of ``out_valid``.
