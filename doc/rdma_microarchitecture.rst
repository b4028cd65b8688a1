Host transport design description
=================================

The transport is built around two state pipelines. The requester owns the send
state of every QP and the responder its receive state. Each takes one
operation a cycle, reads the QP's state, decides, and writes it back, and no
other unit writes QP state. Every other unit either feeds operations to a
pipeline or carries out its decisions: the receive unit and the placement
master on the receive side, the transmit scheduler, fetch and egress on the
send side, the timers, and the control unit, which also merges completions.
The interface specification gives the behaviour at the ports. This document
gives the structure behind it and the arithmetic for the sizes.

=================  =====================================  ===================
Unit               Module                                 Section
=================  =====================================  ===================
Receive            ``ina_rdma_rx``                        Receive unit
Placement          ``ina_rdma_place``                     Placement unit
Responder          ``ina_rdma_responder``                 Responder
Requester          ``ina_rdma_requester``                 Requester
Timers             ``ina_rdma_timers``                    Control and timers
Transmit           ``ina_rdma_tx``                        Transmit path
Control            ``ina_rdma_ctrl``                      Control and timers
=================  =====================================  ===================

Receive unit
------------

The receive unit (``ina_rdma_rx``) takes the network stream one beat a cycle
and keeps whole packets in four buffer entries. A frame's header beat is
parsed into flops, and its payload beats are written to one 128 x 256 payload
RAM at ``{entry, beat}``. We check the frame at ``tlast``. A good ACK or NAK
goes to the ACK queue, a good data packet joins the packet queue for the
responder and keeps its entry, and any other frame frees its entry in the same
cycle and leaves nothing behind but its counter event.

A frame takes its entry at its first payload beat, not at its header beat.
The header needs only the header flops, which are free again at every
``tlast``, so an ACK (a header beat alone) never waits for buffer room. It
also gives the entry three more cycles to come back before the next packet
needs it, which is what the small-packet rate depends on.

Pipeline
~~~~~~~~

========================  ====================================================
Cycle                     Work
========================  ====================================================
header beat (c0)          fields and the header checks (opcode class, payload
                          length, QP range, expected last beat) go to flops
first payload beat (c1)   lowest free entry taken and written at beat 0
later payload beats       written at ``{entry, beat - 1}``, beats past the
                          32nd are absorbed
``tlast``                 frame checked, entry held or freed, ACK or packet
                          pushed
``tlast`` + 1             queue heads valid at the ports, counter event pulse
========================  ====================================================

A one-beat frame is checked on the header beat itself. Counter events use the
``ina_rdma_counter_e`` positions ``CNT_DROP_BAD``, ``CNT_DROP_MALFORMED`` and
``CNT_DROP_UNKNOWN_QP``, one cycle after ``tlast``, and the other bits are
zero. The payload read for placement is registered, so ``rx_place_rd_data``
holds the beat in the cycle after ``place_rx_rd_valid``. The receive side
never writes an entry that placement can read, so the 1R1W RAM never sees a
read and a write of one address in a cycle.

``s_axis_rx_tready`` is a flop. Its next value depends on where the next beat
falls:

======================================  ======================================
Next beat                               Ready
======================================  ======================================
header (between frames)                 ACK queue not full after this cycle
first payload beat                      an entry is free after this cycle
any later beat                          always
======================================  ======================================

Both conditions are computed from the next state, with this cycle's frees and
ACK pop, so ready is low only while all four entries are in use or the ACK
queue holds ``ACK_QUEUE_DEPTH`` ACKs. Note that ready can drop between a
data frame's header beat and its first payload beat.

Storage
~~~~~~~

========================  ==========================  ========================
Item                      Size                        Built as
========================  ==========================  ========================
Payload RAM               128 x 256 bits              four 128x64 register
                          (4 entries x 32 beats)      file macros
Header of the frame       about 240 bits              flops
Packet queue              4 x 230 bits                shift queue, cannot
                                                      overflow because each
                                                      packet holds an entry
ACK queue                 4 x 146 bits                shift queue
========================  ==========================  ========================

Rates
~~~~~

An entry is in use from the first payload beat of its packet until placement
hands the last beat to W, or the responder drops the packet. Let *L* be the
cycles from the responder taking a packet (``rx_resp_pkt`` handshake) to its
placement request handshake. Placement frees the entry four cycles after its
request handshake (see below).

For 32-byte packets at one every four cycles, packet *k* has its header at
c0, its only payload beat and ``tlast`` at c1, is offered at c2 and freed at
c6 + *L*. Packet *k* + 4 needs an entry for its first payload beat at c17, so
ready computed at c16 must see the free, which gives *L* <= 10.

For 1,024-byte packets at line rate, packet *k* ends at c32, is offered at
c33, and its last W beat is at c68 + *L* when the W channel is idle.
Packet *k* + 4 takes its entry at c133, so *L* may be up to 64. The W channel
carries 32 beats per 33 cycles and runs without a gap between bursts, so no
backlog builds up behind it.

Placement unit
--------------

The placement unit (``ina_rdma_place``) is the AXI4 write master. A request
is cut into one burst, or two when the packet crosses a 4 KiB boundary. Each
burst is pushed at once to the AW queue and to a burst queue that drives the
beat reads. Beats are read from the rx buffer one a cycle and pass through a
three-entry skid queue to W, and the W handshake of a packet's last beat frees
its rx entry (``place_rx_free_valid`` is combinational from ``m_axi_wready``).

Every packet has a record from its first burst until its report is fetched.
B responses are taken in order and complete records, and completed records are
read into a three-entry report queue for the responder. The records can hold
64 packets and the outstanding count is at most 64 bursts, so every response
has a record to land in, and ``m_axi_bready`` is high from the first cycle
after reset.

Pipeline
~~~~~~~~

========================  ====================================================
Cycle                     Work
========================  ====================================================
p                         request handshake into the two-entry request queue
p + 1                     burst cut from the queue head, pushed to the AW
                          queue and the burst queue, record written
p + 2                     first beat read from the rx buffer
p + 3                     beat lands in the skid queue
p + 4                     ``m_axi_wvalid``, W handshake, entry freed
========================  ====================================================

The split compares the packet's beats with the room left in its page,
``128 - remote_addr[11:5]``. The second burst starts at the next page, with
its first beat at that room, and only the second burst carries the packet's
last beat. A read issues only when the skid queue has room for it counting
the read in flight, so the data never waits and ``wready`` has no path to the
RAM. Report fetches use the same scheme.

A burst is issued only while the AW queue and the burst queue have room,
fewer than 64 bursts are outstanding (counted from issue to B), and for a
first burst, fewer than 64 records are in use. When any of these holds it
back, the request queue fills and ``place_resp_req_ready`` drops.

Storage
~~~~~~~

========================  ==========================  ========================
Item                      Size                        Built as
========================  ==========================  ========================
Request queue             2 x 102 bits                shift queue
AW queue                  2 x 69 bits                 shift queue, reset
Burst queue               4 x 13 bits                 shift queue
Skid queue                3 x 256 bits data,          shift queues, tags reset
                          3 x 4 bits tags
Records                   64 x 30 bits (QP, PSN)      RAM wrapper, flops
Record flags              64 two-burst bits,          flops
                          64 error bits
Report queue              3 x 31 bits                 shift queue
========================  ==========================  ========================

Rates
~~~~~

With host writes answered 200 cycles after the last W beat, a burst is
outstanding for about 203 cycles from its issue at p + 1. At one 32-byte
packet every four cycles that is 51 bursts and 52 records, below 64. At
1,024-byte line rate a packet lasts 33 cycles on W, so about eight packets and
at most 16 bursts are outstanding. Faster bursts of small packets, or slower
responses, hold the rx port through its entries or the 64-burst limit, and
lose nothing.

Rules for verification
----------------------

- The responder must make a placement request within 10 cycles of taking a
  packet for the 32-byte rate target. Placement adds four cycles from its
  request handshake to the entry free.
- W data can lead its AW, because W never waits for ``awready``. A memory
  model must accept W beats before their address.
- Entries are freed by placement in request order. Reports leave in request
  order, and a report's ``write_error`` is set when any of its bursts had a
  response other than OKAY.
- At most 64 bursts are issued and not yet answered, counted at the AW
  handshake or earlier.
- In reset, ``s_axis_rx_tready``, ``place_resp_req_ready``, ``m_axi_awvalid``,
  ``m_axi_wvalid`` and ``m_axi_bready`` are low.

The bound checkers ``ina_rdma_rx_chk`` and ``ina_rdma_place_chk`` check
these rules against their own reference of the frame check and of the burst
split.

Transmit path
-------------

The transmit path (``ina_rdma_tx``) turns the requester's send decisions into
packets on the network port. It holds three units. The scheduler offers the
requester one send operation at a time and reserves buffer room for it. The
fetch unit keeps the descriptor of every packet sent, reads its payload from
host memory into a 16 KiB ring buffer and hands the packet on once all of it
is there. The egress builds the header beats, streams the payload out of the
buffer and slips ACKs in between data packets.

The ring buffer is 512 beats of 256 bits, built from 16 register file macros
in four banks. Packets take consecutive beats of the ring in the order in
which the requester sends them, and because host reads return in order, the
read data is simply written at the next ring address. The egress reads the
ring in the same order. Room is therefore never searched for, and the only
bookkeeping is a count of reserved beats in the scheduler.

Scheduler
~~~~~~~~~

The scheduler picks the next QP whose ``req_tx_pending`` bit is set, in
round-robin order after the QP that it offered last, and holds
``tx_req_send_valid`` with that QP until ``req_tx_send_ready``. A new offer
can follow in the very next cycle, so send operations can be taken back to
back. The pending flags may be a few cycles stale, and the requester then
answers with ``sent = 0``.

Every offer reserves 32 beats of ring room and one descriptor entry. The
operation's outcome (``req_tx_send_done``) keeps only the packet's own beats
reserved when ``sent`` is set, and gives back the 32 beats and the entry
otherwise. The egress gives back a packet's beats and entry once it has read
the packet's last word from the ring, or once it has skipped a packet whose
read failed. An offer is made only while at most 480 beats and 127 entries are
reserved, so a packet of the largest size always has room when its outcome
arrives. The check is registered to keep the sums off the offer path.

Fetch
~~~~~

A packet that is sent gets the next descriptor entry. Its fields are written
to three RAMs of 128 entries, one for each unit that walks the entries in
order:

=================  ==========  ================================================
RAM                Width       Reader and contents
=================  ==========  ================================================
read descriptors   64          read master: local address in beats, beats - 1
return records     64          return side: QP, PSN, beats - 1
headers            256         egress: every header field and the QP
=================  ==========  ================================================

Each reader keeps its current entry in the RAM's own output register and
reads the next one in the cycle that it takes the current one, so each can
take an entry every cycle.

The read master takes a packet from its head and issues one INCR burst of
``arsize`` 5, or two when the packet crosses a 4 KiB page. The first burst
then ends at the page boundary and the second starts on the next page. The
address channel is a register stage that loads a new burst whenever it is
empty or its burst is taken. A read is issued as soon as its packet is sent,
because its room was reserved before the send, and so the number of reads
outstanding is bounded only by that room (at most 512 beats, or 128 packets).

``m_axi_rready`` is high from the first cycle after reset on. Each returned
beat is registered, written to the ring at the next ring address, and counted
against the return record at the head. A beat with ``rresp`` other than OKAY
marks the packet as failed. At the packet's last beat the return side reports
``tx_req_read_done_valid`` with its QP, and in the same cycle
``tx_req_fetch_error_valid`` with its QP and PSN when any beat failed. It also
stores the failure flag and moves the completion pointer. The egress reads a
header entry only below that pointer, so a packet reaches the egress only once
its payload is in the ring.

Egress
~~~~~~

An issue stage picks one beat a cycle, a build stage forms it a cycle later,
and a three-entry output queue (``ina_shift_queue``) drives the port from its
first entry. Issue stops while the queue and the build stage together hold
three beats, which with the port always ready still allows one beat a cycle.

At a packet boundary the issue stage takes either the next ACK or the data
packet at the head of the fetch unit. When both wait they take turns. A data
packet issues its header beat and then one ring read a cycle for its payload,
so its beats reach the queue back to back and ``m_axis_tx_tvalid`` never drops
inside the packet. A packet whose read failed is not sent. It passes through
the queue as a marker that the port never shows, which gives back its room and
reports ``tx_req_pkt_done_valid`` for it in fetch order, at the cost of one
idle port cycle.

ACKs are picked in round-robin order over the ``resp_tx_ack_owed`` bits. The
pick is registered and is presented on ``tx_resp_ack_qp`` while it waits. In
the cycle that the ACK is issued, ``tx_resp_ack_sent_valid`` is asserted with
the same QP, the responder clears the owed flag at that edge and shows the
QP's state on ``resp_tx_ack_state`` in the next cycle, where the build stage
forms the ACK beat. ``nak_psn`` is sent as zero unless the syndrome is a NAK.
Because the pick of the cycle after an ACK still sees the flag that the ACK
cleared, the pick is dropped for that cycle, so ACKs leave at most every other
cycle.

``tx_req_pkt_done_valid`` is asserted one cycle after the ``tlast`` handshake
of a data packet, and the counter events ``CNT_DATA_SENT`` (at ``tlast``),
``CNT_ACK_SENT`` (ACK and held ACK) and ``CNT_NAK_SENT`` one cycle after their
beat. The other event bits are zero.

Timing of the outputs to the requester
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

None of the outcome outputs has a ready, so the requester must take them in
any cycle. At most one of each is asserted per cycle.

==============================  ===============================================
Output                          When
==============================  ===============================================
``tx_req_read_done_valid``      two cycles after the last R beat of a packet
``tx_req_fetch_error_valid``    with ``tx_req_read_done_valid``, for a packet
                                with any failed beat
``tx_req_pkt_done_valid``       one cycle after a data packet's ``tlast``
                                handshake, or when a failed packet is skipped,
                                in fetch order
==============================  ===============================================

Sizes and rates
~~~~~~~~~~~~~~~

=================================  ==========  ================================
Item                               Size        Reason
=================================  ==========  ================================
Ring buffer                        512 beats   200 cycles of reads at one beat
                                               a cycle, plus the packet on the
                                               port
Descriptor entries                 128         small packets in flight (50 at
                                               one every four cycles)
Output queue                       3 beats     one beat a cycle with the build
                                               stage
=================================  ==========  ================================

For the throughput target a 64 KiB message is 64 packets of 32 payload beats,
which take 33 port cycles each with the header. With host reads answered after
200 cycles the ring must hold the payload of about 200 cycles of reads, which
is 200 x 32 / 33 = 194 beats, plus the packet being sent and the one waiting
behind it (64 beats). That is under 260 of the 512 beats, so the reads never
wait for room and the port stays busy. The requester has to send one 32-beat
packet every 33 cycles, which it does with room to spare.

For the small-message target a 32-byte packet takes two port cycles (header
and one payload beat). One packet every four cycles keeps about 200 / 4 = 50
packets in flight, which needs 50 beats of ring room and 50 descriptor
entries. The scheduler can offer a send every cycle, so the rate is set by the
requester.

The transmit path adds nine cycles to the post-to-header latency when the port
is ready:

=========================================  ======
Step                                       Cycles
=========================================  ======
pending flag to offer                      1
send outcome to ``m_axi_arvalid``           3
last R beat to ``m_axis_tx_tvalid``         5
=========================================  ======

The remaining 15 cycles of the 24-cycle target belong to the requester (post
to pending flag, and offer to outcome). Host memory time counts from the
``m_axi_arvalid`` handshake to the last R beat.

Responder
---------

The responder (``ina_rdma_responder``) owns the receive state of every QP. All
changes to that state go through one pipeline of three stages that takes at
most one operation a cycle. S1 picks the operation and reads the QP's state,
S2 decides, and S3 writes the new state back. S3 forwards its state to the two
reads it overtakes, which are the only forwards. The flags that other units
read (owed ACKs, quiet flags) and the state that an ACK is built from sit in
flops beside the pipeline.

=============================  ==============================================
Module                         Job
=============================  ==============================================
``ina_rdma_responder``         S1 pick, stage registers, region RAM,
                               placement queue, ports
``ina_rdma_resp_check``        header rules and the 65-bit end address (S1)
``ina_rdma_resp_table``        QP state store, forwards, MSN count, quiet
                               flags, ACK read
``ina_rdma_resp_decide``       classification, checks and new state (S2)
``ina_rdma_resp_advance``      run of ``rcv_nxt`` over placed slots (S2)
``ina_rdma_resp_records``      completion records and the receive completion
``ina_rdma_resp_ack``          owed flags, coalescing counts, timer
``ina_rdma_resp_pkg``          state, operation and outcome types
``ina_rdma_responder_chk``     bound checker
=============================  ==============================================

Operations
~~~~~~~~~~

S1 takes one operation in this order:

==================  ============================  ===========================
Operation           Source                        Taken when
==================  ============================  ===========================
QP command          ``ctrl_resp_cmd_valid``       always out of reset
urgent completion   held QP, round robin          it has waited three cycles
                                                  with credit
data arrival        ``rx_resp_pkt_valid``         nothing above waits
placed report       ``place_resp_placed_valid``   nothing above waits
completion          held QP, round robin          nothing else waits and
                                                  ``ctrl_resp_credit_ok``
==================  ============================  ===========================

A placed report carries its write error, so the write error is the same
operation. The completion operation is our own retry of a held ``rcv_nxt``. A
register picks the next held QP one cycle ahead, and a retry on a QP that has
moved on meanwhile does nothing. Data goes ahead of placed reports because a
burst of up to 64 reports after a long write latency would otherwise hold the
rx buffer past its 10-cycle budget, while data arrives at most every other
cycle, so reports always get through. The urgent completion keeps a
completion from waiting behind such traffic. It ignores the credit in S1 to
keep the credit off the state read, and without credit in S2 it does nothing.

Pipeline
~~~~~~~~

================  ==========================================================
Stage (cycle)     Work
================  ==========================================================
S1 (*t*)          pick, header checks of the packet, read of the QP's state
                  (flops through a 64:1 mux, RAM part registered), region
                  and completion record reads, read of the last completed MSN
S2 (*t* + 1)      classify, accept checks, advance, completion pushed on the
                  credit of this cycle, placement request queued
S3 (*t* + 2)      state written, MSN counted and written, owed flags set,
                  counter events, rx free and error entry at the ports
================  ==========================================================

A data packet taken in cycle *t* is in the placement queue at the end of
*t* + 1, so placement can take the request in *t* + 2, two of the ten cycles
that the rx rate allows. A completion is pushed in the cycle that decides it,
because the completion queue takes a push only in a cycle whose credit flag is
high, one per cycle. The receive completion is pushed one cycle after its
placed report is taken, when nothing waits ahead of it.

Both forwards come from the S3 register, and both of their selects are
registered. In S1 we compare the QP being read with the QP that S3 writes in
the same cycle, and with the QP that S2 holds, which S3 writes in the next
cycle. A match with S3 skips the RAM read, and S3's state is captured in a
register every cycle, so that S2 can take it in place of the read. A match with
S2 makes S2 take S3's state as it stands. S2 then chooses each state bit from
three sources, newest first: S3's state, the captured state and the state read
in S1. Each select is held in 32 register copies, and each copy drives about 14
of the 424 state bits, so that no select net has a large fan-out. For example,
take a placed report for QP 3 in S3, a data packet for QP 9 in S2 and a
completion retry for QP 3 in S1. The retry skips the RAM read, and in the next
cycle S2 decides it from the captured state of QP 3. No RAM sees a read and a
write of one address in a cycle.

These are the stages and forwards of the pipeline model. The forward into the
value latched by S1 takes effect one multiplexer later, in S2, but S2 sees the
same state in every cycle as with the forward in S1, so the model needs no new
run.

State
~~~~~

==========================  =========  =======================================
Item                        Bits x 64  Where
==========================  =========  =======================================
mode, held flag             3          flops, reset to reset
accepted but not placed     7          flops, reset to 0
``rcv_nxt``, placed bits,   91         flops, the ACK is built from them
window
NAK syndrome and PSN,       49         flops
remote QP number
seen, last-of-message,      256        RAM, 128 x 320 (five macros)
immediate-end and
ACK-on-place bits
first pending immediate     18         same RAM word
end, record valid bits
last completed MSN          24         flops, written by S3 only
receive region              128        RAM, 128 x 128 (two macros)
completion records          8 x 64     eight 128 x 64 RAMs, one per MSN mod 8
owed flag, coalescing       8          flops
count, placed since ACK
quiet flag                  1          flops, reset to 1
==========================  =========  =======================================

The per-PSN bits are kept by slot, PSN mod 64, so marking a PSN seen or placed
does not depend on ``rcv_nxt``. The bits of the slots that ``rcv_nxt`` passes
are cleared in the same write, so a slot is clean when its PSN plus 64 can
first be in the window. The RAM holds nothing for a QP until its setup writes
it, and a QP in reset is decided from its mode alone.

The setup writes the region in S1, from the command itself. Every operation
taken later reads it after the write, and every earlier one has read it
already, so the region needs no forward.

Classification and checks
~~~~~~~~~~~~~~~~~~~~~~~~~

S2 forms ``d = psn - rcv_nxt`` in 24 bits and tests the bits above the window
mask: all zero is ``0 <= d < W``, all one is ``-W <= d < 0``, otherwise the
sign tells too new from stale. The seen and placed bits are those of the
packet's slot. S1 checks the header rules from the packet alone, with
``offset + pay_length`` in 32 bits, and forms ``remote_addr + pay_length`` in
65 bits, which S2 compares with the region from the RAM.

An accepted packet sets its seen bit, its last-of-message and immediate-end
bits from the opcode, and its ACK-on-place bit when ``ack_req`` is set or
``d > 0``. A packet that ends a message with an immediate writes its record
(immediate and message length) at ``msn mod 8`` in S3. A rejected header or
region enters the error state with the NAK syndrome and the packet's PSN, and
so does a placed report with a write error.

Advance
~~~~~~~

A placed report and a completion operation on a ready QP run the advance.
``rcv_nxt`` passes every placed slot from its own, around the ring of 64, up
to the first slot that is not placed or is an immediate end that it may not
pass. The run is a parallel prefix around the ring that starts at ``rcv_nxt mod
64``, six levels of and-or and no rotate. The new ``rcv_nxt`` takes the slot
where the run stopped as its low six bits and its upper bits plus a carry,
with the upper bits plus one formed beside the run.

The first pending immediate end is part of the state (slot, valid and record
index), so the stop needs no search in the critical path. With credit the
first immediate end may be passed and the next one stops the run, so one
operation makes at most one completion. After a pass S2 finds the next
immediate end with a second ring prefix, and the next record from the eight
record valid bits, beside the run. A packet that ends a message with an
immediate becomes the first pending end when it lies before the current one,
which compares the two slots' distances from ``rcv_nxt``.

The completion's MSN is the value above the last completed MSN that S1 read
whose low three bits are the record index. That MSN can miss the two
operations ahead, and the result is still exact, because a sender has at most
eight messages outstanding and none of them is acknowledged past that value.
The records rely on the same bound. S3 counts the message ends that the run
passed, at most 64, adds them to the last completed MSN and writes it with the
rest of the state, so an ACK sees both together.

The held flag is set when the run stops on a placed slot, which can only be an
immediate end. An operation that moves a held ``rcv_nxt`` owes an ACK.

ACKs
~~~~

S2 decides which ACK rule an operation meets, and S3 sets the owed flag with
its write. A placement always counts towards ``ack_coalesce`` and the
placed-since-ACK flag, and owes an ACK at once when its ACK-on-place bit is
set. An egress take in cycle *t* clears the QP's flag, count and placed-since
flag at the end of *t*, and a set by S3 in the same cycle wins. The ACK state
is read from the flops in *t* and registered, so it holds every write up to
the end of *t* - 1, and S3's write in *t* keeps or sets the flag whenever it
owes an ACK. The timer counts ``timers_resp_tick`` and fires every
``ack_timeout`` ticks for every QP with a placement since its last ACK. Setup
and reset clear the QP's flag, count and placed-since flag.

QP commands and quiet
~~~~~~~~~~~~~~~~~~~~~

A setup writes a fresh state in S3, with the last completed MSN at 0xFFFFFF.
A reset sets the mode to reset and clears the held flag, which drops a held
completion. Placed reports of a QP in reset only count down its
accepted-but-not-placed count. In the error state a placed report still marks
its slot placed, counts in ``CNT_PLACED`` and follows the ACK rules, but
``rcv_nxt`` does not move, so the NAK carries the SACK of what was placed. The quiet flag is written with every S3 write
of the QP and is high when the QP is in reset with nothing outstanding, so it
follows a reset three cycles after the command is taken.

Timing
~~~~~~

The whole transport (``ina_rdma_top``) was synthesized at the slow corner with
the block's constraints (``make synth-rdma``). It meets 2.5 ns both by the
layout estimate and by the netlist timing, which takes every net unbuffered.
The table gives the longest path into the registers of each stage in that
run, by the netlist timing, as a reporting run outside the make target split
it by stage.

================  ==========================================  ==========
Stage             Longest path                                Slack
================  ==========================================  ==========
S1                rx packet to the 65-bit end address          +354 ps
S2                forward select, advance run, carry select    +39 ps
                  of ``rcv_nxt``
S3                popcount of the passed ends into the MSN     +201 ps
================  ==========================================  ==========

The stage 2 budget is the tight one, so the forward selects leave registers
and no compare of QP numbers is left in S2. Before this change the compare of
S3's QP with S2's QP drove the state multiplexer through one inverter with a
fan-out of 20, and S2 missed by 360 ps in the netlist timing.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/rdma/unit/responder``) drives the ports with a
command queue, an rx source with four entries, a placement model with
latency, ready and write errors, random credit, ticks and a random egress. A
reference of the receive rules, written from the specification, decides each
operation in the cycle after it is taken and checks every output: events,
frees, errors, placement requests, completions and their credit, owed flags
each cycle, quiet flags each cycle and every ACK state. The bound checker
runs throughout.

====================  ==========================================================
Test                  Covers
====================  ==========================================================
classify              every row of the classification table, W = 4
checks                each header rule and the region edges on its own QP, NAK
                      in error, a message arriving as 402, 400, 401, write
                      error, reset and setup
wrap                  a message across PSN 0xFFFFFF, then random traffic
                      through the wrap
held                  credit withheld: held ``rcv_nxt`` and ACKs, a duplicate of
                      the held PSN, eight completions in MSN order after release
back_to_back          one QP, operations in consecutive cycles and two apart
owed_race             an ACK taken in the cycle that a placement is written,
                      then the SACK bit in the next ACK
reset_held            QP reset with a held completion and two placements
                      outstanding, quiet only after both reports, a new setup
setup_after_packet    a packet for a QP in reset, its setup in the next cycle,
                      a packet in the cycle after the setup
block_reset           block reset in mid-traffic, a command and a packet offered
                      in the first cycle after it, traffic again
random                eight QPs, loss, duplicates, reordering, errors, resets,
                      coalescing and the timer, 20,000 packets
====================  ==========================================================

Requester
---------

The requester (``ina_rdma_requester``) owns the send state of every QP. All of
it changes in one pipeline that takes at most one operation a cycle: stage 1
picks an operation and reads the QP's state, stage 2 decides and pushes the
operation's completion on the credit of that cycle, and stage 3 writes the new
state back. A send operation then reads its work request from the send-queue
RAM and builds the packet descriptor for the transmit path.

==================================  ============================================
Module                              Job
==================================  ============================================
``ina_rdma_requester``              pipeline registers, forwards, RAMs, credit
                                    and completion outputs, timer commands
``ina_rdma_req_select``             stage 1 pick, the same pick without the
                                    post, fetch-error queue, choice of the QP
                                    for a completion operation
``ina_rdma_req_ack``                stage 1 preparation of the ACK at the head
                                    of the ACK queue
``ina_rdma_req_table``              per-QP state table in flops, with a read
                                    port of its own for posts
``ina_rdma_req_window``             stage 2: window, per-PSN states, send
                                    choice, mode, timer command, events
``ina_rdma_req_complete``           stage 2: read marks, acknowledged work
                                    requests, completion at the ring head
``ina_rdma_req_send``               send locate (stage 3) and packet build
``ina_rdma_req_flags``              pending, completion and read flags,
                                    returned-read and tx-packet counts, quiet
``ina_rdma_req_pkg``                state, operation and decision types
``ina_rdma_requester_chk``          bound checker
==================================  ============================================

Pipeline
~~~~~~~~

=====  ============  ============================================================
Stage  Name          Work
=====  ============  ============================================================
1      select, read  pick one source and assert its ready, read the QP's state
                     from the table (taking the stage 3 write of the same QP in
                     that cycle), rotate the ACK's SACK bitmap and loss limit
                     into window positions, read the ``wr_id`` of the QP's ring
                     head and the slot after it, reserve a credit for a post
2      decide        new state, send choice, one completion push on this
                     cycle's credit, a refusal on the post's own reserve, send
                     queue RAM writes of an accepted post
3      write         a send's own changes (retransmitted PSN state, read mark
                     and open bit), table write, pending, completion and read
                     flags, timer command, error report and counter events out,
                     send choice located in its work request and the send-queue
                     RAM read
4      build         packet addresses, offset, lengths, opcode, ``ack_req``,
                     MSN and immediate, registered to ``req_tx_send_done`` and
                     ``req_tx_pkt``
=====  ============  ============================================================

These are the stages of the pipeline model. The forwards come from stage 3
only: its state is what the table receives at the end of the cycle, so the
stage 1 read of the same QP takes it directly, and an operation of the same QP
in stage 2 takes it in place of the state that it read a cycle earlier. We
decide the stage 2 select one cycle early, from the QP of the operation then in
stage 2, which keeps the compare off the 935-bit state multiplexer. The select
is held in 48 register copies, each of which drives about 20 bits of that
multiplexer, and the kind of the operation has copies of its own for the
window and the completion logic. Operations of one QP can follow each other in
every cycle without a stall.

Stage 3 makes the changes of a send that hang off the end of the send choice:
the retransmitted PSN's state and the read mark and open bit of the send's work
request. The table and both forwards take the state with these changes, so
every operation sees the same state as when stage 2 made them, and the pipeline
model needs no new run. Stage 2 keeps the rest of the send, including the
issued-read count that the mark copies.

``s_wr`` is a port of the block, so its valid and QP arrive late in the cycle,
with 40% of the period taken outside. The table therefore has two read ports.
One reads the QP of the pick made without the post, which depends only on
registers and on units inside the block, and the other reads the QP at
``s_wr_data``. Whenever no post is taken the two picks agree, and when a post is
taken a two-way select at the end of stage 1 takes the second read. The
``wr_id`` read of the ring head follows the first pick, because a post pushes no
completion of the head. The stage 2 registers load in every cycle rather than
on the late pick, and ``valid_s2`` qualifies them.

A send operation taken in cycle *c* gives its outcome in cycle *c* + 4, and
every taken send operation gives exactly one, in order, with ``sent = 0`` when
there is nothing to send.

Priority
~~~~~~~~

QP commands go first and fetch errors second. Both are rare, and fetch errors
have no ready upstream, so they wait in a four-entry queue that must drain.
ACKs, expiries, completion operations, posts and sends share the remaining
slots in round-robin order, starting after the kind that was taken last. A
fixed order would let a host that posts every cycle, or a peer that sends an
ACK every cycle, hold off sends for good. With round robin each of the five
gets at least one slot in five, and when only posts, sends and ACKs wait they
take three slots in three cycles. The pipeline model ran with a fixed order
and found that correctness does not depend on it.

A post is picked only while ``ctrl_req_credit_ok`` is high, and it reserves
that credit (``req_ctrl_credit_reserve``) as it issues. In stage 2 it gives the
reserve back (``req_ctrl_credit_release``), and a refused post pushes its
completion in that same cycle. A completion in stage 2 pushes only while the
credit flag is high and no post reserves in the same cycle, which is the credit
order of the model: the reserve first, then the requester's stage 2, then the
responder's. A completion operation is picked only while credit is there, for
the next QP in round-robin order whose completion flag is set.

The completion queue takes one credit a cycle from the requester, so a reserve
and a completion push cannot share a cycle. Round robin puts the post right
after a completion operation, so a post reserving in every cycle in which a
completion operation reaches stage 2 would starve it for as long as posts
arrive (the unit testbench showed it). A post therefore waits in the cycle
after an ACK, expiry, fetch error or completion operation is picked, which a
flop records. Note that ``s_wr_ready`` can then be low in a cycle in which no
operation is taken.

State
~~~~~

============================  ======  ==========================================
Item                          Bits    Kept in
============================  ======  ==========================================
mode (reset, ready, error)    2       state table, 64 entries of flops
``snd_una``, ``snd_nxt``      48      state table
PSNs in flight                7       state table, ``snd_nxt - snd_una``
window, retry limit, QPN      30      state table, from setup
retry count, timer epoch      5       state table
probe due                     1       state table
ring head, tail and           12      state table, 4-bit pointers
segmentation pointer
segmentation packet           21      state table
MSN of the tail               24      state table
error work request, status    8       state table
reads issued                  9       state table
per-PSN state                 128     state table, indexed by PSN mod 64
per-PSN work request          192     state table, indexed by PSN mod 64
first PSN per work request    192     state table
last packet per work request  168     state table
acknowledged work requests    8       state table
read marks per work request   80      state table (9-bit mark and open bit)
reads returned                9       flops beside the pipeline, per QP
packets in the transmit path  8       flops beside the pipeline, per QP
pending, completion due,      4       flops beside the pipeline, per QP
waiting for reads, quiet
work requests                 192     send-queue RAM, 512 entries
``wr_id``                     64      two RAMs of 256 by slot parity, low half
============================  ======  ==========================================

The table is in flops rather than a RAM because the model's stage 1 read must
see the write of stage 3 in the same cycle, and because a 64-deep RAM is not a
macro shape of the wrapper. The per-PSN arrays are indexed by ``PSN mod 64``.
A window is at most 64, so the PSNs of ``[snd_una, snd_nxt)`` never share a
position, and every window operation is 64 position compares side by side.

The work request of a PSN sent again is found from the per-PSN work-request
index, and its packet index from the first PSN of that work request. The MSN
of a work request is counted back from the MSN of the ring tail, which only a
post changes, so a completion never waits on an MSN increment.

Sending
~~~~~~~

The send choice of stage 2 takes the lowest lost PSN from ``snd_una`` on (a
rotation by ``snd_una mod 64`` and a priority encoder), then the probe of
``snd_una`` that an expiry asks for when every PSN of the window is
acknowledged, then the next new packet while ``snd_nxt - snd_una < W`` and the
segmentation pointer has not reached the tail. The work request of a lost PSN
is picked with a one-hot select on the same rotation. A new packet advances
the segmentation point and records the work request and, for a first packet,
its first PSN.

The choice leaves stage 2 as a distance from ``snd_una`` (0 to 63), and
stage 3 forms the PSN with the 24-bit add, which a send does not need earlier.
PSN distances in stage 2 use a 7-bit subtract and an equality of the upper 17
bits, with the upper part less one taken in stage 1, because every distance
that matters is below 128. A NAK's PSN is measured from ``cum_psn`` in stage 1.

Reads
~~~~~

A send increments the QP's issued count in stage 2, and stage 3 stores the new
count as the mark of the work request that the packet belongs to and opens the
mark. A returned read increments the returned count beside the pipeline. A mark
is open while it lies in ``(returned, issued]``, a 9-bit test, because at most
128 reads are outstanding in the transmit path. Every operation of a QP closes
the open bit of every passed mark, so an open mark is never more than 128
behind the returned count and the test never wraps. Stage 2 reads the returned
count live.

Completions
~~~~~~~~~~~

One completion leaves per operation, always the one at the ring head. A work
request is acknowledged once ``snd_una`` has passed its end, the start of the
next work request or ``snd_nxt``. One not yet acknowledged ends above
``snd_una``, so the gap from its end to ``snd_nxt`` needs 7 bits, and the
result is kept as a sticky bit per slot. In the ready state the head completes
with ``CQE_OK`` when it is acknowledged and its mark is closed. In the error
state an acknowledged head still completes with ``CQE_OK``, the work request
that holds the error completes with its status, and every other one is
flushed, each once its mark is closed. A flush that passes work requests not
yet sent takes the segmentation pointer along.

The pending flag of a QP is dropped when a send operation of that QP is
picked, and the write of any operation of the QP is masked while such a send is
in stage 2, because that send writes the flag again. So the scheduler does not
offer sends that find nothing to do.

When more completions are possible, or the push found no credit, the QP's
completion flag is set and a completion operation follows. When the head waits
only for its reads, the QP's read flag is set instead, and the next returned
read of the QP sets the completion flag. A read that returns between stage 2
and the flag write sets the completion flag at once.

Timers and errors
~~~~~~~~~~~~~~~~~

Every run command carries a new epoch (the QP's epoch plus one): the first
send into an empty window, an ACK that moves ``snd_una`` while PSNs are still
out, a valid held ACK, and an expiry that takes effect. An ACK that empties the
window, an error entry and a QP reset stop the timer. Stage 2 drops an expiry
whose epoch is not the QP's, or whose window is empty. The commands, the error
report and the counter events leave from stage 3 registers.

A QP reset discards the ring at once with no completion. ``req_ctrl_quiet`` is
high while the QP's issued and returned reads are equal and none of its packets
is in the transmit path. The testbench checks that it follows every change of
those counts within four cycles.

Results
~~~~~~~

The unit testbench (``dv/rdma/unit/requester``) measured, with the transmit
port model ready and host reads answered after 200 cycles in the rate case:

===========================================  ===========  =========
Case                                         Result       Target
===========================================  ===========  =========
post to send outcome, idle QP                7 cycles     15
ACK handshake to the completion it pushes    1 cycle      about 20
32-byte messages on 64 QPs                   0.310        0.25
                                             packets a
                                             cycle
===========================================  ===========  =========

In the rate case the requester took 3,673 operations in 4,000 cycles (1,179
ACKs, 1,246 posts, 1,248 sends, none of them empty) and every completion left
one cycle after its ACK.

The whole transport (``ina_rdma_top``) was synthesized at the slow corner with
the block's constraints, input and output delays of 40% of the period
(``make synth-rdma``). It meets 2.5 ns both by the layout estimate (+77 ps,
on ``s_wr_valid`` to ``s_wr_ready``) and by the netlist timing (+11.9 ps).
The requester's stages had these longest paths in that run, by the netlist
timing, as a reporting run outside the make target split it by stage:

==================  ==============================================  ==========
Stage               Longest path                                    Slack
==================  ==============================================  ==========
1                   ACK at the head of the rx queue, prepared into  +85 ps
                    the operation
2                   forward select, lowest lost PSN, ``wr`` of the  +12 ps
                    send choice
3                   send choice located in its work request         +72 ps
ports               ``s_wr_valid`` to ``s_wr_ready``                +150 ps
==================  ==============================================  ==========

Stage 2 is at the clock with little margin. The whole transport took 385,788
cells (89,474 registers, 57 macros) and 78,719 um2, against 344,654 cells and
73,364 um2 before, and the second read port is the largest addition. Before
these changes stage 2 missed by 144 ps in the run of the whole transport, from
the single forward select flop, and a run with only the responder's changes
missed by 296 ps on ``s_wr_valid`` into the stage 1 read.

Control and timers
------------------

The control unit (``ina_rdma_ctrl``) is the transport's APB4 slave. It holds
the register file, and three sub-units do the work behind it: the command
unit (``ina_rdma_ctrl_cmd``) sets QPs up and resets them through both state
pipelines, the completion queue (``ina_rdma_ctrl_cq``) merges send and
receive completions onto the host port, and a bank of saturating counters
(``ina_counter_bank``) counts the events of the other units. The
retransmission timers (``ina_rdma_timers``) are a separate unit beside the
requester and also make the tick that the responder's coalescing timer uses.

Register port
~~~~~~~~~~~~~

The port has no wait states, so ``pready`` is high in every first access
cycle. We decode the address in the setup phase and register the select, and
in the access phase a mux of flops drives ``prdata``. The decode and the mux
thus sit in different cycles, and a read returns the value of its access
cycle. A transfer whose setup phase
falls in the last cycle of reset is captured in its first access cycle
instead and completes one cycle later. Byte strobes apply to every writable
register, the command register included, so a byte left out of a ``CMD``
write reads as zero there. The only error response is a write to ``CMD``
while a command is busy.

QP commands
~~~~~~~~~~~

A write to ``CMD`` copies the staged configuration, the operation and the QP
into the command register, so software can stage the next QP while a command
runs. The command unit then works through four states:

==========  ==================================================================
State       Action
==========  ==================================================================
Idle        waits for a ``CMD`` write
Check       decides in one cycle whether the command goes to the pipelines
Issue       holds ``ctrl_req_cmd_valid`` and ``ctrl_resp_cmd_valid``, each
            until its own ready, with ``ctrl_pipes_cmd`` stable
Settle      after a reset, waits for the QP's quiet flags
==========  ==================================================================

The check refuses a setup of a QP whose ready bit is set (``ERR_STATE``) and
then a setup whose ``log2_window`` is outside 1 to 6 (``ERR_WINDOW``), in that
order. A reset of a QP whose ready bit is clear is done at once with status OK
and goes to neither pipeline. Refusals and these resets finish in the check
cycle. Every other command is offered to both pipelines in the cycle after the
check, and a setup also writes the QP's timeout into the timers in that cycle.

A setup is done in the cycle in which the later of the two pipelines takes it,
and its QP's ready bit is then set. A reset clears the ready bit when it is
offered. It is done only when both pipelines report the QP quiet. A pipeline
may take up to four cycles after its take to drop a stale quiet flag, so we
use the flags only from the fifth cycle after the later take on, through one
register. For example, with both takes in cycle 10 the first quiet flags used
are those of cycle 15, and the reset is done in cycle 16 at the earliest. A
done command sets ``INT_CMD_DONE`` whatever its status.

A setup that both pipelines take at once is done two cycles after the access
phase of its ``CMD`` write, and a reset no earlier than eight cycles after
it.

QP state bits
~~~~~~~~~~~~~

``QP_READY`` has one bit per QP that is set up and not being reset.
``SEND_ERROR`` and ``RECV_ERROR`` bits are set by ``req_ctrl_error_valid`` and
``resp_ctrl_error_valid`` with their QP, and each of these also sets its
``INT_STATUS`` bit. The error bits of a QP clear when its reset is done. An
error of that QP in the very cycle of the done loses to the clear, because it
can only come from the old QP. An interrupt source that fires in the cycle in
which software clears its bit leaves the bit set.

Completion queue
~~~~~~~~~~~~~~~~

The queue is a ring of 16 entries of 130 bits in flops. The two pushes of a
cycle are registered first and written into the ring in the next cycle at
the write index and the one after it, the requester's completion first when
both push. The registered pushes keep the producers' valids off the wide
entry enables, and the ring keeps the host's ready off them too, because a
pop only moves the read index. A completion pushed in cycle *t* is on the
port from cycle *t* + 2 when the queue was empty. The entries are not reset,
and ``m_cqe_data`` is zero while ``m_cqe_valid`` is low, so the port never
shows unknown bits.

A producer may take a credit only in a cycle in which its credit flag is
high, and takes at most one a cycle. The responder takes one with each push.
The requester takes one with each push other than a refusal and with each
post that it issues, which reserves the credit so that a refusal always finds
room. The post gives its reservation back when it is decided
(``req_ctrl_credit_release``), and a refused post pushes its completion in
that same cycle, which turns the reservation into an entry. Both flags are
flops, computed from the number of entries that will be held after this
cycle's pushes and pop, counting the registered pushes and the reservations
as held:

==================  ======================================================
Entries left free   Flags in the next cycle
==================  ======================================================
two or more         both high
one                 one high, alternating between the producers
none                both low
==================  ======================================================

Because a flag is never higher than the free entries of the cycle before, a
push never needs the pop of its own cycle, and the queue cannot overflow. The
cost is that an entry freed by a pop can be used only from the next cycle on.
The single credit goes to the requester and the responder in turn, one after
the other in every cycle that has exactly one free entry, whether or not the
producer that got it pushes. For example, with the host taking one completion
a cycle and both producers always waiting, the queue stays full and the two
producers get every other entry. A producer cannot starve, because it holds
the flag at least every second cycle in which any entry is free.

Counters
~~~~~~~~

The four event vectors are ORed, because every counter has exactly one source
unit (the checker asserts that the vectors never overlap). The bank registers
the event vector first and adds it in the next cycle, so an event in cycle
*t* is in the counter at the end of cycle *t* + 1 and is seen by a read whose
setup phase is in cycle *t* + 2 or later. A counter saturates at 0xFFFFFFFF.
A ``CNT_CLEAR`` write loads the counter with the increment of its own cycle,
so an event in the setup or access cycle of the clear is kept.

Retransmission timers
~~~~~~~~~~~~~~~~~~~~~

A divider pulses ``timers_resp_tick`` once every ``TICK_CYCLES`` cycles (a
value of zero acts as one), and each pulse advances a 17-bit tick count. The
divider compares with ``>=``, so a smaller value written while it runs takes
effect at once.

Each QP has a timer entry of 21 bits (running, overdue, a 2-bit epoch and a
17-bit deadline) and a 16-bit timeout written at setup. The requester's
commands are registered once and then written into the entry: ``run = 1``
loads the epoch and the deadline ``now + timeout``, and ``run = 0`` stops the
timer. A setup of the QP also stops it. The table is in flops (2,368 bits)
rather than a RAM, because in one cycle a command reads the timeout of one
QP, the scan reads the entry of another, and a command, a setup and the scan
can each write a different entry. A 1R1W memory would need arbitration and a
read before every command write, and the wrapper would build flops at this
size anyway.

A scan reads one QP a cycle, so each QP is visited every 64 cycles. In the
read cycle it finds the timer due when it runs and either its overdue bit is
set or the tick count has reached the deadline. One cycle later it posts
``(qp, epoch)`` into a four-entry expiry queue and stops the timer. A
command or setup for the same QP cancels the post when it was written in the
read cycle, is written in the posting cycle, or is at the command input in the
posting cycle. So a restart that arrives no later than the posting cycle
always wins. An expiry already in the queue can still be older than a
restart, and the requester tells them apart by the epoch. When the expiry
queue is full the scan does not post, but sets the timer's overdue bit and
leaves it running, so it posts on a later pass.

The due test is serial arithmetic on the tick count: the timer is due when bit
16 of ``now - deadline`` is clear. This is exact over the whole life of a
timer:

- From a start until the deadline, ``deadline - now`` lies between 1 and
  2^16 - 1, so ``now - deadline`` is negative and bit 16 is set. A timeout of
  zero is due at once.
- The count advances at most once a cycle, so the first scan after the
  deadline sees ``now - deadline`` between 0 and 64, with bit 16 clear.
- From then on the timer is either stopped by its post or marked overdue,
  and an overdue timer stays due however far the count moves, even past a
  whole turn of 2^17 ticks while the requester holds the queue.

The tick count therefore only needs one bit more than a timeout. A timer with
a timeout of *T* ticks (*T* of 1 or more) and *P* cycles per tick, started by
a command at the input in cycle *c*, has its expiry at the output
(``timers_req_expiry_valid``) between cycle *c* + (*T* - 1) *P* + 4 and cycle
*c* + *T* *P* + 66, when the expiry queue is empty. For *T* = 20 and *P* = 4
that is 80 to 146 cycles.
