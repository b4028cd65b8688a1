Host transport interface specification
======================================

The host transport carries reliable-connection RDMA WRITE and WRITE with
immediate between queue pairs (QPs) of two hosts. It sits in a worker's NIC
between the host interface and the Ethernet, IP and UDP framing, which are
built and parsed outside it. Every data packet carries the remote address of
its first byte, so the receiver places packets in host memory in any order,
keeps those that arrive after a loss and reports them in a selective
acknowledgement (SACK). The sender then sends again only the packets that were
lost. This document gives everything that can be seen at the ports and
registers of ``ina_rdma_top``. The transport is a top of its own and does not
need the reduction engine.

Clock and reset
---------------

The block has one clock, ``clk``, at 400 MHz, and one active-low asynchronous
reset, ``rst_n``, released inside the block through a two-flop synchronizer.
Counting the first rising edge that samples ``rst_n`` high as edge 1, the block
leaves reset on edge 2.

While the block is in reset, including those two cycles, no port accepts a
transfer and no port offers one: ``s_axis_rx_tready``, ``s_wr_ready``,
``m_axis_tx_tvalid``, ``m_cqe_valid``, ``m_axi_arvalid``, ``m_axi_rready``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``pready`` and ``irq``
are low. Every ready output is driven by a register that is set at the
earliest by edge 3, the first edge after the block leaves reset, so the
earliest transfer that ``s_axis_rx_tready``, ``s_wr_ready``,
``m_axi_rready`` or ``m_axi_bready`` takes is sampled on edge 4. An APB
access whose setup phase is sampled on edge 3 completes on edge 4. Reset returns
every QP to the reset state, empties every buffer and queue, and clears every
register and counter to its reset value. A packet that is being sent when
reset is asserted is abandoned without its ``tlast``, and host memory
transactions in flight are abandoned, so the host memory system must be reset
with the block.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 6 8 56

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
   * - ``s_axis_rx_tvalid``, ``s_axis_rx_tready``
     - in, out
     - 1
     - Network receive stream handshake
   * - ``s_axis_rx_tdata``
     - in
     - 256
     - Receive beat, byte 0 in bits 7 to 0
   * - ``s_axis_rx_tlast``
     - in
     - 1
     - Last beat of a frame
   * - ``s_axis_rx_tuser``
     - in
     - 1
     - Bad frame, sampled with ``tlast`` only
   * - ``m_axis_tx_tvalid``, ``m_axis_tx_tready``
     - out, in
     - 1
     - Network transmit stream handshake
   * - ``m_axis_tx_tdata``
     - out
     - 256
     - Transmit beat
   * - ``m_axis_tx_tlast``
     - out
     - 1
     - Last beat of a packet
   * - ``s_wr_valid``, ``s_wr_ready``
     - in, out
     - 1
     - Work request handshake
   * - ``s_wr_data``
     - in
     - 230
     - Work request (``ina_rdma_wr_t``)
   * - ``m_cqe_valid``, ``m_cqe_ready``
     - out, in
     - 1
     - Completion handshake
   * - ``m_cqe_data``
     - out
     - 130
     - Completion (``ina_rdma_cqe_t``)
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 read channels of the host memory master: ``araddr`` (64),
       ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``rdata`` (256),
       ``rresp`` (2), ``rlast``
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 write channels of the host memory master: ``awaddr`` (64),
       ``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``wdata`` (256),
       ``wstrb`` (32), ``wlast``, ``bresp`` (2)
   * - ``psel``, ``penable``, ``pwrite``, ``paddr`` (12), ``pwdata`` (32),
       ``pstrb`` (4), ``pprot`` (3)
     - in
     - 
     - APB4 control port requests
   * - ``pready``, ``prdata`` (32), ``pslverr``
     - out
     - 
     - APB4 control port responses
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high

Field layouts of the structured ports are given by the packed types of
``ina_rdma_pkg`` and listed below with bit 0 first.

Host memory
-----------

Both AXI4 masters use one ID, which the block does not drive, so responses
return in order. Every burst is INCR with ``arsize`` and ``awsize`` of 5
(32 bytes), at most 32 beats, and never crosses a 4 KiB boundary. Every write
strobe is set. A response other than OKAY (0) on any beat of a read, or on the
write response of a burst, is an error for the packet that the burst belongs
to. The read master keeps as many reads outstanding as its 16 KiB transmit
buffer has room for, and the write master keeps up to 64 bursts outstanding.

Work requests
-------------

A work request asks the block to write ``length`` bytes from host memory at
``local_addr`` to the peer's memory at ``remote_addr`` on one QP, with an
immediate that the peer's host receives in its completion when ``kind`` is
``WR_WRITE_IMM``.

============  ========  ======  ==============================================
Field         Bits      Width   Meaning
============  ========  ======  ==============================================
qp            5:0       6       Local QP
kind          6         1       0 WRITE, 1 WRITE with immediate
wr_id         38:7      32      Returned in the send completion
local_addr    102:39    64      Source address in host memory
remote_addr   166:103   64      Destination address in the peer's memory
length        197:167   31      Bytes, a multiple of 32, from 32 to 2^31 - 32
immediate     229:198   32      Immediate of a WRITE with immediate
============  ========  ======  ==============================================

Each QP holds up to eight work requests from posting until their completion
has been queued. A work request is refused, with a send completion whose status
gives the reason, when its QP is not ready (``CQE_REFUSED_STATE``), when the
QP already holds eight (``CQE_REFUSED_FULL``), or when its length is zero or
not a multiple of 32 or either address is not a multiple of 32
(``CQE_REFUSED_INVALID``). When several reasons hold, the first in this list
gives the status. A QP is ready from its setup until its reset starts or its
send side enters the error state. A refusal is queued at once and is outside
the completion order of its QP, so it can leave ahead of completions of work
requests posted earlier. A work request's send-queue entry is freed when its
completion is queued, so a post is certain to find room once the completion of
an earlier work request of its QP has left the completion port.

``s_wr_ready`` is low while the completion queue has no free credit (see
Completions), in the cycles in which the requester's pipeline takes another
operation, and in the cycle after it takes one that can make a completion
(an ACK, NAK, timer expiry, read error or waiting completion), so that a post
never takes the credit that such an operation needs. It never depends on the
state of the QP of the waiting work request.

Packets
-------

Every packet starts with a header beat. A data packet is the header beat
followed by 1 to 32 payload beats. An ACK or NAK is a header beat alone. The
low four bits of every header beat give the opcode:

======  ======================  ========================================
Opcode  Name                    Use
======  ======================  ========================================
0x0     ``OP_WRITE_FIRST``      First packet of a message of two or more
0x1     ``OP_WRITE_MIDDLE``     Neither first nor last
0x2     ``OP_WRITE_LAST``       Last packet, no immediate
0x3     ``OP_WRITE_LAST_IMM``   Last packet, with immediate
0x4     ``OP_WRITE_ONLY``       Message of one packet, no immediate
0x5     ``OP_WRITE_ONLY_IMM``   Message of one packet, with immediate
0x8     ``OP_ACK``              ACK or NAK, by syndrome
======  ======================  ========================================

Data header beat:

============  =========  ======  ===============================================
Field         Bits       Width   Meaning
============  =========  ======  ===============================================
opcode        3:0        4       Data opcode above
ack_req       4          1       The sender asks for an ACK once placed
reserved      7:5        3       Sent as zero, ignored
dest_qpn      31:8       24      QP number at the receiver
psn           55:32      24      Packet sequence number
msn           79:56      24      Message sequence number
remote_addr   143:80     64      Receiver's address of the first payload byte
offset        174:144    31      Bytes of the message before this packet
reserved      175        1       Sent as zero, ignored
pay_length    186:176    11      Payload bytes, a multiple of 32, 32 to 1,024
reserved      191:187    5       Sent as zero, ignored
msg_length    222:192    31      Bytes of the message
reserved      223        1       Sent as zero, ignored
immediate     255:224    32      Immediate of a message with one, else zero
============  =========  ======  ===============================================

ACK and NAK header beat:

============  =========  ======  ===============================================
Field         Bits       Width   Meaning
============  =========  ======  ===============================================
opcode        3:0        4       ``OP_ACK``
syndrome      7:4        4       0 ACK, 1 held ACK, 2 NAK remote access error,
                                 3 NAK invalid request
dest_qpn      31:8       24      QP number at the receiver of the ACK
cum_psn       55:32      24      Next PSN expected (cumulative)
msn           79:56      24      MSN of the last completed message
nak_psn       103:80     24      PSN of the offending packet of a NAK, else 0
reserved      127:104    24      Sent as zero, ignored
sack          191:128    64      Bit *i* set: PSN cum_psn + 1 + *i* is placed
reserved      255:192    64      Sent as zero, ignored
============  =========  ======  ===============================================

Sequence numbers are 24 bits and compared in serial-number arithmetic: the
distance from *a* to *b* is ``(b - a) mod 2^24`` read as a signed 24-bit
number.

Messages and segmentation
-------------------------

A work request of *L* bytes is one message of ``ceil(L / 1024)`` packets with
consecutive PSNs. Packet *k* has offset ``1024 k``, a payload of
``min(1024, L - 1024 k)`` bytes, the remote address ``remote_addr + 1024 k``,
and is read from ``local_addr + 1024 k``. A message of one packet uses an ONLY
opcode, a longer one FIRST, then MIDDLE, then LAST. The opcodes with
immediate are used for WRITE with immediate, whose immediate every packet of
the message carries. The last packet of every message has ``ack_req`` set,
and no other packet. A packet sent again is identical to its first
transmission.

Messages of a QP are numbered from 0 after its setup, in posting order, and
every packet carries its message's MSN. The first PSN of a QP is the send PSN
given at setup.

Receiving
---------

Frames are checked at ``tlast``. A frame is dropped there, and leaves no trace
other than its counter, when:

- ``tuser`` is set with ``tlast`` (``CNT_DROP_BAD``);
- its opcode is none of the seven above, an ACK frame has more than one beat,
  a data frame's ``pay_length`` is zero, above 1,024 or not a multiple of 32,
  a data frame's beat count is not ``1 + pay_length / 32``, or an ACK frame's
  syndrome is above 3 (``CNT_DROP_MALFORMED``);
- its ``dest_qpn`` is 64 or more (``CNT_DROP_UNKNOWN_QP``).

The first that applies gives the counter. Good ACK frames go to the
requester, and good data frames to the responder, each in arrival order.

The receive side of a QP keeps ``rcv_nxt``, the next PSN that it expects, and
for each PSN of the window a seen bit and a placed bit. A data packet with
``d = psn - rcv_nxt`` in serial arithmetic and window *W* is handled as
follows:

==============================  ============================  ==========================
Case                            Outcome                       Counter
==============================  ============================  ==========================
QP in reset or being reset      dropped, no ACK               ``CNT_DROP_QP_STATE``
receive side in error           dropped, NAK due              ``CNT_DROP_ERROR_STATE``
0 <= d < W, not seen            accepted, checked, written    none
0 <= d < W, seen, not placed    dropped, no ACK               ``CNT_DROP_DUPLICATE``
0 <= d < W, placed              dropped, ACK due              ``CNT_DROP_DUPLICATE``
-W <= d < 0                     dropped, ACK due              ``CNT_DROP_DUPLICATE``
W <= d                          too new, dropped, ACK due     ``CNT_DROP_TOO_NEW``
d < -W                          stale, dropped, ACK due       ``CNT_DROP_STALE``
==============================  ============================  ==========================

An accepted packet is checked before it is written. Its header is invalid when
any of these holds: the offset is not a multiple of 1,024; the offset is zero
and the opcode is MIDDLE or LAST, or nonzero and the opcode is FIRST or ONLY;
a FIRST or MIDDLE packet carries other than 1,024 bytes or ends at or past the
message length; a LAST or ONLY packet does not end exactly at the message
length; the message length is zero or not a multiple of 32; or the remote
address is not a multiple of 32. A valid header is then checked against the
QP's receive region: the packet must satisfy ``region_base <= remote_addr``
and ``remote_addr + pay_length <= region_limit``, in 65-bit arithmetic. A
packet that fails either check is not written, and the receive side of the QP
enters the error state with the NAK syndrome for an invalid request or a
remote access error and the packet's PSN as ``nak_psn``. A write error on any
burst of a packet does the same with the remote access syndrome. Each of
these counts in ``CNT_RECV_ERROR``, sets the QP's receive error bit and raises
the interrupt.

An accepted and valid packet is marked seen and written to host memory, and is
marked placed once every write response of its bursts has returned. The
receive side keeps the immediate and length of at most eight messages of a QP
that have not completed, indexed by MSN modulo 8, so a peer must never have
more than eight messages of one QP outstanding. A sender built to this
specification holds at most eight in its send queue. Placed
packets count in ``CNT_PLACED``.

``rcv_nxt`` advances over placed PSNs in order. When it passes the last PSN of
a message, that message completes and the QP's last completed MSN becomes its
MSN. A message with an immediate gets a receive completion, and ``rcv_nxt``
passes its last PSN only once the completion has a credit (see Completions).
While ``rcv_nxt`` waits on a placed PSN for that credit, the QP's ACKs carry
the held syndrome. A message without an immediate completes with no
completion. In the error state ``rcv_nxt`` does not advance and no message
completes.

ACKs
----

An ACK is due for a QP, and the QP owes one, when:

- a packet with ``ack_req`` set is placed;
- a packet accepted with ``d > 0`` is placed;
- a duplicate of a placed or acknowledged packet, a too-new or a stale packet
  arrives;
- ``rcv_nxt`` moves on after it was held;
- ``ack_coalesce`` packets (when not zero) have been placed since the QP's last
  ACK;
- the coalescing timer fires (every ``ack_timeout`` ticks, when not zero) and
  the QP has placed a packet since its last ACK;
- a data packet arrives while the receive side is in error, or the receive
  side enters the error state.

An owed ACK is one flag per QP, so ACKs that fall due together are sent once.
The ACK is built from the QP's state when the egress takes it, with ``cum_psn`` equal to
``rcv_nxt``, SACK bit *i* equal to the placed bit of ``rcv_nxt + 1 + i`` for
*i* below ``W - 1`` and zero above, ``msn`` equal to the last completed MSN
(``0xFFFFFF`` before the first), and ``dest_qpn`` equal to the QP's remote QP
number. The syndrome is the NAK syndrome in the error state, otherwise held
while ``rcv_nxt`` waits for completion credit, otherwise ACK. A flag that falls
due in the cycle that its ACK is taken stays set.

Sending
-------

The send side of a QP keeps ``snd_una``, the oldest unacknowledged PSN,
``snd_nxt``, the next new PSN, and for each PSN of the window one state: in
flight, lost, retransmitted or acknowledged. The transmit scheduler visits the
QPs that have something to send in round-robin order. A QP sends its lost
packets first, lowest PSN first, and otherwise its next new packet while
``snd_nxt - snd_una < W``. A lost packet that is chosen to be sent again
becomes retransmitted and counts in ``CNT_RETRANSMIT`` when it is chosen, even
if its payload read then fails. Every data packet that leaves on the transmit
port counts in ``CNT_DATA_SENT``.

An ACK (syndrome 0) is valid when ``cum_psn`` lies in ``[snd_una, snd_nxt]``
and no SACK bit stands for a PSN at or beyond ``snd_nxt``. It moves
``snd_una`` to ``cum_psn``, marks every SACKed PSN acknowledged, and marks lost
every PSN still in flight (first transmission) that lies at least
``reorder_threshold`` PSNs below the highest PSN that the ACK acknowledges
(``cum_psn - 1``, or ``cum_psn`` for a held ACK, or its highest SACK bit). Retransmitted PSNs are marked lost
only by the timer. A held ACK is valid when ``cum_psn`` lies in
``[snd_una, snd_nxt)``. It does the same as an ACK and also marks ``cum_psn``
acknowledged without moving ``snd_una`` past it, restarts the timer and clears
the retry count. An ACK or held ACK that is not valid is dropped
(``CNT_DROP_ACK_INVALID``), as is every ACK or NAK for a QP that is not ready
or in the error state (``CNT_DROP_ACK_STATE``).

A NAK first acts as an ACK for its ``cum_psn``, when that is valid. Then the
send side of the QP enters the error state: in posting order, the work request
that holds ``nak_psn`` completes with ``CQE_REMOTE_ACCESS`` or
``CQE_REMOTE_INVALID`` and every other outstanding work request with
``CQE_FLUSHED``. Work requests whose last PSN is below the new ``snd_una``
complete with ``CQE_OK`` ahead of them, as after an ACK.

The retransmission timer of a QP runs while ``snd_una != snd_nxt``. It starts
when the first packet is sent into an empty window, and restarts whenever
``snd_una`` advances or a valid held ACK arrives. When it expires after the
QP's timeout (in ticks), every PSN of ``[snd_una, snd_nxt)`` that is not
acknowledged is marked lost, the retry count rises and the timer restarts.
When every PSN of the window is already acknowledged, which happens while the
peer holds its ACKs, the expiry instead sends ``snd_una`` once more as a probe
(after any lost packets and before new ones). The probe counts in
``CNT_RETRANSMIT`` and its PSN stays acknowledged. The peer answers it with a
held ACK, which clears the retry count, or with the ACK that was lost. An
expiry counts in ``CNT_TIMEOUT`` when it takes effect, which is whenever it
finds the QP ready with ``snd_una != snd_nxt`` and the timer not restarted
since, even if no PSN was left to mark. An ACK that arrives just before an expiry
cancels it. A timer of *T* ticks of *P* cycles
expires between (*T* - 1) *P* and *T* *P* + 70 cycles after it was last
started, because the tick count runs free and the timers are scanned one QP a
cycle. The retry count clears when ``snd_una`` advances. When the count
would pass the QP's retry limit, the send side enters the error state instead,
and in posting order the oldest outstanding work request completes with
``CQE_RETRY_EXCEEDED`` and every other with ``CQE_FLUSHED``.

A payload read that fails drops its packet. When the PSN that it read is
already acknowledged, the failure is counted (``CNT_DROP_FETCH_LATE``) and the
QP carries on. Otherwise the send side enters the error state, the work
request that holds the PSN completes with ``CQE_READ_ERROR`` and every other
outstanding one with ``CQE_FLUSHED``. Every entry to the send error state
counts in ``CNT_SEND_ERROR``, sets the QP's send error bit and raises the
interrupt. In the send error state no new packet is chosen for the QP, and only
packets whose payload read was already issued still leave.

A work request completes with ``CQE_OK`` when ``snd_una`` has passed its last
PSN and every payload read issued for it, retransmissions included, has
returned, so the block never reads a work request's memory after its
completion. Host memory of a work request must not change until it completes.

Transmit port
-------------

Data packets leave in the order in which their payload was fetched, and only
once the whole payload is in the transmit buffer, so ``m_axis_tx_tvalid`` never
drops inside a packet. ACKs and NAKs are single beats taken from the owed flags
in round-robin order over QPs. When both an ACK and a whole data packet wait
at a packet boundary, they are taken alternately. Up to three beats can be
held ahead of the port, so while the port is stalled ACKs taken before a data
packet was whole leave first. For example, with the port held while four ACKs
fall due and four data packets are fetched, the port can show A A A D A D D D. ACKs and NAKs count in ``CNT_ACK_SENT`` and
``CNT_NAK_SENT``.

Completions
-----------

=============  =========  ======  ===============================================
Field          Bits       Width   Meaning
=============  =========  ======  ===============================================
kind           0          1       0 send, 1 receive
qp             6:1        6       Local QP
status         10:7       4       ``ina_rdma_cqe_status_e`` below
wr_id          42:11      32      Send: the work request's ``wr_id``; receive: 0
msn            66:43      24      Receive: the message's MSN; send: 0
immediate      98:67      32      Receive: the immediate; send: 0
length         129:99     31      Receive: the message length; send: 0
=============  =========  ======  ===============================================

======  ========================  ==============================================
Code    Status                    Meaning
======  ========================  ==============================================
0       ``CQE_OK``                Completed
1       ``CQE_FLUSHED``           Not done, because the QP entered error
2       ``CQE_REMOTE_ACCESS``     NAKed by the peer for a remote access error
3       ``CQE_REMOTE_INVALID``    NAKed by the peer for an invalid request
4       ``CQE_RETRY_EXCEEDED``    Timer expiries passed the retry limit
5       ``CQE_READ_ERROR``        A payload read failed
6       ``CQE_REFUSED_STATE``     Posted to a QP that is not ready
7       ``CQE_REFUSED_FULL``      Posted to a QP that holds eight
8       ``CQE_REFUSED_INVALID``   Length or address not allowed
======  ========================  ==============================================

A receive completion always has status ``CQE_OK``.

Send and receive completions share one output queue of 16 entries, whose free
entries are the completion credits. A completion takes its credit when the
block decides it, so completions are never lost and never wait inside the
block. Send completions of a QP leave in posting order, receive completions of
a QP in MSN order, and the order between QPs and between the two kinds is
free. A full queue only delays completions: ``rcv_nxt`` stops at the next end
of a message with an immediate and send-queue entries stay allocated, which
closes the windows.

QP setup and reset
------------------

Software stages a QP's configuration in the ``CFG_*`` registers and writes
``CMD`` with the operation and the QP. ``CMD_STATUS`` is busy until the
command is done, and then gives its status. A write to ``CMD`` while busy is
ignored and answered with ``pslverr``.

Setup of a QP that is not in reset is refused with ``STATUS_ERR_STATE``, and
a window outside 2 to 64 with ``STATUS_ERR_WINDOW``. Setup makes both sides of
the QP ready with ``snd_una = snd_nxt = send_psn``, ``rcv_nxt = recv_psn``,
every per-PSN state cleared, the retry count zero and the last completed MSN
``0xFFFFFF``.

Reset of a QP is accepted in any state. Its outstanding work requests are
discarded with no completion, no new packet is chosen for it, and packets and
ACKs that arrive for it are dropped. Packets of the QP whose payload read was
already issued still leave on the transmit port. The command is done once nothing of the QP is
in flight inside the block: no payload read, no packet in the transmit buffer,
no write and no placement report. Completions of the QP that are already in
the completion queue still leave, and a receive completion that waits for
credit is discarded. Other QPs run on throughout.

Both setup and reset set ``INT_CMD_DONE`` when done, and so does a refused
setup. A QP's ``QP_READY`` bit clears when its reset starts, and its error
bits clear when the reset is done.

Registers
---------

Registers are 32 bits wide at 4-byte aligned offsets of the APB4 port, and
``paddr[1:0]`` is ignored. The byte strobes select the bytes that a write
changes, and a write to ``CMD`` takes the bytes that it leaves out as zero. A
read of an unmapped offset returns zero, and a write to one is ignored. Neither
raises ``pslverr``. Every access completes in the cycle after its setup phase
(``pready`` high in the first access cycle).

.. list-table::
   :header-rows: 1
   :widths: 14 30 6 50

   * - Offset
     - Register
     - Type
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x52444D41
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
   * - 0x008
     - ``PARAMS``
     - RO
     - QPs [7:0] = 64, window [15:8] = 64, send queue [23:16] = 8, completion queue [31:24] = 16
   * - 0x010
     - ``CFG_REMOTE_QPN``
     - RW
     - [23:0]
   * - 0x014
     - ``CFG_SEND_PSN``
     - RW
     - [23:0]
   * - 0x018
     - ``CFG_RECV_PSN``
     - RW
     - [23:0]
   * - 0x01C
     - ``CFG_LOG2_WINDOW``
     - RW
     - [2:0], 1 to 6
   * - 0x020
     - ``CFG_REGION_BASE_LO``
     - RW
     - [31:0]
   * - 0x024
     - ``CFG_REGION_BASE_HI``
     - RW
     - [31:0]
   * - 0x028
     - ``CFG_REGION_LIMIT_LO``
     - RW
     - [31:0], the limit is exclusive
   * - 0x02C
     - ``CFG_REGION_LIMIT_HI``
     - RW
     - [31:0]
   * - 0x030
     - ``CFG_TIMEOUT``
     - RW
     - [15:0], ticks
   * - 0x034
     - ``CFG_RETRY_LIMIT``
     - RW
     - [2:0]
   * - 0x040
     - ``CMD``
     - WO
     - QP [5:0], op [8] (0 setup, 1 reset)
   * - 0x044
     - ``CMD_STATUS``
     - RO
     - busy [0], op [4], QP [13:8], status [18:16] (0 OK, 1 ERR_STATE,
       2 ERR_WINDOW), which reads 0 while busy is set
   * - 0x050, 0x054
     - ``QP_READY_LO``, ``QP_READY_HI``
     - RO
     - one bit per QP that is set up and not reset, kept while its send side
       is in error
   * - 0x058, 0x05C
     - ``SEND_ERROR_LO``, ``SEND_ERROR_HI``
     - RO
     - one bit per QP whose send side is in error, cleared by its reset
   * - 0x060, 0x064
     - ``RECV_ERROR_LO``, ``RECV_ERROR_HI``
     - RO
     - one bit per QP whose receive side is in error, cleared by its reset
   * - 0x070
     - ``REORDER_THRESHOLD``
     - RW
     - [5:0], reset value 3
   * - 0x074
     - ``ACK_COALESCE``
     - RW
     - [5:0], reset value 8, 0 is off
   * - 0x078
     - ``ACK_TIMEOUT``
     - RW
     - [15:0] ticks, reset value 4, 0 is off
   * - 0x07C
     - ``TICK_CYCLES``
     - RW
     - [15:0] cycles per tick, reset value 256, 0 is taken as 1
   * - 0x080
     - ``INT_STATUS``
     - W1C
     - command done [0], send error [1], receive error [2]
   * - 0x084
     - ``INT_ENABLE``
     - RW
     - the bits of ``INT_STATUS``
   * - 0x088
     - ``CNT_CLEAR``
     - WO
     - bit *n* clears counter *n*
   * - 0x100 + 4 *n*
     - ``CNT`` *n*
     - RO
     - counter *n*, saturating at 0xFFFFFFFF

``irq`` is high while any bit of ``INT_STATUS`` is set together with its
``INT_ENABLE`` bit.

Counters, in the order of ``ina_rdma_counter_e``:

===  ==========================  ===============================================
n    Counter                     Counts
===  ==========================  ===============================================
0    ``CNT_DROP_BAD``            Frames flagged bad at ``tlast``
1    ``CNT_DROP_MALFORMED``      Malformed frames
2    ``CNT_DROP_UNKNOWN_QP``     Frames for a QP number of 64 or more
3    ``CNT_DROP_QP_STATE``       Data packets for a QP in reset
4    ``CNT_DROP_DUPLICATE``      Duplicate data packets
5    ``CNT_DROP_TOO_NEW``        Data packets beyond the window
6    ``CNT_DROP_STALE``          Data packets below the window's duplicates
7    ``CNT_DROP_ERROR_STATE``    Data packets for a receive side in error
8    ``CNT_DROP_ACK_INVALID``    ACKs and held ACKs outside the send window
9    ``CNT_DROP_ACK_STATE``      ACKs and NAKs for a QP not ready or in error
10   ``CNT_DROP_FETCH_LATE``     Failed reads of acknowledged packets
11   ``CNT_DATA_SENT``           Data packets sent
12   ``CNT_RETRANSMIT``          Data packets sent again
13   ``CNT_ACK_SENT``            ACKs and held ACKs sent
14   ``CNT_NAK_SENT``            NAKs sent
15   ``CNT_TIMEOUT``             Retransmission timer expiries that took effect
16   ``CNT_PLACED``              Data packets placed
17   ``CNT_RECV_ERROR``          Entries of a receive side to the error state
18   ``CNT_SEND_ERROR``          Entries of a send side to the error state
19   ``CNT_REFUSED_POST``        Work requests refused
===  ==========================  ===============================================

A counter shows an event at most four cycles after the event. A clear in the
cycle of an increment keeps that increment.

Flow control and rates
----------------------

``s_axis_rx_tready`` is low only while no receive buffer entry is free, while
the ACK queue is full, or in reset. The block has four whole-packet receive
buffer entries, and an entry is free again once its payload has been handed to
the write channel, or at once when its packet is dropped.

With host writes accepted every cycle and answered after 200 cycles, the block
takes 1,024-byte packets at line rate and 32-byte packets at one every four
cycles with ``s_axis_rx_tready`` always high. Faster bursts of small packets
may lower ``tready`` but lose nothing.

Latency
-------

With the transmit port ready, the header beat of a work request's first packet
leaves within 24 cycles of the work request's handshake plus the time that
host memory takes to return the packet's payload. A receive completion leaves
within 24 cycles of the last write response of its message, and a send
completion within 24 cycles of the ``tlast`` of the ACK that causes it, when
the completion output is ready.
