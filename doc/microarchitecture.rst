Elgon-INA design description
============================

Elgon-INA adds up fp32 contributions from the workers of a flow and sends one
rounded result for every sequence number. A contribution arrives on one of two
256-bit lanes as a header beat and eight payload beats. We keep the whole
frame in a packet buffer of its lane, and only at its last beat is the frame
committed against the flow and slot tables, which decide whether it is new, a
duplicate, a retransmit or outside its window. A new contribution then waits at
the head of its lane until the pass scheduler sends it through the reduction
datapath, which adds its 64 values into one of the four phase accumulators of
its slot. The contribution that completes the group mask also folds the four
phases into the rounded result, and the egress stores that result and streams
it to the traffic manager.

Everything runs on one 400 MHz clock. The ports, the registers and the rules
that can be seen from outside are given in the interface specification, and
this document explains how the RTL implements them. Cycle numbers are those of
the RTL.

Block diagram
-------------

::

               +-----------+  requests   +-----------------+  ops  +------+
  s0_axis ---->| ingress 0 |------------>| commit          |<----->| ctrl |<--> APB4
               |           |<------------|  flow table     | done  |      |---> irq
  s1_axis ---->| ingress 1 |  verdicts   |  slot table     |       +------+
               +-----------+             |  C0 to C4       |          ^
                 |     ^                 |  teardown walk  |          | drops,
                 |     | heads,          +-----------------+          | events
                 |     | entries,          | aborts     | re-sends,   |
                 |     v pops              |            v flow query  |
                 |   +-----------+         |   +----------------+     |
                 |   | sched     |<--------+   | egress         |-----+
                 |   | one pass  | descriptors |  result queue  |
                 |   | in four   |------------>|  re-send queue |---> m_axis
                 |   | cycles    |<------------|  result store  |
                 |   +-----------+   slot busy |  stream master |
                 |         | passes            |                |
                 |         v                   |                |
                 |   +---------------+ groups  |                |
                 +-->| datapath      |-------->|                |
    element groups   |  accumulators |         +----------------+
    (512 b reads)    |  16 lanes     |
                     +---------------+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Unit
     - Modules
     - Job
   * - Ingress (one per lane)
     - ``ina_ingress``
     - Receives a lane into a four-entry packet buffer, drops bad and
       malformed frames at ``tlast``, requests a commit for good ones, keeps
       the head queue of the lane and serves the payload reads of the
       datapath.
   * - Commit
     - ``ina_commit``, ``ina_flow_table``, ``ina_slot_table``,
       ``ina_classify``, ``ina_teardown``
     - Serializes the commits of both lanes, classifies each against the flow
       and slot tables, updates the slot, returns verdicts, queues re-sends,
       applies setup and teardown, and walks flows in teardown.
   * - Pass scheduler
     - ``ina_sched``
     - Issues at most one pass every four cycles from the two lane heads and
       the abort request, merges heads, holds completing and abort passes, and
       queues their result descriptors.
   * - Reduction datapath
     - ``ina_datapath``, ``ina_acc_store``, ``ina_phase_update``,
       ``ina_fold``
     - Streams a pass through 16 element lanes, updates the phase
       accumulators and folds completing and abort passes into results.
   * - Egress
     - ``ina_egress``, ``ina_result_queue``, ``ina_send_queue``,
       ``ina_result_store``, ``ina_egress_stream``
     - Holds the result and re-send queues and the result store, streams
       results on ``m_axis`` and answers the slot and flow busy queries.
   * - Control
     - ``ina_ctrl``, ``ina_ctrl_counters``
     - APB4 registers, setup and teardown commands, drop and event counters,
       interrupt.
   * - Common
     - ``ina_pkg``, ``ina_ram_1r1w``, ``ina_reset_sync``,
       ``ina_shift_queue``, ``ina_fp32_pkg``, ``ina_fp32_align``,
       ``ina_fp32_add``, ``ina_fp32_twosum``
     - Types and constants, the RAM wrapper, the reset synchronizer, the
       shift queue of the lane heads, the re-send queue and the stream
       master, the three-stage fp32 adder and the four-stage TwoSum node. Both
       cores start with the same front end, ``ina_fp32_align`` (operand
       classes, magnitude order and exponent distance), and take the fp32
       fields, the leading-zero tree and the normalization of a cancelled sum
       from ``ina_fp32_pkg``.

Each unit has a bound checker module (``ina_<unit>_chk``) in its folder with
the concurrent assertions on its handshakes and invariants. The shift queue,
the result queue and the two fp32 cores have checkers of their own. The commit
unit has a second checker, ``ina_commit_state_chk``, with the properties of the
slot and window proofs at full size.

Life of a contribution
----------------------

Ingress buffer entries
~~~~~~~~~~~~~~~~~~~~~~

Each lane has four buffer entries. An entry keeps the header fields and, later,
its verdict in flops. The payload goes into two RAM banks of 16 x 256 bits, one
for even and one for odd payload beats, addressed by entry and element group.
A read of one address in both banks returns a 512-bit group of 16 elements in
one cycle, which is what the datapath consumes.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - State
     - Meaning
     - Next state
   * - free
     - Empty.
     - fill, when the header beat of a frame arrives and this is the lowest
       free entry.
   * - fill
     - Frame being received.
     - commit at a good ``tlast``, free at a bad or malformed one.
   * - commit
     - Request sent, waiting for the verdict.
     - queued if applied, free if dropped.
   * - queued
     - In the head queue, shown to the scheduler as waiting.
     - read, when the scheduler pops it as the lane head.
   * - read
     - Its pass has issued and the datapath reads its groups.
     - free, at the datapath's read of group 3.

A dropped frame returns its entry to free, and a later frame overwrites its
payload, which leaves nothing of it behind. The lane ready, ``tready``, is a
flop that drives the port directly, with no gate after it. It is high while a
frame is being received and, between frames, whenever an entry will be free
in the next cycle. It falls only when all four entries are past fill.

Commit pipeline
~~~~~~~~~~~~~~~

The commits of both lanes go through one pipeline in ``ina_commit``, one commit
a cycle, in the order of their ``tlast`` handshakes. In the table, T is the
cycle of the ``tlast`` handshake.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Stage
     - Cycle
     - Work
   * - C0
     - T+1
     - The ingress presents its commit request (entry, flow, seq, rank). When
       both lanes request in the same cycle, lane 0 goes on and lane 1 waits
       one cycle in a hold register.
   * - C1
     - T+2
     - Flow table read. The slot is ``base + (seq mod W)``.
   * - C2
     - T+3
     - Slot table read, or the forward from C3. The differences
       ``d = seq - tag`` and ``seq - start`` are formed here.
   * - C3
     - T+4
     - Classification, slot table write and stamp.
   * - C4
     - T+5
     - Verdict to the lane, drop report to the counters, re-send offered to
       the egress.

Because a lane requests at most once in nine cycles, the hold register has
emptied before it is needed again, and the pipeline has no stall.
Classification follows the table in the interface specification (section
Classification).

The slot table is written at the end of C3, so a commit two or more cycles
behind reads the updated entry from the table. The commit directly behind is
in C2 during that write, and C3 forwards its new slot entry into C2 when the
two slots match. This forward is the only bypass in the commit path. For
example, ranks 4 and 5 of a flow end seq 100 on lane 0 and lane 1 in the same
cycle. Rank 4 commits first with count 3 and leaves the slot count at 4 in C3,
while rank 5 sits in C2 behind it. Rank 5 takes the slot count of 4 from the
forward and is applied with count 4 (the fifth contribution, phase 0) rather
than with a second count 3.

Setup and teardown reach the commit as ops from the control unit. An op is
accepted, checked in the next cycle and applied at the end of the cycle after
the check, so it falls between two C1 reads of the flow table. Commits that
read the flow table before it see the old flow state and commits after it the
new one. The checks are registered to keep the range and overlap logic apart
from the table writes. The state they read still holds when the op is applied,
because commits never change a flow's state or free a slot, and the teardown
walker holds its release during the check cycle.

The verdict
~~~~~~~~~~~

Each commit gets one verdict, on the lane it came from, in C4. A verdict that
is not applied frees the entry at once. An applied verdict carries the fields
below, which the entry keeps until its pass.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``stamp``
     - A 16-bit count of applied commits, which increases in commit order.
       Stamps are compared in serial arithmetic, and with at most eight
       contributions waiting the comparison cannot meet a wrap.
   * - ``slot``
     - The slot of the contribution.
   * - ``count``
     - The number of contributions applied before it in its slot generation.
       Its phase is ``count mod 4``.
   * - ``complete``
     - Set when it completes the group mask.
   * - ``group_tag``, ``mask``
     - The flow's, for the result descriptor.

A retransmit is offered to the re-send queue in C4. When the queue has no room
it is dropped and counted as re-send full in the same cycle, because the worker
will send it again.

The lane head and the pass
~~~~~~~~~~~~~~~~~~~~~~~~~~

An applied entry joins its lane's head queue, a four-deep shift queue of entry
numbers in verdict order. The head fields are a copy of the front entry's
fields in flops, loaded by the push or pop that changes the head, so the
scheduler sees them straight from flops. The scheduler
also sees, for each entry of both lanes, whether it is waiting, with its stamp,
slot and flow. A pop moves the head entry to read, and the next entry is the
head from the following cycle. The datapath reads the four groups of the entry
in the four cycles after the pass issues, and the read of group 3 frees the
entry.

For an idle block and ``m_axis_tready`` high, the completing contribution of a
slot moves through the block on fixed cycles. The table takes the usual case,
in which the lane head before it was not of the same slot and sequence number.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Event
   * - T
     - ``tlast`` handshake on the lane
   * - T+1 to T+4
     - C0 to C3
   * - T+5
     - Verdict (C4)
   * - T+6
     - Entry queued at the lane head, slot query to the egress
   * - T+7
     - Registered answer, scheduler decision
   * - T+8
     - Pass issues (cycle P), read of group 0
   * - T+11
     - Read of group 3, the entry is freed
   * - T+33
     - Result group 0 leaves the datapath (P+25) and is written to the store
   * - T+34
     - The stored result is valid
   * - T+35
     - The egress picks the descriptor
   * - T+36
     - Read of beat 0 from the result store
   * - T+38
     - First result beat on ``m_axis``

When the previous head of the lane had the same slot and sequence number, for
example the other contribution of a two-worker slot, the egress has already
answered that query. The decision then falls in T+6 and the first beat leaves
in T+37. The same holds for a completing head that merges with a head of the
other lane that has waited, because the merge uses that head's answer (see
`Holds`_).

Pass scheduler
--------------

The scheduler decides at most one pass every four cycles (``PASS_CYCLES``). Its
candidates are the two lane heads and the abort request of the teardown walker.
In the decision cycle it pops the heads that the pass uses, or accepts the
abort. The pass leaves on ``sched_dp_pass_valid`` in the next cycle, and a
completing or abort pass pushes its result descriptor in that same cycle from a
register (``sched_egress_result_valid``). The descriptor is registered so that
the head fields and the pick do not drive the 111-bit descriptor into the
egress in the decision cycle.

The busy answers of the egress come from a register as well (see `Busy and
flow queries`_). The pick therefore starts at the head registers of the lanes,
the scheduler's own history and the egress's answer register, and ends at the
pops, so it crosses no more than the ingress and the scheduler within a cycle.
We had it run through the egress lookup before, and with each unit laid out
against 40% of the period at every port, the three budgets came to more than
one period.

Eligibility by commit order
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The contributions of a slot must be applied in count order, because count k
updates phase k mod 4 and the fold order is fixed. One lane's head queue keeps
commit order by itself. Across the lanes, a head is not eligible while an entry
of the other lane is waiting on the same slot with an older stamp. We give
stamps in C3, and verdicts leave C4 in commit order. By the time a head becomes
visible, the older contributions of the other lane are therefore already
waiting.

Merging
~~~~~~~

When both heads belong to the same slot and sequence number and their counts
are consecutive, they go as one merged pass. Their phases differ, and the two
update units of each element lane work side by side. For a merge, the partner
head does not count as an older blocker. A pass whose last contribution
completes the mask is a completing pass with total ``count + 1``. Any other
pass is regular.

For example, take a slot of a two-worker group. The frames of both workers for
one sequence number end on different lanes while the scheduler is busy with
other flows. When it is next free, both heads are waiting with counts 0 and 1,
and the second completes the mask. One completing pass then updates phases 0
and 1 and folds the slot.

Holds
~~~~~

Regular passes are not held. A completing or abort pass is held while any of
the following is true.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Hold
     - Reason
   * - A pass on the same slot was decided less than ``PASS_FOLD_GAP`` (6)
       cycles before.
     - The fold reads all four phases, and the accumulator writes of the
       previous pass on the slot must have landed first.
   * - The egress's answer reports the slot busy, or answers another query.
       The answer is busy when a result send of the slot was pending in the
       previous cycle, or a re-send or a send in the stream master read the
       slot's stored result with another sequence number.
     - The fold would overwrite a stored result while it is still being sent,
       for example a re-send of the previous generation.

There is no hold for room in the result queue. The busy hold keeps a slot's
next completing or abort pass back until the last beat of the slot's previous
result has left the port, so no slot ever has two result descriptors in the
egress, and the queue has one place for every slot (see `Result bursts and
lane backpressure`_).

The answer describes the egress one cycle back, so the hold is only safe if
nothing that makes a slot busy appears in the egress without reaching the
answers before the scheduler can act on it. Three things can appear.

* A result send. Its descriptor leaves the register in D+1 after the
  decision in D, the pending bit is set from D+2 and the answer shows it from
  D+3. The next decision on any slot is in D+4 at the earliest.
* A re-send of another sequence number. It is offered in C4 in some cycle c
  and sits in the re-send queue's input stage in c+1. The search covers that
  stage, so every answer from c+2 on is busy until the re-send's last beat
  leaves. Such a re-send is committed before the completing contribution of
  the slot's current generation, because the slot is done from that commit on
  and a retransmit of an older generation is then stale. The completing
  contribution's verdict is therefore in c+1 or later, and its head is
  visible in c+2 at the earliest. Note that the head can be answered in that
  same cycle, when the lane's previous query was the same slot and sequence
  number (the stale query of an earlier contribution of the generation). That
  answer is the lookup of c+1, which already sees the re-send. An abort
  request is valid from c+3 at the earliest, because the walker leaves its
  lanes step only once C4 holds no commit of the flow. Every answer that it
  can use is then busy as well, even when the previous abort asked for the
  same slot and sequence number.
* A send moving from a queue into the stream master. It is searched in every
  cycle on its way, in the queue and then in the picked stage, so no answer
  misses it.

A send that leaves the egress shows in the answers one cycle late, which can
only hold a pass back for a cycle and never lets one through early. A new
head or abort request has no answer yet and is held for one cycle, which adds
a cycle to the latency of most results (see `The lane head and the pass`_).
Regular passes do not look at the answers, so the line rate is unchanged.

A merge takes the answer of either lane, because both heads ask for the same
slot and sequence number. We need this for a completing head that has just
arrived while its partner has waited. Its own answer is still for the lane's
previous head, and if the merge waited for it, the older head would go alone
in the meantime and the completing head would follow as a pass of its own
after the fold gap. With the older head's answer, the pair merges as soon as
the completing head is visible.

Because the completing contribution is the newest of its generation, the order
rule already keeps it waiting until the other contributions of its slot have
gone, or one of them is its merge partner. When one candidate is held, another
may go. The priority is an eligible abort first, then a merged pass, then the
eligible head with the older stamp.

Worked example
~~~~~~~~~~~~~~

A flow has a group of four ranks. For one sequence number in slot 12, the
contributions are committed in the order A (lane 0, count 0), B (lane 1,
count 1), C (lane 1, count 2) and D (lane 0, count 3, complete). The scheduler
was busy with other flows, and all four wait when it is next free in cycle t.
Lane 0 holds A then D, and lane 1 holds B then C.

.. list-table::
   :header-rows: 1
   :widths: 14 16 16 54

   * - Decision
     - Lane 0 head
     - Lane 1 head
     - Outcome
   * - t
     - A
     - B
     - Merged regular pass on phases 0 and 1.
   * - t+4
     - D
     - C
     - C and D would merge into a completing pass, but slot 12 had a pass four
       cycles ago, so the merge is held. D alone is blocked by the older C.
       C is eligible and goes alone on phase 2.
   * - t+8, t+9
     - D
     - (empty)
     - D is held by the fold gap after C.
   * - t+10
     - D
     - (empty)
     - Completing pass on phase 3 with total 4. It folds the slot.

Note that the held merge is split rather than delayed, because the older head
may go alone. Had the merge waited two cycles, the slot would have completed in
one pass decided at t+6.

Datapath
--------

A pass issued in cycle P streams element group g (elements 16g to 16g+15) in
cycle P+g. Each step of a group sits at a fixed stage after its issue, and the
datapath has no stalls and no handshakes. Each of the 16 element lanes holds
two update units, one for each contribution of a merged pass, and one fold,
which comes to five TwoSum nodes and nine adders per element lane.

The number of element lanes is a parameter of ``ina_datapath``
(``ELEMENT_LANES``, 16 by default). The unit layout of the datapath sets it to
2, which builds a datapath of two lanes with 32 RAMs of 64 bits, and the
elements past the last lane then read as zero. The block itself is built with
16, and the memory counts below are for 16.

An update unit computes ``(s, e) = TwoSum(S, x)``, writes s back as the new S
and adds e to C. For a count below 4 we take S and C as -0 instead of the RAM
words, which is why the accumulators need no clearing. A completing pass writes
nothing back. Its updated phases go from the update units straight into the
fold, the other phases come from the RAM, and a phase at or above the pass's
total is taken as -0. An abort pass updates nothing and folds what the RAM
holds.

Group schedule
~~~~~~~~~~~~~~

Group g of a pass issued in cycle P is in stage n in cycle P+g+n.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - s0
     - Ingress read, S read of the updated phases
   * - s1
     - Ingress and S data into the update operands
   * - s2
     - TwoSum(S, x) issues
   * - s3
     - S read of the other phases (fold)
   * - s4
     - C read of the updated phases
   * - s5
     - C data into the compensation operand
   * - s6
     - (s, e) out, S write, C + e issues, fold S operands selected
   * - s7
     - C read of the other phases (fold), TwoSum(S0, S1) and TwoSum(S2, S3)
       issue
   * - s9
     - C + e out, C write, fold C operands selected
   * - s10
     - C0 + C1 and C2 + C3 issue
   * - s11
     - TwoSum(u, v) and f + g issue
   * - s13
     - (C0 + C1) + (C2 + C3) issues
   * - s15
     - (f + g) + h issues
   * - s18
     - t = ((f + g) + h) + c issues
   * - s21
     - r = w + t issues
   * - s24
     - r out, NaN test
   * - s25
     - Result group to the egress

Recurrence loops
~~~~~~~~~~~~~~~~

Two loops go through the accumulator RAMs. The S loop runs from the S read at
s0 to the S write at s6, seven cycles. The C loop runs from the C read at s4 to
the C write at s9, six cycles. C is read later than S because the TwoSum error
only arrives at s6.

A (slot, phase) pair comes back at the earliest eight cycles later. Two merged
passes on one slot use phases k, k+1 and then k+2, k+3, and a third merged pass
four cycles later returns to phase k. A write in the eighth cycle would fall in
the cycle of that read, and a 1R1W RAM returns the old word for a read and a
write of one address in one cycle. Both loops must therefore close within
seven cycles, which they do with one cycle to spare for C. With single
contributions a pair comes back only every four passes. The datapath checker
asserts that no accumulator word is read while a write to it is in flight.

The update read and the fold read of a phase share the single read port of each
group RAM. The fold reads run three stages behind the update reads and passes
are at least four cycles apart. The two reads of one cycle therefore name
different groups, which live in different RAMs.

The fold reads at s3 and s7 see all writes of a pass issued four or more
cycles earlier. The datapath alone would therefore accept a completing pass
four cycles after the previous pass on its slot. The scheduler still applies
the six-cycle ``PASS_FOLD_GAP`` of the package.

Fold tree
~~~~~~~~~

The fold of each element follows the order fixed in the interface
specification (section Summation).

.. list-table::
   :header-rows: 1
   :widths: 56 14 14 16

   * - Operation
     - Issue
     - Result
     - Unit
   * - ``(u, f) = TwoSum(S0, S1)``, ``(v, g) = TwoSum(S2, S3)``
     - s7
     - s11
     - TwoSum
   * - ``C0 + C1``, ``C2 + C3``
     - s10
     - s13
     - adder
   * - ``(w, h) = TwoSum(u, v)``
     - s11
     - s15
     - TwoSum
   * - ``f + g``
     - s11
     - s14
     - adder
   * - ``c = (C0 + C1) + (C2 + C3)``
     - s13
     - s16
     - adder
   * - ``(f + g) + h``
     - s15
     - s18
     - adder
   * - ``t = ((f + g) + h) + c``
     - s18
     - s21
     - adder
   * - ``r = RN(w + t)``
     - s21
     - s24
     - adder

Delay lines hold w for six cycles and c for two. The adders and TwoSum nodes
return the canonical quiet NaN ``0x7FC00000`` for any NaN result, and the fold
output needs no fix-up. At s24 the datapath tests the 16 results of a group for
NaN and sends the OR with the group as its invalid bit.

Memories
--------

All RAMs go through ``ina_ram_1r1w``. A depth of 128 with a width that is a
multiple of 64 is built from ASAP7 ``fakeregfile_128x64`` macros side by side,
and any other shape is a flop array of at most 4,096 bits. Read data appears in
the cycle after the read. No macro needs a write mask, because all writes
fill whole 64-bit words.

.. list-table::
   :header-rows: 1
   :widths: 20 28 12 24 16

   * - Memory
     - Organization
     - Size
     - Ports
     - Built from
   * - Accumulator S, one phase
     - Four RAMs, one per element group, of 128 slots x 512 b, address = slot
     - 32 KiB
     - 1R1W per RAM, 512 b read (update or fold), 512 b write
     - 32 macros
   * - Accumulator C, one phase
     - Same as S
     - 32 KiB
     - Same as S
     - 32 macros
   * - Accumulator, all four phases
     - 32 RAMs
     - 256 KiB
     -
     - 256 macros
   * - Result store
     - Eight RAMs, one per beat, of 128 slots x 256 b
     - 32 KiB
     - 512 b write (two RAMs), 256 b read (one RAM)
     - 32 macros
   * - Result queue
     - One ring of 128 descriptors x 128 b (111 used), address = ring index
     - 2 KiB
     - 128 b write, 128 b read
     - 2 macros
   * - Ingress buffer, one lane
     - Two banks (even and odd beats) of 16 x 256 b, address = entry and group
     - 1 KiB
     - 256 b write, 512 b read (both banks)
     - Flops

Flow and slot state, the per-slot flags of the result store, the pending bits
and counts of the result queue, the head queues and the re-send queue are flops, because
they need several reads in one cycle.
The RAM contents are not cleared, because their validity comes from counts,
tags and states.

Egress
------

Queues
~~~~~~

The result queue takes the descriptors of completing and abort passes from the
scheduler's descriptor register, one cycle after the decision, so it also
counts the passes still in the fold. It is a ring of ``RESULT_QUEUE_DEPTH``
(128, one per slot) descriptors in a 128 x 128-bit RAM, two
``fakeregfile_128x64`` macros, written at the tail and read at the head. The
head is fetched ahead into a register, so the stream master sees it from
flops. A fetch reads the ring only when the head register will be free as the
read data arrives, which keeps the RAM output from having to hold. A popped
head is replaced two cycles later, well inside the eight cycles of a packet.
The queue has no ready, because it cannot overflow (see `Result bursts and
lane backpressure`_).

Beside the ring, a pending bit per slot is set by the push and cleared when
the last beat of that result or aborted send leaves the port. The slot and flow
of that beat are those of the front entry of the stream master's output queue.
While the bit is set, the slot has exactly one result send in the egress,
queued, picked or streaming. A count per flow of the pending result sends
moves with the bits, so that the flow query needs no search either.

The re-send queue takes the re-sends from C4 of the commit. It is a shift
queue of eight descriptors (``RESEND_QUEUE_DEPTH``) behind an input stage, in
flops, with every entry visible to the queries. Its ready is registered and
does not count a pop of the same cycle. Ready promises room for one push in
the next cycle. The re-send queue, the lane head queues and the output queue
of the stream master are instances of one shift queue module,
``ina_shift_queue``.

.. list-table::
   :header-rows: 1
   :widths: 24 18 22 36

   * - Source
     - Kind
     - ``tdest``
     - Bitmap
   * - Completing pass
     - result
     - group tag
     - group mask
   * - Abort pass
     - aborted
     - group tag
     - contributors
   * - Retransmit
     - re-send
     - rank
     - group mask

Result store validity
~~~~~~~~~~~~~~~~~~~~~

For each slot the store keeps a valid bit, the flow and sequence number of the
stored result, and its invalid flag, all in flops. A result or aborted
descriptor clears the valid bit of its slot and records its flow as it is
pushed, one cycle after the decision. That is safe because the pass was held
while any send of another sequence number read the slot, and its own
descriptor reaches the queue head later. The write of group 0 from the
datapath sets the bit again. The sequence number and the invalid flag, the OR
over the four group writes, are written one cycle after each group write, and
the head check takes the pending sequence number in the meantime. A queue head can start when
its slot is valid and the stored flow and sequence number equal the
descriptor's. The check is registered, and a head can start one cycle after
group 0 lands. Since a send reads one beat (half a group) a cycle and the
datapath writes one group a cycle, the reads stay behind the writes.

Stream master
~~~~~~~~~~~~~

The stream master takes the two queue heads round-robin at packet boundaries,
but only heads that can start. When both can start it takes the queue that it
did not take last. A picked send waits in a one-entry stage while the current
send issues its eight beat reads. The read data pass a read stage into a
three-beat output queue whose front entry drives ``m_axis``, and a read issues
only when the output queue has room for its data. Packets therefore leave back
to back when the next one can start, and the outputs hold while ``tready`` is
low. The invalid flag is read with the last beat.

A retransmit can arrive while its result is still folding. Suppose rank 1 of a
flow retransmits seq 77 just after the contribution of rank 3 completed it in
slot 20. The slot is done and d = 0, and C4 queues a re-send of (slot 20,
seq 77). Slot 20 either is not valid or still holds the previous generation.
The re-send head cannot start and waits, while the result queue goes on. The
completing pass is not held by this re-send, because the busy query counts only
sends of another sequence number. When group 0 of seq 77 lands, both the result
and the re-send can start, and they leave one after the other.

Busy and flow queries
~~~~~~~~~~~~~~~~~~~~~

The scheduler asks three slot queries each cycle, the (slot, seq) of the
lane 0 head, of the lane 1 head and of the abort request. The egress registers
each answer together with the query it answered (``egress_sched_answer``), and
the scheduler uses an answer only while its query is still the one it asks.
Any other answer counts as busy. A query is busy when either of the following
holds.

* The slot's pending bit is set, whatever the sequence number. This is a
  lookup by index. The pending send cannot carry the query's own sequence
  number, because once a generation has completed, no head or abort of it is
  left.
* A re-send in the re-send queue or its input stage, or any of the six sends
  in the stream master (picked, current, read stage and output queue), reads
  the slot with another sequence number. These 15 entries are searched. A
  re-send of the query's own sequence number does not count, so a re-send
  that waits for its fold never holds that fold back.

The teardown walker asks one flow query. It is busy when the flow's pending
count is not zero, when the descriptor register pushes for the flow, or when
one of the 15 searched entries belongs to it. A send therefore counts until
its last beat has left the port.

Result bursts and lane backpressure
-----------------------------------

An earlier egress had a result queue of eight descriptors and a hold for room
in it. With every flow at two workers and both lanes at line rate, lane
``tready`` then fell for a few cycles in some runs of the lockstep test,
although the port has room for the average load.

Root cause
~~~~~~~~~~

The run that failed in Verilator (``lockstep`` with two workers, seed 3,
4,000 contributions) shows the cause. Lane 0 ``tready`` fell for 5 cycles and
lane 1 for 10 of 18,003. In the main episode the result queue held seven or
eight descriptors for 117 cycles before lane 1 fell. Throughout it both lane
heads were completing contributions of different slots (slot 33 on lane 0 and
slot 28 on lane 1 when the lane fell). Neither was blocked by commit order, by
the fold gap or by a busy slot. Both were held for room in the result queue,
which freed one place only when the stream master took its head, once per
eight-beat packet. The scheduler therefore issued one completing pass every
eight cycles for both lanes together, and lane 1 filled its four entries with
three frames waiting at its head and a fourth in commit.

The four buffer entries of a lane cannot absorb that. An entry is taken at the
header beat and freed by the read of group 3, 19 cycles later when the head
does not wait (see `The lane head and the pass`_). At one frame every nine
cycles four entries give each frame 36 cycles, so a head can wait about 17
cycles before the lane runs out of entries. With the queue full the scheduler
issues one completing pass per eight-beat packet for both lanes together, so
each lane gets one about every 16 cycles while it receives one every nine. A lane's backlog then grows by one frame about every
20 cycles (1/9 - 1/16 = 7/144 a cycle), and the spare entries are gone after
a few tens of cycles.

Such bursts come from the workers' self-clocking. On average a two-worker flow
completes one slot per two contributions, so both lanes at line rate make 1/9
of a result a cycle, below the 1/8 that the port sends. But when one rank of a
flow has sent its window ahead of the other, every contribution of the other
rank completes a slot, and the two lanes complete up to 2/9 of a slot a cycle.
The results that the port cannot take yet must wait somewhere, and with eight
places in the queue they waited in the lane buffers.

Fix and queue depth
~~~~~~~~~~~~~~~~~~~

The result queue holds descriptors only, while the result waits in the result
store by slot, so depth is cheap there. We give the queue one place per slot
and drop the hold for room. Two bounds set the depth.

#. Any traffic. A result descriptor is pending from its push until its last
   beat leaves the port, and the busy hold keeps a completing or abort pass
   back while its slot is pending. No slot has two pending descriptors, so the
   queue never holds more than 128.
#. Use case 1 with two-worker groups. A slot is pending, half full (one of its
   two contributions applied), or empty, and never pending and half full at
   once, because a worker sends *s* + *W* only after it holds the result of
   *s*, which has then left the port. With P pending and H half-full slots,
   P + H is at most 128. Take F = P + H/2. Every contribution raises F by 1/2,
   because it either makes a slot half full or completes one, and every result
   that leaves lowers it by 1. The lanes bring at most two contributions in
   nine cycles, so F rises by at most 1/9 a cycle, and it falls by 1/8 a cycle
   while the port sends. F is at most 64 while nothing is pending, and it can
   grow by about 30/9 while the port waits for the first fold of a burst, so P
   never exceeds F, about 68. The worst case is every flow's rank 0 with a full
   window of 16 sent before rank 1 starts. Rank 1 completes the 128 slots in
   576 cycles while the port sends about 68 results, so about 60 wait at the
   peak.

We take the first bound, 128 (``RESULT_QUEUE_DEPTH = NUM_SLOTS``), rather than
about 68 from the second, so that no traffic reaches a hold for room. A group
of one worker, for example, completes a slot with every contribution and fills
the queue up to its window. The queue is a ring in two ``fakeregfile_128x64``
macros with a head register, a pending bit per slot and a pending count per
flow (see `Queues`_). The old queue was a shift queue of eight descriptors and
an input stage in flops, all of them compared against three slot queries and
one flow query every cycle. That would not scale to 128 at 400 MHz, so the
busy and flow queries now index the pending state instead.

Egress backpressure still reaches the lanes, now through the busy hold. With
the port stalled, a one-worker flow with W = 4 completes seq 0 to 3 in its
slots 0 to 3, and all four results are pending. Its seq 4 maps to slot 0 again
and waits at the lane head, held because the result of seq 0 is still pending.
The lane buffers then fill and ``tready`` falls. When the port resumes, seq 0
leaves, slot 0 is no longer pending and the pass of seq 4 issues.

The waiting moves from the lane buffers into the queue, and every queued
result adds eight cycles to the latency of those behind it. In the worst burst
above a result waits about 60 x 8 = 480 cycles, so the 128-cycle latency of
the requirement holds only while fewer than about 11 results are queued
((128 - 37) / 8). The ``burst`` test of ``make test`` is that case. It takes
all 128 results without lowering ``tready``, and its last results leave 487
cycles after their ``tlast``.

Holds checked against the new queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Rule
     - How it holds
   * - Fold gap and commit order
     - Unchanged. Both come from the scheduler's own history and the lane
       entries.
   * - No two result sends of one slot
     - The pending bit is set at the push, one cycle after the decision, and
       cleared by the last beat at the port. It reaches the registered answer
       three cycles after the decision, and the next decision on any slot is
       at least four cycles after it.
   * - A stored result is never overwritten while a send of it is queued or
       streaming
     - A result send is covered by its pending bit. A re-send, or a send in
       the stream master, of another sequence number is found by the search
       of the 15 entries. The store clears the slot's valid bit at the push,
       after the busy hold has let the pass go.
   * - A re-send waits without blocking the result queue
     - Unchanged. The stream master takes only a head that can start, and the
       re-send queue is separate.
   * - A re-send reads the store only on a tag match
     - Unchanged. Its head starts only when the slot is valid and the stored
       flow and sequence number equal its own.
   * - A re-send of the pending sequence number does not hold its own fold
     - The search counts re-sends of another sequence number only, and the
       pending bit never belongs to the query's own sequence number.
   * - Abort passes
     - Held by the same fold gap and busy rules. The abort's descriptor is
       pushed in the cycle after the walker's request is taken, while the
       walker settles, and its pending bit is set from the next cycle, when
       the walker's egress step first asks the flow query. The flow query is
       answered in its own cycle, because it is not on the pass choice.
   * - Room in the result queue
     - No longer a hold. A push into a full ring would need a 129th pending
       slot.

Teardown
--------

A teardown makes the flow draining at its point in the commit order. Later
commits of the flow are dropped as inactive, while earlier ones are still
applied. The walker in ``ina_teardown`` then finishes the flow in the steps
below, one flow at a time, taking the lowest-numbered draining flow first.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Step
     - Work
   * - Load
     - Reads the base, window and group tag of the flow.
   * - Lanes
     - Waits until no entry of either lane is waiting with the flow and no
       commit of the flow that read it as active waits in C4 for its verdict.
       Commits in C2 and C3 have already read the flow as draining, because
       the load step takes a cycle.
   * - Scan
     - Looks at one slot of the range a cycle, from the base upward.
   * - Abort
     - For an active slot, offers an abort request (slot, tag, count, bitmap,
       group tag) until the scheduler takes it, then goes back to scanning.
   * - Settle
     - Waits one cycle. The descriptor of the last abort is then in the
       scheduler's descriptor register, which the flow query also covers, and
       it is in the result queue when the egress step starts.
   * - Egress
     - Waits until the flow query shows no pending result send and no queued
       or streaming re-send of the flow. The slot table decodes the range for
       the release meanwhile.
   * - Release
     - Frees the slots of the range and sets the flow idle. The release
       waits while a setup or teardown op is in its check cycle.
       Teardown-done pulses to the control unit one cycle after the release.

The lanes step exists because a contribution committed before the teardown may
still wait at a lane head. If the walker freed the range under it, a new flow
on the same slots could wait behind it indefinitely. Fresh slots need no abort,
and a done slot's result is already queued, which the egress step waits for.
The range is freed last so that a new flow set up on it cannot overwrite a
result that is still on its way out.

As an example, a flow with W = 2 owns slots 10 and 11. Slot 10 completed
seq 40, rank 1 lost the result, rank 0 has started seq 42 in slot 10, and
rank 1's retransmit of seq 40 has queued a re-send. The teardown now finds
slot 10 active with one contribution of seq 42 and offers an abort. The abort
pass is held, because the re-send of seq 40 still reads slot 10. Once the
re-send has left, the abort pass goes, the aborted result of seq 42 is queued
and sent, and only then are slots 10 and 11 freed. Other flows run on
throughout.

Reset
-----

``rst_n`` is asserted asynchronously and released through ``ina_reset_sync``,
two flops, and all units run from the synchronized reset. Reset returns all
control state to idle: flows idle and slots free, buffer entries free, head
queues and send queues empty, the commit pipeline, scheduler, datapath stages
and stream master empty, the stamp counter at zero, and the registers, counters
and interrupt at their reset values. RAM contents, datapath operands and the
descriptors of the send queues are not reset, because each use of them is
qualified by a valid bit, count or state that is reset. The entries of the
stream master's output queue and of the lane head queues are reset, because
they drive ``m_axis`` and the head fields, which must be known from reset on.

The lane ``tready`` flops reset low and drive the ports directly, so the reset
tree stays off the output path. They are set by the first clock edge after the
synchronized release, so ``tready`` rises one cycle after the block leaves
reset. The egress ``tvalid`` is reset low.
A reset in mid-traffic discards the contributions in the block and any result
packet that is partly sent. The interface specification (section Clock and
reset) says what the receiver does with the open packet.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Figure
   * - Pass issue
     - One pass every four cycles. Both lanes at line rate bring two
       contributions every nine cycles, which take eight of nine cycles
       without merges.
   * - Egress
     - A result is eight beats. Two-worker groups with both lanes at line rate
       complete one slot every nine cycles, which loads the port to 8/9.
   * - Result queue
     - 128 descriptors, one per slot, so it never fills. Use case 1 traffic
       with two-worker groups can queue about 68 at most (see `Fix and queue
       depth`_).
   * - Latency, unloaded
     - 38 cycles from ``tlast`` to the first result beat, or 37 when the
       egress has already answered the slot's query, the sum of the fixed
       stages listed in `The lane head and the pass`_ (requirement 80). An
       estimate made before the RTL gave 31 to 35 cycles.
   * - Latency, both lanes saturated
     - At most 54 cycles in the ``latency`` test and at most 67 in the mixed
       ``lockstep`` rows (requirement 128), measured by ``make test``. With
       every flow at two workers the port is loaded to 8/9 and results wait
       in the result queue. While the workers run in lockstep they wait at
       most 113 cycles in ``make test`` and 112 in the same rows run in
       Verilator. The last results of a run, which the lagging workers
       complete back to back, wait up to 128 and 182 cycles. An estimate made
       before the RTL gave 45 to 76 cycles for use case 1 traffic.
   * - fp32 add, TwoSum
     - Three and four pipeline stages.

A burst in which both lanes complete two-worker slots back to back makes
results at twice the rate of the single 256-bit port. The result queue then
grows and the latency of the later results passes 128 cycles, which no single
egress of this width can avoid. The top-level tests measure the latency of each
result, in this burst as well as with use case 1 traffic. In ``make test`` the
``burst`` test (eight flows of two workers with W = 16, rank 0 first) takes its
128 results without lowering ``tready`` and measures at most 487 cycles, and
the ``latency`` test measures at most 54 cycles with both lanes saturated.
