Host transport verification plan
================================

The transport is verified at the ports of ``ina_rdma_top`` by two benches that
share one class package (``dv/rdma/tb/``). The back-to-back bench
(``tb_rdma.sv``) connects two instances through a pair of lossy links, with an
AXI4 memory model, an APB master, a work-request driver and a completion sink
on each. The directed bench (``tb_rdma_peer.sv``) drives one instance from a
scripted peer and is described with its own tests. Both were written from the
interface specification alone, and the bound checker modules of the RTL run in
every test with their assertions on.

Reference model
---------------

We cannot know the exact cycle at which the block decides anything, so the
model (``ina_rdma_tb_model.sv``) is a checker of observed events rather than a
cycle predictor. A monitor hands it every work-request handshake, every whole
frame at each transmit and receive port, every read burst at its last beat,
every write burst at its write response and every completion, once a cycle and
in that order, so a cause is always seen before its effect. The model keeps the
send and receive state of every QP at both ends as the specification defines
it, and checks each event against it:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Checks
   * - Post
     - Refusal and its status, by the specification's order; otherwise the
       message is segmented, and its PSNs and MSN are assigned.
   * - Data packet sent
     - The whole header beat against segmentation, the payload against host
       memory, new PSNs in order and below ``snd_una + W``, and a packet sent
       again only after an ACK that marks it lost or at a time when the
       retransmission timer can have expired. A PSN sent again more than 3,000
       cycles after its ACK arrived fails.
   * - ACK or NAK sent
     - ``cum_psn`` never goes back and never passes a PSN whose write
       responses have not all been seen. Every SACK bit stands for such a
       placed PSN inside the window. ``msn`` is exactly the last completed MSN
       for ``cum_psn``. A held ACK sits on the placed last PSN of a message
       with an immediate. A NAK carries the syndrome and PSN of the error,
       and no ACK follows it.
   * - Packet received
     - Classification by ``d`` as the specification gives it. Because the
       design's ``rcv_nxt`` is only known to lie between the last cumulative
       PSN that it sent and the first unplaced PSN, the duplicate, stale and
       too-new counters are kept as ranges. A header or region error predicts
       the NAK.
   * - ACK received
     - Validity (``CNT_DROP_ACK_INVALID``), the new ``snd_una``, the PSNs that
       it acknowledges and the ones that it allows to be marked lost.
   * - Read burst
     - Burst rules, and no read of a work request after its completion.
   * - Write burst
     - Burst rules, inside one packet of an accepted PSN, every beat written
       exactly once and equal to the source, placed when the last burst of a
       packet returns.
   * - Completion
     - Send completions of a QP in posting order, OK only once ``snd_una`` has
       passed the last PSN, error and flush statuses after a NAK or a retry
       limit. Receive completions in MSN order, only for messages with an
       immediate, once every PSN up to the message's end is placed, with the
       MSN, immediate and length of the message.

At the end of a test every message must have been placed exactly once, with
both its completions seen, and the destination memory must equal the source.
The model then gives every counter of both instances exactly or as a range,
except ``CNT_TIMEOUT`` and ``CNT_DROP_FETCH_LATE``, and the test reads all
twenty counters of both instances through APB and compares them.

The same file holds a behavioural transport end written from the
specification. Two of them, back to back through the same links and judged by
the same checker, form the model's own tests (``model_*``), which need no RTL.
``model_faults`` breaks one end in four ways (a send at ``snd_una + W``, a beat
written twice, a completion before its last ACK, a SACK bit for an unplaced
PSN), and the checker must report each.

Links
-----

A link (``ina_rdma_tb_channel.sv``) carries whole frames from one transmit port
to the other receive port. It drops, duplicates, reorders and flags frames bad
with percentages set per test, delays them in order by a fixed or random number
of cycles, and drops chosen packets or ACKs once. A reordered frame is
overtaken by 1 to ``reorder_depth`` later frames, so a depth below the reorder
threshold never displaces a PSN by the threshold within its QP.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Test
     - Stimulus
     - Checks beyond the model
   * - ``model_clean``, ``model_loss``, ``model_qp_reset``, ``model_faults``
     - Two behavioural ends, 4 to 8 QP pairs, with loss, duplicates,
       reordering, bad frames and PSN wrap, a QP reset, and broken ends.
     - No retransmission on a clean link; every fault found.
   * - ``smoke``
     - Two QP pairs, ten messages each way.
     -
   * - ``traffic``
     - Eight pairs, messages of 1 beat to 8 KiB, half with immediates, start
       PSNs just below the wrap, memories with 40 to 60 cycles of latency and
       30% backpressure.
     -
   * - ``chaos``
     - Six pairs, 3% drop, 2% duplicate, 5% reorder and 1% bad frames each
       way, up to 60 cycles of jitter.
     -
   * - ``loss``
     - 8 KiB messages on four pairs, 40 each, first on clean links, then on
       four other pairs at 1% loss each way.
     - Target: data packets sent again at most 1.2 times those lost, and
       throughput at least 85% of the clean figure.
   * - ``reorder``
     - 20% of frames reordered by fewer than the threshold, both ways.
     - Target: no retransmission.
   * - ``tail_loss``
     - The last packet of a message dropped once, then the only ACK of a
       message dropped once.
     - Target: each repaired by exactly one expiry (``CNT_TIMEOUT``).
   * - ``tx_rate``
     - 64 KiB messages on one QP, then on eight, reads answered after 200
       cycles, no loss.
     - Target: transmit port busy in at least 95% of the cycles from the
       first data beat to the last.
   * - ``rx_rate_large``, ``rx_rate_small``
     - A packet generator into one instance's receive port, 20,000 packets of
       1,024 bytes at line rate, or of 32 bytes at one every four cycles,
       over eight QPs, writes answered after 200 cycles.
     - Target: no cycle with ``s_axis_rx_tready`` low.
   * - ``small_messages``
     - 32-byte messages on 64 QPs from one instance.
     - Target: at least one data packet every four cycles.
   * - ``small_messages_slow``
     - 32-byte messages on 64 QPs from one instance, reads answered after
       1,200 cycles, so that more packets wait for their payload than the
       transmit path has descriptors (128).
     -
   * - ``place_slow_writes``
     - A packet generator into one instance's receive port, 6,000 32-byte
       messages on 60 QPs with at most eight outstanding per QP. Every 300th
       write is answered after 3,000 cycles and the others after 100, and a
       spare QP is set up and reset as fast as the control port allows, so
       that more packets wait for their placed reports than placement has
       records (64).
     - The last ACK of every QP covers all of its packets.
   * - ``latency``
     - Forty single messages, one at a time, ACK coalescing of 1.
     - Target: the three latencies of the specification, 24 cycles each.
   * - ``reset_traffic``
     - Reset of both instances in mid-traffic, a register read and a post in
       the first cycle after reset, then traffic again.
     - ID read, refusal of the post.
   * - ``qp_reset``
     - One pair reset and set up again with PSNs half the space away while
       three pairs run.
     -
   * - ``cqe_hold``
     - One instance's completion output held for about eleven timeouts, more
       than the retry limit.
     - Every resend is a probe, each probe is answered by a held ACK, and no
       send side enters the error state.
   * - ``random_init``
     - ``traffic`` with both instances started from a random state.
     -

Every test also has a cycle budget of about four times the cycles of a passing
run, which the testbench prints at the start, and a run that is not done
within it fails. The watchdog for 20,000 cycles without a handshake cannot end
a livelock in which ACKs keep flowing, but the budget does. ``rx_rate_large``
has 2,000,000 cycles, three times its run, and the model's own tests have the
same.

Results
-------

Figures from ``make test-rdma`` (the simulator, the seeds of
``dv/rdma/tests/top.list``). Verilator gives the same verdicts, with a small
messages figure of 3.64 cycles a packet and 10 packets sent again for 10 lost.

.. list-table::
   :header-rows: 1
   :widths: 40 18 24 18

   * - Target
     - Limit
     - Measured
     - Test
   * - Tx throughput, 1 QP
     - 95% busy
     - 100.0% (25,344 beats in 25,344 cycles)
     - ``tx_rate``
   * - Tx throughput, 8 QPs
     - 95% busy
     - 100.0% (50,688 beats in 50,688 cycles)
     - ``tx_rate``
   * - Rx, 1,024-byte packets at line rate
     - 0 cycles
     - 0 (20,000 packets in 660,002 cycles)
     - ``rx_rate_large``
   * - Rx, 32-byte packets every four cycles
     - 0 cycles
     - 0 (20,000 packets in 80,002 cycles)
     - ``rx_rate_small``
   * - Small messages
     - 4 cycles a packet
     - 3.69 (2,560 packets in 9,434 cycles)
     - ``small_messages``
   * - Post to first header, beyond memory time
     - 24 cycles
     - 16
     - ``latency``
   * - Last write response to receive completion
     - 24 cycles
     - 6
     - ``latency``
   * - ACK to send completion
     - 24 cycles
     - 4
     - ``latency``
   * - Data packets sent again against those lost
     - 1.2 times
     - 13 for 13
     - ``loss``
   * - Throughput at 1% loss
     - 85%
     - 98.2% (whole runs 90.3%)
     - ``loss``
   * - Retransmissions under reordering
     - 0
     - 0 (93 and 85 frames reordered)
     - ``reorder``
   * - Expiries to repair a lost last packet, and a lost last ACK
     - 1
     - 1 and 1
     - ``tail_loss``

The throughput at 1% loss is taken between the send completions of the first
and last tenth of each run's messages, so that the start and the tail of a run
do not count. The whole-run figure is printed beside it. The timeout of that
test is 64 ticks of 64 cycles, because a shorter one expires during an
ordinary SACK recovery behind a full transmit buffer and resends packets that
were never lost.

Every test of the list passes in the simulator and in Verilator.

What is not checked
-------------------

A PSN sent again up to 1,100 cycles after the ACK that acknowledged it is
accepted, because the send decision can come that long before the packet
leaves (a full transmit buffer and the read latency), so a wrong choice made
just after an ACK is found only by its count. The model does not predict when an ACK is sent, so the coalescing count and
timer are seen only through their effects, and the syndrome of an ACK is
checked only when it is held or a NAK. ``CNT_TIMEOUT`` and
``CNT_DROP_FETCH_LATE`` are not predicted. A retransmission is checked for a
cause, but one that the timer could have caused is accepted even if the timer
had not expired. The send error state from a retry limit is accepted when the
completion says so. Read and write errors, NAKs, region violations and
completion-queue overflow are left to the directed bench.

Directed tests against a scripted peer
--------------------------------------

The directed tests drive one ``ina_rdma_top`` from a scripted peer on its
network ports (``tb_peer`` in ``dv/rdma/tb/tb_rdma_peer.sv``, file list
``dv/rdma/tb/ina_rdma_tb_peer.f``, test list ``dv/rdma/tests/peer.list``). The
peer builds data, ACK and NAK header beats field by field from the bit tables
of the interface specification, sends them into the receive port and decodes
every packet of the transmit port. The host side is driven by the work-request
driver, the completion sink and an AXI4 memory model that checks the master's
bursts (INCR, 32-byte beats, at most 32 beats, no 4 KiB crossing, all strobes
set, payload held until ready) and records every burst with its cycles.

Every expected header, completion, memory write and counter change is worked
out by hand from the specification inside the test. Counter checks read all
twenty counters and require every counter that the test does not name to stay
unchanged, so a drop that is counted under the wrong reason fails. A test
fails on any missing packet or completion within its bound, and a watchdog
ends a test after 20,000 cycles without a handshake.

Two lines of the list (``rdma_reset_first_cycle_random`` and
``rdma_recv_basic_random``) start the design from a random state. The
testbench drives ``rst_n`` high at time zero and low half a clock period later,
so registers that start from a random state see the asynchronous reset before
the first clock edge.

Unless a test says otherwise, the settings are a reorder threshold of 3, ACK
coalescing and the ACK timer off, 16 cycles per tick, and host memory that
answers reads and writes four cycles after their last handshake.

Receiving and sending
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Drives and checks
     - Covers
   * - ``rdma_recv_basic``
     - A one-packet WRITE with immediate and a three-packet WRITE. Checks each
       write, the ACKs (ack_req on the last packet only), the receive
       completion and none for the plain WRITE.
     - Normal receive
   * - ``rdma_send_basic``
     - Two work requests (2,080 and 32 bytes). Checks every header field,
       payloads against host memory, no completion before the ACK, and the
       completions in order.
     - Segmentation
   * - ``rdma_recv_psn_wrap``
     - A four-packet message at PSNs FFFFFE to 1 (W = 8), sent as 0, FFFFFE,
       FFFFFF, 1. Expects a SACK of PSN 0 across the wrap, no ACK for in-order
       packets without ack_req, then cum_psn 2 and one receive completion.
     - PSN wrap, receive
   * - ``rdma_send_psn_wrap``
     - A 4 KiB request from send PSN FFFFFE. A SACK of PSNs 0 and 1 marks only
       FFFFFE lost (three below 1), which must be sent once more.
     - PSN wrap, send
   * - ``rdma_sack_holes``
     - Eight packets, SACK of 1002, 1003 and 1005: 1000 and 1001 are sent
       again, 1004 is not. ACKs below ``snd_una``, with a SACK bit at
       ``snd_nxt`` and beyond ``snd_nxt`` are dropped and counted. The window
       then opens for the next message.
     - SACK holes, stale ACKs
   * - ``rdma_recv_classify``
     - W = 4, ``rcv_nxt`` 101: a duplicate while the first copy waits for its
       write response (no ACK), placed duplicate, d = -1, d = -W (duplicate),
       d = -W - 1 (stale), d = W (too new), d = W - 1 (accepted), and a packet
       for a QP never set up. Checks each counter, each ACK and that no drop
       writes memory.
     - Classification table
   * - ``rdma_cq_backpressure``
     - Twelve WRITEs with immediate received and twelve requests sent while
       the completion output is ready 15% of cycles. Checks every completion
       once, in MSN order and posting order.
     - Completion backpressure
   * - ``rdma_sq_overflow``
     - Eight requests outstanding, a ninth refused with
       ``CQE_REFUSED_FULL``; then a zero length, a length of 48 and an
       unaligned local and remote address refused as invalid, a post to a QP
       in reset refused, and MSNs that continue at 8.
     - Send-queue overflow
   * - ``rdma_ack_coalesce``
     - ACK_COALESCE 4: in an eight-packet message an ACK follows the fourth
       placement and the last packet only. ACK_TIMEOUT 4 ticks: one ACK within
       five ticks of a placement, none while nothing is placed.
     - ACK due rules
   * - ``rdma_tx_alternation``
     - Transmit port held until four data packets are fetched and four ACKs
       owed, then released: the eight frames alternate between the kinds.
     - Transmit port order

Errors
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Drives and checks
     - Covers
   * - ``rdma_region_violation``
     - A packet ending at the region limit is placed. One beat past the
       limit, one beat below the base, and a sum that wraps in 64 bits but not
       in 65 each get a NAK for a remote access error with the packet's PSN and
       no write. A later packet gets the same NAK. Checks the receive error
       bit, the interrupt and ``irq``.
     - Region violation
   * - ``rdma_t12_inconsistent_headers``
     - Sixteen inconsistent headers (each rule of the specification, plus one
       that also lies outside the region), each on its own QP: NAK for an
       invalid request, no write. A valid message arriving as 402, 400, 401 is
       placed and completes.
     - T12
   * - ``rdma_malformed_frames``
     - Unknown opcodes, a two-beat ACK, payload lengths of 0, 48 and 1,056,
       frames one beat short, one beat long, of 40 beats and of a header alone,
       bad frames, and QP numbers 64 and FFFFFF. Checks the first reason's
       counter, that nothing else moves, and that a good packet is still
       accepted at the same PSN.
     - Malformed and bad frames
   * - ``rdma_read_error``
     - The second packet's read of a two-packet request fails (W = 2). The
       request completes with ``CQE_READ_ERROR``, the next with
       ``CQE_FLUSHED``, the failed PSN never leaves, and a later ACK is
       dropped.
     - Read error
   * - ``rdma_write_error``
     - A write response with an error: NAK for a remote access error, same
       NAK for the next packet, and a reset and setup bring the QP back.
     - Write error
   * - ``rdma_retry_exhausted``
     - Two one-packet requests, no ACKs, retry limit 2, timeout 4 ticks. Three
       rounds of both packets with the expected spacing, then
       ``CQE_RETRY_EXCEEDED`` and ``CQE_FLUSHED`` and nothing more.
     - Retry exhaustion
   * - ``rdma_qp_mid_traffic``
     - Setup of one QP and reset of another while packets and writes are in
       flight: refused setups (QP ready, window of 1 and 128), pslverr for a
       command while busy, no write or ACK of the reset QP after its reset is
       done, drops for it, a new setup with new PSNs, and a sender reset that
       discards outstanding requests without completions.
     - QP setup and reset in mid-traffic

Resets and registers
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Drives and checks
     - Covers
   * - ``rdma_reset_first_cycle``
     - A data frame and a work request offered from inside reset, ready high
       on every output port, and an APB read whose setup phase is on edge 3.
       The frame and the request are taken exactly on edge 3, ID reads back
       without a wait state, the frame is dropped for a QP in reset and the
       request refused.
     - Access in the first cycle after reset
   * - ``rdma_qp_reset_first_cycle``
     - A packet and a post right after a QP reset completes (seen on ``irq``)
       are dropped and refused. Right after a setup completes they are
       accepted.
     - Access after a QP reset and setup
   * - ``rdma_reset_alone``
     - Reset of an idle block after settings, a setup and a counted drop:
       every register back to its reset value, then normal traffic.
     - Reset alone
   * - ``rdma_reset_traffic``
     - Reset with a transmit packet half sent, a receive frame half taken and
       writes open. Checks reset values, no activity afterwards, and traffic on
       both QPs after a new setup.
     - Reset in mid-traffic
   * - ``rdma_registers``
     - Reset values, every read-write field with three patterns, unmapped
       offsets (zero, no pslverr, writes ignored), INT_STATUS write-one-to-clear
       and ``irq``, CMD_STATUS after a command, and counter clear by bit.
     - Registers

Design review findings
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Drives and checks
     - Covers
   * - ``rdma_t1_refused_post_full_cq``
     - Completion output held, sixteen refusals fill the queue, then a post to
       a full send queue and one to a QP in reset wait with ``s_wr_ready`` low
       until the output is released. Every refusal once, then eight OK
       completions.
     - T1
   * - ``rdma_t2_held_ack_receiver``
     - Completion queue full: eight WRITEs with immediate at PSNs 500 to 507
       get held ACKs with growing SACKs, a resend of 500 a held ACK. After the
       release the completions come in MSN order and the last ACK has
       cum_psn 508 and MSN 7.
     - T2
   * - ``rdma_t2_held_ack_sender``
     - Timeout 8 ticks, held ACKs every 80 cycles for over nine timeouts,
       retry limit 1: no retransmission and no expiry. Then held ACKs only in answer to probes:
       each expiry sends ``snd_una`` once as a probe, identical to its first
       transmission, four times past the retry limit without an error, then OK
       on the ACK.
     - T2
   * - ``rdma_t3_late_read_after_ack``
     - PSN 40 marked lost while the transmit buffer is full, then
       acknowledged: no read of its memory after the SACK, OK completion. Then
       a slow retransmission read that fails after the ACK: counted late, the
       QP carries on, and the completion waits for the read to return.
     - T3
   * - ``rdma_t4_nak_attribution``
     - Three requests at PSNs 20 to 22, NAK of 21 with cum_psn 21 (invalid
       request) and with cum_psn 20 (remote access): OK or flushed for 20,
       the NAK's status for 21, flushed for 22.
     - T4
   * - ``rdma_t5_ack_expiry_race``
     - A full ACK at fifteen offsets around the nominal expiry (timeout 8
       ticks). No expiry acts once the window is empty, resent packets only
       from an expiry before the ACK, and none when the ACK comes 80 cycles or
       more ahead.
     - T5
   * - ``rdma_t6_small_messages``
     - 1,024 messages of 32 bytes over 64 QPs, host memory answering after 200
       cycles. Every packet and completion in order per QP, and at most four
       cycles per packet after the first round trip.
     - T6, small-message target
   * - ``rdma_t7_duplicate_unplaced``
     - Three duplicates while the first copy waits 500 cycles for its write
       response: no ACK until the placement, one write, then one ACK.
     - T7
   * - ``rdma_t8_retransmit_each_wr``
     - Eight two-packet requests, SACK of every odd PSN with a reorder
       threshold of 1: exactly the first packet of each request is sent
       again, with its own addresses, offset, MSN and payload.
     - T8
   * - ``rdma_t9_setup_after_packet``
     - A data packet and an ACK for a QP in reset, with the setup command at
       ten offsets around them (the test checks that the sweep puts the
       command both before and after the packet's ``tlast``). The early packet is either dropped or placed
       (counters agree), and the QP then runs from the state that setup gave
       it, both ways.
     - T9
   * - ``rdma_t11_ack_queue_full``
     - Thirty-two ACKs back to back behind four packets whose write responses
       take 800 cycles. Every send completion once, each before the first
       write response.
     - T11
   * - ``rdma_t13_small_retransmit_burst``
     - 64 packets of 32 bytes: the odd PSNs at one every four cycles with
       ``tready`` held high, then the even ones back to back. Every packet
       placed once, and the last ACK acknowledges all 64.
     - T13, small-packet receive target

T10 is covered by the pipeline model, not by a test.

Protocol model counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample of the protocol models is replayed at the ports. The
message model's configuration is kept where it matters (W = 4, three messages
at PSNs FFFFFF and 0, 1, and 2, so the window spans the wrap).

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Drives and checks
     - Covers
   * - ``rdma_model_1_hold_probe``
     - A held ACK of PSN 2 acknowledges the whole window. Each expiry sends PSN
       2 once as a probe, answered by a held ACK, three times with retry limit
       1, and no error; the ACK then completes the last message.
     - Model finding 1
   * - ``rdma_model_2_hold_after_sack``
     - As above, with PSN 2 SACKed before the held ACK reaches it.
     - Model finding 2
   * - ``rdma_model_3_credit_race``
     - One credit freed while a refused post and a held receive completion
       both wait, at four offsets: every completion once, the post taken only
       after the credit frees, and the ACK moves on.
     - Model finding 3
   * - ``rdma_model_4_flush_waits_read``
     - Payload reads answered after 1,500 cycles, no ACK, retry limit 1: the
       error completion comes after every read of the request has returned.
     - Model finding 4
   * - ``rdma_model_5_back_to_back_sends``
     - Eight requests posted back to back on one QP, then a four-packet one:
       PSNs consecutive, no duplicate.
     - Model finding 5
   * - ``rdma_model_6_op_after_nak``
     - A post and a setup command at eight offsets after a NAK: the NAKed
       request fails, the post is refused or flushed behind it, the setup is
       refused, and the QP stays in error.
     - Model finding 6
   * - ``rdma_model_7_owed_ack_race``
     - Ten rounds of six out-of-order packets with short write latencies and
       a transmit port ready half the time: the last ACK of a round carries
       every SACK bit, and the one after the gap fills the new cum_psn.
     - Model finding 7
   * - ``rdma_model_8_reset_held_completion``
     - Reset of a QP whose receive completion waits for credit: done with the
       completion output still held, the completion is discarded, and the QP
       works after a new setup.
     - Model finding 8

Unit testbenches
----------------

The two state pipelines are the hardest units, so each has a testbench of its
own (``dv/rdma/unit/responder`` and ``dv/rdma/unit/requester``, lists
``tests.list`` in each, run by ``make test``). Each drives its unit's ports
with models of the neighbouring units and compares every output, cycle by
cycle one cycle after each handshake, with a reference of the receive or send
rules written from the interface specification. Both references were written
by the author of the unit's RTL, so they are not independent of it, and the
top-level benches above remain the independent check.

Mutants
-------

The transport's 30 deliberate test bugs are in ``dv/mutants/rdma_mutants.tsv``
(drawn with ``draw.sh -b rdma -s 1 -n 30``, as the table's comment line
records), with follow-up tests in ``dv/mutants/rdma_followup.tsv``.
``make mutants`` runs the rows of the units listed in
``dv/mutants/rdma_units.txt``, which now holds every unit. In the run of
``.ci/run`` 29 rows were killed by their test or follow-up test and one (m20)
was waived: it plants a default in the receive unit's free-entry pick that
the pick overwrites whenever a frame claims an entry, because a first payload
beat is taken only while ``tready`` shows a free entry. ``make formal`` proves
that invariant on ``ina_rdma_rx`` by k-induction at depth 4
(``formal/sby/rdma_rx_claim.sby``), and the receive checker's
``a_write_owned_entry`` states it in simulation. Four rows first survived and are now killed by the cycle
budgets of the back-to-back tests (m06, m08) and by ``small_messages_slow``
(m14) and ``place_slow_writes`` (m18).
