Registers
---------

Software reaches the block through an APB4 completer with a 12-bit byte
address and 32-bit registers on word addresses. ``paddr[1:0]`` is ignored, so
every access reads or writes a whole register, and ``pprot`` is ignored. Every
transfer completes without wait states: ``pready`` is high in the access phase
that follows a setup phase. The read data is taken in the setup phase, so a
read returns the register as it was in that cycle.

Setting up a flow takes three steps. Software writes the configuration into
the staging registers, writes the setup command with the flow number to
``CMD``, and then waits for the op-done or op-error interrupt, or polls
``CMD_STATUS`` until ``busy`` is clear. For example, flow 5 with slots 8 to 11,
ranks 0 to 3, group tag 0x21 and start sequence 100 is set up by writing 8 to
``CFG_BASE``, 2 to ``CFG_LOG2_WINDOW``, 0xF to ``CFG_MASK_LO``, 0 to
``CFG_MASK_HI``, 0x21 to ``CFG_GROUP_TAG``, 100 to ``CFG_START`` and then
0x105 to ``CMD``. ``CMD_STATUS`` then reads 0x511 until the op completes and
0x510 after a successful setup. A teardown is a single write of the teardown
command, and its end is signalled by the teardown-done interrupt.

Register map
~~~~~~~~~~~~

Every register resets to the value given here, and every bit that a table
does not list reads as zero and ignores writes.

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x494E4100
     - Block identifier ("INA" in ASCII)
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - Register map version
   * - 0x008
     - ``PARAMS``
     - RO
     - 0x40408040
     - Build sizes
   * - 0x010
     - ``CFG_BASE``
     - RW
     - 0
     - Staged first slot of the flow
   * - 0x014
     - ``CFG_LOG2_WINDOW``
     - RW
     - 0
     - Staged window size as log2 *W*
   * - 0x018
     - ``CFG_MASK_LO``
     - RW
     - 0
     - Staged group mask, ranks 0 to 31
   * - 0x01C
     - ``CFG_MASK_HI``
     - RW
     - 0
     - Staged group mask, ranks 32 to 63
   * - 0x020
     - ``CFG_GROUP_TAG``
     - RW
     - 0
     - Staged multicast group tag
   * - 0x024
     - ``CFG_START``
     - RW
     - 0
     - Staged start sequence
   * - 0x030
     - ``CMD``
     - WO
     - 0
     - Setup or teardown command
   * - 0x034
     - ``CMD_STATUS``
     - RO
     - 0
     - State and outcome of the latest command
   * - 0x040
     - ``FLOW_ACTIVE_LO``
     - RO
     - 0
     - Active flows 0 to 31, one bit each
   * - 0x044
     - ``FLOW_ACTIVE_HI``
     - RO
     - 0
     - Active flows 32 to 63
   * - 0x048
     - ``FLOW_DRAINING_LO``
     - RO
     - 0
     - Draining flows 0 to 31
   * - 0x04C
     - ``FLOW_DRAINING_HI``
     - RO
     - 0
     - Draining flows 32 to 63
   * - 0x050
     - ``TEARDOWN_FLOW``
     - RO
     - 0
     - Flow of the latest completed teardown
   * - 0x060
     - ``INT_STATUS``
     - W1C
     - 0
     - Interrupt status
   * - 0x064
     - ``INT_ENABLE``
     - RW
     - 0
     - Interrupt enable
   * - 0x080
     - ``CNT_CLEAR``
     - WO
     - 0
     - Counter clear, one bit per counter
   * - 0x100 to 0x12C
     - ``CNT_*``
     - RO
     - 0
     - Twelve 32-bit saturating counters

The access types are the usual ones. RO registers can only be read, and a
write to one is refused. RW registers write the bytes whose ``pstrb`` bit is
set and keep the others. W1C bits clear where a one is written in a strobed
byte. WO registers act on the write and read as zero. Every address that the
map does not list is unmapped.

Identification
~~~~~~~~~~~~~~

.. list-table:: ``VERSION`` and ``PARAMS``
   :header-rows: 1
   :widths: 25 12 15 48

   * - Register
     - Bits
     - Value
     - Meaning
   * - ``VERSION``
     - 31:16
     - 1
     - Major version of the register map
   * - ``VERSION``
     - 15:0
     - 0
     - Minor version
   * - ``PARAMS``
     - 7:0
     - 64
     - Flows
   * - ``PARAMS``
     - 15:8
     - 128
     - Slots
   * - ``PARAMS``
     - 23:16
     - 64
     - Workers per group (ranks)
   * - ``PARAMS``
     - 31:24
     - 64
     - fp32 elements per contribution and result

Flow staging
~~~~~~~~~~~~

The staging registers hold the configuration for the next setup. They can be
written at any time, also while a command is in flight, because a setup copies
them in the cycle that its ``CMD`` write is accepted. They are not checked on
write. Setup checks them as described in `Flow setup and teardown`_.

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Register
     - Bits
     - Field
   * - ``CFG_BASE``
     - 6:0
     - First slot of the range, 0 to 127
   * - ``CFG_LOG2_WINDOW``
     - 2:0
     - log2 of the window *W*. Setup accepts 1 to 6 (*W* from 2 to 64).
   * - ``CFG_MASK_LO``
     - 31:0
     - Bit *r* set when rank *r* (0 to 31) belongs to the group
   * - ``CFG_MASK_HI``
     - 31:0
     - Bit *r* set when rank 32 + *r* belongs to the group
   * - ``CFG_GROUP_TAG``
     - 7:0
     - Multicast group tag, sent on ``tdest`` with every result
   * - ``CFG_START``
     - 23:0
     - First sequence number of the flow

Commands
~~~~~~~~

A write to ``CMD`` starts an op on one flow, and only one op can be
outstanding. Every op, refused or not, takes the same time. With the access
phase of the accepted write as cycle 0, the op is checked in cycle 2 and
completes in cycle 4, when ``FLOW_ACTIVE`` and ``FLOW_DRAINING`` first show its
effect. A ``CMD_STATUS`` read whose setup phase falls in cycles 1 to 4 shows
``busy``, and a ``CMD`` write whose access phase falls in them is refused with
``pslverr`` and has no effect. From cycle 5 ``CMD_STATUS`` shows the outcome,
``op_done`` or ``op_error`` is set, ``irq`` follows it, and the next ``CMD``
write is accepted. A ``CMD`` write must carry all four strobes and a valid op
code, or it is refused in the same way. A teardown op completes when the flow
becomes draining, and the drain that follows does not keep the port busy.

.. list-table:: ``CMD`` (write only)
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - ``flow``
     - Flow number
   * - 9:8
     - ``op``
     - Op code, see below. Codes 0 and 3 are refused.

.. list-table:: ``CMD_STATUS``
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``busy``
     - A command is in flight
   * - 5:4
     - ``op``
     - Op code of the latest accepted command, 0 after reset
   * - 13:8
     - ``flow``
     - Flow of the latest accepted command
   * - 18:16
     - ``status``
     - Status code of the latest completed op. It reads 0 while ``busy`` is
       set.

.. list-table:: Op codes
   :header-rows: 1
   :widths: 15 20 65

   * - Code
     - Name
     - Action
   * - 1
     - setup
     - Check the staged configuration and activate the flow
   * - 2
     - teardown
     - Drain the flow and return it to idle

.. list-table:: Status codes
   :header-rows: 1
   :widths: 15 20 65

   * - Code
     - Name
     - Meaning
   * - 0
     - ok
     - The op was carried out
   * - 1
     - busy
     - Setup of a flow that is active or draining
   * - 2
     - window
     - Setup with a log2 window outside 1 to 6
   * - 3
     - range
     - Setup with ``base + W`` above 128
   * - 4
     - overlap
     - Setup whose range holds a slot of another flow
   * - 5
     - mask
     - Setup with an empty group mask
   * - 6
     - state
     - Teardown of a flow that is not active

Flow state
~~~~~~~~~~

``FLOW_ACTIVE_LO`` and ``FLOW_ACTIVE_HI`` have bit *f* (of flow *f*, or of
flow 32 + *f* in the high word) set while the flow is active.
``FLOW_DRAINING_LO`` and ``FLOW_DRAINING_HI`` do the same for draining flows. A
flow that is in neither is idle. ``TEARDOWN_FLOW`` bits 5:0 hold the flow of
the latest teardown that completed. When several flows drain at once, software
finds the ones that have finished in the two bitmaps. A flow's draining bit
clears one cycle before its ``teardown_done`` bit is set and ``TEARDOWN_FLOW``
takes its number. The ``tlast`` handshake of the flow's last packet comes at
least three cycles before the first read that shows the draining bit clear.

Interrupts
~~~~~~~~~~

A source sets its ``INT_STATUS`` bit whether or not it is enabled, and the bit
stays set until software writes a one to it. ``irq`` is high exactly when some
bit is set in both ``INT_STATUS`` and ``INT_ENABLE``. It is driven by a flop,
and it changes in the same cycle as the register bits that cause the change.

.. list-table:: ``INT_STATUS`` and ``INT_ENABLE``
   :header-rows: 1
   :widths: 15 20 65

   * - Bit
     - Name
     - Set when
   * - 0
     - ``op_done``
     - An op completed with status ok
   * - 1
     - ``op_error``
     - An op was refused (any status but ok)
   * - 2
     - ``teardown_done``
     - A drained flow became idle. Its number is in ``TEARDOWN_FLOW``.

Counters
~~~~~~~~

The counters count frames dropped by reason and packets sent by kind. Each is
32 bits wide, counts up from zero after reset and stops at 0xFFFFFFFF until it
is cleared. Writing a one to bit *n* of ``CNT_CLEAR`` clears counter *n*, which
is at offset 0x100 + 4 *n*. Only strobed bytes take effect, so a write of 0xFFF
with all strobes clears every counter. A frame dropped as bad or malformed is
counted from its ``tlast`` handshake, however many beats it has. A read
includes an event exactly when its setup phase comes at least three cycles
after the ``tlast`` handshake of such a frame, seven cycles after that of a
frame dropped at commit (eight on lane 1 when a good lane 0 frame ends in the
same cycle), or two cycles after the last beat of a sent packet. Tests that
compare counters should therefore read them once the traffic has settled.

.. list-table::
   :header-rows: 1
   :widths: 8 10 27 55

   * - *n*
     - Offset
     - Name
     - Counts
   * - 0
     - 0x100
     - ``CNT_DROP_BAD``
     - Frames flagged bad at ``tlast``
   * - 1
     - 0x104
     - ``CNT_DROP_MALFORMED``
     - Frames of other than nine beats, or with flow or rank of 64 or more
   * - 2
     - 0x108
     - ``CNT_DROP_INACTIVE``
     - Commits of a flow that is not active
   * - 3
     - 0x10C
     - ``CNT_DROP_RANK``
     - Commits whose rank is not in the group mask
   * - 4
     - 0x110
     - ``CNT_DROP_DUPLICATE``
     - Duplicates
   * - 5
     - 0x114
     - ``CNT_DROP_STALE``
     - Stale commits
   * - 6
     - 0x118
     - ``CNT_DROP_TOO_NEW``
     - Too-new commits
   * - 7
     - 0x11C
     - ``CNT_DROP_RESEND_FULL``
     - Retransmits dropped because the re-send queue was full
   * - 8
     - 0x120
     - ``CNT_RESULT``
     - Result packets sent (counted at their ``tlast``)
   * - 9
     - 0x124
     - ``CNT_ABORTED``
     - Aborted result packets sent
   * - 10
     - 0x128
     - ``CNT_RESEND``
     - Re-send packets sent
   * - 11
     - 0x12C
     - ``CNT_INVALID``
     - Packets of any kind sent with the invalid flag set

Transfer errors
~~~~~~~~~~~~~~~

A transfer that is refused completes with ``pslverr`` high in its access
phase and changes nothing. A refused read returns zero.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Transfer
     - Response
   * - Read or write of an unmapped address
     - ``pslverr``
   * - Write to an RO register, whatever the strobes
     - ``pslverr``
   * - ``CMD`` write while ``busy`` is set
     - ``pslverr``
   * - ``CMD`` write with an op code of 0 or 3, or with ``pstrb`` other than
       0b1111
     - ``pslverr``
   * - Read of ``CMD`` or ``CNT_CLEAR``
     - Zero, no error
   * - Write to an RW or W1C register with ``pstrb`` of 0b0000
     - No change, no error

Concurrent events
~~~~~~~~~~~~~~~~~

The following cases are where two requests meet on one register or resource
in the same cycle. The outcome of each is fixed.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - A ``CMD`` write whose access phase falls in the cycle in which the
       previous op completes (cycle 4)
     - Refused, because ``busy`` is still set.
   * - A write to a staging register while a setup is in flight
     - The register takes the new value. The setup in flight keeps the
       configuration that was copied when its ``CMD`` write was accepted.
   * - A one written to an ``INT_STATUS`` bit in the cycle in which its source
       fires
     - The bit stays set. The write clears only earlier events.
   * - ``INT_ENABLE`` written in the cycle in which an ``INT_STATUS`` bit is
       set or cleared
     - ``irq`` follows the new status and the new enable from the next cycle.
   * - An op completes in the cycle in which a teardown finishes
     - Both bits are set.
   * - Two teardowns finish before software reads ``TEARDOWN_FLOW``
     - ``TEARDOWN_FLOW`` holds the later one. The flow bitmaps show both as
       idle.
   * - A counter clear in the cycle in which the counter increments
     - The increment is kept, so the counter holds 1 or 2 after the clear.
       Events counted before that cycle are cleared.
   * - Both lanes drop a bad frame, or a malformed one, in the same cycle
     - The counter increases by two.
   * - A counter at 0xFFFFFFFE increases by two
     - It stops at 0xFFFFFFFF.
   * - A counter read in the setup cycle in which the counter increments
     - The read returns the value before the increment.
   * - A ``CMD_STATUS`` read whose setup phase is in the cycle in which the
       op completes (cycle 4)
     - ``busy`` reads as set, and a read that follows shows the outcome.
   * - A setup on a flow or slot range that a drain releases near the time of
       the setup's check (cycle 2)
     - The setup sees the drain finished only if the draining bit already
       reads clear in cycle 2, and is refused with busy or overlap otherwise.
       A draining bit that would first read clear in cycle 3 of any op first
       reads clear in cycle 4, and ``teardown_done`` is set one cycle later.
   * - Reset asserted during a transfer
     - The transfer is abandoned without effect and ``pready`` stays low.
   * - A transfer whose setup phase falls in reset and whose access phase
       continues after it
     - ``pready`` rises in the second cycle after the block leaves reset, and
       the transfer completes then. A transfer whose setup phase is the first
       cycle out of reset also completes in that second cycle.
   * - Reset asserted while an op is in flight
     - The op is lost. Every flow returns to idle and ``CMD_STATUS`` reads 0.
