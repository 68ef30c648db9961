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

``rst_ni`` is asserted asynchronously and its deassertion is synchronized
inside the block by a two-flop synchronizer. It resets every control
flip-flop, so the state after it is as listed below.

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

While ``rst_ni`` is low, and for the two synchronizer cycles after it rises,
every ready and valid output of every port is low. In the first cycle after
that, every port accepts a transfer. A host or APB transaction that was in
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
0x004           VERSION             RO     0x00010100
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
STATUS.BUSY is 1 while a command is in flight. STATUS.IDLE is 1 when nothing
is fetched, in flight or pending.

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
of its ``Nt`` tiles (section 12), and an IS work item issues ``Ns`` steps,
whatever the shape and the masked rows and columns. In a busy cycle in which
the issue gate (section 14.3) is open and no step is issued, the PU counts at
most one stall.

* A weight stall, when the activations of the next step are in the
  activation buffer and its weights are not yet in the weight FIFO. With
  X_GATHER the activations of a step count as present only once its whole
  slot is (section 8.8).
* A result stall, when both operands of the next step are present and the
  step waits for room in the drain registers, the accumulator buffer or the
  epilogue.

A forward-only item of a collective is a work item like any other. Its PU is
busy while it holds the item, counts no step and no stall for it, and counts
it in ``131 + 4p`` when it finishes with status done.

Every other busy cycle without a step counts as neither, for example a cycle
of the operand loads, of the wait for earlier B responses, of the last tile's
epilogue and writes, or a closed cycle. Steps, weight stalls and result
stalls of a PU therefore never add up to more than its busy cycles.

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
0x02     ATTENTION      Completes UNSUPPORTED (section 9)
0x03     VECTOR         Section 9.2, completes UNSUPPORTED in this release
0x04     REDUCE         Section 9.3
0x05     BROADCAST      Section 9.4
0x06     SHIFT          Section 9.5
0x07     MOE            Completes UNSUPPORTED (section 9)
0x08     BARRIER        None
0x09     SEMAPHORE      Section 6.4
======== ============== ======================================================

6.3 GEMM body
-------------

The GEMM body occupies words 3 to 11. Words 12 to 15 are reserved.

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
4      10      X_GATHER, OS-S with X gathered over the links (section 8.8)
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
* For GEMM with X_GATHER set, POLICY is not 0 or 2, or PU_MASK has fewer
  than two PUs. The shapes that X_GATHER does not take complete UNSUPPORTED
  (section 8.8).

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

The rules below apply to VECTOR once the vector operators are built. In this
release its body is not checked. A VECTOR command is illegal when any of the
following holds.

* PU_MASK is zero or names a PU at or above ``num_pu``, or DATAFLOW or
  POLICY is nonzero.
* OP is not in the operator table of section 9.2.2, or a field that OP does
  not use is nonzero.
* ROWS or COLS is 0, or ACT is 3.
* An address has a nonzero bit above bit 31, or a byte that the command reads
  or writes, other than a rotary table row, lies at or above 2^32.
* X_ADDR, X2_ADDR, Y_ADDR, P_ADDR, B_ADDR, LEN_ADDR, AUX_ADDR or a stride is
  not a multiple of 64.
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

6.6 Completion ring
-------------------

The completion ring is CPL_SIZE records of 32 bytes at CPL_BASE. The block
writes record CPL_TAIL and then advances CPL_TAIL modulo CPL_SIZE. A record
is visible to reads on the host port no later than the cycle in which
CPL_TAIL advances past it.

The ring is full when CPL_TAIL + 1 equals CPL_HEAD modulo CPL_SIZE. While it
is full, retirement waits and IRQ_STATUS.CPL_FULL is set at once. The wait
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
16 to 17   ERR_PU_MASK, PUs that reported an error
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
     - Earlier commands retire normally. C retires FAILED and every later fetched command retires ABORTED (section 10).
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
     - The GEMM is a collective, so it is committed only after the earlier collective has ended on every router, and the two run in ring order (section 8.8).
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
   * - Nonzero body words of ATTENTION, VECTOR and MOE
     - Not checked in this release. These commands complete UNSUPPORTED whatever their body holds.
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
number of 2^-18. The accumulator is 52 bits wide in the PE, never overflows
for K up to 16384, and is sign-extended to a 64-bit lane when it leaves the
array.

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
section 8.8), Y_STRIDE at least
``N x size(OUT_FMT)`` and R_STRIDE at least ``N x rsize``. Only the bytes of
``Y[m, n]`` for ``m < M`` and ``n < N`` are written, and no other byte in HBM
is written.

W is stored in panels of D bytes width. The stored tensor is laid out for one
dataflow, and the dataflow of the command must match it (section 8.6). The
three layouts are given below. The gathered OS layout is used with X_GATHER
only (section 8.8).

====== ====================== =================== ================================================================
Layout Panels                 Panel size (bytes)  Byte at ``W_ADDR + panel offset + i x D + j`` holds
====== ====================== =================== ================================================================
OS     ``ceil(N/D)``          ``Kp x D``          ``W[i, p x D + j]`` in panel ``p``, row ``i``
IS     ``ceil(K/D)``          ``Np x D``          ``W[q x D + j, i]`` in panel ``q``, column ``i``
OS-G   ``ceil(N/D)``          ``K x D``           ``W[s(c, a) x Ks + b, p x D + j]`` in panel ``p``, row ``i``, with
                                                  ``a = i / Ks`` and ``b = i mod Ks`` (section 8.8)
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

POLICY selects how the GEMM is split over the PUs of PU_MASK, as follows.

============ ==================================================================================
POLICY       Placement
============ ==================================================================================
0 (auto)     Single when PU_MASK has one bit set, OS-S otherwise
1 (single)   PU_MASK must have exactly one bit set, the whole GEMM runs on that PU
2 (OS-S)     N is split into P equal shards of ``Ns = N/P`` over the P PUs of PU_MASK
3 to 5       IS-S, OS-ST and IS-ST complete UNSUPPORTED in this release
============ ==================================================================================

With OS-S, the i-th PU of PU_MASK in ascending index order computes columns
``i x Ns`` to ``(i+1) x Ns - 1``. Every PU finds its own operands at the same
local addresses in its own memory. These are the full X (replicated in every
PU), its own shard of W laid out as a tensor of K x Ns, its Ns weight scales
and its M x Ns residual block. It writes its M x Ns block of Y at Y_ADDR.
With X_GATHER set, every PU holds only its own slice of X and the slices are
gathered over the links (section 8.8).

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
``2K >= 3Ns``                                                 OS
``2Ns >= 3K``                                                 IS
``ceil(ceil(Ns/D)/4) x Kp <= ceil(ceil(K/D)/4) x Np``          OS
Any other shard                                               IS
============================================================= ==========

In this release IS runs only when K <= C for the chosen shape, so the
stationary operand is one tile. An IS GEMM with K > C completes UNSUPPORTED.

The weights stream in 256-byte bursts, each holding ``256/D`` rows of one
panel (section 8.4). When D is below 32, a GEMM therefore completes
UNSUPPORTED unless its panel length in rows (``Kp`` for OS, ``Np`` for IS) is
a multiple of ``256/D``. For D = 32 this holds for every K and N.

Activations, weight scales and residual are loaded at the start of a work
item and must fit in the PU buffers. A GEMM completes UNSUPPORTED unless both
limits hold:

* ``M x roundup(K, 64) <= 65536`` bytes
* ``4 x Ns + (RESIDUAL_EN ? M x roundup(Ns x rsize, 64) : 0) <= 32768`` bytes

8.7 Fetch once
--------------

Every weight byte of a work item, padding included, is read exactly once. So
is every byte of the X rows, the scales and the residual rows, each rounded to
whole 64-byte beats. With X_GATHER set, a member reads the bytes of its own
slice of X exactly once and no other byte of X, and receives the slice of
every other member exactly once over the links.

8.8 Activation all-gather
-------------------------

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

The command completes FAILED or ABORTED, and ERR_CODE, ERR_PU_MASK, ERR_ADDR
and the error record follow the rule of section 9. A failed own-slice read
makes every other member receive that slice poisoned, so ERR_PU_MASK then
holds every member. After a slot ECC error it holds the failing member and
any of the others, depending on how far the gather had come. After any other
error it holds the PUs with errors of their own, except that an error which
stops a member before its own slice has landed also poisons that slice. The
weight bursts that fit the free weight FIFO are issued together with the
reserved reads (section 8.6), so an error on one of them can arrive on either
side of the landing, and ERR_PU_MASK then holds either the failing PU or
every member. These are the first 16 KB of the weight stream, which takes
one 256-byte burst of every panel of a tile in turn, not of the stored
tensor. The Y blocks of the command are unspecified (section 10).

A GEMM with X_GATHER set completes UNSUPPORTED before it is committed, and
touches no link and no HBM, when any of the conditions below holds. The
shapes it leaves out run without X_GATHER.

* DATAFLOW is 2, or DATAFLOW is 0 and ``2K < 3 x Ns``, so that the first rule
  of section 8.6 does not give OS.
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

ATTENTION, VECTOR and MOE are decoded, and a command with one of them and a
legal header completes with status UNSUPPORTED and error code 0 without
touching HBM or a link. Its header fields (semaphores, IRQ, TAG) act as for
any other command, and since it does not retire OK its SEM_SIGNAL amount is
not added. Their body words are not checked in this release. The VECTOR body
(section 9.2) is final, and VECTOR completes UNSUPPORTED until the vector
core is built. The bodies of ATTENTION and MOE will be defined when those
commands are built.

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
(section 8.8) is a collective under the same rules, and so will be the link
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

When several PUs report errors for a failed collective, ERR_CODE, the PU of
the error record and ERR_ADDR all come from the lowest PU that reported an
error other than link poison, or from the lowest PU that reported link
poison when no other code was reported. ERR_ADDR is the local address of the
first failing burst of that PU, or 0 for a code that is not an HBM error.
ERR_PU_MASK lists every PU that reported an error. The halt and the
cancellation of later commands (section 10) start at the first error report,
but ERR_CODE and the record are fixed when the collective retires, after every
PU has finished its item, and the error record is pushed to the error log
then. A collective that retires ABORTED has ERR_CODE, ERR_PU_MASK and
ERR_ADDR of 0 and pushes no error record, because the link poison that its
PUs report comes from the cancellation.

The watchdog of a collective counts from the cycle in which its last member
reaches its work item, so time that a member spends queued behind other work,
forward-only items included, does not count. At expiry the collective fails
with code 0x07 as an error of PU 0xFF, so in the rule above an HBM or ECC error
of any PU takes precedence and link poison does not. Every PU whose item has
not finished is then cancelled and puts its local sources and sinks into
poison mode, the streams run to their last flits, and the record is pushed
when the collective retires. The watchdog keeps running after a PU has
reported an error for the collective. Its expiry then cancels the unfinished
items in the same way, sets STATUS.ERR_HALT again and aborts every later
command, and ERR_CODE follows the rule above, but no second record is pushed.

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

Completes UNSUPPORTED in this release. The body will be defined when
attention is built.

9.2 VECTOR
----------

VECTOR applies one vector-core operator to a block of ROWS rows of COLS
elements and writes the results to HBM. Every PU of PU_MASK runs the whole
command on its own memory, at the same local addresses, so software places
the operands of each PU in that PU's pseudo-channels. The body is final, and
sections 6.5, 7.3 and 12.2 give its legality, ordering rules and cycle bound.
VECTOR completes UNSUPPORTED in this release, whatever its body holds, until
the vector operators are built.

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
3      47:32   ROWS, 1 to 65535
3      19,     Reserved
       31:24,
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
laid out in the same way with their own stride and element size. ``P[i]`` and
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
zero). Except where section 9.2.5 says otherwise, the result ``y`` of an
element is converted to OUT_FMT by step 4 of the GEMM epilogue (section 8.3),
with OUT_SCALE for FP8 E4M3 and INT8. OUT_SCALE is used only for those two
formats and must be zero with FP32 and BF16 output. REQUANT takes no
OUT_SCALE, so its OUT_SCALE must be zero.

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
754 through each step, except in the cases that sections 9.2.4 and 9.2.5
list.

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

EXP, RECIP and RSQRT are defined by the steps below, which the special
function unit follows exactly. The constants and the 64-entry tables (one for
EXP, two each for RECIP and RSQRT) are FP32 values. ``rn32(v)`` is the real value ``v`` rounded to the nearest FP32
value with ties to even, and the tables and constants are generated from this
rule by ``scripts/gn_vec_tables.py``.

============= =================================================================
Constant      Value
============= =================================================================
``E_SCALE``   ``rn32(64 / ln 2)``
``E_LN2_HI``  ``rn32(ln 2 / 64)``
``E_LN2_LO``  ``rn32(ln 2 / 64 - E_LN2_HI)``
``E_C3``      ``rn32(1 / 6)``
``G_C1``      ``rn32(2 sqrt(2 / pi))``
``G_C2``      ``rn32(0.044715 x 2 sqrt(2 / pi))``
``T[j]``      ``rn32(2^(j / 64))``, ``j`` = 0 to 63
``R0[j]``     ``rn32(1 / a)`` with ``a = 1 + j / 64``
``R1[j]``     ``rn32(-1 / (a x b))`` with ``b = a + 1 / 64``
``S0[j]``     ``rn32(1 / sqrt(a))`` with ``a = 1 + j / 32`` for ``j < 32`` and ``a = 2 + (j - 32) / 16`` above
``S1[j]``     ``rn32((1 / sqrt(b) - 1 / sqrt(a)) / (b - a))`` with ``b = a + 1 / 32`` for ``j < 32``, ``a + 1 / 16`` above
============= =================================================================

**EXP(x)**, the natural exponential:

1. A NaN gives a NaN. ``x > 128`` gives +inf and ``x < -128`` gives +0.
2. ``k = rint(x (x) E_SCALE)``, the nearest integer with ties to even, and
   ``j = k mod 64`` (0 to 63), ``q = (k - j) / 64``.
3. ``r = fma(-k, E_LN2_HI, x)``, then ``r = fma(-k, E_LN2_LO, r)``.
4. ``a = fma(r, E_C3, 0.5)``, ``a = fma(a, r, 1)``, ``u = a (x) r``.
5. The result is ``ldexp(fma(T[j], u, T[j]), q)``.

**RECIP(x)**, the reciprocal:

1. A NaN gives a NaN, ±0 gives ±inf and ±inf gives ±0.
2. ``|x| = m x 2^e`` with ``1 <= m < 2``, subnormals normalized.
   ``j = floor(64 (m - 1))`` and ``u = m - (1 + j / 64)``, which is exact.
3. ``y = fma(R1[j], u, R0[j])``, ``h = fma(-m, y, 1)``, ``y = fma(y, h, y)``.
4. The result is ``ldexp(y, -e)`` with the sign of ``x``.

**RSQRT(x)**, the reciprocal square root:

1. A NaN or a negative nonzero ``x`` gives a NaN, +0 gives +inf, -0 gives
   -inf and +inf gives +0.
2. ``x = m x 2^(2e)`` with ``1 <= m < 4``, subnormals normalized. For
   ``m < 2``, ``j = floor(32 (m - 1))`` and ``u = m - (1 + j / 32)``, and for
   ``m >= 2``, ``j = 32 + floor(16 (m - 2))`` and
   ``u = m - (2 + (j - 32) / 16)``. ``u`` is exact.
3. ``y = fma(S1[j], u, S0[j])``, ``p = m (x) y``, ``h = fma(-p, y, 1)``,
   ``y = fma(y (x) 0.5, h, y)``.
4. The result is ``ldexp(y, -e)``.

EXP(0), RECIP(1) and RSQRT(1) are exactly 1. The logistic function is built
from EXP and RECIP as

``SIGMOID(z)``: ``e = EXP(-|z|)``, ``v = RECIP(1 (+) e)``, and the result is
``v`` for ``z >= 0`` (-0 included) and ``e (x) v`` otherwise.

9.2.5 Operator definitions
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each definition below is for one row with valid length ``n``, input elements
``x_i`` (and ``x2_i`` from X2) for ``i < n`` and ``nf``, the FP32 value of
``n``. Reductions use the order of section 9.2.3.

**SOFTMAX.** ``(m, r)`` is the row maximum of the scaled logits (section
9.2.3). For each valid element, ``d_i = fma(x_i, SCALE, -m) (-) r``, except
that when ``m`` is infinite ``d_i`` is 0 for ``s_i = m`` and -inf otherwise.
``e_i = EXP(d_i)``, ``l`` is the plain sum of the ``e_i``, and
``y_i = e_i (x) RECIP(l)``. The largest element gets ``d = 0`` however large
``m`` is, because its ``fma(x_i, SCALE, -m)`` equals ``r``, and every other
``d_i`` is its distance to that element rounded once. A row with ``n = 0`` or
``m = -inf`` is fully masked and every ``y_i`` is +0. A row with ``m`` NaN
gives a NaN at every valid element. With one valid element, or when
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
* ``y_i = e_i = EXP(d_i)`` with ``d_i`` as for SOFTMAX against
  ``(m_new, r_new)``,
* ``l_new = fma(l_prev, alpha, L)`` with ``L`` the plain sum of the ``e_i``.

It writes ``y_i`` to Y (not normalized) and the state ``(m_new, l_new,
alpha, r_new)``. A reader rescales its running output by ``alpha`` and
divides by the final ``l``. When ``m_new`` is -inf (nothing valid so far),
every ``y_i`` is +0 and the state written is ``(-inf, l_prev, 1, +0)``. When
``m_new`` is a NaN, every valid ``y_i`` and all four state words are
0x7FC00000.

**RMSNORM.** ``Q`` is the sum of squares of the ``x_i``,
``v = fma(Q, RECIP(nf), EPS)``, ``g = RSQRT(v)`` and
``y_i = (x_i (x) g) (x) P[i]``.

**LAYERNORM.** ``(S_hi, S_lo)`` is the compensated sum of the ``x_i``, and
the mean is carried as the pair

* ``rn = RECIP(nf)``, ``m_hi = S_hi (x) rn``,
* ``t = fma(-m_hi, nf, S_hi)`` and ``m_lo = (t (+) S_lo) (x) rn``.

Then ``d_i = (x_i (-) m_hi) (-) m_lo``, ``Q`` is the sum of squares of the
``d_i``, ``v = fma(Q, rn, EPS)``, ``g = RSQRT(v)`` and
``y_i = fma(d_i (x) g, P[i], B[i])``. A plain FP32 mean is not enough. A row
of 5,120 elements holding 5,118 ones, one ``1 + 2^-7`` and one ``1 - 2^-8``
has its mean rounded by about 0.4 FP32 ulp, which is 6 % of every
``x_i - mean`` of the ones and more than 8 BF16 ulp in their outputs.

**SILU.** ``y = x (x) SIGMOID(x)``, and ``y = -0`` for ``x = -inf``.

**GELU** is the tanh form, ``0.5 x (1 + tanh(sqrt(2 / pi) (x + 0.044715
x^3)))``, which equals ``x`` times the logistic function of
``2 sqrt(2 / pi) (x + 0.044715 x^3)``. With ``w = x (x) x``,
``a = fma(G_C2, w, G_C1)`` and ``z = x (x) a``, ``y = x (x) SIGMOID(z)``, and
``y = -0`` for ``x = -inf``.

**ROTARY** rotates each head of ``D = HEAD_DIM`` elements in the
half-split convention. ``POS[r]`` is the unsigned 32-bit position at
``AUX_ADDR + 4r``, and the table row of position ``p`` holds ``D`` FP32 values
at ``P_ADDR + p x 4D``, the cosines ``c_j`` (``j < D/2``) followed by the sines
``s_j``. Bits of the table address above bit 31 are dropped. For a head
starting at element ``h0`` and ``j < D/2``, with ``a = x[h0 + j]`` and
``b = x[h0 + j + D/2]``,

* ``y[h0 + j] = dp(a, c_j, b, s_j)``, that is ``a c_j - b s_j``,
* ``y[h0 + j + D/2] = dp(b, c_j, -a, s_j)``, that is ``b c_j + a s_j``,

where ``dp(a, b, c, d)`` carries the product ``c x d`` as a value and its
exact residual: ``w = c (x) d``, ``e = fma(-c, d, w)``, ``f = fma(a, b, -w)``
and the result is ``f (+) e``. Its error stays within two FP32 ulp of the
result even when the two products nearly cancel.

**DEQUANT.** ``y_i = x_i (x) k_i`` with ``k_i = P[i]`` with CHAN_EN and
``k_i = SCALE`` without it. **REQUANT** computes the same ``y_i`` and encodes
it as FP8 E4M3 or INT8 by the rounding and saturation of step 4 of section
8.3, without the OUT_SCALE product, so ``k_i`` is the quantization
multiplier. A ``y_i`` at or above 448 in magnitude, infinities included,
gives 0x7E or 0xFE, and a NaN gives 0x7F or, for INT8, 0.

**ADD.** ``y_i = x_i (+) x2_i``, the residual add.

**MUL.** ``y_i = f(x_i) (x) x2_i``, where ``f`` is the identity, SILU or GELU
by ACT, for the gated feed-forward product.

**TOPK** selects the ``K = TOPK_K`` largest of the ``n`` expert logits of a
row (``COLS`` at most 64) and their renormalized softmax weights. An expert
whose ``s_i`` is -inf is masked and takes no rank. The others are ranked by
their pairs ``(s_i, e_i)``, that is by the exact products, larger first, ties
to the lower index and every NaN below every number. ``K'`` is the smaller of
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
One valid element                                   SOFTMAX 1.0, TOPK weight 1.0 at rank 0, LAYERNORM ``B[0]``,
                                                    RMSNORM ``(x (x) RSQRT((x (x) x) (+) EPS)) (x) P[0]``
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
                                                    every finite element
Squares below the FP32 range                        Rounded to +0 in the sum. Sixteen RMSNORM elements of 2^-76 with
                                                    EPS 2^-149 give ``x_i (x) RSQRT(EPS) (x) P[i]``
Subnormal inputs and results                        Kept. EXP results below 2^-126 are rounded once by ``ldexp``
FP8 E4M3 input 0x7E, 0xFE                           ±448. 0x7F and 0xFF are NaN
FP8 E4M3 output at 448, past 448, or infinite       0x7E (0xFE when negative)
INT8 output beyond -128 or 127, or infinite         -128 or 127. NaN gives 0
BF16 output beyond the BF16 range                   ±inf, as in section 8.3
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
command uses is read exactly once per PU, rounded to whole 64-byte beats.
The X and X2 bytes of all COLS elements of a row are read whatever its valid
length. The states of a unit's rows are read in the beats that they touch. A
rotary table row is read once for every unit that uses it. The command writes the COLS elements of each Y row (the
TOPK entries for TOPK) and, for SOFTMAX_BLOCK, the 16 state bytes of each
row, and no other byte.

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

An FP8 E4M3 or INT8 element is scored on the FP32 value that its definition
encodes, ``y (x) OUT_SCALE`` (``y_i`` itself for REQUANT), against the
float64 result times OUT_SCALE. Its code must be the encoding of that FP32
value by step 4 of section 8.3. The encoding is not scored, because one
rounding to 3 or 4 significant bits can move a value that lies within a
fraction of an FP32 ulp of a tie by a whole code.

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

SRC_PU reads each beat of its rows once, as weight-class reads. The block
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
activation buffers (section 8.8).

9.6 MOE
-------

Completes UNSUPPORTED in this release. The body will be defined when MoE
dispatch is built.

10 Errors and abort
===================

The first error of a command marks it FAILED with the code of that error. The
errors are an HBM read or write error response (SLVERR or DECERR), an
uncorrectable ECC error in a PU buffer, an illegal command, the watchdog and a
critical temperature (section 14.4).
After the error the block does the following.

1. It stops fetching and sets STATUS.ERR_HALT.
2. It cancels every later command that is already dispatched. Their PUs drop
   queued items and stop running ones at the next burst boundary.
3. It retires earlier commands normally.
4. It retires the failed command with its error code, and every later fetched
   command with status ABORTED and error code 0.
5. It pushes one error record to the error log and sets IRQ_STATUS.ERROR.

A stopped work item drains its outstanding AXI transactions. Outstanding
reads are accepted with RREADY high and their data discarded. Started write
bursts are completed with all their W beats, and their B responses are
awaited. HBM data written by a FAILED or ABORTED command is unspecified
within its Y block, and nothing outside its Y block is written.

Writing CTRL.CLEAR_ERROR leaves the halt. Fetching resumes at CMD_HEAD, and
commands that were fetched and aborted are not fetched again.

An error record holds the code, the opcode, the PU, the sequence number and
an address. The PU is the lowest PU that reported the error, or 0xFF for an
error that does not come from a PU. The address is the local address of the
failing burst for HBM errors and 0 otherwise. The log holds 16 records. When
it is full, new records are dropped and counted in ERR_OVERFLOW.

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
lanes. A tile therefore takes the longest of its compute, its drain, its
epilogue and its accumulator buffer traffic at 256 bytes per cycle. That
traffic is the results written and read back by the epilogue (16 bytes per
element), the C weight scales and the residual. The drain and epilogue of the
last tile are the ``(2D + 32)`` and ``Ttail`` terms.

The terms are defined in the table, with ``rsize`` the residual element size
(counted only with RESIDUAL_EN) and ``osize`` the output element size, in
bytes.

=========== ==================================================================================================
Term        Value
=========== ==================================================================================================
``Tres``    ``ceil(Bres / 128)``, with
            ``Bres = M x roundup(K, 64) + roundup(4 Ns, 64) + (RESIDUAL_EN ? M x roundup(Ns x rsize, 64) : 0)``
``Tbuf``    ``ceil((16 x M x C + 4 x C + rsize x M x C) / 256)``, the accumulator buffer cycles of one tile
``Tepi``    ``M x ceil(C / 16)``, the epilogue cycles of one tile
``Tsteps``  OS: ``max(Kp + (Nt - 1) x Ttile, ceil(Pn x Kp x D / 128))`` with ``G = C / D`` panels per tile,
            ``Pn = ceil(Ns / D)`` panels, ``Nt = ceil(Pn / G)`` tiles and
            ``Ttile = max(Kp, D, Tepi, Tbuf)``
``Tsteps``  IS: ``(Nt - 1) x Ttile + (Np - (Nt - 1) x C) x S`` with ``Np = roundup(Ns, 8)``,
            ``S = max(1, R / 16)``, ``Nt = ceil(Ns / C)`` tiles and ``Ttile = max(C x S, Tepi, Tbuf)``
``Ttail``   ``ceil(R x min(C, Ns) / 16) + ceil(M x roundup(min(C, Ns) x osize, 64) / 64)``
=========== ==================================================================================================

A GEMM with X_GATHER set (section 8.8) adds a gather term, and its reserved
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

The bound below applies to VECTOR once the vector operators are built. In
this release it completes UNSUPPORTED within 200 cycles. For a VECTOR command
submitted to an idle block, the PU with the most work gives

``T = 64 + Lr + Tpre + Tld(0) + sum over u < U - 1 of max(Tu(u), Lr + Tld(u + 1)) + Tu(U - 1) + 16 + Lb + 64``

where the units ``u`` = 0 to ``U - 1`` are those of section 9.2.7, in order.
The first 64 cycles cover fetch, decode and dispatch and the last 64 the
completion record, as for GEMM, and the 16 cycles cover the output
converters and write assembly of the last unit. A unit's sources load while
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
REDUCE, BROADCAST, SHIFT    ``Tstream`` replaced by ``thr(Tstream)``
Any other command           Unchanged
=========================== ==========================================================

The bound holds whenever the flag is set or cleared during the command, and
for commands submitted together the sum rule of section 12 applies. A
command that fails because a critical flag took effect ``c`` cycles after its
CMD_TAIL write retires within ``max(T, c + Lr + Lb + 400)`` cycles, where
``T`` is its bound without the failure.

13 Targets
==========

The performance target of this release is given below. It is measured by
``make perf`` on ``GnCfgFull``, with the activations gathered over the links
(section 8.8). The body is DTYPE INT8, OUT_FMT BF16, RESIDUAL_EN 0, DATAFLOW
1 and POLICY 2 over PU_MASK 0xFFFF, so that Ns = 256, K = 4096 and Ks = 256 on
every PU, with X_ADDR and W_ADDR aligned to 4096 bytes, WS_ADDR aligned to 256
bytes and X_STRIDE 320.

=============================================================================== ============
Case                                                                            Limit
=============================================================================== ============
4096x4096 INT8 GEMM, M = 8, OS-S over 16 PUs with X_GATHER, ``Lr`` = 150        9,000 cycles
=============================================================================== ============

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
``rst_ni`` is low and in the two synchronizer cycles after it.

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
PU's queue to the cycle in which its epilogue has handed its last result to
the write port. Every step and every AR of the item have issued by then, so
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
cancel and the flag arrive in the same cycle.

The failed item drains its outstanding transactions as in section 10, and
its command fails as in section 10 with ERR_CODE 0x08, bit ``p`` set in
ERR_PU_MASK and ERR_ADDR 0. The error record holds code 0x08, the PU, the
command's opcode and sequence number, and address 0. When several PUs of a
command that is not a collective report errors, the code, the address and
the record's PU are those
of the error that reaches the command processor first, with ties in one
cycle going to the lowest PU, and ERR_PU_MASK shows every PU that reported
one. The order of reports from different PUs is not specified, so neighbours
that heat together can leave either error in the record. A GEMM item that
completes UNSUPPORTED (section 8.6) does so whatever the flags, because it
issues nothing. A forward-only item of a collective never fails for
temperature, because the router is not gated. A member item of a collective
that leaves the queue while the flag is 1 fails at once, runs its streams in
poison mode and finishes as every failed member does (section 9). A GEMM
with X_GATHER set is a collective, so its record follows section 9, and its
member poisons only the flits that section 8.8 lists.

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

No work of this release is placement-free. A GEMM work item reads its own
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
