Elgon-INA interface specification
=================================

Elgon-INA sums fp32 gradient contributions from the workers of a flow and sends
one rounded result for every sequence number. Contributions arrive on two
256-bit AXI4-Stream lanes from the crossbar, results leave on one 256-bit
AXI4-Stream master towards the traffic manager, and software sets flows up and
tears them down through an APB4 port. This document gives everything that can
be seen at those ports and registers. The microarchitecture is described in
the design description.

Clock and reset
---------------

The block has one clock, ``clk``, at 400 MHz, and one active-low asynchronous
reset, ``rst_n``. The reset is released inside the block through a two-flop
synchronizer, so the block leaves reset on the second rising edge of ``clk``
after ``rst_n`` rises.

While the block is in reset, including those two cycles, no port accepts a
transfer: ``s0_axis_tready``, ``s1_axis_tready``, ``m_axis_tvalid``,
``pready`` and ``irq`` are low. Reset returns every flow to idle, frees every
slot, empties every buffer and queue and clears every register and counter to
its reset value. The accumulator, packet buffer and result memories are not
cleared and need not be, because their contents are only used under the
counts, tags and states that reset clears.

Each lane's ``tready`` is driven by a register that resets low and is set by
the first rising edge of ``clk`` after the block leaves reset. Counting from
the first rising edge that samples ``rst_n`` high as edge 1, the block leaves
reset on edge 2, ``tready`` rises on edge 3, and the earliest beat that a lane
takes is the one sampled on edge 4. A header beat that a sender presents from
edge 2 on is therefore taken on edge 4.

A result packet that is being sent when reset is asserted is abandoned without
its ``tlast``. The receiver must discard an open packet when it sees a beat
with ``tuser.first`` set, which marks the first beat of every packet.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``s0_axis_tvalid``, ``s1_axis_tvalid``
     - in
     - 1
     - Contribution lane beat valid
   * - ``s0_axis_tready``, ``s1_axis_tready``
     - out
     - 1
     - Contribution lane ready
   * - ``s0_axis_tdata``, ``s1_axis_tdata``
     - in
     - 256
     - Header or payload beat
   * - ``s0_axis_tlast``, ``s1_axis_tlast``
     - in
     - 1
     - Last beat of a frame
   * - ``s0_axis_tuser``, ``s1_axis_tuser``
     - in
     - 1
     - Bad frame flag, sampled with ``tlast`` only
   * - ``m_axis_tvalid``
     - out
     - 1
     - Result beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - Result ready from the traffic manager
   * - ``m_axis_tdata``
     - out
     - 256
     - Result beat
   * - ``m_axis_tlast``
     - out
     - 1
     - Last (eighth) beat of a result packet
   * - ``m_axis_tdest``
     - out
     - 8
     - Multicast group tag, or the worker's rank for a re-send
   * - ``m_axis_tuser``
     - out
     - 100
     - Result sideband, see `Result packets`_
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready``
     - out
     - 1
     - APB4 ready
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pslverr``
     - out
     - 1
     - APB4 error response
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high

Contribution frames
-------------------

A contribution is a frame of nine beats on one lane: one header beat from the
parser, then eight payload beats with 64 fp32 values, with ``tlast`` on the
ninth beat. The two lanes are independent and may carry any flow.

.. list-table:: Header beat
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``flow``
     - Flow number, 0 to 63
   * - 31:8
     - ``seq``
     - Sequence number, 24 bits
   * - 39:32
     - ``rank``
     - Worker rank in the group, 0 to 63
   * - 255:40
     - reserved
     - Ignored

Payload beat *b* (0 to 7) carries elements 8\ *b* to 8\ *b* + 7, element
8\ *b* + *j* in bits 32\ *j* + 31 to 32\ *j*. The same layout is used for
result packets.

A frame is checked at its ``tlast``. It is dropped, and leaves no trace in the
block, when ``tuser`` is set with ``tlast`` (counted as bad), or when it has
other than nine beats, or its header carries a flow or rank of 64 or more
(counted as malformed). A frame that flags bad and is also malformed is counted
as bad. A frame longer than nine beats is taken in full until its ``tlast`` and
counted once.

Each lane holds up to four frames. ``tready`` is high while a frame is being
received, and between frames whenever a buffer entry is free. It falls only
when all four entries hold good frames that their pass has not yet read. The
completing pass of a slot, which applies its last contribution, waits while a
result or re-send of another generation of the slot is queued or being sent,
and this is how a stalled result port holds up the lanes. With the result port
ready, ``tready`` does not fall at line rate in loss-free traffic. It can fall
for a few tens of cycles while a teardown's abort passes run, because they go
ahead of the frames waiting in the lanes, and while a completing pass waits for
a queued re-send of its slot's previous generation.

Flows, windows and slots
------------------------

Software configures a flow with a slot base, a window *W* (a power of two from
2 to 64), a group mask of up to 64 worker ranks, a multicast group tag and a
start sequence. The flow owns slots ``base`` to ``base + W - 1`` of the 128
slots. Sequence number *s* of the flow is reduced in slot
``base + (s mod W)``, so every slot serves the sequence numbers congruent to it.

Workers are self-clocked. A worker sends sequence *s* + *W* only after it holds
the result of *s*, so a slot is reused for *s* + *W* exactly when all workers
have the result of *s*. A worker that lacks a result retransmits its
contribution, and the block answers with a unicast re-send of the stored
result.

A flow number can be set up again after teardown. Its new start sequence must
lie beyond every sequence that the previous job could have sent, in 24-bit
serial order, so that late packets of the old job are classified as stale.
A new job that starts again at the old job's start sequence can mix a delayed
packet of the old job into its first window, and the block cannot detect this.

Classification
--------------

Every good frame is committed at its ``tlast``. Commits are serialized in the
order of the ``tlast`` handshakes, and when both lanes end a frame in the same
cycle, lane 0 commits first. Each commit sees the effect of every earlier
commit, including one on the same slot in the previous cycle.

A commit whose flow is not active is dropped as inactive, and one whose rank is
not in the group mask is dropped as outside the group. Otherwise the flow's
slot for the sequence decides. Each slot holds the sequence tag of its current
generation, a state, the contributor bitmap, the contribution count, and
whether the result memory still holds the previous generation's result. With
``d = seq - tag`` in 24-bit serial arithmetic (negative when bit 23 is set):

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Slot state
     - Condition
     - Outcome
   * - fresh
     - ``0 <= seq - start < W``
     - New, the first contribution of the slot. The slot becomes active with
       ``tag = seq``.
   * - fresh
     - ``seq - start`` negative
     - Stale, dropped
   * - fresh
     - ``seq - start >= W``
     - Too new, dropped
   * - active
     - ``d = 0``, rank not yet in the bitmap
     - New. The rank is added and the count increments. The slot is done
       when the bitmap equals the group mask.
   * - active
     - ``d = 0``, rank in the bitmap
     - Duplicate, dropped
   * - done
     - ``d = 0``
     - Retransmit after completion. The stored result is re-sent to the rank.
   * - done
     - ``d = W``
     - New, the first contribution of the next generation. The slot is reused
       now with ``tag = seq``, and remembers that the result memory holds the
       previous result.
   * - active
     - ``d = -W``, previous result held
     - Retransmit after completion of the previous generation. Its stored
       result is re-sent to the rank.
   * - any
     - any other negative ``d``
     - Stale, dropped
   * - any
     - any other positive ``d``
     - Too new, dropped

A group of one worker completes its slot with every contribution. A
retransmit that finds the re-send queue full is dropped and counted, because
its worker will send it again. The queue has eight entries. A re-send leaves
it when the egress takes it as the next packet, which happens while the
packet before it is still being sent. While a packet is held on a stalled
port, nine re-sends can therefore wait and the tenth retransmit is dropped. A
retransmit that is committed in the cycle in which the egress takes a re-send
from a full queue is dropped as well, because the room that the take frees is
seen only from the next cycle. Every drop increments the counter of its reason.

Summation
---------

The result of a slot generation depends only on the order in which its
contributions were committed. The contribution committed *k*-th (from 0)
updates phase ``k mod 4`` of the slot. Each phase holds a sum *S* and a
compensation *C*, and an update with value *x* is::

   (s, e) = TwoSum(S, x)
   S = s
   C = C + e

A phase that no contribution of the generation has touched yet is the identity
``(S, C) = (-0, -0)``, so the first update of a phase stores ``(x, -0)``.
``TwoSum(a, b)`` returns ``s = RN(a + b)`` and the exact error
``e = a + b - s``, with ``e = -0`` when the sum is exact or ``s`` is infinite
or NaN.

When the last contribution of the group is applied, the four phases are folded,
with phases that the generation never touched taken as the identity::

   (u, f) = TwoSum(S0, S1)
   (v, g) = TwoSum(S2, S3)
   (w, h) = TwoSum(u, v)
   c = (C0 + C1) + (C2 + C3)
   t = ((f + g) + h) + c
   r = RN(w + t)

Every operation is an IEEE 754 binary32 addition rounded to nearest, ties to
even, with subnormal operands and results kept. A partial sum that overflows
stays infinite, and ``inf - inf`` gives NaN. Every NaN result is sent as the
quiet NaN ``0x7FC00000``, and the result's invalid flag is set when any of its
64 elements is NaN. Because ``-0`` is the identity, a sum of ``-0``
contributions is ``-0``, and a sum that mixes ``+0`` and ``-0`` is ``+0``.

The result is within 2 ulp of the exact sum as long as no partial sum
overflows and the condition number of the sum (the sum of the magnitudes of
the contributions divided by the magnitude of their sum) is at most 1e3, the
largest that the ill-conditioned test checks against exact sums. A partial sum
that overflows makes the result infinite or NaN even where the exact sum is
finite. Heavier cancellation can leave no correct bit in the result, and no
flag shows it.

Result packets
--------------

A result packet is eight beats with ``tlast`` on the eighth. Beats of one
packet follow each other without gaps while ``m_axis_tready`` is high, and
packets follow each other without gaps when the next one is ready to start.
``tvalid`` and every output stay stable while ``tready`` is low.

.. list-table:: ``m_axis_tuser``
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``invalid``
     - On the ``tlast`` beat, set when any element of the result is NaN. Zero
       on other beats.
   * - 1
     - ``first``
     - Set on the first beat of every packet
   * - 3:2
     - ``kind``
     - 0 result, 1 re-send, 2 aborted result
   * - 11:4
     - ``flow``
     - Flow number
   * - 35:12
     - ``seq``
     - Sequence number
   * - 99:36
     - ``bitmap``
     - The group mask for a result or a re-send, the contributors for an
       aborted result

``kind``, ``flow``, ``seq``, ``bitmap`` and ``tdest`` hold the same value on
every beat of a packet. ``tdest`` carries the flow's multicast group tag for
results and aborted results, and the retransmitting worker's rank for a
re-send. A re-send repeats the stored result with its invalid flag.

Each completed slot generation produces exactly one result. Results of
different slots may leave in any order. Results and re-sends share the port
and are taken in turn at packet boundaries. A re-send whose result is still
being computed waits without holding up results. The order of a result and a
re-send of the same result is free, so a re-send can leave before the
multicast result that it repeats.

The slot's stored result stays in the result memory until the next generation
of the slot completes, and the completing pass of that generation waits until
every queued re-send of the stored result has left the port.

Flow setup and teardown
-----------------------

Setup and teardown are commands written through the registers. A command takes
effect at a point in the commit order: commits before it see the old flow
state, and commits after it see the new one. We count cycles from the access
phase of the ``CMD`` write as cycle 0. A frame whose ``tlast`` handshake falls
in cycle 1 or earlier is committed before the op, and one whose handshake falls
in cycle 2 or later is committed after it. A lane 1 frame that ends in the same
cycle as a good lane 0 frame commits one cycle later, so it comes before the op
only up to cycle 0. A lane 0 frame that is dropped at ``tlast`` does not delay
it. For example, a teardown written in cycle 0 still applies a frame of the
flow that ends on lane 0 in cycle 1, and drops as inactive one that ends in
cycle 2, or one that ends on lane 1 in cycle 1 together with a good lane 0
frame. A refused op changes no flow state.

Setup checks the staged configuration and either activates the flow, with all
its slots fresh, or refuses it with an error status and the error interrupt.
The checks are made in this order, and the first that fails gives the status:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Status
     - Condition
   * - busy
     - The flow is not idle (active or draining)
   * - window
     - The log2 window is outside 1 to 6
   * - range
     - ``base + W`` exceeds 128
   * - mask
     - The group mask is zero
   * - overlap
     - A slot of the range is owned by another flow, including one that is
       still draining

Teardown of an active flow makes it draining. Commits of the flow after that
point are dropped as inactive, and those before it are still applied. Every
slot that holds a partial sum is then folded and sent as an aborted result,
whose ``bitmap`` gives the ranks that contributed. The flow becomes idle, its
slots free and the teardown-done interrupt is raised only when none of its
contributions waits in the block and no result, aborted result or re-send of
it is queued or being sent. Other flows run on throughout. Teardown of a flow
that is not active is refused with the state error. The configuration of a
flow that is not idle cannot be changed, because setup refuses it.

When several flows are draining, they are finished one at a time, and the flow
being finished is completed before any other is taken. The next one is the
lowest-numbered flow whose draining bit is set in the first cycle in which the
finished flow's bit reads clear. A flow with nothing left to send can
therefore wait for another flow's aborted results to leave. For example, if
flows 12 and 3 are torn down while flow 9 is being finished, the flows become
idle in the order 9, 3, 12.

Latency
-------

Latency is counted from the ``tlast`` handshake of a slot's completing
contribution to the first beat of its result, with ``m_axis_tready`` held
high. The requirements set 80 cycles with the block otherwise idle and 128
cycles with both lanes saturated by lockstep traffic. A burst in which both
lanes complete two-worker slots back to back makes results at twice the rate
of the single result port, so their latency grows with the burst.

.. include:: registers.inc.rst
