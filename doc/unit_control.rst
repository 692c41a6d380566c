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
   * - ``up_armed``
     - in DOWN once HOST_UP has been sent, while the local host is up, no
       HOST_DOWN is owed and no DOWN_ACK is awaited, so that a received
       HOST_UP brings the host up
   * - ``ing_flush``
     - while the local host is down (``host_hot_reset`` or not
       ``host_link_up``), and while draining for a far host that went down
       or was lost in a link reset
   * - ``egr_flush``
     - while the local host is down, from a local down of a host that was up,
       draining or had sent HOST_UP until the host is UP again, and from the
       end of the drain time until DOWN_ACK is sent
   * - ``stop_req_credits``
     - in QUIESCE (NP credits held)
   * - ``stop_posted_credits``
     - in QUIESCE from a clear ANSWERED or a DRAINED received from the far
       die until a flagged ANSWERED is received (P credits held)
   * - ``arb_hold``
     - all classes, from 4 cycles before STOPPED until the quiesce
       re-initialization or the start of another round
   * - ``reinit``
     - one cycle per DOWN_ACK sent, per DOWN_ACK received and per finished
       quiesce, with at least one idle cycle between two pulses. For a
       flagged DOWN_ACK received in UP, QUIESCE or a drain the pulse comes at
       the end of the drain
   * - ``epoch_load``, ``epoch``
     - ``epoch_load`` with every ``reinit``, so that the credit manager takes
       ``epoch`` as the host's credit epoch instead of flipping its own
   * - ``credit_mute``
     - from the cycle after HOST_DOWN is loaded into the output register
       until the cycle after the ``reinit`` that follows DOWN_ACK, from a
       flagged DOWN_ACK received until the cycle after the ``reinit`` at the
       end of its drain, and from a flagged DOWN_ACK sent until HOST_UP is
       received
   * - ``far_lost``
     - one cycle on HOST_DOWN received, on the far host declared lost, on a
       flagged DOWN_ACK received in UP or QUIESCE, and in the cycle after a
       link reset for every host that was up or draining
   * - ``hs_ing_abandon``
     - one cycle after the drain timer ends with the ingress owing the
       Completer Abort of an NP whose data beat has not arrived, at most
       once per drain
   * - ``local_down``
     - one cycle on a DOWN_ACK received without the flag
   * - ``drain_late``
     - in a drain for a far host loss, from the end of the drain timer until
       the drain ends
   * - ``host_far_hot_reset``
     - from the end of a drain (for HOST_DOWN, a far host declared lost, a
       flagged DOWN_ACK or a link reset) until the host is UP again, and from
       a link reset until the host is UP again for a host that had received
       HOST_UP without being up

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
HOST_UP again once its host is back. While it waits, ``credit_mute`` makes the
credit manager send the host's credit channels with the valid bit clear and
hold the host's far limits and consumed counts at 0, so no update crosses in
either direction. This is needed because the far die may already hold the
epoch that this die had before the reset (a quiesce that finished on the far
die only), and would otherwise apply this die's old limits after its own
re-initialization. The mute ends only after the ``reinit`` pulse, when the
credit manager has taken the new epoch and reset its advertisement.

The down is an event, so a down of one or two cycles is handled like a long
one. While the far die may take the host for up, every cycle of local down
records that HOST_DOWN is owed, in any state, and the record is kept until
HOST_DOWN is sent, also when the host is back or the packer cannot take the
message while the link is down. The far die may take the host for up from the
load of HOST_UP until this die sends HOST_DOWN or DOWN_ACK, receives a flagged
DOWN_ACK or declares the far host lost, because the flagged DOWN_ACK of a
declared loss ends the tunnel on the far die as well. The host does not return
to UP, and sends no HOST_UP, while HOST_DOWN is owed or DOWN_ACK is awaited.
From the down until the host is UP again the egress is flushed, so completions
and Completer Aborts of requests made by the old controller, which the tracker
only forgets at ``local_down``, never reach the port. A down during a drain for
a received HOST_DOWN sends HOST_DOWN ahead of DOWN_ACK unless DOWN_ACK is
already in the output register.

The die that receives HOST_DOWN pulses ``far_lost``, stops and flushes the
ingress of the host and enters DRAIN. It waits for its ingress, egress and sent
tracker entries to be empty, so the Completer Aborts of its own requests reach
its port. The empty flags are sampled from 8 cycles after ``far_lost``, which
gives the tracker time to start. If they are not empty after DRAIN_TIME cycles,
the egress is flushed instead. The drain also waits until the host has no open
TLP in the packer (``open_tlp``), and DRAIN_TIME does not end that wait, because
the ingress flush has already nullified the TLP and its marker needs only a
few beats. The die then raises ``host_far_hot_reset``,
sends DOWN_ACK, pulses ``reinit`` and returns to DOWN, where it sends HOST_UP
because its own host is still up. DOWN_ACK carries the inverse of the die's
epoch at the time the message is built, and the die takes that value when the
message is sent. The die that receives DOWN_ACK takes the carried value, so
both dies leave the exchange in the same epoch even when a quiesce had
re-initialized only one of them. The sent-entries flag of the tracker stays
low until the far-lost sweep has handed every Completer Abort to the egress,
so the drain also waits for the aborts of requests that were still queued.

Both hosts can go down at once. Each die then answers the other's HOST_DOWN
while it waits for its own DOWN_ACK, and both see two re-initializations. The
exchange is crossed when each die sends its HOST_DOWN before its DOWN_ACK for
the other's, and both dies see this alike because messages keep their order. A
die marks it when HOST_DOWN arrives in or after the cycle in which the packer
takes its own and before its DOWN_ACK arrives, and when the packer takes its
own HOST_DOWN after the far one arrived and before its DOWN_ACK for it is sent.
A HOST_DOWN that is still in the output register when the far one arrives is
therefore counted at its send. In a crossed exchange both DOWN_ACK messages
carry epoch 0, whatever the epochs were, so both dies end in epoch 0 in any
order of the four events, also when a quiesce had re-initialized only one of
them. Both dies are muted from their own HOST_DOWN until the re-initialization
after the DOWN_ACK they receive, so no update of an earlier epoch is applied on
either side. A ``reinit`` while the die's own HOST_DOWN is still owed or awaits
its DOWN_ACK never ends the mute. The Rumur model does not cover the crossed
exchange.

When ``trk_expired_over`` rises for a host in UP or QUIESCE, the far host is
declared lost. The same happens in the answer or drain step of a quiesce when
the ingress, egress and sent tracker entries are empty and ``trk_quarantine``
shows quarantined entries, which may never be answered. The die runs the same
drain as for a received HOST_DOWN, whose ``far_lost`` pulse frees the
quarantined entries, and sends DOWN_ACK with the flag set. It stays muted
until the far die's HOST_UP arrives, because the far die may still send
updates of an epoch equal to the one just taken.

The far die receives the flagged DOWN_ACK while its own host is still up, with
requests outstanding whose completions the sender has dropped. It takes the
carried epoch, mutes its updates, pulses ``far_lost`` (not ``local_down``) and
drains as for a received HOST_DOWN, so that its requests end with Completer
Aborts at its port. At the end of the drain it raises ``host_far_hot_reset``,
pulses ``reinit`` and returns to DOWN without sending DOWN_ACK, and then sends
HOST_UP because its host port has not gone down. The re-initialization waits
for the drain because it re-partitions the egress store, which holds the
aborts. A HOST_DOWN received during this drain turns it into the normal
host-down exchange, which then ends with two re-initializations.

The ingress flush of a drain discards TLPs whose credits the local controller
has spent while its link stays up. The ingress returns those credits, as
described in the ingress unit.

An NP with data whose last beat the controller has not delivered when the
flush cuts it off keeps the ingress from reporting empty, because its
Completer Abort is built only at that beat. The ingress shows such an NP on
``ing_hs_np_owed``. When the drain timer ends and this flag is high in that
cycle or was high in any of the 16 cycles before it, the egress is not
flushed. The manager pulses ``hs_ing_abandon`` in the next cycle, on which the
ingress answers the NP at once, and restarts the timer. The drain then ends
when the empty flags are set, sampled again from 8 cycles after the restart,
or when the timer ends a second time, which flushes the egress as above. The
window of 16 cycles keeps the flush away from an abort whose beat came just
before the timer and which has not reached the port yet. The timer restarts
at most once per drain, so a drain lasts at most 2 x DRAIN_TIME + 1 cycles
plus the wait for an open TLP.

Link reset
~~~~~~~~~~

A link reset clears every flag, drops a message waiting for the packer and
resets the drain timer. The credit manager returns the credit epochs to 0.
Every host that was in UP, QUIESCE or DRAIN has lost its far host, because the
far die restarted, and enters DRAIN with ``far_lost`` pulsed in the next
cycle. This pulse covers a request allocated in the tracker just after the
reset. The tracker has already started its own sweep on ``link_reset``. The
drain then runs as for a received HOST_DOWN, with the same empty flags, the
same 8 settling cycles, the same DRAIN_TIME limit and the same restart for an
owed NP, so the Completer Aborts of every outstanding request reach the local
port. The die raises
``host_far_hot_reset`` and returns to DOWN without DOWN_ACK and without
``reinit``, since the far die has no tunnel state left to answer it. HOST_UP is
sent again once the link is up. A HOST_DOWN received during this drain turns
it into the normal host-down exchange. A host in DOWN whose local host went
down since it was last UP drains in the same way, because the tracker sweep
ends the old controller's requests with Completer Aborts that must be flushed
before the host comes up. Other hosts that were DOWN stay in DOWN, and a
HOST_DOWN still owed is dropped with the far die's state.

Quiesce
~~~~~~~

Writing HOST_CTRL.QUIESCE on either die starts a quiesce. That die sends
QUIESCE, and the far die enters QUIESCE when it receives it. The register file
refuses the write with ``pslverr`` unless the host reads UP in the cycle of the
write, so a request made in DOWN, QUIESCE or DRAIN is never lost without a
status. An accepted request reaches the host state manager one cycle later. If
a QUIESCE from the far die arrives in that cycle, the quiesce it starts serves
the request, and a host-down event in that cycle ends it like any running
quiesce. In QUIESCE both
dies stop releasing NP credits to their controller. P credits are held only
while the controller owes the far die no completion, because a controller
never lets a completion pass an earlier posted request and would keep the
far die's answers behind writes that have no credits. The exchange starts
with an answer round:

#. Each die sends ANSWERED with the flag clear once its sent tracker entries
   for the host are empty (``trk_sent_empty``). It does not wait for its
   ingress or egress, and P and Cpl credits keep flowing. A die whose
   ingress, egress and sent entries are empty and which holds quarantined
   entries declares the far host lost instead, as described under host
   down. A clear ANSWERED is sent once per quiesce.
#. After sending and receiving a clear ANSWERED, each die enters the drained
   round below.

A die holds P credits (``stop_posted_credits``) from a clear ANSWERED or a
DRAINED received from the far die. A die that has sent a clear ANSWERED or a
DRAINED and then shows sent entries again, which is an NP that its
controller sent on a credit from before the quiesce or that waited in the
ingress, sends ANSWERED with the flag set, once after each such report, in
the answer, drain or hold step. The far die then releases P credits until
the next DRAINED, which is sent only once the request is answered. The check
is a level on ``trk_sent_empty``, so an NP granted in the cycle a report was
built is caught as well. The flagged messages of one quiesce never exceed
the host's NP header credits. The drained round runs as follows:

#. Each die sends DRAINED once its ingress, egress and sent tracker entries
   for the host are empty and it holds no quarantined entries. With only
   quarantined entries left it declares the far host lost instead.
#. After sending and receiving DRAINED, each die asserts ``arb_hold`` for all
   classes, waits 4 cycles so that a grant in progress is seen, and sends
   STOPPED. Its flag is set if the host had a grant since 4 cycles before its
   DRAINED was built, or if its ingress is not empty.
#. After sending and receiving STOPPED, both dies see the same two flags. If
   either is set, both release ``arb_hold`` and repeat the drained round.
   Otherwise each die waits for its egress to be empty, pulses ``reinit`` with
   ``arb_hold`` still asserted, and returns to UP in the next cycle.

The far die may finish first and start the next quiesce while this die still
waits for its egress, in QUIESCE. A QUIESCE and a clear ANSWERED received
after both STOPPED messages are kept. The die then enters the next quiesce
from UP one cycle after its re-initialization, and holds P credits from its
first cycle when a clear ANSWERED was kept. P credits are released only in
that one cycle of UP. A host-down event or a link reset before then drops the
kept messages with the quiesce. No DRAINED or flagged ANSWERED can arrive in
that wait, because the far die sends a DRAINED only after this die's
ANSWERED of the next quiesce, and grants no request before this die's
re-initialization gives it link credits of the new epoch.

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
access ends with an error at once when the link is down before its first copy
is sent, and when a link reset occurs while it waits.

A retrain keeps the link layer, and a copy already sent is replayed after it,
so a retrain does not end an access. A retry that comes due while the link is
down waits for the link and is sent when it returns. Its REPLAY_TIMER period
runs while it waits, and a period that ends with the link still down counts as
an attempt. An access whose link never returns therefore ends with an error
after five periods, the same as one that gets no response.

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

Verification
------------

``make test`` runs the testbenches below. Each prints its seed and a PASS or
FAIL line.

.. list-table:: Unit tests
   :header-rows: 1

   * - Testbench
     - Coverage
   * - ``lbn_host_state_tb``
     - Two host state managers joined by a message channel with random
       latency, each with a model of its stores and tracker. Bring-up, hot
       reset with outstanding reads, drain timeout, a drain whose open TLP
       outlasts the drain timer (egress flushed at the timer, far hot reset
       and DOWN_ACK only after the TLP ended), quiesce with a TLP behind
       DRAINED, random quiesces under traffic, expired limit, crossed host
       down and link reset. A quiesce that finishes on die 1 while its
       STOPPED is held back and die 0 then enters hot reset, checked for equal
       epochs (the starting one) and traffic after the rejoin. A quiesce
       reaching a die that holds only quarantined entries, checked for the
       flagged DOWN_ACK, no DRAINED and the rejoin. In every test a monitor
       checks ``credit_mute`` from HOST_DOWN to the re-initialization after
       DOWN_ACK, the epoch taken at that re-initialization, and no epoch in
       any message but DOWN_ACK. After a flagged DOWN_ACK it checks the
       receiver's mute, ``far_lost``, aborts and far hot reset before its
       re-initialization, and the sender's mute until HOST_UP. The expired
       limit and quarantine tests have requests outstanding on the receiving
       die. A crossed host down that starts in unequal epochs, checked for
       equal epochs and traffic after the rejoin. A second quiesce started by
       die 0 while die 1 waits for its egress, which must finish. A drain
       with two NPs owed at the timer, once with the egress draining (no
       flush, the drain ends within 60 cycles of the abandon) and once with
       it stuck (flush and end at the second timer). Beats that arrive 6 and
       10 cycles before the timer while the egress holds their abort (timer
       restarted, abort not flushed) and 40 cycles before it (flushed at the
       timer). A link reset with NPs owed on all four hosts, each abandoned
       once without an egress flush. Downs of one and two cycles, by link-down
       and by hot reset, with reads outstanding and their completions on the
       way, checked for one HOST_DOWN, DOWN_ACK and far hot reset, the host
       down and its egress flushed until ``local_down``, and no completion at
       the port. A down while the link is down, HOST_DOWN held by the packer
       for 330 cycles. A down while the link is down followed by a link
       reset, and a down during the drain of a link reset, checked for no
       Completer Abort at the port. A down 0, 1 and 20 cycles after the far
       HOST_DOWN arrived, checked for no Completer Abort at the port after the
       down and a crossed exchange. Crossed HOST_DOWN messages with the own
       one taken by the packer in the cycle the far one arrives, 3 cycles
       after it (held in the output register) and 1 cycle before it, each die
       sending DOWN_ACK before the other's arrives, checked for epoch 0 on
       both dies and traffic after the rejoin. A one-cycle down at the end of
       the drain for a far HOST_DOWN, from epoch 1, once with DOWN_ACK in the
       output register (sent first, both dies back in epoch 1) and once with
       another host's message holding the register (HOST_DOWN first, crossed,
       epoch 0). Against
       copies of the RTL with each of the three fixes taken out, the bound
       checker ``a_flagged_ack_not_local`` fires, the crossed test fails on
       unequal epochs and the back-to-back quiesce does not finish. A
       controller model whose completions never pass a queued write. A
       quiesce while die 1 has two reads at die 0 whose controller queues six
       writes and then the completions (both must leave and the quiesce
       finish), and a late read of die 1 after its clear ANSWERED while die 0
       holds P credits and its egress is stuck (flagged ANSWERED, P credits
       released, quiesce finishes). In every test a monitor checks that P
       credits are held only after a clear ANSWERED or a DRAINED of the far
       die and not after a flagged ANSWERED. With P credits held for the
       whole quiesce both tests hang and the monitor fails.
   * - ``lbn_credit_mgr_tb``
     - Two credit managers whose update fields cross a link with a fixed
       delay. Bring-up to the far partition. A re-initialization with the
       link held and then against the old epoch, with no credit until the
       far die moves to the new epoch. A quiesce re-initialization on die 1,
       then die 0 muted and die 1 moved back to die 0's epoch, checked for
       no credit on either die, no update of the muted host and every other
       channel refreshed within CREDIT_REFRESH, then the rejoin at exactly
       the fresh partition. Link reset back to epoch 0.
   * - ``lbn_regs_tb``
     - Two register files with their management channels over a lossy slot
       channel. Reset values and access types of every register, holes, the
       first cycle after reset, shadow commit and partitions at reinit,
       TEST_CTRL through two commits, counters, interrupts and logs, remote
       access with lost requests and responses, retries and link reset. A
       retrain 0, 6 and 12 cycles after a request is sent, with the first copy
       held until the link returns and a retry due while it is down, which
       must end without an error and apply the write once. A link kept down,
       which must end with an error no sooner than five periods, and a link
       reset when the link returns, which must end the access at the reset.
       Every management slot is checked for zero reserved fields.
