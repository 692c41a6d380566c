A flit is 256 bytes, made of 16 slots of 16 bytes. Flit byte ``b`` belongs to
slot ``b/16``. Inside the block a flit moves as four 64-byte beats (slots 0 to 3,
4 to 7, and so on). On the lanes each beat is striped one 32-bit word per
logical lane, as described under training and lanes. Bit fields below are
numbered from the least significant bit of the slot, where slot byte ``k``
occupies bits ``[8k+7:8k]``.

Flit header (slot 0)
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - kind
     - 0 NOP (slot 0 only, unsequenced), 1 DATA (sequenced), 2 IDLE (inserted
       by the PHY side, dropped by the receiving link layer when its CRC is
       good), 3 reserved
   * - 11:2
     - seq
     - sequence number of a DATA flit; the next DATA sequence number in a NOP
   * - 21:12
     - ack_seq
     - last DATA sequence number accepted in order; all ones after a link reset
   * - 22
     - nak
     - a NAK is outstanding
   * - 24:23
     - nak_id
     - changes once per new NAK event
   * - 25
     - retrain_req
     - the sender's software asked for a retrain, set until the sender leaves
       the link (see "Retrain" under link training)
   * - 31:26
     - reserved
     - zero
   * - 63:32
     - credit0
     - credit update field
   * - 95:64
     - credit1
     - credit update field
   * - 127:96
     - crc
     - CRC-32 of the flit, byte 12 holds bits 7:0

.. list-table:: Credit update field
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - valid
     - the field carries an update
   * - 3:1
     - channel
     - host 0 to 3, or 4 for the management channel
   * - 5:4
     - class
     - P 0, NP 1, Cpl 2 (0 for the management channel)
   * - 6
     - epoch
     - sender's credit epoch for the host
   * - 18:7
     - hdr_limit
     - cumulative header limit, modulo 4096
   * - 30:19
     - data_limit
     - cumulative data limit in 16-byte slots, modulo 4096
   * - 31
     - reserved
     - zero

Link credits count header entries and 16-byte data slots of the receiver's
egress rings. They work as PCIe flow-control credits: the receiver advertises a
cumulative limit, and the sender counts cumulative consumption and may send
while limit minus consumed, modulo 4096, covers the TLP. An update is applied
only if its epoch matches the receiver's own epoch for that host. Both dies
start every host in epoch 0 after a link reset. A finished quiesce flips the
epoch on each die, and a host-down exchange sets both dies to the value carried
in DOWN_ACK. A die that has sent HOST_DOWN for a host sends no update for that
host, and applies none, until it has re-initialized on the DOWN_ACK. Every channel
is repeated at least once per credit refresh interval whether or not it has
changed, so a lost update is repaired. A TLP that crosses the link and is then
dropped (host down, late or stray completion) returns its credits as if it had
been written and drained.

CRC
~~~

The CRC is the CRC-32 of zlib (``crc32(0, buf, 252)``: reflected polynomial
0xEDB88320, initial value and final XOR 0xFFFFFFFF), computed over flit bytes
0 to 11 followed by bytes 16 to 255. The result is stored little-endian in
bytes 12 to 15. The CRC of a replayed flit is computed again, because slot 0
carries the current ACK, NAK and credit state.

Tunnel prefix
~~~~~~~~~~~~~

Slots 1 to 15 carry segments. Each segment starts with a 4-byte tunnel prefix in
bits 31:0 of a slot. A slot whose prefix is zero is a NULL prefix, which pads the
rest of the beat.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - kind
     - 0 NULL, 1 TLP, 2 CTRL, 3 MGMT
   * - 3:2
     - host
     - host index
   * - 5:4
     - class
     - TLP class; for MGMT, 0 request and 1 response
   * - 6
     - hdr_4dw
     - the TLP header has 4 DW
   * - 16:7
     - length_dw
     - payload DW of the whole TLP, 0 for none; 0 in a continuation
   * - 17
     - cont
     - continuation segment or nullify marker of the host's open TLP, with no
       header slots
   * - 18
     - end
     - the segment carries the last data slot of its TLP
   * - 19
     - nullify
     - the open TLP ends here and is discarded; the segment carries no data
   * - 25:20
     - seg_slots
     - data slots carried by this segment, 0 to 32
   * - 31:26
     - reserved
     - zero

A TLP is sent as one or more segments. Its first segment carries the header,
its continuation segments carry only data, and every segment names the host and
class of the TLP. A TLP segment with a 3 DW header is one slot: the prefix, then
header DW0, DW1 and DW2 in bits 63:32, 95:64 and 127:96. A 4 DW header takes two slots: DW0 to
DW2 as before, and DW3 in bits 31:0 of the next slot, whose other bits are
zero. Header DWs keep the host port layout (PCIe byte 0 in bits 31:24). The
payload follows in whole slots: data slot ``j`` holds payload DW ``4j`` to
``4j+3``, DW ``i`` of the slot in bits ``[32i+31:32i]`` with its first byte in
the low bits, and unused DWs of the last slot are zero. A segment continues
across beats and flits, skipping slot 0 of every flit.

The first segment's ``length_dw`` is the Length of the whole TLP and its
``seg_slots`` counts data slots only, never header slots. A continuation has
``cont`` set, ``length_dw`` and ``hdr_4dw`` zero and a prefix slot whose other
bits are zero, followed by its ``seg_slots`` data slots, which continue the
TLP's payload where the previous segment stopped. A nullify marker is one slot
with ``cont`` and ``nullify`` set, ``end``, ``seg_slots`` and ``hdr_4dw`` zero.
``end`` and ``nullify`` are never both set. A TLP that is complete in the
ingress store when it is granted is sent as one segment with ``end`` set.

Each host has at most one open TLP, one whose first segment has been sent and
whose end segment or nullify marker has not. Segments of one class of one host
follow the order of their TLPs: no first segment of a class is sent while the
host has an open TLP of that class. A link reset closes every open TLP without
a nullify marker, and a nullify marker for a host with no open TLP is dropped.
A nullify marker that is due when the sender takes a HOST_DOWN, DRAINED or
STOPPED message of the same host is sent ahead of that message. A paused open
TLP delays no message.

The packer keeps three rules that the receiver relies on. A beat holds at most
one prefix of any kind, continuation and nullify prefixes included. Segments
of one host in one beat belong to one class. A segment that stops before the
end of its TLP is followed by padding to the end of its beat, so the data
written to one host's ring in one beat stays contiguous. When the next segment
would break a rule, the rest of the beat is padded. When nothing is pending,
the current flit is closed at once with padding.

CTRL and MGMT slots
~~~~~~~~~~~~~~~~~~~

A CTRL segment is one slot: a prefix of kind CTRL naming the host, then this
payload in bits 127:32 (bit numbers below are relative to bit 32).

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - type
     - 1 HOST_UP, 2 HOST_DOWN, 3 DOWN_ACK, 4 QUIESCE, 5 DRAINED, 6 STOPPED,
       7 RESUME
   * - 4
     - flag
     - STOPPED: a TLP of the host was granted since the sender's DRAINED, or
       the sender's ingress is not empty. DOWN_ACK: the sender declared the
       receiver's host lost (expired limit, or quarantined requests left in
       a quiesce).
   * - 5
     - epoch
     - DOWN_ACK: the sender's credit epoch for the host after this
       exchange, which the receiver takes as its own. It is 0 when the
       exchange is crossed, that is when each die sent its HOST_DOWN before
       its DOWN_ACK for the other's HOST_DOWN. Zero in every other type.
   * - 95:6
     - reserved
     - zero

A MGMT segment is one slot: a prefix of kind MGMT with class 0 for a request and
1 for a response, then this payload in bits 127:32.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - write or err
     - request: 1 for a write; response: 1 for an error (PSLVERR)
   * - 3:1
     - reserved
     - zero
   * - 7:4
     - tag
     - requester tag, echoed in the response
   * - 11:8
     - strb
     - write byte strobes
   * - 15:12
     - reserved
     - zero
   * - 31:16
     - addr
     - register address on the far die
   * - 63:32
     - data
     - write data, or read data in a response
   * - 95:64
     - reserved
     - zero

CTRL and MGMT segments are sequenced and replayed with the TLPs, so they keep
their place relative to them.

Link layer
~~~~~~~~~~

DATA flits carry 10-bit sequence numbers. The sender keeps every DATA flit in a
64-flit replay buffer until it is acknowledged, and holds at most 64
unacknowledged flits. The receiver accepts a DATA flit with a good CRC whose
sequence number is the expected one, and drops a good flit with an older
sequence number as a duplicate. A bad CRC or a sequence gap starts a NAK event
unless one is outstanding: the NAK bit and a new NAK identifier go out in every
following flit until the expected flit arrives. ACK, NAK and credit fields are
taken from every flit with a good CRC, NOP flits included. The sender replays
from the oldest unacknowledged flit on a NAK with an identifier it has not acted
on (also in the middle of a replay), on replay timer expiry with flits
outstanding and no acknowledgement progress, and after a retrain. NOP flits
carry ACK, NAK and credit updates when no DATA flit is available. A NAK is
sent at once, and ACKs are coalesced by count and by timer.
