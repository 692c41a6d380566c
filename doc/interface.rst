Lambarene-D2D interface specification
=====================================

Lambarene-D2D is a die-to-die adapter that tunnels four independent PCIe
hierarchies between two dies over one link of 16 data lanes and a spare lane at
16 GT/s. The same block, ``lbn_d2d``, sits on both dies. Each die has four host
ports, one PHY port and one APB4 register port. This document specifies what is
seen at those ports and in the registers. It is the reference for the
testbench and the reference model.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Clock
     - Frequency
     - Ports and logic
   * - ``clk_core``
     - 533.33 MHz (1.875 ns)
     - host ports, APB, stores, arbiter, packer, link layer, deframer, tracker, registers, training control
   * - ``clk_tx``
     - 500 MHz
     - ``phy_tx_data``, ``phy_tx_valid``
   * - ``clk_rx``
     - 500 MHz, forwarded by the far die
     - ``phy_rx_data``, ``phy_rx_valid``

Each clock has its own active-low asynchronous reset (``rst_core_n``,
``rst_tx_n``, ``rst_rx_n``), deasserted inside the block through a two-stage
reset synchronizer. No port accepts a transfer while the logic behind it is in
reset: ``host_ing_hdr_ready``, ``host_ing_data_ready`` and ``pready`` are low,
and ``host_egr_hdr_valid`` and ``host_egr_data_valid`` are low. A transfer
offered in the first cycle after the synchronized reset ends is accepted
normally.

.. list-table:: Reset of one domain alone
   :header-rows: 1

   * - Reset
     - Outcome
   * - ``rst_core_n``
     - Link reset. Every queue, credit, tracker entry and register on this die
       returns to its reset value. The far die sees the link restart with a
       fresh link layer, drops its own link-layer state, treats all four hosts
       as lost (outstanding requests toward this die get exactly one Completer
       Abort each) and brings every tunnel up again. Both dies set every
       host's credit epoch to 0.
   * - ``rst_tx_n``
     - In-band retrain. The TX flit FIFO is emptied, the link is retrained and
       the link layer replays from the oldest unacknowledged flit. No TLP is
       lost, duplicated or reordered.
   * - ``rst_rx_n``
     - In-band retrain, with the same outcome as ``rst_tx_n``.

Port timing
~~~~~~~~~~~

Every port is timed against the clock of its domain. Host ports, status ports
and the APB port belong to ``clk_core``, ``phy_tx_*`` to ``clk_tx`` and
``phy_rx_*`` to ``clk_rx``. The reset inputs are asynchronous and carry no
budget. The logic outside the block may use the budgets below, in ps.

.. list-table:: Port budgets (ps)
   :header-rows: 1

   * - Domain
     - Input stable after the clock edge (latest)
     - Input held after the clock edge (at least)
     - Output needed before the next clock edge
     - Output held after the clock edge (at least)
   * - ``clk_core``
     - 560
     - 40
     - 560
     - 20
   * - ``clk_tx``
     - 600
     - 40
     - 400
     - 20
   * - ``clk_rx``
     - 500
     - 40
     - 600
     - 20

A core input launched from a flop of the host controller or the APB master
can therefore spend 30% of the 1,875 ps cycle outside the block, and a core
output leaves the receiving logic 30% of the cycle. The PHY budgets cover the
PHY's clock-to-output and setup and the route to the PHY edge. The block is
signed off with these budgets and the conditions below, and the logic outside
must meet them.

.. list-table:: Sign-off conditions at the ports
   :header-rows: 1

   * - Item
     - Value
   * - Input drive, every input except the clocks
     - ``BUFx2_ASAP7_75t_R``
   * - Output load, every output
     - 4 fF
   * - Clock uncertainty, setup and hold, every clock
     - 50 ps and 15 ps

Host ports
----------

Each die has four host ports, indexed 0 to 3, all synchronous to
``clk_core``. Port ``h`` on one die is tunnelled to port ``h`` on the other
die. Ports are sized for PCIe Gen5 x4: 256 bits of data per cycle.

.. list-table:: Host port signals (per host ``h``)
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``host_ing_hdr_valid``, ``host_ing_hdr_ready``
     - in, out
     - 1
     - ingress header handshake
   * - ``host_ing_hdr``
     - in
     - 128
     - TLP header, 3 or 4 DW
   * - ``host_ing_data_valid``, ``host_ing_data_ready``
     - in, out
     - 1
     - ingress data handshake
   * - ``host_ing_data``, ``host_ing_data_last``
     - in
     - 256, 1
     - payload beat and last-beat marker
   * - ``host_ing_data_discontinue``
     - in
     - 1
     - the controller abandons the TLP; valid on a last beat only
   * - ``host_ing_cred_hdr_inc[c]``
     - out
     - 1 per class
     - one header credit of class ``c`` released this cycle
   * - ``host_ing_cred_data_inc[c]``
     - out
     - 6 per class
     - data credits of class ``c`` released this cycle
   * - ``host_ing_cred_hdr_init[c]``, ``host_ing_cred_data_init[c]``
     - out
     - 8, 12 per class
     - initial credits advertised to the controller
   * - ``host_egr_hdr_valid``, ``host_egr_hdr_ready``
     - out, in
     - 1
     - egress header handshake
   * - ``host_egr_hdr``
     - out
     - 128
     - TLP header
   * - ``host_egr_data_valid``, ``host_egr_data_ready``
     - out, in
     - 1
     - egress data handshake
   * - ``host_egr_data``, ``host_egr_data_last``
     - out
     - 256, 1
     - payload beat and last-beat marker
   * - ``host_egr_data_discontinue``
     - out
     - 1
     - the adapter ends the TLP early and the controller discards it; valid
       on a last beat only
   * - ``host_egr_cred_hdr_inc[c]``, ``host_egr_cred_data_inc[c]``
     - in
     - 1, 6 per class
     - credits released by the controller
   * - ``host_egr_cred_hdr_init[c]``, ``host_egr_cred_data_init[c]``
     - in
     - 8, 12 per class
     - controller's initial credits, 0 meaning infinite
   * - ``host_link_up``
     - in
     - 1
     - the local controller's link is up
   * - ``host_hot_reset``
     - in
     - 1
     - the local controller is in hot reset
   * - ``host_far_link_up``
     - out
     - 1
     - the tunnel to the far host is up
   * - ``host_far_hot_reset``
     - out
     - 1
     - the far host went down; hold the function behind this port in hot
       reset. It resets the function, not the port: ``host_link_up`` and
       ``host_hot_reset`` must not follow it, because the tunnel comes back
       only while the local host is up. It ends every request that the
       function presented before it fell and that has not been answered, and
       their tags can be reused once it falls
   * - ``host_err_irq``
     - out
     - 1
     - level interrupt for this host's error counters

Classes are indexed P = 0, NP = 1, Cpl = 2.

Handshakes
~~~~~~~~~~

Every channel transfers on a cycle where valid and ready are both high. Once
valid is asserted, it and the payload stay stable until the transfer. Ready may
depend on valid.

On ingress the controller presents each TLP's header on the header channel and,
for a TLP with data, its payload on the data channel as consecutive beats, the
last with ``host_ing_data_last``. The data of a TLP follows its header in the
order of the headers. The controller may offer a TLP's data before its header
is taken, and must not wait for a data beat to be taken before it offers the
header, because the adapter takes a TLP's data only after its header.

A pause in the controller's data is legal and never ends a TLP. A TLP whose
last beat carries ``host_ing_data_discontinue`` is abandoned by the
controller, which never sends it again. It may carry fewer data beats than its
Length implies, never more. The adapter discards it whole, header included,
never counts it as malformed, and returns its credits. A discontinued NP
takes no tracker entry and gets no completion, except an NP that the adapter
has already abandoned at the drain timer of a far host loss (see the
completion rules). A controller that discontinues an NP while
``host_far_link_up`` is low, including an NP whose header was taken in the
cycle it fell, must therefore not reuse that NP's tag before
``host_far_link_up`` rises again or its own link goes down. No Completer Abort
of such an NP arrives after that.

On egress the adapter presents each header on the header channel and its
payload beats on the data channel, in the same order. It may offer a TLP's
first data beat before its header has been taken, so the controller must pair
data beats with headers by order and must not wait for a data beat before
taking a header.

The egress forwards cut-through. A header is offered once its first data beat
is in the egress store, and the rest of the data follows as it crosses the
link, so ``host_egr_data_valid`` may drop between two beats of one TLP. A
local completion without data may be offered while an earlier TLP is still
sending its data. A TLP that ends early after its header was offered ends with
one more beat that has ``host_egr_data_last`` and
``host_egr_data_discontinue`` set and zero data. This happens when its sender
discontinued it, when the link resets, when the far host is lost, and when the
local host goes down. The controller then discards the TLP whole and returns
every credit it took for it, header and data for the whole Length. A TLP that
ends early before its header is offered is never offered. A beat that is
offered stays offered until it is taken.

Host status
~~~~~~~~~~~

The adapter registers ``host_link_up`` and ``host_hot_reset`` on entry and
acts on a change one cycle after it appears at the port. A host is down in a
cycle where ``host_link_up`` is low or ``host_hot_reset`` is high. In every
cycle where the host is down, or was down in the cycle before, the four
channels of the host are idle: ``host_ing_hdr_ready``, ``host_ing_data_ready``,
``host_egr_hdr_valid`` and ``host_egr_data_valid`` are low and no transfer is
made, including the first cycle in which the host is down. A host that is down
for one cycle therefore sees its channels idle for two. After a down the
controller starts afresh with a header, as a PCIe controller does, and never
sends the rest of a TLP that the down cut.

Header and payload layout
~~~~~~~~~~~~~~~~~~~~~~~~~

The 128-bit header carries DW ``n`` in bits ``[32n+31:32n]``. Within a DW,
PCIe byte 0 is in bits ``[31:24]``, so DW0 bit positions match the PCIe field
drawings (Fmt in ``[31:29]``, Type in ``[28:24]``, Length in ``[9:0]``). A 3 DW
header leaves DW3 zero on egress and ignores it on ingress.

Payload byte ``k`` of a beat is in bits ``[8k+7:8k]``. Payload DW ``j`` of a TLP
is in beat ``j/8`` at bits ``[32(j%8)+31:32(j%8)]``, with its first byte in the
low bits. Payload is never shifted by address. Unused bytes of the last beat
are zero on egress and ignored on ingress.

Credits
~~~~~~~

Credits on the host ports use PCIe flow-control units: one header, and 16
bytes (4 DW) of data.

Ingress. The adapter advertises initial credits per class on
``host_ing_cred_hdr_init`` and ``host_ing_cred_data_init``. They change only
while the host is down and in the first cycle of ``host_link_up`` high, never
later while the host is up, and the controller samples them in the second
cycle of ``host_link_up`` high or later. They equal the host's
ingress ring partition (header entries and 16-byte data slots) except the NP
header value, which is at most 32 (see below). A partition that becomes
active while the host's link is up, for example at a quiesce
re-initialization, takes effect for the ingress only while ``host_link_up`` is
next low, because the controller can still spend credits of the old partition
until its link goes down. The adapter takes it once every TLP of the host that
it had started to send has been sent or nullified, which is normally a few
cycles after the link-down. If ``host_link_up`` rises before that, the old
partition stays, its initial credits are advertised, and the new partition is
taken at a later link-down. Whenever ``host_link_up`` rises while TLPs that the
adapter started to send before the link-down are still held, with or without a
new partition, the initial credits are those of the whole partition, their
credits are not returned, and the ingress port stays closed until they have
been sent or nullified. The controller
must never send a TLP without credits for it. The adapter returns credits on
``host_ing_cred_hdr_inc`` and ``host_ing_cred_data_inc`` as TLPs leave the
ingress store. The controller counts the releases made from the cycle in which
it samples its initial credits on, and ignores those made while the host is
down and in the first cycle of ``host_link_up`` high, which belong to TLPs
taken before the down. Data credits of a forwarded TLP return as its segments leave,
and its header credit with its last segment. A TLP ended with a nullify
returns every data credit of its Length and its header credit. An NP header credit is released only when a completion tracker
entry and an egress completion header entry are set aside for it, so an NP
accepted within credits never waits at the port and never blocks the P and Cpl
TLPs behind it, except during a far host loss (see Tags and completion
tracking). After the initial NP header credit (at most 32), further NP
header credits are released, up to the NP ring's header entries, as tracker
entries and completion header entries allow. While the host is quiesced, NP
credits are held back and Cpl credits keep flowing. P credits are held back
only from the far die's report that every request it sent for the host has
been answered (a clear ANSWERED or a DRAINED) until it reports a request sent
after that (a flagged ANSWERED), so completions that the controller queues
behind posted requests always leave. When the far host is lost while the local link stays
up, the adapter drops the TLPs it holds for the host and returns their credits
as for TLPs that leave the store (NP header credits by the rule above). The
TLPs that the port takes and drops until ``host_far_link_up`` rises again
return their credits in the same way (see Tags and completion tracking).

Egress. The controller's initial credits are sampled in the second cycle of
``host_link_up`` high, so they must be valid from the cycle after the rise. A value of 0 means infinite for that counter. The
controller returns credits on ``host_egr_cred_hdr_inc`` and
``host_egr_cred_data_inc``. The adapter sends a TLP of a class only when the
controller has header and data credits for it, so a class without credits never
blocks the other classes, with one exception. A completion from the far die
without RO or IDO waits while an earlier posted TLP of its port waits for P
credits, as the ordering rules require. Locally made completions (UR and
Completer Abort) wait for no posted TLP and may pass completions of other
requests. They never pass an earlier completion of their own request (same
requester ID and tag), which may itself wait behind posted TLPs.

TLP types and classes
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - TLP
     - Fmt, Type
     - Class
   * - MWr (32 and 64-bit)
     - 010 or 011, 00000
     - P
   * - Msg, MsgD
     - 001 or 011, 10rrr
     - P
   * - MRd (32 and 64-bit)
     - 000 or 001, 00000
     - NP
   * - IORd, IOWr
     - 000 or 010, 00010
     - NP
   * - CfgRd0, CfgWr0, CfgRd1, CfgWr1
     - 000 or 010, 00100 or 00101
     - NP
   * - FetchAdd, Swap, CAS
     - 010 or 011, 01100, 01101, 01110
     - NP
   * - Cpl, CplD
     - 000 or 010, 01010
     - Cpl

Maximum payload is 512 bytes and the maximum read request is 4 KB. TLP prefixes
(Fmt 100b), MRdLk, CplLk and every other Fmt and Type are unsupported. A TLP
prefix is taken on one P header credit, which is returned when it is
dropped. The
adapter does not split completions.

Ingress checks
~~~~~~~~~~~~~~

The header of every TLP is checked before anything of it is sent. A P or Cpl
with more than one beat of data is forwarded once its header and first data
beat are in the ingress store (cut-through), and every other TLP once it is
stored whole. A TLP that fails a header check, and a TLP stored whole whose
data beats disagree with its Length, are dropped completely. A forwarded TLP
whose data beats disagree with its Length, either through a last marker before
the beat its Length ends with or through no last marker on that beat, is ended
with a nullify marker, so the far die discards it and it never reaches the far
port. Its beats are taken up to the last marker and dropped. The same happens
to a forwarded TLP that its controller discontinues, or whose host goes down,
hot-resets or loses its far host while its data is still arriving. A TLP that
has not been sent yet when it ends this way is removed from its queue without
being sent.

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
     - Counter
     - Completion
   * - unsupported Fmt or Type
     - dropped, header logged
     - unsupported
     - UR if the TLP is an NP (MRdLk)
   * - data beats disagree with Length
     - dropped, header logged
     - malformed
     - UR if NP
   * - Length above Max_Payload_Size for a TLP with data
     - dropped, header logged
     - malformed
     - UR if NP
   * - memory request crossing a 4 KB boundary
     - dropped, header logged
     - malformed
     - UR if NP
   * - IO or configuration request with Length other than 1
     - dropped, header logged
     - malformed
     - UR
   * - atomic operand not 4 or 8 bytes (FetchAdd, Swap) or 8, 16 or 32 bytes (CAS)
     - dropped, header logged
     - malformed
     - UR
   * - firewall rejects a request (requester ID or address window)
     - dropped, header logged
     - firewall
     - UR if NP
   * - EP (poisoned) set
     - forwarded with EP set
     - poisoned
     - none

A TLP that meets several conditions counts under the first row that applies
(unsupported, then the malformed rows, then firewall). A discontinued TLP
counts under none, and a dropped TLP is not counted as poisoned.

A UR completion is returned on the same host's egress port. It has status UR,
no data, completer ID 0, the requester ID and tag of the request, and the lower
address bits of the request. Its byte count is the request's byte count for a
memory read, the operand size for an AtomicOp (the payload size for FetchAdd and
Swap, half of it for CAS), and 4 for every other request.

A TLP that fails a check is counted and its header logged when it is dropped,
which for an NP is when its UR completion is generated. An NP that fails a check but is cut off
by the far host loss before that gets the Completer Abort of the loss instead
of a UR, and it is neither counted nor logged. Which of the two an NP gets
depends on the cycle of the loss. The TLPs that the port takes during a far
host loss are not checked, and an NP among them gets a Completer Abort or
nothing by the rule in Tags and completion tracking.

Firewall
~~~~~~~~

When enabled for a host (build option on and the host's firewall enable bit
set), a P or NP request passes only if its requester ID lies in the inclusive
range of the ``RID_LO`` and ``RID_HI`` fields of the host's ``FW_RID`` register and, for a memory
request, every byte it addresses lies inside one enabled window
``[BASE, LIMIT]``. Completions are never filtered. A build without the
firewall passes every TLP.

Ordering
~~~~~~~~

Ordering is enforced per host, between the TLPs that one host port receives
and the TLPs that the far port with the same index sends. Across hosts the
order is free: hosts are independent, and one host's reset, stall or error
never delays, drops or reorders another's TLPs.

Within one host, and for TLPs that enter one port and leave the far port:

* TLPs of one class leave in the order they entered.
* A P TLP may pass NP and Cpl TLPs that entered before it.
* An NP or Cpl TLP never passes a P TLP that entered before it, with two
  exceptions. A completion with RO set may pass an earlier P (build option
  ``RO``). An NP or completion with IDO set may pass an earlier P whose
  requester ID differs from the NP's requester ID or the completion's
  completer ID (build option ``IDO``). The adapter uses a conservative hash
  filter for IDO, so a permitted pass may still not happen.
* NP and Cpl TLPs may pass each other.

Any order that these rules permit is correct, and a checker must accept it.

Tags and completion tracking
----------------------------

Every NP accepted on a host port gets a completion tracker entry (512 per host)
and its tag is rewritten to ``256 + entry`` (10-bit tags 256 to 767, so
Tag[9:8] is never 00b) before it crosses the link. The far controller must
support 10-bit tags. A completion that crosses the link back is matched on tag
and requester ID, its tag is restored to the original value, and it leaves the
original host port. The tracker counts the remaining byte count over split
completions; the entry ends with the completion that carries the last bytes or
with any completion whose status is not Successful Completion. An entry
whose request ends with a Completer Abort is given to a new request only once
the egress has taken that abort, and it does not count toward the NP header
credits until then.

The tracker holds 512 entries per host, but fewer requests may be on the link
at once, because an NP is sent only when the requester's egress completion
ring can hold its worst-case completions. Every NP header credit given to the
host takes one header entry of the ring, and the NP keeps that entry when it is
written into the ingress store. When the NP is sent it takes n - 1 further
header entries and S data slots, where n and S are the completion count and
data slots of its worst-case completions (64-byte read completion boundary,
16-byte slots). For a memory read of L DW at DW offset a = Addr[5:2] in its
64-byte block, n = floor((a + L + 15) / 16), S = ceil(L / 4) when n = 1, and
S = (4 - floor(a / 4)) + floor(((a + L - 1) mod 16) / 4) + 1 + 4 x (n - 2)
when n > 1. A read that is forwarded ends within its 4 KB page, so n is at
most 64 and S at most 256.

A header entry of the ring is free when it holds no completion, is not
counted for a locally made completion, and is not taken by an NP header
credit or a sent NP. A locally made completion (UR or Completer Abort) is held
outside the ring, but for these rules it occupies one header entry of the ring
from the cycle the egress takes it until it is sent or dropped. A request that
ends with a Completer Abort keeps one header entry of its reservation until
the egress takes the abort, if it still holds one. The three rules are:

* The initial NP header credits are given at link-up without a check.
* A later NP header credit is given only while at least 66 header entries of
  the ring are free, so 65 stay free after it. These are the 64 completions of
  the largest read and one more entry.
* An NP with n = 1 is sent without a header check, because its only entry was
  taken with its credit. An NP with n > 1 is sent only if at least two header
  entries stay free after it, that is while n + 1 are free. Every NP is sent
  only while S data slots are free.

Because the registers refuse an EGR_RING_CPL below 193 header entries and 256
data slots (register reference, Address map), a read of any size at the head
of the host's NP ring can be sent once no completion waits in the ring and no
read is outstanding, whatever credits the host keeps.

With the egress completion ring at H header entries and D data slots, no
completion waiting in it, and R entries held at ingress (NPs queued but not
sent, plus NP header credits the host has not used), a host that sends reads of
one size has no more than N of them sent and outstanding::

   N = min(512 - R, N_H, floor(D / S))

For n = 1, N_H = H - 65 - R, and a host that uses every credit it is given
reaches N, because such reads leave the free count as it is and later credits
stop at 65. For n > 1, sending stops when fewer than n + 1 header entries are
free or fewer than S data slots are free, and N_H lies between
ceil((H - R - 65) / n) and floor((H - R - 2) / n). Where in that band a host
stops depends on how many of its reads were queued when the last credit was
given.

With the reset ring sizes (H = 544, D = 704) and R = 0:

.. list-table:: Outstanding reads per host, reset ring sizes
   :header-rows: 1

   * - Read
     - n
     - S
     - N
   * - 4 bytes
     - 1
     - 1
     - 479
   * - 64 bytes, 64-byte aligned
     - 1
     - 4
     - 176
   * - 64 bytes, one DW past a 64-byte boundary
     - 2
     - 5
     - 140

A host can use all 512 tracker entries for reads of one completion only with
EGR_RING_CPL.HDR of at least 577.

Each host has a completion timeout T, programmed in units of 512 core cycles
(960 ns), from 11 (10 us) to 66667 (64 ms). The timeout runs from the cycle the
NP is written into the ingress store. The request is timed out in a cycle
between 512 x T + 1 and 512 x T + 128 cycles after that write, whatever the
traffic and whatever the backpressure of any port. From that cycle on a
completion for it is late. On timeout the requester receives exactly one
completion with status Completer Abort, no data, byte count equal to the
remaining bytes and the original tag. Completions that arrive later are
dropped and counted as late. Completions that match no entry are dropped and
counted as stray. A dropped completion never reaches a host port.

A completion with more data than its first beat is forwarded cut-through. It
is matched, and its tag restored, when its header arrives, and its bytes count
once its last beat has arrived good. If the completer discontinues it, the
requester receives one Completer Abort at once, with the byte count the
request still waited for including the bytes of the discontinued completion.
Those bytes are no longer expected, so the later completions of the request
are dropped and counted as late until the request has received all its bytes.
If the request times out while one of its completions is partly delivered at
the requester's port, that completion ends with a discontinue beat and the
Completer Abort follows it, with the same byte count. The rest of the cut
completion is dropped without being counted. A completion that is delivered
whole before the cut takes effect counts as usual, and when it was the last
one it ends the request and no abort follows. In every case the request
receives exactly one completion that ends it, within the bound below.

Except for a request ended by ``host_far_hot_reset`` (below), the completion
that ends a request, real or a Completer Abort, is offered at the requester's
port (``host_egr_hdr_valid`` rising) within its timeout plus
one scan period, that is 512 x (T + 1) cycles after the request's header was
taken at that port, provided the port is idle (offering neither a header nor a
data beat) with a completion header credit available in at least one cycle of
the last 192 cycles before that bound. A cycle in which a completion from the
far die waits behind a posted TLP that waits for P credits counts as occupied
for the bound of completions from the far die. A Completer Abort that follows
an earlier completion of its own request is offered no earlier than that
completion, and the cycles in which that completion waits for P credits in
this way count as occupied for that abort but for no other locally made
completion.
A port that stays occupied with earlier TLPs through those cycles holds the
completion back like any other completion queued behind them. For an NP with
data both times count from its last data beat.

Completer Aborts leave the tracker at one per cycle while the egress takes
aborts and no completion for the same host is being looked up. The egress
takes an abort or a UR (``eg_trk_ca_ready`` and ``eg_ing_ur_ready``) in any
cycle in which no header from the link is written into that host's egress
store and the egress has room for another local completion, and the two are
taken in turn when both wait. The allocation bucket of
a request is the half pass of the timeout scan (64 cycles) in which its
tracker entry was allocated. Among the Completer Aborts of a host that wait to
be sent, the tracker takes the one of the oldest bucket, and an abort already
taken is never overtaken. Aborts of one bucket are taken in the order in
which their timeouts were decided, and those decided in the same cycle in the
order of their entry index. At the port, an abort therefore never leaves after
an abort of a newer bucket that was still waiting when its own timeout was
decided, except an abort that waits behind an earlier completion of its own
request. The abort of a far-host loss or link reset is ordered with the
oldest bucket that has an abort owed. The order holds while the aborts owed
by a host span fewer than 8 buckets. Beyond that every abort still leaves
exactly once, in an order that is not specified. An abort with none owed
before it leaves at most 4 cycles after its timeout. Operations that send no
abort are taken only when no abort is waiting. No abort waits for a later
scan visit, because each host keeps queue room for an operation of every
entry.

When the far host is lost (its hot reset, link-down, or a link reset), every
outstanding request toward it is answered with exactly one Completer Abort,
including an NP that was taken at the host port and had neither a tracker entry
nor a UR completion yet, unless that NP was discontinued.
Every NP therefore gets exactly one completion, real or synthesized, or is
ended by ``host_far_hot_reset`` as below, and under the port condition above no
completion that ends a request is offered after its timeout plus one scan
period.

An NP with data whose last beat had not been taken at the loss is answered
one cycle after that beat is taken. If the beat has not been taken when the
die's drain timer ends (DRAIN_TIME cycles after the loss), the request is
abandoned instead. Its Completer Abort is then queued 2 or 3 cycles after the
timer ends and leaves through the egress of the requester's port like any
local completion, and the egress is not flushed until it has left, within a
second DRAIN_TIME. With the port idle and a completion header credit
available it is offered within 24 cycles of the timer end. The abort has no
data, status CA, completer ID 0, and the requester ID, tag, traffic class,
attributes, lower address and byte count of the request's UR completion. The
beats of an abandoned request that still arrive are taken up to its last
marker and dropped, each is counted in LATE_BEAT_COUNT of the host, and a
discontinue on them is ignored. The request's data credits were returned
when the loss flushed the ingress, and its header credit returns once its
abort has entered the egress. A controller that takes no completion for
DRAIN_TIME cycles after the timer loses the abort to the egress flush, as it
loses every other completion held for it then. A last beat taken in the cycle
after the timer ends, or earlier, is answered at that beat as before.

No TLP of a lost tunnel crosses the link in the next one. From the loss until
``host_far_link_up`` rises again, the ingress port takes every TLP that the
controller presents, with its data beats, and drops it, also while the local
host goes down and after it comes back. A header first presented in the cycle
of the rise is forwarded, and one presented earlier and still not taken then
is dropped when it is taken. Such a TLP is neither checked, counted nor
logged, and takes no tracker entry. A P or Cpl gets nothing, and the credits
of every such TLP are returned as for a TLP that leaves the store. A header
taken in the cycle of the loss is cut off as described above.

Every drain for a far host loss, on the die that declares the loss and after
a link reset as well, ends with ``host_far_hot_reset`` raised in the cycle
after the drain's last cycle, and it falls in the cycle in which
``host_far_link_up`` rises. The drain ends no later than 2 x DRAIN_TIME + 1
cycles after the loss plus the wait for an open TLP of the host. An NP taken
in this way gets exactly one Completer Abort, offered at the port before
``host_far_hot_reset`` rises and built as for an NP cut off by the loss, when
all of the following hold in the cycle in which it is taken:

* the drain timer of the drain has not yet ended, and the cycle is not the
  drain's last,
* the local host has not gone down since the loss, and the egress is not
  flushed,
* ``host_far_link_up`` has not risen again.

The drain waits for that abort. An NP with data is answered after its last
beat unless that beat carries a discontinue, and one whose last beat is still
owed when the drain timer ends is abandoned as above. The abort is lost, and
the NP is ended by the reset, only when the egress is flushed before it has
left the port, because the timer ends with completions held or the local host
goes down. Every other NP taken this way gets no completion and is ended by
``host_far_hot_reset``, and its data credits are returned as for a dropped P.
A P, a Cpl or such an NP is taken even while data beats of up to 511 earlier
TLPs are owed, so a controller that pauses a TLP cut off by the loss does not
hold the next headers past the window. An NP that is owed an abort waits for
those beats, for room in the local completion queue and for an abandoned
abort, and the TLPs behind it wait with it.
From the cycle in which the egress is flushed or ``host_far_hot_reset`` rises,
the ingress drops every local completion that it still holds or makes later,
so none reaches a controller after the reset that ended its request.

A request that timed out after it was sent is quarantined. Its tag stays out of
use until its late completions have all arrived, so that a late completion
never matches a newer request. When EXPIRED_LIMIT requests of a host are
quarantined, the die declares the far host lost. A quiesce does not wait for
quarantined requests either, because their completions may never come. When a
die in a quiesce has drained its own ingress, egress and sent requests for the
host and still holds quarantined requests, it declares the far host lost in the
same way instead of sending ANSWERED or DRAINED. In both cases the die drains as for a far
hot reset, the quarantined requests are freed, and both dies re-initialize the
host and bring it up again. The far die drains as well, so that its own
outstanding requests toward the host get one Completer Abort each, and it
raises ``host_far_hot_reset`` until the host is up again, so its function
never answers the freed requests. The quiesce ends in that exchange, and
``host_far_link_up`` falls and rises again on both dies.

Test mode. Setting TEST_CTRL.TRK_TEST_TIME makes the completion timeout run 64
times faster, for tests that must see a timeout within a short simulation. The
time base then advances by 16 units every 240 ns, and a request times out once
its age has reached ``T + 16`` units. A programmed timeout of ``T`` units
therefore times a request out between ``128 x n + 1`` and ``128 x n + 128``
cycles after the store write, where ``n = ceil(T / 16) + 1``, that is no
earlier than ``240 ns x n`` and no later than 240 ns after that (for the default
10417, between 156.72 us and 156.96 us, and for the minimum 11, between 480 ns
and 720 ns). The bound on the ending completion is then 960 ns (512 cycles)
after the earliest timeout. Every other rule
of this section holds unchanged. The bit takes effect at a commit like the
rest of the shadow configuration, and should be changed only while no request
is outstanding, because the age of a request already outstanding grows at the
new rate from then on. It must be clear in normal operation.

Flit format
-----------

.. include:: flit.rst

Training and lanes
------------------

.. include:: interface_training.rst

Registers
---------

.. include:: registers.rst

Performance
-----------

Throughput is the rate of TLP payload bytes delivered at the four far host
ports together, in one direction, with all four hosts sending 256-byte posted
writes back to back and the far controllers always ready with infinite credits,
error-free link and a PHY model round trip of 200 ns. The target is at least
205 Gb/s, measured by ``make perf``.

Latency is the number of ``clk_core`` cycles from the transfer of a header at
one host port to ``host_egr_hdr_valid`` for it at the far port, on an idle link
with the PHY model at zero delay. The target is at most 48 cycles. ``make perf``
measures it for every TLP type and size.
