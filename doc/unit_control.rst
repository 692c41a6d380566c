Control plane
=============

The control plane is made of three units in the core clock domain. The host
state manager (``lbn_host_state``) runs the tunnel of each host through CTRL
slots. The register file (``lbn_regs``, with its counters in
``lbn_regs_events``) serves the APB port and holds the shadow configuration.
The management channel (``lbn_mgmt``) carries register accesses to and from the
far die in MGMT slots. The register map is given in the register reference.

Host state manager
------------------

Each host has its own state machine. The four states reported in HOST_STATE
are DOWN, UP, QUIESCE and DRAIN. Every message goes out through one output
register toward the packer, which holds it until ``pk_hs_ctrl_ready``. Hosts
with a message to send are served round robin, and a host never has more than
one message in that register. A message counts as sent when the packer takes
it.

.. list-table:: Per-host outputs
   :header-rows: 1

   * - Signal
     - Asserted
   * - ``up``, ``ing_accept``, ``host_far_link_up``
     - in UP and QUIESCE
   * - ``ing_flush``
     - while the local host is down (``host_hot_reset`` or not
       ``host_link_up``), and while draining for a far host that went down
       or was lost in a link reset
   * - ``egr_flush``
     - while the local host is down, and from the end of the drain time until
       DOWN_ACK is sent
   * - ``stop_req_credits``
     - in QUIESCE
   * - ``arb_hold``
     - all classes, from 4 cycles before STOPPED until the quiesce
       re-initialization or the start of another round
   * - ``reinit``
     - one cycle per DOWN_ACK sent, per DOWN_ACK received and per finished
       quiesce, with at least one idle cycle between two pulses
   * - ``far_lost``
     - one cycle on HOST_DOWN received, on the far host declared lost, and in
       the cycle after a link reset for every host that was up or draining
   * - ``local_down``
     - one cycle on DOWN_ACK received
   * - ``host_far_hot_reset``
     - from the end of a drain until the host is UP again, and from a link
       reset until the host is UP again for a host that had received HOST_UP
       without being up

Bring-up
~~~~~~~~

A host in DOWN sends HOST_UP once the link is up and its own port reports link
up without hot reset. It enters UP when it has both sent and received HOST_UP.
Both dies therefore enter UP, in either order, and the far die's first TLP for
the host always arrives after its HOST_UP.

Host down
~~~~~~~~~

When the local host goes down (hot reset or link-down), the die stops the
ingress, flushes both directions and sends HOST_DOWN. It then waits for
DOWN_ACK, pulses ``local_down`` and ``reinit`` on its arrival, and sends
HOST_UP again once its host is back.

The die that receives HOST_DOWN pulses ``far_lost``, stops and flushes the
ingress of the host and enters DRAIN. It waits for its ingress, egress and sent
tracker entries to be empty, so the Completer Aborts of its own requests reach
its port. The empty flags are sampled from 8 cycles after ``far_lost``, which
gives the tracker time to start. If they are not empty after DRAIN_TIME cycles,
the egress is flushed instead. The die then raises ``host_far_hot_reset``,
sends DOWN_ACK, pulses ``reinit`` and returns to DOWN, where it sends HOST_UP
because its own host is still up. The sent-entries flag of the tracker stays
low until the far-lost sweep has handed every Completer Abort to the egress,
so the drain also waits for the aborts of requests that were still queued.

Both hosts can go down at once. Each die then answers the other's HOST_DOWN
while it waits for its own DOWN_ACK, and both see two re-initializations.
The rule that keeps the epochs equal is that each die pulses ``reinit`` once
for every DOWN_ACK it sends and once for every DOWN_ACK it receives.

When ``trk_expired_over`` rises for a host in UP or QUIESCE, the far host is
declared lost. The die runs the same drain as for a received HOST_DOWN and
sends DOWN_ACK with the flag set. The far die treats that DOWN_ACK as a loss of
its own host. It leaves UP, pulses ``local_down`` and ``reinit``, and sends
HOST_UP again, because its host port has not gone down.

Link reset
~~~~~~~~~~

A link reset clears every flag, drops a message waiting for the packer and
resets the drain timer. The credit manager returns the credit epochs to 0.
Every host that was in UP, QUIESCE or DRAIN has lost its far host, because the
far die restarted, and enters DRAIN with ``far_lost`` pulsed in the next
cycle. This pulse covers a request allocated in the tracker just after the
reset. The tracker has already started its own sweep on ``link_reset``. The
drain then runs as for a received HOST_DOWN, with the same empty flags, the
same 8 settling cycles and the same DRAIN_TIME limit, so the Completer Aborts
of every outstanding request reach the local port. The die raises
``host_far_hot_reset`` and returns to DOWN without DOWN_ACK and without
``reinit``, since the far die has no tunnel state left to answer it. HOST_UP is
sent again once the link is up. A HOST_DOWN received during this drain turns
it into the normal host-down exchange. Hosts that were DOWN stay in DOWN.

Quiesce
~~~~~~~

Writing HOST_CTRL.QUIESCE on either die starts a quiesce. That die sends
QUIESCE, and the far die enters QUIESCE when it receives it. In QUIESCE both
dies stop releasing P and NP credits to their controller. The exchange runs in
rounds:

#. Each die sends DRAINED once its ingress, egress and sent tracker entries
   for the host are empty.
#. After sending and receiving DRAINED, each die asserts ``arb_hold`` for all
   classes, waits 4 cycles so that a grant in progress is seen, and sends
   STOPPED. Its flag is set if the host had a grant since 4 cycles before its
   DRAINED was built, or if its ingress is not empty.
#. After sending and receiving STOPPED, both dies see the same two flags. If
   either is set, both release ``arb_hold`` and repeat from the first step.
   Otherwise each die waits for its egress to be empty, pulses ``reinit`` with
   ``arb_hold`` still asserted, and returns to UP in the next cycle.

A flag being clear on both sides means no TLP of the host was sent after
either DRAINED. Because each DRAINED follows the sender's earlier TLPs, no TLP
of the host is then in flight and the credits and partitions can change. A
host-down event during a quiesce ends it and starts the host-down exchange.

Management channel
------------------

The requester takes one remote access at a time from the register file. It
gives each new access the next 4-bit tag and sends a MGMT request when the
credit manager reports a free request buffer on the far die
(``cm_mg_credit_ok``), pulsing ``mg_cm_req_sent`` for each request sent. A
response with the current tag completes the access. After REPLAY_TIMER cycles
without a response the same request is sent again, up to 4 times, and the
access then ends with an error. A response to an older tag is dropped. An
access ends with an error at once when the link is down before the request is
sent, and when a link reset occurs while it waits.

The target has 2 request buffers. For each request it looks up its table of
last responses, one entry per tag. A request equal to the stored one (same
tag, write flag, address, data and strobes) gets the stored response without a
register access, so a repeated write is applied once. Any other request is
executed on the register file and its response is stored. Storing tag ``t``
forgets tag ``t + 8`` (modulo 16), so a request that reuses a tag after the
requester has moved on is never mistaken for a repeat. The buffer is freed,
with a ``mg_cm_req_freed`` pulse, when its response is handed to the packer.
Responses go to the packer ahead of requests because they need no credit.

A link reset clears the tag table and drops the requests queued before it
without a response or a freed pulse, since they came from the far die's old
link layer. An access already on the register file completes and its response
is dropped.

The register file serves the APB port and the target through one access port.
When both ask in the same cycle they take turns, so neither waits more than
one cycle for the other.
