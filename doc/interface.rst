.. ============================================================================
.. interface.rst : gloucester-nmp interface specification
.. ============================================================================

##########################################
gloucester-nmp Interface Specification
##########################################

1 Design
========

gloucester-nmp is a near-memory decode engine for the base die of an HBM
stack. The host writes 128-byte commands into a ring in on-die ring memory and
then writes the command tail register. The block fetches the commands in ring
order, runs each one on the processing units (PUs) named in its PU mask, and
writes a 32-byte completion record per command back to ring memory, in ring
order. Each PU reads and writes only its own two HBM pseudo-channels. An MSI
write tells the host that records or errors are waiting.

This document fixes everything that is visible at the ports and in the
registers. The type definitions are in the SystemVerilog package ``gn_pkg``,
and this document fixes their meaning. ``D`` denotes the array dimension
(``array_dim``) throughout.

2 Configurations
================

Every module takes one configuration struct ``gn_cfg_t`` as a parameter. The
package holds the three instances below. All sizes other than the PU count,
the array dimension and the mesh width are the same in the three.

=============== ===== ======= ===== ==========================================
Instance        PUs   Array   Mesh  Use
=============== ===== ======= ===== ==========================================
``GnCfgFull``   16    32x32   4     Product, synthesis, performance targets
``GnCfgDual``   2     32x32   2     Most simulation tests
``GnCfgLayout`` 2     8x8     2     Layout build (``make pnr``)
=============== ===== ======= ===== ==========================================

3 Ports
=======

3.1 Port list
-------------

The top level ``gn_top`` has the ports below. ``P`` is ``num_pu``.

======================== ===== ============================ ==========================================
Port                     Dir   Type                         Function
======================== ===== ============================ ==========================================
``clk_i``                in    ``logic``                    Single clock, 2.6 ns target period
``rst_ni``               in    ``logic``                    Active-low asynchronous reset
``apb_req_i``            in    ``gn_apb_req_t``             APB4 register access, 16-bit byte address
``apb_rsp_o``            out   ``gn_apb_rsp_t``             APB4 response, 32-bit data
``host_req_i``           in    ``gn_host_req_t``            AXI4 subordinate, 512-bit, ring memory
``host_rsp_o``           out   ``gn_host_rsp_t``            AXI4 subordinate responses
``msi_req_o``            out   ``gn_msi_req_t``             AXI4 manager, write only, 32-bit
``msi_rsp_i``            in    ``gn_msi_rsp_t``             MSI write responses
``hbm_rd_req_o[2P]``     out   ``gn_hbm_rd_req_t``          HBM read, port ``2p+c`` is PU ``p``, pseudo-channel ``c``
``hbm_rd_rsp_i[2P]``     in    ``gn_hbm_rd_rsp_t``          HBM read data
``hbm_wr_req_o[P]``      out   ``gn_hbm_wr_req_t``          HBM write, one per PU for both pseudo-channels
``hbm_wr_rsp_i[P]``      in    ``gn_hbm_wr_rsp_t``          HBM write responses
``temp_i[P]``            in    ``gn_temp_t``                Temperature sensor reading per PU (section 14.1)
======================== ===== ============================ ==========================================

Port arrays are packed arrays ``[N-1:0]`` with element ``i`` in the low-order
position. A packed struct lists its fields from the most significant bit
down, so the last field declared sits at bit 0.

3.2 Packed layouts
------------------

The AXI address channel structs share one field order. The table gives the
bit positions for the three ID widths (HBM 6 bits, host 8 bits, MSI 4 bits).

========= ============ ============ ============
Field     HBM ``_ax``  Host ``_ax`` MSI ``_ax``
========= ============ ============ ============
``id``    94:89        96:89        92:89
``addr``  88:25        88:25        88:25
``len``   24:17        24:17        24:17
``size``  16:14        16:14        16:14
``burst`` 13:12        13:12        13:12
``lock``  11           11           11
``cache`` 10:7         10:7         10:7
``prot``  6:4          6:4          6:4
``qos``   3:0          3:0          3:0
Width     95           97           93
========= ============ ============ ============

The data and response channel structs are laid out as follows.

==================== ============================================================ =====
Struct               Fields (bits)                                                Width
==================== ============================================================ =====
``gn_hbm_r_t``       ``id`` 520:515, ``data`` 514:3, ``resp`` 2:1, ``last`` 0     521
``gn_hbm_w_t``       ``data`` 576:65, ``strb`` 64:1, ``last`` 0                   577
``gn_hbm_b_t``       ``id`` 7:2, ``resp`` 1:0                                     8
``gn_host_r_t``      ``id`` 522:515, ``data`` 514:3, ``resp`` 2:1, ``last`` 0     523
``gn_host_w_t``      ``data`` 576:65, ``strb`` 64:1, ``last`` 0                   577
``gn_host_b_t``      ``id`` 9:2, ``resp`` 1:0                                     10
``gn_msi_w_t``       ``data`` 36:5, ``strb`` 4:1, ``last`` 0                      37
``gn_msi_b_t``       ``id`` 5:2, ``resp`` 1:0                                     6
==================== ============================================================ =====

The request and response structs that form the ports are laid out as follows.

==================== ================================================================================================ =====
Struct               Fields (bits)                                                                                    Width
==================== ================================================================================================ =====
``gn_hbm_rd_req_t``  ``ar`` 96:2, ``ar_valid`` 1, ``r_ready`` 0                                                       97
``gn_hbm_rd_rsp_t``  ``ar_ready`` 522, ``r`` 521:1, ``r_valid`` 0                                                     523
``gn_hbm_wr_req_t``  ``aw`` 674:580, ``aw_valid`` 579, ``w`` 578:2, ``w_valid`` 1, ``b_ready`` 0                      675
``gn_hbm_wr_rsp_t``  ``aw_ready`` 10, ``w_ready`` 9, ``b`` 8:1, ``b_valid`` 0                                         11
``gn_host_req_t``    ``aw`` 775:679, ``aw_valid`` 678, ``w`` 677:101, ``w_valid`` 100, ``b_ready`` 99,
                     ``ar`` 98:2, ``ar_valid`` 1, ``r_ready`` 0                                                       776
``gn_host_rsp_t``    ``aw_ready`` 537, ``w_ready`` 536, ``b`` 535:526, ``b_valid`` 525, ``ar_ready`` 524,
                     ``r`` 523:1, ``r_valid`` 0                                                                       538
``gn_msi_req_t``     ``aw`` 132:40, ``aw_valid`` 39, ``w`` 38:2, ``w_valid`` 1, ``b_ready`` 0                         133
``gn_msi_rsp_t``     ``aw_ready`` 8, ``w_ready`` 7, ``b`` 6:1, ``b_valid`` 0                                          9
``gn_apb_req_t``     ``paddr`` 57:42, ``psel`` 41, ``penable`` 40, ``pwrite`` 39, ``pwdata`` 38:7, ``pstrb`` 6:3,
                     ``pprot`` 2:0                                                                                    58
``gn_apb_rsp_t``     ``pready`` 33, ``prdata`` 32:1, ``pslverr`` 0                                                    34
``gn_temp_t``        ``valid`` 10, ``code`` 9:0                                                                       11
==================== ================================================================================================ =====

3.3 HBM address map
-------------------

Each PU has a private local space of 2^32 bytes over its two pseudo-channels.
Addresses on the HBM ports are local byte addresses with the upper 32 bits
zero. Bit 8 of the address selects the pseudo-channel, and a burst whose
address has bit 8 equal to ``c`` is issued on read port ``2p+c``. The write
port of a PU carries writes to both of its pseudo-channels. No burst crosses a
256-byte boundary. The same local address on two PUs names two different
bytes, because PUs never share memory.

3.4 AXI use on the HBM and MSI ports
------------------------------------

The block issues only the transactions in the table below.

================ ======== ====== ============ ========================================================
Channel          Burst    Size   Length       IDs
================ ======== ====== ============ ========================================================
HBM read         INCR     6      0 to 3       0 for the weight class (in order), 1 to 63 for reserved reads
HBM write        INCR     6      0 to 3       0 only
MSI write        INCR     2      0            0 only
================ ======== ====== ============ ========================================================

At most 64 read bursts are outstanding per read port, and at most 64 write
bursts per write port. Write beats are 64-byte aligned, and a partial beat
uses WSTRB. RREADY is deasserted only while the next beat on that port is a
weight-class beat (ID 0) that the weight FIFO cannot take yet, or for at most
a few cycles while a reserved beat waits for its landing bank.

3.5 Host port
-------------

The host port is a window of 16 KB of ring memory at addresses 0x0000 to
0x3FFF. It takes INCR bursts of up to 256 beats of any size up to 64 bytes,
with WSTRB. The responses are listed below.

============================================== ==========================================
Transaction                                    Response
============================================== ==========================================
INCR, every byte inside the window             OKAY
Read of a row with an uncorrectable ECC error  SLVERR, data as stored
Any byte outside the window                    DECERR, write data discarded, reads return zero
FIXED or WRAP burst                            SLVERR
Exclusive access                               Treated as normal, OKAY
============================================== ==========================================

Ring memory is protected by SECDED on every 64-bit lane and is never
initialized by the block, so after power-up its check bits are random.
Software must write the whole completion ring once (zeros will do) before it
writes CTRL.ENABLE, because the block writes a 32-byte record into a 64-byte
row by read-modify-write and keeps the error of any lane that was never
written. A host read of a 64-byte row that holds never-written bytes can get
SLVERR, and a command fetched from never-written bytes fails with the
uncorrectable-ECC code.

Reads are served in order of arrival, and so are writes. Responses of one ID
are returned in order.

4 Clock and reset
=================

4.1 Clock
---------

The block runs on the single clock ``clk_i`` with a target period of 2.6 ns.
Every input other than ``rst_ni`` is sampled, and every output is driven, on
its rising edge.

4.2 Block reset
---------------

``rst_ni`` is asserted asynchronously. Its deassertion is synchronized
inside the block by a two-flop synchronizer and then passes one register
stage at the entry of the control and of every PU, so all of them leave reset
in the same cycle. It resets every control flip-flop, so the state after it
is as listed below.

======================================= ==========================================================
State                                   After ``rst_ni``
======================================= ==========================================================
Registers                               Reset values of section 5
Command and completion pointers         Zero, PHASE of the next record is 1
Sequence number                         Zero
Semaphores, error log, counters         Zero, log empty
Thermal flags and THERM_CODE            Zero, no reading taken
In-flight commands, PU queues, DMA      Empty, nothing outstanding
Interrupt status and pending MSI        Cleared
Ring memory contents                    Not reset (unknown after power-up)
======================================= ==========================================================

While ``rst_ni`` is low, and for the three cycles after it rises (two in the
synchronizer, one in the entry stage), every ready and valid output of every
port is low. In the first cycle after that, every port accepts a transfer. A host or APB transaction that was in
progress when ``rst_ni`` fell is lost and gets no response. HBM and MSI
transactions that were outstanding are abandoned, and a response that arrives
for one of them afterwards is not expected by the block, so the testbench
must reset its memory and host models together with the block.

4.3 Engine reset
----------------

Writing 1 to CTRL.ENG_RESET stops fetching and cancels every command that was
fetched and has not retired. The cancelled commands get no completion record.
Each PU drops its queued work and stops its running work item at the next
burst boundary. The exception is the work items of collectives that are
already committed (section 9), which stay queued and run as cancelled items
with no HBM traffic, so that every link router can end them. The running item
then drains its outstanding AXI transactions exactly as after an error
(section 10). When every PU has drained and every link router asserts
``ended_o``, the command processor, the distributor and the PUs are reset and
CMD_HEAD is set to the value of CMD_TAIL at that moment, so commands that were
written but not fetched are skipped. CTRL.ENG_RESET and STATUS.ENG_RESET read
1 from the write until the reset is complete.

The engine reset clears and keeps the state below.

====================================================== ===============================
State                                                  After the engine reset
====================================================== ===============================
In-flight commands, PU queues and DMA state            Cleared after the drain
Sequence number                                        Cleared, restarts at 0
Semaphores SEM[0] to SEM[31]                           Cleared
Error halt (STATUS.ERR_HALT)                           Cleared
Running watchdog timers                                Cleared
CMD_HEAD                                               Set to CMD_TAIL
CMD_BASE, CMD_SIZE, CMD_TAIL                           Kept
CPL_BASE, CPL_SIZE, CPL_TAIL, CPL_HEAD and PHASE       Kept
CTRL.ENABLE and CTRL.HALT                              Kept
IRQ_STATUS, IRQ_MASK, IRQ_COAL_COUNT, IRQ_COAL_TIMER   Kept
WATCHDOG, MSI_ADDR_LO, MSI_ADDR_HI, MSI_DATA           Kept
Error log, ERR_OVERFLOW, ECC_CORRECTED                 Kept
Performance counters                                   Kept
Thermal flags, THERM_CODE, thermal registers           Kept, readings are taken throughout
Ring memory                                            Kept
====================================================== ===============================

A write of CMD_TAIL during the engine reset is kept, and CMD_HEAD takes the
tail value seen when the reset completes.

4.4 Ports across resets
-----------------------

Each port behaves as below during and after the two resets.

=============== ================================ ============================================== =========================================
Port            During ``rst_ni``                During engine reset                            After either reset
=============== ================================ ============================================== =========================================
APB             PREADY low                       Available, every register accessible           Available
Host AXI        All ready and valid low          Available                                      Available
MSI AXI         All valid and ready low          Not affected, a pending MSI is sent            Available
HBM read        ARVALID and RREADY low           No new AR, outstanding beats taken with         Idle until a command is dispatched
                                                 RREADY high and discarded
HBM write       AWVALID, WVALID, BREADY low      No new AW, started bursts get all W beats,      Idle until a command is dispatched
                                                 every B is taken
``temp_i``      Ignored                          Sampled                                        Sampled
=============== ================================ ============================================== =========================================

5 Registers
===========

5.1 Register map
----------------

All registers are 32 bits wide at the APB byte offsets in the table. PREADY is
asserted in the access phase, so there are no wait states. An access to an
unmapped offset reads zero and gets PSLVERR. A write to a read-only register
is ignored and gets no error.

=============== =================== ====== ============ ===============================================================
Offset          Name                Access Reset        Fields
=============== =================== ====== ============ ===============================================================
0x000           ID                  RO     0x474E4D50
0x004           VERSION             RO     0x00010200   [31:16] major, [15:8] minor, [7:0] zero (section 5.3)
0x008           CONFIG              RO     by config    [7:0] num_pu, [15:8] array_dim, [23:16] vec_lanes, [31:24] mesh_width
0x010           CTRL                RW     0            [0] ENABLE, [1] HALT, [2] ENG_RESET, [3] CLEAR_ERROR
0x014           STATUS              RO     0x00000008   [0] BUSY, [1] ERR_HALT, [2] ENG_RESET, [3] IDLE, [15:8] in-flight count
0x020           CMD_BASE            RW     0            Command ring offset in ring memory, low 7 bits ignored
0x024           CMD_SIZE            RW     0            Slots in the command ring, 2 to 128
0x028           CMD_TAIL            RW     0            Producer index, 0 to CMD_SIZE-1
0x02C           CMD_HEAD            RO     0            Next slot to fetch
0x030           CPL_BASE            RW     0            Completion ring offset in ring memory, 32-byte aligned
0x034           CPL_SIZE            RW     0            Records in the completion ring, 2 to 512
0x038           CPL_TAIL            RO     0            Next record the block writes
0x03C           CPL_HEAD            RW     0            Next record the host will read
0x040           MSI_ADDR_LO         RW     0            MSI address [31:0]
0x044           MSI_ADDR_HI         RW     0            MSI address [63:32]
0x048           MSI_DATA            RW     0            MSI write data
0x050           IRQ_STATUS          W1C    0            [0] COMPLETION, [1] ERROR, [2] THERMAL, [3] MSI_ERROR, [4] CPL_FULL
0x054           IRQ_MASK            RW     0            1 enables the cause for MSI
0x058           IRQ_COAL_COUNT      RW     1            Completions per COMPLETION cause, 0 and 1 both mean every one
0x05C           IRQ_COAL_TIMER      RW     0            Cycles from the first uncounted completion to COMPLETION, 0 is off
0x060           WATCHDOG            RW     0            Cycles a dispatched command may take for its work, 0 is off
0x070           ERR_COUNT           RO     0            Records in the error log, 0 to 16
0x074           ERR_OVERFLOW        RO     0            Records dropped on a full log, saturating
0x078           ERR_POP             WO     n/a          Any write removes the oldest record
0x080           ERR_REC0            RO     0            Oldest record [7:0] code, [15:8] opcode, [23:16] PU
0x084           ERR_REC1            RO     0            Oldest record sequence number
0x088           ERR_REC2            RO     0            Oldest record address [31:0]
0x08C           ERR_REC3            RO     0            Oldest record address [63:32]
0x090           ECC_CORRECTED       RO     0            Corrected single-bit errors in all buffers, saturating
0x0A0           THERM_WARN          RW     0x01E001F4   Warn level [10:0] SET, [25:16] RELEASE
0x0A4           THERM_THROTTLE      RW     0x0208021C   Throttle level [10:0] SET, [25:16] RELEASE
0x0A8           THERM_CRIT          RW     0x02300244   Critical level [10:0] SET, [25:16] RELEASE
0x0AC           THERM_DUTY          RW     0x00000008   [4:0] DUTY, open cycles in every window of 16, 1 to 16
0x0B0           THERM_STATE_WARN    RO     0            Bit ``p`` is the warn flag of PU ``p``
0x0B4           THERM_STATE_THROT   RO     0            Bit ``p`` is the throttle flag of PU ``p``
0x0B8           THERM_STATE_CRIT    RO     0            Bit ``p`` is the critical flag of PU ``p``
0x0C0 + 4p      THERM_CODE[p]       RO     0            [9:0] last reading of PU ``p``, [31] SEEN, a reading was taken
0x100 + 4i      SEM[i]              RW     0            Semaphore counter, i = 0 to 31
0x400 + 8j      PERF[j] low         RO     0            Counter j bits [31:0]
0x404 + 8j      PERF[j] high        RO     0            Counter j bits [63:32]
=============== =================== ====== ============ ===============================================================

CTRL.ENABLE allows fetching. CTRL.HALT stops fetching while in-flight
commands finish. Writing 1 to CTRL.ENG_RESET starts an engine reset (section
4.3), and the bit reads 1 until the reset is done. Writing 1 to
CTRL.CLEAR_ERROR leaves the error halt (section 10), and the bit reads 0.
A command fetched after it is not dispatched before every work item of the
failed command has finished or been stopped by the watchdog (section 10).
The watchdog of a command that had already failed, whose expiry comes after
the write, cancels only that command's items and does not halt again.
STATUS.BUSY is 1 while a command is in flight. STATUS.IDLE is 1 when no
command is being fetched or in flight, CMD_HEAD equals CMD_TAIL and no
engine reset is running.

The thermal registers are described in section 14. In them, bits outside the
listed fields read zero and ignore writes. THERM_CODE[p], the bits of the
state registers and the counters of a PU exist for ``p`` below ``num_pu``, and
the offsets of other PUs are unmapped. THERM_CODE[p] holds the code of the
latest reading in effect and keeps it when ``valid`` is 0. It reads 0 until
the first reading after ``rst_ni``.

5.2 Performance counters
------------------------

Counter ``j`` is 64 bits wide and is read as two words at ``0x400 + 8j``.
Reading the low word latches the high word, so the low word must be read
first. One latch serves every counter, so a high-word read returns the word
latched by the last low-word read of any counter. Software must read the two
words of a counter with no other counter read between them, which takes a
lock when more than one APB master or an interrupt handler reads counters. Every counter wraps modulo 2^64, is cleared by ``rst_ni`` and keeps
counting through an engine reset. An index that the table does not list is
unmapped. The counters are numbered as follows.

============ =================================================================================
Counter      Counts
============ =================================================================================
0            Completion records written, whatever their status
1            Cycles with a command in flight (STATUS.BUSY is 1)
2 + 4p       Busy cycles of PU ``p``
3 + 4p       Bytes read by PU ``p``, 64 for every R beat accepted on its two read ports
4 + 4p       Bytes written by PU ``p``, the WSTRB bits set in the W beats accepted on its write port
5 + 4p       MAC operations of PU ``p``, ``D x D`` for every array step it issues
120          Completion records with status FAILED
121          Completion records with status ABORTED
122          Cycles in which the throttle flag of at least one PU is 1
123          Cycles in which the critical flag of at least one PU is 1
128 + 4p     Weight-stall cycles of PU ``p``
129 + 4p     Result-stall cycles of PU ``p``
130 + 4p     Throttled cycles of PU ``p``, in which its throttle flag is 1
131 + 4p     Work items of PU ``p`` that finished with status done
============ =================================================================================

Counters 0 to ``1 + 4P`` keep their numbers. Counter ``4 + 4p`` counts
strobed bytes from VERSION 0x00010100 on, where VERSION 0x00010000 counted 64
bytes for every W beat, so a driver tells the two meanings apart by VERSION.
The thermal registers and counters 120 and up also exist from VERSION
0x00010100 on. Beats that a stopped work item discards count as read bytes.
ECC_CORRECTED stays one count for the whole block, and no per-PU count of
corrected lanes is kept.

The PU counters take their events one cycle later than the PU, so a counter
read whose setup phase is in cycle ``s`` holds the events of every cycle up
to ``s - 2``, and up to ``s - 3`` for counter ``4 + 4p``, whose byte count is
registered once more. Counters 122, 123 and ``130 + 4p`` count the cycles in which the
flag is in effect (section 14.1) at the same delay.

A PU is busy in a cycle in which it holds a work item that has left its queue
and has not yet sent its finish event. An OS work item issues K steps in each
of its ``Nt`` tiles (section 12), and an IS work item issues ``Ns`` steps in
each of its ``Kt`` K tiles (``Kt`` is 1 when K <= C, section 8.8), whatever
the shape, the chunks and the masked rows and columns. An ATTENTION work item
issues the steps of its tiles (section 12.4), one per token of a GQA tile
and the padding token of an odd block included, 128 per MQA QK tile and
``roundup(nb, 8)`` per MQA PV slice. A cycle in which its next PV step waits
for P, or for the drain of the previous OS tile, counts as a result stall. In a busy cycle in which
the issue gate (section 14.3) is open and no step is issued, the PU counts at
most one stall.

* A weight stall, when the activations of the next step are in the
  activation buffer and its weights are not yet in the weight FIFO. With
  X_GATHER the activations of a step count as present only once its whole
  slot is (section 8.14).
* A result stall, when both operands of the next step are present and the
  step waits for room in the drain registers, the accumulator buffer or the
  epilogue.

A forward-only item of a collective is a work item like any other. Its PU is
busy while it holds the item, counts no step and no stall for it, and counts
it in ``131 + 4p`` when it finishes with status done.

Every other busy cycle without a step counts as neither, for example a cycle
of the operand loads, of the wait for earlier B responses, of the last tile's
epilogue and writes, or a closed cycle. So do the cycles within the spacing
of IS steps after a step (sections 8.8 and 12), whatever the weight FIFO
holds, the cycles in which the next IS pass waits for its stationary load,
and the cycles in which the next step waits for its activation chunk to land
(section 8.9). Padding rows (``k >= K``) and columns (``n >= Ns``) are
streamed but never stepped. Steps, weight stalls and result
stalls of a PU therefore never add up to more than its busy cycles.

5.3 Versions
------------

VERSION names the interface that the block implements. Every change to a
command format, to a register or to the meaning of a counter steps the minor
field by one, and a change that an older driver cannot ignore steps the major
field. A driver sets only the fields that its VERSION lists, because an
earlier block decodes any other field as reserved and fails the command as
illegal. The versions are listed in the table.

============ ==========================================================================================
VERSION      Change from the version before
============ ==========================================================================================
0x00010000   First version
0x00010100   Counter ``4 + 4p`` counts strobed bytes instead of 64 per W beat. The thermal registers
             (0x0A0 to 0x0FC) and counters 120 and up are added
0x00010200   GEMM word 4 bit 10 X_GATHER (section 8.14) and word 12 ROOT (section 8.11). The bodies of
             ATTENTION (section 9.1.1), VECTOR (section 9.2.1, with Y_LAYOUT and TOPK_ALL) and MOE
             (section 9.6.1), whose commands completed UNSUPPORTED whatever their body held before
============ ==========================================================================================

6 Command ring
==============

6.1 Fetch
---------

The command ring is CMD_SIZE slots of 128 bytes at CMD_BASE in ring memory.
The host writes the slots and then writes CMD_TAIL. The block fetches slot
CMD_HEAD and advances CMD_HEAD modulo CMD_SIZE whenever all of these hold:
CTRL.ENABLE is 1, CTRL.HALT is 0, there is no error halt, and CMD_HEAD
differs from CMD_TAIL. The ring therefore holds at most CMD_SIZE-1 commands.

Every fetched command gets a sequence number. It is a 32-bit count of the
commands fetched since the last ``rst_ni`` or engine reset, starting at 0.

6.2 Command slot and header
---------------------------

A slot is sixteen little-endian 64-bit words, with word ``w`` at bytes
``8w`` to ``8w+7``. Words 0 to 2 are common to every command. A reserved
field must be zero, and a nonzero reserved field makes the command illegal.

================= =============== ================================================================
Word              Bits            Field
================= =============== ================================================================
0 (header)        7:0             OPCODE
0                 8               IRQ, raise COMPLETION when this command retires
0                 9               SEM_WAIT_EN
0                 10              SEM_SIGNAL_EN
0                 20:16           SEM_WAIT_IDX
0                 28:24           SEM_SIGNAL_IDX
0                 47:32           PU_MASK
0                 49:48           DATAFLOW (0 auto, 1 OS, 2 IS)
0                 52:50           POLICY (0 auto, 1 single, 2 OS-S, 3 IS-S, 4 OS-ST, 5 IS-ST)
0                 15:11, 23:21,   Reserved
                  31:29, 63:53
1                 63:0            TAG, copied to the completion record
2                 31:0            SEM_WAIT_VALUE
2                 63:32           SEM_SIGNAL_AMOUNT
================= =============== ================================================================

The opcodes are listed below. Any other value is illegal.

======== ============== ======================================================
Opcode   Name           Body
======== ============== ======================================================
0x00     NOP            None
0x01     GEMM           Section 6.3
0x02     ATTENTION      Section 9.1, completes UNSUPPORTED in this release
0x03     VECTOR         Section 9.2, some operators complete UNSUPPORTED in this release
0x04     REDUCE         Section 9.3
0x05     BROADCAST      Section 9.4
0x06     SHIFT          Section 9.5
0x07     MOE            Section 9.6, completes UNSUPPORTED in this release
0x08     BARRIER        None
0x09     SEMAPHORE      Section 6.4
======== ============== ======================================================

6.3 GEMM body
-------------

The GEMM body occupies words 3 to 12. Words 13 to 15 are reserved.

====== ======= ======================================================================
Word   Bits    Field
====== ======= ======================================================================
3      15:0    M, 1 to D
3      31:16   K, 1 to 16384
3      63:32   N, 1 or more
4      1:0     DTYPE (0 INT8, 1 FP8 E4M3)
4      5:4     OUT_FMT (0 FP32, 1 BF16, 2 FP8 E4M3, 3 INT8)
4      8       RESIDUAL_EN
4      9       RESIDUAL_BF16, residual elements are BF16 (else FP32)
4      10      X_GATHER, OS-S with X gathered over the links (section 8.14)
4      63:32   X_SCALE, FP32
4      3:2,    Reserved
       7:6,
       31:11
5      63:0    X_ADDR
6      63:0    W_ADDR
7      63:0    WS_ADDR, per-channel FP32 weight scales
8      63:0    R_ADDR, residual
9      63:0    Y_ADDR
10     31:0    X_STRIDE, bytes between rows of X
10     63:32   Y_STRIDE
11     31:0    R_STRIDE
11     63:32   OUT_SCALE, FP32, used for FP8 and INT8 output
12     7:0     ROOT, the PU that writes Y under IS-S (section 8.11)
12     63:8    Reserved
====== ======= ======================================================================

6.4 SEMAPHORE body
------------------

The SEMAPHORE body is word 3. NOP and BARRIER have no body, and their words 3
to 15 are reserved.

====== ======= =====================================
Word   Bits    Field
====== ======= =====================================
3      31:0    VALUE
3      33:32   OP (0 ADD, 1 WAIT)
3      42:38   IDX
3      37:34,  Reserved
       63:43
====== ======= =====================================

6.5 Legality
------------

A command is illegal when any of the conditions below holds. It then
completes with status FAILED and error ILLEGAL_CMD, and it is an error in the
sense of section 10.

* The opcode is not in the opcode table.
* A reserved field is nonzero.
* For GEMM, PU_MASK is zero or names a PU at or above ``num_pu``.
* For GEMM, M is 0 or above D, K is 0 or above 16384, or N is 0.
* For GEMM, an address has a nonzero bit above bit 31.
* For GEMM, X_ADDR, Y_ADDR, R_ADDR, WS_ADDR or a stride is not a multiple of
  64, or W_ADDR is not a multiple of 256.
* For GEMM, DTYPE or OUT_FMT is out of range, DATAFLOW is 3 or POLICY is
  above 5.
* For GEMM with OS-S over ``P`` PUs, N is not a multiple of ``P``.
* For GEMM, ROOT is at or above ``num_pu``, or ROOT is nonzero and POLICY is
  1, 2, 4 or 5.
* For GEMM with POLICY 3 (IS-S), PU_MASK has fewer than two PUs, ROOT is not
  a PU of PU_MASK, or K is below the number of PUs of PU_MASK.
* For GEMM with POLICY 4 (OS-ST) or 5 (IS-ST), PU_MASK has fewer than two
  PUs or is not a grid (section 8.12), or a length is shorter than the number
  of parts it is split into (N below ``nc`` or K below ``nr`` for OS-ST, K
  below ``nc`` or N below ``nr`` for IS-ST).
* For GEMM with POLICY 0 and more than one PU in PU_MASK, no row of the
  selection table of section 8.5 applies.
* For GEMM with IS-S, OS-ST or IS-ST and M above 1, X_STRIDE is below the
  longest K part (section 8.10).
* For GEMM with X_GATHER set, POLICY is not 0 or 2, or PU_MASK has fewer
  than two PUs. The shapes that X_GATHER does not take complete UNSUPPORTED
  (section 8.14).

A REDUCE, BROADCAST or SHIFT command is illegal when any of the following
holds.

* PU_MASK is zero or names a PU at or above ``num_pu``.
* DATAFLOW or POLICY is nonzero.
* ROWS is 0, or an address has a nonzero bit above bit 31.
* A byte that the command reads or writes lies at or above 2^32, so no
  address walk of a collective wraps. The last source byte is
  ``SRC_ADDR + (ROWS - 1) x SRC_STRIDE + w - 1`` and the last destination
  byte ``DST_ADDR + (ROWS - 1) x DST_STRIDE + v - 1``, where ``w`` is
  ``8 x COLS`` for REDUCE and ROW_BYTES otherwise, ``v`` is ``COLS x osize``
  for REDUCE and ROW_BYTES otherwise, and SHIFT adds ``(STEPS - 1) x
  DST_STEP`` to the destination.
* DST_ADDR, DST_STRIDE or, for SHIFT, DST_STEP is not a multiple of 64.
* For REDUCE, COLS is 0, ROOT is not a PU of PU_MASK, DTYPE is above 1 or
  OUT_FMT is above 4.
* For REDUCE, SRC_ADDR or SRC_STRIDE is not a multiple of 256.
* For REDUCE with ROWS above 1, SRC_STRIDE is below ``8 x COLS`` or
  DST_STRIDE is below ``COLS x osize``.
* For BROADCAST and SHIFT, SRC_ADDR or SRC_STRIDE is not a multiple of 64,
  or ROW_BYTES is 0 or not a multiple of 8.
* For BROADCAST and SHIFT with ROWS above 1, SRC_STRIDE or DST_STRIDE is
  below ROW_BYTES.
* For BROADCAST, SRC_PU is not a PU of PU_MASK.
* For SHIFT, TOPO is 3, or TOPO is 1 or 2 and PU_MASK does not name every
  PU.
* For SHIFT, STEPS is 0 or not below the number of members of a group (the
  bits of PU_MASK for TOPO 0, the PUs of a mesh row or column for TOPO 1 or
  2). A chain SHIFT with one member, and a column SHIFT on the two-PU
  configurations, are therefore always illegal.
* For SHIFT with STEPS above 1, DST_STEP is below the span of one received
  block, ``(ROWS - 1) x DST_STRIDE + ROW_BYTES``, or
  ``(STEPS - 1) x roundup(ROWS x roundup(ROW_BYTES, 64), 256)`` is above
  65536 bytes, the size of the activation buffer that holds the blocks a
  member passes on in whole 256-byte words.

The rules below apply to ATTENTION once it is built. In this release its
body is not checked. An ATTENTION command is illegal when any of the
following holds.

* PU_MASK is zero or names a PU at or above ``num_pu``, or DATAFLOW or
  POLICY is nonzero.
* HEADS is 0 or above 80, HEAD_DIM is not 128, CTX is 0 or above 32768, or
  OUT_FMT is above 3.
* SCALE is not a positive finite value, or V_SCALE is zero, infinite or a
  NaN.
* OUT_SCALE has any bit set (-0 included) with FP32 or BF16 output, or is
  zero, infinite or a NaN with FP8 or INT8 output.
* LEN_EN is 0 and LEN_ADDR is nonzero.
* An address has a nonzero bit above bit 31, or a byte that the command
  reads (section 9.1.5) or writes lies at or above 2^32.
* Q_ADDR, Y_ADDR, LEN_ADDR, Q_STRIDE or Y_STRIDE is not a multiple of 64, or
  K_ADDR or V_ADDR is not a multiple of 256.
* With HEADS above 1, Q_STRIDE is below 128 or Y_STRIDE is below
  ``128 x osize``.
* For a GQA group (HEADS up to 8), V_PANEL is nonzero.
* For an MQA group (HEADS above 8), K_ADDR is not a multiple of 4096, or
  V_PANEL is not a multiple of 256 or is below ``32 x roundup(CTX, 8)``. The
  K panels then start at panel boundaries, where the column entries of
  section 9.1.7 can write them.

A VECTOR command is illegal when any of the following holds.

* PU_MASK is zero or names a PU at or above ``num_pu``, or DATAFLOW or
  POLICY is nonzero.
* OP is not in the operator table of section 9.2.2, or a field that OP does
  not use is nonzero.
* ROWS or COLS is 0, or ACT is 3.
* An address has a nonzero bit above bit 31, or a byte that the command reads
  or writes, other than a rotary table row, lies at or above 2^32.
* X_ADDR, X2_ADDR, Y_ADDR, P_ADDR, B_ADDR, LEN_ADDR, AUX_ADDR or a stride is
  not a multiple of 64, except Y_ADDR and Y_STRIDE with a nonzero Y_LAYOUT.
* Y_LAYOUT is 3, or Y_LAYOUT is nonzero and OP is not ROTARY or REQUANT,
  ROWS is not 1, COLS is not 128 or OUT_FMT is not 2.
* With Y_LAYOUT 1, ``Y_ADDR mod 4096`` is 32 or more, or Y_STRIDE is nonzero.
* With Y_LAYOUT 2, Y_ADDR is not a multiple of 32, or Y_STRIDE is zero or
  not a multiple of 256.
* With ROWS above 1, a stride is below the bytes of one row of its tensor
  (COLS times the element size, and ``8 x TOPK_K`` for the Y of TOPK).
* For SOFTMAX, RMSNORM, LAYERNORM and TOPK, ``roundup(COLS x isize, 64)`` is
  above 32768, the size of one unit slot, or for SOFTMAX_BLOCK, which also
  keeps the state of the row in the slot, above 32704.
* The sum of ``roundup(4 x COLS, 64)`` for each of P and B (not the rotary
  table) and
  ``roundup(4 x ROWS, 64)`` for each of LEN and the positions, counting those
  the command uses, is above 65536.
* SCALE or OUT_SCALE, where it is used, is zero, infinite or a NaN, or EPS of
  RMSNORM or LAYERNORM is not positive and finite.
* OUT_FMT of REQUANT is not 2 or 3, or OUT_FMT of TOPK is not 0.
* For TOPK, COLS is above 64, or TOPK_K is 0, above 8 or above COLS.
* For ROTARY, HEAD_DIM is 0, odd or above 512, or COLS is not a multiple of
  HEAD_DIM.

A MOE command (section 9.6) is illegal when any of the following holds. In
this release its body is checked by these rules before it completes
UNSUPPORTED.

* PU_MASK is zero or names a PU at or above ``num_pu``, or DATAFLOW or
  POLICY is nonzero.
* TOKENS is 0 or above D, EXPERTS is 0 or above 64, TOPK_K is 0, above 8 or
  above EXPERTS, HIDDEN or FFN is 0 or above 16384, or OUT_FMT is above 3.
* GATE_PU or DST_PU is not a PU of PU_MASK.
* An address has a nonzero bit above bit 31, or a byte that the command
  reads or writes lies at or above 2^32. The last byte of the expert blocks
  is ``W_ADDR + (S - 1) x E_STRIDE + Se - 1``, with ``Se`` and ``Q`` of
  section 9.6.3 and ``S`` equal to ``Q``, or ``2Q`` with REPLICA set and two
  or more PUs.
* G_ADDR, X_ADDR, S_ADDR, Y_ADDR, T_ADDR, G_STRIDE, X_STRIDE or Y_STRIDE is
  not a multiple of 64, or W_ADDR or E_STRIDE is not a multiple of 256.
* With TOKENS above 1, G_STRIDE is below ``4 x EXPERTS``, X_STRIDE below
  HIDDEN or Y_STRIDE below ``HIDDEN x osize``.
* With ``S`` above 1, E_STRIDE is below ``Se``.
* GATE_SCALE, X_SCALE, H_SCALE or D_SCALE is zero, infinite or a NaN, or
  OUT_SCALE is zero, infinite or a NaN with FP8 or INT8 output, or has any
  bit set (-0 included) with FP32 or BF16 output.

6.6 Completion ring
-------------------

The completion ring is CPL_SIZE records of 32 bytes at CPL_BASE. The block
writes record CPL_TAIL and then advances CPL_TAIL modulo CPL_SIZE. A record
is visible to reads on the host port no later than the cycle in which
CPL_TAIL advances past it.

The ring is full when CPL_TAIL + 1 equals CPL_HEAD modulo CPL_SIZE. While it
is full, retirement waits and IRQ_STATUS.CPL_FULL is set in the next cycle. The wait
does not count towards the watchdog. No record is ever overwritten before the
host has moved CPL_HEAD past it.

6.7 Completion record
---------------------

A record is little endian with the fields below.

========== ==============================================================================
Bytes      Field
========== ==============================================================================
0 to 7     TAG
8 to 11    SEQ, sequence number
12         OPCODE
13         [2:0] STATUS (0 OK, 1 FAILED, 2 ABORTED, 3 UNSUPPORTED), [6:3] zero, [7] PHASE
14         ERR_CODE
15         Zero
16 to 17   ERR_PU_MASK, PUs that reported an error (section 10)
18 to 19   Zero
20 to 23   CYCLES from fetch to retire, saturating, informational only
24 to 31   ERR_ADDR, local address of the failing burst whose error sets ERR_CODE, else 0
========== ==============================================================================

PHASE is 1 on the first pass through the ring after ``rst_ni`` and flips
every time CPL_TAIL wraps to 0.

6.8 Error codes
---------------

The error codes used in completion records and in the error log are listed
below.

====== ================================
Code   Meaning
====== ================================
0x00   None
0x01   HBM read SLVERR
0x02   HBM read DECERR
0x03   HBM write SLVERR
0x04   HBM write DECERR
0x05   Uncorrectable ECC error
0x06   Illegal command
0x07   Watchdog
0x08   Critical temperature
0x09   Link poison
0x0A   MSI write error
====== ================================

7 Dispatch, ordering and retire
===============================

7.1 Dispatch and retire
-----------------------

Commands are fetched and decoded one at a time in ring order and dispatched
in ring order. Up to 16 commands are in flight between dispatch and retire. A
GEMM is placed on the PUs of its PU_MASK (section 8.5). Each PU runs the work
items it receives in dispatch order. Commands with disjoint PU sets therefore
run concurrently, and commands that share a PU are ordered on that PU.

A command completes when all its work items have finished and every HBM write
they issued has its B response. Completion records are written strictly in
ring order, so a command that completes early waits for its predecessors.

7.2 Synchronization commands
----------------------------

NOP completes OK at once, in ring order. BARRIER holds dispatch until every
earlier command whose PU set intersects its PU_MASK has completed, and then
completes OK. A BARRIER with a zero PU_MASK covers all PUs. SEMAPHORE ADD
waits like a barrier for the earlier commands on its PU_MASK, then adds VALUE
to SEM[IDX] modulo 2^32 and completes OK. SEMAPHORE WAIT holds dispatch until
SEM[IDX] >= VALUE (unsigned) and then completes OK.

Any command can also carry semaphore fields in its header. With SEM_WAIT_EN
set, its dispatch is held until SEM[SEM_WAIT_IDX] >= SEM_WAIT_VALUE. With
SEM_SIGNAL_EN set, SEM_SIGNAL_AMOUNT is added to SEM[SEM_SIGNAL_IDX] when the
command retires with status OK, and nothing is added for any other status.
Time spent waiting on a semaphore does not count towards the watchdog.

7.3 Ordering rules
------------------

The table gives the outcome wherever two requests can meet on one address or
resource.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Host writes a slot between CMD_HEAD and CMD_TAIL that may be fetched
     - Not allowed. The command fetched is any mix of the old and new 64-byte halves of the slot.
   * - Host rewrites a slot after CMD_HEAD has moved past it
     - Allowed. The command already fetched from it is not affected.
   * - CMD_TAIL write while a fetch is in progress
     - The new tail takes effect for fetch on the next cycle and is never lost.
   * - CMD_TAIL write during an engine reset
     - Kept. It applies after the reset (section 4.3).
   * - A work item reads what an earlier command on the same PU wrote
     - The read returns the written data, because before a PU issues the reads of a work item it waits for the B response of every earlier write of that PU.
   * - Two commands write the same local address of one PU
     - The data of the later command in ring order remains.
   * - Two PUs write the same local address
     - No conflict. The addresses name different bytes (section 3.3).
   * - Commands on disjoint PU sets
     - They run in any order relative to each other. Their records are still written in ring order.
   * - Semaphore add and semaphore wait evaluated in one cycle
     - The wait sees the value before the add. It passes one cycle later at the earliest.
   * - Host write of SEM[i] and a hardware add to SEM[i] in one cycle
     - The add is applied to the value written by the host.
   * - Host read and write of one address in flight together on the host port
     - They take effect in the order in which the port accepts them, and that order is free.
   * - Block writes a completion record that the host reads
     - The record is visible to host reads no later than the cycle in which CPL_TAIL advances past it.
   * - Completion ring full
     - Retirement waits for CPL_HEAD to move. No record is overwritten.
   * - Error in command C
     - Earlier commands retire normally. C retires FAILED and every later fetched command that has not failed before C retires ABORTED (section 10).
   * - An earlier command fails after a later one has failed
     - Each retires FAILED with its own fields and error record, and the error log holds the records in the order of the failures (section 10).
   * - Interrupt causes rise while an MSI is outstanding
     - They are merged into one further MSI (section 11).
   * - Software write of 1 to an IRQ_STATUS bit and a hardware set of the same bit in one cycle
     - The set wins. The bit reads 1 afterwards, so no event is lost.
   * - ERR_POP and a new error record in one cycle while the log holds 16 records
     - The pop is applied first, so the new record is kept and ERR_OVERFLOW does not change.
   * - Engine reset and the COMPLETION coalescing state
     - The engine reset clears the coalescing count and timer. IRQ_STATUS and IRQ_MASK keep their values.
   * - Writes of CMD_BASE, CMD_SIZE, CPL_BASE or CPL_SIZE
     - Software writes them only while STATUS.IDLE is 1. A write at another time leaves the fetch and record addresses unspecified until the block is idle again. CMD_SIZE and CPL_SIZE values outside their legal ranges, and a CMD_TAIL at or above CMD_SIZE, leave fetch unspecified.
   * - A collective is dispatched while an earlier collective still has flits on the links
     - The later collective is committed only after the earlier one has ended on every router (section 9), so flits of two collectives never share a link. Collectives run in ring order.
   * - A collective and a non-collective command on the same PU
     - They run in ring order on that PU, because a collective has a work item on every PU, members or not.
   * - BARRIER or SEMAPHORE ADD after a collective, on any PU_MASK
     - It waits for the collective, whose PU set is every PU.
   * - Commands on PUs that are not members of a running collective
     - They wait behind the collective's forward-only work item in their PU queues, and so do their own reads and writes.
   * - A collective member reads what an earlier command on the same PU wrote
     - The read returns the written data, by the same wait for B responses as for any work item.
   * - A command reads what a collective wrote
     - It reads the written data. The collective completes only after every one of its writes has its B response, and the PU waits for them before the next item's reads.
   * - REDUCE partials added in different orders
     - The order is free. Addition modulo 2^64 gives the same sums whatever the root, member set or direction.
   * - REDUCE output range overlaps the partial range on ROOT
     - The overlapping output bytes are unspecified. No other byte is affected.
   * - BROADCAST destination overlaps the source on SRC_PU without being identical to it
     - The overlapping destination bytes are unspecified. An identical range (same address and stride) is not written.
   * - SHIFT destination blocks overlap the source block on a member
     - The overlapping bytes are unspecified.
   * - A member of a committed collective fails
     - The collective runs to its last flit, the failed member's flits are poisoned, the command completes FAILED and its destination bytes are unspecified (section 9).
   * - Abort or engine reset before a collective is committed
     - The collective is dropped whole. It retires ABORTED (no record after an engine reset), and no PU reads, writes or sends anything for it.
   * - A GEMM with X_GATHER set and any other collective, a subset REDUCE among them
     - The GEMM is a collective, so it is committed only after the earlier collective has ended on every router, and the two run in ring order (section 8.14).
   * - A GEMM with X_GATHER set and a GEMM without it on one PU
     - They run in ring order on that PU, as a collective and a non-collective command do.
   * - Abort after a collective is committed, including the link transfer of a later GEMM
     - The collective runs to its last flit with the cancelled PUs' flits poisoned, and retires ABORTED. No flit of it is left on a link.
   * - Engine reset while collectives are committed
     - The reset completes only after each committed collective has ended on every router, with poisoned flits and no HBM traffic from the cancelled items. The routers are then reset with empty link buffers and full credit counters.
   * - ``rst_ni`` during a collective
     - Every link buffer is emptied and every credit counter filled in the same cycle on every router. The collective is lost with the other in-flight commands.
   * - VECTOR writes Y over its own X rows (Y_ADDR equal to X_ADDR, Y_STRIDE equal to X_STRIDE, output element no wider than the input element)
     - Allowed. Each unit (section 9.2.7) is read whole before any of its results are written, so the result is as if X were read first.
   * - VECTOR Y bytes overlap X, X2, P, B, LEN, the positions, a rotary table row or the states in any other way
     - The overlapping Y bytes are unspecified. No other byte is affected.
   * - SOFTMAX_BLOCK state of a row
     - Read before the row's step and written after it, so consecutive steps on one PU chain their states (section 9.2.5).
   * - Y of a GEMM overlaps its own X rows
     - Allowed when the work item reads X once. Every chunk of X (section 8.9) has then landed before the first Y byte is written, so the result is as if X were read first. A chunked item with more than four output tiles reads X again for each later group of tiles after writing Y, and its whole Y block is then unspecified.
   * - Nonzero body words of ATTENTION
     - Not checked in this release. The command completes UNSUPPORTED whatever its body holds.
   * - ATTENTION reads a KV entry that an earlier command on the same PU wrote, for example the K and V entries of the current decode step
     - The read returns the written entry, by the wait for B responses before a work item's reads. No barrier is needed on one PU.
   * - ATTENTION on several PUs of PU_MASK
     - Each PU reads and writes only its own memory at the same local addresses. The PUs finish in any order and the command completes when every one has finished.
   * - ATTENTION Y bytes overlap Q, K, V or LEN
     - The overlapping Y bytes are unspecified. No other byte is affected.
   * - K and V ranges of one ATTENTION overlap each other
     - Allowed. Both are only read.
   * - A KV entry written by VECTOR with Y_LAYOUT 1 or 2 and a neighbouring entry in the same 64-byte beat
     - The write strobes only the entry's bytes, so the neighbour keeps its value, whatever the order of the two writes.
   * - ATTENTION followed by a GEMM or VECTOR on the same PU that changes the shape or the dataflow
     - They run in ring order on the PU, and the result of each is as if it ran alone.
   * - A GEMM with IS-S, OS-ST or IS-ST and any other collective
     - The GEMM is a collective (section 8.13), so it is committed only after the earlier collective has ended on every router, and the two run in ring order.
   * - IS-S partials added in different orders, or on different members and masks
     - The order is free. The 64-bit sums are exact, so Y is the same in every bit for every policy and PU_MASK (section 8.10).
   * - Y of a partitioned GEMM lies exactly on its residual on the root (same address and stride, element size equal to ``rsize``)
     - Allowed. Every residual element of a tile is read before any Y byte of that tile is written (section 8.11).
   * - Y of a partitioned GEMM overlaps its X slice, W shard, scales or residual on the root in any other way
     - The overlapping Y bytes are unspecified. No other byte is affected.
   * - MOE expert outputs arriving from different PUs
     - The destination adds them in ascending rank order per token (section 9.6.5), so Y does not depend on placement, replicas or throttling.
   * - MOE staging rows, T rows or Y overlapping each other or an operand of the command
     - The overlapping bytes are unspecified. No other byte is affected.
   * - MOE and a VECTOR TOPK or GEMM that writes its logits or tokens earlier in ring order
     - MOE reads the written data. Each of its work items runs after the earlier items of its PU and waits for their B responses (this section).
   * - A sensor reading in cycle ``t`` and a threshold write whose access phase is in cycle ``a``
     - The reading meets the written values when ``a <= t - 1``. The held code meets them from cycle ``a + 4`` in every case (section 14.2).
   * - Write of THERM_DUTY while a PU is throttled
     - The new duty applies from cycle ``a + 3`` after the access phase ``a``, within the current window (section 14.3).
   * - Cancel by an abort or an engine reset and the critical flag in one cycle
     - The item is cancelled and does not fail for temperature (section 14.4).
   * - Critical flag and an HBM or ECC error of one work item in one cycle
     - The HBM or ECC error sets the code (section 14.4).
   * - CTRL.CLEAR_ERROR while a critical flag is set
     - The halt is left. A work item that reaches the critical PU fails with code 0x08 and halts the ring again.
   * - CTRL.CLEAR_ERROR while a failed command has an unfinished work item, and its watchdog expiry after the write
     - Commands fetched after the write wait at dispatch until the item has finished or been stopped. The expiry cancels only the items of the failed command, pushes no second record and does not halt (section 10).
   * - Dispatch to a throttled or critical PU
     - Dispatch is never held. The item runs at the PU's duty, or fails at its start on a critical PU.

8 GEMM
======

8.1 Operation
-------------

GEMM computes ``Y[m, n] = out(scale(acc[m, n]))`` with
``acc[m, n] = sum over k of X[m, k] * W[k, n]`` for ``m < M``, ``n < N`` and
``k < K``. X and W have the same DTYPE.

8.2 Number formats
------------------

INT8 is two's complement. FP8 E4M3 is the variant without infinities (bias
7, largest magnitude 448, codes 0x7F and 0xFF are NaN). In GEMM inputs a NaN
code is read as zero, and so is negative zero.

The accumulator holds the exact sum as a two's complement integer in units of
its LSB, which is 1 for INT8 and 2^-18 for FP8. Every E4M3 product is a whole
number of 2^-18. The accumulator is 52 bits wide in the PE and is
sign-extended to a 64-bit lane when it leaves the array. Partial sums of
several K tiles or activation chunks (sections 8.8 and 8.9) are added as
64-bit lanes in two's complement.

Every partial sum and every final sum of a legal command is exact. Its
magnitude is at most ``K x 448 x 448 x 2^18`` units for FP8, which is
862,017,116,176,384 (below 2^50) at K = 16384, and at most ``K x 2^14``
units for INT8, which is 2^28. The 52-bit PE register is the narrowest
place. It would first wrap for FP8 after 42,800 products of magnitude
``448 x 448`` and one sign, because ``2^51 / (448 x 448 x 2^18)`` is
42,799.1, and a 64-bit lane only beyond 2^63. The legal K of 16384 (section
6.5) is therefore the exactness limit, and no shape, dataflow, chunking or
order of the additions changes a sum.

FP32 is IEEE 754 binary32. Every FP32 operation rounds to nearest with ties to
even, and subnormal inputs and results are kept (no flush to zero). A NaN
result is 0x7FC00000.

8.3 Epilogue
------------

Each output element is formed by the steps below, in this order.

1. ``f0 = FP32(acc x LSB)``, rounded to nearest even from the exact 64-bit lane
   value.
2. ``f1 = f0 x X_SCALE`` with one rounding.
3. With RESIDUAL_EN, ``y = fma(f1, WS[n], r[m, n])`` with one rounding, where
   the residual element ``r`` is FP32 or BF16 widened exactly. Without it,
   ``y = f1 x WS[n]`` with one rounding. ``WS[n]`` is the FP32 value at
   ``WS_ADDR + 4n``.
4. The output conversion of the table below.

=========== =====================================================================================
OUT_FMT     Result
=========== =====================================================================================
FP32        ``y``
BF16        ``y`` rounded to nearest even to BF16, which can overflow to infinity. NaN gives 0x7FC0.
FP8 E4M3    ``q = y x OUT_SCALE`` with one rounding, then rounded to nearest even among E4M3
            values. A magnitude above 448 after rounding, or an infinity, gives 0x7E or 0xFE. NaN
            gives 0x7F. A result that rounds to zero keeps its sign (0x80 for negative zero).
INT8        ``q = y x OUT_SCALE`` with one rounding, then rounded to the nearest integer with ties
            to even and saturated to -128 and 127, infinities included. NaN gives 0.
=========== =====================================================================================

8.4 Memory layouts
------------------

X and Y are row-major. ``X[m, k]`` is at ``X_ADDR + m x X_STRIDE + k`` and
``Y[m, n]`` is at ``Y_ADDR + m x Y_STRIDE + n x size(OUT_FMT)``. The residual
``r[m, n]`` is at ``R_ADDR + m x R_STRIDE + n x rsize`` with ``rsize`` 2 for
BF16 and 4 for FP32. X_STRIDE must be at least K (``Ks`` with X_GATHER,
section 8.14), Y_STRIDE at least
``N x size(OUT_FMT)`` and R_STRIDE at least ``N x rsize``. Only the bytes of
``Y[m, n]`` for ``m < M`` and ``n < N`` are written, and no other byte in HBM
is written.

W is stored in panels of D bytes width. The stored tensor is laid out for one
dataflow, and the dataflow of the command must match it (section 8.6). The
three layouts are given below. The gathered OS layout is used with X_GATHER
only (section 8.14).

====== ====================== =================== ================================================================
Layout Panels                 Panel size (bytes)  Byte at ``W_ADDR + panel offset + i x D + j`` holds
====== ====================== =================== ================================================================
OS     ``ceil(N/D)``          ``Kp x D``          ``W[i, p x D + j]`` in panel ``p``, row ``i``
IS     ``ceil(K/D)``          ``Np x D``          ``W[q x D + j, i]`` in panel ``q``, column ``i``
OS-G   ``ceil(N/D)``          ``K x D``           ``W[s(c, a) x Ks + b, p x D + j]`` in panel ``p``, row ``i``, with
                                                  ``a = i / Ks`` and ``b = i mod Ks`` (section 8.14)
====== ====================== =================== ================================================================

``Kp`` is K rounded up to a multiple of 8, and ``Np`` is N rounded up to a
multiple of 8. Panel ``p`` of the OS layout starts at ``p x Kp x D`` and panel
``q`` of the IS layout at ``q x Np x D``. Padding bytes (``k >= K`` or
``n >= N``) can hold any value and do not affect the result. The layout does
not depend on M, so one stored weight tensor serves every batch size. For
D = 32 a panel row or column is 32 bytes, and eight of them form one 256-byte
burst.

8.5 Placement and partitioning
------------------------------

POLICY selects how the GEMM is split over the ``P`` PUs of PU_MASK, as
follows.

============ ==================================================================================
POLICY       Placement
============ ==================================================================================
0 (auto)     The policy given by the selection table below
1 (single)   PU_MASK must have exactly one bit set, the whole GEMM runs on that PU
2 (OS-S)     N is split into P equal shards of ``Ns = N/P`` over the P PUs of PU_MASK
3 (IS-S)     K is split over the P PUs, and the partial sums are added on the ring and
             written by ROOT (section 8.11)
4 (OS-ST)    N is split over the mesh columns and K over the mesh rows of PU_MASK, with a
             row broadcast of X and a reduce along each column (section 8.12)
5 (IS-ST)    K is split over the mesh columns and N over the mesh rows of PU_MASK, with a
             column broadcast of X and a reduce along each row (section 8.12)
============ ==================================================================================

With POLICY 0 the distributor takes the policy of the first row below whose
condition the command meets. The table depends only on the opcode, the
shape, X_GATHER, ROOT and PU_MASK, never on the state of the block, so
software knows which policy a command will get and lays out its operands for
it. ``nr`` and ``nc`` are the numbers of mesh rows and columns of the grid of
PU_MASK (section 8.12).

===== =========================================================================== ===========
Row   Condition                                                                   Policy
===== =========================================================================== ===========
1     ``P = 1``                                                                   single
2     X_GATHER is set                                                             OS-S
3     N is a multiple of ``P`` and ``M x roundup(K, 64) <= 65536``                OS-S
4     ROOT is a PU of PU_MASK and ``K >= P x max(D, 8M)``                         IS-S
5     PU_MASK is a grid, ``N >= nc``, ``K >= nr`` and ``(N >= K) = (nc >= nr)``   OS-ST
6     PU_MASK is a grid, ``K >= nc``, ``N >= nr`` and ``(N >= K) != (nc >= nr)``  IS-ST
7     ROOT is a PU of PU_MASK and ``K >= P``                                      IS-S
===== =========================================================================== ===========

A command with POLICY 0 and more than one PU that meets no row is illegal
(section 6.5). Row 3 keeps on OS-S every GEMM that OS-S takes, and leaves
to IS-S the GEMMs whose X does not fit one PU, which OS-S would read whole on
every PU. Row 4 takes
IS-S where each PU holds at least D rows of W and at least ``8M``, so that
its partials (8 bytes per row of X and column of W, sent at 128 bytes per
cycle) take no longer than its weights (``Ki`` bytes per column, streamed at
128 bytes per cycle).

Rows 5 and 6 split the longer of N and K over the longer side of the grid,
N over the mesh columns with OS-ST and over the mesh rows with IS-ST, so
only this orientation decides between them. A shape that fits the other
policy also fits the policy of the orientation, because the longer of N and
K then meets the longer side. The table therefore needs no row that falls
back from one to the other. For most shapes that fit both, the orientation
also gives the lower bound of section 12.5, and the other policy is faster
only on some shapes through the rounding of the shards to whole tiles.

The policies give the same Y values for every PU_MASK (section 8.10), but
the policy decides where the operands must lie and which PUs write Y, and a
small change of shape can move the command between rows. For example N of 4096 on 16 PUs
takes OS-S, with Y spread over the 16 PUs, and N of 4100 takes IS-S, with the
whole Y on ROOT. Software therefore evaluates the table for each command
before it lays out the operands.

In this release a command with POLICY 0 takes the policy of the table, and
one that gets IS-S, OS-ST or IS-ST completes UNSUPPORTED as section 8.13
describes.

With OS-S, the i-th PU of PU_MASK in ascending index order computes columns
``i x Ns`` to ``(i+1) x Ns - 1``. Every PU finds its own operands at the same
local addresses in its own memory. These are the full X (replicated in every
PU), its own shard of W laid out as a tensor of K x Ns, its Ns weight scales
and its M x Ns residual block. It writes its M x Ns block of Y at Y_ADDR.
With X_GATHER set, every PU holds only its own slice of X and the slices are
gathered over the links (section 8.14).

8.6 Dataflow and shape
----------------------

The array runs in one of three logical shapes with R rows and ``C = D x D / R``
columns. R is D/4 when M <= D/4, D/2 when M <= D/2, and D otherwise. The
shape depends only on M.

DATAFLOW 1 selects OS and DATAFLOW 2 selects IS. DATAFLOW 0 (auto) applies
the rule below to the shard (K, Ns) of the PU and never to M. Software lays W
out for the dataflow that the rule gives, or for the one it forces.

============================================================= ==========
Condition on the shard, first match                           Dataflow
============================================================= ==========
``K > 4D``                                                    OS
``2K >= 3Ns``                                                 OS
``2Ns >= 3K``                                                 IS
``ceil(ceil(Ns/D)/4) x Kp <= ceil(ceil(K/D)/4) x Np``          OS
Any other shard                                               IS
============================================================= ==========

An IS work item with K <= C holds its activations in the array for the
whole item. With K > C it runs over several K tiles and adds their partial
sums in the accumulator buffer (section 8.8). IS across K tiles is never
faster than OS and in the 16x64 and 32x32 shapes is slower by up to the
step spacing of section 8.8, so the first row of the rule keeps every shard
with K above 4D, which needs K tiles in every shape, in OS. Automatic IS
with K > C therefore occurs only for K from C + 1 to 4D at M above D/4, and
any other IS item with K > C comes from DATAFLOW 2. An example is M = 32,
K = 256, N = 4096 on one PU, which the rule gives OS with a bound of 33,672
cycles (section 12), against 131,976 cycles when forced to IS.

The weights stream in 256-byte bursts, each holding ``256/D`` rows of one
panel (section 8.4). When D is below 32, a GEMM therefore completes
UNSUPPORTED unless its panel length in rows (``Kp`` for OS, ``Np`` for IS) is
a multiple of ``256/D``. For D = 32 this holds for every K and N.

Weight scales and residual are loaded at the start of a work item into the
accumulator buffer. A GEMM completes UNSUPPORTED unless

``4 x Ns + (RESIDUAL_EN ? M x roundup(Ns x rsize, 64) : 0) <= 32768`` bytes.

Activations with ``M x roundup(K, 64) <= 65536`` bytes are loaded whole at
the start of the work item. Larger activations are loaded in chunks (section
8.9), which has a limit of its own.

Sections 8.8 and 8.9 are final, and the reference model follows them. The
RTL of this release builds section 8.8 and applies the first row of the rule
above. It does not build section 8.9, so a GEMM with
``M x roundup(K, 64) > 65536`` completes UNSUPPORTED with error code 0 after
its legality check. So does an IS GEMM with K > C in a shape whose output
tile is not a whole number of weight bursts (``C x D < 256``), which occurs
only for D below 32.

8.7 Fetch once
--------------

Every weight byte of a work item, padding included, is read exactly once. So
is every byte of the X rows, the scales and the residual rows, each rounded to
whole 64-byte beats. This holds across K tiles and chunks, with one
exception. A chunked work item with more than four output tiles reads X once
for every group of four output tiles (section 8.9), and every chunk once per
group. Its weights, scales and residual are still read once, because every
weight burst belongs to exactly one chunk, one output tile and one K tile.
With X_GATHER set, a member reads the bytes of its own slice of X exactly
once and no other byte of X, and receives the slice of every other member
exactly once over the links.

8.8 Input-stationary across K tiles
-----------------------------------

An IS work item with K > C splits K into ``Kt = ceil(K / C)`` K tiles. K
tile ``j`` holds columns ``jC`` to ``min(K, (j+1)C) - 1`` of X, which are
panels ``jG`` to ``jG + G - 1`` of the IS layout with ``G = C / D``. The last
K tile holds only the panels that exist. The output tiles are those of the
case K <= C. Tile ``t`` holds columns ``tC`` to ``min(Np, (t+1)C) - 1``, so
its width is ``w = min(C, Np - tC)``.

A pass is the steps of one output tile with one K tile stationary in the
array. Each step takes the weights of one column ``n`` from the panels of the
K tile and produces the R partial sums of that column, one per logical row.
The swap of the stationary registers rides on the first step of a pass and
takes no cycle of its own. Padding columns (``n >= Ns``) are streamed but
not stepped, so a pass issues ``min(C, Ns - tC)`` steps, while the cycle
model (section 12) charges the padded width. Without chunks the item runs its output tiles in order and, within each, its
K tiles in order. Section 8.9 gives the order with chunks. The activations of
the next pass are read from the activation buffer into the shadow registers
while the current pass runs.

The partial sums of output tile ``t`` stay in one of the four 8 KB result
slots of the accumulator buffer for all its passes. The first pass writes
each partial as a sign-extended 64-bit lane. Every later pass reads the lane,
adds its own partial with a 64-bit adder and writes the sum back. After the
last pass the epilogue of section 8.3 reads the lanes and frees the slot, so
the epilogue of tile ``t`` overlaps the passes of tile ``t + 1``. Lanes of
masked rows (``m >= M``) are neither read nor written.

Each step moves 16 bytes per logical row through the accumulator buffer, the
read of the old lane and the write of the new one. The first pass only
writes, and the epilogue reads each lane once more, so the average is also
16 bytes per row and step. The table compares this traffic with the 256 bytes
per cycle of the buffer.

======= ==== ===== =================== ========= =================== ===================
Shape   R    C     Partials per step   ``S_K``   Partials per cycle  Weights per cycle
======= ==== ===== =================== ========= =================== ===================
8x128   8    128   128 B               1         128 B               128 B
16x64   16   64    256 B               2         128 B               32 B
32x32   32   32    512 B               4         128 B               8 B
======= ==== ===== =================== ========= =================== ===================

The 8x128 shape sustains one step per cycle, the rate of the weight stream.
At one step per cycle the 16x64 shape would take the whole buffer and the
32x32 shape twice its rate, with no room left for the epilogue, weight scale
and residual reads of the previous tile. The sequencer therefore issues the
steps of an IS item with K > C at most one every ``S_K = max(1, R / 8)``
cycles. The partials then take at most 128 bytes per cycle in every shape,
and the other half of the buffer rate is left to the epilogue. The spacing
depends on the shape alone, not on M.

The cycle model charges every pass at least 4D cycles (128 for D = 32),
whatever its width (section 12). In that time the previous swap clears the
shadow registers (2D cycles), the next K tile is loaded into them (D
cycles), and the epilogue of the previous tile reads its 8 KB of lanes, C
weight scales and M x C residual elements within the half of the buffer rate
that the partials leave. A full pass takes 4D cycles in every shape at
D = 32. The result slots are not reused before the fourth tile after their
own, so an epilogue that runs longer than one pass delays only the last
tile, which the ``Ttail`` term of section 12 covers.

The dataflow rule of section 8.6 does not depend on M, so a shard stored for
IS with K > C runs at one half (16x64) or one quarter (32x32) of the 8x128
step rate. Software that runs such a shard mostly at M above D/4 can store
its weights in the OS layout and set DATAFLOW to 1.

8.9 Chunked activation loads
----------------------------

When ``M x roundup(K, 64) > 65536``, the work item loads X in
``Nc = ceil(K / Kx)`` chunks of ``Kx = 128 x floor(256 / M)`` columns, the
last holding the rest. Chunk ``c`` holds columns ``c Kx`` to
``min(K, (c+1) Kx) - 1`` of every row ``m < M``, read as whole 64-byte beats
from ``X_ADDR + m x X_STRIDE + c x Kx``. The activation buffer serves as two
halves of 32 KB, and the chunk loads land in the halves in turn, the first in
half 0, so each load overlaps the steps on the chunk before it. Kx is a multiple of 128,
so a chunk boundary is also a boundary of K tiles in every shape, and M of 4
or less never needs chunks. The table gives Kx and Nc at K = 16384 for some
values of M.

====== ======= ====================
M      Kx      Nc at K = 16384
====== ======= ====================
5      6528    3
8      4096    4
16     2048    8
32     1024    16
====== ======= ====================

The output tiles are taken in groups of at most four, ``Ng = ceil(Nt / 4)``
groups, because the partial sums of every tile of a group stay in the
accumulator buffer, one result slot per tile, until the group's last chunk.
Groups form the outer loop and chunks the next. Within chunk ``c`` the item
runs the output tiles of the group in order, and each tile runs the K steps
of the chunk (OS) or the passes of the chunk's K tiles (IS). The epilogue of
a tile runs after its work on the last chunk. An OS tile sums the K steps of
its chunk in the PEs, and its drain adds the result to the lanes of its
slot. The drain writes the lanes in chunk 0 and reads, adds and writes them
in later chunks. An IS pass adds its partials as in section 8.8.

X is read once per group, so ``Ng x Nc`` chunk loads are made in all, and the
halves and the rules below run over them as one sequence, in which chunk
``c`` of the rules means the c-th load. A
chunked item with at most four output tiles (Ns up to 512 in 8x128, 256 in
16x64 and 128 in 32x32 at D = 32) reads X once. The weights need no second
read, because each group streams only the panels of its own tiles. A chunked
item needs K above 2048, so the dataflow rule of section 8.6 always gives it
OS, and only DATAFLOW 2 runs a chunked IS item.

The reads of the chunks follow the three rules below, which apply the hold
rule of the DMA (Microarchitecture, section 7.1) to each chunk.

1. Chunk 0, the weight scales and the residual are the first reads of the
   work item. Chunk 1 can follow them at once, because its half is free. The
   chunks of later groups continue the sequence, so the chunk that follows
   the last chunk of a group is chunk 0 of the next.
2. Chunk ``c + 1``, for ``c >= 1``, is issued only after the array has taken
   its last operand from chunk ``c - 1``, which frees its half. For OS that is
   the last step on chunk ``c - 1``, for IS its last stationary load.
3. The weight stream is cut into segments, segment ``c`` holding the weights
   of the steps on chunk ``c``. Once every read of chunks 0 to ``c`` has
   landed, the weight scales and the residual counting with chunk 0, the
   bursts of segment ``c`` are issued without limit. Before that,
   a burst of segment ``c`` is issued only while it and every earlier weight
   burst that the array has not yet taken fit in the 64 rows of the weight
   FIFO.

The array waits for a chunk only after it has taken every weight of the
earlier segments. By rule 3 every weight burst then outstanding has a FIFO
row of its own, so no weight beat holds RREADY low and every read of the
chunk lands. Rule 2 keeps a chunk from overwriting activations that a step or
a stationary load still needs.

An error, an abort or an engine reset stops a chunked or K-tiled item at the
next burst boundary like any other item (section 10). Its outstanding reads,
chunk reads among them, are accepted and their data discarded, and the
partial sums in the accumulator buffer are dropped with the item. The next
work item finds both halves of the activation buffer and every result slot
free. The
schedule writes no Y byte before the epilogue of the first output tile, which
runs in the last chunk and after the tile's last K tile, but the Y block of a
FAILED or ABORTED command stays unspecified as section 10 states. An
uncorrectable ECC error in a lane that an accumulation reads fails the item
with code 0x05 and address 0, as in any buffer read.

8.10 Uneven splits
------------------

IS-S, OS-ST and IS-ST split a length ``L`` (K or N) into ``n`` parts, with
``n <= L``. Part ``i`` (0 to ``n - 1``) holds the ``Li`` consecutive indices
from ``oi``, where

``Li = floor(L / n) + (i < L mod n ? 1 : 0)`` and
``oi = i x floor(L / n) + min(i, L mod n)``.

The first ``L mod n`` parts are one index longer than the others. Every part
is a tensor of its own at the local addresses of the command in the memory
of its PU, so the split needs no alignment, and a part whose length is not a
multiple of D or 8 is padded as section 8.4 pads any tensor. The table gives
the parts for some masks of the examples.

======== ====== ================================ ====================================
Length   ``n``  Part lengths                     Offsets
======== ====== ================================ ====================================
4096     3      1366, 1365, 1365                 0, 1366, 2731
4096     5      820, 819, 819, 819, 819          0, 820, 1639, 2458, 3277
4096     7      586, then six of 585             0, 586, 1171, ...
4096     13     316, then twelve of 315          0, 316, 631, ...
======== ====== ================================ ====================================

OS-S keeps its equal split. Under every policy, each output element is
``out(scale(acc))`` with ``acc`` the exact sum of section 8.1, because each
PU adds an exact 64-bit partial over its own K indices and the partials of
all PUs are added exactly, in any order, as 64-bit lanes (section 8.2). The
magnitude of ``acc`` and of every partial is below 2^50, so no lane wraps.
The epilogue of section 8.3 runs once per element, on the PU that writes it.
Y is therefore the same in every bit for every policy, PU_MASK, shape and
dataflow.

8.11 IS-S
---------

IS-S splits K into ``P`` parts (section 8.10). The ``i``-th PU of PU_MASK in
ascending index order holds part ``i``, with ``Ki`` columns of X and rows of
W from ``oi``. Each member computes the partial sums of the whole M x N
output over its own part of K, and the partials are added on the ring and
written by ROOT. The table gives what each PU holds at the local addresses of
the command.

=============== ===============================================================================
PU              Operands at the addresses of the command
=============== ===============================================================================
Every member    Its slice of X, ``X[m, oi + k]`` at ``X_ADDR + m x X_STRIDE + k`` for ``k < Ki``,
                and its shard of W as a ``Ki x N`` tensor in the layout of section 8.4
ROOT            In addition, the N weight scales at WS_ADDR and the ``M x N`` residual at
                R_ADDR. It writes the whole ``M x N`` Y block at Y_ADDR
Non-member      Nothing. Its router forwards the partials
=============== ===============================================================================

X_STRIDE must be at least ``K0``, the longest part (section 6.5). With
DATAFLOW 0 every member of IS-S, OS-ST and IS-ST runs OS, whatever the rule
of section 8.6 gives for its shard, because a shard of a split K is short
and an IS shard would then need K tiles for any K above C. DATAFLOW 2 runs
every member IS under the limits of section 8.6. Software stores each shard
in the layout of the dataflow that its member runs.

A member runs its shard as a GEMM work item without the epilogue. It keeps
the partials of each output tile as sign-extended 64-bit lanes in a result
slot of its accumulator buffer. The partials then travel on the closed ring
in both directions at once, as the partials of a REDUCE do (section 9.3), and
each router adds its own partial to the incoming flit. A chunk of a row is 32
output columns, ``32j`` to ``min(N, 32j + 32) - 1``. Chunks with ``j`` even
travel downstream to ROOT and chunks with ``j`` odd upstream. Each direction
is one stream that carries its chunks in the order of output tiles, then
rows ``m < M``, then chunks, with 8 lanes per flit and a partial last flit
per chunk whose lane mask names its lanes. A member reads its partials from
its accumulator buffer at up to one flit per direction per cycle, 128 bytes,
and frees a result slot once both streams have taken its last flit. A slot
is read only after the last pass or chunk of its tile has written it. ROOT
adds its own partial to each incoming flit and applies steps 1 to 4 of
section 8.3 to the 16 sums of a cycle. Only ROOT writes, and only the bytes
of ``Y[m, n]``. Masked rows and columns (``m >= M``, ``n >= N``) are never
sent.

ROOT reads the weight scales and the residual of each output tile with
reserved reads while the previous tile is reduced, so it never holds more
than two tiles of them, and it keeps the scales of the current tile in a
register. In the reduction its accumulator buffer then carries its own
partials (128 bytes per cycle) and the residual (up to 64 bytes per cycle),
and the bound of section 12.5 charges the buffer time of ROOT
(Microarchitecture, section 7.4.2). Because every residual element of a tile
is read before any Y byte of that tile is written, Y may lie exactly on the
residual (same address and stride and an element size equal to ``rsize``).

A GEMM with IS-S completes UNSUPPORTED when a member's shard fails the
activation limit of section 8.6 (with ``Ns = N`` and ``K = Ki``, chunked
where the build loads activations in chunks), or the dataflow and burst
limits of that section. ROOT has no limit of its own, because it loads its
scales and residual per tile.

8.12 OS-ST and IS-ST
--------------------

The spatiotemporal policies place PU_MASK on the 4x4 mesh. The grid of
PU_MASK is the set of mesh rows and the set of mesh columns that hold a PU of
PU_MASK, with ``nr`` rows and ``nc`` columns. PU_MASK is a grid when it holds
every PU of those rows and columns, that is ``P = nr x nc``. A member has row
rank ``a`` (its mesh row among the rows of the grid, in increasing order) and
column rank ``b``, and ``(a, b)`` names it. For example PU_MASK 0x0033 is a
grid of 2 x 2 and 0x0007 one of 1 x 3, while 0x0421 (PUs 0, 5 and 10) and
every mask of 5, 7 or 13 PUs are not grids. The two policies are given below.

================== ====================================== ======================================
Item               OS-ST                                  IS-ST
================== ====================================== ======================================
N split            over ``nc`` parts, part ``b``          over ``nr`` parts, part ``a``
K split            over ``nr`` parts, part ``a``          over ``nc`` parts, part ``b``
Shard of ``(a,b)`` ``Ka x Nb``, rows ``oa``, cols ``ob``  ``Kb x Na``, rows ``ob``, cols ``oa``
Head               ``(a, 0)``, holds X slice ``a``        ``(0, b)``, holds X slice ``b``
Broadcast          E along the mesh row of ``a``          S along the mesh column of ``b``
Reduce             N along the mesh column of ``b``       W along the mesh row of ``a``
Root               ``(0, b)``, writes columns ``ob`` to   ``(a, 0)``, writes columns ``oa`` to
                   ``ob + Nb - 1`` of Y                   ``oa + Na - 1`` of Y
================== ====================================== ======================================

X slice ``s`` is ``X[m, os + k]`` for the ``Ks`` columns of K part ``s``.
Only its head holds it, at ``X_ADDR + m x X_STRIDE + k``, and X_STRIDE must
be at least the longest slice (section 6.5). Every member holds its shard of
W in the layout of section 8.4 for its dataflow, which is OS with DATAFLOW 0
as in section 8.11. Each root holds the weight scales and the residual
of its own columns, at WS_ADDR and R_ADDR as a GEMM of N equal to its part
would, and writes its block at Y_ADDR, column ``oj + n`` of Y at
``Y_ADDR + m x Y_STRIDE + n x size(OUT_FMT)``. Other members hold no scales or
residual and write nothing.

A head reads its X slice with reserved reads and sends it, one 64-byte beat
of a row per flit, along its mesh row (OS-ST) or column (IS-ST) away from
rank 0. Every other member of that line keeps the flits in its activation
buffer as its own X and passes them on. A member starts its first step once
its whole slice is in its activation buffer. Members run their shards as
GEMM work items without the epilogue and keep their partials in the result
slots as an IS-S member does. The partials of a reduce line flow towards the
root, in the order of output tiles, then rows ``m < M``, then groups of 8
columns, one flit each. The member at the far end sources its flits, each
member on the way adds its own partial, and the root adds its own and applies
steps 1 to 4 of section 8.3 to the 8 sums of a flit. A member reads its
partials at one flit per cycle. Non-members on a broadcast or reduce line
forward. With ``nc = 1`` there is no broadcast in OS-ST and with ``nr = 1``
there is no reduce, the root then being the member itself, and IS-ST is the
same with rows and columns exchanged. A broadcast and a reduce of one policy
never share a link direction, because one runs along rows and the other along
columns.

A GEMM with OS-ST or IS-ST completes UNSUPPORTED when a member's shard fails
the activation, dataflow or burst limits of section 8.6. A root loads its
scales and residual per tile as the IS-S ROOT does, and members that are not
roots load none.

8.13 Partitioned GEMM as a collective
-------------------------------------

A GEMM whose policy, given or selected, is IS-S, OS-ST or IS-ST over two or
more PUs is a collective, and every rule of section 9 for collectives applies
to it. It therefore holds every PU and every link from its commit until its
last router has ended, so two partitioned GEMMs on disjoint PU sets run one
after the other, and a later command on a PU outside PU_MASK waits behind the
forward-only item. Partitioning speeds up one operator and never runs two
operators side by side. It is committed to every PU in one cycle, non-members get a
forward-only item, its PU set is every PU, and it runs in ring order with
every other collective. A member's item finishes when its steps, its own
streams and, on a root, its writes have ended. Within one command the
broadcast (section 8.12) and the reduce use separate streams, and a router
carries both.

A member poisons the flits it forms in the cases below. A flit that a member
only forwards keeps its poison bit.

* Its item fails or is cancelled (an HBM or ECC error, the watchdog, a
  critical temperature, an abort or an engine reset). Every partial flit it
  sends or adds to from then on is poisoned, and a head sends every X flit
  that has not yet left poisoned.
* It receives a poisoned X flit. It fails with link poison (0x09), and every
  partial flit it sends or adds to is poisoned.
* It receives a poisoned partial flit. The sum it passes on is poisoned.

A root writes no byte of a poisoned sum and reports link poison. The command
completes FAILED or ABORTED, ERR_CODE, ERR_PU_MASK, ERR_ADDR and the error
record follow the rule of section 9, and every Y block of the command is
unspecified (section 10). No byte outside the Y blocks is written.

Each member's item counts for the counters of section 5.2 as a GEMM item on
its shard (its steps, weight stalls and result stalls, a step that waits for
a result slot still held by the link counting as a result stall), a member
that waits for its X slice counts neither, its bytes read are
those of its own slice, shard, scales and residual, and the flits on the
links are not counted. Every weight byte of a shard, every byte of an X
slice at its head and every scale and residual byte at a root is read
exactly once, as section 8.7 requires, and a member that is not a head reads
no byte of X.

Every work item of these policies is pinned, because its operands are in the
memory of its PU (section 14.5). Sections 8.10 to 8.13 are final, and the
reference model follows them, but the RTL of this release does not build
them. Until it does, a legal GEMM whose policy is IS-S, OS-ST or IS-ST over
two or more PUs completes UNSUPPORTED with error code 0 after its legality
check, before it is committed.

8.14 Activation all-gather
--------------------------

With X_GATHER set, an OS-S GEMM reads X in slices. Each member reads only its
own slice of X from its HBM, and the other slices reach it over the links
while its weights stream. The command is then a collective in the sense of
section 9, and every rule given there for collectives applies to it.

K is split into ``P`` slices of ``Ks = K / P`` columns, where ``P`` is the
number of PUs in PU_MASK. The ``i``-th PU of PU_MASK in ascending index
order, the one that computes shard ``i`` of N (section 8.5), owns slice
``i``, the bytes ``X[m, i x Ks + k]`` for ``m < M`` and ``k < Ks``. Every
member holds its slice at the same local address, byte ``k`` of row ``m`` at
``X_ADDR + m x X_STRIDE + k``, which is where an OS-S GEMM with ``Ns = Ks``
leaves its Y block. X_STRIDE must be at least ``Ks``. A member reads no other
byte of X.

The slices move as a SHIFT of section 9.5 with TOPO 0, DIR 1 and ``STEPS =
P - 1`` over the members of PU_MASK, with ROWS = M and ROW_BYTES = Ks. The
member of chain rank ``c`` (the ``c``-th member in increasing chain position,
section 9) receives in step ``j`` the slice of the member of chain rank
``(c + j) mod P``. Its slot ``j`` (0 to ``P - 1``, slot 0 being its own
slice) therefore holds slice ``s(c, j)``, the ascending-index number of the
member of chain rank ``(c + j) mod P``. The received slices are kept in the
activation buffer and are never written to HBM. A member passes each
received slice on as it arrives, in groups of four flits (64-byte flits, one
256-byte buffer word).

The weight shard of a member is stored in the gathered OS layout of section
8.4, in which the K rows of every panel are ordered by slot, so that the
weight stream starts with the rows that meet the member's own slice and then
follows the slices in arrival order. The array takes the K steps in that
order, and the result is the same exact sum (section 8.2). The layout
depends on PU_MASK and on the chain table of section 9, so a weight tensor
stored for X_GATHER serves only that PU_MASK, and a tensor stored in the
plain OS layout cannot be used with X_GATHER.

The array takes the first step of slot ``j`` (panel rows ``j x Ks`` to
``(j + 1) x Ks - 1``) only once every byte of slot ``j`` is in the
activation buffer. Slot 0 is loaded by the reserved reads of the work item,
and the weight stream is not held by the gather. Later tiles find every slot
present.

The collective is committed as in section 9. Every PU receives one work
item in the same cycle, non-members a forward-only item, and the command's
PU set is every PU. A member's work item finishes when its GEMM part has
ended and its router streams have ended. It sends its own slice once the
slice is in its activation buffer.

A member poisons a flit only when its data is bad. The cases are listed
below.

* An HBM read error or an uncorrectable ECC error on the member's own slice
  read, or any other stop of its item before that read has landed. Every
  flit of its own slice is then sent poisoned, and the slices it receives
  are passed on as they arrive.
* A received slice with a poisoned flit. From that flit on, every flit of
  that slice that the member passes on is poisoned.
* An uncorrectable ECC error when the member reads a slot word to send it.
  Every flit it sends from then on is poisoned.
* A cancelled work item (abort, engine reset or watchdog, section 9). Every
  flit it sends from then on is poisoned, and it keeps no received slice.

Any other error of a member's item (an HBM error on a weight, scale or
residual read or on a write, an ECC error in the array operands or results,
a critical temperature) fails its GEMM part with that code as for any GEMM,
while its gather part keeps passing slices on clean. A member that receives
a poisoned flit fails its GEMM part with link poison (0x09) and keeps passing
slices on.

The command completes FAILED or ABORTED, and ERR_CODE, ERR_ADDR and the
error record follow the rule of section 10. ERR_PU_MASK lists the members
that reported an error other than link poison, and the members that reported
link poison only when no member reported another error. A member whose GEMM
part failed only on a slice that another member's error poisoned is
therefore not listed. Whether a slice goes out poisoned can depend on timing.
An error which stops a member before its own slice has landed poisons that
slice, and the weight bursts that fit the free weight FIFO are issued
together with the reserved reads (section 8.6), so an error on one of them
can arrive on either side of the landing. These are the first 16 KB of the
weight stream, which takes one 256-byte burst of every panel of a tile in
turn, not of the stored tensor. After a slot ECC error the other members
take poisoned flits depending on how far the gather had come. The rule gives
the same ERR_PU_MASK in all these cases. The Y blocks of the command are
unspecified (section 10).

A GEMM with X_GATHER set completes UNSUPPORTED before it is committed, and
touches no link and no HBM, when any of the conditions below holds. The
shapes it leaves out run without X_GATHER.

* DATAFLOW is 2, or DATAFLOW is 0 and ``2K < 3 x Ns``, whatever K.
* K is not a multiple of ``64 x P``.
* ``P x roundup(M x Ks, 256)`` is above 65536 bytes, the size of the
  activation buffer.
* ``4 x Ns + (RESIDUAL_EN ? M x roundup(Ns x rsize, 64) : 0)`` is above
  32768 bytes.

The counters of section 5.2 count a member's item as a GEMM. Its bytes read
are those of its own slice, scales, residual and weights, and flits on the
links are not counted. A step counts as waiting for weights only while its
slot is complete (section 5.2). The watchdog of the command follows the
collective rule of section 9.

The projection of section 13 with X_GATHER set has the values below.

=============================== ================================================
Quantity                        Value
=============================== ================================================
``Ks``                          256 bytes
Own slice read by each PU       8 rows of 256 bytes, 2 KB
Flits per slice                 32
Activation buffer in use        32 KB, 16 slots of 2 KB
=============================== ================================================

9 Vector, attention, MoE and collective commands
================================================

The three collectives, REDUCE, BROADCAST and SHIFT, are built. Sections 9.3
to 9.5 give their bodies and results, and sections 6.5, 7.3 and 12.1 give
their legality rules, ordering rules and cycle bounds. A collective is
checked by the rules of section 6.5 and committed to every PU as described
below.

ATTENTION and MOE are decoded, and a command with one of them that is legal
completes with status UNSUPPORTED and error code 0 without touching HBM or a
link. Its header fields (semaphores, IRQ, TAG) act as for any other command,
and since it does not retire OK its SEM_SIGNAL amount is not added. In this
release the ATTENTION body words are not checked, and the MOE body is
checked by the rules of section 6.5. The ATTENTION body
(section 9.1) and the MOE body (section 9.6) are final, and the reference
model follows them, but both commands complete UNSUPPORTED until the
attention sequencing and MoE dispatch are built. VECTOR is checked and
dispatched as section 9.2 says.

The rules below are common to the three collectives.

**Chain and mesh.** Every PU has a link router with four links to its mesh
neighbours. PU ``p`` sits at row ``p / mesh_width`` and column
``p % mesh_width``. Its N neighbour is the PU one row up, S one row down, E
one column right and W one column left. The chain orders the PUs along a
Hamiltonian cycle of the mesh, as listed below.

=============================== ====================================================
Configuration                   Chain, from position 0
=============================== ====================================================
``GnCfgFull`` (4x4 mesh)        0, 1, 2, 3, 7, 6, 5, 9, 10, 11, 15, 14, 13, 12, 8, 4
``GnCfgDual``, ``GnCfgLayout``  0, 1 (one row of two PUs, one E-W link)
=============================== ====================================================

Consecutive positions, the last and the first included, are mesh neighbours,
so every step of the chain is one hop. Downstream is the direction of
increasing position and upstream the reverse. BROADCAST uses the chain as an
open chain from position 0 to position ``P - 1``. REDUCE and SHIFT use it as
a closed ring, in which position ``P - 1`` is followed by position 0. A link
is full duplex, so on two PUs the one link carries one channel each way.

**Members.** The members of a collective are the PUs of its PU_MASK. Every
PU of the block takes part in every collective, whatever the member set,
because a stream between two members passes through the routers of the
non-members between them, and those forward it. The PU set of a collective
command is therefore every PU, for completion as well as for BARRIER and
SEMAPHORE ADD.

**Commit.** A collective is committed when the distributor pushes one work
item into the queue of every PU in the same cycle. It does so only when
every queue has a free slot and the previous collective has ended on every
router. A collective has ended on a router when each stream of the router
has passed its last flit and every credit of its output channels is back. At
most one collective therefore has flits on the links, and collectives run in
ring order.

Each commit carries a commit number, the count of commits modulo 8 including
this one, and every router counts modulo 8 the collectives that have ended on
it. The first collective after ``rst_ni`` or an engine reset therefore
carries 1, and it has ended on a router whose count has reached its number. The work item of
a PU that is not a member is forward-only. It finishes as soon as its router
has ended the collective of its commit number, even when later collectives
have been committed since. A forward-only item that waited for the router to
be idle would deadlock a PU that reaches it only after the next collective has
been committed with a role that needs that PU. A GEMM with X_GATHER set
(section 8.14) is a collective under the same rules, and so will be the link
transfers inside MOE when it is built. A collective command completes when
every PU has finished its work item and every HBM write of the command has
its B response.

**Errors and abort.** An abort or engine reset before the commit drops the
collective whole, and no PU reads, writes or sends anything for it. After
the commit the collective is never cancelled, and every router runs its
streams to their last flits. A member whose work item fails or is cancelled
stops its HBM traffic and drains as in section 10, and from then on sends
every flit that it would have formed from its own data with the poison bit
set. A flit formed from a poisoned flit is poisoned. A PU that receives a
poisoned flit for its own destination writes none of its bytes and reports
link poison (0x09). The command completes FAILED, or ABORTED with error code
0 when it was cancelled, and the contents of its destination ranges are
unspecified. No byte outside them is written.

ERR_CODE, ERR_ADDR, ERR_PU_MASK and the error record follow section 10,
whose rule ranks link poison below every other code and below the watchdog.
The halt and the cancellation of later commands start at the first error
report, and the record is pushed when the collective retires. A collective
that retires ABORTED has ERR_CODE, ERR_PU_MASK and ERR_ADDR of 0 and pushes
no error record, because the link poison that its PUs report comes from the
cancellation.

The watchdog of a collective counts from the cycle in which its last member
reaches its work item, so time that a member spends queued behind other work,
forward-only items included, does not count. Its expiry acts as in section
10, and every PU whose item is cancelled also puts its local sources and
sinks into poison mode while the streams run to their last flits. The expiry
cancels the items of every PU at once, and a cancelled item reports no link
poison, so the poisoned flits sent after the expiry put no PU in ERR_PU_MASK.
ERR_PU_MASK names the PUs that reported an error of their own, or link
poison received before the cancel reached them, and a collective that fails
by its watchdog alone retires with ERR_PU_MASK 0, ERR_CODE 0x07 and the
record of PU 0xFF. A member that holds the command up, for example on an AR
that is never accepted, is therefore not named.

An engine reset lets every committed collective end before it resets the PUs.
The items of committed collectives are not dropped from the queues but run as
cancelled items, with poisoned flits and no HBM traffic, so when the routers
are reset no flit is left in a link buffer and every credit counter is full.
``rst_ni`` empties every link buffer and fills every credit counter in the
same cycle on every router. A watchdog expiry does not stop the routers of a
collective. A router that never ends its streams therefore holds the engine
reset, and only ``rst_ni`` recovers the block.

9.1 ATTENTION
-------------

ATTENTION computes the attention of one decode token for a group of query
heads that share one key-value head, over a KV cache of up to 32,768 tokens
in HBM. Every PU of PU_MASK runs the whole command on its own memory, at the
same local addresses, so that one command can serve one KV head on each of
several PUs. The body is final, and sections 6.5, 7.3 and 12.4 give its
legality, ordering rules and cycle bound. ATTENTION completes UNSUPPORTED in
this release, whatever its body holds, until it is built.

The dataflow follows HEADS. A group of up to 8 query heads is a GQA group,
and a group of 9 to 80 heads on one KV head is an MQA group. The two kinds
store K and V in different layouts and use different block sizes, and the
block size enters the result (section 9.1.3). The tile shapes assume D = 32,
and on a configuration with a smaller array ATTENTION completes
UNSUPPORTED.

9.1.1 Body
~~~~~~~~~~

The body occupies words 3 to 11, and words 12 to 15 are reserved.

====== ======= ======================================================================
Word   Bits    Field
====== ======= ======================================================================
3      7:0     HEADS, query heads on the KV head, 1 to 80
3      8       LEN_EN, per-head valid lengths at LEN_ADDR
3      13:12   OUT_FMT of Y (0 FP32, 1 BF16, 2 FP8 E4M3, 3 INT8)
3      31:16   HEAD_DIM, 128
3      63:32   CTX, tokens in the cache, 1 to 32768
3      11:9,   Reserved
       15:14
4      31:0    SCALE, FP32, multiplies the scores
4      63:32   V_SCALE, FP32, multiplies the output
5      31:0    OUT_SCALE, FP32, used for FP8 and INT8 output
5      63:32   Q_STRIDE, bytes between the rows of Q
6      63:0    Q_ADDR
7      63:0    K_ADDR
8      63:0    V_ADDR
9      63:0    Y_ADDR
10     63:0    LEN_ADDR
11     31:0    Y_STRIDE, bytes between the rows of Y
11     63:32   V_PANEL, bytes between the V panels of an MQA group, 0 for GQA
====== ======= ======================================================================

Q, K and V are FP8 E4M3 and are read as GEMM operands (section 8.2), so a NaN
code and negative zero count as zero. Row ``h`` of Q holds the 128 values
``Q[h, i]`` at ``Q_ADDR + h x Q_STRIDE + i``. ``LEN[h]`` is an unsigned
32-bit value at ``LEN_ADDR + 4h``. ``Y[h, j]`` is written at ``Y_ADDR + h x
Y_STRIDE + j x osize``, with ``osize`` 4, 2, 1 and 1 bytes for OUT_FMT 0 to 3.
SCALE normally holds the product of the Q and K scales and ``1/sqrt(128)``,
and V_SCALE the scale of V. With LEN_EN clear, LEN_ADDR must be zero, and
with FP32 or BF16 output, OUT_SCALE must have no bit set (-0 is illegal).

9.1.2 KV cache layouts
~~~~~~~~~~~~~~~~~~~~~~

``K[t, i]`` and ``V[t, j]`` are the key and value elements of token ``t``,
for ``t < CTX`` and ``i, j < 128``. They are placed as given in the table.

====== ============================================================ ============================================================
Group  ``K[t, i]`` at                                               ``V[t, j]`` at
====== ============================================================ ============================================================
GQA    ``K_ADDR + 128 t + i``                                       ``V_ADDR + 128 t + j``
MQA    ``K_ADDR + 4096 floor(t / 32) + 32 i + (t mod 32)``          ``V_ADDR + V_PANEL x floor(j / 32) + 32 t + (j mod 32)``
====== ============================================================ ============================================================

A GQA cache is token-major, 128 bytes per token, which is the GEMM layout of
section 8.4 with a panel width of 128 bytes, the column count of the 8x128
shape. An MQA cache uses the GEMM OS layout with D = 32. K is stored as the
``128 x CTX`` tensor ``K^T``, so every 32 tokens form one panel of 4,096
bytes and a token's K entry is one byte column of a panel. V is stored as the
``CTX x 128`` tensor, in four panels of 32 bytes per token, so a token's V
entry is four 32-byte pieces, one in each panel. V_PANEL sets the panel
pitch so that the panels can hold the longest context software plans for,
and the layout does not change as the cache grows.

A token's entries are written into the cache by the decode step that
produces them, as described in section 9.1.7.

9.1.3 Result
~~~~~~~~~~~~

The valid length of head ``h`` is ``n_h = min(LEN[h], CTX)`` with LEN_EN and
``n_h = CTX`` without it. Token ``t`` is valid for head ``h`` when ``t <
n_h``. The score of head ``h`` and token ``t`` is the exact dot product

``a[h, t] = sum over i < 128 of Q[h, i] x K[t, i]``

held as a two's complement integer in units of 2^-18, as the FP8 GEMM
accumulator holds it. Its magnitude is below 2^43.

The tokens are taken in blocks of ``B`` tokens, with ``B`` = 256 for a GQA
group and 64 for an MQA group. Block ``b`` holds tokens ``bB`` to
``min((b + 1) B, CTX) - 1``, and there are ``NB = ceil(CTX / B)`` blocks. Each
head keeps a state that is either empty or holds a maximum ``m`` (an integer
in units of 2^-18), a sum ``l`` (FP32) and a running output ``O[j]`` for ``j
< 128`` (FP32). Every state starts empty. FP32 arithmetic follows section
9.2.3, with ``(x)`` the rounded product and ``fma`` rounded once, and
``FP32(v)`` is the exact value ``v`` rounded once to nearest even, as the
fixed-to-FP32 converter forms it. The blocks are processed in order. A block
in which head ``h`` has no valid token leaves its state unchanged. Otherwise
the step below is applied to the head, with the sums taken over the tokens
``t`` of the block.

1. ``m_b`` is the largest ``a[h, t]`` of the valid tokens of the block,
   which is exact.
2. For each valid token, ``x_t = FP32((a[h, t] - m_b) x 2^-18)``,
   ``z_t = x_t (x) SCALE`` and ``e_t = EXP(z_t)``, with EXP from section
   9.2.4.
3. ``p_t`` is ``e_t x 256`` encoded as FP8 E4M3 by step 4 of section 8.3
   (round to nearest even), and ``p_t`` is 0x00 for an invalid token.
   ``P_t`` is the value of the code.
4. ``L = FP32(sum of P_t)``, the exact sum of the block's P values rounded
   once.
5. ``c_j = sum of P_t x V[t, j]``, exact in units of 2^-18 as in the array,
   and ``PV_j = FP32(c_j)``.
6. For an empty state, ``m = m_b``, ``l = L`` and ``O[j] = PV_j``.
7. Otherwise, when ``m_b >= m``, the maximum grows or stays, and with
   ``alpha = EXP(FP32((m - m_b) x 2^-18) (x) SCALE)`` the state becomes
   ``m = m_b``, ``l = fma(l, alpha, L)`` and ``O[j] = fma(O[j], alpha,
   PV_j)``.
8. Otherwise ``m_b < m``, and with ``beta = EXP(FP32((m_b - m) x 2^-18) (x)
   SCALE)`` the state becomes ``l = fma(L, beta, l)`` and ``O[j] =
   fma(PV_j, beta, O[j])``, and ``m`` is kept.

After the last block, a head whose state is empty has no valid token, and
every element of its Y row is +0 in OUT_FMT. For any other head,
``w = RECIP(l) (x) V_SCALE`` and ``y_j = O[j] (x) w``, and ``y_j`` is
converted to OUT_FMT by step 4 of section 8.3 with OUT_SCALE. The command
writes the ``128 x osize`` bytes of each of the HEADS rows of Y and no other
byte.

Every sum above is exact, so no result depends on the order in which the
hardware adds the products, the P values or the scores, or on its timing.
Each block's P values are taken against the block's own maximum, so the
token with the largest score of the block gets ``x_t = +0`` and ``e_t = 1``
exactly, and ``p_t`` is then 0x78 (256). A block whose maximum lies below the
running maximum therefore keeps the full precision of E4M3 and is scaled
down once by ``beta``. Only one of the two factors applies in a step, so
every element of the state is updated by one fused multiply-add. ``L`` is at
least 256, ``l`` is at least 256 after the first block, ``alpha`` is exactly
1 when the maximum stays, and no FP32 value of the state is infinite or a
NaN. ``z_t`` can overflow to -inf for a large SCALE, and then ``e_t`` is +0.

The scale of 256 in step 3 places the largest P at 256, within the E4M3 range
of 448, so P never saturates. An ``e_t`` at or below 2^-18 gives ``p_t = 0``
and its token adds nothing. P has a 3-bit significand, so a normal P value
differs from ``e_t x 256`` by up to 1/16 of itself, and a subnormal one by up
to 2^-18 of the block's largest P. A normalized weight therefore differs from
the real softmax weight by up to 2/15 of itself plus 2^-18 of the block's
largest weight, and the output differs from the real softmax-weighted sum
of the same FP8 operands by at most ``1/15 + B x 2^-18`` times the range of
``V[t, j] x V_SCALE`` over the valid tokens, apart from the FP32 roundings of
the state. This is an error of up to several BF16 ulps, so ATTENTION does not
meet the vector accuracy target of section 9.2.8 (Known Issues).

The block size enters the result through the roundings of each block's
maximum, ``alpha`` and ``beta``. HEADS therefore decides the result as well
as the data. The same head gives different bits in a GQA command of 8 heads
and in an MQA command of 9, and software must not split or merge groups
across the boundary of 8 heads where it expects identical results.

9.1.4 Edge cases
~~~~~~~~~~~~~~~~

The results at the edges follow from section 9.1.3 and are collected below
for the tests.

=================================================== ===================================================================
Case                                                Result
=================================================== ===================================================================
Fully masked row (``n_h = 0``)                      Every element of the Y row is +0 in OUT_FMT
One valid token ``t``                               ``l = 256`` and ``O[j] = 256 x V[t, j]`` exactly, so ``y_j`` is
                                                    ``V[t, j] x V_SCALE`` rounded once whenever ``2^-8 x V_SCALE``
                                                    is a normal FP32 value
Several tokens with the same largest score          Each gets ``p_t`` = 0x78 and the same weight
Large logits (SCALE near the FP32 limit)            Only score differences are scaled, so nothing overflows except
                                                    ``z_t``, which becomes -inf and gives ``e_t = +0``. Only the
                                                    tokens with the largest score keep their weight
Block with no valid token of a head                 The head's state is unchanged
Maximum that grows by more than 104 / SCALE         ``alpha`` is +0, so the earlier blocks drop out of ``l`` and ``O``
Block maximum more than 104 / SCALE below ``m``     ``beta`` is +0, so the block adds nothing
FP8 Q, K or V code 0x7E or 0xFE                     ±448, an ordinary value. Scores and ``c_j`` stay exact
FP8 code 0x7F, 0xFF or 0x80                         Read as zero, as in GEMM
``y_j`` beyond the range of OUT_FMT                 As in section 8.3. FP8 gives 0x7E or 0xFE, INT8 gives -128 or 127,
                                                    BF16 and FP32 give ±inf
=================================================== ===================================================================

9.1.5 Buffers and HBM traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each PU first loads the HEADS rows of Q and, with LEN_EN, the HEADS valid
lengths as reserved reads, and then streams K and V as weight-class reads
(ARID 0) in the order K0, K1, V0, K2, V1 and so on to V(NB-1), where Kb and
Vb are the rows or panels of block ``b``. The bytes read for a block are
listed below. Every one of them is read exactly once, in 256-byte bursts.

====== ======================================================== ========================================================
Group  K of block ``b`` with ``nb`` tokens                       V of block ``b``
====== ======================================================== ========================================================
GQA    Rows ``bB`` to ``bB + roundup(nb, 2) - 1``               The same rows of V
MQA    Panels ``2b`` to ``2b + ceil(nb / 32) - 1``, whole       In each of the four panels, rows ``bB`` to
                                                                ``bB + roundup(nb, 8) - 1``
====== ======================================================== ========================================================

So the bytes of tokens from CTX up to the end of the last burst are read and
take no part in the result. They can hold any value but must lie below 2^32.
Tokens at or beyond a head's valid length are read like any other. The
stream does not depend on LEN. The Q rows are read in whole 64-byte beats,
and the valid lengths in the beats they touch.

9.1.6 Errors
~~~~~~~~~~~~

ATTENTION fails and aborts as a GEMM does (section 10). An HBM error response
on a read of Q, the valid lengths, K or V, or on a write of Y, an
uncorrectable ECC error in a buffer of the PU, the watchdog and a critical
temperature fail the command, and the PU stops its work item at the next
burst boundary and drains it. On several PUs the error fields follow section
14.4. The Y rows of every PU of a FAILED or ABORTED ATTENTION are
unspecified, and no byte outside them is written. An engine reset cancels the
command like any other, with no record. The state of section 9.1.3 lives
only in the PU's buffers, so a command is never resumed and software issues
it again.

9.1.7 KV cache write
~~~~~~~~~~~~~~~~~~~~

The decode step writes its new K and V entries into the cache slot of its
position before the ATTENTION command that reads them. A GQA entry is one
128-byte row, which the ordinary row output of VECTOR or GEMM writes, for
example ROTARY with FP8 output and ``Y_ADDR = K_ADDR + 128 t`` for K, and a
GEMM with FP8 output and ``Y_ADDR = V_ADDR + 128 t`` for V. An MQA entry is
scattered over a panel, and the Y_LAYOUT field of VECTOR (section 9.2.1)
writes it.

=========== ======================================================== =================================================
Y_LAYOUT    Element ``i`` of the row at                              Use
=========== ======================================================== =================================================
1 (column)  ``Y_ADDR + 32 i``                                        MQA K entry, ``Y_ADDR = K_ADDR + 4096
                                                                     floor(t / 32) + (t mod 32)``
2 (pieces)  ``Y_ADDR + Y_STRIDE x floor(i / 32) + (i mod 32)``       MQA V entry, ``Y_ADDR = V_ADDR + 32 t`` and
                                                                     ``Y_STRIDE = V_PANEL``
=========== ======================================================== =================================================

Y_LAYOUT 1 and 2 are legal only for ROTARY and REQUANT with ROWS = 1, COLS =
128 and FP8 E4M3 output, so one command after the K projection writes the K
entry with rotary applied and quantized. A column entry lies in row 0 of its panel,
so it is written as 64 beats of two strobed bytes, and a pieces entry as
four beats of 32 strobed bytes. No other byte is written, so the neighbouring tokens of
the panel keep their values.

9.2 VECTOR
----------

VECTOR applies one vector-core operator to a block of ROWS rows of COLS
elements and writes the results to HBM. Every PU of PU_MASK runs the whole
command on its own memory, at the same local addresses, so software places
the operands of each PU in that PU's pseudo-channels. The body is final, and
sections 6.5, 7.3 and 12.2 give its legality, ordering rules and cycle bound.
In this release the PUs run SOFTMAX, RMSNORM, ROTARY and the element-wise operators
SILU, GELU, DEQUANT, REQUANT, ADD and MUL with every ACT, ROTARY and REQUANT
with every Y_LAYOUT that section 6.5 allows. A legal VECTOR with any other operator is dispatched and completes UNSUPPORTED with error code 0 without
writing HBM, and since it does not retire OK its SEM_SIGNAL amount is not
added.

9.2.1 Body
~~~~~~~~~~

The body occupies words 3 to 14, and word 15 is reserved.

====== ======= ======================================================================
Word   Bits    Field
====== ======= ======================================================================
3      7:0     OP, operator code (section 9.2.2)
3      9:8     IN_FMT of X (0 FP32, 1 BF16, 2 FP8 E4M3, 3 INT8)
3      11:10   IN2_FMT of X2 (0 FP32, 1 BF16, 2 FP8 E4M3, 3 INT8)
3      13:12   OUT_FMT of Y (0 FP32, 1 BF16, 2 FP8 E4M3, 3 INT8)
3      15:14   ACT, activation of X in MUL (0 none, 1 SiLU, 2 GELU)
3      16      LEN_EN, per-row valid lengths at LEN_ADDR
3      17      CHAN_EN, per-channel scales at P_ADDR for DEQUANT and REQUANT
3      18      TOPK_ALL, TOPK weights over all experts
3      23:20   TOPK_K, 1 to 8
3      25:24   Y_LAYOUT (0 rows, 1 column, 2 pieces), section 9.1.7
3      47:32   ROWS, 1 to 65535
3      19,     Reserved
       31:26,
       63:48
4      15:0    COLS, 1 to 65535
4      31:16   HEAD_DIM, rotary head dimension
4      63:32   SCALE, FP32 input scale
5      31:0    EPS, FP32
5      63:32   OUT_SCALE, FP32, used for FP8 and INT8 output
6      63:0    X_ADDR
7      63:0    X2_ADDR, second source
8      63:0    Y_ADDR
9      63:0    P_ADDR, learned scale, per-channel scales or rotary table
10     63:0    B_ADDR, LayerNorm bias
11     63:0    LEN_ADDR, valid lengths
12     63:0    AUX_ADDR, softmax state or rotary positions
13     31:0    X_STRIDE, bytes between rows of X
13     63:32   X2_STRIDE, bytes between rows of X2
14     31:0    Y_STRIDE, bytes between rows of Y
14     63:32   Reserved
====== ======= ======================================================================

Element ``i`` of row ``r`` of X is at ``X_ADDR + r x X_STRIDE + i x isize``,
where ``isize`` is 4, 2, 1 and 1 bytes for IN_FMT 0 to 3, and X2 and Y are
laid out in the same way with their own stride and element size. A nonzero
Y_LAYOUT places the one row of Y as a KV cache entry instead (section
9.1.6). ``P[i]`` and
``B[i]`` are FP32 values at ``P_ADDR + 4i`` and ``B_ADDR + 4i``. ``LEN[r]``
is an unsigned 32-bit value at ``LEN_ADDR + 4r``. Every value is little
endian. Each operator uses only the fields marked in the table of section
9.2.2, and every field it does not use must be zero.

9.2.2 Operators
~~~~~~~~~~~~~~~

The operators and the fields each one uses are listed below. All of them take
X in any IN_FMT and use ROWS, COLS, IN_FMT, X_ADDR, X_STRIDE, Y_ADDR and
Y_STRIDE. Row operators need the whole row at once, and element-wise
operators and ROTARY work on parts of a row.

====== ================= ======== ===================================================================
OP     Name              Kind     Further fields used
====== ================= ======== ===================================================================
0x01   SOFTMAX           row      SCALE, LEN_EN, LEN_ADDR, OUT_FMT, OUT_SCALE
0x02   SOFTMAX_BLOCK     row      SCALE, LEN_EN, LEN_ADDR, AUX_ADDR (state), OUT_FMT, OUT_SCALE
0x03   RMSNORM           row      EPS, P_ADDR, LEN_EN, LEN_ADDR, OUT_FMT, OUT_SCALE
0x04   LAYERNORM         row      EPS, P_ADDR, B_ADDR, LEN_EN, LEN_ADDR, OUT_FMT, OUT_SCALE
0x05   SILU              element  LEN_EN, LEN_ADDR, OUT_FMT, OUT_SCALE
0x06   GELU              element  LEN_EN, LEN_ADDR, OUT_FMT, OUT_SCALE
0x07   ROTARY            head     HEAD_DIM, P_ADDR (table), AUX_ADDR (positions), OUT_FMT, OUT_SCALE
0x08   DEQUANT           element  SCALE or CHAN_EN and P_ADDR, LEN_EN, LEN_ADDR, OUT_FMT, OUT_SCALE
0x09   REQUANT           element  SCALE or CHAN_EN and P_ADDR, LEN_EN, LEN_ADDR, OUT_FMT (2 or 3)
0x0A   ADD               element  X2 (IN2_FMT, X2_ADDR, X2_STRIDE), LEN_EN, LEN_ADDR, OUT_FMT, OUT_SCALE
0x0B   MUL               element  X2 (IN2_FMT, X2_ADDR, X2_STRIDE), ACT, LEN_EN, LEN_ADDR, OUT_FMT, OUT_SCALE
0x0C   TOPK              row      SCALE, TOPK_K, TOPK_ALL, LEN_EN, LEN_ADDR
====== ================= ======== ===================================================================

The valid length of row ``r`` is ``n = min(LEN[r], COLS)`` with LEN_EN and
``n = COLS`` without it. Only elements ``i < n`` take part in the operator.
Every operator except TOPK writes all COLS elements of every Y row, and an
element ``i >= n`` is written as the encoding of +0 in OUT_FMT (all bits
zero). SOFTMAX, SOFTMAX_BLOCK, RMSNORM, LAYERNORM, SILU, GELU, ROTARY,
DEQUANT, ADD and MUL form the result of an element as a wide value ``y_w``
(section 9.2.4), which is rounded only at the output, as the table below
gives. ``v`` is the exact value that the last rounding of ``y_w`` to 24
significant bits took (section 9.2.4). Section 9.2.5 gives the encodings of
REQUANT and TOPK.

=========== ==========================================================================================
OUT_FMT     Output of a wide result ``y_w``
=========== ==========================================================================================
FP32        ``v`` rounded once to FP32 with ties to even, subnormal results kept
BF16        ``v`` rounded once to BF16 with ties to even, subnormal results kept
FP8 E4M3    ``q``, the exact product ``y_w x OUT_SCALE`` rounded once to FP32 to nearest, with a tie
            taken to the side of ``v x OUT_SCALE`` (to even when ``v = y_w``), subnormal results kept
            and zeros, infinities and NaN as in IEEE 754, then encoded by the rounding and saturation
            of step 4 of section 8.3
INT8        ``q`` as for FP8 E4M3, then encoded by the rounding and saturation of step 4
=========== ==========================================================================================

A finite ``y_w`` never gives an infinity. Where the rounding of the table
goes beyond the FP32 range (FP32 output and ``q``) or the BF16 range, the
result is the largest finite value of that format with the sign of ``y_w``,
0x7F7FFFFF or 0x7F7F (0xFF7FFFFF or 0xFF7F when negative). A result beyond
the overflow threshold is outside the range of section 9.2.8, while an
earlier rounding of a definition can move ``v`` of an element in that range
onto the threshold (SIGMOIDW(31) is exactly 1), so only the saturation keeps
such an element finite. BF16 output of a wide result therefore differs from
that of section 8.3 beyond the BF16 range, and the codes of FP8 E4M3 and INT8
are those of an infinite ``q``.

The FP32 and BF16 outputs are rounded from ``y_w`` and the side of ``v``, to
nearest with a tie taken to the side of ``v``, which gives the rounding of
``v``. Every midpoint of the FP32 subnormal grid and of the BF16 grid has at
most 24 significant bits, and from 2^-126 up ``y_w`` is already an FP32 value
or reaches the FP32 threshold, which is a tie of the 24-bit grid itself.
``q`` is rounded from ``y_w``, so it can differ from the rounding of ``v x
OUT_SCALE`` by one FP32 ulp.

OUT_SCALE is used only for the formats FP8 E4M3 and INT8 and must have no bit set with FP32 and BF16 output, so -0 is
illegal there. REQUANT takes no OUT_SCALE, so its OUT_SCALE must have no bit
set.

9.2.3 Number handling
~~~~~~~~~~~~~~~~~~~~~

Every input element is widened exactly to FP32. BF16 is the upper half of an
FP32 value, FP8 E4M3 and INT8 are decoded as in section 8.2, and an FP8 NaN
code decodes to a NaN and 0x80 to -0, unlike in GEMM inputs. All arithmetic
is FP32 as in section 8.2: every operation rounds once to nearest with ties to
even, subnormal inputs and results are kept, and every NaN result is
0x7FC00000. In the definitions, ``a (x) b``, ``a (+) b`` and ``a (-) b`` are
the rounded product, sum and difference, ``fma(a, b, c)`` is ``a x b + c``
rounded once, and ``ldexp(v, k)`` is ``v x 2^k`` rounded once, which is exact
unless the result is subnormal or overflows. Infinities and NaN follow IEEE
754 through each step, except in the cases that sections 9.2.2, 9.2.4 and
9.2.5 list.

``max(a, b)`` is 0x7FC00000 when either operand is a NaN, and otherwise the
larger operand, with +0 taken as larger than -0.

A scaled logit is carried as the pair ``(s_i, e_i)`` with ``s_i = x_i (x)
SCALE`` and its rounding error ``e_i = fma(x_i, SCALE, -s_i)``, which is exact
unless ``|x_i x SCALE|`` is below 2^-102. ``e_i`` is +0 when ``s_i`` is
infinite or a NaN. Pairs are ordered as the exact products they stand for. The
pair with the larger ``s`` is larger, and for equal ``s`` the pair with the
larger ``e``, with +0 taken as larger than -0 in either word. The maximum of
two pairs is (0x7FC00000, 0x7FC00000) when either ``s`` is a NaN. The row
maximum ``(m, r)`` is the maximum of the pairs of the valid elements, formed
in the order below from partials that start at (-inf, +0).

Sums and maxima over the elements of a row are formed in a fixed order, so
the result never depends on timing. Element ``i`` goes to partial
``p = i mod 128``, which is lane ``i mod 16`` and accumulator ``(i / 16) mod
8`` of that lane. Each partial starts at the identity (+0 for a sum, -inf for
a maximum) and takes its elements in increasing ``i``. The 128 partials are
then combined in seven levels: for ``w`` = 64, 32, 16, 8, 4, 2 and 1 in turn,
partial ``p`` becomes the combination of partial ``p`` (first operand) and
partial ``p + w`` (second operand) for every ``p < w``. The result is partial
0. A plain sum adds with ``(+)``, and a sum of squares takes each element
into its partial as ``q = fma(d, d, q)``.

A compensated sum carries each partial as a pair ``(s, c)`` that starts at
(+0, +0). ``two_sum(a, b)`` returns ``s = a (+) b`` and the rounding error
``e = (a (-) (s (-) (s (-) a))) (+) (b (-) (s (-) a))``, in that order of
operations. An element ``x`` enters its partial as ``(s, e) = two_sum(s, x)``
and ``c = c (+) e``. Two partials combine as ``(s, e) = two_sum(s1, s2)`` and
``c = (c1 (+) c2) (+) e``. The result is ``(S_hi, S_lo) = two_sum(s, c)`` of
partial 0.

9.2.4 Special functions
~~~~~~~~~~~~~~~~~~~~~~~

EXP, RECIP and RSQRT are defined by the fixed-point steps below, which the
special-function units follow exactly. Each function reduces its argument to
a segment index ``j`` and an unsigned integer ``t`` of ``L`` bits, evaluates
the quadratic of that segment in integer arithmetic and rounds the result
once to 24 significant bits. The quadratic is

``POLY(j, t) = C0[j] + floor(b x t / 2^L)`` with ``b = C1[j] + floor(C2[j] x t / 2^L)``,

an integer that stands for the value ``POLY(j, t) x 2^-W``. ``fix(y)`` is
``y x 2^-W`` rounded to the nearest value of 24 significant bits, with ties
to even. ``POLY(j, t) x 2^-W`` lies from 1 to 2 for EXP and from 0.5 to 1 for
RECIP and RSQRT, for every ``j`` and ``t``, so ``fix`` gives a normal FP32
value. ``floor`` rounds toward minus infinity, for negative products too.

The formats of the three functions are given in the table below. ``g`` is
the function that segment ``j`` covers, as a function of the position
``tau`` in the segment, 0 at its start and 1 at its end.

========= ======== ===== ===== ==================================================================
Function  Segments ``L`` ``W`` ``g(tau)`` of segment ``j``
========= ======== ===== ===== ==================================================================
EXP       128      16    29    ``2^((j + tau) / 128)``
RECIP     128      16    29    ``1 / (1 + (j + tau) / 128)``
RSQRT     128      17    29    ``1 / sqrt(2^p (1 + (i + tau) / 64))`` with ``p = floor(j / 64)``
                               and ``i = j mod 64``
========= ======== ===== ===== ==================================================================

``C0[j]``, ``C1[j]`` and ``C2[j]`` are the coefficients of 1, ``tau`` and
``tau^2`` of the quadratic that equals ``g`` at ``tau`` = 0, 1/2 and 1,
multiplied by ``2^W`` and rounded to the nearest integer. ``C0[j]`` is
therefore ``g(0)`` rounded, and ``C2[j]`` is never negative. The constants
below are FP32 values except ``E_LOG2E``, an integer. ``rn32(v)`` is the real
value ``v`` rounded to the nearest FP32 value with ties to even. The tables
and constants are generated from these rules by ``scripts/gn_vec_tables.py``.

============= =================================================================
Constant      Value
============= =================================================================
``E_LOG2E``   ``2^31 / ln 2`` rounded to the nearest integer, 3,098,164,009
``G_C1``      ``rn32(2 sqrt(2 / pi))``
``G_C2``      ``rn32(0.044715 x 2 sqrt(2 / pi))``
============= =================================================================

**EXP(x)**, the natural exponential:

1. A NaN gives a NaN. ``x > 128`` gives +inf and ``x < -128`` gives +0.
2. ``T = floor(|x| x E_LOG2E / 2^8)``, negated when ``x`` is negative. ``T``
   is ``x log2(e)`` in units of 2^-23, truncated toward zero.
3. ``n = floor(T / 2^23)``, ``F = T - n x 2^23``, ``j = floor(F / 2^16)``
   and ``t = F mod 2^16``.
4. The result is ``ldexp(fix(POLY(j, t)), n)``.

**RECIP(x)**, the reciprocal:

1. A NaN gives a NaN, ±0 gives ±inf and ±inf gives ±0.
2. ``|x| = m x 2^e`` with ``1 <= m < 2``, subnormals normalized, and
   ``F = (m - 1) x 2^23``. ``j = floor(F / 2^16)`` and ``t = F mod 2^16``.
3. The result is ``ldexp(fix(POLY(j, t)), -e)`` with the sign of ``x``.

**RSQRT(x)**, the reciprocal square root:

1. A NaN or a negative nonzero ``x`` gives a NaN, +0 gives +inf, -0 gives
   -inf and +inf gives +0.
2. ``x = m x 2^(2e + p)`` with ``1 <= m < 2`` and ``p`` 0 or 1, subnormals
   normalized, and ``F = (m - 1) x 2^23``. ``j = 64p + floor(F / 2^17)`` and
   ``t = F mod 2^17``.
3. The result is ``ldexp(fix(POLY(j, t)), -e)``.

EXP(0), RECIP(1) and RSQRT(1) are exactly 1, because ``C0[0]`` is exactly
``2^W``.

The vector operators carry the exponential and the logistic function of the
activations, and the results named in section 9.2.2, in a wide form, so that
a value below the FP32 range keeps its precision until it is scaled and
rounded at the output. A wide value is ±0, ±inf, a NaN or a number of 24
significant bits whose exponent is not bounded. ``a (x)w b`` is the exact
product ``a x b`` of two FP32 or wide operands rounded to 24 significant bits
with ties to even, and it follows IEEE 754 for zeros, infinities and NaN. It
never underflows or overflows and is never rounded to a subnormal grid. A
wide value enters ``(+)`` and ``(x)`` with its own value, unrounded.

The last rounding to 24 significant bits that forms a result ``y_w`` of
section 9.2.5 also records the side of the exact value ``v`` that it rounded:
equal, larger in magnitude or smaller in magnitude. ``v`` is the exact value
of the operands of that rounding: the exact product of the last ``(x)w``,
the exact sum of ADD and the exact values of ``dp`` and of the LAYERNORM
expression. Earlier roundings of a definition keep no side, ``fix`` records
none, and EXPW and a zero, infinity or NaN are taken as exact, so the
``y_w`` of SOFTMAX_BLOCK equals its ``v``. Only the output rounding of
section 9.2.2 uses the side, and only at a tie. Every nonzero finite wide value that SIGMOIDW, ``fS`` and ``fG``
below form lies from 2^-417 to the FP32 maximum in magnitude, so a signed
10-bit exponent holds each one. A result ``y_w`` can lie beyond the FP32
range in either direction, and its rounding at the output then gives the
signed zero or subnormal that ``v`` gives, or the saturation of section
9.2.2.

**EXPW(x)**, the exponential in the wide form, follows the steps of EXP with
two changes:

1. A NaN gives a NaN, ``x > 128`` gives +inf and ``x <= -288`` gives +0.
2. The result of step 4 is ``fix(POLY(j, t)) x 2^n`` exactly, with no
   ``ldexp`` rounding.

``T`` of step 2 stays below 2^32 in magnitude and ``n`` is at least -416.
EXPW(x) equals EXP(x) wherever EXP(x) is at least 2^-126. An activation
whose EXPW is clamped is below 2^-406, so even with ``x2`` and OUT_SCALE
both at the FP32 maximum its scaled product is below 2^-150. A scaled
product of 2^-134 or more needs EXPW arguments down to about -275 for SiLU
and about -272 for GELU.

The logistic function is built from EXPW and RECIP as

``SIGMOIDW(z)``: ``e = EXPW(-|z|)``, ``v = RECIP(1 (+) e)``, and the result
is ``v`` for ``z >= 0`` (-0 included) and ``e (x)w v`` otherwise.
``1 (+) e`` is the exact sum rounded to FP32, which is 1 for every ``e``
below 2^-24, and ``v`` is an ordinary FP32 value from 0.5 to 1.

The activations in the wide form are

* ``fS(x) = x (x)w SIGMOIDW(x)``, the SiLU,
* ``fG(x) = x (x)w SIGMOIDW(z)``, the GELU, with ``z`` formed in FP32 as in
  section 9.2.5,

and both are -0 for ``x = -inf``. Either one is ±0 only for ``x`` = ±0,
``x = -inf`` or an EXPW that reached its lower clamp, and its sign is that of
``x``.

9.2.5 Operator definitions
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each definition below is for one row with valid length ``n``, input elements
``x_i`` (and ``x2_i`` from X2) for ``i < n`` and ``nf``, the FP32 value of
``n``. Reductions use the order of section 9.2.3.

**SOFTMAX.** ``(m, r)`` is the row maximum of the scaled logits (section
9.2.3). For each valid element, ``d_i = fma(x_i, SCALE, -m) (-) r``, except
that when ``m`` is infinite ``d_i`` is 0 for ``s_i = m`` and -inf otherwise.
``e_i = EXP(d_i)``, ``l`` is the plain sum of the ``e_i``, and
``y_w = EXPW(d_i) (x)w RECIP(l)``. The largest element gets ``d = 0`` however
large ``m`` is, because its ``fma(x_i, SCALE, -m)`` equals ``r``, and every
other ``d_i`` is its distance to that element rounded once. A row with
``n = 0`` or ``m = -inf`` is fully masked, and every element of its Y row is
written as +0 in OUT_FMT (all bits zero), whatever OUT_SCALE. A row with
``m`` NaN gives a NaN at every valid element. With one valid element, or when
``m = +inf`` and one element equals it, that element gives exactly 1.

**SOFTMAX_BLOCK** is one step of an online softmax over a row that arrives in
blocks, as attention uses it. The state of row ``j`` is four FP32 values at
``AUX_ADDR + 16j``: the running maximum as the pair ``(m, r)`` in words 0
and 3, the running sum ``l`` in word 1 and the rescale factor ``alpha`` in
word 2. Software starts a row with ``m = -inf`` and the other three words
zero. The step reads ``(m_prev, r_prev)`` and ``l_prev``, forms the pairs of
the scaled logits as for SOFTMAX, and computes

* ``(m_new, r_new)``, the maximum of ``(m_prev, r_prev)`` and the row
  maximum of the block,
* ``alpha = EXP(t)`` with ``t = ((m_prev (-) m_new) (+) r_prev) (-) r_new``,
  or ``t = 0`` when the two pairs are equal (infinities included),
* ``e_i = EXP(d_i)`` with ``d_i`` as for SOFTMAX against ``(m_new, r_new)``,
  and ``y_w = EXPW(d_i)``,
* ``l_new = fma(l_prev, alpha, L)`` with ``L`` the plain sum of the ``e_i``.

It writes ``y_w`` to Y (not normalized) and the state ``(m_new, l_new,
alpha, r_new)``. A reader rescales its running output by ``alpha`` and
divides by the final ``l``. When ``m_new`` is -inf (nothing valid so far),
every element of the Y row is written as +0 in OUT_FMT and the state written
is ``(-inf, l_prev, 1, +0)``. When
``m_new`` is a NaN, every valid ``y_w`` is a NaN and all four state words are
0x7FC00000.

**RMSNORM.** ``Q`` is the sum of squares of the ``x_i``,
``v = fma(Q, RECIP(nf), EPS)``, ``g = RSQRT(v)`` and
``y_w = (x_i (x)w g) (x)w P[i]``. The product ``x_i (x)w g`` keeps 24
significant bits below the FP32 range, so a large ``P[i]`` does not magnify
a rounding to the subnormal grid.

**LAYERNORM.** ``(S_hi, S_lo)`` is the compensated sum of the ``x_i``, and
the mean is carried as the pair

* ``rn = RECIP(nf)``, ``m_hi = S_hi (x) rn``,
* ``t = fma(-m_hi, nf, S_hi)`` and ``m_lo = (t (+) S_lo) (x) rn``.

Then ``d_i = (x_i (-) m_hi) (-) m_lo``, ``Q`` is the sum of squares of the
``d_i``, ``v = fma(Q, rn, EPS)``, ``g = RSQRT(v)`` and ``y_w`` is the exact
value ``(d_i (x)w g) x P[i] + B[i]`` rounded once to 24 significant bits,
with the signed zero of ``fma`` when it is zero. A plain FP32 mean is not enough. A row
of 5,120 elements holding 5,118 ones, one ``1 + 2^-7`` and one ``1 - 2^-8``
has its mean rounded by about 0.4 FP32 ulp, which is 6 % of every
``x_i - mean`` of the ones and more than 8 BF16 ulp in their outputs.

**SILU.** ``y_w = fS(x)`` (section 9.2.4).

**GELU** is the tanh form, ``0.5 x (1 + tanh(sqrt(2 / pi) (x + 0.044715
x^3)))``, which equals ``x`` times the logistic function of
``2 sqrt(2 / pi) (x + 0.044715 x^3)``. With ``w = x (x) x``,
``a = fma(G_C2, w, G_C1)`` and ``z = x (x) a``, all in FP32,
``y_w = fG(x)``.

**ROTARY** rotates each head of ``D = HEAD_DIM`` elements in the
half-split convention. ``POS[r]`` is the unsigned 32-bit position at
``AUX_ADDR + 4r``, and the table row of position ``p`` holds ``D`` FP32 values
at ``P_ADDR + p x 4D``, the cosines ``c_j`` (``j < D/2``) followed by the sines
``s_j``. Bits of the table address above bit 31 are dropped. For a head
starting at element ``h0`` and ``j < D/2``, with ``a = x[h0 + j]`` and
``b = x[h0 + j + D/2]``,

* ``y_w[h0 + j] = dp(a, c_j, b, s_j)``, that is ``a c_j - b s_j``,
* ``y_w[h0 + j + D/2] = dp(b, c_j, -a, s_j)``, that is ``b c_j + a s_j``.

``dp(a, b, c, d)`` is the exact value of ``a x b - c x d`` rounded once to
24 significant bits with ties to even, a wide value that is never rounded to
a subnormal grid and never overflows. It is a NaN when an operand is a NaN,
when a product is an infinity times a zero, or when the two products are
infinities of the same sign. Otherwise it is the sum of the terms ``a x b``
and ``-(c x d)`` as IEEE 754 adds exact values. An infinite term gives its
infinity, and an exact zero sum is +0 unless both terms are -0. Every
nonzero finite ``dp`` lies from 2^-298 to 2^257 in magnitude.

**DEQUANT.** ``y_w = x_i (x)w k_i`` with ``k_i = P[i]`` with CHAN_EN and
``k_i = SCALE`` without it. **REQUANT** computes the FP32 product
``y_i = x_i (x) k_i`` and encodes it as FP8 E4M3 or INT8 by the rounding and saturation of step 4 of section
8.3, without the OUT_SCALE product, so ``k_i`` is the quantization
multiplier. A ``y_i`` at or above 448 in magnitude, infinities included,
gives 0x7E or 0xFE, and a NaN gives 0x7F or, for INT8, 0.

**ADD.** ``y_w`` is the exact sum ``x_i + x2_i`` rounded once to 24
significant bits, the residual add, with the signed zero of ``(+)`` when it is
zero. An FP32 sum that would overflow is kept, so a small OUT_SCALE brings it
back into range.

**MUL.** ``y_w = f(x_i) (x)w x2_i``, where ``f`` is the identity, ``fS`` or
``fG`` by ACT, for the gated feed-forward product. With ACT 1 or 2, an infinite
``x2_i`` and a finite nonzero ``x_i`` give an infinity with the sign of
``x_i`` times that of ``x2_i``, also where ``f(x_i)`` is ±0 after the clamp
of EXPW, because the activation of such an ``x_i`` is never zero.

**TOPK** selects the ``K = TOPK_K`` largest of the ``n`` expert logits of a
row (``COLS`` at most 64) and their renormalized softmax weights. An expert
whose ``s_i`` is -inf is masked and takes no rank. The others are ranked by
their pairs ``(s_i, e_i)`` in the order of section 9.2.3, larger first, so
+0 ranks above -0 in either word. Pairs of equal words go to the lower index,
and every NaN ranks below every number. ``K'`` is the smaller of
``K`` and the number of ranked experts. With ``(m, r)`` the pair of rank 0,
``e_i = EXP(d_i)`` with ``d_i`` as for SOFTMAX, ``W`` is the sum of the
``e_i`` of ranks 0 to ``K' - 1`` added in rank order, and the weight of the
expert ``i`` at rank ``k`` is ``e_i (x) RECIP(W)``. This equals the softmax
over all ``n`` experts renormalized over the selected ones, because the common
denominator cancels. With TOPK_ALL set, ``W`` is instead the plain sum of
``EXP(d_i)`` over all ``n`` valid experts, masked ones giving 0, and each
weight is the expert's softmax probability over all experts, as gating without
renormalization and top-1 gating use it. Y row ``j`` holds ``K`` entries of 8
bytes in rank order, each the expert index as an unsigned 32-bit value
followed by its FP32 weight. Ranks at or above ``K'`` hold index 0xFFFFFFFF
and weight +0, an entry that names no expert, and MOE will dispatch nothing
for it. A row with no ranked expert writes only such entries. Otherwise a NaN
in any valid logit makes every weight of the row NaN, and the indices still
follow the ranking. OUT_FMT must be 0.

9.2.6 Edge cases
~~~~~~~~~~~~~~~~

The results that tests check at the edges of the number range are collected
below. They follow from the definitions above.

=================================================== ===================================================================
Case                                                Result
=================================================== ===================================================================
Fully masked row (``n = 0``)                        Every Y element +0 in OUT_FMT. SOFTMAX_BLOCK writes the state
                                                    ``(m_prev, l_prev, 1, r_prev)``, or four words 0x7FC00000 when
                                                    ``m_prev`` is a NaN, and ``(-inf, l_prev, 1, +0)`` when it is
                                                    -inf. TOPK writes index 0xFFFFFFFF and weight +0 at every rank
Logits all -inf (SOFTMAX, TOPK)                     As a fully masked row
Masked expert (TOPK, ``s_i = -inf``)                No rank. The ranks past the last ranked expert hold 0xFFFFFFFF
One valid element                                   SOFTMAX 1.0, TOPK weight 1.0 at rank 0, LAYERNORM ``+0 x P[0] +
                                                    B[0]`` (``B[0]``, but +0 for ``B[0]`` = -0 with a nonnegative
                                                    ``P[0]``, and NaN for an infinite ``P[0]``), RMSNORM
                                                    ``(x (x)w RSQRT((x (x) x) (+) EPS)) (x)w P[0]``
Large logits (``|s_i|`` from 2^32 to 3.4e38)        ``d_i`` taken against the pair ``(m, r)``, so the largest element
                                                    gets ``d = 0`` and the result is as for small logits. A
                                                    difference that overflows gives ``d_i = -inf`` and ``e_i = 0``
Scaled logit beyond the FP32 range                  ``s_i`` is ±inf with ``e_i = +0``, and the element counts as an
                                                    infinite logit. (3e38, 2e38, 0) at SCALE 2 gives (0.5, 0.5, 0)
Logit +inf                                          Every +inf element gets ``d_i = 0``, every other element
                                                    ``e_i = 0``
NaN in a valid element                              SOFTMAX, SOFTMAX_BLOCK, norms and TOPK weights: NaN in the whole
                                                    row. Element-wise operators: NaN in that element
Infinite element in RMSNORM or LAYERNORM            LAYERNORM gives NaN in the whole row. RMSNORM gives NaN at the
                                                    infinite element and ±0 at the finite ones (``g`` = 0)
Row sum of squares above the FP32 range             ``g`` = 0, so RMSNORM and LAYERNORM give ±0 (or ``B[i]``) at
                                                    every finite element, and NaN where ``P[i]`` is infinite
Squares below the FP32 range                        Rounded to +0 in the sum. Sixteen RMSNORM elements of 2^-76 with
                                                    EPS 2^-149 give ``(x_i (x)w RSQRT(EPS)) (x)w P[i]``
Subnormal inputs and results                        Kept. EXP and RECIP results below 2^-126 are rounded twice, to 24
                                                    significant bits by ``fix`` and then by ``ldexp``. A wide result
                                                    reaches the subnormal grid only at the output, in one rounding of
                                                    ``v``. SILU at ``x`` = 0xC2CA469B gives ``y_w`` = -860.5 x 2^-149
                                                    with ``v`` larger in magnitude, so the FP32 output is
                                                    -861 x 2^-149
Wide result below the FP32 range                    Keeps 24 significant bits until the output. RMSNORM of
                                                    ``x_0 = 1.5`` and ``x_i = i x 2^-149`` (``i`` = 1 to 15) with
                                                    ``P[0] = 1``, ``P[i] = 2^127`` and EPS 2^-20 gives element 1 as
                                                    ``g x 2^-22`` rounded, about 6.358e-7. FP8 E4M3 and INT8 outputs
                                                    scale ``y_w`` by OUT_SCALE before the one rounding to FP32
ROTARY result beyond or below the FP32 range        ``dp`` keeps 24 significant bits until the output. With ``a = b`` =
                                                    0x7F3C1440 and ``c_j = s_j`` = 0x3F3504F3, ``b c_j + a s_j`` is about
                                                    3.5355e38, so the FP32 output is 0x7F7FFFFF, and FP8 E4M3 at OUT_SCALE
                                                    2^-126 gives 0x48 (``q`` about 4.156). ``a`` = 0x00000001 and
                                                    ``c_j`` = 0x3EFF0000 with ``b`` = +0 give ``y_w`` = 0.498046875 x
                                                    2^-149 exactly, and at OUT_SCALE 0x7F7FFFFF ``q`` is about 2.375e-7
Wide result next to an overflow threshold          Rounded from ``v`` and saturated. ADD of 0x7F7F8000 and
                                                    0xF13CD620 gives 0x7F7F in BF16, and so does ROTARY with ``a`` =
                                                    0x7F7F8000, ``b = s_j`` = 0x53800000 and ``c_j`` = 1.0, where
                                                    ``y_w`` is the BF16 tie 2^128 - 2^119 and ``v`` lies below it.
                                                    ROTARY with ``a`` = 0x5D118E00, ``b`` = 0x49118E00 and ``c_j =
                                                    s_j`` = 1.0 at OUT_SCALE 0x61E12000 gives ``q`` = 0x7F7FFFFF at
                                                    ``a c_j - b s_j``, where ``y_w x OUT_SCALE`` is the FP32 threshold,
                                                    and so does ADD of 0x7A634F73 and 0xEDA25BEE at OUT_SCALE
                                                    0x449027C4, where it lies above it. MUL with ACT 1, ``x`` = 31 and
                                                    ``x2`` = 0x7D042108 has ``v`` on the FP32 threshold and gives
                                                    0x7F7FFFFF in FP32
Activation below the FP32 range (MUL, ACT 1 or 2)   ``f(x)`` keeps 24 significant bits, so the product with a large
                                                    ``x2`` is as accurate as for a normal ``f(x)``. With ``x2`` =
                                                    0x7F7FFFFF, SiLU at ``x = -131.75`` gives about -2.712e-17 and
                                                    GELU at ``x = -13`` about -3.577e-38
Infinite ``x2`` in MUL with ACT 1 or 2              ±inf for every finite nonzero ``x``, with the sign of ``x`` times
                                                    that of ``x2``. A NaN for ``x`` = ±0 or -inf, and ``x = +inf``
                                                    gives an infinity with the sign of ``x2``
FP8 E4M3 input 0x7E, 0xFE                           ±448. 0x7F and 0xFF are NaN
FP8 E4M3 output at 448, past 448, or infinite       0x7E (0xFE when negative)
INT8 output beyond -128 or 127, or infinite         -128 or 127. NaN gives 0
BF16 output beyond the BF16 range                   0x7F7F or 0xFF7F for a finite wide result, ±inf for an infinite one
=================================================== ===================================================================

9.2.7 Buffers and HBM traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each PU loads P, B, LEN and the positions once per work item into its
activation buffer, as reserved reads, before the first row. The rows are then
processed in units, in order. The sources of a unit (its X and X2 elements,
the states of its rows and, for ROTARY, the table row of its position) land
by reserved reads in one of two 32 KB slots of the accumulator buffer, so
that the next unit loads while the current one computes. The vector core
reads the unit from its slot once per pass and streams the results of the
last pass through the output converters to the write coalescer. No result is
written back to a buffer.

A unit of a row operator holds ``R`` consecutive whole rows, starting at a
row that is a multiple of ``R``. ``R`` is the largest of 16, 8, 4, 2 and 1
for which ``R x roundup(COLS x isize, 64)`` bytes, plus ``64 x ceil(R / 4)``
bytes of states for SOFTMAX_BLOCK, fit one slot, and the last unit holds the
rows that remain. Each pass runs over every row of the unit before the next
pass starts, so the scalar steps of one row overlap the issue of the others.
A unit of an element-wise operator is exactly 2,048 elements of one row, and
the last unit of a row holds the rest. A unit of ROTARY is the largest number
of whole heads that fits in 2,048 elements, and the last unit of a row holds
the rest.

Every byte of X, X2, P, B, LEN, the positions and the states that the
command uses is read exactly once per PU, rounded to whole 64-byte beats,
except the shared X beats of ROTARY below.
The X and X2 bytes of all COLS elements of a row are read whatever its valid
length. The states of a unit's rows are read in the beats that they touch. A
rotary table row is read once for every unit that uses it. ROTARY reads each
unit's X in the beats that the unit touches, so a 64-byte beat that holds the
end of one unit and the start of the next is read by both, as the ``Tld``
term of section 12.2 charges. X is an activation, so this does not touch the
rule that every weight and KV byte is fetched once. The command writes the COLS elements of each Y row (the
TOPK entries for TOPK) and, for SOFTMAX_BLOCK, the 16 state bytes of each
row, and no other byte. With a nonzero Y_LAYOUT the COLS elements are placed as in
section 9.1.7.

9.2.8 Accuracy
~~~~~~~~~~~~~~

The definitions above are bit exact, and the reference model follows them.
Against the real-valued operator computed in float64 from the same inputs,
every operator must be within 1 BF16 ulp on 99.9 % of the elements of every
test and within 2 BF16 ulp on all of them, for inputs in the range given
below. The ulp is that of BF16 at the float64 result, 2^-133 for results
below the smallest normal BF16 value, and an FP32 output counts its distance
to the float64 result in that unit. A NaN or an infinity must be matched
exactly.

An FP8 E4M3 or INT8 element is scored on the FP32 value ``q`` that its
definition encodes (section 9.2.2, ``y_i`` itself for REQUANT), against the
float64 result times OUT_SCALE. Its code must be the encoding of that FP32
value by step 4 of section 8.3. The encoding is not scored, because one
rounding to 3 or 4 significant bits can move a value that lies within a
fraction of an FP32 ulp of a tie by a whole code.

The float64 reference of SILU, GELU and MUL with ACT 1 or 2 forms the
activation as ``x x sigma(t)``, with ``t = x`` for SiLU and ``t = 2 sqrt(2 /
pi) (x + 0.044715 x^3)`` for GELU, ``sigma(t) = 1 / (1 + exp(-t))`` for
``t >= 0`` and ``sigma(t) = exp(t) / (1 + exp(t))`` otherwise. The form
``0.5 x (1 + tanh(...))`` is not used, because its sum cancels for negative
``x``. For MUL with ACT 1 or 2 the float64 reference of a finite ``x2`` is
that activation times ``x2``, which float64 holds without loss for every
result that is scored. With an infinite ``x2`` the reference of a finite nonzero
``x`` is the infinity of the real product, also where the float64 activation
underflows to 0 (SiLU below about -745, GELU below about -22).

For SOFTMAX_BLOCK the float64 reference takes as its maximum the largest of
``m_prev + r_prev`` and the exact products ``x_i x SCALE``, because the
output is not normalized. The written ``m_new`` must be that maximum rounded
to FP32, and ``r_new`` the rest rounded to FP32. TOPK indices must match the
ranking of the exact products exactly.

The target applies to the inputs listed in the table below. Infinite and NaN
inputs are in the range, and their results are matched exactly.

================================= ==============================================================================
Operator                          Range of the accuracy target
================================= ==============================================================================
SOFTMAX, SOFTMAX_BLOCK, TOPK      Every finite ``x_i x SCALE`` rounds to a finite FP32 value
RMSNORM                           The mean of the ``x_i^2`` is at most 2^110, and with EPS added at least 2^-120
LAYERNORM                         Every ``|x_i|`` is at most 2^110. The mean of the squared deviations from the
                                  mean is at most 2^110, and with EPS added at least 2^-120
Every operator                    The float64 result, times OUT_SCALE for FP8 and INT8 output, is infinite, a NaN
                                  or below the overflow threshold of FP32 (of BF16 for BF16 output)
================================= ==============================================================================

Outside this range the definitions still give every bit of the result, and
tests compare such elements with the values that the definitions give (the
cases of section 9.2.6 with squares below or above the FP32 range and scaled
logits beyond it) to the same number of ulps.

9.3 REDUCE
----------

REDUCE adds one block of 64-bit partials from the memory of every member and
writes the sums, scaled and converted, to the memory of the member ROOT. The
body occupies words 3 to 7, and words 8 to 15 are reserved.

====== ======= ======================================================================
Word   Bits    Field
====== ======= ======================================================================
3      15:0    ROWS, 1 to 65535
3      31:16   COLS, 1 to 65535
3      39:32   ROOT, index of the PU that receives the sums
3      41:40   DTYPE of the partials (0 INT8 products, LSB 1, 1 FP8 E4M3 products,
               LSB 2^-18)
3      46:44   OUT_FMT (0 FP32, 1 BF16, 2 FP8 E4M3, 3 INT8, 4 INT64)
3      43:42,  Reserved
       63:47
4      31:0    SCALE, FP32
4      63:32   OUT_SCALE, FP32, used for FP8 and INT8 output
5      63:0    SRC_ADDR, partials, the same local address in every member
6      63:0    DST_ADDR, sums, in ROOT
7      31:0    SRC_STRIDE, bytes between partial rows
7      63:32   DST_STRIDE, bytes between output rows
====== ======= ======================================================================

Partial ``P_p[r, c]`` of member ``p`` is the little-endian 64-bit two's
complement value at ``SRC_ADDR + r x SRC_STRIDE + 8c`` in the memory of
``p``, for ``r < ROWS`` and ``c < COLS``. The sum is

``s[r, c] = sum over the members p of P_p[r, c]``, modulo 2^64.

The sum is exact whenever the true sum lies in [-2^63, 2^63), which holds for
16 members when every partial has a magnitude below 2^59. Partials of the
52-bit accumulator are at most 2^51 in magnitude, so their sums never wrap. A
sum out of range wraps and is not an error. The order of the additions is
free and never changes ``s``.

ROOT writes element ``(r, c)`` at ``DST_ADDR + r x DST_STRIDE + c x osize``,
where ``osize`` is 4, 2, 1, 1 and 8 bytes for OUT_FMT 0 to 4. With INT64 the
element is ``s[r, c]`` itself. Every other format applies steps 1, 2 and 4 of
the GEMM epilogue (section 8.3) with ``acc = s[r, c]``, the LSB of DTYPE,
SCALE in place of X_SCALE and ``y = f1``. Step 3 is left out, so there is no
weight scale and no residual. Only the output bytes are written, with WSTRB
where a beat is partial, and no other PU writes anything.

Each member reads every 64-byte beat of its partial rows that holds an element
exactly once, as weight-class reads (ARID 0). A row whose ``8 x COLS`` bytes
are not a multiple of 64 ends in a partial flit, whose unused lanes are read
but never written. Non-members read and write nothing. The block travels on
the closed ring in both directions at once, split by pseudo-channel. A chunk
is the part of a row that lies in one aligned 256-byte range. The flits of
chunks at addresses with bit 8 equal to 0 travel downstream to ROOT and those
of chunks with bit 8 equal to 1 travel upstream to ROOT, so every member reads
one pseudo-channel for each direction. Each direction is one stream, which
carries its chunks in row order and sets ``last`` on its final flit. A
direction that holds no chunk, for example with ROWS = 1 and COLS up to 32 at
a SRC_ADDR with bit 8 equal to 0, has its stream Idle on every router, and its
read descriptor and converter half are unused. On two PUs both streams run on
the one channel from the other PU to ROOT. That PU interleaves their flits in
any order, and the ``stream`` bit of each flit tells ROOT which half of its
own partials and of the converter lanes the flit belongs to. A REDUCE reads
from HBM, adds on the links and writes from the vector lanes, and uses neither
the activation buffer nor the accumulator buffer.

9.4 BROADCAST
-------------

BROADCAST copies one block of bytes from the memory of the member SRC_PU to
the memory of every member. The body occupies words 3 to 6, and words 7 to 15 are reserved.

====== ======= ======================================================================
Word   Bits    Field
====== ======= ======================================================================
3      15:0    ROWS, 1 to 65535
3      31:16   ROW_BYTES, 8 to 65528, a multiple of 8
3      39:32   SRC_PU, index of the member that holds the block
3      63:40   Reserved
4      63:0    SRC_ADDR, in SRC_PU
5      63:0    DST_ADDR, the same local address in every member
6      31:0    SRC_STRIDE, bytes between source rows
6      63:32   DST_STRIDE, bytes between destination rows
====== ======= ======================================================================

For ``r < ROWS`` and ``b < ROW_BYTES``, every member writes the byte at
``SRC_ADDR + r x SRC_STRIDE + b`` of SRC_PU at ``DST_ADDR + r x DST_STRIDE +
b`` in its own memory. SRC_PU writes its own copy too, unless DST_ADDR equals
SRC_ADDR and DST_STRIDE equals SRC_STRIDE, in which case it writes nothing.
Non-members read and write nothing.

SRC_PU reads each beat of its rows once, as weight-class reads, unless it
is the only member and writes nothing, when it reads nothing. The block
travels along the open chain from SRC_PU towards both chain ends at once, and
every member on the way keeps a copy as the flits pass. A row of ROW_BYTES
that is not a multiple of 64 ends in a partial flit, whose lane mask names
its 8-byte lanes. Each member writes one beat per flit, with WSTRB for a
partial flit. The destination of the command is always HBM. The broadcast
into the activation buffers belongs to the partitioned GEMM policies and will
be specified with them.

9.5 SHIFT
---------

SHIFT passes a block of bytes from every member to the next member of its
group, STEPS times over, and every member writes each block it receives. With
STEPS equal to the group size minus one it is an all-gather. The body
occupies words 3 to 7, and words 8 to
15 are reserved.

====== ======= ======================================================================
Word   Bits    Field
====== ======= ======================================================================
3      15:0    ROWS, 1 to 65535
3      31:16   ROW_BYTES, 8 to 65528, a multiple of 8
3      35:32   STEPS, 1 to 15
3      37:36   TOPO (0 chain ring, 1 mesh rows, 2 mesh columns)
3      38      DIR (0 forward, 1 reverse)
3      63:39   Reserved
4      63:0    SRC_ADDR, the same local address in every member
5      63:0    DST_ADDR, the same local address in every member
6      31:0    SRC_STRIDE, bytes between source rows
6      63:32   DST_STRIDE, bytes between destination rows
7      31:0    DST_STEP, bytes between the blocks received in successive steps
7      63:32   Reserved
====== ======= ======================================================================

The groups and their orders are given below. ``n`` is the number of members
in a group, and member ``i`` of a group is followed by member ``(i + 1) mod
n``.

====== =========================================== ============================================== ===================
TOPO   Groups                                      Order, DIR 0                                   Wrap hop
====== =========================================== ============================================== ===================
0      One group, the members of PU_MASK           Increasing chain position                      Chain ring
1      Each mesh row, every PU a member            Increasing column (E)                          Back W along the row
2      Each mesh column, every PU a member         Increasing row (S)                             Back N along the column
====== =========================================== ============================================== ===================

DIR 1 reverses the order. Block ``B_i`` of member ``i`` is the ``ROWS x
ROW_BYTES`` bytes at ``SRC_ADDR + r x SRC_STRIDE + b``. After the command,
for every step ``j`` from 1 to STEPS, member ``i`` holds block ``B[(i - j) mod n]``
at ``DST_ADDR + (j - 1) x DST_STEP + r x DST_STRIDE + b``. Non-members read
and write nothing. A PU between two consecutive members of a chain group, or
on the wrap hop of a mesh row or column, forwards the stream.

Each member reads its own block once, as weight-class reads, and writes each
received block once, one beat per flit. A member passes on a received block
flit by flit as it arrives (cut-through), not after the whole block. From the
first poisoned flit of a received block on, every flit of that block that the
member passes on is poisoned. A member writes no byte of a poisoned flit. It
keeps every block it will pass on in its activation buffer and sends it from
there, so the blocks it receives are never read back from HBM. An OS-S GEMM
with X_GATHER set gathers its activations with the same shift into the
activation buffers (section 8.14).

9.6 MOE
-------

MOE runs the mixture-of-experts feed-forward block of one decode step for up
to D tokens. It runs in three phases within one command. In the gating phase
GATE_PU computes the top-k experts of every token and their gate weights and
pushes them into the gating table of the distributor. In the expert phase
the distributor dispatches one expert work item for every expert that at
least one token picked, to a PU that holds the expert's weights, and each
item computes the expert's feed-forward output for its tokens, scaled by
their gate weights. In the combine phase the scaled outputs travel to DST_PU,
which adds them per token in FP32 in ascending rank order and writes Y. The
order of that sum is fixed, so Y does not depend on which PU runs an expert.
Sections 6.5, 7.3 and 12.6 give the legality, ordering rules and cycle bound.
In this release a MOE command is checked by the rules of section 6.5, and a
legal one completes UNSUPPORTED before its gating phase.

9.6.1 Body
~~~~~~~~~~

The body occupies words 3 to 14, and word 15 is reserved. ``M`` is TOKENS,
``E`` EXPERTS, ``k`` TOPK_K, ``H`` HIDDEN and ``F`` FFN.

====== ======= ======================================================================
Word   Bits    Field
====== ======= ======================================================================
3      15:0    TOKENS, 1 to D
3      22:16   EXPERTS, 1 to 64
3      27:24   TOPK_K, 1 to 8
3      28      TOPK_ALL, gate weights over all experts (section 9.2.5)
3      29      REPLICA, every expert is also stored on its replica PU
3      30      DTYPE of X, the weights and the hidden activation (0 INT8, 1 FP8 E4M3)
3      34:32   OUT_FMT of Y (0 FP32, 1 BF16, 2 FP8 E4M3, 3 INT8)
3      47:40   GATE_PU, the PU that holds the logits and runs the gating
3      55:48   DST_PU, the PU that combines and writes Y
3      23,     Reserved
       31,
       39:35,
       63:56
4      15:0    HIDDEN, 1 to 16384, the model width
4      31:16   FFN, 1 to 16384, the expert width
4      63:32   GATE_SCALE, FP32, the SCALE of the top-k
5      31:0    X_SCALE, FP32, the activation scale of X
5      63:32   H_SCALE, FP32, the quantization scale of the hidden activation
6      31:0    D_SCALE, FP32, the activation scale of the down projection
6      63:32   OUT_SCALE, FP32, used for FP8 and INT8 output
7      63:0    G_ADDR, gating logits, in GATE_PU
8      63:0    X_ADDR, tokens, in every PU of PU_MASK
9      63:0    W_ADDR, expert blocks
10     63:0    S_ADDR, staging rows, in every PU of PU_MASK
11     63:0    Y_ADDR, in DST_PU
12     63:0    T_ADDR, gating rows, in GATE_PU
13     31:0    G_STRIDE, bytes between logit rows
13     63:32   X_STRIDE, bytes between token rows
14     31:0    Y_STRIDE, bytes between output rows
14     63:32   E_STRIDE, bytes between expert blocks
====== ======= ======================================================================

Logit ``i`` of token ``m`` is the FP32 value at ``G_ADDR + m x G_STRIDE +
4i``. Token ``m`` is the H bytes of DTYPE at ``X_ADDR + m x X_STRIDE``, the
same in every PU of PU_MASK. ``Y[m, n]`` is at ``Y_ADDR + m x Y_STRIDE + n x
osize`` in DST_PU, with ``osize`` the size of OUT_FMT. The staging row of
token ``m`` and rank ``r`` is the ``4H`` bytes at ``S_ADDR + (m x k + r) x
Sr`` with ``Sr = roundup(4H, 64)``.

9.6.2 Gating
~~~~~~~~~~~~

GATE_PU runs TOPK (section 9.2.5) on the logits, with ROWS = M, COLS = E,
SCALE = GATE_SCALE, TOPK_K = k, TOPK_ALL and no valid lengths. It writes the
k entries of token ``m`` (expert index and FP32 weight, in rank order) at
``T_ADDR + 64m``, the layout of the TOPK Y row, and pushes them into the
gating table of the distributor, which holds 32 tokens of 8 ranks, one entry
per cycle. An entry with index 0xFFFFFFFF names no expert and is skipped.
The expert phase starts only once the gating item has finished, the B
responses of its T rows included, so a gating error is known before any
expert item is dispatched. No later command is dispatched before then, so a
long item queued ahead of the gating item on GATE_PU holds the dispatch of
every later command. ``k'm`` is the number of entries of
token ``m`` that name an expert.

9.6.3 Expert placement and layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The home of expert ``e`` is the ``(e mod P)``-th PU of PU_MASK in ascending
index order, and with REPLICA set and ``P >= 2`` its replica is the
``((e + 1) mod P)``-th. The home holds the block of expert ``e`` at
``W_ADDR + floor(e / P) x E_STRIDE`` and the replica at ``W_ADDR + (Q +
floor(e / P)) x E_STRIDE``, with ``Q = ceil(E / P)`` home slots per PU, so a
PU spans ``Q`` slots, or ``2Q`` with REPLICA set. The block holds the gate
projection ``Wg`` and the up projection ``Wu`` (H x F each), the down
projection ``Wd`` (F x H) and their FP32 weight scales, at the offsets below.
``Sg = roundup(Bw(H, F), 256)`` and ``Sd = roundup(Bw(F, H), 256)``, where
``Bw(K, N)`` is the size of a K x N tensor in the OS layout of section 8.4.
Every expert projection runs OS. At ``Me <= 8`` both dataflows are bound by
the weight stream, and OS needs no K tiles, which the rule of section 8.6
would bring for the usual widths (F above 1.5 H).

=========== =============================================== ========================================
Part        Offset in the block                             Content
=========== =============================================== ========================================
``Wg``      0                                               H x F weights, ``K = H``, ``N = F``
``Wu``      ``Sg``                                          H x F weights
``Wd``      ``2 Sg``                                        F x H weights, ``K = F``, ``N = H``
``WSg``     ``2 Sg + Sd``                                   F scales
``WSu``     ``2 Sg + Sd + roundup(4F, 256)``                F scales
``WSd``     ``2 Sg + Sd + 2 x roundup(4F, 256)``            H scales
=========== =============================================== ========================================

The block is ``Se = 2 Sg + Sd + 2 x roundup(4F, 256) + roundup(4H, 256)``
bytes. The expert table of the distributor is this rule evaluated for
PU_MASK at decode, so it needs no registers. An expert item of expert ``e``
is placed on its home, or on its replica when the throttle flag of the home
is 1 and that of the replica is 0 at dispatch. An expert item is
placement-free in the sense of section 14.5, because X is in every PU of
PU_MASK and its output goes to DST_PU.

9.6.4 Expert items
~~~~~~~~~~~~~~~~~~

The tokens of expert ``e`` are the tokens ``m`` with an entry of index ``e``,
in ascending order, and ``Me`` is their number. The k experts of a token are
distinct, so ``Me <= M`` and no token is ever dropped for capacity. An
expert that no token picks gets no item, and none of its bytes is read. Each
PU receives its items in ascending expert index and runs them in that order.
The distributor dispatches one item per cycle and never waits for one PU
while another has room, so a full queue delays only the items of its own
PU. An item carries the expert index, the token mask and, per token, the
rank and the FP32 gate weight. Row ``i`` of the item is token ``t(i)``, the ``i``-th
of its tokens, with rank ``r(i)`` and gate weight ``w(i)``. The item computes

1. ``g[i, n]``, steps 1 to 3 of section 8.3 without a residual for the GEMM
   of the gathered rows ``X[t(i)]`` with ``Wg``, with X_SCALE and ``WSg``,
2. ``u[i, n]`` in the same way with ``Wu`` and ``WSu``,
3. ``a[i, n] = fS(g[i, n]) (x)w u[i, n]``, the wide result of the MUL of
   section 9.2.5 with ACT 1,
4. ``h[i, n]``, the encoding of the wide ``a[i, n]`` in DTYPE by the output
   conversion of section 9.2.2 with OUT_SCALE = H_SCALE,
5. ``o[i, j]``, steps 1 to 3 of section 8.3 for the GEMM of ``h`` with
   ``Wd``, with X_SCALE = D_SCALE and ``WSd``, and
6. ``p[i, j] = o[i, j] (x) w(i)``,

for ``n < F`` and ``j < H``. It writes row ``p[i]`` as FP32 to the staging row
of token ``t(i)`` and rank ``r(i)`` in its own memory. The token rows are read
from HBM once per item into the activation buffer from its byte 0, and ``h``
is placed after them, from byte ``Ah = roundup(M x roundup(H, 64), 256)``, so
that it never overwrites a token row that a later tile still reads. The
command completes UNSUPPORTED before its gating phase when ``Ah + M x
roundup(F, 64)`` is above 65536 bytes or ``2 x roundup(4F, 64) + roundup(4H,
64)`` is above 32768 bytes.

9.6.5 Combine
~~~~~~~~~~~~~

DST_PU forms each output row as

``y = p(m, 0)``, then ``y = y (+) p(m, r)`` for ``r = 1`` to ``k'm - 1``,

where ``p(m, r)`` is the staging row of token ``m`` and rank ``r``, and
writes ``Y[m, j]`` as ``y[j]`` converted by step 4 of section 8.3 with
OUT_FMT and OUT_SCALE. A token with ``k'm = 0`` gets a row of +0 encodings.
The ranks of one token are always added in ascending order, whatever PU ran
each expert.

The combine phase is a collective (section 9) whose commit follows the
dispatch of the last expert item. Its segments are the staging rows in the
order of tokens and then ranks, each ``ceil(4H / 64)`` flits, and every
segment travels downstream along the chain ring from the PU that ran its
expert to DST_PU. The distributor derives from the gating table, at the
commit, a fixed schedule for every router: the list of segments that leave
it downstream, in the global order, each marked as its own or as forwarded
from upstream. A router sends its own segment only after it has forwarded
every earlier segment of its list, holding a later upstream segment in its
input buffer through the credits meanwhile, so the segments reach DST_PU one
after another in order and no request travels back. A row of DST_PU itself
is read from its own memory in its turn. A PU reads its staging rows once,
as weight-class reads, in its schedule order and ahead of its turns. DST_PU
keeps ``y`` in its accumulator buffer, so the command completes UNSUPPORTED
before its gating phase when ``4H`` is above 32768 bytes.

Every router runs its schedule to its end whatever the state of its PU. A
source whose item for the combine is cancelled or failed sends each of its
segments in turn with every flit poisoned and reads nothing for them, and a
DST_PU whose item is cancelled or failed still sinks every flit and writes
nothing. The schedule uses only the forward, source and sink roles of the
routers with fixed block counts, as SHIFT does (Microarchitecture, section
8.10).

9.6.6 Edge cases
~~~~~~~~~~~~~~~~

The cases below follow from the definitions and are listed for verification.

========================================= =====================================================================
Case                                      Result
========================================= =====================================================================
TOPK_K of 1 without TOPK_ALL              Every weight is 1.0, so ``Y`` row ``m`` is the output of its one expert
TOPK_K of 1 with TOPK_ALL                 The weight is the softmax probability of the expert over all experts
TOPK_K of 8                               Up to 8 staging rows per token, added in rank order
Expert that no token picks                No item and no read of its block
Every token picks one and the same expert One item with ``Me = M`` on one PU. The others only forward
All logits of a token -inf                ``k'm = 0``, and the Y row is +0
NaN logit of a token                      Every gate weight of the token is NaN (section 9.2.5), and so is ``y``
Expert home throttled, replica not        The item runs on the replica, with the same Y
========================================= =====================================================================

9.6.7 Errors
~~~~~~~~~~~~

An error of the gating item (an HBM or ECC error on GATE_PU, a T-row write
error or a critical temperature) fails the command before any expert item is
dispatched, and the combine is not committed. Once the gating item has
finished without error, the distributor dispatches every expert item and
commits the combine, whatever happens to the items. An error of an expert
item fails that item with its code as for a GEMM, the other expert items run
to their end, and the combine runs to its last flit. Every staging row of
the failed item is sent poisoned, the rows of the other items of the same PU
are sent clean, and DST_PU writes no byte of a token with a poisoned row and
reports link poison. ERR_PU_MASK therefore holds the failing PU and DST_PU
(DST_PU alone when it is the failing PU), ERR_CODE, ERR_ADDR and the error
record follow the rule of section 9, and the Y rows, T rows and staging rows
of a FAILED or ABORTED MOE are unspecified.

The watchdog of a MOE counts from the cycle in which its gating item leaves
the queue of GATE_PU, and it covers all three phases. At expiry before the
combine is committed, every dispatched item is cancelled and nothing more is
dispatched or committed. At expiry after the commit, every unfinished item,
the combine items included, is cancelled, and the routers run the schedule to
its end with poisoned flits as section 9 describes. An abort or engine reset
before the combine is committed cancels the dispatched items and commits
nothing, and after the commit it acts as the watchdog does.

The counters of section 5.2 count the gating item as a VECTOR item and each
expert item as a GEMM item with the steps of its three GEMMs. The combine
item of a PU counts as a collective item, whose bytes read are its staging
rows, and DST_PU counts the bytes of Y it writes. Flits on the links are not
counted.

10 Errors and abort
===================

The first error of a command marks it FAILED. The errors are an HBM read or
write error response (SLVERR or DECERR), an uncorrectable ECC error in a PU
buffer, an illegal command, the watchdog and a critical temperature (section
14.4). After the error the block does the following.

1. It stops fetching and sets STATUS.ERR_HALT.
2. It cancels every later command that is already dispatched. Their PUs drop
   queued items and stop running ones at the next burst boundary.
3. It retires earlier commands normally.
4. It retires the failed command with its error code, and every later fetched
   command that has not failed itself with status ABORTED.
5. It pushes one error record to the error log and sets IRQ_STATUS.ERROR.

The other work items of the failed command are not cancelled. They run on,
and each of them can report an error of its own. A work item reports at most
one error, the first it meets, so ERR_PU_MASK lists every PU that reported an
error for the command. ERR_CODE, ERR_ADDR and the PU of the error record all
come from one report, chosen by the rule below whatever the order in which
the reports arrive.

* The lowest PU that reported an error other than link poison.
* Else the watchdog, as an error of PU 0xFF.
* Else the lowest PU that reported link poison (0x09).

ERR_ADDR is the local address of the failing burst of that PU for an HBM
error and 0 for any other code. The fields are fixed and the error record is
pushed once every work item of the command has finished, and for a collective
when it retires. The record of an illegal command names PU 0xFF. A gathering
GEMM lists fewer PUs in ERR_PU_MASK (section 8.14).

The status of a command is fixed by the order in which the command processor
takes the reports, which can differ from the order in which the PUs met the
errors. A cancelled command retires ABORTED with ERR_CODE, ERR_PU_MASK and
ERR_ADDR of 0 and pushes no error record, even when one of its items reports
an error after the cancel, for example one that it met before the cancel
reached its PU. A command that has failed keeps FAILED, its fields and its
record when an earlier command fails after it, so the error log holds the
records in the order of the failures.

The watchdog of a command counts the cycles from its dispatch while one of
its work items has not finished (WATCHDOG, section 5.1, and for a collective
section 9), and keeps counting after the command has failed. At expiry the
block cancels every unfinished work item of the command. A command that had
not failed fails with code 0x07, sets STATUS.ERR_HALT and aborts every later
command as any error does, and by the rule above an error that one of its
PUs reports before the retire gives the fields instead. A command that had
failed keeps its fields and its error record, and its expiry cancels only
its own items. It neither sets STATUS.ERR_HALT again nor aborts any command,
because the later commands fetched before CTRL.CLEAR_ERROR were aborted at
its failure and those fetched after it have not started (see below). A work
item stopped by the expiry reports no error unless it had already met one,
so ERR_PU_MASK names exactly the PUs whose items met an error before the
cancel reached them. The record follows once the stopped items have drained,
so an item whose AR or write burst is never accepted keeps the command from
retiring, and only ``rst_ni`` then recovers the block.

A stopped work item drains its outstanding AXI transactions. Outstanding
reads are accepted with RREADY high and their data discarded. Started write
bursts are completed with all their W beats, with the strobes they were
started with, and their B responses are awaited. HBM data written by a
FAILED or ABORTED command is unspecified within its Y block, and nothing
outside its Y block is written. The Y block of a VECTOR with a nonzero
Y_LAYOUT is the 128 bytes of its KV entry, so the other tokens of a panel
keep their values.

Writing CTRL.CLEAR_ERROR leaves the halt. Fetching resumes at CMD_HEAD, and
commands that were fetched and aborted are not fetched again. While a
command that has failed still has an unfinished work item, the next fetched
command waits and is not dispatched, so that a later expiry of the failed
command can cancel none of its items. It is dispatched once every item of
the failed command has finished or been stopped by its watchdog. Because
commands retire in order, this delays no completion record.

An error record holds the code, the opcode, the PU, the sequence number and
the address of the rule above. The log holds 16 records. When it is full,
new records are dropped and counted in ERR_OVERFLOW. A newer failure or an
engine reset pushes a record that still waits for the items of its command
at once, with the fields merged so far.

Corrected single-bit ECC errors are counted in ECC_CORRECTED and do not fail
a command.

11 Interrupts and MSI
=====================

IRQ_STATUS bits are set by the events in the table. Software clears a bit by
writing 1 to it.

============== =================================================================================
Bit            Set when
============== =================================================================================
COMPLETION     The records retired since COMPLETION was last set reach IRQ_COAL_COUNT, or
               IRQ_COAL_TIMER (nonzero) cycles have passed since the first such uncounted record,
               or a command with the IRQ bit retires
ERROR          A command fails
THERMAL        A thermal flag of any PU changes, in either direction (section 14.2)
MSI_ERROR      An MSI write gets a response other than OKAY
CPL_FULL       Retirement waits on a full completion ring
============== =================================================================================

For every bit of ``IRQ_STATUS & IRQ_MASK`` that goes from 0 to 1, one MSI
write of MSI_DATA to the address ``{MSI_ADDR_HI, MSI_ADDR_LO}`` is sent.
Causes that rise while an MSI is outstanding are merged into one further MSI.

12 Cycle model
==============

The cycle count of a command runs from the APB write of CMD_TAIL that makes
it visible to the last beat of its completion record. The HBM model used for
the bounds has a read latency ``Lr`` from the AR handshake to the first R beat
(150 cycles for the targets, any value up to 200 in tests), a write-response
latency ``Lb`` of 60 cycles from the last W beat to B, full rate of one beat
per cycle per port, and no refresh.

For a GEMM submitted to an idle block, the bound uses the symbols of section
8.6 on the PU with the largest shard:

``T = 64 + Tres + 2 Lr + Tsteps + (2D + 32) + Ttail + Lb + 64``

A tile is the C output columns that the array computes at once. While one
tile computes, the results of the previous tile move into the accumulator
buffer (an OS tile drains D rows) and its epilogue runs on the 16 vector
lanes. A tile therefore takes the longest of its compute and ``Twr +
Tlane``, and an OS tile at least ``R + D``, the time from its last step
until its last PE has captured the results, because the array takes the
next tile's last step only once those results can leave the capture
registers.

The results of a tile are written to the buffer at priority, and a write
can hold every bank that the epilogue reads. An OS drain beat writes one
whole buffer row, and an IS block write puts one word of each of up to eight
logical rows in every bank. The epilogue reads one 16-lane vector of lanes
per cycle, so it cannot read while the results of the next tile are written.
``Tlane`` also charges a cycle for each read of weight scales and, with
RESIDUAL_EN, of residual, which can meet the lane read of the same cycle in
a bank. This cost follows from the width of the result writes and of the
buffer ports and is structural, so the bound charges the writes and the
reads one after the other instead of sharing the buffer rate between them.
The drain and epilogue of the last tile are the ``(2D + 32)`` and ``Ttail``
terms.

The terms are defined in the table, with ``rsize`` the residual element size
(counted only with RESIDUAL_EN) and ``osize`` the output element size, in
bytes.

=========== ==================================================================================================
Term        Value
=========== ==================================================================================================
``Tres``    ``ceil(Bres / 128)``, with
            ``Bres = M x roundup(K, 64) + roundup(4 Ns, 64) + (RESIDUAL_EN ? M x roundup(Ns x rsize, 64) : 0)``
``Tepi``    ``M x ceil(C / 16)``, the epilogue cycles of one tile
``Twr``     OS: ``M x C / D``, the drain beats of one tile that write the buffer.
            IS: ``ceil(C / 4) x ceil(M / 8)``, the block writes of one tile
``Tlane``   ``Tepi + ceil(C / 16) + (RESIDUAL_EN ? Tepi : 0)``, the epilogue read cycles of one tile
``Tsteps``  OS: ``max(Kp + (Nt - 1) x Ttile, ceil(Pn x Kp x D / 128))`` with ``G = C / D`` panels per tile,
            ``Pn = ceil(Ns / D)`` panels, ``Nt = ceil(Pn / G)`` tiles and
            ``Ttile = max(Kp, R + D, Twr + Tlane)``
``Tsteps``  IS: ``(Nt - 1) x Ttile + (Np - (Nt - 1) x C) x S`` with ``Np = roundup(Ns, 8)``,
            ``S = max(1, R / 16)``, ``Nt = ceil(Ns / C)`` tiles and ``Ttile = max(C x S, Twr + Tlane)``
``Ttail``   ``ceil(R x min(C, Ns) / 16) + ceil(M x roundup(min(C, Ns) x osize, 64) / 64)``
=========== ==================================================================================================

An IS item with K > C and an item with chunked activations (sections 8.8
and 8.9) use the terms below instead, with ``Nc`` the number of chunks and
``Ng`` the number of tile groups (both 1 without chunks), ``Kt`` and ``S_K``
of section 8.8 and ``Kx`` of section 8.9.

=========== ==================================================================================================
Term        Value
=========== ==================================================================================================
``Tres``    ``ceil(Bres / 128)`` as above, with X counted ``Ng`` times in ``Bres``
``Twait``   ``(Ng x Nc - 1) x (Lr + 32)``, the chunk loads that wait for their half
``Tpass``   ``Tpass(w) = max(w x S_K, 4D)``, one pass of an output tile of width ``w``
``Tsteps``  IS with K > C: ``Kt x ((Nt - 1) x Tpass(C) + Tpass(Np - (Nt - 1) x C)) + Twait``
            with ``Np = roundup(Ns, 8)`` and ``Nt = ceil(Ns / C)``
``Tsteps``  OS with chunks: ``max(Nt x ((Nc - 1) x Kx + Tlast), ceil(Pn x Kp x D / 128)) + Twait``
            with ``Pn``, ``Nt`` and ``G`` as for OS above,
            ``Tlast = max(Kp - (Nc - 1) x Kx, R + 3D + 1, Tepi, Tacc, 2D + Tread)``,
            ``Tacc = ceil((24 x M x C + 4 x C + rsize x M x C) / 256)`` and
            ``Tread = ceil((8 x M x C + 4 x C + rsize x M x C) / 128)``
=========== ==================================================================================================

The drain term ``(2D + 32)`` becomes ``(3D + 32)`` for an OS item with
chunks, because its last drain adds to the lanes of its slot, which takes a
read and a write of each row. The other terms are unchanged, and ``Tres``
counts the port time of every chunk load. ``Twait`` covers each chunk load
that can start only when the array frees its half (section 8.9), which can
leave the array waiting for up to one read latency at a chunk boundary. In an IS pass the epilogue and buffer traffic of the
previous tile fit within the 4D cycles of the pass (section 8.8). ``Tlast`` is
the time of a tile on the last chunk, which has its drain with accumulation
(a tile of at least ``R + 3D + 1`` steps never waits for it), its epilogue
and 24 bytes of buffer traffic per element (the lane read, the sum written
and read back by the epilogue). The drain holds every bank for 2D cycles,
and the epilogue reads of lanes, scales and residual, at up to 128 bytes
per cycle, cannot overlap it, which gives the last term. Earlier chunks are ``Kx`` steps long, at
least 1,024, which covers their drains and their 16 bytes per element.

A GEMM with X_GATHER set (section 8.14) adds a gather term, and its reserved
reads are the member's own slice, scales and residual. They are charged on
the busier read port, because a slice row of 256 bytes or less sits in one
pseudo-channel:

``T = 64 + Tres + 2 Lr + Tsteps + (2D + 32) + Ttail + Lb + 64 + Tag``

``Tres = max(R0, R1)``, where ``Rp`` is the number of 64-byte beats of those
reads whose address has bit 8 equal to ``p``, on the PU with the most.

``Tag = 4 Hs + 32 + (P - 1) x max(0, Sg - Ks)``, with ``Sg = max(F, 4 Hs +
16)`` the cycles of one gather step, ``F = M x Ks / 64`` the flits of one
slice and ``Hs`` the largest number of hops along the ring from a member to
the next member (1 when every PU is a member). A slice of ``Ks`` columns
keeps the array busy for ``Ks`` steps, so the gather delays the array only by
its first step when it runs faster than the array consumes slices. For the
projection of section 13 (``Ks`` = 256, ``F`` = 32, ``Hs`` = 1, BF16 output,
X_STRIDE 320), each port carries 16 beats of X and 8 of scales, so ``Tres``
is 24, ``Tag`` is 36 and the bound is 8,932 cycles. With an FP32 residual the
same body has a bound of 8,996, and with FP32 output and an FP32 residual
9,028, above the target.

NOP, BARRIER and SEMAPHORE on an idle block are bounded by 200 cycles, and so
is a command that completes UNSUPPORTED or FAILED as illegal. For a sequence
of commands submitted together, the bound is the sum of their bounds.

12.1 Collective bounds
----------------------

The bounds below apply to REDUCE, BROADCAST and SHIFT. For a collective
submitted to an idle block, with ``P`` = ``num_pu``,

``T = 64 + Lr + 4 H + Tstream + 48 + Lb + 64``

The first 64 cycles cover fetch, decode and the commit, and the last 64 the
completion events and the record, as for GEMM. Each hop takes at most 4
cycles. The 48 cycles cover the weight FIFO, the router's local stage, the
adder and converter lanes at ROOT and the write assembly. ``H`` and
``Tstream`` are given in the table.

=========== ========= ==============================================================
Command     ``H``     ``Tstream``
=========== ========= ==============================================================
REDUCE      ``P - 1`` ``max(Fd, Wb, Tr)``
BROADCAST   ``P - 1`` ``max(F, Tr)``
SHIFT       ``Hs``    ``max(F, Tr, 4 Hs + 16) + (STEPS - 1) x max(F, 4 Hs + 16)``
=========== ========= ==============================================================

The terms are defined as follows.

=========== ==================================================================================================
Term        Value
=========== ==================================================================================================
``F0, F1``  REDUCE: flits of the chunks (section 9.3) whose address has bit 8 equal to 0 and to 1. Chunk ``k``
            of a row holds ``e = min(32, COLS - 32k)`` elements in ``ceil(e / 8)`` flits
``Fd``      ``max(F0, F1)`` for ``P >= 3``, ``F0 + F1`` for ``P = 2``
``Wb``      Sum over all chunks of ``ceil(e x osize / 64)``, the write beats of the output
``F``       ``ROWS x ceil(ROW_BYTES / 64)``
``Hs``      TOPO 0: the largest number of hops along the ring from a member to the next member (1 when
            every PU is a member). TOPO 1 and 2: the group size minus 1, the length of the wrap hop
``Bp``      The largest number of read bursts that one member issues on one read port. A burst holds the
            beats of one row within one aligned 256-byte range, so a REDUCE chunk is one burst
``Tr``      ``ceil(Bp / 64) x (Lr + 1)``, the reads of that port under the limit of 64 outstanding bursts
=========== ==================================================================================================

The ``Tr`` term matters for short rows. Rows or chunks of 128 bytes or less
leave a port below one beat per cycle once 64 bursts are outstanding. The DMA
issues at most one burst per cycle over both ports of a PU, which needs no
term of its own, because every REDUCE chunk adds at least one beat to ``Wb``
and every BROADCAST or SHIFT burst at least one flit to ``F``. The
bounds hold for ``Lb`` up to 60, because a write engine with 64 outstanding
bursts then issues one one-beat burst per cycle (section 3.4). The SHIFT term
``4 Hs + 16`` assumes that the activation buffer never delays a member's sink
or source, which the Microarchitecture (section 8.6) ensures.

The reduce target of the requirements, 16 partial blocks of 8x1024 values
reduced to one PU within 1,200 cycles on ``GnCfgFull`` at ``Lr`` = 150, is the
REDUCE with ROWS = 8, COLS = 1024, SRC_STRIDE = 8192 and FP32 output. It has
``F0 = F1 = 512``, ``Wb = 512`` and ``Bp = 128`` (``Tr = 302``), so its bound
is
``64 + 150 + 60 + 512 + 48 + 60 + 64 = 958`` cycles for every ROOT and every
member set. On the two-PU configurations the same block has ``Fd = 1024`` and
a bound of 1,414 cycles.

A collective that follows another collective waits for it to end on every
router, and a collective work item on a PU waits for the earlier items of that
PU, so for commands submitted together the bound is again the sum of their
bounds.

12.2 Vector bounds
------------------

The bound below applies to the VECTOR operators that are built (section
9.2). A legal VECTOR whose operator is not built completes UNSUPPORTED within
200 cycles. For a VECTOR command
submitted to an idle block, the PU with the most work gives

``T = 64 + Lr + Tpre + Tld(0) + sum over u < U - 1 of max(Tu(u), Lr + Tld(u + 1)) + Tu(U - 1) + 16 + Lb + 64``

where the units ``u`` = 0 to ``U - 1`` are those of section 9.2.7, in order.
The first 64 cycles cover fetch, decode and dispatch and the last 64 the
completion record, as for GEMM, and the 16 cycles cover the output
converters and write assembly of the last unit. With Y_LAYOUT 1 the 16 cycles become
80, because a column entry takes 64 write beats. A unit's sources load while
the previous unit computes, so each step is the longer of the two. The terms
are defined in the table.

=========== ==================================================================================================
Term        Value
=========== ==================================================================================================
``Tpre``    ``ceil(Bpre / 128)``, with ``Bpre`` the bytes of P, B, LEN and the positions that the command uses,
            each rounded up to a multiple of 64
``Tld(u)``  ``ceil(Bu / 128)``, with ``Bu`` the bytes of the 64-byte beats that unit ``u``'s X and X2 elements
            and the states of its rows touch and, for ROTARY, ``64 x (ceil(4 HEAD_DIM / 64) + 1)`` bytes for
            its table row, or ``4 HEAD_DIM`` when that is a multiple of 64. For ADD and MUL, ``Bu`` is twice
            the larger of the beats of X and of X2, because each source lands through its own read port
``Tu(u)``   ``R x max(S x G, Lrow) + (Np - 1) x max(0, Lg - (R - 1) x G) + Lt``, with ``R`` the rows of the
            unit (1 for element-wise operators and ROTARY), ``G = ceil(e / 16)`` for ``e`` the elements of
            one of its rows, and ``S``, ``Np``, ``Lg``, ``Lt`` and ``Lrow`` from the table below
=========== ==================================================================================================

``S`` is the number of lane issue cycles per 16 elements, summed over the
passes, and ``Np`` the number of passes. ``Lg`` is the latency from the last
issue of a row in one pass to the first issue of that row in the next, which
covers the reduction tree and the scalar step. It is hidden when the other
rows of the unit take at least as long to issue. ``Lt`` is the latency of
the last pass to the output converters, and ``Lrow`` the per-row scalar step
of TOPK, which overlaps the next row. For TOPK, ``S`` = 16 because the
streaming top-k unit takes one candidate per cycle. The values are given per
operator.

================= ========= ==== ====== ====== ======
OP                ``S``     Np   ``Lg`` ``Lt`` Lrow
================= ========= ==== ====== ====== ======
SOFTMAX           5         3    96     128    0
SOFTMAX_BLOCK     3         2    80     96     0
RMSNORM           3         2    96     96     0
LAYERNORM         14        3    160    128    0
SILU              3         1    0      128    0
GELU              6         1    0      128    0
ROTARY            4         1    0      64     0
DEQUANT           1         1    0      64     0
REQUANT           1         1    0      64     0
ADD               1         1    0      64     0
MUL, ACT 0        1         1    0      64     0
MUL, ACT 1        4         1    0      128    0
MUL, ACT 2        7         1    0      128    0
TOPK              16        1    0      192    64
TOPK, TOPK_ALL    18        2    96     192    64
================= ========= ==== ====== ====== ======

The bound assumes that during a VECTOR work item only the DMA landing ports
and the vector core use the accumulator buffer, and that no read of the work
item finds a correctable error. The landing ports write only the banks of
the slot that is loading and the lane read port reads only those of the slot
that computes (Microarchitecture, section 7.2), so the lane read is granted
in the cycle it asks and no wait is charged. Each corrected error adds at
most two cycles, the scrub of its row.

One attention block of a GQA group is SOFTMAX_BLOCK on 8 rows of 256 FP32
scores. The rows fill one unit (``R`` = 8, ``G`` = 16), so
``Tu = 8 x 48 + max(0, 80 - 112) + 96 = 480`` cycles, within the 512 cycles
in which the array streams the block's 32 KB of K and 32 KB of V at 128 bytes
per cycle. The same block as eight one-row units would take
``8 x (48 + 80 + 96) = 1,792`` cycles.

An element-wise operator loads one unit ahead, so each of its units after
the first takes at least ``Lr + Tld(u + 1)`` cycles. With ``Lr`` = 150,
ADD of 8 rows of 4,096 FP32 values to FP32 values has 16 units of 16 KB and
a bound of 4,844 cycles, where the port time of its 256 KB is 2,048 cycles.
TOPK of 8 rows of 64 experts, one decode batch of MoE gating, is one unit
and has a bound of 1,074 cycles.
12.3 Throttled bounds
---------------------

A command whose PUs include one with its throttle flag set in any cycle
between the command's CMD_TAIL write and its record has a throttled bound.
With ``N`` the lowest THERM_DUTY in effect in those cycles and

``thr(x) = ceil(16 x / N) + 16``

the bound of section 12 or 12.1 changes as follows. The PUs of a collective
are every PU (section 9).

=========================== ==========================================================
Command                     Throttled bound
=========================== ==========================================================
GEMM                        ``Tres`` and ``Tsteps`` replaced by ``thr(Tres)`` and
                            ``thr(Tsteps)``, ``Tag`` unchanged
ATTENTION                   ``Tq`` and ``Tsteps`` replaced by ``thr(Tq)`` and
                            ``thr(Tsteps)``
REDUCE, BROADCAST, SHIFT    ``Tstream`` replaced by ``thr(Tstream)``
Partitioned GEMM            ``Tres``, ``Tbc`` and ``Tsteps`` of each member replaced by
                            ``thr(Tres)``, ``thr(Tbc)`` and ``thr(Tsteps)``
MOE                         ``Tgate`` and each ``Texp`` replaced by ``thr(Tgate)`` and
                            ``thr(Texp)``
Any other command           Unchanged
=========================== ==========================================================

The bound holds whenever the flag is set or cleared during the command, and
for commands submitted together the sum rule of section 12 applies. A
command that fails because a critical flag took effect ``c`` cycles after its
CMD_TAIL write retires within ``max(T, c + Lr + Lb + 400)`` cycles, where
``T`` is its bound without the failure.

12.4 Attention bounds
---------------------

The bound below applies to ATTENTION once it is built. In this release it
completes UNSUPPORTED within 200 cycles. For an ATTENTION command submitted
to an idle block, every PU of PU_MASK has the same work, and

``T = 64 + Tq + 2 Lr + Tsteps + Ttail + Lb + 64``

The first 64 cycles cover fetch, decode and dispatch and the last 64 the
completion record, as for GEMM. ``Tq`` is the load of Q and the valid
lengths, and the second ``Lr`` covers the weight-class reads that the hold
rule keeps back until Q has landed, as in the GEMM bound. ``Tsteps`` is the
array time and ``Ttail`` the end of the last block, normalization and the
output writes. The terms are defined in the table, with ``nb`` the tokens of
block ``b``, ``R`` the rows and ``G = ceil(HEADS / 32)`` the head groups.

=========== ==================================================================================================
Term        Value
=========== ==================================================================================================
``Tq``      The larger of the beat counts of the two read ports for the Q rows (two beats per row) and, with
            LEN_EN, the beats of the valid lengths, with each beat on the port that bit 8 of its address selects
``Tsteps``  ``max(Tarr, ceil(Bkv / 128))``, with ``Bkv`` the bytes of K and V read (section 9.1.5)
``Tarr``    The sum of the tile times in the order below, plus ``bub(b) = max(0, Dsm - gap(b))`` for every
            block
``gap(b)``  The sum of the tile times between the QK tiles of block ``b`` for its first head group and its
            first PV tile
``Ttail``   ``(2D + 32) + 2 ceil(128 x HEADS / 16) + 96 + 2 x osize x HEADS``
=========== ==================================================================================================

The array runs the tiles in the order QK(0), then QK(b) and PV(b - 1) for
``b`` = 1 to NB - 1, then PV(NB - 1). For an MQA group each QK(b) and PV(b)
stands for the tiles of its G groups in group order. The tiles and their
times are given below.

====== ========= ============================================== ================================================
Group  Tile      Work                                           Time
====== ========= ============================================== ================================================
GQA    QK(b)     IS, 8x128 shape, Q stationary, one token       ``roundup(nb, 2)``
                 per step
GQA    PV(b)     OS, 8x128 shape, one token per step            ``roundup(nb, 2)``, and at least ``R + 2D + 1``
                                                                (73) when it follows another PV tile
MQA    QK(b)     OS, 32x32 shape, ``ceil(nb / 32)`` tiles of     ``128 x ceil(nb / 32)`` per group
                 32 tokens and 128 steps
MQA    PV(b)     OS, 32x32 shape, four d-slices of 32           ``4 x max(roundup(nb, 8), R + 2D + 1)`` per
                                                                group, with ``R + 2D + 1`` = 97
====== ========= ============================================== ================================================

``Dsm`` is the time from the last step of a QK tile to the first P value of
its block that the array can take. It covers the score pipeline out of the
array, the running maximum, the vector-core step of section 9.1.3 and the
write of P to the activation buffer, and it is 192 cycles for GQA and 288
for MQA, where the scores leave the array by an OS drain. Only a block
whose gap is shorter than ``Dsm`` waits, which happens for one-block
contexts and for a short last block.

The bound assumes that the vector core keeps pace with the array, which it
does with a margin. A GQA block of 256 tokens needs 128 lane issue cycles for
its P values and 64 for its combine against 512 array cycles, and an MQA
block of one group needs 128 and 256 against 644. It also assumes that the
scores, the PV drain and the vector passes find the accumulator buffer free
as Microarchitecture section 7.6 arranges, and that no read finds a
correctable error.

The attention target of the requirements is the GQA group of 8 heads on one
FP8 KV head of 4,096 tokens on one PU at ``Lr`` = 150, with Q rows at a
stride of 128 bytes. It has NB = 16, ``Bkv`` = 1 MiB, ``Tq`` = 8 and every gap
at least 256 cycles, so no block waits. Its budget is given below for FP32 output, the widest.

================================================= =========
Part                                              Cycles
================================================= =========
Fetch, decode and dispatch                        64
Q load, ``Tq``                                    8
Read latency and the reads kept back, ``2 Lr``    300
K and V stream, 32 tiles of 256 steps             8,192
Last PV drain, ``2D + 32``                        96
Last combine and the output pass                  128
Normalization and converter latency               96
Output writes, 64 beats                           64
Write response, ``Lb``                            60
Completion record                                 64
Total                                             9,072
================================================= =========

The total is within the target of 9,400 cycles by 328 cycles. The stream
alone is 8,192 cycles, and every other term is paid once per command. With
BF16 output the bound is 9,040 cycles.

12.5 Partitioned GEMM bounds
----------------------------

For a GEMM with IS-S, OS-ST or IS-ST over two or more PUs, submitted to an
idle block, the bound is

``T = 64 + max over members (Tres + Tbc + Tsteps) + Tcpl + 2 Lr + (2D + 32) + 4 Hr + Fr + 48 + Lb + 64``

with ``Tsteps`` of section 12 for the member's own shard (K and ``Ns`` of
the shard, the residual counted in ``Tlane`` only on a root) and the terms
below. The bound does not credit the overlap of the reduction with the
steps, which the Microarchitecture allows. The members are coupled through
their four result slots during the whole item, because a member can reuse a
slot only once the reduction has taken the same tile from every member. The
term ``Tcpl`` charges that coupling as the largest difference between the
start times of the members plus one reduction latency. It is derived from
this argument and not proved. The 48 cycles cover the adders, the
epilogue lanes and the write assembly at the root, as for REDUCE.

=========== ==================================================================================================
Term        Value
=========== ==================================================================================================
``Tres``    ``ceil(Bres / 128)`` of section 12, with ``Bres`` counting only what the member reads: its X slice
            if it is a head or an IS-S member, and the weight scales and residual of its columns if it is a
            root
``Tbc``     OS-ST and IS-ST, a member that is not a head: ``4 Hb + M x ceil(Ks / 64)``, with ``Hb`` the hops
            from its head and ``Ks`` the length of its slice. Otherwise 0
``Hr``      IS-S: ``num_pu - 1``. OS-ST and IS-ST: the largest number of hops from a member to its root
``Fr``      IS-S: the larger of ``Fd`` and ``Br``. ``Fd`` is ``max(F0, F1)`` for ``num_pu >= 3`` and ``F0 + F1``
            on two PUs, with ``F0`` and ``F1`` the flits of the chunks with ``j`` even and odd,
            ``M x ceil(e / 8)`` for a chunk of ``e`` columns. ``Br = ceil((16 + rsize) x M x N / 256)`` is the
            accumulator buffer time of ROOT for its partials written and read and its residual (``rsize``
            counted only with RESIDUAL_EN).
            OS-ST and IS-ST: the largest ``M x ceil(Nj / 8)`` over the roots
``Tcpl``    ``max - min`` over the members of ``(Tres + Tbc)``, plus ``4 Hr + 16``
=========== ==================================================================================================

A down projection of K = 16384 and N = 1024 in INT8 at M = 8, whose X of
128 KB does not fit one PU, takes IS-S by row 4 of section 8.5. Over 16 PUs
each member runs OS on ``Ki`` = 1024 with ``Tsteps`` = 8192, ``Fr`` is 512,
``Tcpl`` is 108 (ROOT reads 32 more cycles of scales than the other members)
and the bound is 9,600 cycles at ``Lr`` = 150 with BF16 output.
``make test-model`` prints the bound of each policy for the shapes of its
check.

12.6 MOE bound
--------------

For a MOE submitted to an idle block, the bound is

``T = 64 + Tgate + 32 + M x k + Ep + max over PUs q of (sum over the items on q of Texp) + Tcomb + Lb + 64``

with the terms below. ``M x k`` cycles cover the table push at one entry per
cycle, ``Ep`` cycles the dispatch of the ``Ep`` picked experts at one per
cycle, and 32 cycles the hand-over between the phases. Every PU receives its
first four items within those ``Ep`` cycles and each later item as soon as a
slot of its own queue frees, because a full queue never holds the items of
another PU (section 9.6.4), so every PU runs its items back to back.

=========== ==================================================================================================
Term        Value
=========== ==================================================================================================
``Tgate``   The bound of section 12.2 for the TOPK of the gating phase (ROWS = M, COLS = E, TOPK_K = k,
            TOPK_ALL, FP32 logits) less its 128 cycles of fetch and record
``Texp``    For an item of ``Me`` rows, ``2 x Tg + Td + ceil(Me x Sr / 64) + Lb``, where ``Tg`` and ``Td`` are
            the bounds of section 12 for a single-PU GEMM of ``Me x H x F`` and ``Me x F x H`` without a residual,
            with FP32 output, less 128 cycles each
``Tcomb``   ``Lr + sum over the segments of (4 h + ceil(4H / 64) + 16) + M x ceil(H x osize / 64) + 48``, with
            ``h`` the hops along the chain ring from the PU of the segment to DST_PU (0 for DST_PU itself)
=========== ==================================================================================================

The expert phase is bound by its weights, ``3 x H x F`` bytes per item at 128
bytes per cycle, and the busiest PU sets the term. An expert that runs on its
replica is counted on the replica.

13 Targets
==========

The performance target of this release is given below. It is measured by
``make perf`` on ``GnCfgFull``, with the activations gathered over the links
(section 8.14). The body is DTYPE INT8, OUT_FMT BF16, RESIDUAL_EN 0, DATAFLOW
1 and POLICY 2 over PU_MASK 0xFFFF, so that Ns = 256, K = 4096 and Ks = 256 on
every PU, with X_ADDR and W_ADDR aligned to 4096 bytes, WS_ADDR aligned to 256
bytes and X_STRIDE 320.

=============================================================================== ============
Case                                                                            Limit
=============================================================================== ============
4096x4096 INT8 GEMM, M = 8, OS-S over 16 PUs with X_GATHER, ``Lr`` = 150        9,000 cycles
=============================================================================== ============

The attention target of the requirements, one GQA group of 8 heads on one
FP8 KV head of 4,096 tokens with d = 128 on one PU at ``Lr`` = 150, has a
limit of 9,400 cycles. ATTENTION is not built in this release, so the target
is not measured, and section 12.4 gives the budget that its bound of 9,072
cycles follows from.

14 Thermal governor
===================

Every PU has a thermal governor that compares the readings of its own sensor
with three levels, warn, throttle and critical. Each level has a set
threshold and a lower release threshold, so it is entered at one code and
left at a lower one. The warn level only reports. The throttle level lowers
the rate at which the PU issues array steps and HBM reads, which never
changes a result. The critical level stops that issue and fails the work
item running on the PU.

14.1 Sensor input
-----------------

``temp_i[p]`` carries the readings of the sensor of PU ``p`` and is sampled on
``clk_i`` like every other input (section 4.1). In a cycle in which ``valid``
is 1, ``code`` is a new reading. ``code`` is ignored in other cycles, and
``valid`` can be 1 in any number of consecutive cycles, each of which is one
reading. The code is an unsigned temperature in steps of 0.25 °C from
-40 °C, so code ``c`` stands for ``c / 4 - 40`` °C. The governor compares
codes and never converts them.

Every reading counts. The governor has no filter, so a single reading at or
above SET enters a level and a code that alternates across a threshold
changes the flag on every reading. The sensor must deliver settled codes. A
sensor that stops asserting ``valid`` is not detected by the block, and the
last reading then stays in effect.

The governor holds the latest reading of each PU. A reading taken in cycle
``t`` is in effect from cycle ``t + 3``, and the latencies at which the rest
of the block follows it are given below.

============================================== =====================================
Effect of a reading taken in cycle ``t``       From
============================================== =====================================
Level flags, issue gate, work item failure     Cycle ``t + 3``
State registers and THERM_CODE                 APB reads with setup phase ``t + 4``
IRQ_STATUS.THERMAL set                         APB reads with setup phase ``t + 5``
Counters 122, 123 and ``130 + 4p``             Counter reads with setup phase ``t + 5``
============================================== =====================================

Readings are taken during an engine reset, and ``temp_i`` is ignored while
``rst_ni`` is low and in the three cycles after it rises (section 4.2).

14.2 Levels and hysteresis
--------------------------

Each level of PU ``p`` has one flag. In every cycle after the first reading,
the held code ``c`` is compared with the SET and RELEASE fields of the
level's register, and the flag becomes

``flag = (SET < 1024) and ((c >= SET) or (flag and c >= RELEASE))``

so a level is entered by a code at or above SET and left by a code below
RELEASE or by a SET of 1024 or more. The rule is applied in every cycle, so
a threshold write acts on the held code without a new reading. Software can
therefore release a flag whose sensor has stopped, for example by writing a
SET of 1024 or more. The three levels are evaluated independently, so one
reading can change several flags. Every flag is 0 after ``rst_ni`` until the
first reading.

A reading taken in cycle ``t`` is compared with the thresholds written by
APB accesses whose access phase is in cycle ``t - 1`` or earlier. A threshold
write whose access phase is in cycle ``a`` acts on the held code from cycle
``a + 4``, and that is the first cycle in which it can change a flag. The
thresholds are staged to the PU tiles for this reason.

Software should program RELEASE at or below SET for each level and
``WARN.SET <= THROTTLE.SET <= CRIT.SET``, so that the levels nest. Every other
combination is legal and follows the rule above. A RELEASE above SET turns the
level into a plain comparison with SET. The reset values are given below.

======== ========================= ==========================
Level    SET                       RELEASE
======== ========================= ==========================
Warn     500 (85 °C)               480 (80 °C)
Throttle 540 (95 °C)               520 (90 °C)
Critical 580 (105 °C)              560 (100 °C)
======== ========================= ==========================

Every change of a flag of any PU, in either direction, sets
IRQ_STATUS.THERMAL at the latency of section 14.1.

14.3 Issue-duty throttling
--------------------------

Each PU has a window phase that counts cycles modulo 16. A window is the 16
cycles from phase 0 to phase 15. The phase after ``rst_ni`` is not specified,
it is not affected by an engine reset, and the phases of different PUs need
not agree. With ``N`` the value of THERM_DUTY, each cycle of PU ``p`` is open
or closed as follows.

======================================== ===============================
Flags in effect                          Open cycles
======================================== ===============================
Throttle 0, critical 0                   Every cycle
Throttle 1, critical 0                   Phase below ``N``
Critical 1                               None
======================================== ===============================

The gate acts on two kinds of issue and on nothing else.

1. The array of PU ``p`` issues a step only in an open cycle, so a throttled
   PU issues at most ``N`` steps in every window.
2. Each read port of PU ``p`` issues an AR only in an open cycle and only
   when its allowance ``a`` covers the burst. An AR is issued in the first
   cycle in which ARVALID is asserted for it, and the gate and the allowance
   apply to that cycle. An AR whose ARVALID is asserted stays valid until
   ARREADY, whatever the flags do meanwhile.

The allowance counts beats from 0 to 4. It is 4 after either reset and in
every cycle that follows a cycle in which the throttle flag is 0. After a
cycle in which the throttle flag is 1 it becomes

``a' = min(4, a + open - beats)``

where ``open`` is 1 for an open cycle and ``beats`` is ARLEN + 1 of the AR
issued in the cycle, or 0. An AR needs ``beats <= a``. A port of a throttled
PU therefore issues at most ``4 + N x w`` beats in any ``w`` consecutive
windows.

The R, W and B channels, the vector core, the buffers, the link router and
APB keep their rates, so a throttled work item takes its read data, writes
its results and retires at the normal rate. Throttling never changes a
result, a read address, the number of reads or the order of weight-class
beats. At ``N = 8`` a GEMM in the 8x128 shape runs its steps and its weight
stream at half rate, because the two ports then supply 16 beats in every
window, exactly the weights of 8 steps. In the 32x32 shape a step takes 32
weight bytes, so the allowance covers more than ``N`` steps and the step
gate alone sets the rate.

THERM_DUTY holds 1 to 16. Bits [4:0] of the written value are clamped, so a
value of 0 stores 1 and a value of 17 to 31 stores 16, and the other bits are
ignored. A write whose access phase is in cycle ``a`` sets the duty of the
gate from cycle ``a + 3``. The watchdog is not stretched by throttling, and it
runs from dispatch while a command waits in a PU queue, so WATCHDOG must
cover the throttled bounds of section 12.3 of every command that can be
queued ahead of a command on one of its PUs.

14.4 Critical temperature
-------------------------

When the critical flag of PU ``p`` takes effect in cycle ``t``, the PU issues
no step and no AR from cycle ``t`` on. An AR already issued stays valid until
it is accepted (section 14.3).

A work item is exposed to the flag from the cycle in which it leaves the
PU's queue to the cycle in which its epilogue (for ATTENTION and VECTOR, the
pass that converts the output) has handed its last result to the write port. Every step and every AR of the item have issued by then, so
a flag that takes effect while only write bursts and B responses remain
fails nothing. A work item that is exposed in a cycle in which the flag is in
effect fails with code 0x08 unless it has already failed or been cancelled.
A work item that leaves the queue while the flag is 1 therefore fails at
once and issues no read and no write. An HBM or ECC error of the same item
reported in the same cycle takes precedence.

A work item cancelled by an abort (section 10) or by an engine reset
(section 4.3) never fails for temperature. The flag only closes its gate, the
command retires ABORTED after an abort and has no record after an engine
reset, and no error record is pushed for the flag. The same holds when the
cancel and the flag arrive in the same cycle. An item whose flag takes effect
before the cancel reaches its PU fails with code 0x08. When its report
reaches the command processor after the cancel, section 10 drops it, so the
command still retires ABORTED with ERR_PU_MASK 0 and no record is pushed for
the flag.

The failed item drains its outstanding transactions as in section 10, and
its command fails as in section 10 with ERR_CODE 0x08, bit ``p`` set in
ERR_PU_MASK and ERR_ADDR 0. The error record holds code 0x08, the PU, the
command's opcode and sequence number, and address 0. When several PUs of a
command report errors, the rule of section 10 gives the code, the address
and the record's PU, whichever error came first. A GEMM item that
completes UNSUPPORTED (section 8.6) does so whatever the flags, because it
issues nothing. A forward-only item of a collective never fails for
temperature, because the router is not gated. A member item of a collective
that leaves the queue while the flag is 1 fails at once, runs its streams in
poison mode and finishes as every failed member does (section 9). A GEMM
with X_GATHER set is a collective, so its record follows section 9, and its
member poisons only the flits that section 8.14 lists.

When PU ``p`` holds no work item, entering the critical level fails no
command and logs no record. The event is then seen only in THERM_STATE_CRIT
and IRQ_STATUS.THERMAL, and the next work item that reaches the PU while the
flag is still 1 fails.

A code below CRIT.RELEASE clears the flag, and the PU issues again from
the next cycle under the throttle rule. The critical level never clears the
error halt. To recover, software waits until THERM_STATE_CRIT shows no
critical PU, pops the error log and writes CTRL.CLEAR_ERROR. Fetching then
resumes at CMD_HEAD, and a command that reaches a PU whose flag is set again
fails again. When the sensor of a critical PU has stopped, software can
release the flag by writing a CRIT.SET of 1024 or more (section 14.2). An
engine reset neither clears nor waits for the flags.

14.5 Placement and collectives
------------------------------

The distributor reads the throttle flags at dispatch. Work is placement-free
when its inputs are replicated in the memory of every candidate PU or arrive
over the interconnect and its output goes to a PU that the command names.
Placement-free work is placed on PUs whose throttle flag is 0 when the
command leaves a choice. All other work is pinned by its placement or by its
collective role. It runs on the PU that these name, at that PU's duty, with
the same result, and it is never moved.

The expert items of a MOE with REPLICA set are placement-free (section
9.6.3), and they are the only such work. Until MOE is built, no work of this
release is placement-free. A GEMM work item reads its own
shard of W, its scales and its residual from the memory of its PU and writes
Y there, and the members, ROOT and SRC_PU of a collective are named by the
command, each reading its own memory. Every work item is therefore pinned,
and a throttled PU slows every command it takes part in. The distributor
never holds dispatch for a throttled or critical PU. Throttle-aware
placement is therefore not built, and it is listed in Known Issues.

In a collective only the members' reads are gated. A router forwards and adds
at full rate, so a throttled non-member costs nothing, while a throttled
member sources its flits at its allowance and the PUs downstream of it wait
for them through the link credits. ROOT writes at full rate. A member whose
critical flag takes effect fails, sends poisoned flits and fails the
collective as in section 9, with code 0x08 under the precedence rule given
there, and a critical non-member keeps forwarding.
