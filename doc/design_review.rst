Design review
=============

Reduction engine
----------------

The architecture was reviewed before any RTL was written, by reviewers who
read only the requirements and the plan. They worked concrete cases through
the plan and reported the faults they could show. A second review of the plan
added four more cases. A later change, which gave the result queue one place
per slot, dropped its hold for room and registered the scheduler's result
descriptor, was reviewed in the same way by reviewers who had no part in it,
and its three rows follow those of the plan. The last rows are the change that
registered the egress's busy answers and what its review found. The
table keeps each case, how serious it was, what changed in the design, and the
test that covers it. A test named here is in ``dv/tests/top.list`` unless the
column says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Eight two-worker flows with W = 4, rank 0 sends its whole window, then
       rank 1 completes a slot on each lane every nine cycles. A result packet
       with a header beat takes nine cycles, so results queue up and the last
       waits about 179 cycles.
     - serious
     - A result is eight payload beats with its metadata on ``tuser`` and
       ``tdest``, so steady two-worker traffic loads the egress to 8/9. The
       burst case still exceeds 128 cycles with any single 256-bit egress and
       is reported, not hidden.
     - ``latency``, ``burst``
   * - Two workers, element 50 is +inf from one and -inf from the other. A
       header sent while the fold is still on the first group would carry the
       invalid flag clear.
     - serious
     - The invalid flag is valid with ``tlast``, and the result memory keeps it
       with the result so a re-send repeats it.
     - ``corner``, ``loss_directed`` (re-send of an invalid result)
   * - Back-to-back merged passes on one slot touch a (slot, phase) pair eight
       cycles apart. A compensation write in the eighth cycle meets the next
       read in a 1R1W macro.
     - minor
     - Both recurrence loops close in at most seven cycles, and a completing
       pass issues at least six cycles after the previous pass on its slot.
     - ``lockstep``, ``model_fold_gap``; the datapath checker's assertion that
       no accumulator word is read while a write to it is in flight
   * - The ingress buffer was sized as 2 KiB per packet instead of 2 Kib.
     - minor
     - Four 256-byte packets per lane.
     - none needed
   * - With the egress stalled and the result queue full, a completing
       contribution and a duplicate end on both lanes in one cycle. The
       duplicate queues a re-send of a result not yet stored. Waiting on it
       deadlocks; not waiting sends the previous generation's data.
     - serious
     - The egress takes only a queue head that can start. A re-send reads a
       stored result only when its flow and sequence match, and waits without
       blocking the result queue.
     - ``loss_collide``
   * - Flow 3 (W = 2) completes seq 40, rank 1 loses it, rank 0 starts seq 42
       in the same slot, rank 1's retransmit queues a re-send of 40, and a
       teardown then writes the aborted sum of 42 over the stored result.
     - serious
     - Abort passes are held like completing passes, and a torn-down range is
       freed only when no queued or streaming send of the flow remains.
     - ``teardown_resend``
   * - The saturated latency budget left out the wait in the result queue.
     - serious
     - The budget includes it and names the traffic it was computed for.
     - ``latency``, ``burst``
   * - A lost multicast in a 64-worker group makes 64 retransmits, which fill
       the re-send queue and stall every commit of every flow.
     - minor
     - A retransmit that finds the re-send queue full is dropped and counted.
       The commit path never stalls.
     - ``loss_storm``, ``storm``
   * - Two-worker groups at full egress load with a four-entry result queue
       hold ``tready`` low for over a thousand cycles.
     - minor
     - The result queue has a place for every slot (128 descriptors),
       counting passes still in the fold, and result packets follow each
       other without gaps.
     - ``lockstep_pairs``, ``lockstep_pairs_2`` and ``lockstep_pairs_3``
       (every flow with two workers), which keep lane ``tready`` high in both
       simulators. Those that fail do so only on the latency of the last
       results of a run, which is listed as a known issue.
   * - The plan gave two different waits for the completing pass.
     - minor
     - As the compensation loop case above.
     - as above
   * - The egress is stalled and a flow's completing contribution waits at a
       lane head when the flow is torn down. Its slot is not active, gets no
       abort pass and has no send queued, so teardown frees it. A new flow on
       that slot then waits behind it while it waits for the new flow, and
       both lanes hang.
     - serious
     - Teardown frees the range only when no contribution of the flow waits in
       either lane or for its verdict, every abort pass has issued, and no send
       of the flow is queued or streaming.
     - ``teardown_stalled``, where the contribution now waits in lane 0
       behind another flow's held head, because with one result place per
       slot a completing head of a flow with no send queued is no longer held
   * - A late packet of a torn-down job arrives after the flow is set up again
       with the same start sequence. It is taken as new, and the worker's real
       packet is dropped as a duplicate.
     - serious
     - The specification requires a reused flow's start sequence to lie beyond
       every sequence of the previous job, so such packets are stale. The block
       cannot detect a violation.
     - ``stale_job``
   * - Software sets up a flow again while its teardown is still draining. The
       flow is not active, so the plan would accept it and lose the aborted
       result.
     - serious
     - Flows have a draining state that lasts until teardown-done. Setup is
       refused unless the flow is idle, and the slots of a draining flow stay
       owned.
     - ``setup_draining``
   * - The instance is reset while a result packet is half sent, and a
       receiver that is not reset joins it to the next packet.
     - serious
     - ``tuser.first`` marks the first beat of every packet, and the receiver
       restarts there.
     - ``reset_traffic``
   * - The protocol models found that the hold of a completing pass behind a
       send of its slot deadlocks if it counts a re-send of the slot's own
       sequence, which waits for that very result.
     - serious
     - The hold counts a re-send only when it carries another sequence
       number.
     - ``model_resend_race``
   * - The result port is held low and a one-worker flow with a window of 32
       sends 32 contributions on lane 0, expecting a full result queue to stop
       the lane. With one place per slot every result is queued, no head is
       held, and lane 0 never stops. ``teardown_stalled``,
       ``model_resend_race``, ``model_resend_tag``, ``model_queue_hold`` and
       ``model_order`` failed on that check at the change, and all five
       passed before it. Their stalled cases, a completing head held during a
       teardown and a duplicate that meets a held completing pass, were no
       longer reached.
     - serious
     - None in the design. The five tests now hold the completing head
       through the busy hold, with the next generation of a slot whose result
       is pending, and check that the lane behind it stops. A scratch copy of
       ``teardown_stalled`` built that way before the rework had already
       passed. Flow 51 (W = 2) completed seq 7000 against the stalled port,
       the completing head of 7002 waited at the lane 1 head, teardown-done
       waited for both results, and the freed range then took a new flow.
     - ``teardown_stalled``, ``model_resend_race``, ``model_resend_tag``,
       ``model_queue_hold``, ``model_order``
   * - The ``burst`` test now measures at most 486 cycles, with 102 of its 128
       results over 128 cycles and lane ``tready`` never low. Before the
       change it measured 125 cycles, because the results waited in the lane
       buffers before their ``tlast``. The budget table of the
       microarchitecture still gives 45 to 76 cycles for use case 1 traffic,
       next to a queue of about 68 results for the same traffic with
       two-worker groups, and the README still gives 125 cycles for the
       burst.
     - minor
     - The budget row gives the measured figures (54 cycles in ``latency``,
       117 in the ``lockstep_pairs`` rows while the workers run in lockstep,
       486 in ``burst``) and names the traffic
       that passes 128 cycles. The README row follows. If the burst counts as
       saturated lockstep traffic, its latency is a missed target and goes in
       the known issues.
     - ``burst``, ``latency``, ``lockstep_pairs``
   * - The pipeline model of the protocol models still holds a completing pass
       for room in a one-entry result queue, and counts a queued result only
       when its sequence number differs. The design now has neither rule, so
       the model no longer checks the holds that the design uses.
     - minor
     - The model's result queue has one place per slot without the hold,
       and a queued or streaming result counts for every sequence number.
     - ``make model``, with the figures of the updated model in the protocol
       models document
   * - The pass choice runs from the ingress head registers through the
       scheduler and the egress busy lookup back to the ingress pops. Each of
       the three units is laid out against 40% of the period at every port,
       so their budgets for this one path add up to more than a period, and
       only the synthesis of the whole block times it.

       A reviewer who had no part in the change worked it cycle by cycle
       against a result pushed just before the decision, re-sends around the
       completing commit, an abort under a streaming re-send, both heads on
       one slot, reset and a query that changes, and the hold was kept in
       each. The rows below give what the review found.
     - serious
     - The egress registers each busy answer together with the query it
       answered, and the scheduler counts an answer to another query as busy.
       A pushed result reaches the answers three cycles after its decision and
       a re-send two cycles after C4, both before a pass on the slot can be
       decided (design description, section Holds). A new completing head now
       waits one cycle for its answer, so most results leave 38 cycles after
       ``tlast`` instead of 37.
     - every ``lockstep`` row, ``burst`` and ``latency``; the checker
       assertions ``a_answer_registered``, ``a_decided_slot_not_pending`` and
       ``a_unanswered_pass_not_taken``; ``make model``
   * - ``smoke`` at 304000 ps. The two contributions of slot 1, seq 3 wait at
       the lane 0 head (count 0) and the lane 1 head (count 1, completing),
       and the lane 1 head is new in that cycle. Its answer is still for the
       lane's previous query, so the merge is held, the lane 0 head goes
       alone, and the completing contribution follows as a pass of its own
       after the fold gap. Seq 5 is split in the same way. A lost merge costs
       a pass and six cycles, not the one cycle that the row above gives.
     - minor
     - Both heads of a merge ask for the same slot and sequence number, so
       the scheduler takes the answer of either lane, and the new completing
       head merges on the answer to the older head. The pass choice still
       starts at registers only. ``a_unanswered_pass_not_taken`` and
       ``a_held_pass_not_taken`` accept a merged pass that is answered through
       the other lane. Both merges of ``smoke`` are back at 304000 ps and
       451000 ps, and its mean latency is 42.0 cycles again (42.5 with the
       split). The ``lockstep_pairs`` rows merge 24 pairs that were split.
     - ``smoke``, every ``lockstep`` row, ``latency``, ``burst``; the checker
       assertions ``a_unanswered_pass_not_taken`` and ``a_held_pass_not_taken``
   * - The pipeline model asked no query for a lane without a head, while a
       lane of the design keeps asking for its last head. The only stale
       answer that the model could give was the one right after a pop, which
       the pass spacing covers anyway, so the query compare was never
       exercised. With idle lanes asking for their last head and the compare
       left out, a re-send of slot 0, seq 0 streams under a stalled port while
       lane 0 is idle and its stale query is answered clear. The completing
       contribution of seq 2 then commits into lane 0 and merges at once on
       that answer, and the model reports a result store overwritten under a
       queued send.
     - minor
     - The model keeps the last query of each idle lane, as the design does,
       and a merge takes the answer of either lane. It now finds no error,
       and a copy without the compare fails after 174,398 states. To stay
       within the time limit the model sends a result in one beat instead of
       two, so a stall between the beats of one send is no longer modelled.
       The one-cycle delay of the result descriptor in the design and the
       abort answer are still argued by hand.
     - ``make model`` (``commit_pipeline``)
   * - The argument for the hold said that a completing head behind a re-send
       offered in C4 in cycle c is first answered in c+3, and an abort in c+4.
       A head whose lane last asked for the same slot and sequence number, for
       example the stale query of an earlier contribution of the generation,
       is answered in c+2 already. An abort that repeats the last abort's
       query is answered in c+3.
     - documentation
     - The hold is kept, because the re-send sits in the re-send queue's input
       stage in c+1 and the search covers that stage. Every answer from c+2 on
       is busy, the completing head is visible from c+2 at the earliest and
       the abort request is valid from c+3. The design description now argues
       from these cycles. The design is unchanged.
     - ``teardown_resend``, ``loss_collide``, ``model_resend_race``; the
       checker assertion ``a_no_clear_in_use``

The following cases were worked through the result queue change with no fault
found. Every decision is at least four cycles after the previous one, and the
pending bit of a pushed slot is set two cycles after its decision, so no
busy query misses a descriptor that is still in the scheduler's register.
The teardown walker's flow query covers that register and sees the pending
count from its egress step on. A completing pass and an abort of the same
generation cannot meet, because the slot is done at commit and the walker
aborts only active slots, while a pass of the next generation waits on the
pending bit until the last beat has left. The store still clears the slot in
the cycle after the decision, long before the first group write of its fold,
and a re-send of that seq arriving meanwhile finds the older seq stored and
waits without blocking results. The release is taken at the handshake of the
last beat, so a stall on that beat keeps the slot pending and the beat in the
search. A push of the released slot in the same cycle cannot happen, because
the decision one cycle earlier saw the bit set, and a push and a release of
one flow in one cycle leave its count unchanged. The one reset clears the
ring pointers, bits, counts and stream together. The burst figures of the
microarchitecture (about 60 results waiting, about 480 cycles) agree with the
486 cycles that ``burst`` measures. With the port stalled, a head whose slot
is pending waits, the lanes fill, and everything drains when the port
resumes, as the scratch run above showed. In another scratch copy with the
queue measurement of the model tests skipped, ``model_resend_race`` and
``model_resend_tag`` passed every timing of a duplicate around the completing
pass, including the cycle in which the descriptor is still in the register,
and ``model_order`` and ``model_queue_hold`` failed only on their checks that
a lane stops, with no result mismatch. The checks run for this review
were ``make lint``, ``make elab`` and the top-level list in the simulator.
At the change, 39 tests passed and the five above failed. After their
rework, the five pass.

Host transport
--------------

The transport's plan was reviewed in the same way before its RTL, by a
reviewer who read only the requirements and the plan and worked ordinary
traffic, losses, full queues, errors, resets and the budgets through it. The
Murphi models of the protocol and of both state pipelines then found five more
cases, which close the table. A test named here is in
``dv/rdma/tests/peer.list`` unless the column says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The host stops reading completions, a QP's eight work requests are
       acknowledged but cannot complete, and a ninth post is refused. Its error
       completion can be neither queued nor held. With one free entry, both
       pipelines could also claim it in the same cycle.
     - serious
     - One completion credit count shared by both pipelines and refused posts,
       taken where the producer decides. The work-request input is held while
       no credit is left, and a refusal is outside its QP's completion order.
     - ``rdma_t1_refused_post_full_cq``; the credit assertions of the control
       checker
   * - A receiver whose host holds completions: the sender marks the held PSN
       lost, the receiver drops the re-send as a duplicate, and the sender
       exhausts its retries although everything was delivered.
     - serious
     - A held ACK syndrome. It marks the cumulative PSN acknowledged without
       moving ``snd_una``, restarts the timer and clears the retry count, and
       an ACK is due when a held ``rcv_nxt`` moves on.
     - ``rdma_t2_held_ack_receiver``, ``rdma_t2_held_ack_sender``
   * - A PSN is marked lost while its first copy is delayed, its re-send read
       waits for buffer room, the original is acknowledged and the work request
       completes, and the stale read is issued on freed host memory.
     - serious
     - A work request completes only when every read issued for it has
       returned, and a read error on an acknowledged PSN is counted and
       dropped.
     - ``rdma_t3_late_read_after_ack``
   * - PSN 20 of one work request is delivered and PSN 21 of the next is
       NAKed, and the error went to the first outstanding request.
     - minor
     - A NAK first acts as an ACK for its cumulative PSN, then the request
       holding the NAKed PSN gets the error and every other outstanding one is
       flushed, in posting order.
     - ``rdma_t4_nak_attribution``
   * - The timer scan reads a QP's deadline one cycle after an ACK moves
       ``snd_una``, and the expiry would mark the new window lost.
     - minor
     - The expiry carries the timer's epoch and is checked again against the
       QP's state inside the pipeline.
     - ``rdma_t5_ack_expiry_race``
   * - Post, send, ACK and completion took four requester operations per
       32-byte message, every slot of the budget.
     - minor
     - An ACK queues the completion that it causes when credit is there, and
       returning reads are counters, not operations.
     - ``rdma_t6_small_messages``; ``small_messages`` in
       ``dv/rdma/tests/top.list``
   * - The plan placed ACK building in the pipeline in one place and beside it
       in another, and answered a duplicate of an unplaced packet.
     - minor
     - Building an ACK reads flops and is not an operation, the owed flags sit
       beside the pipeline, and a duplicate that is seen but not placed gets no
       ACK.
     - ``rdma_t7_duplicate_unplaced``
   * - Finding the work request of a lost PSN needed a search of the send
       queue.
     - minor
     - The QP's state keeps the work request of every PSN of its window.
     - ``rdma_t8_retransmit_each_wr``
   * - A drop for QP 5 reads its state, a setup writes it a cycle later, and
       the drop writes stale state back.
     - minor
     - Setup and reset are operations of both pipelines.
     - ``rdma_t9_setup_after_packet``
   * - Only one of the two state pipelines was to be model-checked.
     - minor
     - Both pipelines are modelled cycle by cycle.
     - ``make model``
   * - ACKs could wait behind a data packet's placement or be lost at a full
       ACK queue.
     - minor
     - ``tready`` also drops while the ACK queue is full, and an ACK waits only
       for the header flops, never for a placement.
     - ``rdma_t11_ack_queue_full``
   * - PSNs 10 to 12 of one message arrive as 12, 10, 11, and the receiver
       could not check a packet against its place in the message.
     - minor
     - Every data header carries the packet's offset in its message, and each
       inconsistent kind gets a NAK for an invalid request.
     - ``rdma_t12_inconsistent_headers``
   * - The small-packet receive figure assumed a peer never sends faster than
       one packet every four cycles, but retransmissions after an expiry leave
       back to back.
     - minor
     - The target keeps one packet every four cycles, and faster bursts may
       lower ``tready`` but lose nothing.
     - ``rdma_t13_small_retransmit_burst``
   * - With the held ACK alone, a held window is wholly acknowledged, later
       expiries have nothing to send, and the sender still gives up. The same
       happens when the held PSN was already SACKed.
     - serious
     - An expiry that finds the whole window acknowledged sends ``snd_una``
       once more as a probe, which the peer answers with a held ACK.
     - ``rdma_model_1_hold_probe``, ``rdma_model_2_hold_after_sack``
   * - A post issued with one credit left, the responder took that credit in
       the same cycle, and the post's refusal found none.
     - serious
     - A post reserves its credit when it issues and gives it back when it is
       accepted.
     - ``rdma_model_3_credit_race``
   * - An error flush completed a work request whose read was still in flight.
     - serious
     - A flush waits for the work request's reads as a normal completion does.
     - ``rdma_model_4_flush_waits_read``
   * - Two sends on one QP in consecutive cycles, or an operation issued two
       cycles after a NAK of its QP, decided from stale state.
     - serious
     - Forwards from the write stage to the decide stage and to the read.
     - ``rdma_model_5_back_to_back_sends``, ``rdma_model_6_op_after_nak``
   * - A PSN placed in the cycle that the QP's owed ACK leaves was never
       SACKed when the clear won.
     - minor
     - A set in the cycle of a clear wins.
     - ``rdma_model_7_owed_ack_race``
   * - A QP reset while its receive side held a completion for credit
       dropped the completion, and a completion operation queued behind the
       reset found no state.
     - minor
     - A completion operation for a QP in reset does nothing, and the reset
       command finishes only once the QP's placement reports have returned.
     - ``rdma_model_8_reset_held_completion``
