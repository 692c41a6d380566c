Protocol models
===============

Two Rumur models check the link-layer replay protocol and the per-host
quiesce and hot-reset protocol at the smallest sizes at which their
requests collide. They were written alongside the RTL of ``lbn_link_tx``,
``lbn_link_rx`` and ``lbn_host_state``, and the decisions they forced are
part of the specification below. In both models a message that arrives in
a state that does not expect it is an error, and every corner case named
here has a ``cover`` statement, so a run that never reaches one fails.

``make model`` runs ``model/run.sh``, which translates each model, compiles
it with ``cc -O2 -mcx16`` in a temporary folder and runs it. The quiesce
model runs three times: as written, with host 1 traffic switched on
(``quiesce:LIVE_TRAFFIC=true``) and without hot resets
(``quiesce:HOT_RESET=false``). A constant set to false in this way also
removes the lines tagged ``-- needs`` with its name, which are the covers
that only the switched-off feature can reach. The script fails if the
verifier reports an error, a deadlock, a violated liveness property or a
cover that was never hit, and prints one line per run. The target is not
part of CI.

.. list-table:: Model runs
   :header-rows: 1

   * - model
     - sizes
     - states
     - run time
   * - ``replay.m``
     - 3-bit sequence, replay depth 3, two flits in flight each way
     - 1,693,184
     - 11 to 19 s
   * - ``quiesce.m``
     - two dies, host 0 only, 2-bit credit counters, rings of 1 and 2
       entries
     - 420,015
     - 33 to 38 s
   * - ``quiesce.m`` with ``LIVE_TRAFFIC``
     - as above, with host 1 running
     - 1,820,778
     - 154 to 161 s
   * - ``quiesce.m`` with ``HOT_RESET`` false
     - as the first quiesce run, without hot resets
     - 384,856
     - 29 to 30 s

Run times are wall-clock on the shared 8-core host at a load average of 16
to 25. The generated verifier runs one thread per core, and the liveness
check after the search runs on one thread. The liveness check is made only
when the search found no other error, an uncovered cover included.

Replay model
------------

The replay model (``model/replay.m``) holds the link TX of die A, the link
RX of die B and the slot 0 stream that die B returns. Die A sends DATA
flits with a 3-bit sequence number and keeps at most three of them
unacknowledged. Each flit also carries a ghost payload number modulo 16,
which the protocol never reads and against which every delivery is
checked. The forward channel holds two flits in order and can deliver a
flit intact, deliver it with a bad CRC, or lose it. The reverse channel
holds two slot 0 images (ACK, NAK flag and 2-bit NAK identifier) and can
lose any of them. A retrain can happen in any state. It empties both
channels and keeps every sequence number, the replay buffer and the NAK
state of both dies.

The replay timer is free to expire whenever flits are outstanding,
including during a replay, which covers any timeout value. The model
therefore checks safety for every timer setting, and progress only in the
sense that a timely run always exists.

.. list-table:: Replay model properties
   :header-rows: 1

   * - property
     - kind
   * - payloads are delivered in order 0, 1, 2, ... and each once
     - assertion on every acceptance
   * - an ACK releases only flits that were sent, oldest first
     - assertion in the ACK handler
   * - the gap and duplicate decisions agree with the ghost payload
     - assertion in the receiver
   * - the replay buffer never exceeds its depth
     - invariant
   * - from every state the receiver can deliver again, and the replay
       buffer can empty
     - liveness

The covers are: NAK mid-replay, timer mid-replay, retrain mid-replay,
sequence wrap with the replay buffer full, ACK during replay, ACK releasing
entries under the replay pointer, NAK identifier wrap, a NAK with nothing
outstanding, a bad CRC with a NAK outstanding, lost ACK progress, a lost
NAK, a gap and a dropped duplicate.

The following decisions were taken for the model and hold for the RTL:

* Both dies reset the NAK identifier to 0, and the first NAK event sends
  identifier 1, so the sender acts on it.
* The ACK of a slot 0 is applied before its NAK, so a NAK replay starts at
  the receiver's expected flit.
* When an ACK releases entries that the replay has not yet resent, the
  replay pointer moves to the new oldest entry, and the replay ends if
  nothing remains.
* A NAK seen with nothing outstanding records its identifier and starts no
  replay.
* A retrain leaves the NAK state of both dies as it was.

With an in-order link an ACK outside the outstanding window never arrives,
so the rule that ignores one is defensive. The sequence check classifies a
flit as newer when its distance from the expected sequence is less than
half the sequence space. The model passes with a replay depth of half the
sequence space (4 of 8) and fails with 5 of 8, where a newer flit is
taken for a duplicate and dropped. The specification's 64 of 1,024 is far inside this
limit.

The replay model covers one direction of data. The reverse DATA stream,
the CRC itself, flit contents and the coalescing of ACK NOPs are left out,
as are core resets.

Quiesce and hot-reset model
---------------------------

The quiesce model (``model/quiesce.m``) holds two dies and two hosts. Host
0 is quiesced and hot reset, host 1 keeps running. The host 0 root port
sits on die A and the host 0 function on die B.

.. list-table:: Quiesce model contents
   :header-rows: 1

   * - part
     - contents
   * - host 0 traffic
     - root port posted writes (die A to die B), function reads (die B to
       die A) issued in UP and answered by the root port, one stray
       completion from the function in the DRAINED round of each quiesce.
       The root port queues a write when it has no P credit and answers no
       read while the write is queued, because a completion never passes a
       posted request
   * - port credits
     - one P credit at the root port and one NP credit at the function,
       withheld outside UP, the NP credit also during a quiesce, the P
       credit from a clear ANSWERED or a DRAINED of die B until a flagged
       ANSWERED, and one ingress slot per die
   * - link credits
     - per die and host, cumulative limit, consumed and freed counters
       modulo 4, one egress ring shared by all classes, die B ring of 1
       or 2 entries (its partition changes at every re-initialization),
       die A ring of 1 entry
   * - link
     - per direction one sequenced item (TLP or CTRL) in flight, reliable
       and in order, plus one slot 0 update
   * - slot 0 updates
     - one slot 0 carrying the host 0 field (epoch and limit) and the
       host 1 field, which can be lost and can overtake the sequenced item
       sent before it, but never a later one
   * - host 1
     - posted writes from die A to die B while host 0 is not UP on both
       dies, one ring slot, counters kept relative to die B's freed count
       (they never reset), switched on by ``LIVE_TRAFFIC``
   * - control
     - quiesce started by software on either die or by an ANSWERED, the
       answer round (a read still in the ingress is not waited for and is
       reported late with a flagged ANSWERED), hot
       reset of host 0 on die A from UP or any quiesce state, the
       HOST_DOWN, HOST_DOWN_ACK and HOST_UP exchange. ``HOT_RESET`` set
       to false removes the hot reset

An update that a replay would deliver ahead of an earlier flit's payload
is modelled by the overtaking rule. An update never lags a later flit,
because slot 0 is applied from the first good copy of the flit that
carries it.

Every rule ends by bringing the state to a canonical form, which merges
states that behave alike and leaves every property as it is. A slot 0 update
sent before its receiver's last flip (ghost count below 0) can only be
ignored or fail the stale-update assertion, so its limit is undefined and
its count set to -1. While both dies have flipped equally often, only
differences of the host 0 credit counters matter, so each direction is
shifted until its consumed count is 0, and its limit, the far freed count
and the limits of its updates in flight shift with it. An assertion checks
that no update is then ahead of its receiver, and a counterexample trace
shows the counters after the shift. An egress ring keeps
its occupancy only, because no rule reads the class of a queued TLP. The
two epoch values could be a scalarset, but die B's partition follows its
epoch, so no two reachable states differ in the epoch alone and the
symmetry would merge none.

.. list-table:: Quiesce model properties
   :header-rows: 1

   * - property
     - kind
   * - no egress ring is written while full, for either host
     - assertion on every arrival
   * - with both dies in the same epoch, consumed less freed equals the
       ring occupancy plus the TLPs in flight, and available credits never
       exceed the free space
     - invariant
   * - no available credit count outside 0 to 2 (no negative or
       overflowing counter)
     - assertion on every applied update
   * - no update is applied unless it was sent in the receiver's current
       epoch (ghost count of flips carried by every update)
     - assertion on every applied update
   * - no partition or counter reset with TLPs in the ring
     - assertion at every epoch flip
   * - host 1 loses and duplicates nothing (its outstanding count equals
       its writes in flight and in the ring, and no write lands in a full
       ring)
     - invariant and assertion
   * - a quiesce repeats its DRAINED round at most three times
     - assertion
   * - while die A holds P credits and a read of die B is outstanding, die
       B has reported since the read was sent (and so will flag it) or its
       flagged ANSWERED is on the link
     - invariant
   * - from every state, host 0 can return to UP on both dies with both
       dies re-initialized equally often, and every read can complete
     - liveness

The repeat bound follows from the port credits. While a quiesce runs the
function gets no new NP credit and the root port a P credit only in the
answer round or after a flagged ANSWERED, so the only TLPs that can set a
STOPPED flag are the root port's writes on those credits, the answer to a
read issued before the quiesce and the stray completion. A read gets exactly
one completion by construction, because its tracker entry is freed by the
first (answer or Completer Abort) and any later one takes the stray path.

In the runs with hot resets the liveness properties cannot show a quiesce
that waits for an answer the root port keeps behind a write without
credit, because a hot reset of host 0 is always possible and ends that
wait. The P credit invariant states the condition there. With the P credit
held for the whole quiesce it fails on a trace of 6 rules, in which the
function reads, die B grants the read on a credit update, and die A
quiesces and holds its P credit. The run without hot resets shows the same
wait by liveness.

Each liveness property was shown to fail in each run by a fault planted in
a copy of the model. A copy also drops the covers that its fault makes
unreachable and the P credit invariant where that fails first, because the
liveness check is made only after an otherwise clean search. The old
protocol has no answer round (ANSWERED is sent without waiting for reads
and never flagged) and holds the P credit for the whole quiesce. With hot
resets it passes both liveness properties, so the runs with hot resets
were given the two hot reset faults below instead.

.. list-table:: Liveness properties against planted faults
   :header-rows: 1

   * - run
     - planted fault
     - property violated
     - states
     - run time
     - trace
   * - without hot resets
     - old protocol
     - both
     - 310,832
     - 29 s
     - 43 rules, ending in a second quiesce with the function's read in
       die A's ring behind the queued write and die B's DRAINED waiting
       for the read
   * - host 0 only
     - old protocol
     - none
     - 341,951
     - 30 s
     - none
   * - host 0 only
     - die B keeps a queued completion on HOST_DOWN
     - return to UP
     - 420,655
     - 30 s
     - 85 rules, ending with HOST_DOWN on its way to die B, which holds a
       completion and has no link credit for it
   * - host 0 only
     - die B frees no tracker entry on HOST_DOWN (no Completer Abort)
     - every read completes
     - 447,667
     - 43 s
     - 32 rules, ending after a hot reset that dropped the read in die A's
       ring
   * - host 1 live
     - die B keeps a queued completion on HOST_DOWN
     - return to UP
     - 1,823,810
     - 126 s
     - 56 rules, as in host 0 only
   * - host 1 live
     - die B frees no tracker entry on HOST_DOWN
     - every read completes
     - 1,939,187
     - 182 s
     - 34 rules, as in host 0 only

The deadlock check cannot fail in any run, because a die can always send
or receive a credit update. Progress is shown by the liveness properties
only.

Host 1 has at most one write outstanding, so it cannot be reordered. The
run with host 1 live checks the liveness properties of host 0. Host 1 has
no liveness property of its own, and its writes are checked only for loss,
duplication and overrun.

The following decisions were taken for the model and are part of the
specification:

* Die B enters quiesce on its own software request or on the first ANSWERED
  it receives.
* A die sends ANSWERED once no read of its own is outstanding, without
  waiting for its ingress or ring, and enters the DRAINED round after
  sending and receiving it. Die A holds its P credit from die B's clear
  ANSWERED or DRAINED until a flagged ANSWERED. Die B sends a flagged
  ANSWERED when a read is outstanding after its last clear ANSWERED or
  DRAINED.
* After re-initialization the host returns to UP, and P and NP port
  credits are released again. A flagged ANSWERED releases the P credit at
  once.
* A die sends STOPPED only once it has received the far DRAINED and its
  own egress ring for the host is empty. Both dies then decide as soon as
  STOPPED has passed both ways: if both flags are clear they flip the
  epoch, reset the link counters, apply the partition and grant the held
  TLPs, otherwise they drain again.
* A HOST_DOWN received during a quiesce ends the quiesce. ANSWERED, DRAINED
  and STOPPED received by die A after it sent HOST_DOWN are dropped.
* On HOST_DOWN, die B drops every TLP queued for the host, completions
  included.
* Die B completes its outstanding reads with Completer Abort, and its
  egress ring for the host drains to the function under the same drain
  timer. What is left when the timer ends is discarded and counted. Far
  hot reset rises, and HOST_DOWN_ACK is sent, only when both are empty.
* HOST_DOWN_ACK carries die B's new epoch, and die A takes that value
  instead of flipping its own.
* From sending HOST_DOWN until HOST_DOWN_ACK arrives, die A neither sends
  nor applies credit updates for the host.

Each slot 0 update field is applied or ignored on its own epoch, so the
host 1 field of a slot 0 is applied even when its host 0 field is ignored.

The model was cut to run in under five minutes. It leaves out: the class
split of link credits and rings (one counter and one ring per host and
die), more than one outstanding read, reads started during a quiesce,
reads from the root port (and so die A's tracker entries freed by
HOST_DOWN_ACK and its flagged ANSWERED), writes from the function (and so
die B's P credit hold), a function-side hot reset, core resets and the fresh-link
epoch reset, replay, data payloads, more than one sequenced item in flight
per direction, and host 1 traffic while host 0 is UP on both dies. A stray
completion is sent only in the DRAINED round of a quiesce, at most once per
quiesce. The run without hot resets also leaves out the HOST_DOWN,
HOST_DOWN_ACK and HOST_UP exchange, and with it die B's Completer Aborts
and drain timer.

Counterexamples
---------------

The counterexamples below were found in this order, each against the plan
with the fixes of the rows above it applied, and each forced the decision
named with it. Each is a directed test at the top level.

.. list-table:: Counterexamples
   :header-rows: 1

   * - test
     - stimulus
     - expected
     - seen before the fix
     - fix
   * - hot reset with a write in the far ring
     - Host 0 on die A writes once. The function on die B withholds its
       posted credits so the write stays in die B's egress ring. Host 0 on
       die A then enters hot reset.
     - Die B empties its ring (to the function or by discard) before far
       hot reset and HOST_DOWN_ACK, and then advertises exactly its new
       ring.
     - Die B resets its partition and counters with the write still in
       the ring, so it advertises one entry more than it has free.
     - egress ring drained under the Completer Abort drain timer
   * - second quiesce while the far die waits
     - Both dies quiesce host 0. A write that die A granted before its
       DRAINED lands in die B's ring after die B's DRAINED, and the
       function is slow to take it. STOPPED passes both ways with clear
       flags. Die A re-initializes at once and its software starts a
       second quiesce.
     - Die B finishes the first re-initialization and takes the second
       DRAINED as the start of the next quiesce.
     - Die B, still waiting for its ring to empty, receives a DRAINED in
       a state that does not expect one.
     - STOPPED only with an empty ring, and an immediate decision
   * - hot reset after one die re-initialized
     - Both dies quiesce host 0 with no traffic. Die A sends STOPPED. Die B
       receives it, sends its own STOPPED and flips its epoch. Host 0 on
       die A enters hot reset before die B's STOPPED arrives.
     - Both dies hold the same epoch after the rejoin and credits flow.
     - Die B flips again after HOST_DOWN_ACK while die A flips once, so
       the epochs differ, every update is ignored and host 0 never gets
       credits again.
     - HOST_DOWN_ACK carries the epoch, which die A takes
   * - update sent during hot reset
     - As above, with die A sending a host 0 credit update after its
       HOST_DOWN.
     - Die B ignores the update.
     - The update reaches die B after its second flip, carries the same
       epoch bit and is applied, giving die B die A's pre-reset limit.
     - die A silent and deaf for the host until HOST_DOWN_ACK
   * - completion queued at HOST_DOWN
     - During a quiesce the function's read takes die B's only link credit
       to die A and a stray completion queues behind it. Host 0 on die A
       enters hot reset before die A's host answers the read.
     - Die B sends HOST_DOWN_ACK and the host rejoins.
     - Die B holds the completion for HOST_DOWN_ACK but has no credit for
       it, and die A returns none while it waits for the acknowledgement,
       so the hot reset never completes.
     - die B drops queued completions too
   * - read answered behind a held write
     - The function on die B reads and both dies quiesce host 0. Die A's
       root port has spent its P credit and queues another write before it
       answers the read.
     - The write and the answer leave and the quiesce finishes.
     - Die A holds its P credit for the whole quiesce, the answer waits
       behind the write and die B's DRAINED waits for the read, until a hot
       reset.
     - answer round, P credit held only from die B's report

The link TX pipeline (slot 0 build against the replay buffer accesses) has
no cycle-level model.

Status against the RTL
----------------------

The replay decisions above are implemented by ``lbn_link_tx`` and
``lbn_link_rx``. Of the quiesce and hot-reset decisions, ``lbn_host_state``
implements the STOPPED exchange, the drain before far hot reset, the epoch
carried in DOWN_ACK (bit 5 of the CTRL payload, taken by the receiver) and the
silence of credit updates between HOST_DOWN and DOWN_ACK. The silence is
driven by ``credit_mute`` and applied by ``lbn_credit_mgr``, which sends the
host's channels invalid and holds its far credits at 0 until the
re-initialization that follows DOWN_ACK. The drop of queued completions on
HOST_DOWN belongs to the ingress store and is not part of the control-plane
changes. The answer round and the P credit hold are implemented by
``lbn_host_state`` (ANSWERED, ``stop_posted_credits``) and applied by
``lbn_ingress``.

.. list-table:: Counterexamples as directed tests
   :header-rows: 1

   * - counterexample
     - unit test
   * - hot reset after one die re-initialized
     - ``lbn_host_state_tb`` (reset after reinit), checked for equal epochs
       and traffic after the rejoin; ``lbn_credit_mgr_tb`` (update during hot
       reset), the rejoin at the fresh partition
   * - update sent during hot reset
     - ``lbn_credit_mgr_tb`` (update during hot reset), checked for no update
       of the muted host and no credit applied on either die;
       ``lbn_host_state_tb`` monitor of ``credit_mute`` in every test
   * - read answered behind a held write
     - ``lbn_host_state_tb`` (owed completions and late read, with a
       controller model whose completions never pass a queued write)

Both tests were also run against a copy of the RTL without the fix. The host
state test fails on its epoch check when each die flips its own epoch at
DOWN_ACK, and the credit manager test fails when the mute is removed from
either the sending or the applying of updates. The second counterexample (second quiesce while the far die waits) is the
back-to-back quiesce of ``lbn_host_state_tb``, in which die 1 must keep the
QUIESCE and ANSWERED that arrive while it waits for its egress. The third
and fourth (hot reset with a write in the far ring, completion queued at
HOST_DOWN) are not directed unit tests. The first five are top-level tests
(``model_*``). The RTL was not
checked against the model state by state, and the model leaves out the
quiesce that ends on quarantined tracker entries.
