Transport protocol models
=========================

Two Murphi models check the host transport before its requester and
responder RTL: a message model of the selective-repeat protocol between one
requester and one responder, and a cycle-by-cycle model of the two state
pipelines. ``make model`` runs them with rumur together with the reduction
engine's models. They do not run in CI. The figures below were taken with
``MODEL_THREADS=2`` and ``MODEL_MEMORY_KIB=4194304`` on a machine shared with
other jobs.

.. list-table::
   :header-rows: 1
   :widths: 26 44 15 15

   * - Run
     - Configuration
     - States
     - Time (2 threads)
   * - ``rdma_protocol``
     - one QP, unbounded loss, timer free to expire at any time, retry limit 1
     - 2,087,366
     - 30 s
   * - ``rdma_protocol_live``
     - at most two losses, patient timer, retry limit 3, liveness
     - 1,139,666
     - 45 s
   * - ``rdma_pipeline``
     - both pipelines, two QPs, three outside inputs
     - 7,367,875
     - 121 s
   * - ``rdma_pipeline_requester``
     - requester pipeline alone, two outside inputs
     - 197,207
     - 5 s
   * - ``rdma_pipeline_responder``
     - responder pipeline alone, four outside inputs
     - 1,920,040
     - 41 s

Message model
-------------

``rdma_protocol.m`` holds the requester and the responder of one QP with a
window of four. The PSN space is 16 in place of 2^24, and the run starts at
PSN 15, so the wrap falls inside the first message. The host posts three
messages in a fixed shape: two packets with an immediate, one packet without,
and one packet with an immediate. The receiving host's completion queue has
one entry and is drained at any time, so rcv_nxt does stop at a message end
and held ACKs happen. The reorder threshold is 2.

Both links lose, duplicate and reorder. The data link holds at most three
packets and the ACK link at most two. Placement reports come back in any
order, which includes the in-order responses of the AXI4 write master. An
owed ACK may leave at any time, which stands for the placed-packet count and
the coalescing timer. The ``rdma_protocol_live`` run bounds the loss to two
packets, lets the timer expire only when nothing is left that could still
bring an ACK, and checks that every message completes from every reachable
state.

The model checks that:

- each PSN is written to host memory at most once, at its own PSN, with the
  serial-number classification agreeing with the true distance;
- completions leave in posting order at both ends, and a message completes at
  the requester only after the responder has completed it;
- no message completes at the responder before all its packets are placed;
- rcv_nxt passes no unplaced PSN, no PSN that was never sent, and no message
  end with an immediate without completion-queue room;
- no PSN at or beyond ``snd_una + W`` is sent, no retransmission falls outside
  the window, and the probe only goes to a PSN that the responder has placed;
- a correct responder never produces an ACK for a PSN not yet sent, a SACK
  bit at or beyond ``snd_nxt``, or a too-new data packet;
- a state with unfinished work always has something other than a loss that
  can happen;
- with the loss budget below the retry limit, retries never run out, even
  while the receiving host holds its completions.

Pipeline model
--------------

``rdma_pipeline.m`` steps both state pipelines one clock at a time at two QPs
and a window of four. Each pipeline has one input register per source and
takes at most one operation a cycle in a fixed priority. The requester's
order is setup, reset, ACK, timer expiry, fetch error, completion, post and
send. The responder's order is setup, reset, data, placed, write error and
completion.

Stage 1 reads the QP's state from a table with a registered read. Stage 2
decides the new state and takes completion credit. Stage 3 writes the table.
Stage 3 forwards its state to stage 2 and to the value latched by stage 1
when they hold the same QP. There is no other forward and no stall except
that an empty input is not issued and a post is not issued without credit.

Every QP lives three PSNs at a time: work request 0 holds PSNs 0 and 1 and
work request 1 holds PSN 2, both with an immediate. The send queue holds two
work requests, the completion queue two entries, the tx buffer room for two
reads, and reads are numbered modulo 4. The retry limit is 1. Both QPs start
set up. The outside inputs (setup, reset, post, ACK or NAK, fetch error,
data, write error) are counted against a budget per run, and at most one
outside event arrives per cycle. Sends and completions are raised from the
summary flags as soon as their input is free. Timer expiries and placement
reports are raised at any time, a read returns in any cycle, the host takes a
completion in any cycle, and the egress sends the owed ACK of one QP in any
cycle. ACK inputs carry a cumulative PSN and SACK bits that were valid for
the QP's state when the ACK was enqueued.

The model checks that:

- the state that stage 2 decides from always equals the table as written by
  every earlier operation, so the pipeline matches a one-at-a-time reference;
- credit never goes below zero or above the queue size, and every credit not
  free is a completion in the queue or a post's reserve;
- no work request completes, by ACK or by flush, while one of its reads is
  outstanding;
- no acknowledged PSN is chosen for retransmission and no PSN at or beyond
  ``snd_una + W`` is sent;
- a placement report always finds its PSN seen and not yet placed;
- an ACK that is not owed always describes the responder's current state;
- with both pipelines idle, a QP that waits for a completion has credit for
  it or a completion in the queue that the host will take.

Decisions
---------

The models settle these points, and the RTL and the interface specification
follow them.

Receiver
~~~~~~~~

#. An ACK is due when a packet is placed (in the RTL after the placed-packet
   count or the coalescing timer), when a packet is accepted out of order
   (``d > 0``), for a duplicate of a placed PSN, for every packet with
   ``d < 0`` or outside the window, when a held rcv_nxt moves on, and on a
   move to the error state (a NAK). An in-order acceptance and a duplicate
   of a seen but unplaced PSN owe nothing.
#. SACK bits report placed PSNs only. Bit i stands for ``cumulative + 1 + i``,
   so at most ``W - 1`` bits can be set.
#. An ACK is held when the PSN at rcv_nxt is placed, which happens only while
   its message waits for completion-queue room.
#. The owed flag is set by stage 3 together with its write and cleared by the
   egress as the ACK leaves. A set in the cycle of a clear wins, and the ACK
   is built from the state before that cycle's write. Setup and reset clear
   the flag.
#. The model takes a responder reset only while no placement report of the
   QP is still to come and no completion is held. The block takes a reset at
   any time, discards a held completion, and finishes the reset command only
   once the placement reports have come back, which the model does not
   cover.

Sender
~~~~~~

#. An ACK is dropped and counted when its cumulative PSN lies outside
   ``[snd_una, snd_nxt]``, a SACK bit lies at or beyond ``snd_nxt``, or it is
   held with a cumulative PSN equal to ``snd_nxt``. From a correct responder
   only the stale case (below ``snd_una``) occurs.
#. A held ACK acts on its cumulative and SACK parts as any ACK does, marks
   its cumulative PSN acknowledged, clears the retry count and restarts the
   timer.
#. The reorder threshold marks lost every PSN still in flight on its first
   transmission that is at least ``REORDER_THRESHOLD`` below the highest
   acknowledged PSN. SACK bits and the held PSN of a held ACK count. The
   highest acknowledged PSN can be taken from the window's own states, since
   an acknowledged PSN stays so until snd_una passes it, so no extra register
   is needed.
#. A timer expiry marks lost every PSN of the window not acknowledged and
   raises the retry count. When every PSN of the window is acknowledged (the
   receiver holds snd_una), it sets a probe flag instead: snd_una is sent
   once more without leaving the acknowledged state. The probe is answered
   by a held ACK, or by the ACK that was lost after the hold ended. The
   expiry past the retry limit moves the QP to the error state.
#. Because each hold costs one retry before its probe is answered, a hold
   tolerates ``RETRY_LIMIT - 1`` losses in a row before the QP fails.
#. The tx scheduler sends a QP's lost PSNs lowest first, then its probe,
   then new PSNs.
#. An expiry carries the timer epoch of the QP, a bit that toggles whenever
   snd_una advances or a held ACK arrives. Stage 2 drops an expiry whose
   epoch differs or whose QP has ``snd_una = snd_nxt``.
#. A work request completes, by ACK or by flush in the error state, only when
   every read issued for it has returned. A read number counts as
   outstanding while it lies in ``[returned, issued)`` modulo the counter
   size. A stale number can only delay a completion, never allow an early
   one.
#. A fetch error fails the QP only for a PSN in the window that is not
   acknowledged.
#. The model takes a requester reset only while no work request and no read
   of the QP is outstanding. The block discards the work requests with no
   completion and finishes the reset command once the reads have returned,
   which the model does not cover. Setup is refused unless the QP is in
   reset.

Pipelines
~~~~~~~~~

#. The only forwards are from stage 3 to stage 2 and from stage 3 to the
   value latched by stage 1, for the same QP. Both are needed.
#. A post reserves one credit when it issues, checked against the
   registered credit count, and stage 2 gives it back when the post is
   accepted. A refused post keeps it for its error completion.
#. In one cycle the post's reserve is taken first, then the requester's
   stage 2, then the responder's stage 2. Each producer takes only what is
   left, and a producer that finds no credit leaves its completions to a
   later completion operation.
#. Returned reads, completion-queue reads by the host and owed-ACK clears are
   counters and flags beside the pipelines. Stage 2 reads them directly in
   the cycle it decides.

Findings
--------

Each finding is a directed test in the test plan, written as the stimulus
below.

#. A held ACK that marks snd_una acknowledged, with an expiry that only marks
   unacknowledged PSNs lost, exhausts the retries of a healthy QP. The host holds the completion of
   message 0 (PSNs 15 and 0), PSNs 1 and 2 are placed, the responder holds
   at PSN 2 and sends a held ACK, and the timer then expires with nothing to resend
   until the QP fails. The probe fixes it.
#. Putting the held PSN back in the retransmitted state instead of the probe
   is not enough. PSN 2 is SACKed while PSN 1 is missing, then PSN 1 is
   placed and rcv_nxt holds at PSN 2, so the held PSN is already
   acknowledged and nothing is resent.
#. A refused post could find no credit. With one credit left, a post to a QP
   in reset issues while the other pipeline's stage 2 takes the last credit,
   and the refusal in the next cycle has none. The reserve at issue fixes it.
#. A flush could complete a work request while its read was outstanding. A
   post is sent, its read does not return, and two expiries fail the QP, so
   the flush completed the request with host memory still being read. The
   flush now waits for the reads.
#. Without the forward into stage 2, two sends to one QP in consecutive
   cycles go wrong. The second decides from the state before the first and
   sends the same new PSN again.
#. Without the forward into stage 1, a setup read in the cycle that a NAK of
   the same QP is written sees the QP ready instead of in error.
#. If the egress clear won over a stage 3 set, an out-of-order PSN placed in
   the cycle that the owed ACK leaves would never be SACKed. The ACK carries
   the state before the placement and the flag ends clear.
#. A responder reset with a held completion dropped that completion, and a
   completion operation queued behind the reset then found no state. The
   model now takes the reset only while no completion is held, and in the
   block a completion operation for a QP in reset does nothing.

What the models leave out
-------------------------

The message model has one QP and four PSNs, so a stale packet is at most
three PSNs old and the aliasing limit of the PSN space is not reached. It
leaves out NAKs and receive-region errors, the requester's completion credit
and payload reads, MSNs, the ACK-request bit and QP setup and reset. Placement
is free in order, which covers the in-order AXI4 write responses.

The pipeline model runs three PSNs per QP lifetime, so the window never
fills. The window bound is covered by the message model. Its ACKs come from a
correct responder, and the RTL's ACK range checks are left to the tests. The
timer scan, the tx scheduler, the tx buffer, placement and egress are reduced
to the inputs that they raise. It has no counters, no APB port and no
interrupt. Data arrival checks neither the receive region nor the header.
Both pipelines together fit in five minutes only at three outside inputs,
the requester alone at two and the responder alone at four. The alone runs
replace the other pipeline by a producer that takes credit in any cycle.
