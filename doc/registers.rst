The register file is an APB4 slave in the core clock domain with 32-bit
registers at word-aligned byte offsets. Addresses 0x0000 to 0x7FFF reach the
registers of this die. Addresses 0x8000 to 0xFFFF form the remote window, which
reaches the same register map on the far die through the management channel.
The C header ``sw/lbn_regs.h`` carries the offsets and field masks below.

Access rules
~~~~~~~~~~~~

A local access completes with ``pready`` in the second cycle of the access
phase. It takes one cycle longer when a remote access from the far die is
served in the same cycle, because both share one access port and take turns.
``pready`` is low while the block is in reset, and an access that starts in the
first cycle after reset completes normally. ``pprot`` is accepted and ignored.
Write data is merged under ``pstrb``, one strobe per byte lane, so a write with
no strobe set changes no read-write field.

``pslverr`` is asserted, and the access has no effect, for:

* an address that is not word-aligned,
* a local address that holds no register (every hole in the map below),
* a write to a register of type RO,
* a write that sets HOST_CTRL.QUIESCE (bit 0 with its strobe) while
  HOST_STATE.STATE of that host is not UP,
* a write to ING_RING_P, _NP, _CPL or EGR_RING_P, _NP, _CPL whose value after
  the strobe merge has HDR of 0, or DATA that is 0 or not a multiple of 4,
* a write to EGR_RING_CPL whose value after the strobe merge has HDR below 193
  or DATA below 256.

A read of a WO register returns 0 without an error. Unused bits read as 0 and
ignore writes.

.. list-table:: Access types
   :header-rows: 1

   * - Type
     - Read
     - Write
   * - RO
     - current value
     - PSLVERR, no effect
   * - RW
     - last value written
     - bytes with their strobe set are written
   * - W1C
     - current value
     - each 1 in a strobed byte clears that bit, and an event in the same
       cycle sets its bit again
   * - WO
     - 0
     - each 1 in byte 0, with its strobe set, starts the action of that bit
   * - WC
     - current count
     - any write clears the counter, whatever the data and strobes, and an
       event in the same cycle leaves a count of 1. A counter stops at its
       maximum value.

Address map
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Range
     - Contents
   * - 0x0000 to 0x00FF
     - identification, link status, control, interrupts, lane error counts,
       link error counters, tracker error log
   * - 0x0100 to 0x01FF
     - global shadow configuration
   * - 0x0400 + 0x100 * h
     - block of host ``h`` (0 to 3): state, quiesce, error counters, ingress
       error log, per-host shadow configuration
   * - 0x8000 to 0xFFFF
     - remote window onto 0x0000 to 0x7FFF of the far die

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4C424E44
     - fixed identification ("LBND")
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor
   * - 0x008
     - LINK_STATUS
     - RO
     - from training
     - [0] LINK_UP, [1] TRAINING, [2] WIDTH_X8, [3] X8_UPPER (the upper half
       of the lanes carries the x8 link), [4] SPARE_USED, [12:8] SPARE_FOR
       (logical lane replaced by the spare). Bits 2 to 12 describe the map of
       the lanes this die receives, which is its own decision
   * - 0x00C
     - LANE_GOOD
     - RO
     - from training
     - [16:0] one bit per physical lane, lane 16 is the spare
   * - 0x010
     - RETRAIN_COUNT
     - RO
     - from training
     - [15:0] retrains since reset
   * - 0x014
     - LINK_CTRL
     - WO
     - 0
     - [0] RETRAIN: request a retrain of the link, announced to the far die
       by the retrain bit and ignored while LINK_UP is 0
   * - 0x018
     - COMMIT
     - WO
     - 0
     - [0] APPLY: apply the shadow configuration at the next flit boundary
   * - 0x01C
     - COMMIT_STATUS
     - RO
     - 0
     - [0] PENDING: a commit waits for a flit boundary
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0
     - [3:0] HOST_ERR, one bit per host, [4] LINK_ERR, [5] LINK_DOWN
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x028
     - FAR_RETRAIN_COUNT
     - RO
     - 0
     - [15:0] retrains started by the retrain bit of a far flit since reset,
       stops at 0xFFFF
   * - 0x040 + 4 * n
     - LANE_ERR\ *n*
     - RO
     - from training
     - [15:0] lane-check word errors and spare parity errors of physical
       lane ``n`` (0 to 16), counted since the receive domain's reset, stops
       at 0xFFFF
   * - 0x0A0
     - CRC_ERR_COUNT
     - WC
     - 0
     - [31:0] flits received with a bad CRC
   * - 0x0A4
     - SEQ_ERR_COUNT
     - WC
     - 0
     - [31:0] DATA flits with a good CRC whose sequence number is ahead of
       the expected one
   * - 0x0A8
     - NAK_SENT_COUNT
     - WC
     - 0
     - [31:0] NAK events raised by the link receiver
   * - 0x0AC
     - REPLAY_COUNT
     - WC
     - 0
     - [31:0] replays started by the link transmitter
   * - 0x0B0
     - RX_REPLAY_COUNT
     - WC
     - 0
     - [31:0] NAK events received from the far die (a good flit whose NAK
       bit is set with a NAK identifier not seen before)
   * - 0x0B4
     - DUPLICATE_COUNT
     - WC
     - 0
     - [31:0] duplicate flits dropped by the link receiver
   * - 0x0B8
     - SEGMENT_ERR_COUNT
     - WC
     - 0
     - [31:0] TLP segments dropped by the deframer as protocol errors
   * - 0x0C0
     - TRK_LOG_INFO
     - RO
     - 0
     - [1:0] HOST, [4] LATE, [5] STRAY, [31] VALID
   * - 0x0C4 + 4 * n
     - TRK_LOG_HDR\ *n*
     - RO
     - 0
     - DW ``n`` (0 to 3) of the last late or stray completion header

Interrupts
~~~~~~~~~~

An IRQ_STATUS bit is set by its event and stays set until software clears it.
HOST_ERR\ [h] is set by any ingress error (malformed, poisoned, firewall,
unsupported) or tracker event (late completion, stray completion, timeout) of
host ``h``. LINK_ERR is set by a CRC or sequence error, and LINK_DOWN when
LINK_STATUS.LINK_UP falls. ``irq`` is asserted while any bit is set in both
IRQ_STATUS and IRQ_ENABLE, and ``host_err_irq[h]`` while HOST_ERR\ [h] is set
in both.

Host registers
~~~~~~~~~~~~~~

Offsets are from the host block at 0x0400 + 0x100 * h.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x00
     - HOST_STATE
     - RO
     - 0
     - [1:0] STATE (0 DOWN, 1 UP, 2 QUIESCE, 3 DRAIN), [4] TUNNEL_UP,
       [5] ING_ACCEPT, [6] ING_FLUSH, [7] EGR_FLUSH, [8] STOP_CREDITS (NP
       credits held), [11:9] HOLD (P, NP, Cpl), [12] STOP_P_CREDITS (P
       credits held)
   * - 0x04
     - HOST_CTRL
     - WO
     - 0
     - [0] QUIESCE: start a quiesce of the host, refused with PSLVERR
       outside UP
   * - 0x08
     - LATE_BEAT_COUNT
     - WC
     - 0
     - [15:0] data beats of requests abandoned at the drain timer, dropped
       at ingress
   * - 0x10
     - MALFORMED_COUNT
     - WC
     - 0
     - [15:0] malformed TLPs dropped at ingress
   * - 0x14
     - POISONED_COUNT
     - WC
     - 0
     - [15:0] poisoned TLPs seen at ingress
   * - 0x18
     - FIREWALL_COUNT
     - WC
     - 0
     - [15:0] requests refused by the firewall
   * - 0x1C
     - UNSUPPORTED_COUNT
     - WC
     - 0
     - [15:0] unsupported TLPs dropped at ingress
   * - 0x20
     - LATE_CPL_COUNT
     - WC
     - 0
     - [15:0] completions dropped after their request timed out
   * - 0x24
     - STRAY_CPL_COUNT
     - WC
     - 0
     - [15:0] completions that matched no request
   * - 0x28
     - TIMEOUT_COUNT
     - WC
     - 0
     - [15:0] requests answered with Completer Abort by timeout
   * - 0x2C
     - ING_LOG_INFO
     - RO
     - 0
     - [0] MALFORMED, [1] POISONED, [2] FIREWALL, [3] UNSUPPORTED, [31] VALID
   * - 0x30 + 4 * n
     - ING_LOG_HDR\ *n*
     - RO
     - 0
     - DW ``n`` (0 to 3) of the header of the last ingress error. For a
       3 DW header, HDR3 holds the DW3 that the port carried, which the
       ingress otherwise ignores
   * - 0x40
     - DRR_QUANTUM
     - RW
     - 64
     - [11:0] arbitration quantum in slots
   * - 0x44
     - CPL_TIMEOUT
     - RW
     - 10417
     - [17:0] completion timeout in units of 512 core cycles (11 is 10 us,
       10417 is 10 ms, 66667 is 64 ms)
   * - 0x50
     - FW_CTRL
     - RW
     - 0
     - [0] ENABLE, [1] WIN0_ENABLE, [2] WIN1_ENABLE
   * - 0x54
     - FW_RID
     - RW
     - 0xFFFF0000
     - [15:0] RID_LO, [31:16] RID_HI, inclusive requester ID range
   * - 0x60, 0x64
     - FW_WIN0_BASE_LO, _HI
     - RW
     - 0
     - bits [31:0] and [63:32] of the window 0 base
   * - 0x68, 0x6C
     - FW_WIN0_LIMIT_LO, _HI
     - RW
     - 0
     - bits [31:0] and [63:32] of the window 0 limit (inclusive)
   * - 0x70 to 0x7C
     - FW_WIN1\_...
     - RW
     - 0
     - window 1, laid out as window 0
   * - 0x80, 0x84, 0x88
     - ING_RING_P, _NP, _CPL
     - RW
     - see below
     - [9:0] HDR entries, [26:16] DATA slots of the ingress ring
   * - 0x8C, 0x90, 0x94
     - EGR_RING_P, _NP, _CPL
     - RW
     - see below
     - [9:0] HDR entries, [26:16] DATA slots of the egress ring

.. list-table:: Ring partition reset values
   :header-rows: 1

   * - Ring
     - P (HDR, DATA)
     - NP (HDR, DATA)
     - Cpl (HDR, DATA)
   * - ingress
     - 48, 256
     - 32, 64
     - 48, 192
   * - egress
     - 64, 256
     - 32, 64
     - 544, 704

Every ring must hold at least one header entry and a nonzero multiple of 4
data slots. A PCIe controller reads an initial credit of 0 as infinite, and
the egress store rounds a data ring down to a multiple of 4 while the credit
manager advertises the register value, so a smaller or unaligned ring would be
overrun.

EGR_RING_CPL must also hold at least 193 header entries and 256 data slots.
Later NP header credits always leave 65 header entries of that ring free for
the completions of the largest read (interface specification, Tags and
completion tracking). The ring must hold that spare on top of the NP credits
that the controller keeps, which can be as many as the ingress NP ring holds
(up to 128 headers), because a quiesce can apply a smaller ring while the
controller keeps credits given under the larger one. 256 slots hold the data
of one 4 KB read.

The registers refuse a write that breaks these rules and keep the old value.
Write a ring register whole. A change made byte by byte can pass through a
refused value, for example 544 to 255 headers with the high byte written
first.

The registers do not check rules that span registers, which software must
keep:

* the rings of each store fit in it (128 headers and 512 slots for the
  ingress, 640 and 1,024 for the egress),
* the P and Cpl data rings of both stores hold one TLP of the largest payload
  in use (MAX_PAYLOAD bytes / 16 slots, on both dies), because a larger TLP
  waits for ever.

The ingress log and the tracker log keep the last event and are overwritten by
the next one. When several hosts report a tracker event in one cycle, the
lowest host number is logged.

MALFORMED_COUNT, FIREWALL_COUNT and UNSUPPORTED_COUNT count a TLP, and the
ingress log takes its header, in the cycle the ingress drops it. A TLP that an
ingress flush cuts off before then is neither counted nor logged, even when it
failed a check. An NP cut off this way by a far host loss gets a Completer
Abort instead of its UR. A TLP dropped during a far host loss is neither
counted nor logged either, and an NP among them gets a Completer Abort or
nothing, by the rule of the interface section Tags and completion tracking.

LATE_BEAT_COUNT counts every data beat taken at the host port for a request
that was abandoned at the drain timer, its last beat included, from the
second cycle after the timer ends. It saturates like the other counters and
does not set HOST_ERR.

Shadow configuration
~~~~~~~~~~~~~~~~~~~~

.. list-table:: Global shadow registers
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x100
     - STARVE_BOUND
     - RW
     - 1024
     - [15:0] starvation bound in core cycles
   * - 0x104
     - MAX_PAYLOAD
     - RW
     - 2
     - [2:0] maximum payload, PCIe encoding (0 is 128 bytes, 2 is 512
       bytes). Codes 3 to 7 act as 2 and read back as written
   * - 0x108
     - ACK_COALESCE
     - RW
     - 8
     - [15:0] flits accepted before an ACK is due
   * - 0x10C
     - ACK_TIMER
     - RW
     - 32
     - [15:0] ACK timer in core cycles, also the longest gap between NOP
       flits on an idle link (seven NOP flits carry every credit channel, so
       this must stay below a seventh of CREDIT_REFRESH)
   * - 0x110
     - REPLAY_TIMER
     - RW
     - 512
     - [15:0] replay timer in core cycles, also the retry timer of the
       management channel
   * - 0x114
     - CREDIT_REFRESH
     - RW
     - 256
     - [15:0] longest interval between two updates of one credit channel
   * - 0x118
     - CRC_RETRAIN_LIMIT
     - RW
     - 16
     - [7:0] consecutive bad flits that request a retrain
   * - 0x11C
     - DRAIN_TIME
     - RW
     - 4096
     - [15:0] longest wait in core cycles for a host's egress to drain after
       the far host went down, run a second time when a request was still
       owed its data beat (values below 8 leave no time for that check)
   * - 0x120
     - EXPIRED_LIMIT
     - RW
     - 256
     - [9:0] expired requests after which the far host is declared lost,
       1 to 512. 0 turns the limit off. Then, as with a value above 512, a
       host whose far function stops answering keeps its quarantined entries
       until a quiesce or a host down
   * - 0x124
     - TEST_CTRL
     - RW
     - 0
     - [0] TRK_TEST_TIME: test mode, the completion timeout time base
       advances 64 times faster (see the completion timeout rules). Must be
       0 in normal operation.

The RW configuration registers, global and per host, are a shadow copy. The
logic uses an active copy that changes only when software writes 1 to
COMMIT.APPLY. COMMIT_STATUS.PENDING is then set until the next flit boundary of
the link transmitter, where every shadow register except the ring partitions is
copied to the active copy in one cycle. While the link is down and no flit is
in issue, every cycle is a flit boundary, so a commit made then takes effect at
once and PENDING clears in the next cycle. No flit is ever split. Shadow writes
made after the commit and before the boundary are taken by that boundary.

Ring partitions follow a second step. At the commit boundary the shadow
partitions of every host are copied to a committed partition, and host ``h``
starts to use its committed partition at its next credit re-initialization (a
finished quiesce or host-down exchange). The new partition is driven to the
egress store and the credit manager in the cycle of the re-initialization, so
they sample it there. The ingress takes it for the initial credits given to
the controller only while the host's link is next down and its ingress store
is empty, and the ingress store applies it one cycle later, which can be the
first cycle in which the ingress sees the link up again. A reset loads the reset values into all three copies.

Remote window
~~~~~~~~~~~~~

An access at 0x8000 + ``a`` is sent to the far die as a management request for
offset ``a``, with the same write data and strobes, and ``pready`` stays low
until the response returns. The far die executes it on its own register file
with the rules above, and its ``pslverr`` is returned on this die. A request
that gets no response within REPLAY_TIMER cycles is sent again with the same
tag, up to 4 times. The far die keeps its last response per tag and answers a
repeated request with the stored response, so a write is applied exactly once.
``pslverr`` is returned after the fifth attempt without a response, that is
after five REPLAY_TIMER periods. It is returned at once when the link is down
before the first copy is sent, and when the link is reset while the access
waits. A retrain that keeps the link layer ends no access, because a copy in
the replay buffer is delivered after it.

Local and remote accesses share one access port of the register file. When a
local APB access and a request from the far die ask for it in the same cycle,
the side that was not served most recently goes first (the local access after
reset) and the other follows in the next cycle, so the two are executed one
after the other with the rules above. For two writes to the same register the
value of the second one stays, a read returns the value left by the access
executed before it, and the effects of W1C, WC and WO writes are all applied.

Copies of one remote request (same tag, write flag, address, data and strobes)
that reach the far die, because a response was lost and the request was sent
again, are executed once. The first copy is executed and its response stored,
and every later copy gets the stored response without a register access. A
write is therefore applied exactly once however many copies arrive, and a
local write to the same register between two copies is not undone. The
requester completes the access on the first response with the current tag and
drops the others.
