Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
read only the requirements and the plan. They worked concrete cases through
the plan and reported the faults they could show. A second review of the plan
added four more cases. The table keeps each case, how serious it was, what
changed in the design, and the test that covers it. A test named here is in
``dv/tests/top.list`` unless the column says otherwise.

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
     - The result queue holds eight descriptors, counting passes still in the
       fold, and result packets follow each other without gaps.
     - ``lockstep_pairs`` (every flow with two workers), which passes in the
       simulator and fails in Verilator with a few cycles of ``tready`` low,
       listed as a known issue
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
     - ``teardown_stalled``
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
     - The hold counts only sends of another sequence number.
     - ``model_resend_race``
