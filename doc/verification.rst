Elgon-INA verification
======================

The block is verified at its ports by one class-based testbench (``dv/tb/``).
Drivers put contribution frames on the two lanes, hold the result port's
``tready`` and run APB transfers. A port monitor sees every ``tlast``
handshake in commit order (lane 0 first in a tie) and hands the frame to the
reference model, which classifies it with the rules of the interface
specification, keeps the flow and slot tables and replays the summation order
with the host's binary32 arithmetic through DPI-C. The scoreboard compares
every result packet, bit for bit, with the packet that the model expects, and
the register layer checks every counter against the model. The model and the
tests were written from the interface specification alone. The bound checker
modules of the RTL run in every test with their assertions on.

The testbench top checks the control outputs on every rising edge of every
test. While the block is in reset, which lasts up to and including the second
edge that samples ``rst_n`` high, ``s0_axis_tready``, ``s1_axis_tready``,
``m_axis_tvalid``, ``pready`` and ``irq`` must be low, as the interface
specification states (section Clock and reset). From the third edge on, these
five, ``m_axis_tlast`` and ``pslverr`` must be 0 or 1. ``m_axis_tdata``,
``m_axis_tuser`` and ``m_axis_tdest`` must have no unknown bit while
``tvalid`` is high, and ``prdata`` none in the access phase of a read. The
specification gives no value for ``m_axis_tlast`` and ``pslverr`` in reset,
so they are not checked there. A fault fails the test with ``$error``.

Tests are named in ``dv/tests/top.list`` and run with a fixed seed each. The
same testbench runs in the team's simulator (``make test``) and in Verilator,
which measures coverage (``make coverage``).

Test plan
---------

Every feature and corner case of the requirements is listed below with the
tests that check it and the cover point that shows the stimulus happened. A
cover point is written as covergroup.coverpoint (or cross), and its bins are
listed in the next section.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Feature or case
     - Tests
     - Cover point
   * - Lockstep allreduce at line rate on eight flows of 2 to 64 workers,
       no lane ``tready`` deassertion over 20,000 contributions
     - ``lockstep``, ``lockstep_two``, ``lockstep_pairs``,
       ``lockstep_wide``, ``lockstep_ladder``, ``lockstep_large``,
       ``lockstep_workers``, ``lockstep_ladder_large`` and their seeds (see
       Line rate and latency)
     - ``flow_shape_cg.window_cp``, ``flow_shape_cg.group_cp``
   * - Latency from the completing ``tlast`` to the first result beat,
       unloaded and with both lanes saturated, and the two-worker burst
     - ``latency``, ``burst``, every ``lockstep`` row
     - ``packet_cg.back_to_back_cp``
   * - Ill-conditioned sums over 60 binades, checked against exact rational
       sums
     - ``illcond`` (with the exact-sum script)
     - ``value_cg.value_cp``
   * - Summation order: commit order, phase rotation and fold tree
     - ``order``, ``corner``, ``model_order``
     - ``merge_cg.gap_completes``
   * - Classification of every commit by slot state (new, duplicate,
       retransmit, stale, too new, before and after slot reuse)
     - ``drops``, ``cover_rows``, ``loss_directed``, ``model_drops``,
       ``model_stale_done``
     - ``classification_cg.row_cp``, ``classification_cg.lane_cp``
   * - Both lanes end a frame in the same cycle, lane 0 commits first
     - ``corner``, ``cover_rows``, ``loss_collide``, ``model_forward``
     - ``lane_pair_cg.relation_applied``,
       ``lane_pair_cg.complete_retransmit_cp``
   * - Merged passes of two contributions of one slot
     - ``lockstep``, ``corner``, ``model_fold_gap``
     - ``merge_cg.gap_completes``
   * - Retransmit after completion, answered with a unicast re-send, before
       and after the slot is reused
     - ``drops``, ``corner``, ``cover_egress``, ``loss_random``,
       ``model_resend_active``, ``model_resend_race``, ``model_resend_tag``
     - ``resend_cg.generation_port``,
       ``classification_cg.row_cp`` (``done_retransmit``,
       ``active_retransmit``)
   * - A retransmit that finds the re-send queue full is dropped and counted
     - ``storm``, ``loss_storm``
     - ``drop_cg.reason_cp`` (``resend_full``)
   * - A bad frame that would have completed the mask
     - ``drops``, ``loss``
     - ``bad_frame_cg.would_cp``
   * - Bad and malformed frames leave no trace
     - ``drops``, ``loss``, ``cover_rows``
     - ``frame_error_cg.kind_cp``
   * - Every drop reason, and its counter
     - ``drops``, ``loss``, ``storm``, ``cover_rows``
     - ``drop_cg.reason_cp``, ``counter_cg.counter_cp``
   * - Sequence wrap at 2^24 inside a window, at reuse, for re-sends and for
       stale and too-new frames
     - ``lockstep``, ``cover_wrap``, ``loss_directed``, ``model_wrap``
     - ``wrap_cg.kind_cp``
   * - Signed-zero sums: all ``-0`` gives ``-0``, mixed zeros give ``+0``
     - ``corner``, ``cover_values``
     - ``value_cg.value_group`` (``neg_zero``, ``mixed_zero``)
   * - inf minus inf and NaN inputs in each element group, invalid flag on
       results, re-sends and aborted results
     - ``corner``, ``cover_values``
     - ``value_cg.value_group``, ``packet_cg.kind_invalid``
   * - Overflow of a partial sum stays infinite, subnormal sums
     - ``corner``
     - ``value_cg.value_group`` (``overflow``, ``subnormal``)
   * - Teardown of half-full slots while other flows run, and alone
     - ``teardown``, ``teardown_traffic``, ``cover_values``
     - ``teardown_cg.contributors_others``
   * - Teardown against queued re-sends, a stalled port and a setup of the
       freed range
     - ``teardown_resend``, ``teardown_stalled``, ``setup_draining``,
       ``registers``
     - ``teardown_cg.stalled_cp``
   * - A teardown that meets a commit of its flow still waiting in C4 for
       its verdict
     - ``teardown_c4``
     - ``teardown_meet_cg.applied_cp``
   * - A command that completes in the cycle in which a teardown finishes
     - ``cover_release``
     - ``interrupt_cg.source_cp``
   * - Late packets of an old job after a flow is set up again
     - ``stale_job``
     - ``classification_cg.row_cp`` (``fresh_stale``)
   * - Backpressure on the result port on every beat and packet kind
     - ``backpressure``, ``cover_egress``, ``model_queue_hold``
     - ``egress_stall_cg.kind_where``, ``stall_length_cg.length_cp``
   * - Lane ``tready`` low only when every buffer entry is full
     - ``backpressure``, ``model_queue_hold``
     - ``lane_hold_cg.lane_cp``
   * - A completing pass held while its slot's previous result waits on a
       stalled port, with a re-send, a teardown or another slot's
       contributions behind it (see `Holds with the result port stalled`_)
     - ``model_resend_race``, ``model_resend_tag``, ``model_order``,
       ``model_queue_hold``, ``teardown_stalled``
     - ``lane_hold_cg.lane_cp``
   * - Setup checks in their order, command refusals, interrupts
     - ``registers``, ``regs``
     - ``command_cg.status_cp``, ``interrupt_cg.source_cp``
   * - APB access rules and transfer errors
     - ``registers``, ``regs``
     - ``apb_cg.write_error``
   * - Reset in mid-traffic, with every port quiet, and an access in the first
       cycle after it
     - ``reset``, ``reset_traffic``, ``cover_wrap``
     - ``reset_cg.lane_cp``, ``reset_cg.packet_cp``, ``reset_cg.apb_cp``
   * - Loss and retransmission on both lanes: every contribution applied
       once, every worker gets every result, no slot reused early
     - ``loss``, ``loss_random``, ``loss_random_two``, ``loss_directed``
     - ``classification_cg.row_cp``
   * - Features that meet in one run: self-clocked traffic on both lanes with
       loss, duplicates, bad and malformed frames, same-slot pairs that end in
       one cycle, flows across the sequence wrap, long result-port stalls and
       lane bubbles. Counters, status and the interrupt are checked during
       traffic, and the packet counters are cleared while a result waits on
       a stalled port. Half-full flows are torn down, one or two at a time and
       some two to five cycles after a tlast of the flow, and setups against
       a draining flow are refused. Each number is set up again with a later
       start and then meets late packets of the old job. A slot may be reused
       once the worker holds the previous result from a re-send, which can
       leave before the multicast result.
     - ``mix_traffic`` and its seeds
     - ``lane_pair_cg.relation_applied``,
       ``teardown_cg.contributors_others``, ``bad_frame_cg.would_cp``
   * - The same traffic cut by a reset in mid-frame, while a flow drains
       behind a stalled result port, or with a setup op in flight, followed by
       a frame on each lane and an APB read in the first cycle that the
       interface specification allows, and by traffic on new flows
     - ``mix_reset`` and its seeds
     - ``reset_cg.lane_cp``, ``reset_cg.packet_cp``
   * - The same traffic on four small flows near the sequence wrap, with
       frames of one slot on both lanes every few cycles, so that merged
       passes and the commit forward path meet loss, teardown and stalls
     - ``mix_pairs`` and its seeds
     - ``lane_pair_cg.relation_applied``, ``merge_cg.gap_completes``

Line rate and latency
---------------------

The ``lockstep`` test measures use cases 1 and 2 of the requirements in one
run. It sets up eight flows. By default each has a window drawn from 2 to 16,
so that the eight ranges always fit in the 128 slots. Three flows in four get
a group mask of ranks 0 to *G* - 1, and the others *G* ranks drawn from all
64. One flow starts three windows before the sequence wrap at 2^24.

The workers are self-clocked. A worker sends seq + *W* only after it holds the
result of seq. Whenever a lane driver has finished a frame, it takes the next
contribution from a random flow that has a worker ready, and from a random
ready worker of that flow, so the workers of every flow are spread at random
over both lanes. With ``+pick=workers`` it takes a random ready worker of all
the flows instead, so that a flow's share of the traffic grows with its group,
as it does with real lockstep workers. Frames follow each other on a lane
without idle cycles, and the result port's ``tready`` is held high for the
whole run. The budget is the number of contributions handed to the lanes
before the workers begin to stop. After that, the workers finish every
sequence that one of them has started, so a run sends somewhat more than its
budget. In that tail the workers that are ahead have stopped, and nearly every
contribution still sent completes a slot. With two-worker groups this makes
results faster than the result port can send them, which is the burst that the
interface specification describes (section Latency).

The ``+groups`` argument chooses the group sizes of the eight flows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``+groups``
     - Group sizes
   * - ``mixed`` (default)
     - 2, 64 and six sizes drawn from 3 to 48
   * - ``pairs``
     - 2 in every flow, which loads the result port to 8/9 at line rate
   * - ``wide``
     - 64 in every flow
   * - ``ladder``
     - 2, 3, 4, 8, 16, 32, 48 and 64

With ``+windows=large`` the windows are 64 and 32 for two of the flows and
2 to 16 for the other six, drawn so that the eight ranges fit in the 128
slots, and shuffled over the flows. Two windows of 64 would leave no slots for
the others.

The rows of ``dv/tests/top.list`` that run it are these.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Row
     - ``+groups``
     - Seed
     - Budget
   * - ``lockstep``
     - ``mixed``
     - 7
     - 20,000
   * - ``lockstep_two``
     - ``mixed``
     - 2
     - 4,000
   * - ``lockstep_pairs``, ``lockstep_pairs_2``, ``lockstep_pairs_3``
     - ``pairs``
     - 3, 62, 63
     - 20,000
   * - ``lockstep_wide``, ``lockstep_wide_2``, ``lockstep_wide_3``
     - ``wide``
     - 64, 65, 66
     - 20,000
   * - ``lockstep_ladder``, ``lockstep_ladder_2``, ``lockstep_ladder_3``
     - ``ladder``
     - 67, 68, 69
     - 20,000
   * - ``lockstep_large``, ``lockstep_large_2``, ``lockstep_large_3``
     - ``mixed``, with ``+windows=large``
     - 81, 82, 83
     - 20,000
   * - ``lockstep_workers``, ``lockstep_workers_2``, ``lockstep_workers_3``
     - ``mixed``, with ``+pick=workers``
     - 84, 85, 86
     - 20,000
   * - ``lockstep_ladder_large``, ``lockstep_ladder_large_2``,
       ``lockstep_ladder_large_3``
     - ``ladder``, with ``+windows=large`` and ``+pick=workers``
     - 87, 88, 89
     - 20,000

A run fails on any of the following.

* A lane deassertion. A deassertion cycle of a lane is a rising clock edge at
  which the lane's ``tvalid`` is high and its ``tready`` is low. Cycles are
  counted from the cycle in which the workers start until every result has
  left and 200 more cycles have passed. A driver raises ``tvalid`` in the
  first cycle in which a worker has a contribution for it and holds it
  through the nine beats, so ``tvalid`` high means that the testbench has a
  beat to offer. Cycles with ``tready`` low and ``tvalid`` low are counted as
  well and must also be zero, because the interface specification (section
  Contribution frames) lets ``tready`` fall only when all four buffer entries
  are full.
* A result whose data, bitmap or invalid flag differs in any bit from the
  model's, a result that the model does not expect, or one that it expects
  and never sees.
* Counts that disagree. The results must number exactly the sum, over the
  flows, of the contributions sent divided by the group size, both in the
  model and on the result port. Every contribution must be committed as new
  or completing, and no re-send or aborted result may appear. The drop
  counters are read and compared with the model.
* A result latency above 128 cycles. Latency is counted in clock cycles from
  the ``tlast`` handshake of the completing contribution to the first beat of
  its result, as the interface specification defines it (section Latency),
  and every result is measured.
* The testbench watchdog, which ends a run after 20,000 cycles without a
  handshake, for example when a worker never gets its result.

Each run prints its figures on lines that begin with ``line rate:``. They give
the contributions sent and the results seen, the deassertion cycles of each
lane and how many of them came before the budget was reached, the cycles with
``tready`` low of each lane out of the cycles counted, and the minimum, mean
and maximum latency with the count of results above 128 cycles. The maximum
and the count are given again for the results whose completing contribution
ended before the budget was reached and for those after it. A deassertion
prints its cycle, the lane, the number of results awaited and the result
packet on the port at that moment.

Results
~~~~~~~

The simulator's figures come from ``make test``. The Verilator figures come
from the whole list run in Verilator by ``dv/run_tests.sh`` with
``SIM_MODE=verilator``, which is how ``make coverage`` runs it, but without the
coverage build. Both runs ran two tests at a time, each on one core of a
shared machine, so the wall times vary with its load. Latency is in cycles.

In the simulator:

.. list-table::
   :header-rows: 1
   :widths: 20 11 9 11 13 12 10 14

   * - Row
     - Contributions
     - Results
     - Deassertions, lane 0 and 1
     - Latency min, mean, max
     - Max before and after the budget
     - Over 128 before and after
     - Wall time, outcome

   * - ``lockstep``
     - 20,482
     - 2,277
     - 0 and 0
     - 37, 40.0, 67
     - 53 and 67
     - 0 and 0
     - 27 s, pass
   * - ``lockstep_two``
     - 4,667
     - 421
     - 0 and 0
     - 37, 39.8, 48
     - 46 and 48
     - 0 and 0
     - 11 s, pass
   * - ``lockstep_pairs``
     - 20,018
     - 10,009
     - 0 and 0
     - 37, 48.3, 102
     - 91 and 102
     - 0 and 0
     - 29 s, pass
   * - ``lockstep_pairs_2``
     - 20,024
     - 10,012
     - 0 and 0
     - 37, 49.0, 128
     - 113 and 128
     - 0 and 0
     - 26 s, pass
   * - ``lockstep_pairs_3``
     - 20,022
     - 10,011
     - 0 and 0
     - 37, 50.7, 124
     - 108 and 124
     - 0 and 0
     - 34 s, pass
   * - ``lockstep_wide``
     - 20,736
     - 324
     - 0 and 0
     - 37, 39.8, 52
     - 48 and 52
     - 0 and 0
     - 32 s, pass
   * - ``lockstep_wide_2``
     - 20,992
     - 328
     - 0 and 0
     - 37, 39.7, 48
     - 46 and 48
     - 0 and 0
     - 29 s, pass
   * - ``lockstep_wide_3``
     - 21,248
     - 332
     - 0 and 0
     - 37, 39.6, 49
     - 46 and 49
     - 0 and 0
     - 25 s, pass
   * - ``lockstep_ladder``
     - 20,418
     - 3,259
     - 0 and 0
     - 37, 40.3, 53
     - 53 and 48
     - 0 and 0
     - 17 s, pass
   * - ``lockstep_ladder_2``
     - 20,324
     - 3,355
     - 0 and 0
     - 37, 40.4, 55
     - 55 and 48
     - 0 and 0
     - 19 s, pass
   * - ``lockstep_ladder_3``
     - 20,228
     - 3,344
     - 0 and 0
     - 37, 40.3, 62
     - 62 and 52
     - 0 and 0
     - 14 s, pass
   * - ``lockstep_large``
     - 21,496
     - 2,008
     - 0 and 0
     - 37, 40.0, 55
     - 48 and 55
     - 0 and 0
     - 17 s, pass
   * - ``lockstep_large_2``
     - 21,567
     - 2,735
     - 0 and 0
     - 37, 40.0, 49
     - 49 and 48
     - 0 and 0
     - 21 s, pass
   * - ``lockstep_large_3``
     - 21,673
     - 2,275
     - 0 and 0
     - 37, 40.1, 87
     - 54 and 87
     - 0 and 0
     - 21 s, pass
   * - ``lockstep_workers``
     - 20,485
     - 1,175
     - 0 and 0
     - 37, 39.8, 62
     - 48 and 62
     - 0 and 0
     - 15 s, pass
   * - ``lockstep_workers_2``
     - 20,508
     - 867
     - 0 and 0
     - 37, 40.1, 75
     - 46 and 75
     - 0 and 0
     - 21 s, pass
   * - ``lockstep_workers_3``
     - 20,397
     - 898
     - 0 and 0
     - 38, 39.7, 52
     - 48 and 52
     - 0 and 0
     - 18 s, pass
   * - ``lockstep_ladder_large``
     - 20,206
     - 1,041
     - 0 and 0
     - 37, 41.1, 132
     - 60 and 132
     - 0 and 1
     - 12 s, fail
   * - ``lockstep_ladder_large_2``
     - 21,167
     - 1,090
     - 0 and 0
     - 37, 39.8, 60
     - 48 and 60
     - 0 and 0
     - 12 s, pass
   * - ``lockstep_ladder_large_3``
     - 21,636
     - 846
     - 0 and 0
     - 37, 40.0, 88
     - 46 and 88
     - 0 and 0
     - 17 s, pass

In Verilator:

.. list-table::
   :header-rows: 1
   :widths: 20 11 9 11 13 12 10 14

   * - Row
     - Contributions
     - Results
     - Deassertions, lane 0 and 1
     - Latency min, mean, max
     - Max before and after the budget
     - Over 128 before and after
     - Wall time, outcome

   * - ``lockstep``
     - 20,671
     - 1,889
     - 0 and 0
     - 37, 39.9, 53
     - 53 and 53
     - 0 and 0
     - 26 s, pass
   * - ``lockstep_two``
     - 5,212
     - 452
     - 0 and 0
     - 37, 39.9, 48
     - 48 and 46
     - 0 and 0
     - 7 s, pass
   * - ``lockstep_pairs``
     - 20,030
     - 10,015
     - 0 and 0
     - 37, 49.4, 157
     - 98 and 157
     - 0 and 8
     - 28 s, fail
   * - ``lockstep_pairs_2``
     - 20,010
     - 10,005
     - 0 and 0
     - 37, 49.0, 95
     - 93 and 95
     - 0 and 0
     - 39 s, pass
   * - ``lockstep_pairs_3``
     - 20,038
     - 10,019
     - 0 and 0
     - 37, 51.1, 182
     - 112 and 182
     - 0 and 15
     - 159 s, fail
   * - ``lockstep_wide``
     - 21,440
     - 335
     - 0 and 0
     - 37, 39.6, 48
     - 46 and 48
     - 0 and 0
     - 163 s, pass
   * - ``lockstep_wide_2``
     - 20,992
     - 328
     - 0 and 0
     - 37, 39.7, 48
     - 46 and 48
     - 0 and 0
     - 95 s, pass
   * - ``lockstep_wide_3``
     - 21,504
     - 336
     - 0 and 0
     - 37, 39.8, 46
     - 46 and 46
     - 0 and 0
     - 79 s, pass
   * - ``lockstep_ladder``
     - 20,403
     - 3,280
     - 0 and 0
     - 37, 40.2, 55
     - 55 and 46
     - 0 and 0
     - 21 s, pass
   * - ``lockstep_ladder_2``
     - 20,296
     - 3,204
     - 0 and 0
     - 37, 40.3, 60
     - 54 and 60
     - 0 and 0
     - 20 s, pass
   * - ``lockstep_ladder_3``
     - 20,186
     - 3,304
     - 0 and 0
     - 37, 40.3, 55
     - 55 and 43
     - 0 and 0
     - 20 s, pass
   * - ``lockstep_large``
     - 20,633
     - 1,979
     - 0 and 0
     - 37, 40.1, 53
     - 53 and 53
     - 0 and 0
     - 20 s, pass
   * - ``lockstep_large_2``
     - 20,908
     - 2,114
     - 0 and 0
     - 37, 39.9, 53
     - 48 and 53
     - 0 and 0
     - 26 s, pass
   * - ``lockstep_large_3``
     - 20,954
     - 2,254
     - 0 and 0
     - 37, 40.1, 53
     - 53 and 53
     - 0 and 0
     - 28 s, pass
   * - ``lockstep_workers``
     - 20,414
     - 767
     - 0 and 0
     - 37, 40.2, 91
     - 48 and 91
     - 0 and 0
     - 36 s, pass
   * - ``lockstep_workers_2``
     - 20,428
     - 716
     - 0 and 0
     - 38, 39.9, 75
     - 46 and 75
     - 0 and 0
     - 32 s, pass
   * - ``lockstep_workers_3``
     - 20,373
     - 836
     - 0 and 0
     - 37, 39.7, 52
     - 46 and 52
     - 0 and 0
     - 29 s, pass
   * - ``lockstep_ladder_large``
     - 20,608
     - 953
     - 0 and 0
     - 37, 39.8, 59
     - 46 and 59
     - 0 and 0
     - 29 s, pass
   * - ``lockstep_ladder_large_2``
     - 21,123
     - 999
     - 0 and 0
     - 37, 39.8, 51
     - 46 and 51
     - 0 and 0
     - 26 s, pass
   * - ``lockstep_ladder_large_3``
     - 22,330
     - 879
     - 0 and 0
     - 38, 39.7, 53
     - 46 and 53
     - 0 and 0
     - 26 s, pass

No row lowers lane ``tready`` in either simulator, and every result matches
the model bit for bit. Every result whose completing contribution ended
before the budget was reached left within 128 cycles, at most 113 cycles
after its ``tlast``. The rows that fail, fail on latency alone, in the tail
after the budget: ``lockstep_ladder_large`` in the simulator, and
``lockstep_pairs`` and ``lockstep_pairs_3`` in Verilator, whose random stream
gives other traffic. There the results of the last slots queue behind each
other at the result port, up to 182 cycles. In ``lockstep_ladder_large`` they
are the last sequences of an eight-worker flow with a window of 64, and one
result leaves 132 cycles after its ``tlast``. These three rows are listed as
known failures.

Cover points
------------

The covergroups are in ``dv/tb/ina_tb_cover.sv``. They are sampled from the
ports: commits at their ``tlast`` handshake with the model's verdict and the
slot state before it, result packets as the monitor assembles them from the
result port, and APB transfers when they complete. A merge cannot be seen at
the ports, so ``merge_cg`` records its opportunity, two consecutive
contributions of one slot generation from different lanes ending at most eight
cycles apart. An element group is 16 elements (result beats 2 *g* and
2 *g* + 1).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Covergroup
     - Bins
   * - ``classification_cg``
     - One bin for each row of the classification table, split by the slot
       state that decided it (fresh, active, active with the previous result
       held, done, reused), and the four drops made before the slot is read.
       Lane 0 and lane 1.
   * - ``lane_pair_cg``
     - Frames ending on both lanes in one cycle: same slot, same flow or
       other flows, crossed with which of the two were applied. A completing
       contribution on lane 0 with a retransmit of its slot on lane 1.
   * - ``merge_cg``
     - Gap between the two contributions (same cycle, 1 to 4, 5 to 8 cycles)
       crossed with whether the second completes the slot.
   * - ``resend_cg``
     - Retransmit before or after slot reuse, crossed with the result port
       idle, streaming or stalled at its commit.
   * - ``teardown_cg``
     - Aborted results with one contributor, several, or all but one,
       crossed with whether other flows are active. Aborted results that were
       stalled on the port.
   * - ``teardown_meet_cg``
     - Two frames of one flow that end in one cycle on both lanes, and where
       a teardown written around them lands: before both, between them, or
       after both.
   * - ``drop_cg``, ``frame_error_cg``, ``bad_frame_cg``
     - Every drop reason (the re-send queue overflow from its counter). Short,
       long, flow out of range, rank out of range, bad and malformed. A bad
       frame that would have added a rank or completed the mask.
   * - ``wrap_cg``
     - Fresh slot, reuse, retransmit, stale and too new where serial and
       numeric order differ. Results of sequence 2^24 - 1 and 0.
   * - ``value_cg``
     - Result element ``-0``, ``+0`` from mixed zeros, NaN from inf minus
       inf, NaN from a NaN input, infinity from finite inputs, subnormal,
       crossed with the four element groups.
   * - ``packet_cg``, ``flow_shape_cg``
     - Result, re-send and aborted result with and without the invalid flag.
       Packets that start right after the previous one. Windows 2 to 64 and
       groups of one, two, several and 64 ranks with results.
   * - ``egress_stall_cg``, ``stall_length_cg``, ``lane_hold_cg``
     - Result port stalls on the first, an inner and the last beat of each
       packet kind, and their length (1, 2 to 7, 8 to 63, 64 or more
       cycles). Lane ``tready`` held low under a valid beat on each lane.
   * - ``command_cg``, ``apb_cg``, ``interrupt_cg``, ``counter_cg``
     - Setup and teardown, every status code. Reads and writes with and
       without ``pslverr``. Each interrupt source. Each counter read non-zero.
   * - ``reset_cg``
     - Reset asserted with a lane mid-frame or quiet, a result packet open or
       not, and an APB transfer in flight or not.

Holds with the result port stalled
----------------------------------

The result queue has a place for every slot, so it never fills and there is
no hold for room in it. With the result port stalled, a completing or abort
pass waits only for the busy hold, and the tests that need a held completing
contribution reach it that way. They stall the port, complete a slot, and then
send the next generation of the same slot, whose completing contribution waits
at its lane head for the pending result. Workers that follow the protocol
would wait for that result first, so this stimulus is outside the protocol
but inside the classification rules. Each test checks at the lane ports that
the hold happened: the lane behind the held head fills and its ``tready``
falls while the port is stalled, so the test fails if the stimulus stops
reaching its case.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - Case
     - How the hold is reached
   * - ``model_resend_race``
     - A copy of the completing contribution commits while the completing
       pass waits, and the pass must not wait for the re-send of its own
       sequence number.
     - The pending result of seq - 2 holds the completing pass of seq.
       Frames of a one-worker flow fill the lane behind it.
   * - ``model_resend_tag``
     - A re-send of q + 2, or of q, is queued while the result store still
       holds q and the completing pass of q + 2 waits.
     - The pending result of q holds the completing pass of q + 2.
   * - ``model_order``
     - Flow B's first contributions wait on lane 0 behind flow A's held
       completing head while the rest of B arrives on lane 1.
     - The pending result of A's previous generation in the same slot holds
       A's head. Both lanes must stop.
   * - ``model_queue_hold``
     - The hold for room in the result queue. It no longer exists and cannot
       be reached, because a push into a full queue would need a 129th
       pending slot. The test keeps the nearest case: four flows run past
       their windows against a stalled port, their completing heads wait for
       the busy hold, both lanes fill, and every result arrives once the
       port resumes.
     - Each flow's seq + W waits for the pending result of seq.
   * - ``teardown_stalled``
     - A completing contribution of a torn-down flow still waits in a lane
       while no send of the flow is queued, so only the rule on waiting
       contributions keeps the flow draining. The earlier form, with the
       contribution at the head of its lane, can no longer occur, because a
       busy hold on a head always has a send of the head's own flow queued.
     - The contribution waits on lane 0 behind flow 50's seq 4, which waits
       for the pending result of seq 0 in its slot. Lane 0 must stop.

Teardown against a commit in C4
-------------------------------

The teardown walker's lanes step waits while an applied contribution of its
flow sits in a lane, and also for one cycle on a commit of the flow that read
it as active and is in C4, because that contribution shows as waiting only
from the cycle after its verdict. The wait is hit only when the flow turns
draining in the cycle right after such a commit's flow table read, so
``teardown_c4`` sweeps the teardown write across the cycles around two frames
of one flow. We send rank 1's completing frame of seq *s* + 2 on lane 0 and
rank 0's first frame of seq *s* + 3 on lane 1 so that both end in one cycle,
and the flow table reads them in consecutive cycles. Slot *s* is held by a
queued re-send of seq *s* with the result port stalled, so an applied frame
stays in its lane while the walker looks. The sweep writes the teardown from
14 cycles before the frames' ``tlast`` to 4 cycles after it, one round for
each offset, with a new setup of the flow each round.

The interface specification places a command at a point in the commit order
but leaves the cycle open while the frames are on their way. The model
therefore takes the teardown at its ``CMD`` write, and the test reads from
``CNT_DROP_INACTIVE`` how many of the two frames the block applied. Where the
block applied more, the model withdraws its aborted results and commits those
frames again before the teardown, in commit order. The test fails when the
block drops a frame whose ``tlast`` came before the ``CMD`` write, or applies
one whose ``tlast`` came after a ``CMD_STATUS`` read had already shown the
command done. Every result, re-send and aborted result then goes through the
scoreboard, and the counters are checked at the end.

The round in which the block applies the lane 0 frame and drops the lane 1
frame is the one that reaches the wait, because the drain then took effect
between the two reads and the walker reaches its lanes step two cycles later,
with the lane 0 frame in C4. It is the ``walker_waits_on_c4_verdict`` bin of
``teardown_meet_cg``, and the test fails when no round hits it. In ``make
test`` (seed 28) that is the round that writes the teardown one cycle before
the ``tlast``.

We checked once that the test needs the wait. In a copy of ``rtl/`` and
``dv/``, the C4 term was taken out of the lanes condition of the walker
(``lanes_busy = verdict_flow_busy;`` in ``ina_teardown`` became ``lanes_busy =
1'b0;``). In the copy we ran ``dv/run_tests.sh list out``, with ``list``
holding the ``teardown_c4`` row of ``dv/tests/top.list``, in the simulator.
The copy failed in the round above. The walker released the flow while the
completing contribution still waited in lane 0, which the commit checker's
``a_release_quiet`` assertion reports, and the testbench found the flow idle
with its result of seq *s* + 2 not yet sent.

Slot and window proofs
----------------------

The slot and window logic is proved with SymbiYosys on the commit unit
(``ina_commit`` with its flow table, slot table, classifier and teardown
walker) at two flows and four slots. Each job of ``formal/sby/`` binds its own
harness module to the unit, and ``formal/sby/run_proofs.sh`` runs every job in
``make formal`` at once, with a limit of 280 s per job. A job passes only when
it ends in PASS, so a time-out, an error or an unreached cover fails the
target.

Each property is also written as concurrent SVA, in two checkers bound to the
unit and listed in ``rtl/ina_sim.f``, so they run in every top-level test of
``make test`` in the simulator and of ``make coverage`` in Verilator. The
commit checker ``ina_commit_chk`` holds the stepwise forms, which look at one
commit or one slot write at a time. The state checker ``ina_commit_state_chk``
(``rtl/commit/``) holds the proofs' own forms at full size, 64 flows and 128
slots with every window from 2 to 64. It builds the same flow view as the
harness from the answers of the control port, keeps a record of the requests
by lane and entry, and keeps a one-at-a-time reference of the slot table like
the ``forward`` harness. Both take the reference's classification and entry
update from one checker-side package, ``ina_commit_reference_chk``. The proof
jobs read neither checker, so these assertions are checked in simulation
only. The last column of the table names
the assertions of both checkers and says where they differ from the proof. To
see that each assertion of the state checker can fail, we broke the RTL line
that it protects in a copy of the design, ran one test row on the copy and saw
the assertion fire.

.. list-table::
   :header-rows: 1
   :widths: 9 27 13 8 12 31

   * - Job
     - What it proves
     - Invariant
     - Size
     - Engine and mode
     - SVA form in the checkers
   * - ``window``
     - A held slot lies in the range of a flow that is set up, keeps its
       generation and its bits until it is done or freed, and moves on only
       to the generation W further on.
     - No slot is reused before its window advances
     - 2 flows, 4 slots
     - Unbounded, k-induction at depth 6 with the lemmas assumed (yices)
     - ``a_held_owned`` (the range test, as proved). The generation rules
       in their stepwise form: ``a_new_generation``, ``a_generation_tag``,
       ``a_generation_step``, ``a_first_generation``,
       ``a_active_keeps_tag``, ``a_bits_kept``, ``a_fresh_from_free``,
       ``a_change_by_commit``.
   * - ``once``
     - For any (flow, seq, rank) that the solver picks, at most one applied
       verdict comes out while its slot holds that generation, and the rank's
       bit stays set meanwhile.
     - A contribution is applied at most once
     - 2 flows, 4 slots
     - Unbounded, k-induction at depth 7 with the lemmas assumed (yices)
     - ``a_applied_once`` and ``a_applied_rank_kept``. Instead of one
       picked contribution, every slot keeps a shadow of the ranks applied
       to its current generation, so every (flow, seq, rank) is checked. The
       shadow follows the latest (flow, seq) applied to the slot. A
       generation that a faulty table kept while another seq was applied to
       its slot would drop out of the shadow, but such a table also
       disagrees with the reference of the ``forward`` row. Stepwise forms:
       ``a_new_rank_clear``,
       ``a_write_keeps_bits``, ``a_bits_kept``.
   * - ``order``
     - Verdicts leave one a cycle in commit order (lane 0 first in a tie),
       each within five cycles of its request, and their stamps count the
       applied ones.
     - Ordering, nothing lost, progress within a bound
     - 2 flows, 4 slots
     - Unbounded, property-directed reachability (abc pdr), no lemmas
     - ``a_one_verdict_lane``, ``a_verdict_requested``,
       ``a_verdict_order``, ``a_verdict_latency``, ``a_stamp_sequence``,
       and ``a_in_flight_bound`` for the bound of six requests between
       request and verdict.
   * - ``complete``
     - A slot is done exactly when its bitmap equals its flow's mask, an
       active slot holds a proper subset of the mask, and a slot turns done
       only with a complete verdict for it.
     - A slot completes exactly when its bitmap equals the group mask
     - 2 flows, 4 slots
     - Unbounded, k-induction at depth 6 with the lemmas assumed (yices)
     - ``a_done_full_mask``, ``a_active_in_mask``, ``a_verdict_mask``,
       ``a_verdict_complete_mask`` (masks from the flow view, as proved),
       ``a_complete_done``, ``a_complete_applied``, ``a_done_by_verdict``,
       ``a_done_iff_mask``, ``a_count_matches_bitmap``.
   * - ``forward``
     - Every verdict, drop reason, re-send and slot entry equals that of a
       reference that classifies one commit at a time with no pipeline, so
       the forward from C3 to C2 loses and repeats nothing.
     - All three, and nothing lost or duplicated
     - 2 flows, 4 slots
     - Unbounded, k-induction at depth 6 with the lemmas assumed (bitwuzla)
     - ``a_reference_applied``, ``a_reference_verdict``,
       ``a_reference_resend``, ``a_reference_drop``, ``a_reference_state``,
       ``a_reference_entry``, against the same reference at full size. A
       verdict-less drop or re-send fails ``a_drop_per_verdict`` and
       ``a_resend_ready``. Stepwise forms: ``a_sees_table``, ``a_tag_diff``,
       ``a_rank_tests``, ``a_write_by_class``.
   * - ``lemmas``
     - The invariants that the other jobs assume hold: one op in flight,
       the walker's registers match its draining flow, the ranges of two
       busy flows never meet, a slot is free exactly when no busy flow owns
       it, a held slot's bits lie in its mask and are counted, and every
       request in flight holds its own lane entry.
     - Exclusive ownership, and support for the jobs above
     - 2 flows, 4 slots
     - Unbounded, k-induction at depth 6 (yices)
     - Ops: ``a_op_accepted``, ``a_op_one_step``, ``a_op_answer``,
       ``a_op_status_kept``. Walker: ``a_walk_flow_draining``,
       ``a_walk_registers``, ``a_walk_pipe_clear``. Flows:
       ``a_flow_config_legal``, ``a_view_active``, ``a_view_owned``,
       ``a_view_config``, ``a_ranges_disjoint``. Slots:
       ``a_free_unowned``, ``a_empty_unless_held``, ``a_held_entry``,
       ``a_count_matches_bitmap``. Pipeline: ``a_stage_pending``,
       ``a_stage_unique``. A legal configuration is the interface's (windows
       of 2 to 64, a nonzero mask, a range inside the table), not the
       harness's narrower setups, and ``a_op_accepted`` leaves out the
       harness's limit on the op's configuration for the same reason.

The ``window``, ``once``, ``complete`` and ``forward`` jobs take the lemmas as
assumptions so that their inductions close at depth 6 or 7. That is sound
only because the ``lemmas`` job proves the same lemmas under the same
environment, which is why every job of ``make formal`` must pass. The other
two jobs of ``make formal`` are described in `Counter rule proof`_ and
`Mutant m13`_.

Environment
~~~~~~~~~~~

The harness ``ina_formal_env`` starts each of these jobs in reset and
constrains the unit's inputs to what its neighbours promise. Each promise is
also an assertion of ``ina_commit_chk``, so the simulation checks that the
real neighbours keep it:

- A control op is held until it is taken (``a_ctrl_op_stable``).
- No request arrives in the cycle after a tie, while lane 1's request is
  held (``a_lane_spacing``).
- No lane entry is committed again before its verdict
  (``a_lane_entry_free``).

Setups are limited to windows of 2 and 4, groups within ranks 0 to 2 and
group tag 0. The flow, the full 24-bit sequence number, the rank and the entry
of each request are left free, as are the lanes' entry status and the ready
and busy answers of the scheduler and the egress. The harness also keeps a
flow view, built from the op answers, of which flows are set up and with which
configuration, and the property harnesses compare the tables with it. The
ingress buffers, the scheduler, the datapath with its accumulator store and
the egress are not in the proofs, and no payload value enters the commit
unit.

The ``cover`` job checks that the environment is not so tight that the
proofs pass on nothing. Within 24 cycles of reset it must reach both flows
set up, a window of 4, a group of three ranks, a tie, two applied verdicts in
a row on one slot, a forward, a completion, the next generation of a done
slot, a re-send, a sequence wrap inside a window, a drop for a rank outside
the mask, and a finished teardown.

The proofs leave out sizes above two flows and four slots, windows above 4
and groups above three ranks, which only simulation reaches. Apart from the
verdict bound of ``order``, they prove no progress. Whether a teardown
finishes, a slot completes or a result leaves is checked by the tests, which
also measure result latency. Summation order, the phase rotation and the
values of results lie outside the commit unit and are checked only by the
scoreboard against the reference model. The same holds for a bad frame that
must leave no trace, which is an ingress property.

Results
~~~~~~~

The figures below were measured with ``make formal`` on an eight-core
machine shared with layout runs. All nine jobs passed in 2 minutes 7 seconds
of wall time. The ``cover`` job reached all twelve of its covers, the last
(the finished teardown) at step 17.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Job
     - Result
     - Time
   * - ``window``
     - PASS
     - 90 s
   * - ``once``
     - PASS
     - 71 s
   * - ``order``
     - PASS
     - 125 s
   * - ``complete``
     - PASS
     - 33 s
   * - ``forward``
     - PASS
     - 127 s
   * - ``lemmas``
     - PASS
     - 40 s
   * - ``cover``
     - PASS
     - 53 s
   * - ``counters``
     - PASS
     - 8 s
   * - ``m13``
     - PASS
     - 57 s

Counter rule proof
------------------

The counters are proved with SymbiYosys in ``formal/sby/counters.sby``, from
any state of ``ina_ctrl_counters`` with reset released, so that every counter
starts at any value, up to 0xFFFFFFFF. The harness counts the events that each
counter takes in a cycle from the unit's inputs (each lane's drop and the
commit's drop, or the egress event) and asserts, for all twelve counters at
once, that two cycles later the counter holds the old value plus those events,
at most 0xFFFFFFFF, or those events alone when a clear came in the cycle of
the add. That is the order that the interface specification gives (sections
Counters and Concurrent events). The proof is unbounded, by k-induction at
depth 4. The same rule is the ``a_counter_rule`` assertion of
``ina_ctrl_chk``, which runs in every test. To see that the proof can fail, we
ran it on two copies of the unit, one without the saturation and one whose
clear dropped the add of its cycle, and both failed.

Mutant table
------------

The mutant table (``dv/mutants/mutants.tsv``) holds 30 deliberate one-line
faults of the RTL. Each row gives the unit, the class (control or datapath),
the file and line, the old and the new text, the test that should catch it and
the result. The faults exist only in scratch copies made by ``make mutants``,
never in the design.

Drawing the rows
~~~~~~~~~~~~~~~~

``dv/mutants/draw.sh`` draws the rows and appends them to the table. It lists
the candidate lines of every file of the units, leaving out comments,
declarations, port lists, instance connections, loop headers, lines with a
trailing comment, the bound checkers, the package and the macro model. For
each line it finds which of the operators below change it. Nearly every line
is an assignment, so ``stuck`` is offered only where nothing else fits. The
files of the datapath and fp units, the result store and the RAM wrapper
count as datapath, and every other file as control.

The script keeps the table half control, shares each class's new rows among
the units by their number of candidate lines, and gives a unit with no row one
from the largest share. It then draws the lines of each unit and class with
``shuf``, and one operator for each line from those that fit, from a random
stream seeded by the ``-s`` option (1 by default). The test column starts as a
guess from the file, and each row's test was set by hand before the table was
committed.

.. list-table::
   :header-rows: 1
   :widths: 16 62 22

   * - Operator
     - Change, applied where it first fits on the line
     - Rows in the table
   * - ``invert``
     - ``if (c)`` becomes ``if (!(c))``
     - 6
   * - ``and_or``
     - ``&&`` becomes ``||``
     - 2
   * - ``or_and``
     - ``||`` becomes ``&&``
     - 2
   * - ``eq_ne``
     - ``==`` becomes ``!=``, and the reverse
     - 1
   * - ``relation``
     - ``<``, ``>=`` and ``>`` become ``<=``, ``>`` and ``>=``
     - 0
   * - ``constant``
     - A literal becomes the literal plus one (minus one at its top)
     - 2
   * - ``bit_index``
     - ``x[k]`` becomes ``x[k-1]`` (``x[1]`` for k = 0)
     - 2
   * - ``stuck``
     - The right-hand side of an assignment becomes ``'0`` (``'1`` where it
       is already zero)
     - 15
   * - ``or_drop``
     - ``a | b`` or ``a || b`` becomes ``a``
     - 0

The table does not record the seed of its draws. Run again with seed 1 on the
sources of the first draw, the script gives that draw's rows m01 to m16, apart
from the test column, but not its rows m17 to m30, which lie in the datapath
and fp units.

The first draw (m01 to m30) was committed with every result ``not run``.
Six rows have left the table since, because their lines were gone or their
mutants did not build, and later draws appended their replacements. Rows m02,
m16, m24 and m25 were replaced by m31 to m34, and m08 and m09, whose lines
went into the shared queue, by m35 and m36. When code of the fp32 cores moved
into their shared front end and package, rows m23, m26, m29 and m34 were moved
to the file where the same line now stands, with their old and new text
unchanged.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Control
     - Datapath
     - Rows
   * - commit
     - 7
     - 0
     - 7
   * - ctrl
     - 3
     - 0
     - 3
   * - egress
     - 2
     - 1
     - 3
   * - ingress
     - 1
     - 0
     - 1
   * - sched
     - 1
     - 0
     - 1
   * - common
     - 1
     - 0
     - 1
   * - datapath
     - 0
     - 7
     - 7
   * - fp
     - 0
     - 7
     - 7
   * - all units
     - 15
     - 15
     - 30

Running a mutant
~~~~~~~~~~~~~~~~

``make mutants`` runs ``dv/mutants/run.sh``, four rows at a time. For each
row the script copies ``rtl/`` and ``dv/`` to ``build/mutants/``, finds the
old text on its line, or on exactly one other line of the file when the code
has moved, and puts the new text in its place in the copy. A copy that does
not elaborate is reported as not building, and a row whose old text is not
found as line gone. The row's test then runs in the simulator on the copy,
with its seed from ``dv/tests/top.list`` (``fp32`` is the unit testbench of
the fp32 cores), under a limit of 60 s.

The mutant is killed when its test fails, either by its exit status or by a
summary line with failures, which includes the testbench's watchdog. A
time-out or a run without a summary line is not a kill. Every test that the
table or the follow-ups name also runs on an unmutated copy, and a kill by a
test that fails on the design counts as a failure of the target.

A mutant that survives its test is looked up in the follow-up table
(``dv/mutants/followup.tsv``), whose rows are tried in order: a further test,
a proof of equivalence, or a waiver with its reason. A proof is either eqy on
the copy against the design, or a miter job of ``formal/sby/`` that starts
both from reset (see `Mutant m13`_). The target fails on any survivor, on a
test that fails on the design and on more than two waivers. ``run.sh -u``
writes the results into the table, and a kill by a follow-up test names that
test.

.. list-table::
   :header-rows: 1
   :widths: 12 22 30 36

   * - Mutant
     - Test of the row
     - Follow-up
     - Result
   * - m06
     - ``drops``
     - Test ``smoke``
     - Killed by ``smoke``
   * - m11
     - ``smoke``
     - Test ``drops``
     - Killed by ``drops``
   * - m13
     - ``smoke``
     - Miter proof ``formal/sby/m13.sby``
     - Equivalent
   * - m32
     - ``teardown_resend``
     - Test ``teardown``
     - Killed by ``teardown``

Results
~~~~~~~

The result column of the table holds the committed results of ``make
mutants``. It gives 29 mutants killed and one proved equivalent (m13), with
none waived and none surviving. Of the 29, 26 were killed by the test of
their own row and three by a follow-up test. ``make mutants`` was not run
again on the current RTL for these figures. In the current RTL the old text
of 14 rows stands on another line than the table gives, where the script
finds it by its text.

Mutant m13
----------

Mutant m13 sets the reset value of ``rank_in_bitmap_c3`` to one. The register
loads with every commit that leaves C2 and is read only under ``valid_c3``, so
the change cannot be seen at the ports, but an equivalence check from any
state cannot show that. ``formal/sby/m13.sby`` is a miter from reset instead.
``run_proofs.sh`` plants the mutant of the table's row in a copy of
``ina_commit.sv`` under the build folder, with the module renamed, and the
harness drives the design and the copy from the same inputs, at two flows and
four slots, and asserts that their outputs are equal in every cycle after
reset. The lemmas that close the induction say that both copies hold the same
state, except that the mutated register may differ while C3 is empty. The
proof is unbounded, by k-induction at depth 1. Without the lemmas, k-induction
at depth 12 failed on unreachable states in which the copies differ, and PDR
had not finished after about seven minutes. The job runs in ``make formal``,
and alone with ``formal/sby/run_proofs.sh DIR m13``. The follow-up table
records m13 as equivalent with this job. A copy with another reset value
changed, that of the stamp counter, fails the same miter one cycle after
reset.

Coverage
--------

``make coverage`` builds the testbench once with Verilator's line, branch
and covergroup coverage, runs every test of the list with that binary, merges
the data and writes the results to ``build/coverage/``: ``summary.txt`` per
RTL unit and file, ``annotated/`` with the count of every point next to its
source line, ``cover_points.txt`` per covergroup and ``cover_holes.txt``.
Only passing tests count. Line and branch figures cover the RTL under
``rtl/`` without the bound checkers and the macro model. The target fails
unless lines and branches each reach 90%, every cover point bin is hit and
every test passes or is listed in ``dv/tests/known_failing.list``.

A point is excluded only when no stimulus can reach it by design, and
``dv/coverage/exclusions.txt`` gives the reason for each. Those are the
defensive defaults of case statements that list every state, and the free
slot case of the classification, which an active flow never reads because
setup makes its whole range fresh and slots are freed only after the flow has
drained. The run fails when an exclusion no longer matches its source line.

Results
~~~~~~~

The figures below were measured with ``make coverage`` in ``.ci/run`` on the
70 tests of the list, of which 68 passed. ``lockstep_pairs`` and
``lockstep_pairs_3`` failed on result latency in the wind-down of the run,
as listed in the known issues, and their coverage is not counted.

Verilator counts a line point for each block of statements and each case
item, and a branch point for each arm of an ``if`` and of a conditional
operator in procedural code.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Unit
     - Line points
     - Branch points
   * - commit
     - 100.0% (134/134)
     - 100.0% (120/120)
   * - common
     - 100.0% (23/23)
     - 100.0% (54/54)
   * - ctrl
     - 98.9% (87/88)
     - 100.0% (48/48)
   * - datapath
     - 100.0% (34/34)
     - 100.0% (82/82)
   * - egress
     - 100.0% (66/66)
     - 100.0% (74/74)
   * - fp
     - 100.0% (34/34)
     - 100.0% (64/64)
   * - ingress
     - 100.0% (40/40)
     - 100.0% (52/52)
   * - sched
     - 100.0% (26/26)
     - 100.0% (24/24)
   * - all RTL
     - 99.8% (444/445)
     - 100.0% (518/518)

Six points are excluded: the free slot case and the default of the slot state
case in the classification, and the defaults of the teardown walk, of the two
register select cases in the control unit and of the ingress entry state.

The one line point that is missed is the saturation of an event counter at
0xFFFFFFFF, which takes 2^32 events of one kind and no register can preload a
counter. It stays in the figures because the design can reach it, and it
leaves the counter file at 90.0% of its lines. The saturation is proved
instead (section Counter rule proof). Every other RTL file is at 100%. All 218
bins of the covergroups were hit.

The branch where a setup or teardown command is checked in the cycle in
which a teardown releases its range was missed by every other test. The
``cover_release`` test sweeps a refused command across the cycles around the
release to reach it, and checks that both interrupts are set as the interface
specification requires (section Concurrent events).

Gate-level runs
---------------

``make gate`` runs the netlist of ``make synth`` in the simulator, outside CI.
The netlist is simulated with the standard-cell simulation models of the
ASAP7 PDK and our behavioural model of the register file macro, in four
states and with nothing initialised, so every flop and every macro word starts
at X. The testbench is built from ``dv/tb/ina_tb_gate.f``, which leaves out
the RTL and its bound checkers, because they name internal signals that the
flat netlist does not keep. The top-level testbench sees only the ports and
needs no other change. The netlist is simulated without delays, so these runs
check function and reset, not timing.

Two kinds of run are made. The start-from-X reset check (``tb_reset_x``)
holds ``rst_n`` low for six cycles with both lanes and the APB port idle,
``m_axis_tready`` high and every data input at X. From the cycle in which
``rst_n`` rises, and for 200 cycles, each of ``s0_axis_tready``,
``s1_axis_tready``, ``m_axis_tvalid``, ``m_axis_tlast``, ``pready``,
``pslverr`` and ``irq`` must be 0 or 1. The first unknown value fails the
check with the signal's name and the cycle. Then the tests of
``dv/tests/gate.list`` run against the reference model with the same checks
as in ``make test``. Its rows are copied from ``dv/tests/top.list``, with a
limit of 50,000 cycles on the lockstep so that a livelock fails within
minutes. The monitor also fails a test on an unknown result ``tvalid`` and on
unknown bits in a result beat, which is where X from an unreset register or
an unwritten macro word would show.

Results
~~~~~~~

The figures below were measured with ``make gate`` on the netlist of
``make synth`` of the current RTL (645,203 cells, 290 of them macros), in a
fresh clone with an empty ``HOME``. The testbench already checked every
control output for unknown values in every cycle after reset.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Result
   * - ``reset_x``
     - Every control output known in each of the 200 cycles from the release
       of ``rst_n``
   * - ``smoke``
     - Passes, 6 results bit-exact to the model
   * - ``lockstep_two``
     - Passes, 4,000 contributions on eight flows with both lanes at 100%,
       421 results bit-exact, lane ``tready`` never low, latency 37 to 48
       cycles, the same figures as the RTL

The check was shown to fail when it should, on scratch copies of the netlist.
A flop of the egress's packet state left without reset made ``reset_x``
report ``m_axis_tvalid`` unknown in cycle 4 after reset and made ``smoke``
fail. An X forced onto the input of the ``irq`` output driver made
``reset_x`` report ``irq`` unknown in cycle 0. ``smoke`` still passed on that
copy, because the top-level testbench did not check ``irq`` then. Those
scratch copies were not run again with the check that the testbench has now.

Not run at gate level: the other tests of the list, the bound assertions,
and any simulation of a routed netlist with its delays.
