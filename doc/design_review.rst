Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and again later from the same material. Each row is
a case that broke the plan, the fix now in the design, and the test or run that
covers it. A test named as not yet written does not exist in the repository.
Rows L1 to L8 come from reviews of later changes to the specification (the
far-host flush, the deframer's cut abort and its host-loss timing), and rows L9
to L14 from the review of the tracker's four-lane timeout scan, each made by a
reviewer who had only the specification and the change.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A write ends in slot 5, a MGMT request takes slot 6 and another host's
       prefix slot 7. The receiver decodes one prefix per beat and loses a
       segment of a flit the link has already accepted.
     - high
     - A beat holds at most one prefix of any kind. The packer pads the rest of
       the beat before a segment that would break the rule.
     - packer unit test and its bound assertion; top-level test
       ``mgmt_ctrl_mix``
   * - R2
     - Every NP reserves a completion header entry, and a 256-entry egress
       header store capped a host near 224 outstanding NPs against 512.
     - high
     - Egress header store of 640 entries per host with a completion ring of
       544 entries by default.
     - top-level test ``np_2048`` (512 NPs outstanding on each of four hosts)
   * - R3
     - A tag built from a generation bit and a 9-bit index produces
       Tag[9:8] = 00b, which 10-bit tags forbid.
     - medium
     - Tag is 256 plus the entry index. Reuse safety comes from the quarantine
       of R5.
     - host model checks every received NP tag; reference model checks the
       restored tag
   * - R4
     - Releasing only the space completions use leaks the rest of a
       reservation, and releasing it twice lets later completions overwrite
       queued data.
     - high
     - Each tracker entry keeps its reservation less what arrived completions
       occupy. Completions release their own space on drain, and the remainder
       is released once.
     - tracker and arbiter unit tests (counters back to zero when idle);
       credit manager bound assertion (reservation never above the ring)
   * - R5
     - With one generation bit a late completion can match the second reuse of
       its entry and deliver another request's data.
     - high
     - An entry that expired after it was sent stays out of the free list
       until all its bytes have arrived and been dropped, or its far host or
       the link is reset.
     - tracker unit test (late completions against reused entries)
   * - R6
     - A timer started at grant never runs for an NP stuck behind credits or
       an earlier write, so a silent far function hangs it forever.
     - high
     - The entry, timestamp and tag are taken when the NP is written into the
       ingress store. An NP that expires while queued is discarded at the
       head and never sent.
     - tracker unit test; top-level test ``cpl_timeout`` (silent far function,
       every read answered by one Completer Abort inside its window)
   * - R7
     - One-sided quiesce lets the far die refill the rings and lets a TLP in
       flight land under a changed partition.
     - high
     - Two-sided exchange of DRAINED and STOPPED messages, both dies withhold P
       and NP credits, partitions change only after the exchange.
     - Rumur quiesce model (``make model``); host state unit test; top-level tests
       ``quiesce_partition``, ``quiesce_cross_drained`` and ``quiesce_cross_count``
   * - R8
     - Late or stray completions dropped at the requester never returned
       their credits, and 18 of them stopped a host's completions.
     - high
     - Every TLP dropped after crossing the link returns its credits as if
       written and drained.
     - top-level test ``stray_cpl``
   * - R9
     - The far die raised hot reset before its Completer Aborts reached the
       port, so the rejoin deadlocked or a request went unanswered.
     - high
     - The far die stops ingress, completes its entries with Completer Abort,
       drains them within a programmable time, then raises hot reset and sends
       the acknowledgement.
     - host state unit test (20 outstanding reads); top-level test
       ``hot_reset``, which fails today and is listed as a known issue
   * - R10
     - The latency budget left out the receive CRC wait and the tracker
       lookup, and covered only short TLPs.
     - high
     - CRC folded in the receive word domain and published with the flit.
       Budget 43.2 cycles for requests and 45.2 for completions.
     - ``make perf`` latency over every TLP type and size; sizes over 48
       cycles are listed as known issues
   * - R11
     - 24-flit FIFOs add 168 ns to the ACK and credit loops and cap throughput
       near 177 Gb/s.
     - medium
     - Three-flit FIFOs. TX FIFO depth adds to the ACK, NAK and credit loops.
     - ``make perf`` throughput at a 200 ns round trip
   * - S1
     - Both trackers full, each controller sends one more read within its NP
       credits, each die holds that header at its port and the P and Cpl TLPs
       behind it, and the two dies deadlock.
     - high
     - An NP header credit is released, initial credits included, only when a
       tracker entry and a completion header entry are set aside for it, so an
       accepted NP never waits at the port.
     - ingress unit test (promise rule); ingress bound assertion; top-level
       test ``np_2048``
   * - S2
     - A posted write sent with credits released before quiesce crosses the
       DRAINED messages, and the far die advertises one entry more than its
       ring.
     - high
     - After DRAINED both ways, each die sends STOPPED with a flag for any
       grant since its DRAINED and holds the host. Re-initialization happens
       only when both flags are clear, otherwise the drain repeats.
     - Rumur quiesce model (``make model``); host state unit test; top-level
       test ``quiesce_cross_count`` (six writes on credits from before the
       quiesce cross the far DRAINED, the STOPPED is flagged and the drain
       repeats)
   * - S3
     - A credit update in slot 0 is lost or arrives before the epoch flip, and
       nothing sends the unchanged limits again, so the host stops for good.
     - high
     - Every channel's current limits are repeated in rotation within the
       credit refresh interval, and NOP flits carry them on an idle link.
     - arbiter and credit manager unit test (rotation period); Rumur quiesce
       model (``make model``)
   * - S4
     - A core reset on one die returns its epochs to 0 while the other die
       keeps 1, so after re-initialization the epochs never match again.
     - high
     - A fresh link layer sets every host's epoch to 0 on both dies before any
       credit update is sent or accepted.
     - credit manager unit test (link reset clears epochs); top-level tests
       ``reset_core`` and ``core_reset_after_hot_reset``
   * - S5
     - Requests that are never answered quarantine tracker entries until the
       host has none left, after which every NP is held at the port without a
       timer.
     - medium
     - When a host's quarantined entries reach a programmable limit, the far
       host is declared lost and the host-down exchange frees them.
     - host state unit test (expired-limit host loss); tracker unit test
   * - S6
     - A timeout is taken only when the scan finds room in the operation
       queue, and a full queue repeats the visit one scan period later. With
       every entry of a host expiring in one period while the egress holds
       aborts back, timeouts land periods late and completions still match.
     - high
     - The scan decides the timeout in the entry's flags at the visit, with
       no queue room needed, and a lookup meeting the decision is late. The
       abort follows through the queue, and a late completion that comes
       first keeps the abort's byte count (state LATE_OWED). Four scan lanes
       visit every entry every 128 cycles, and each host's decision queue
       holds an operation of every entry, so an abort never waits for a later
       visit and at least three quarters of a scan period are left for it to
       reach the port (rows L9 to L14 give the limits).
     - tracker unit test (all 2,048 entries timing out in one period with
       the aborts held back and with the port open, every timeout checked
       against its window, a completion in the timeout's own cycle); formal
       job ``trk_exactly_once``

Cut-through change
------------------

The cut-through data path (architecture, "Cut-through forwarding") was
reviewed before its RTL from the specification and the change alone. The
sending and receiving sides of its RTL are built. The top-level tests named
below exist. Their runs are recorded in the verification document. Other
tests are not yet written where stated.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A read's timeout fires while its 512-byte completion is half delivered
       at the port. The Completer Abort is queued, the completion then
       finishes good, and the requester gets two completions, the second
       possibly on a reused tag.
     - high
     - A completion in progress on the port when its entry expires is ended
       with discontinue, and the Completer Abort follows it.
     - top-level test ``cut_cpl_timeout_partial``
   * - C2
     - A stall timer nullifies a posted write whose controller only paused,
       so the write is lost and a read stamped behind it returns stale data.
       A longer timer would hold the packer's one open slot and push the
       other hosts back to store-and-forward latency.
     - high
     - A pause never ends a TLP. Nullify only on discontinue, host down or
       hot reset, far host lost, or a data count that disagrees with the
       Length. Each host has its own open TLP.
     - top-level test ``cut_pause_long``
   * - C3
     - A nullified completion counted as not received keeps its entry in
       quarantine for bytes that never come, which in time declares a healthy
       far host lost. In a split read it also gives a second terminating
       completion.
     - high
     - A nullified completion ends its request at once with a Completer
       Abort, its bytes come off what the entry waits for, and later
       completions of the request are dropped as late.
     - top-level tests ``cut_cpl_nullify`` (single completion) and
       ``cut_cpl_nullify_split`` (fourth of eight completions)
   * - C4
     - The receiving host hot-resets with a TLP half delivered at its port.
       The sending die acknowledges without ending its open TLP, the nullify
       arrives after the host is down and is dropped, and the host's egress
       hangs for good.
     - high
     - A local host down abandons the TLP in progress on its port at once,
       far host lost nullifies the host's open TLP at once, the drain waits
       for no open TLP, and a nullify marker is handled in any host state.
     - top-level tests ``cut_hot_reset_receiver`` and
       ``cut_hot_reset_sender``
   * - C5
     - With the arbiter pipelined so one ring can be granted on consecutive
       cycles, two grants pass the same stale credit check and 32 slots go
       into 20 at the far ring.
     - high
     - Grants still in flight count against the credit and completion-space
       checks of the next grant.
     - arbiter unit test with one ring at its last credits and back-to-back
       small TLPs; bound assertion that credits and reservations never go
       below zero

A second review of the change, by a reviewer who had only the specification
and the change, found the faults below. The change was fixed as stated before
any of its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - A 512-byte write is granted after its first beat and then
       discontinued after its third. Only the slots the packer read return
       their credits, so 28 data credits are lost each time and after nine
       such writes the host has no room for another.
     - high
     - A nullify frees the TLP's unread slots and returns every data credit
       of its Length not yet released, with its header credit.
     - top-level test ``cut_discontinue`` (12 writes of 512 bytes, ingress
       credits checked when idle); ingress unit test (TLPs popped before their
       end, then discontinued or miscounted, with every credit checked back at
       each phase end)
   * - X2
     - A 512-byte write is granted with 2 slots and a 64-byte write of the
       same ring is packed before its continuation. One beat then writes
       far ring slots 35 and 3, which sit in the same bank of the egress data
       store, and the deframer cannot stall.
     - high
     - No later TLP of a ring is granted while the ring has an open TLP, so
       segments of one ring arrive in allocation order.
     - arbiter unit test (no grant of a ring behind its open TLP), packer
       bound assertion ``a_ring_in_order`` on the segment stream and deframer
       bound assertion ``a_one_bank_per_beat`` (the slots a host writes in one
       beat sit at consecutive positions of one ring)
   * - X3
     - A completion is offered on the far port after a paused write whose
       data is still missing. Its entry expires, but its discontinue beat
       must wait behind the write's data, so the Completer Abort comes long
       after timeout plus one scan period.
     - high
     - A header is offered only when every earlier TLP of its port has all
       its data in the egress store or has ended. Local completions without
       data are exempt.
     - top-level test ``cut_cpl_behind_paused`` (four requests answered
       behind a paused write, each ending with one Completer Abort by its
       deadline)
   * - X4
     - A controller that forwards cut-through discontinues a completion after
       a link error of its own and sends it again. The requester gets a
       Completer Abort for a read whose data was delivered in full, and the
       resent completions count as late.
     - medium
     - No change to the completion rule. A controller never sends a TLP
       again after discontinuing it, which the host port rules now state, so
       a nullified completion ends its request at once.
     - none; the controller model never resends a discontinued TLP
   * - X5
     - A write granted incomplete on an idle link waits for its continuation
       while three other hosts keep a complete head ready every cycle. The
       starvation bound covers complete heads only, so the continuation and
       every later data TLP of the host on the far port wait indefinitely.
     - medium
     - A pending continuation goes ahead of new grants once three of its
       data slots, or its last one, are in the store. Continuation prefixes
       and their padding are charged to the host's DRR deficit.
     - packer unit test (a 512-byte write paused for 3,500 cycles while three
       hosts send at full rate, and continuation and padding charges checked
       against the stream); arbiter unit test of the charged share;
       top-level test ``cut_pause_long`` (a 512-byte write paused for 12,000
       cycles while three hosts write at full rate)
   * - X6
     - An open completion is dropped at the far die after its header was
       taken. Freeing its space while its continuation data still arrives
       lets that data overwrite later completions after the ring wraps, and
       returning credits for it as well lets the sender run 30 slots ahead.
     - high
     - At the drop the whole allocation is freed and its credits are
       returned once. The deframer discards the rest of the TLP without
       writing it or returning credits, and the tracker entry stays out of
       the free list until the end or nullify segment arrives.
     - top-level test ``cut_cpl_timeout_partial``; deframer unit test not
       yet written
   * - X7
     - An atomic operation arrives with discontinue on its only beat. Either
       it executes and then executes again when resent, or it is dropped
       with its tracker entry and completion header still reserved.
     - medium
     - Such an NP is dropped before tracker allocation, with no completion
       and no counter, and its credits are returned.
     - top-level test ``cut_discontinue`` (FetchAdd and CAS discontinued on
       their only beat); ingress unit test (discontinued NPs in random traffic
       take no tracker entry, get no UR and return their credits and promise)
   * - X8
     - A core reset on one die while the other has a TLP open makes the
       other die send a nullify on the fresh link, which the reset die counts
       as a protocol error for a legal sequence.
     - low
     - A link reset closes every open TLP without a nullify, and a nullify
       for a host with no open TLP is dropped without counting.
     - top-level tests ``cut_core_reset_sender`` and
       ``cut_core_reset_receiver``
   * - L1
     - A far host is lost while an MRdLk's Unsupported Request completion
       still waits in the ingress completion queue. A flush that clears the
       queue leaves the request with no completion and its NP header promise
       never given back.
     - high
     - The flush keeps queued local completions. They are discarded only
       while ``hs_ctrl.egr_flush`` is high or the local link is down, when
       the egress would drop them anyway.
     - ingress flush unit test (two URs queued, a malformed request and a
       read cut off); top-level test ``np_far_flush``
   * - L2
     - An IOWr whose data beat is owed is cut off by a far-host flush. The
       recovery after the flush drops its NP header promise, and its
       Completer Abort drops it again on entering the egress, so one NP
       header credit leaves without a tracker entry or completion header
       behind it.
     - high
     - The recovery covers data credits and P and Cpl header credits only.
       An NP keeps its promise until its completion enters the egress or is
       discarded, and gives it back at once when it gets no completion.
     - ingress bound assertions ``a_promise_count`` and
       ``a_promise_backed``; ingress flush unit test (FetchAdds waiting for
       their beats, discontinued or not, across the flush); top-level test
       ``farnp_data_owed``
   * - L3
     - A read that fails the firewall is in the write stage when a far-host
       flush cuts it off, before its UR is queued. The check table asks for a
       counted and logged UR, the flush rule for an uncounted Completer
       Abort.
     - medium
     - An NP is counted and logged when its UR is queued. One that a flush
       cuts off before that gets the Completer Abort instead, is not counted
       and is not logged. The interface, register reference and reference
       model state the exception.
     - ingress flush unit test (a malformed request cut off behind two
       queued URs); scoreboard rule for the abort in place of a UR; top-level
       test ``farnp_malformed``
   * - L4
     - The last continuation segment of a completion that its tracker cuts
       runs from one beat into the next, and the next completion of the host
       follows it in the second beat. The abort of the cut waits for the
       write of the first beat and then for the commit of the following
       completion, so it would end that completion instead.
     - medium
     - The sequence cannot end the wrong completion, and the RTL is
       unchanged. A cut stops the writes of its completion in the cycle it
       arrives, and a beat that carries a segment of that completion holds
       nothing else of the host, so the abort leaves at the latest with the
       completion's next segment. The tracker applies an end before a
       timeout of the same cycle, so a cut arrives at the latest while the
       ending beat is in stage 1, before the next completion can be
       committed. The deframer checker asserts both rules
       (``a_cut_abort_by_segment``, ``a_cut_not_after_end``).
     - receive unit test (``cut_straddle_phase``, the sequence with the cut
       in every cycle the tracker can send it). With the cut one cycle
       later, which the tracker cannot send, the checker reports
       ``a_cut_abort_first`` and the cut completion reaches the port with
       stale data.
   * - L5
     - The results text of the cut-through tests still listed
       ``cut_cpl_behind_paused`` as failing with LATE_CPL_COUNT at 5 for four
       completions, while its corrected bound passes a reading of 5 for the
       five completions that seed sends.
     - low
     - The results text states the five completions and the pass.
     - top-level test ``cut_cpl_behind_paused`` (LATE_CPL_COUNT between 4 and
       the completions the controller model sends)
   * - L6
     - A write follows a far HOST_UP in the next beat. Judging the host in
       stage 0 would drop it if ``hs_ctrl.up_armed`` only reflected the
       HOST_UP once the host state manager takes it, three cycles later.
     - medium
     - ``hs_ctrl.up_armed`` is high from the moment this die has sent its own
       HOST_UP while the host waits in DOWN, so it already holds when the far
       HOST_UP is decoded. The unit specification states it.
     - receive unit test (TLPs right behind HOST_UP reach the port); top-level
       test ``model_cpl_at_host_down``
   * - L7
     - A whole last completion is decoded in the cycle the far host is lost.
       If its lookup were still issued the tracker would free the entry as a
       match while the deframer drops the completion, and the request would
       get nothing.
     - high
     - ``hs_ctrl.up`` falls in the cycle ``hs_ctrl.far_lost`` rises, and the
       deframer looks a completion up only while its host is up at the
       prefix, so no lookup follows the edge and the sweep aborts the entry.
       The tracker's event table states it.
     - top-level test ``cpl_at_far_loss`` (16 hot resets into a stream of
       completions); no unit case decodes a whole completion in the edge
       cycle
   * - L8
     - The tracker's far-loss row said that end and nullify are ignored from
       the edge and also that one in stage 1 in the edge cycle counts.
     - low
     - An end or nullify in stage 1 in the edge cycle or earlier counts, and
       later ones are ignored.
     - tracker unit test (far-loss edge in the cycle an open completion's
       lookup or end is in stage 1, last and not last); receive unit test (far host lost 0 to 3 cycles after
       the last beat of an open completion)
   * - L9
     - Scan operations that send no abort (entries that ended, sweeps of
       expired or quarantined entries) share the ordered queue with the
       aborts. A request decided last behind 127 timeouts and 63 ended
       entries of its host has its abort queued at 512 x T + 320 with no
       held cycle, past the tracker's target of 512 x T + 288.
     - high
     - Operations that send no abort go to a side queue of 128 words per
       host, served only when the abort queue has nothing to offer.
     - tracker checker ``a_abort_deadline`` in every tracker unit run; no
       unit case mixes ended entries into a timeout backlog
   * - L10
     - Three ended entries at one offset in lanes 0 to 2 are served before a
       timeout in lane 3 of the same cycle, so an abort with none owed before
       it leaves 5 cycles after its timeout against the 4 the specification
       gives.
     - medium
     - As L9, the ended entries go to the side queue.
     - tracker checker ``a_abort_deadline``; no unit case builds the pattern
   * - L11
     - The planned deadline case (lane-interleaved allocation) builds almost
       no backlog. 255 timeouts of one host sharing a timestamp with a
       64-cycle hold queue the last abort about 512 x T + 321 cycles after
       its allocation, which the unstretched target cannot meet.
     - medium
     - Fixed later by the bucket order (Tracker deadline change). The
       tracker checker still stretches its target by the host's held cycles.
     - ``lbn_cpl_tracker_deadline_tb`` (shared timestamp, 64-cycle hold, no
       allowance)
   * - L12
     - A host that receives a dropped completion in nearly every beat holds
       its aborts behind the lookups, and with 40 timeouts the last abort is
       queued at 512 x T + 627 while the port is idle. The two-lane tracker
       did the same.
     - medium
     - Not fixed. Listed as a known limit, the specification unchanged.
     - no test
   * - L13
     - Clearing TEST_CTRL.TRK_TEST_TIME with a request outstanding leaves it
       a timestamp up to 63 units ahead of the counter, and its age of -63
       reads as 1,048,513 in 20 bits, so it times out about 10 ms early.
     - low
     - An age with bit 19 set is never due. The specification already asks
       that the bit be changed only with no request outstanding.
     - no test
   * - L14
     - A far-host loss sweeps 511 quarantined entries of a host, which send
       no abort, ahead of a live request's abort, which is then queued 513
       cycles after the loss against a bound of 512.
     - medium
     - As L9, sweeps of quarantined and expired entries go to the side
       queue, and only sweeps of live entries stay in the ordered queue.
     - tracker unit test far-loss cases and checker ``a_end_bound``; no case
       quarantines 511 entries before a loss

Software retrain change
-----------------------

The announcement of a software retrain by the flit retrain bit, and the
FAR_RETRAIN_COUNT register (link training, "Retrain"), were reviewed before
their RTL from the specification and the change alone.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The far die kept the retrain bit of its last good flit through a
       retrain. After a request that the far die took, both dies go down with
       that bit set. A second request made as soon as the link is back puts the
       bit in the requester's first flit, the far die sees no rising bit, and
       it joins only from the training words, so FAR_RETRAIN_COUNT does not
       move.
     - medium
     - The receiver clears the kept bit in every cycle in which its link is
       down and takes requests only while its link is up. A sender that holds
       the bit across a retrain now retrains once per link period, which a
       conforming sender never does because its request closes when it leaves
       the link.
     - ``lbn_link_tx_tb`` (request at once after a retrain in which the far
       die's last good flit carried the bit, and the held-bit phase, one
       request per link period); ``retrain_far_bit``
   * - T2
     - A LINK_CTRL.RETRAIN write and another retrain trigger in the same
       cycle. The change opened the request from LINK_UP at the write, so the
       request could open after the link had gone down and leave in the first
       flit of the next link, retraining both dies a second time.
     - low
     - A request is opened only when the link is up in the cycle the register
       pulse reaches the link TX, and an open request is cleared in every
       cycle in which the link is down. The RTL already behaved so, and the
       specification now says it.
     - link TX checker (``a_retrain_leave_with_bit``); no test writes the
       register in the cycle of another trigger
   * - T3
     - A LINK_CTRL.RETRAIN write in the last cycle of training reads
       LINK_UP as 0, but its request reaches the link TX in the first cycle
       of the link and opens, so both dies retrain again right after
       bring-up.
     - low
     - Not changed in the RTL. The link training rules state that the link
       state at the link TX decides and that a write in the last cycle of
       training opens a request.
     - no test writes the register in that cycle

Registered grant loop
---------------------

The change that registers the arbiter's pop and reads the eligibility of every
ring's head and next entry one cycle ahead of the decision was reviewed before
its RTL from the specification and the change alone.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A cut-through write granted while open is popped one cycle after the
       decision, and the packer builds its first segment in that cycle. The
       review held that ``rd_open_written`` would still describe the open
       entry popped before, so the segment would carry slots never written.
     - high
     - Not changed. ``rd_open_written`` is the written count of the open
       entry itself, loaded at its open commit and advanced by its writes,
       and never follows a pop. Only the two flags followed the pop, and in
       the cycle of an open pop the store now shows writing high and
       nullified low.
     - store checker ``a_open_pop_writing``; top-level tests
       ``cut_last_credits`` and ``perf_cut``
   * - G2
     - With the expired bit read only one cycle ahead, an NP whose entry
       the tracker moves to EXPIRED in the cycle before the decision is
       granted as a send. The tracker ignores a grant of an EXPIRED entry,
       so the entry and its completion reservation leak.
     - high
     - The arbiter keeps a copy of every expired bit from the previous
       cycle. When an entry of a host turned expired since the checks, no
       NP of that host is sent in the decision cycle. The window is one
       cycle again, as before the change.
     - arbiter checker ``a_np_sent_live`` (bit clear in the checks and in
       the decision cycle); arbiter unit test with NPs that expire while
       queued, most at the head

Drain abandon change
--------------------

The abandon of requests whose data beat is still owed at the far drain timer
(control plane, "Host down", and host ingress, "Credits to the controller")
was reviewed before its RTL from the specification and the change alone. Its
top-level tests are written from the specification and are listed in the
verification notes (Far-host loss tests).

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - A FetchAdd abandoned at the drain timer has its Completer Abort
       queued. Its controller then sends the owed beat with discontinue,
       treats the tag as free and presents an MRd with the same tag, which
       waits at the port until the host is up. The abort ends the MRd, or is
       seen as unexpected, and the MRd's real completion arrives later.
     - high
     - The abort at the timer stays, because an owed beat may never come. A
       discontinue on a beat taken from the second cycle after the timer is
       ignored and the beat counted as late. The host port rules now state
       that a controller which discontinues an NP after
       ``host_far_link_up`` fell must not reuse its tag before
       ``host_far_link_up`` rises again, and no abort of an abandoned NP can
       arrive after that rise.
     - ingress flush unit test (discontinued FetchAdd abandoned before its
       beat gets one abort, discontinued FetchAdd whose beat is taken in the
       abandon cycle gets none)
   * - A2
     - The header of a FetchAdd is taken in the cycle ``host_far_link_up``
       falls, its beat is owed and it is abandoned at the timer. The host
       port rule covered only an NP whose header was taken before the fall,
       so the controller could discontinue it and reuse its tag, and the
       abort would end the new request.
     - medium
     - The host port rule is stated by the discontinue. A controller that
       discontinues an NP while ``host_far_link_up`` is low does not reuse
       its tag before ``host_far_link_up`` rises again.
     - no test discontinues an NP taken in the cycle of the fall

Tracker deadline change
-----------------------

A change to the completion tracker was reviewed from the specification and the
change alone. It orders the Completer Aborts of a host by the 64-cycle half
pass in which their requests were allocated, in four abort queues per host,
and answers lookups that cannot match beside the pipeline. The bucket order is
built with the rule as amended after D1, and its case,
``lbn_cpl_tracker_deadline_tb``, passes. The lookup bypass is not built
because of D2, and its case, ``lbn_cpl_tracker_stray_tb``, fails and is listed
as a known failure.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Two requests of a host allocated one cycle apart, the first in the
       earlier half pass, time out in adjacent cycles in reverse order. The
       newer one's abort is taken first because nothing older is waiting,
       which a rule of oldest allocation first forbids.
     - low
     - The rule is stated as the choice that stage 0 makes among the
       operations waiting, and an operation already taken is never
       overtaken. The specification and the RTL follow that wording.
     - tracker checker ``a_abort_oldest_bucket`` (the abort taken is of the
       oldest waiting bucket) in every tracker unit run; no case builds the
       two-request pattern, and the top-level tests were not run on the
       change
   * - D2
     - Whether a lookup can match is read from the entry state through a
       512-to-1 multiplexer in the lookup cycle, and stage 0 uses it to choose
       the operation that addresses the entry RAMs. The path starts at the
       deframer and already misses 533 MHz in the full top.
     - medium
     - Not fixed. The verdict must come from a flop, which needs the deframer
       to present the tag one cycle ahead of its registered lookup. The
       lookup bypass waits for that interface and is not built.
     - no test, the bypass is not built; ``lbn_cpl_tracker_stray_tb`` fails
       on the tracker without it

Receive pipeline and host status timing
---------------------------------------

The change that registers the deframer's tracker operations, drives the
egress store from the deframer's output registers, takes the egress pick from
registered ordering state and registers ``host_link_up`` and
``host_hot_reset`` at the top was reviewed before its RTL from the
specification and the change alone. The reviewer found the faults below, and
the change was fixed as stated before its RTL was committed.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - ``host_link_up`` rises in cycle r. The ingress takes its initial
       credits and partition from the registered copy, so it still loads them
       in r and the outputs change in r+1, while a controller that samples them
       in r holds the credits of the partition before. With a smaller new P
       ring its writes overrun the ring.
     - medium
     - The interface now gives the ingress initial credits as changing only
       while the host is down and in the first cycle of ``host_link_up`` high,
       and has the controller sample them from the second cycle. All units
       keep one registered view of the host status.
     - top-level ``quiesce_partition``, ``model_ring_write_hot_reset`` and
       ``hot_reset`` (pass), whose host model samples the ingress credits in
       the second cycle of link-up
   * - P2
     - Read as written, the change cut an open posted write behind a far
       HOST_UP on the level of ``hs_ctrl.up`` in stage 1, before the host goes
       up on that message, and the write was lost.
     - medium
     - The loss test of an open TLP is that of before moved to stage 1: the
       far-lost pulse, or ``hs_ctrl.up`` low on a host that no HOST_UP note
       arms. Only the drop of a completion at its lookup uses the level of
       ``hs_ctrl.up`` alone.
     - ``lbn_rx_tb`` phases with TLPs right behind HOST_UP and with the
       host going down 1 to 5 cycles after it (pass)

Held link-down credits and ring minimums
----------------------------------------

Two changes were reviewed before their RTL from the specification and the
change alone. The first keeps the ingress credit reload and a closed port
after link-up while TLPs popped before the link-down are still in the store,
so their releases are not returned. The second has the registers refuse a
ring partition without header entries or with a data ring that is 0 or not a
multiple of 4. The faults that the changes fix and those the review found are
listed below. The change was fixed as stated before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - A popped 512-byte write is held by the packer while the die-to-die
       link retrains, across a down and up of its host. At link-up the
       controller gets the whole P ring (48/256) while the write still holds
       1/32 of it, and the write's later release is returned as well. A
       controller that fills its credits overruns the store and ends with
       49/288.
     - medium
     - The credit reload and a closed port are held after link-up until the
       store is empty, so the release is dropped and the controller holds
       exactly the ring when its first TLP enters. Advertising the ring less
       the held TLPs was rejected, because they can hold a whole class and an
       initial credit of 0 means infinite.
     - ``lbn_ingress_tb`` (link-ups with popped TLPs held), top-level
       ``credit_popped_held`` (not run)
   * - K2
     - ING_RING_NP is written with 16 headers and 0 slots. The ingress
       advertises 0 NP data credits, which the controller reads as infinite,
       and its first NP with data overruns the ring. HDR of 0 gives the same
       fault for header credits, and an egress ring with 0 slots stops its
       class for ever.
     - medium
     - A ring write whose merged value has HDR 0 or DATA below 4 is answered
       with PSLVERR and leaves the register unchanged, on the ingress and the
       egress rings.
     - ``lbn_regs_tb`` ring cases (pass), top-level ``credit_ring_refused``
       (not run)
   * - K3
     - EGR_RING_P is written with 64 headers and 258 slots. The egress store
       rounds the ring down to 256 slots while the credit manager advertises
       258, so the far die can send a write that wraps onto the oldest unread
       one.
     - medium
     - A ring write whose DATA is not a multiple of 4 is refused as well.
     - ``lbn_regs_tb`` ring cases (pass), top-level ``credit_ring_refused``
       (not run)
   * - K4
     - With MAX_PAYLOAD at 512 bytes, a P ring of 16 data slots is accepted.
       A 512-byte write can never be sent into it, and every TLP of the host
       behind it waits.
     - medium
     - Not checked by the registers, because MAX_PAYLOAD and the rings are
       written in either order and go active at different times, and the far
       die's value is not visible. The register reference states the rule
       for software.
     - no test, stated as a software rule
   * - K5
     - EGR_RING_CPL is set to 34 headers while the controller keeps its 32
       NP header credits. A read of two completions needs three free entries
       to be sent, so every such read of the host ends in a completion
       timeout. Later NP credits that fill the ring do the same at any size.
     - medium
     - Later NP header credits leave 65 entries free, enough for a 4 KB
       read, and a write of EGR_RING_CPL below 193 headers or 256 slots is
       refused, so the spare holds whatever ingress NP ring is in use after a
       quiesce. The rule needs no second register.
     - ``lbn_regs_tb`` Cpl ring minimum cases, ``lbn_credit_mgr_chk``
       ``a_read_spare``, top-level ``cpl_ring_smallest`` and
       ``cpl_ring_later_credits``
   * - K6
     - The hold would return the last release if ``st_ing_empty`` rose in the
       cycle of ``rd_release`` rather than in that of its report.
     - low
     - The store's flag comes from its registered occupancy and rises with
       the report, which the TLP store section now states, and the ingress
       checker asserts that no release is reported in the cycle after the
       hold ends (``a_hold_last_release``).
     - ``lbn_ingress_tb`` and ``lbn_ingress_flush_tb`` with the checker
       bound (pass), top-level ``credit_popped_held`` (not run)
   * - K7
     - The rule text said the wait happens only when the die-to-die link
       holds a popped TLP. A host link-down shorter than the packer's drain
       causes it too, and the registers text still said a committed
       partition is taken at the next rising ``host_link_up``.
     - low
     - The rule now applies whenever the store holds popped TLPs at link-up,
       and the registers text says the partition is taken while the link is
       next down with the store empty.
     - text only
   * - K8
     - ING_RING_P is written with 256 headers, read as truncating the 8-bit
       initial header credit to 0.
     - low
     - Not a fault: the P and Cpl initial header credit is clamped to 255. A
       ring larger than its store breaks the sum rule, which software keeps
       and the register reference states.
     - no test

Stray lookup change
-------------------

The lookup bypass of the tracker deadline change (row D2) was written again
with the verdict taken from a flop. Each entry keeps a flag that is set while
the entry can match a completion, the deframer presents the tag from its
parse stage a cycle before the registered lookup, and a lookup whose flag is
clear is answered beside the pipeline. It was reviewed from the specification
and the change alone. The change is not built, so ``lbn_cpl_tracker_stray_tb``
still fails and stays listed.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Entry 40 of host 0 is ENDED and the far die repeats a completion with
       its tag in every beat. The side operation that frees entry 40 clears
       the verdict of the lookup behind it because it names the same entry,
       that lookup then clears the verdict of the next one, and every stray
       of the flood takes a pipeline cycle, so the aborts starve as before.
     - medium
     - Limit the exclusions to the operations that can set the flag: an
       allocation in the cycle before, and a nullify or an expire in stage 1
       or selected by stage 0 in the cycle before. Add a unit case with a
       single-tag stray flood that starts with a side operation on the entry.
     - not built, no test yet
   * - S2
     - The announced tag is ready only after the deframer's slot position and
       prefix multiplexer settle, the path that already misses 533 MHz, and
       a 512-to-1 flag read, the range check and the exclusion compares
       follow it in the same cycle.
     - medium
     - Read the flag for the tag bits of every slot where a prefix can start,
       straight from the beat register, and select the verdict by slot
       position at the end. Synthesize the tracker and deframer with it
       before the change is accepted.
     - not built, no synthesis yet
   * - S3
     - A bypassed stray answered two cycles after its lookup and a late
       completion of the next cycle that takes the pipeline raise their
       events in the same cycle, and one host then has two headers for the
       last-dropped header register.
     - low
     - A bypassed lookup raises its stray event and writes the log in the
       cycle in which a pipeline lookup of the same request cycle would.
     - not built, text of the change
   * - S4
     - The grant assertion covers only the cycle after an allocation, the
       deadline checker would keep counting bypassed lookups as held cycles,
       strays that name a QUEUED entry still take the pipeline, and the
       flag's reset and clear at a local-down are not stated.
     - low
     - State the allocation cycle in the grant assertion, count only lookups
       that take the pipeline as held cycles, list QUEUED strays in the
       residual limit, and give the flag's reset and clear with the rule.
     - not built, text of the change

Second core-clock changes
-------------------------

The full-size run on the first core-clock sources left three groups of failing
paths in the core clock: the ingress partition apply behind the host
re-initialization flag, the arbiter's grant into the tracker hosts, and the
egress pick into the store's queue counters. Each change moves a decision
into a register, and each was reviewed from the specification and its change
note alone before the RTL was merged.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - The host link drops for one cycle with a new ingress partition
       committed and the store empty. The partition is chosen in the cycle
       the ingress sees the link down and the store applies it in the next
       one, which is already a link-up cycle, while the text said the store
       takes a partition only while the link is down.
     - low
     - Text only. The host ingress unit and the register reference say that
       the partition is chosen while the link is down and applied in the
       next cycle, which may be the first link-up cycle, and that no TLP can
       reach the store before it holds that partition.
     - ``lbn_ingress_chk`` (``a_apply_chosen``, ``a_apply_ring``),
       ``top_align_partition_1``
   * - M2
     - An NP is granted in the cycle the scan decides its timeout, or in the
       cycle after. The exactly-once proof assumed that a granted entry is
       never reported expired in the host's grant cycle, so it never
       explored a grant that meets a queued entry with its timeout decided.
     - medium
     - The tracker checker compares the grant at the pins with the expired
       bits of the cycle before. The proof assumes the bit clear two cycles
       before the host's grant, the arbiter's decision cycle, and allows it
       set in the grant cycle only for a queued entry with its timeout
       decided.
     - ``lbn_cpl_tracker_tb`` (``pop_at_timeout``), ``make formal`` cover
       of that grant (tasks cover, window and once run on these sources)
   * - M3
     - A grant reaches the tracker pins in the cycle before a link reset.
       Registered, it would be applied after the reset had cleared the
       host's reservation totals, so the next local down would release
       space the credit manager no longer holds.
     - medium
     - The grant register is not loaded in a link-reset cycle, as the
       credit manager drops a grant of that cycle. The entry stays queued
       and the link-reset sweep ends it with one Completer Abort.
     - ``lbn_cpl_tracker_tb`` (grants in the cycle before and in the cycle
       of a link reset, then a local down), ``top_align_np_grant_1``
   * - M4
     - A write pauses with its last two to four slots missing while the
       reader holds it, and a Completer Abort of a timed-out read waits
       behind it. With the local pick blocked whenever four or fewer slots
       were left, the abort would wait for the pause and miss the
       completion deadline.
     - high
     - The local pick beside the reader is blocked only when the next cycle
       leaves one read whose slots are all written, from a flag set a cycle
       ahead.
     - ``lbn_rx_tb`` (local completion beside a write paused with two and
       with four slots missing)
   * - M5
     - A local Completer Abort in the Cpl ring waits until every earlier
       completion of that ring is written, so a split read completion
       paused by the far controller holds it back. This is the design
       before these changes as well.
     - medium
     - A local completion without data no longer needs the arrival flags of
       its ring, so it passes the missing data of an earlier TLP whose
       header is already at the port (rows M6 to M8 follow from this fix).
     - ``top_cut_abort_behind_paused_1`` (abort at 5,769 cycles against
       6,144, it was 7,297 before the fix), ``top_cut_abort_behind_whole_1``
       (control), ``lbn_rx_tb``
   * - M6
     - A read times out while its own completion is paused at the port, and
       the deframer holds the cut of that completion behind a TLP of another
       class that crosses into a beat lost to a CRC error. The Completer
       Abort reaches the store first and, with the relaxed pick, would be
       offered before the completion's discontinue beat.
     - high
     - The reader keeps the requester ID and tag of its TLP from a register,
       and a local completion does not pass a completion in the reader with
       the same requester ID and tag.
     - ``lbn_rx_tb`` (abort held behind a paused completion of its own
       request, UR passing it), ``lbn_egress_chk`` (``a_local_after_own_cpl``)
   * - M7
     - A posted write of the same host reaches the egress store during the
       pause. The abort is ordered behind it, and the write waits for the
       paused completion, so the abort still misses the completion deadline.
     - medium
     - Not fixed. Whether local completions stay ordered behind posted
       writes is a design decision (a mutant test requires that order), so
       the case is listed in the known issues.
     - no test yet
   * - M8
     - Found while writing the change and confirmed by the review. Local
       completions are now released before a paused TLP, so the ring can
       come round and commit a local completion into that TLP's header
       entry. An abort of the paused TLP would then mark the local
       completion dead, and it would be dropped.
     - medium
     - A per-class flag records whether the last link TLP's entry still
       holds it, and the dead mark is written only then. The paused TLP
       still ends with its discontinue beat through the reader.
     - ``lbn_egress_chk`` (``a_local_never_dead``); no directed test of the
       wrap


Host-down, link-reset, quiesce and crossing repairs
---------------------------------------------------

Rows H1, H2, H9 to H11, H18, H19, H27, H35 and H37 are faults seen on two dies
back to back. Each is mended and covered by a test that failed before the
mend. H36 concerns the sign-off constraints, covered by the synthesis and
layout runs. The changes behind H1, H11, H19, H27 and H37, which alter
behaviour that the specification states, were reviewed by a reviewer who had
only the specification and the change. The other rows are that review's
findings. The review of the host-down change (H3 to H8) came after its first
RTL, and H3 was fixed in a second change. H26 was found in the review of the
second version of the reset crossing change and fixed after it. The far-loss
change behind H37 was reviewed twice: H38 to H40 are findings of the first
review, and its first RTL lost an abort made in the drain's last cycle
(H38). H41 to H45 are findings of the review of the amended rule, which
arrived after the amended RTL was written and was answered by a second RTL
change (H41, H44) and by specification text (H42, H43, H45). H46 was found
by the random host storm test after those repairs and is mended with a unit
test that failed before the mend.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - A local host goes down for one or two cycles (host_link_up low or
       host_hot_reset high), or goes down while the link trains or while
       the far die drains for it, with a read outstanding at the far die.
       The host state manager acted on the level of the status: no
       HOST_DOWN was sent or it was cut short, the far die never raised
       host_far_hot_reset, and the old read's completion or Completer Abort
       reached the controller after its reset with a restored tag.
     - high
     - A local down is an event. It owes HOST_DOWN in every state until the
       packer takes it, the host is not UP while HOST_DOWN is owed or its
       DOWN_ACK awaited, the egress of the host is flushed from the down
       until the host is UP again, and a link reset drains a host in DOWN
       that went down since it was last up.
     - lbn_host_state_tb (short_down_*, down_link_down, down_link_reset,
       down_in_link_drain, down_in_far_drain_*); top-level tests
       host_down_short, host_down_two, host_down_training,
       host_down_far_drain; checker a_down_before_up,
       a_no_up_with_down_owed, a_flush_until_ack
   * - H2
     - Host h of both dies goes down so that one die's packer takes its own
       HOST_DOWN in the cycle the far HOST_DOWN arrives. That die did not
       mark the exchange crossed, the two DOWN_ACK messages carried
       different epochs, and each die then ignored every credit update of
       the other for the host.
     - high
     - The exchange is crossed when a HOST_DOWN arrives in or after the
       cycle the own HOST_DOWN is taken and before its DOWN_ACK, or when
       the own HOST_DOWN is taken after a HOST_DOWN arrived and before the
       DOWN_ACK for it is sent. Both DOWN_ACK messages of a crossed
       exchange carry epoch 0 (flit format, CTRL messages).
     - lbn_host_state_tb (crossed_same_cycle, crossed_loaded,
       crossed_taken_first); top-level test crossed_down
   * - H3
     - Die B's host 1 goes down and die A drains for it. Die A's host 1 is
       down for one cycle after A has built its DOWN_ACK with the inverse of
       its epoch. If HOST_DOWN could still go ahead of that DOWN_ACK, A would
       mark the exchange crossed at the send of HOST_DOWN, B would send epoch
       0, and the dies could end in different epochs with no link credits
       for the host.
     - high
     - The epoch of DOWN_ACK is fixed when it is loaded into the CTRL output
       register, and HOST_DOWN goes ahead of DOWN_ACK only before that load.
       A down after the load sends HOST_DOWN after DOWN_ACK, and neither die
       marks the exchange crossed. The credit mute is no longer ended by the
       ``reinit`` of that DOWN_ACK while the HOST_DOWN behind it is owed.
     - ``lbn_host_state_tb`` (down with DOWN_ACK loaded, both dies back in
       the start epoch; down with DOWN_ACK waiting behind another host,
       crossed, epoch 0)
   * - H4
     - The change note did not say which DOWN_ACK answers a HOST_DOWN when a
       flagged DOWN_ACK crosses it, or how a HOST_DOWN received in the drain
       of a declared loss is answered.
     - low
     - Text only. Only an unflagged DOWN_ACK answers a HOST_DOWN. A flagged
       one received while waiting is applied and the die keeps waiting, and
       a HOST_DOWN received in the drain of a declared loss turns it into
       the normal exchange with one unflagged DOWN_ACK, as before.
     - ``lbn_host_state_tb`` (expired limit, quiesce with quarantine)
   * - H5
     - The change note did not say whether a link reset clears the HOST_UP
       marker and ``credit_mute``, or whether HOST_UP is sent again.
     - low
     - Text only. A link reset clears both, drops an owed HOST_DOWN and an
       awaited DOWN_ACK, and every host sends HOST_UP again once the link
       and its own host are up.
     - ``lbn_host_state_tb`` (link reset, down before a link reset)
   * - H6
     - The change note did not say from which drains an owed HOST_DOWN is
       sent, in particular the drain of a declared loss and the drain after
       a received flagged DOWN_ACK.
     - low
     - Text only. It is sent from every drain. Declaring the far host lost
       and receiving a flagged DOWN_ACK end the HOST_UP marker, so only a
       down before them can owe HOST_DOWN there.
     - not built, text of the change
   * - H7
     - The change note did not say which of the two re-initializations of a
       crossed exchange ends ``credit_mute``.
     - low
     - Text only. The one that follows the DOWN_ACK received, because a
       ``reinit`` while the own HOST_DOWN is owed or awaits its DOWN_ACK
       never ends the mute.
     - ``lbn_host_state_tb`` monitor (mute from HOST_DOWN to the
       re-initialization after DOWN_ACK) in every crossed case
   * - H8
     - The egress note describes ``egr_flush`` as high while the local host
       is down, and this change keeps it high from the down until the host
       is UP again.
     - low
     - Text. ``egr_flush`` (HOST_STATE.EGR_FLUSH) is high from a local down
       of a host that was up, draining or had sent HOST_UP until the host is
       UP again. The unit notes of the control plane say so, and the egress
       change note needs the same wording.
     - ``lbn_host_state_chk`` (``a_flush_until_ack``)
   * - H9
     - A die's core is reset and, when the link returns, the other die loads
       HOST_UP for a host in DOWN at once. The packer takes it in the
       link-reset cycle or during its drain and clears its message register in
       the same cycle, so the HOST_UP never leaves and the dies disagree on the
       host state for good. A MGMT message taken then is lost the same way.
     - high
     - ``pk_hs_ctrl_ready`` and ``pk_mg_ready`` are low in the link-reset
       cycle and during the drain, and the sender keeps its message until the
       packer takes it.
     - ``lbn_flit_packer_tb`` (CTRL and MGMT offered in the link-reset cycle
       and each of the 14 cycles after it), bound assertion
       ``a_no_message_taken_in_drain``
   * - H10
     - A retrain starts just after a remote write is sent and lasts longer
       than REPLAY_TIMER. The retry that comes due while the link is down ends
       the access with PSLVERR, while the first copy is replayed after the
       retrain and executed on the far die.
     - high
     - Only the first copy ends the access at once when the link is down. A
       retry waits for the link with its period running, and a period that
       ends with the link still down counts as an attempt, so PSLVERR comes
       after five periods or at a link reset.
     - ``lbn_regs_tb`` (``test_retrain``), bound assertion
       ``a_no_early_error``
   * - H11
     - A locally made Completer Abort or UR of a host waits behind posted
       TLPs from the far die for which the controller gives no P credits,
       and is offered only after the credits return, up to 2,110 cycles
       after its deadline.
     - medium
     - A local completion without data is not held by the egress posted
       ordering. It kept its place among the completions of its host until
       the local completion queue change (H12, Q1).
     - lbn_rx_tb; top-level test local_cpl_held_writes, also on
       lbn_d2d_minimal
   * - H12
     - Die B sends a write and then a completion without RO or IDO for a
       read of die A host 0, and the controller of die A gives no P credit
       for 10,000 cycles. Another read of the host times out at T = 11 and
       its Completer Abort is written into the Cpl ring behind that
       completion, which waits for the write under the ordering rules. The
       abort is offered near cycle 10,000 against a bound of 6,144. The same
       happens when the completion ahead is an earlier split completion of
       the timed-out read itself.
     - high
     - Fixed by the local completion queue change (row Q1). At the time of
       this review local completions kept their place among the completions
       of their host, because one FIFO ring for link and local completions
       was what kept an abort behind the earlier completions of its own
       request, and the case was listed in the known issues.
     - rows Q1 to Q7
   * - H13
     - A UR and a timeout abort of die A host 0 wait in the egress for Cpl
       credits when the host goes through a hot reset. The change note said
       they would be offered once the port was back, to a controller that
       may have reused their tags.
     - medium
     - Text only. ``hs_ctrl.egr_flush`` is high for as long as the local
       host is down, so every local completion held or written then is
       dropped. The change only lets the flush drop a local head without
       waiting for posted heads ahead of it.
     - not built, text of the change
   * - H14
     - The change note did not say whether a posted TLP waiting in the
       header register for P credits is passed by a local completion.
     - low
     - Text only. A TLP is picked only with the controller's credits for
       it, so the header register never holds a TLP that waits for credits.
     - ``lbn_egress_chk`` (``a_send_with_credits``)
   * - H15
     - The change note did not say whether ``eg_hs_empty`` covers aborts
       owed in the tracker and URs still in the ingress.
     - low
     - Text only, unchanged. Aborts owed in the tracker keep
       ``trk_hs_sent_empty`` low, and URs in the ingress keep its empty flag
       low, and the host state manager waits for all three.
     - not built, text of the change
   * - H16
     - The change note did not say when stale posted and non-posted TLPs
       are dropped after a link reset, and whether the flush spares
       completions.
     - low
     - Text only, unchanged. Stale P and NP heads are dropped as they reach
       the head, completions go to the port, and the flush drops every head.
     - ``lbn_rx_tb`` (link reset phase with local completions queued)
   * - H17
     - The change note did not say which tag the requester ID and tag
       compare uses.
     - low
     - Text only. The link completion is written with its restored
       original tag, and a local completion carries the original tag of its
       request.
     - ``lbn_rx_tb`` (abort held behind a paused completion of its own
       request), ``lbn_egress_chk`` (``a_local_after_own_cpl``)
   * - H18
     - On every bring-up one ordered set carried word 1 and word 3 of
       different info, so every lane of the far receiver counted an error.
       After a reset of the transmit domain alone the first sets carried
       the old state with fresh set, and at power-up fresh was 0 before the
       core's first command.
     - medium
     - The info of a set is taken at word 0 and held to word 3. fresh is a
       level of the training controller, high from the core reset until the
       link first comes up, and after a transmit reset the lanes stay
       invalid until the synchronizers are filled and the transmitter sends
       TS_HUNT until the next command.
     - lbn_phy_tb (training-word monitor); top-level test train_words with
       its lane monitor, also on lbn_d2d_no_lane_repair; checker assertions
       of lbn_phy_tx_chk
   * - H19
     - A reset of one word domain alone reached core logic asynchronously:
       the receive reset flushed the RX FIFO read side and changed rd_valid
       between core edges, and the transmit reset cleared the TX FIFO write
       side's live bit mid-cycle, so flops of one pipeline could see a
       delivery or a pop that others missed.
     - high
     - Each side of a flit FIFO is reset by its own domain only. A reset of
       the other side arrives through a catcher and a synchronizer as a
       flush at a clock edge, and a side reopens after a busy handshake
       with the other side (Wrappers, flit FIFO).
     - lbn_flit_fifo_reset_tb (resets of each domain at any point of the
       cycle, outputs that change only at their own clock edge); top-level
       tests reset_tx, reset_rx, reset_core
   * - H20
     - A core reset shorter than a flit ends while the PHY TX is still finishing
       a flit under the kept flush. The write side's hold ends 4 core edges
       after the flag falls, before the read pointer's return to 0 at the flit
       boundary has crossed, and the writer captures a multi-bit Gray jump.
       The RX FIFO under a receive reset is the mirror case.
     - medium
     - The reader's busy flop stays high until one read edge after its pointers
       are cleared, and the write side opens only after it has seen that busy
       high and then low for 3 edges in a row, which covers the pointer
       synchronizer. The same rule applies the other way round.
     - unit test ``lbn_flit_fifo_reset_tb`` (short and long resets of each
       domain at any point of the cycle, whole flits in order)
   * - H21
     - The change note gave the reset flags as active-low in its table and as
       active-high in its text, so a designer could invert a flush.
     - low
     - The flags are named ``wr_flush`` and ``rd_flush``, active high, in the
       note and in the wrapper notes.
     - none needed
   * - H22
     - The rule allows an asynchronous reset only in the domain being reset, but
       the catcher flop is reset by another domain and the write-side hold took
       a read-side flag as an asynchronous input.
     - low
     - The hold with a foreign input is removed. The catcher remains as the only
       exception, stated in the wrapper notes with its reason.
     - none needed
   * - H23
     - With the clock of the peer domain stopped (``clk_rx`` not forwarded), a
       core reset never reaches the receive write side, and the core read side
       reopens against a stale write pointer and reads old flits.
     - medium
     - A side reopens only after it has seen the peer's busy flop high and then
       low, so it stays closed until the peer's clock runs and the peer has
       cleared its pointer.
     - unit test ``lbn_flit_fifo_reset_tb`` (core reset with the receive
       clock stopped)
   * - H24
     - A third pointer synchronizer stage adds one read clock to both FIFO
       crossings, which the latency table and the 3-flit refill loop of the TX
       FIFO do not allow for.
     - medium
     - The published pointers are no longer cleared asynchronously, so no
       multi-bit jump needs masking and the synchronizers keep 2 stages. FIFO
       latency in normal operation is unchanged.
     - unit tests ``lbn_wrappers_tb`` and ``lbn_link_tx_tb``
   * - H25
     - Edge counts of the flags were given as exact, though a metastable sample
       adds one edge.
     - low
     - All counts are minimums, and every bound holds with one edge added.
     - none needed
   * - H26
     - Found by the review of the second version of H19. The flush raised
       by a side's own reset cleared its published Gray pointer at the
       first edge of the reset. The jump could reach the other side an edge
       before the flag of the same reset when that flag's first
       synchronizer stage resolved late, and the reader would take a half-
       written flit as whole.
     - medium
     - The published pointer is held through the side's own reset. A flush
       clears it only while the side is open, and after its own reset only
       once the other side was seen busy.
     - checker assertions a_wr_pointer_held and a_rd_pointer_held (fail on
       the earlier RTL in lbn_flit_fifo_reset_tb and lbn_wrappers_tb); the
       late resolution itself is not shown in simulation
   * - H27
     - Die B has two reads at die A. QUIESCE is written on die A, whose
       controller then queues writes beyond its P credits and the two
       completions behind them. Both dies hold P credits, so the writes and
       the completions wait at the controller, die B waits for its reads and
       the quiesce ends only at die B's completion timeout, as a far-host
       loss.
     - high
     - A quiesce starts with an answer round. NP credits are held for the
       whole quiesce, P credits only from a clear ANSWERED or a DRAINED
       received from the far die until a flagged ANSWERED, which a die
       sends when a request it granted after its last report is still
       outstanding. HOST_STATE bit 12 shows the P hold.
     - Rumur quiesce model (``make model``, P-hold invariant with an ordered
       root port); ``lbn_host_state_tb`` (owed completions, late read, P
       hold monitor in every test); ``lbn_ingress_tb`` (P credits flow
       while only NP credits are held); top-level test ``quiesce_held_cpl``
   * - H28
     - The change note did not say which state a die is in while it waits
       for its egress after the STOPPED exchange, so a clear ANSWERED of the
       far die's next quiesce could be read as arriving outside QUIESCE and
       dropped, and the next quiesce would hang in the answer round.
     - medium
     - Text only. The die stays in QUIESCE until its re-initialization, and
       a QUIESCE and a clear ANSWERED received after both STOPPED messages
       are kept for the next quiesce.
     - ``lbn_host_state_tb`` (back-to-back quiesce, second ANSWERED kept)
   * - H29
     - The change note did not say whether a clear ANSWERED is sent once
       per quiesce or again when the sent entries empty after a flagged
       one.
     - low
     - Text only. A clear ANSWERED is sent exactly once per quiesce, later
       reports are DRAINED messages.
     - ``lbn_host_state_tb`` (owed completions and late read count the
       ANSWERED messages)
   * - H30
     - The change note did not say when the P hold of a kept clear ANSWERED
       starts, or whether a host down or link reset drops the kept messages.
     - low
     - Text only. P credits stay held until the re-initialization, are
       released for the one cycle in UP and held again from the start of
       the next quiesce. A host down or link reset drops the kept messages
       with the quiesce.
     - ``lbn_host_state_tb`` (back-to-back quiesce with the P hold monitor)
   * - H31
     - The change note did not say which event makes a request sent, or
       that the check for a late request is a level, which it must be to
       catch an NP granted in the cycle a report is built.
     - low
     - Text only. A request counts from its grant through
       ``trk_sent_empty``, and a flagged ANSWERED is sent while the flag
       shows entries at any time after a report was sent.
     - ``lbn_host_state_tb`` (late read)
   * - H32
     - The change note did not say how P credits that build up during a
       hold are returned at its end.
     - low
     - Text only. The existing pending counters return them, one header and
       at most 63 data credits per cycle.
     - ingress unit test (credits held and returned)
   * - H33
     - The change note did not relate HOST_STATE bit 12 to HOLD (P), nor
       name the specification text and the software header it changes.
     - low
     - Text only. Bit 12 is the port credit hold, HOLD is the arbiter hold
       of the STOPPED step. The Credits sentence, the CTRL type table, the
       HOST_STATE row and ``sw/lbn_regs.h`` change.
     - ``lbn_regs_tb`` (HOST_STATE fields)
   * - H34
     - The change note gave the wrong reason why no DRAINED can arrive while
       a die waits for its egress, and a loose bound on flagged ANSWERED
       messages.
     - low
     - Text only. A DRAINED needs this die's clear ANSWERED of the next
       quiesce first. The flagged ANSWERED messages of a quiesce never
       exceed the host's NP header credits (at most 32).
     - Rumur quiesce model (no DRAINED in the answer round)
   * - H35
     - Small faults: a 3 DW write whose last beat carried nonzero DWs past
       its Length put them on the far port; ING_LOG_HDR was loaded only for
       dropped TLPs and had no reset; TRK_LOG_HDR showed the header of the
       event before; RX_REPLAY_COUNT was tied to 0.
     - medium
     - The last beat is masked to the Length before the store write. The
       ingress log takes the header of every event it records and resets to
       zero. The tracker log header is registered with its event.
       RX_REPLAY_COUNT counts NAK events received from the far die.
     - lbn_ingress_flush_tb, lbn_ingress_tb, lbn_cpl_tracker_tb,
       lbn_link_tx_tb; top-level tests unused_dw, ing_log_poisoned (also on
       lbn_d2d_minimal), trk_log_header, rx_replay_count
   * - H36
     - The clocks were asynchronous groups with no bound on any crossing,
       and the ports and clocks were ideal, so neither the gray pointers
       nor the port budgets were backed by the sign-off.
     - medium
     - Every crossing path has a maximum delay of the shorter period of its
       clocks and no hold check, reported on its own line, and the layout
       report fails on it. Inputs are driven by a BUFx2, outputs drive 4
       fF, and the clocks have 50 ps of setup and 15 ps of hold uncertainty
       (Implementation, Constraints).
     - make synth UNIT=lbn_flit_fifo (crossing lines), make pnr
       UNIT=lbn_phy_tx, make synth
   * - H37
     - Host h of die A has four reads held by die B's controller when A's
       host goes down. During B's drain, before host_far_hot_reset rises,
       B's controller presents the four completions. B's ingress kept the
       port closed through the drain, took them after the re-initialization
       and forwarded them, and one matched a new read of A with the reused
       tag.
     - high
     - From every far host loss until ``host_far_link_up`` rises, the
       ingress takes every TLP that the controller presents and drops it.
       A header first presented in the cycle of the rise is forwarded, one
       presented earlier is dropped whenever it is taken. The far_loss_cpl
       completer now splits the reads of its closing traffic above
       Max_Payload_Size.
     - top-level ``far_loss_cpl``, ``np_window_end``,
       ``lbn_ingress_flush_tb`` (loss cases)
   * - H38
     - A die declares the far host lost (expired limit, or quarantined
       requests left in a quiesce) and its controller presents a read while
       the ingress drops TLPs for the loss. If no reset ended that read, it
       would never get a completion. Giving every such read an abort, as
       first built, made the abort of a read taken in the drain's last cycle
       or after it reach the egress after ``host_far_hot_reset`` rose, where
       it was held at the re-initialization and lost (host_up_bounce,
       a_local_not_lost) or offered to the reset function.
     - high
     - Every drain of a far host loss ends with ``host_far_hot_reset``, which
       ends the function's unanswered requests. A read taken in the window
       before the drain timer ends and before the drain's last cycle, with
       the local host not gone down and the egress not flushed, gets one
       Completer Abort, and the drain waits for it. Every other read of the
       window gets none and is ended by the reset. The ingress discards its
       queued completions while ``host_far_hot_reset`` is high. The two-die
       testbench closes a read taken in the last cycle before the reset or
       with it high, so an abort for it fails.
     - top-level ``np_window_end``, ``host_up_bounce``, ``farnp_data_owed``,
       ``farnp_malformed``; ``lbn_ingress_flush_tb`` (read and FetchAdd taken
       in the drain's last cycle), ``lbn_ingress_tb``
   * - H39
     - The local host hot-resets or loses its link while the far host is
       lost (a crossed HOST_DOWN, or a short link-down in the drain). A port
       window that ended at the local down would again take a read presented
       after it and forward it after the bring-up, although the function was
       reset at the end of the drain.
     - medium
     - The ingress opens its loss window on every far-lost pulse, whatever
       the local host state, and only the rise of ``host_far_link_up`` (the
       host UP again) closes it. The port stays idle while the host is down.
       A read taken after the local host is back gets no abort, because the
       egress discards completions until the host is UP.
     - ``lbn_ingress_flush_tb`` (link-down after the drain and before the
       loss, TLPs presented after the link-up), top-level
       ``host_up_bounce``, ``crossed_down``
   * - H40
     - A TLP that the loss cuts off pauses its data for longer than the
       window (a paused write). A header presented behind it in the window
       could only be taken after ``host_far_link_up`` rose and was then
       dropped, so completions passed a write that the far host expected.
     - high
     - A stale P or Cpl, and a stale read that gets no abort, is taken while
       beats are still owed and adds its tail behind them, so it is dropped
       inside the window (up to 511 owed tails). A read that is owed its
       abort waits for the beats, at most until the drain timer or the
       drain's end.
     - ``lbn_ingress_flush_tb`` (headers behind a paused write, a read and a
       FetchAdd in the far hot reset behind a paused write), top-level
       ``cut_hot_reset_receiver``
   * - H41
     - A read is taken in a loss window after the drain timer has ended, and
       its data beat is paused. Its abort is owed only after the beat, so it
       is lost when the second DRAIN_TIME ends the drain and flushes the
       egress, and the drain waits for it until then.
     - medium
     - The drain's host state output ``drain_late`` marks a far drain from
       the end of its timer. A read taken from then on in the window gets no
       abort and is ended by ``host_far_hot_reset``, so every read that is
       owed an abort and still owes its beat at the timer is abandoned there.
     - ``lbn_ingress_flush_tb`` (read behind a FetchAdd waiting for its
       beat after the drain timer)
   * - H42
     - A read is taken in the cycle before the drain timer flushes the
       egress. Its abort would enter the egress behind the flush and be
       offered to a function that the reset ended, or be held at the
       re-initialization.
     - medium
     - None needed in the RTL. The ingress drops its queued completions from
       the cycle the egress is flushed, so the abort never enters it. The
       specification now says the abort is lost then and the read is ended
       by the reset.
     - ``lbn_ingress_flush_tb`` (local link-down cases with the egress
       flushed)
   * - H43
     - A read of the loss window that gets no abort has no completion by the
       bound of the completion deadline when the drain outlasts the
       controller's timeout.
     - medium
     - Specification: the deadline excepts requests ended by
       ``host_far_hot_reset``, and the latest cycle of that reset is given
       (2 x DRAIN_TIME + 1 after the loss plus the wait for an open TLP). No
       register rule ties DRAIN_TIME to CPL_TIMEOUT.
     - none (documentation)
   * - H44
     - A read presented in the window waits behind 511 owed tails and is
       taken after ``host_far_link_up`` rose. An abort made then would match a
       newer read with the reused tag.
     - low
     - A header taken after the window ends is always dropped without an
       abort, so a read of the window taken then is left to the reset that
       fell at the rise.
     - ``lbn_ingress_tb`` (a read of the window taken as the port opens gets
       no abort)
   * - H45
     - Interface, Credits says an NP accepted within credits never waits at
       the port. A read that is owed its abort waits during a far host loss
       for owed beats and queue room, with the TLPs behind it.
     - low
     - Specification: the sentence excepts a far host loss.
     - none (documentation)
   * - H46
     - A one-cycle hot reset of a host cuts a CplD after one of its two beats,
       with the header of the next CplD already taken. The ingress counts two
       owed tails in the flush and clears them only on link-down, so after the
       rejoin it takes the beats of the controller's new TLPs as those tails.
       Later writes are lost, TLPs arrive with another TLP's payload and a
       well-formed FetchAdd gets a UR. A cut NP whose beat is owed also keeps
       its NP header credit.
     - high
     - The ingress takes the registered ``host_hot_reset``. A link-down or hot
       reset forgets every owed tail and late beat, also of an earlier flush,
       and a cut NP whose beat is owed gives its promise back at once.
     - ``lbn_ingress_flush_tb`` (six hot reset cases), checker
       ``a_down_forgets_tails``, top-level test ``host_storm`` seeds 1, 2 and 4 to 6
       and 1 to 2 on the minimal build

Local completion queue change
-----------------------------

Local completions of a host were written into its Cpl ring and waited behind
any completion from the far die that posted ordering held (row H12). The
change moves them into ``lbn_egress_local`` beside the store, where an abort
is parked only behind the last completion of its own request still in the
ring (Receive side, Local completions). It was reviewed from the
specification and the change alone before its RTL was written, and the change
was amended for the review's findings (rows Q2 to Q6). Row Q7 answers the
review's open question on the margin between a completion's lookup and the
abort of its request. The tests named below are to be run.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - Die B sends a write and then a completion without RO or IDO for a
       read of die A host 0, and die A's controller gives no P credit. A
       UR or Completer Abort of another request of host 0 is written into
       the Cpl ring behind that completion and waits for the P credits with
       it, past its completion deadline.
     - high
     - Local completions never enter the Cpl ring. A UR, and an abort with
       no completion of its request left in the ring, go to the direct queue
       and wait only for the port and a Cpl header credit. An abort whose
       request still has a completion in the ring is parked until that
       completion is popped, and then goes to the released queue.
     - ``lbn_egress_local_tb``, ``lbn_rx_tb``, top-level tests
       ``lq_behind_held_cpl`` and ``lq_flood`` (to be run)
   * - Q2
     - The change took the tracker index of a completion as Tag[8]
       followed by Tag[7:0]. The completion of entry 3 (link tag 259) was
       recorded under entry 259, so the abort of entry 3 found no record
       and left before its own request's completion, which waited for P
       credits, and the abort of entry 259 was parked behind another
       request's completion.
     - high
     - The index is Tag[9] followed by Tag[7:0] (header bit 23 and bits
       79:72), the tracker's own decode. The deframer writes it into the
       header entry of a matched completion (``trk_idx``).
     - ``lbn_rx_tb``, top-level test ``lq_same_request`` (to be run)
   * - Q3
     - The park store was indexed by tracker entry. An abort parked behind
       the nullified last completion of a request, which waited for P
       credits, stayed parked while its entry was freed and given to a new
       request. The abort of the new request, parked behind its own
       completion, overwrote it, so the first request never got a
       completion, the parked count stayed high and ``eg_hs_empty`` never
       rose. Parked aborts can also outnumber the live entries, so a
       512-deep released queue could overflow.
     - high
     - The park store is indexed by the ring sequence of the gating
       completion modulo 1024 (1024 x 96 RAM and a valid flop per slot), and
       every pop tests the slot of its own sequence. The released queue
       holds 640. The checker asserts that no abort is parked into a valid
       slot and that the parked count equals the number of valid slots.
     - ``lbn_egress_local_tb``, top-level tests ``lq_entry_reuse`` and
       ``lq_host_down_parked`` (to be run)
   * - Q4
     - The record of an entry was cleared 8 cycles after the entry's
       allocation. A far-host loss swept an entry allocated within that
       window while the last completion of its previous request still
       waited for P credits, so the new request's abort was parked behind a
       completion of another request and was lost to the drain's flush.
     - medium
     - A completion is recorded only when the tracker's lookup answer shows
       its entry still allocated (``trk_dfr_rsp_live``, written as
       ``trk_live``). The only completion written after its entry was freed
       is one whose own lookup freed it, and no abort follows it. The record
       was first cleared in the allocation cycle, which row Q8 replaced.
     - ``lbn_egress_local_tb``, top-level test ``lq_storm`` (to be run)
   * - Q5
     - Interface, Tags and completion tracking said that an abort never
       leaves the port after an abort of a newer bucket. An abort parked
       behind its own completion, which waits for P credits, is passed by an
       abort of a newer bucket that goes to the direct queue.
     - medium
     - Specification: the rule excepts an abort that waits behind an
       earlier completion of its own request. The interface specification
       (Credits) and the receive side document (Egress, Known limits) no
       longer say that local completions keep their place in the Cpl ring.
     - top-level test ``lq_abort_passes_other`` (to be run)
   * - Q6
     - A head of one local queue waits for a completion with its requester
       ID and tag in the reader. With the turn between the two heads moving
       only at a pick, every UR in the other queue would wait for that
       completion's data.
     - low
     - The two heads are offered to the pick separately, and a head held by
       the reader does not hold the other.
     - ``lbn_rx_tb``, ``lbn_egress_local_tb`` (to be run)
   * - Q7
     - Open question of the review. The change relied on the tracker's hold
       of aborts during lookups and on a take only in a cycle without a
       header write from the link. Neither covers a completion between its
       lookup and its header write, and the least delay from the tracker's
       last stage 1 of an entry to the abort of that entry was not given.
     - low
     - The tracker's latency leaves a margin of 1 to 3 cycles (timeout,
       far-host loss, link reset and nullify). The egress checker asserts
       that no local completion is sent while a completion with its
       requester ID and tag is still in the Cpl ring (row Q11).
     - checker assertion, in every test that builds the egress; top-level
       test ``lq_storm`` (to be run)
   * - Q8
     - Found while wiring the tracker, after the review. A nullify with
       nothing left, an expire of a late-owed entry and the loss sweeps free
       the entry in the cycle in which they decide the abort, which then
       waits in the tracker's abort queue. With few free entries the entry
       is given to a new request before the egress takes the abort, the
       allocation clears the record, and the abort goes to the direct queue
       ahead of an earlier completion of its own request that waits for P
       credits.
     - high
     - The abort carries ``trk_eg_ca_follows``, set when its request matched
       a completion (entry state not SENT, QUEUED or EXPIRED at the
       decision). Only such an abort reads the record, and records are
       cleared only at a reinit. A request that matched a completion has
       replaced the record of the entry's earlier request with its own. The
       change was reviewed from the specification and the amendment alone.
     - ``lbn_cpl_tracker_tb`` (every abort after a matched completion is
       marked), top-level tests ``lq_entry_reuse`` and ``lq_storm`` (to be
       run)
   * - Q9
     - Review of the Q8 amendment. An entry freed with its abort (nullify with
       nothing left, expire of a late-owed entry, end of an ending entry) is
       given to a new request, which is answered before the egress takes the
       old abort, for example while a far header is written into the host's
       store in every cycle. The new request's completion replaces the
       record, so the old abort parks behind it and waits for P credits with
       it. If that completion is aborted as well, both aborts are parked
       into one slot and one is lost.
     - high
     - Fixed. An entry freed while its abort is owed becomes FREE but its
       index goes to the free list only at the abort's take, and the abort
       keeps one header entry of the reservation until then (Receive side,
       Completion tracker).
     - ``lbn_cpl_tracker_reuse_tb``, ``lbn_egress_local_answered_tb`` (entries
       handed on after the take), bound checker ``a_free_after_take``
   * - Q10
     - Review of the Q8 amendment. A late completion dropped while its
       request's timeout is decided but not yet acted on moves the entry from
       SENT to LATE_OWED without a match, so the abort was marked to follow
       and parked behind the previous request's completion of the entry.
     - medium
     - A late-owed abort follows only when the bytes it still owes differ
       from the request's byte count.
     - ``lbn_cpl_tracker_tb`` (marked aborts after matched completions; the
       unmatched late-owed case is not checked on its own)
   * - Q11
     - Review of the Q8 amendment. The checker of row Q7 cannot see an abort
       that goes to the direct queue ahead of its own completion.
     - medium
     - The egress checker keeps the requester ID and tag of every completion
       in the Cpl ring and asserts that no local completion is sent while a
       completion with its requester ID and tag is still there
       (``a_local_after_ring_cpl``).
     - checker assertion, in every test that builds the egress

Completion ring accounting change
---------------------------------

Three rules of the completion ring accounting were changed together: later NP
header credits leave a read spare of 65 header entries and the registers
refuse an EGR_RING_CPL below 193 headers or 256 slots (Interface, Tags and
completion tracking), a tracker entry whose Completer Abort is queued goes
back to the free list only when the egress takes the abort (Receive side,
Completion tracker), and every Cpl header entry in use or spoken for stays
counted by the credit manager's inputs in every cycle (Receive side,
Reservation). The change note was reviewed from the specification and the
note alone before its RTL was written, and the RTL follows the amended note.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Entry 5 holds a sent read. Its timeout moves it to QUARANTINE and
       queues its abort, and the egress takes the abort in the next cycle.
       If the take freed the entry, the next NP of the host would get the
       same link tag and a late CplD of the old read would match it.
     - high
     - The entry returns to the free list at the later of its own free and
       its abort's take. A take only releases an index whose entry is
       already FREE.
     - ``lbn_cpl_tracker_reuse_tb`` (discarded timeout, late-owed entry,
       far host loss), bound checker ``a_free_after_take``
   * - W2
     - The egress takes the abort of entry 9, a local down clears the host
       in the next cycle and the free list restarts from its counter, and
       the returned index is pushed after that, so entry 9 is given out
       twice.
     - high
     - The returns wait in a four-entry queue beside the pipeline, which a
       local down empties without pushing, together with every owed-abort
       flag. An abort is offered only while that queue has room.
     - ``lbn_cpl_tracker_reuse_tb`` far host loss round, bound checkers
       ``a_return_queue_room`` and ``a_take_of_waiting``
   * - W3
     - Ingress rings of 4, 120 and 4 headers and an egress Cpl ring of 544
       give the host 120 NP credits. A quiesce then commits an egress Cpl
       ring of 97, and the credits already given exceed it, so reads of
       more than one completion wait and 120 reads of one completion
       reserve 120 headers of 97.
     - medium
     - The register minimum is 193 headers, the most NP credits an ingress
       store can back (128) plus the spare, so no rule spans registers.
     - ``lbn_regs_tb`` Cpl ring minimum cases, top-level ``ring_min_read``
       and ``cpl_ring_smallest``
   * - W4
     - At 98 headers with one later credit given, the spare is exactly 65.
       A figure one cycle stale in any input, or one more register on the
       ingress figure, lets one more credit leave and leaves 64, so a 4 KB
       read waits until its timeout.
     - medium
     - The ingress figure keeps its single register. Every move between
       the credit manager's inputs is made with no cycle in which an entry
       is counted by none (row W5), and the figure is checked against the
       count it was formed from.
     - ``lbn_credit_mgr_chk`` ``a_read_spare``, ``lbn_cpl_acct_chk``
   * - W5
     - The note stated its counting rule without naming where it holds.
       Each unit can keep its own count in step while the credit manager
       sees another a cycle late, which is how the UR take of the earlier
       design gave a credit for an entry in use. The NP store write, the
       ingress abort of a cut NP and the tracker abort were not listed.
     - medium
     - The rule is stated at the credit manager's inputs with the cycle at
       which each shows a move (Receive side, Reservation). A UR leaves the
       promise in the cycle the local count shows it. A request ending with
       a Completer Abort keeps one header of its reservation until the take.
     - ``lbn_cpl_acct_chk`` (``a_cpl_entry_counted``, ``a_cpl_credit_room``,
       ``a_cpl_send_room``), top-level ``lq_ring_limit`` and
       ``ring_np_credit``, bound checkers ``a_keep_header`` and
       ``a_release_at_take``
   * - W6
     - A far host loss frees up to 512 entries with queued aborts. If their
       returns used pipeline operations they would hold the scan past its
       allowance.
     - medium
     - Returns go through the queue of row W2 into the free list push, in
       cycles in which the pipeline pushes nothing.
     - ``lbn_cpl_tracker_reuse_tb`` far host loss round. No test fills the
       return queue, so the held abort offer is not reached.
   * - W7
     - A byte-wise change of EGR_RING_CPL from 544 to 255 that writes the
       high byte first passes through 32 and is refused.
     - low
     - The register reference requires a ring register to be written whole.
     - stated for software
