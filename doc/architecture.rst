.. ============================================================================
.. architecture.rst : gloucester-nmp microarchitecture
.. ============================================================================

##################################
gloucester-nmp Microarchitecture
##################################

1 Design
========

gloucester-nmp sits on the base die of an HBM stack and runs the decode
operators of a language model next to the memory that holds the weights. A
command processor fetches commands from a ring in on-die ring memory, a work
distributor turns each command into work items for the processing units
(PUs), and every PU streams its operands from its own two pseudo-channels
through a 32x32 systolic array and an FP32 epilogue before it writes the
results back to HBM. Completion records go back to the ring in ring order and
an MSI write tells the host.

.. code-block:: text

   host AXI4 ──► ring memory ◄──► command processor ──► distributor ──► PU 0 .. PU 15
   APB ────────► registers, counters, error log, interrupts ──► MSI AXI4

   PU  ┌──────────────────────────────────────────────────────────────────┐
       │ 2 x AXI4 rd ──► stream DMA ──► weight FIFO ──────► sequencer      │
       │ 1 x AXI4 wr ◄──     │     └──► activation buffer ──►   │          │
       │                     │                                  ▼          │
       │                     │                           32x32 array       │
       │                     │                                  │          │
       │                     └◄── epilogue ◄── accumulator buffer ◄┘        │
       └──────────────────────────────────────────────────────────────────┘

Every dot product is exact. INT8 and FP8 E4M3 products accumulate in 52-bit
fixed point, and the FP32 scales are applied afterwards. The order of the
additions therefore never changes a result, which is what leaves the dataflow,
the logical shape and the partition free to be chosen for speed. The logical
shapes, the two dataflows and their selection rule, the partition policies,
the chain and mesh interconnect and per-PU thermal throttling follow the
article "3D-Stacked NMP and Systolic Arrays Optimize LLM Decoding
Performance" (sections 3.1, 3.2, 4.1, 4.3 and 5.1). Its sizes and performance
figures are not used.

2 Build status
==============

The release contains the units needed to run GEMM and GEMV from the ring to
HBM on one or more PUs, the link router with the REDUCE, BROADCAST and SHIFT
collectives, and the thermal governor. The units and features below are not built in this
release, and the commands that need them complete UNSUPPORTED as the
interface specification describes in section 9.

=============================================== ===================================================
Not built                                       Visible effect
=============================================== ===================================================
Throttle-aware placement                        Throttled PUs keep their work (section 9.3)
Row, rotary and top-k operators                 The PU completes those VECTOR operators
                                                UNSUPPORTED, and ATTENTION completes UNSUPPORTED
IS across K tiles at D = 8 with C of 8 or 16    IS with K > C completes UNSUPPORTED in those shapes
                                                (section 7.4.1)
Chunked activation loads                        GEMMs beyond the activation buffer complete UNSUPPORTED
                                                (specified, section 7.4.1)
Policies other than single and OS-S             IS-S, OS-ST and IS-ST complete UNSUPPORTED
MoE gating and expert dispatch                  MOE completes UNSUPPORTED
=============================================== ===================================================

The sections below describe the whole architecture. Where a part is not built,
its section says so, and the text gives the rules that the unit will follow
when it is built.

3 Clock, reset and configuration
================================

There is one clock, with a target period of 2.6 ns, and one active-low
asynchronous reset. Its deassertion is synchronized by ``gn_rst_sync`` in
``gn_top``, which drives the reset stage (``gn_rst_stage``) at the entry of
``gn_ctl`` and of every ``gn_pu_tile``. The flop of that stage is the only
reset inside its block, so the control and all the tiles leave reset in the
same cycle, three cycles after ``rst_ni`` rises. The link repeaters between
the tiles take the synchronizer output and leave reset one cycle earlier,
while the tiles still hold their links quiet. Every control flop is reset, so
nothing depends on initial values. Ready outputs that are decoded from idle
state are gated with the staged reset, so each gate is a path from the stage
flop to an output port. The engine reset is a register bit. It drains the PUs
and then clears the command processor, the distributor and the PUs while the
registers, ring memory and host port stay alive.

The reset is timed as data. Every synthesis build gives ``rst_ni`` the input
budget of any other port, so the recovery and removal checks of every
asynchronous clear and the paths from the stage flop through the ready gates
to the ports are timed. Before placement the stage drives every clear of its
block on one unbuffered net, so for that net alone the constraints replace
the computed delay and slew by the budget of a tree of BUFx4 with a fanout of
8 at the slow corner (``syn/reset_tree.tcl``). ``make synth-top_reset`` times
``gn_top`` with the tiles as black boxes. It covers the synchronizer, its
paths to the stage of the control and to the repeaters, and the control with
its host ports, but not the paths into the tiles or from the ports of the
control that face them. The tiles' side of the reset is timed only in
``make synth-tile``, against the tile's input budget. Every timing report
holds a reset section (recovery, removal, gated ready paths, untimed clears
and the loads of ``rst_ni``). A missing section, a negative slack in it, an
untimed clear that is not tied, or a load of ``rst_ni`` outside the entry
stage of a block fails the build.

Every module takes the configuration struct ``gn_cfg_t`` from ``gn_pkg`` as
a parameter. ``GnCfgFull`` has 16 PUs of 32x32, ``GnCfgDual`` has two PUs of
32x32 for most simulation, and ``GnCfgLayout`` has two PUs of 8x8 for the
layout build. Bus payloads are request and response structs passed as type
parameters. Every RAM is instantiated through ``gn_sram_1rw``, which maps to
an ASAP7 fakeram macro under ``SYNTHESIS`` and to a behavioural model
otherwise.

4 Units
=======

The block is divided into the units below. PU-level units exist once per PU.

====================== ============================================ ======== =====================================================
Unit                   Modules                                      Per      Function
====================== ============================================ ======== =====================================================
Ring memory            ``gn_ring``                                  block    16 KB ring memory, host AXI port, fetch and record ports
Command processor      ``gn_cmd``, ``gn_cmd_*``                     block    Fetch, decode, semaphores, in-flight table, retire,
                                                                             watchdog, abort, engine reset
Distributor            ``gn_dist``, ``gn_dist_link``                block    Placement, per-PU work queues, router streams
Registers              ``gn_regs``, ``gn_errlog``, ``gn_irq``,      block    APB registers, error log, interrupts and MSI,
                       ``gn_perf``                                           performance counters
Stream DMA             ``gn_dma``, ``gn_dma_*``                     PU       Descriptor walk, read trackers, landing, write
                                                                             coalescing, error drain
Operand buffers        ``gn_wfifo``, ``gn_abuf``, ``gn_accbuf``,    PU       Weight FIFO, activation and accumulator buffers,
                       ``gn_bankbuf``                                        SECDED
Systolic array         ``gn_array``, ``gn_array_*``, ``gn_pe``      PU       32x32 PEs, three logical shapes, both dataflows
Sequencer              ``gn_seq``, ``gn_seq_*``                     PU       Work-item control, tiling, feeding, collection,
                                                                             epilogue
Vector core            ``gn_vec``, ``gn_vec_*``                     PU       16-lane FP32 GEMM epilogue
PU shell               ``gn_pu``                                    PU       Work queue and the PU units above
Link router            ``gn_link``, ``gn_link_*``                   PU       Credit-flowed links, broadcast, reduce, shift
Thermal governor       ``gn_thermal``                               PU       Thresholds, hysteresis, issue-duty throttle
====================== ============================================ ======== =====================================================

No unit of a PU tile or of the shared control has a combinational path from
an input port to an output port. Every output of a unit is driven by its
registers, or by logic whose inputs are its registers, so a path between two
units starts at a register of one and ends at a register of the other, and
each side keeps its half of the cycle. A handshake whose ready must follow
the valid of the same cycle is cut with a skid buffer or a two-entry queue on
the receiving side. ``make synth`` searches every build for a path from an
input port to an output port, ``rst_ni`` included, and in the PU tile and the
shared control also through the ports of each unit, with the paths that the
constraints leave untimed included. The ``rst_ni`` pins of the units are left
out of that search, because they carry the staged reset of their block, a
flop output whose paths are timed whole in the block's build. A path that it finds fails the build. The paths found in
this release are listed among the failures of the known issues.

5 Commands and ordering
=======================

5.1 Fetch and dispatch
----------------------

The command processor reads one 128-byte slot from ring memory, decodes and
checks it, and hands it to the distributor. Decode runs one command at a time
and in ring order, and so does dispatch. Up to 16 commands are in flight
between dispatch and retire, each in one entry of an in-flight table indexed
by a 4-bit command identifier. The distributor splits a GEMM over the PUs of
its PU mask and pushes one work item per PU into that PU's four-deep work
queue. A work item that waits for room in a full queue is held until the PU
takes it, except that it is withdrawn in the cycle in which a cancel that
covers its sequence number is presented on the same port (section 6), so the
PU never queues it. A PU runs its queue in order, so commands on disjoint PU
sets run concurrently and commands that share a PU are ordered on it.

5.2 Completion and retire
-------------------------

Every PU sends exactly one event per work item (done, failed, unsupported or
cancelled), and sends a done or failed event only after every write of the
item has its B response. The command processor marks a command complete when
all its events are in, and the retire stage writes the completion records in
ring order from the head of the in-flight table. A record waits while the
completion ring is full.

5.3 Synchronization
-------------------

BARRIER and SEMAPHORE ADD hold dispatch until the earlier commands on their
PU mask have completed. SEMAPHORE WAIT and the per-command wait field hold
dispatch until a counter reaches a value. The 32 counters live in the command
processor. An add and a wait in the same cycle are resolved with the wait
reading the old value, and a host write in the same cycle as an add is
applied first.

5.4 Read after write
--------------------

AXI does not order a read port against a write port, so a PU waits for the B
response of every earlier write before it issues the reads of a work item. A
work item therefore reads what an earlier command on the same PU wrote. The
cycle model charges the wait.

5.5 Partition plans
-------------------

The distributor resolves the policy of a GEMM at decode from the selection
table of the interface specification (section 8.5). The table needs only
compares and the grid test, which is a compare of PU_MASK with the product of
its row and column occupancy (two 4-bit ORs and a 16-bit compare), so it
fits in the decode stages. The uneven split needs ``floor(L / n)`` and ``L mod
n`` for ``n`` up to 16. No divider is built: a constant table of reciprocals
for ``n`` = 1 to 16 gives the quotient by one multiply and a one-step
correction in a pipelined stage, and the remainder follows from it. Each
member's ``(Ki, oi)`` or ``(Ka, Nb)`` then comes from one multiply-add by its
rank.

A GEMM with IS-S, OS-ST or IS-ST is dispatched as a collective. The
distributor writes the shard, the epilogue role (none, or root) and the
router roles of every PU in the commit cycle, as for REDUCE and SHIFT. The
roles of IS-S are those of a two-direction REDUCE whose local source is the
accumulator buffer instead of the weight FIFO. The roles of OS-ST and IS-ST
are one broadcast line per head and one reduce line per root, set up on the
row and column ports of the mesh, which never collide (section 8.10).

In this release the command processor evaluates the table in its three
decode stages (``gn_cmd_policy``). The first registers the grid test, the
row and column counts and the products ``P x max(D, 8M)``, ``M x ceil(K /
64)`` and X_STRIDE times ``P``, ``nr`` and ``nc``. The second registers the
compares of rows 4 to 7 and the rules of a given policy and of ROOT. The
third adds rows 1 to 3, whose divisibility test is the one of the OS-S shard
width. IS-S, OS-ST and IS-ST are not built, so a GEMM that gets one of them
over two or more PUs completes UNSUPPORTED before dispatch.

5.6 MoE dispatch
----------------

MOE takes the distributor through three steps. The gating item goes to
GATE_PU, and the vector core writes each top-k entry into the gating table,
a 256-entry register file of a 6-bit expert index, a valid bit and the FP32
weight, indexed by token and rank. Dispatch of later commands waits for the
gating item's finish event, which follows the B responses of its T rows. A
64-bit mask of picked experts is kept beside the table. The distributor
places every picked expert on its home or replica by the throttle flags and
keeps one 64-bit pending mask per PU. Each cycle it takes the lowest pending
expert of the next PU, in round-robin order, whose queue has a free slot, so
a full queue never stalls the items of other PUs and every PU still receives
its items in ascending expert index. For each item it forms the token list
from a compare of the table's index column with the expert (32 tokens by 8
ranks, one cycle) and writes the expert index, the 32-bit token mask and the
rank and gate weight of each token (1,158 bits) into a four-entry item table
of the PU, one entry per queue slot, which the PU's sequencer reads at the
start of the item. After the last item it commits the combine collective
with a schedule for every router, built from the table in token and rank
order (section 8.10).

In this release only the body check is built (``gn_cmd_moe``). It uses the
same three decode stages: the stride products, the expert block sizes and
``ceil(E / P)`` from a constant table of reciprocals, then the range sums,
then the range of the expert blocks. A legal MOE completes UNSUPPORTED.

6 Errors, abort and drain
=========================

The first error of a command (an AXI error response, an uncorrectable ECC
error, an illegal command or the watchdog) fails the command. The command
processor stops fetching, sends a cancel with the sequence number of the
first later command to every PU, retires earlier commands normally, retires
the failed command with its code and the later ones as aborted, logs one
record and raises the error interrupt. The ring stays halted until software
clears the error. An illegal command fails at dispatch, before any later
command is dispatched, and sends no cancel.

The watchdog still runs for a failed command whose items have not all
finished, and its expiry cancels from that command's own sequence number. A
cancel names a sequence number and covers every later one, so the dispatch
stage allocates no command while a failed command still has an unfinished
item. The late expiry then finds only the failed command and commands that
were already aborted, and it neither halts nor aborts again.

Every other abort and every engine reset sends a cancel of its own. Two failures
that abort in consecutive cycles, or an abort followed by an engine reset,
therefore give cancels in consecutive cycles, and the second can name an older
or a younger sequence number than the first. Every receiver acts on each
cancel in its own cycle.

A PU drops cancelled items from its queue and stops a running item at the
next burst boundary. The running item still owns its outstanding AXI
transactions, and its DMA drains them. Reads switch to discard mode, in which
RREADY is high, weight-class beats are dropped instead of entering the weight
FIFO, and tracker entries are freed on their last beats. Started write bursts
get all their W beats and their B responses are awaited. The engine reset
uses the same drain before it clears the PUs.

A request of the sequencer's feed or collector, or a VECTOR write piece, that
waits when its item stops is held unchanged until its receiver takes it, and
the drain waits for it. A descriptor that waits for room in the DMA queue is
withdrawn in the first cycle of the abort, in which the DMA empties the queue.
A step that waits in a cycle closed by the thermal gate is dropped by the
stop, because a critical gate would never open for it.

Other internal requests that wait are withdrawn by the stop, flush or engine
reset of their item. Each receiver is stopped or cleared by the same event
and keeps nothing of a request it has not taken, so no work is lost or
duplicated. The VECTOR unit's requests are withdrawn one cycle late. In the
first cycle of a stop or a clear the element-wise pass, the rotary datapath
and the activation unit can still hand the lanes the group offered in that
cycle, and the row engine can still issue one buffer read and pass one
group. The read is drained, and the write pieces drop the results of those
groups. The ports are listed in the table below.

=============================== ================================= ==================================
Sender                          Request                           Withdrawn by
=============================== ================================= ==================================
``gn_dma_rd_port``              Weight slot (``wslot_valid_o``)   Stop
``gn_dma_agen``                 Burst (``burst_valid_o``)         Stop
``gn_seq_epi``                  Write piece, vector-core input    Stop
``gn_pu_vec_pass``              Vector-core input                 Stop or clear, one cycle late
``gn_pu_vec_act``               Vector-core input                 Stop (flush), one cycle late
``gn_pu_vec_rot``               Vector-core input                 Stop or clear, one cycle late
``gn_pu_vec_row``               Buffer read, vector-core input    Stop or clear, one cycle late
``gn_pu_vec_row_acc``           Finished row                      Stop (drop)
``gn_pu_coll``                  Collective read                   Stop
``gn_cmd_fetch``                Decoded command                   Engine reset (discard)
=============================== ================================= ==================================

Corrected single-bit ECC errors are counted and do not fail a command.

7 Processing unit
=================

7.1 Stream DMA
--------------

The DMA has two read engines, one per read port, and one write engine. The
sequencer programs it with 4-D descriptors (a base, four counts, byte strides
and, for reserved reads, landing strides), which are cut into bursts of up to
256 bytes. Each read port has a 64-entry outstanding-read tracker, enough for
200 cycles of latency at one beat per cycle. The two read classes share that
limit.

============= ====== =============================================== ==========================================
Class         ARID   Landing                                         Flow control
============= ====== =============================================== ==========================================
Weight        0      Weight FIFO, in issue order                     No space reserved at issue. RREADY low
                                                                     while the FIFO row is not free
Reserved      1..63  Activation or accumulator buffer, by ID,        Landing space reserved at issue
                     at an address fixed at issue
============= ====== =============================================== ==========================================

A port is blocked while a weight beat waits for FIFO space. To keep that from
deadlocking, the reserved reads of a work item are issued first, and weight
bursts beyond the free FIFO space are held until all reserved reads of the
item have landed. The write engine takes pieces of results and coalesces
consecutive ones into 64-byte aligned beats with WSTRB and bursts of up to
four beats that never cross 256 bytes. It takes one piece per cycle. When a
piece starts a new beat, the beat assembled so far leaves the coalescer in
the same cycle, and a burst that the next beat cannot extend closes in the
cycle in which that beat opens the next burst. A burst that its first beat
already fills (the last beat of a 256-byte range) then stays open until the
next cycle queues its AW, because one cycle queues one AW. Pieces that share
no beat and bursts that do not extend each other therefore still leave at
one beat per cycle. Only the final beat of an item waits one cycle behind a
burst that it cannot extend.

The address generator hands over one burst per cycle. A reserved burst can
bring a second burst along in the same cycle, either the rest of its row past
the 256-byte boundary or the whole next row of dimension 1 when that row fits
in one burst. Each read port queues up to eight bursts and takes two in one
cycle, so both ports issue in the same cycle and rows shorter than a burst
still load at 128 bytes per cycle, the rate that Tres of the cycle model
assumes (interface specification, section 12). This holds when the row
stride spreads the rows evenly over the two pseudo-channels. Weight bursts are
always whole bursts and go one per cycle.

A port issues at most one burst per cycle and paces its requests to two beats
of data per cycle, twice the rate of its R channel. It keeps a count that
adds the beats of each burst it issues and drops by two every cycle, and it
issues a burst only while the count is at most two. This still fills the
latency window quickly at the start of a stream, but IDs that are freed
together go out spread over several cycles. Sent back to back, their data
would come due in the same cycles and leave the port idle later.

The rates below were measured by ``make test-dma`` with the HBM model at
latency 150, no jitter and 64 rows per stream.

============ ==================== ================ ==========================================
Row bytes    Strides              Tres (cycles)    Rate over both ports
============ ==================== ================ ==========================================
64           64, 128, 192, 320    32               128 B per cycle, load within Tres + Lr + 8
128          128, 192, 384        64               128 B per cycle, load within Tres + Lr + 7
192          192, 256, 448        96               128 B per cycle, load within Tres + Lr + 7
============ ==================== ================ ==========================================

A collective block read (``gn_coll_rd_t``, section 8.5) is walked by one
chunk walker per stream, each handing one chunk per cycle to the queue of the
port that its address bit 8 selects, as one weight-class burst of one to four
beats. With ``split`` the walker of stream ``s`` visits only the chunks whose
bit 8 equals ``s``, so it feeds port ``s`` alone, and a full queue or FIFO half
holds back only its own stream. A row of one chunk belongs to one stream
only. A stride with bit 8 clear gives every such row to the stream of the
base, and a stride with bit 8 set gives the rows to the streams in turn, so
each walker then steps two rows at a time and never visits a row without a
chunk of its own. Without ``split`` one walker visits every chunk
in row order and sends each to the port of its bit 8, so up to two bursts
are issued per cycle with ``split`` and one without.

While a collective read runs, each read port packs its beats into its
assembly slots in arrival order, four to a slot whatever the burst
boundaries, and the slots of port ``p`` go in order to half ``p`` of the
weight FIFO (rows 0 to 31 for port 0 and 32 to 63 for port 1) with the number
of beats they hold. ID 0 returns in order on a port, so each half holds its
port's beats in walk order. A slot with fewer than four beats is closed when
its port has nothing outstanding and no beat waiting, because the stream may
need those beats before more are issued on that port. A second walker per
stream replays the same walk beat by beat and takes each beat from the half of
its port. It sets the lane mask of the last beat of each row and ``last`` on
the final flit. Each half reads whole rows into a two-row buffer and frees a
row as its data returns, and the halves take the FIFO's read cycles in turn.
One row write and one row read every two cycles carry four flits each, which
is the rate of both streams.

A read error of a collective burst is reported with the burst address, and an
uncorrectable ECC error in a row with address 0, as for a GEMM. A stop ends
the issue, discards returning beats as for a GEMM and presents no further
flit. A flit already presented stays valid until it is taken or the engine is
cleared, and the clear leaves collective mode. The DMA takes a request only
when no descriptor, read or FIFO write is in progress, and it takes and drops
a request that arrives during a stop.

The collective rates below were measured by ``make test-dma`` with the HBM
model at latency 150, no jitter and every flit taken at once. The bound
column is ``Lr + max(F, Tr)`` of the stream with the most flits, with ``Tr``
taken from ``Bp`` as in the interface specification (section 12.1). The last
flit is counted from the cycle in which the request was taken.

=============================================== ====== ===== ======= ========== =========
Block                                           Split  F     Bp      Bound      Last flit
=============================================== ====== ===== ======= ========== =========
8 rows of 8,192 bytes, stride 8,192             yes    512   128     662        678
64 rows of 512 bytes, stride 512                yes    256   64      406        422
256 rows of 64 bytes, stride 256                yes    128   128     452        382
128 rows of 256 bytes, stride 256               yes    256   64      406        422
32 rows of 1,024 bytes, stride 1,024            no     512   64      662        676
512 rows of 64 bytes, stride 64                 no     512   256     754        750
128 rows of 200 bytes, stride 256               no     512   64      662        676
128 rows of 128 bytes, stride 192, base 0x40    no     256   80      452        420
=============================================== ====== ===== ======= ========== =========

Every stream whose flits are not limited by ``Tr`` delivers one flit per
cycle after its first, and the last flit comes at most 16 cycles after the
bound. These 16 cycles fall within the 48 that the collective bound gives
the weight FIFO and the stages behind it.

7.2 Operand buffers
-------------------

Every buffer is built from single-port ASAP7 fakeram macros without a write
mask, and each 64-bit lane carries 8 SECDED check bits in a companion macro.
The buffers are sized as follows.

=================== ======= ======================================================== ==========================================
Buffer              Size    Macros                                                   Rate
=================== ======= ======================================================== ==========================================
Weight FIFO         16 KB   8 x fakeram7_64x256 data, 8 x fakeram7_256x32 check      128 B in and 128 B out per cycle
Activation buffer   64 KB   8 banks of fakeram7_256x256 and fakeram7_256x32          256 B per cycle over all banks
Accumulator buffer  64 KB   8 banks of fakeram7_256x256 and fakeram7_256x32          256 B per cycle over all banks
Ring memory         16 KB   2 banks of fakeram7_256x256 and fakeram7_256x32          One 512-bit access per cycle
=================== ======= ======================================================== ==========================================

The weight FIFO holds 64 rows of 256 bytes. A weight burst lands in the row
given by its issue sequence number, and its 32-byte words are rotated across
the eight data macros so that one read returns the same step of every panel in
a tile. Writes and reads alternate cycles because the macros are single-port.
During a collective read the FIFO runs as two halves of 32 rows with
unrotated rows (section 7.1). A write then needs only its own row to be free,
a read addresses every macro at one row, and the DMA frees rows one at a
time.
Each data macro has its own check macro (fakeram7_256x32, of which 64 words
are used), because one read addresses every data macro at a different row.

The activation and accumulator buffers are eight banks of 256 rows of 256
bits. A request names one row, a set of banks and, for a write, the lanes it
replaces. It is granted when every bank it names is free, and read data
returns three cycles after the grant. Because the macros have no write mask, a
write of part of a bank's word is a read-modify-write that holds its bank for
two cycles.

Each port has a request entry of one request. ``req_ready_o`` is high while
the entry is empty, and for a priority port also only while no bank writes
back a read-modify-write, so it comes from flops and never from the request
of the same cycle. A request that is taken is granted in that cycle when its
banks are free, and otherwise it waits in the entry, which holds the port
until the grant. A round-robin port is therefore taken at once, and its read
data can return later than three cycles after the handshake. A priority
request that is taken is granted in the same cycle unless an earlier
priority port asks for its banks, so its read data returns three cycles after
the handshake.

Each buffer serves a fixed list of client ports. The first ports of the list
are priority ports, which carry the streams that cannot stall, and the others
are round-robin ports. The clients of this release are listed in the table
below, with the rate each can reach when no other client holds its banks.

================== ======== ================================================ ============ =========== ==========================
Buffer             Ports    Client                                           Class        Banks       Rate
================== ======== ================================================ ============ =========== ==========================
Activation         0, 1     DMA landing of read ports 0 and 1                round-robin  2           64 B per cycle each
Activation         2        Array operand feed                               round-robin  1 to 8      256 B per cycle
Activation         3        SHIFT and GEMM gather slots (whole words)        round-robin  2 to 8      256 B per cycle
Accumulator        0        Array results, OS drain (whole rows)             priority     8           256 B per cycle
Accumulator        0 to 7   Array results, IS drain, port p writes bank p    priority     1           32 B per cycle each
Accumulator        8, 9     DMA landing of read ports 0 and 1                round-robin  2           64 B per cycle each
Accumulator        10       Epilogue read of results                         round-robin  1 to 4      128 B per cycle
Accumulator        11       Epilogue read of weight scales                   round-robin  2           64 B per cycle
Accumulator        12       Epilogue read of the residual                    round-robin  1 or 2      64 B per cycle
================== ======== ================================================ ============ =========== ==========================

Arbitration runs once per cycle in three steps.

1. Priority ports are taken in port order. A priority port that asks claims
   its banks, also while it is held back, so no later port can take them. A
   priority request can pass a round-robin request that waits in its entry.
2. Each bank with a queued scrub (below) gives its next cycle to the scrub if
   the bank is still free. A queued scrub claims its bank in either case.
3. Round-robin requests are taken in port order. A request waiting in its
   entry is older than one at a port, and requests taken in the same cycle
   rank in port order. The oldest request claims its banks even when it is
   not granted, and every request claims its banks from younger requests of
   its own row, so no request overtakes an older one of its row in a shared
   bank.

No read-modify-write or scrub is granted in a cycle that has a write-back
and a priority request, so the next cycle has no write-back. A priority port
therefore waits at most one cycle in a row when no earlier priority port asks
for its banks.

A round-robin request is granted after at most ``2 Nrr - 1`` cycles of
waiting, where ``Nrr`` is the number of round-robin ports. Cycles in which a
priority port or a scrub holds or claims a bank that the request or an older
one asks for are not counted, and neither are cycles in which
read-modify-writes are held back for a priority port. At most ``Nrr - 1``
older requests are oldest before it, each for at most two counted cycles,
one while a write-back blocks it and one in which it is granted, and the
request itself waits at most one counted cycle as the oldest.
The bounds are carried by the assertions ``a_round_robin_wait``,
``a_priority_same_cycle`` and ``a_priority_wait`` of ``gn_bankbuf``.

Priority ports keep their rate, less one cycle after a read-modify-write of
another client in any bank. A round-robin port is guaranteed one grant in
every ``2 Nrr`` counted cycles and reaches its full rate when no other port
shares its banks. The bounds of this release are given in the table below.
An OS drain holds every bank for at most 32 consecutive cycles once per tile,
and IS drains hold a bank for at most 4 cycles in every 8, which gives the
bounds with priority traffic. Each scrub adds at most two cycles in its bank.

==================== ====== ================================= ======== ========================
Buffer               Nrr    Case                              Bound    Longest measured wait
==================== ====== ================================= ======== ========================
Activation           3      round-robin ports only            5        5 (``make test-mem``)
Activation           4      with port 3 of the slots          7        not measured
Accumulator          5      round-robin ports only            9        9 (``make test-mem``)
Accumulator          5      with an OS drain of 32 rows       41       41 (``make test-mem``)
Accumulator          5      with IS drains                    21       21 (``make test-mem``)
Accumulator          5      vector slots, lane read port 10   0        0 (``make test-mem``)
==================== ====== ================================= ======== ========================

During a VECTOR work item the accumulator buffer holds two 32 KB unit slots,
and slot ``s`` (0 or 1) occupies banks ``4s`` to ``4s + 3``. The vector core
reads its slot through port 10 at up to 128 bytes per cycle, because the
array drains and the other epilogue ports are idle while a VECTOR item runs.
Landing port ``p`` writes only banks ``4s + 2p`` and ``4s + 2p + 1`` of the
slot that is loading. A unit with one source sends its 256-byte bursts
alternately through read ports 0 and 1. X of ADD and MUL lands through port
0 and X2 through port 1, so the 16 X and 16 X2 values of one issue cycle lie
in different bank pairs. No port therefore names a bank of the slot that the
vector core reads, and each of its reads is granted in the cycle it asks
unless a scrub holds the bank.

Corrected errors are counted per 64-bit lane, that is per SECDED code word
with a corrected single-bit error, and reported as a count per cycle. A
double-bit error is flagged to the reader and never counted. The weight FIFO
counts every corrected lane of every read. It does not write corrected words
back, because the feeder reads each word of a row once before it releases
the row, and the next burst into the row replaces every lane.

The activation and accumulator buffers count each stored single-bit error
once and write it back corrected, except for reads of priority ports, which
are described in the first rule below.

* A client read counts the corrected lanes of the banks it reads. A read of a
  round-robin port also queues a scrub of that row in each such bank. A read
  of a priority port queues none, because a priority port reads only to
  accumulate and its write replaces every lane of the word, and it counts
  the corrected lanes again at each read until that write.
* A scrub is a read-modify-write that replaces no lane. It re-reads the word,
  so a write that came after the queuing read is never undone, and writes it
  back with every single-bit error corrected. It counts nothing.
* A client read-modify-write counts the corrected lanes it keeps and writes
  them back corrected. Lanes that it replaces are not counted.
* A lane with a double-bit error is written back as stored, so the next read
  reports it again.
* While a scrub of a row is queued or in its read cycle, reads and
  read-modify-writes of that row in that bank count nothing, because the read
  that queued the scrub has counted the lanes.

Each bank queues up to four scrubs, oldest first. A queued scrub takes its
bank at the first cycle that no priority port holds or claims and no
read-modify-write is held back, and round-robin ports wait behind it. Only round-robin reads queue scrubs, and one is queued
two cycles after its read is granted, so when the first scrub of an empty
queue is queued at most two more round-robin reads of the bank are in
flight, and no round-robin read is granted until the queue is empty again. A
bank therefore never holds more than three queued scrubs, whatever the
priority ports do. The assertion ``a_scrub_bound`` checks the bound of three
and ``a_scrub_room`` that no scrub is lost, and ``make test-mem`` fills a
queue to three behind a priority port.

The count reaches the PU through the ``ecc_corrected_o`` output of
``gn_abuf`` and ``gn_accbuf`` and the ``rdata_single_o`` output of
``gn_wfifo``. The parameter ``EccBits`` sets their width, and a count that
does not fit is saturated. The default of one bit reports whether any lane was
counted in the cycle.

7.3 Systolic array
------------------

The array has 32x32 PEs. A PE multiplies in two stages, an 8x8 signed
multiply of the significands and a shift into fixed point, and accumulates
into a 52-bit register. The LSB is 1 for INT8 and 2^-18 for FP8, so every
product is exact and K up to 16384 cannot overflow.

The physical rows form one group of 32 (shape 32x32), two groups of 16
(16x64) or four groups of 8 (8x128). Each group has its own weight input at
its top edge and activation input at its left edge, so the skew never exceeds
the 32 columns plus the group height. The sequencer presents steps aligned in
time, and the array applies the skew and deskew itself.

In output-stationary (OS) mode each group accumulates its own 32 output
columns, weights flow down and activations flow right. After the last step of
a tile each PE moves its sum into a capture register. Once the previous tile
has left the drain registers, every capture register moves into its drain
register in one cycle, and the drain registers shift out while the next tile
computes. In input-stationary (IS) mode each PE
holds one activation loaded through a shadow register, partial sums flow
right, and a combiner adds the group outputs into one result per step.

The mode, clear and capture controls travel with the operand wavefront, so a
tile in one mode or shape can follow a tile in another on the next cycle. A
tile never enters a PE before the previous tile's wavefront has passed it.
When the group height shrinks, the array holds its step input until the old
wavefront has passed every PE that the new one would reach, which costs up to
24 cycles. A change of dataflow alone needs no hold, because each PE keeps
its order. Each PE holds one capture and one drain. The capture registers
move into the drain registers in the cycle in which the last PE captures, R +
D cycles after the tile's last step, or later if the previous drain has not
left, and a PE that captures in that cycle writes its drain register
directly. An OS tile that follows another OS tile of R rows therefore runs
without a stall when it has at least R + D - 1 steps.

The step and stationary handshakes leave the array from flops. A step that
the spacing rules hold waits in a one-entry skid, and the step port reopens
once the skid has emptied. The port follows the thermal gate, which the
array registers from the next-cycle gate (``open_next_o``), so no step is
accepted in a closed cycle. A step held in the skid enters the grid when the
spacing allows it, also in a closed cycle, so a critical gate that stays
closed never leaves a step behind. The stationary shift enable and the load
and drain enables are registered once per grid row, so a stationary load
lands one cycle after it is accepted, which the 2D-cycle spacing between a
swap and the next load already covers.

7.4 Sequencer
-------------

The sequencer runs the work items of its PU one at a time. For each item it
checks the per-PU limits, chooses the shape from M and the dataflow from the
shard (K, Ns), programs the DMA with the reserved loads of X, the weight
scales and the residual followed by the weight stream, feeds the array from
the weight FIFO and the activation buffer, collects the results in the
accumulator buffer, runs the epilogue through the vector core at 16 lanes per
cycle and hands the output pieces to the DMA write engine.

The dataflow is a property of the stored weight tensor, chosen from K and Ns
and never from M, so one stored tensor serves every batch size. A GEMM with
X_GATHER runs OS only, loads its own slice of X into slot 0 and feeds each
later slice once the gather unit has written it (section 8.6).

7.4.1 K tiles and activation chunks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

IS across several K tiles is built as described here. Chunked activation
loads are specified in the interface specification (sections 8.9 and 12) but
are not built in this release, so a GEMM with ``M x roundup(K, 64)`` above
64 KB completes UNSUPPORTED. The group and chunk loops below and the DMA
changes at the end of this section are the plan for them.

The sequencer runs a work item as up to four nested loops. The outer loop
takes the groups of at most four output tiles, the next the activation
chunks, the next the output tiles of the group, and the inner loop the K
steps of the chunk (OS) or the passes over the chunk's K tiles (IS). An item
without chunks has one group and one chunk, and an OS item or an IS item
with K <= C has one pass per tile, so the loops reduce to the tile loop of
this release. The table lists the state that the loops keep.

=================== ===================================================== ==============================
State               Meaning                                               Range
=================== ===================================================== ==============================
``group``           Group of output tiles, chunked items only             0 to ``Ng - 1``
``chunk``           Activation chunk of the group                         0 to ``Nc - 1``, at most 15
``half``            Half of the next chunk load, flips on every load      0 or 1
``tile``            Output tile, its result slot is ``tile mod 4``        0 to ``Nt - 1``
``ktile``           K tile of an IS pass                                  0 to ``Kt - 1``, at most 511
``first_pass``      The pass writes its lanes instead of adding           chunk 0 and K tile 0
``last_pass``       The epilogue follows the pass or the drain            last chunk and last K tile
=================== ===================================================== ==============================

The control unit programs the weights of a K-tiled item tile by tile while
the array runs. Each output tile takes one descriptor for its whole K tiles
(``G`` panels, the tile's bursts of each panel, ``floor(Kp / G)`` K tiles)
and one more for a last K tile of fewer panels. The DMA queues two
descriptors behind the one it runs, so the descriptors of a tile are handed
over while the tiles before it stream.

The activation window of the feed holds the X columns of one K tile, one
64-byte chunk per row, or two at C = 128. Once the stationary load of a pass
has taken the window, the window is released and the loader fetches the K
tile of the next pass. An IS step carries zeros in place of activations,
because its PEs take them from the stationary registers, so the refill of the
window cannot change a step that waits for a closed gate. The first step of
an IS pass carries the swap, which moves the shadow registers into the
stationary registers without a cycle of its own, and it waits until the
shadow registers hold its K tile. The feed then loads the next K tile into
the shadow registers as soon as the array allows a load, 2D cycles after the
swap. The load takes D cycles, so the next swap waits only when a pass is
shorter than 3D cycles. With K > C the feed issues a step at most every
``S_K = max(1, R / 8)`` cycles, which extends the gap that the 32x32 shape
already keeps between IS steps. Padding columns are read from the weight FIFO
but never stepped. The step tag carries the column and two flags, one for a
pass that adds to its lanes (K tile 1 and later) and one for the last K tile,
whose blocks end the tile.

The collector adds partial sums on their way into the accumulator buffer.
When the first column of a four-column block of an adding pass arrives, it
reads the old words of that block, ``ceil(M / 8)`` reads on each of the bank
ports 0 to 7, into a buffer of old lanes that holds two blocks (``2 x D``
words of 256 bits). The lane reads take the ports ahead of the block writes,
and a block is written once it is full and its old lanes are back, as the
sum of four 64-bit lanes per word. At ``S_K = 1`` a block lasts four
cycles. The read is granted one cycle after the block's first column and
returns three cycles later, and the block is written about six cycles after
its first column, two cycles before the block buffer takes the block after
next. A read and a write that each slip by one cycle behind the write-back of
another client's read-modify-write therefore still fit, and the assertion
``a_is_block_free`` of ``gn_seq_collect`` checks that no result overwrites a
block that has not been written. A pass reads the lanes that the previous
pass of the same tile wrote, at least 3D cycles earlier, so those writes have
always landed. The 32 adders sit on the path from the block and old-lane
registers to the write data, which has not been through synthesis.

For an OS drain with accumulation (chunked loads, not built) the collector
will read each slot row through port 0 and write the sum one cycle later, so
the drain takes 2D cycles instead of D. The same 32 adders will serve both
cases, because one item never drains in both dataflows. The buffer use per
step and shape is given in the table.

======= ======= ================================ ===================================
Shape   ``S_K`` IS bank accesses per port        OS accumulating drain
======= ======= ================================ ===================================
8x128   1       2 in every 4 cycles              All banks, 2D cycles per tile
16x64   2       4 in every 8 cycles              All banks, 2D cycles per tile
32x32   4       8 in every 16 cycles             All banks, 2D cycles per tile
======= ======= ================================ ===================================

IS accumulation leaves at least half of every bank to the round-robin ports
over each window of ``4 S_K`` cycles. Next to an accumulating OS drain the
wait bound of the round-robin ports becomes 9 + 2D cycles (73 at D = 32).
Neither figure is measured. No test-mem case runs IS accumulation, and the
OS drain with accumulation is not built.

K tiles need every tile of the IS layout to be whole 256-byte bursts, that
is ``C x D >= 256``. This holds in every shape at D = 32. In the 8x8 layout
configuration (D = 8) the shapes with C of 8 and 16 fail it, so an IS GEMM
with K > C in those shapes still completes UNSUPPORTED there.

An accumulation read counts the corrected lanes of the word it reads and
queues no scrub, because the sum it writes back replaces every lane of that
word. A double-bit error in the word fails the item as any uncorrectable
buffer error does. The priority ports therefore still queue no scrub, and the
bound on the scrub queue of section 7.2 holds.

For chunked loads the DMA will change in three points.

1. The address generator gets a second descriptor slot, for reserved reads,
   and issues its bursts ahead of those of the weight slot. The sequencer
   hands over the next chunk load when the array frees its half, while the
   weight stream of the current chunk keeps running.
2. A chunk descriptor lands row ``m`` at byte ``32768 x half + m x Kx`` of
   the activation buffer, with the landing stride Kx. It reads
   ``roundup(Kc, 64)`` bytes of each row, where Kc is the chunk's width.
3. Every weight descriptor carries the index of its chunk load. The hold
   rule lets the bursts of a descriptor go without limit once that load and
   every earlier one have landed, and otherwise only while the FIFO has a
   free row for the burst after every burst already issued.

The weight stream is programmed in the order in which the array takes it.
For an OS item, chunk ``c`` and tile ``t`` read rows ``c Kx`` to
``min(Kp, (c + 1) Kx) - 1`` of the tile's G panels, one run per panel, so
the last chunk takes the padding rows up to ``Kp - 1``. For an IS item, tile
``t`` and K tile ``j`` read columns ``tC`` to ``tC + w - 1`` of panels
``jG`` to ``jG + G - 1``, one run of ``w x D`` bytes per panel. Each run is a
whole number of 256-byte bursts at D = 32, and the runs of one item cover
each panel exactly once.

7.4.2 Partial output and expert items
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A member of a partitioned GEMM runs its shard as an ordinary work item with
the epilogue replaced by a partial output. The drain or the IS partials land
in the result slots as 64-bit lanes, and the router reads a slot once the
last pass or chunk of its tile has written it and frees it once both of its
streams have taken the last flit. A slot that the router has not freed holds
back the tile that would reuse it, so the link credits pace the array and no
lane is overwritten. The router reads partials through a priority port of
the accumulator buffer at up to 128 bytes per cycle, the rate that the IS
accumulation of section 7.4.1 also uses, and the sinks and sources of a
broadcast use the activation buffer ports of SHIFT. A root runs the epilogue
on the sums that the router delivers. It loads the scales and residual of
each tile with reserved reads while the previous tile is reduced, keeps the
tile's scales in a 512-byte register, read once per tile, and reads the
residual through a round-robin port at up to 64 bytes per cycle. Its buffer
then carries at most 192 bytes per cycle in the reduction, plus the drain of
its own later tiles when they overlap, which the ``Br`` term of the interface
specification (section 12.5) charges.

An expert item runs the gate and up projections as two GEMM passes over the
same gathered rows in the activation buffer, the rows being landed from byte
0 by one reserved read per token. The epilogue of each tile pair computes
SILU and the product on the vector lanes, quantizes ``h`` and writes it to
the activation buffer from byte ``roundup(M x roundup(H, 64), 256)``, past
every token row, where the down projection finds it as its X. The
down projection's epilogue multiplies by the gate weight of each row and
writes the FP32 rows to the staging rows of their tokens and ranks.

7.5 Vector core
---------------

The vector core in this release is the GEMM epilogue. It has 16 FP32 lanes,
is fully pipelined with one vector per cycle, and contains the fixed-to-FP32
converter (which takes the full 64-bit lane), an FP32 multiplier, a fused
multiply-add and the converters to BF16, FP8 E4M3 and INT8. A lane input can
also be an FP32 value, which passes the converter through a delay of equal
length.

VECTOR work items go from the PU's queue to their own unit (``gn_pu_vec``),
one item at a time with the sequencer and the collective unit. It runs the
element-wise operators ADD, MUL, DEQUANT, REQUANT, SILU and GELU in one pass
(``gn_pu_vec_pass``) and ROTARY in a pass of its own (``gn_pu_vec_rot``),
with the sources of each unit of section 9.2.7 of the interface
specification landed in one of two slots while the other computes. Both
passes read the slot through the same response streams (``gn_pu_vec_rsp``)
and hand their results to the same output stage (``gn_pu_vec_out``).
Each element-wise group of 16 elements reads X through accumulator-buffer
port 10, X2 through port 11 and the per-channel scales through
activation-buffer port 2, widens them to FP32 and sends them through the
epilogue lanes as the operands listed below. ROTARY sends its ``dp`` of
section 7.5.1 in place of ``x``. The output converters and the write coalescer then
take the lanes' results at up to 64 bytes per cycle.

================= ====================== ===================== ================== ============
Operator          Weight-scale operand   Addend                Output scale       Wide result
================= ====================== ===================== ================== ============
ADD               1.0                    ``x2``                OUT_SCALE          yes
MUL               ``x2``                 -0                    OUT_SCALE          yes
DEQUANT           ``P[i]`` or SCALE      -0                    OUT_SCALE          yes
REQUANT           ``P[i]`` or SCALE      -0                    1.0                no
SILU, GELU        1.0                    -0                    OUT_SCALE          yes
ROTARY            1.0                    -0                    OUT_SCALE          yes
================= ====================== ===================== ================== ============

The output scale is OUT_SCALE for FP8 E4M3 and INT8 output and 1.0
otherwise.

The lanes form the wide results of section 9.2.2 of the interface
specification with their FP32 units. For such an operator the pass hands
each lane its input and its weight scale with their exponents moved to zero,
so that both significands lie from 1 to 2, and a signed 10-bit exponent
offset (``gn_vec_dexp_t`` of ``gn_vec_pkg``), the sum of the two moved
exponents. A finite nonzero X scale (``g`` of RMSNORM and 1.0 otherwise) and
the weight scale ``RECIP(l)`` of SOFTMAX lie from 2^-64 to 2^75, so the
X-scale product and the fused multiply-add, whose addend is -0, stay in the
normal range and round to 24 significant bits exactly as the wide products
do. ADD moves both of its terms by the larger of their exponents and hands
that exponent as the offset, so the sum of the fused multiply-add is its exact sum rounded to 24
significant bits. A term whose moved exponent falls below -126 is handed as
a zero of its sign, because the other term then lies from 1 to 2 and the
rounded sum does not change. Its sign still gives the side of the exact
sum, which the pass hands on as described below. The output-scale
multiplier adds the offset to the exponent of its product before its one
rounding, so it rounds ``y_w x OUT_SCALE``, or ``y_w``, once to FP32 with
subnormal results kept. A subnormal FP32 input is normalized by a
leading-zero count and shift (``fp32_to_wide`` of ``gn_vec_pkg``). The
element-wise pass holds two register stages between its join and the lanes,
the operand register with the wide forms and the lane input register with
the moved operands and the offset. The row engine holds one, with the wide
forms and a skid entry beside it for a group that joins while the lanes hold
the stage, and it moves the forms and sums the offset on the way to the
lanes. The activation unit does both in its existing last stage. Zeros, infinities and NaN are handed unchanged while a
finite partner is still moved, so that no finite product underflows to zero
beside an infinity. An offset below -512 is saturated, which changes no
result, because the product is then below 2^-290 for every X scale and
OUT_SCALE, and no offset exceeds 256. The GEMM epilogue, REQUANT and
the collective conversions hand the offset 0 and unmoved operands, so they
keep the roundings of section 8.3. LAYERNORM, when it is built, needs a
fused multiply-add that takes its addend ``B[i]`` with an exponent of its
own, because ``B[i]`` times a power of two is not an FP32 value in general.

Beside the offset, each lane operand carries the side of the exact value
``v`` of its wide result (``gn_vec_side_t`` of ``gn_vec_pkg``), and each
vector carries a wide flag. Both are registered at the input of
``gn_vec`` with the offset, so they add no cycle. The output roundings
take a tie to that side only when the flag is set, and the sources set it
as listed below.

================================== ========== ===========================================
Source                             Wide flag  Side handed to the lanes
================================== ========== ===========================================
ADD                                1          Set by a term dropped below 2^-126, else exact
MUL, DEQUANT                       1          Exact
SILU, GELU                         1          Side of ``x (x)w SIGMOIDW`` (``gn_vec_wmul``)
ROTARY                             1          Side of ``dp`` (``gn_vec_dot2``)
RMSNORM, SOFTMAX                   1          Exact
REQUANT, GEMM epilogue, collective 0          Exact
================================== ========== ===========================================

Where the lane's fused multiply-add rounds the wide result, its own side
replaces the one handed in, so ``SideExact`` is handed wherever the lanes
form the last rounding. SOFTMAX therefore hands ``RECIP(l)`` as the weight scale
and 1.0 as the X scale, because the side of the X-scale product does not
reach the output. The attention output lanes keep the flag clear.

With the flag set, the output-scale multiplier takes a tie on its grid
(normal, subnormal or at the overflow threshold) to the side of the FMA
where the FMA rounded and to the handed side otherwise, and reports the side
of its own rounding where it was inexact. The BF16 converter takes its tie
to that reported side, which makes its result the rounding of ``v`` also
when the FP32 value is subnormal. With the flag set, a finite product that
overflows in the multiplier gives the largest finite FP32 value, and a
finite value that overflows BF16 in the converter gives 0x7F7F, with their
signs. The FP8 E4M3 and INT8 encoders saturate such a ``q`` to the same code
as an infinity. With the flag clear every tie goes to even and every
overflow to infinity, as section 8.3 of the interface specification gives.
An assertion of the lane checks that the FMA never rounds an operand whose
handed side is not exact.

The slots are the lower and upper 128 rows of the accumulator buffer, not the
bank halves described below, because the DMA lands the beats of a burst at
consecutive buffer addresses.

7.5.1 Rotary pass
~~~~~~~~~~~~~~~~~

A ROTARY unit holds the whole heads that fit in 2,048 elements. Its size
comes from a constant table indexed by ``HEAD_DIM / 2``, so no divider is
needed, and a unit that does not start on a 64-byte beat lands from the beat
that holds its first element, with the element offset passed to the pass.
The positions are preloaded like LEN. The first unit of each row reads the
row's position from the activation buffer through the port that the
element-wise pass uses for P and LEN, which ROTARY does not use, forms the
table row address in two cycles (product, then sum) and loads the table row
after the unit's X, at byte 16,384 of the slot. Its table element offset
(bits 5:2 of the address) is kept per slot for the pass.

The pass walks each head in blocks of up to 16 pairs, ``j`` to ``j + 15``
of the lower half. Each of the four operands of a block (the lower and upper
X elements, the cosines and the sines) starts at an arbitrary element, so it
is read as one or two aligned 16-element words and shifted into the lanes.
The reads are issued in up to four steps, given in the table below. A second
word is read only when the operand spills into it, because no data were
landed past the unit.

====== ================================ ================================
Step   Port 10                          Port 11
====== ================================ ================================
0      First word of ``x[h0 + j]``      First word of ``x[h0 + j + D/2]``
1      Second word, if needed           Second word, if needed
2      First word of ``c_j``            First word of ``s_j``
3      Second word, if needed           Second word, if needed
====== ================================ ================================

A complete block goes to the rotary datapath twice, as its lower group
``dp(a, c, b, s)`` and its upper group ``dp(b, c, -a, s)``. Per lane the
datapath holds one exact two-product unit (``gn_vec_dot2``), built like the
fused multiply-add with a second multiplier in place of the addend path. Both
48-bit products are normalized by a leading-zero count, so a subnormal
operand leaves no leading zeros. The product with the smaller exponent is
aligned to the other in a 52-bit sum of a carry bit, 48 bits, two guard bits
and a sticky bit, and the sum is normalized and rounded once to 24
significant bits with an exponent of its own. Bits fall below the window only
when the exponents differ by 3 or more, and the kept result then ends at bit
23 of the larger product or above, so the sticky bit rounds as those bits
would. For equal exponents the difference is negated when it comes out
negative. The unit takes ``FmulStages + FmaStages`` cycles, the latency of
the multiplier and fused multiply-add that it replaces, in the stages listed
below.

===== ==========================================================
Stage Work
===== ==========================================================
1     Operand register, special results decided from the classes
2     Both significand products
3     Both products normalized in steps of 32, 16, 8, 4, 2 and 1
4     Order by exponent, alignment distance
5     Smaller product aligned, sticky bit
6     Sum or difference
7     Sum normalized in steps of 32, 16 and 8
8     Sum normalized in steps of 4, 2 and 1
9     Rounding to 24 bits, ties to even
10    Exponent after a carry of the rounding
11    Wide result register
===== ==========================================================

The pass forms the moved significand and the offset from the wide result
register without a register of their own, so ROTARY adds no cycle ahead of
the lanes, and the lanes round ``dp``, or ``dp x OUT_SCALE``, once. The side
of the rounding of ``dp`` goes to the lanes with it. The datapath stalls as
a whole when the lanes do not take its last stage. Only
the lane mask and the tag are delayed beside the units.

A block of ``n`` pairs takes two to four read cycles and two lane cycles for
``2n`` results, so heads of 16 elements and more issue within the four
cycles per 16 elements of the cycle model. Smaller heads do not, because
every block reads at least one word per operand.

7.5.2 KV cache entries
~~~~~~~~~~~~~~~~~~~~~~

The pass addresses each group's results by Y_LAYOUT. A row group is one piece
at its offset in the row. A pieces entry group is one piece of 16 bytes, and
two of them fill 32 strobed bytes of one beat. The output stage splits a
column entry group into one piece of one byte per lane, 32 bytes apart. A
group has 16 lanes, or fewer in a ROTARY entry with heads shorter than 32
elements. The write coalescer merges each two pieces into one beat of two
strobed bytes, so the 128 pieces become 64 beats. The pieces leave at one per
cycle, so a column entry takes 128 cycles at the output stage where the cycle
model allows 80.

7.5.3 Activation unit
~~~~~~~~~~~~~~~~~~~~~

SILU, GELU and MUL with ACT 1 or 2 first pass each group through the
activation unit (``gn_pu_vec_act``), which hands the lanes ``f(x)`` in place
of ``x``. Per lane it holds a special-function unit, the two multipliers and
the fused multiply-add of the GELU argument, the ``1 (+) e`` adder and the
two products of SIGMOIDW and ``x (x)w SIGMOIDW(z)``. These units sit beside
the epilogue lanes instead of sharing their fused multiply-add, and the unit
takes a group in every second cycle for every activation, faster than the
issue cycles of section 12.2 of the interface specification assume. The
special-function unit takes the EXP of a group and, ``SfuLatency +
FaddStages`` cycles later, its RECIP. A group is therefore taken only when
its EXP will not meet a RECIP, and never in two cycles in a row. The
special-function unit cannot stall, so a group is taken only when its
context entry has room, and its SIGMOIDW waits in a result FIFO of the same
depth until the lanes take it. The stores are listed in the table below, and
their depths follow ``SfuLatency`` of ``gn_vec_pkg``.

================= ============ ===============================================
Store             Entries      Contents
================= ============ ===============================================
Context           14           ``x``, ``x2``, lane mask and tag of a group
Exponentials      8            Wide ``e`` and the sign of ``z`` until the
                               RECIP ends
Results           14           Wide SIGMOIDW of a group until the lanes take
                               it
================= ============ ===============================================

The exponential, the logistic function and ``f(x)`` are carried in the wide
form of the interface specification (section 9.2.4). A wide value
(``gn_wide_t`` of ``gn_vec_pkg``) is held as a sign, a signed 10-bit unbiased
exponent, 23 fraction bits and the zero, infinity and NaN flags, and it is
never subnormal. The sum of two exponents is formed in the 11-bit
``gn_exp_t`` and stored in 10 bits, and an assertion checks that every finite
result fits. The special-function unit returns EXPW in this form beside its
FP32 result. The ``1 (+) e`` adder takes the FP32 result, which is EXPW
passed through ``ldexp`` and therefore subnormal or +0 below 2^-126. Every
such ``e`` gives the sum 1, as the exact value would. The SIGMOIDW product
and ``x (x)w SIGMOIDW(z)`` use ``gn_vec_wmul``, a four-stage multiplier of an
FP32 operand and a wide operand that normalizes a subnormal FP32 operand,
rounds to 24 significant bits and never denormalizes. The exponentials and
the results are stored in the wide form, 37 bits per lane.

The final product ``f(x) (x)w x2`` is a wide result of the lanes (section
7.5), with ``x2`` = 1.0 for SILU and GELU. SILU and GELU hand the lanes the
side of the rounding of ``f(x)``, which the product with 1.0 keeps. MUL
hands ``SideExact``, because the lanes round ``f(x) (x)w x2`` once more and
take the side from that rounding. The unit hands the lanes ``f(x)`` and
``x2`` with their exponents moved to zero and the exponent offset. An
``f(x)`` that is ±0 only because EXPW reached its clamp, while ``x`` is
finite and nonzero, is handed as 1.0 of its sign with the offset -512, so an
infinite ``x2`` gives the infinity of section 9.2.5 of the interface
specification and a finite one the signed zero. This step takes one stage
ahead of the lanes, so the activation unit hands a group to the lanes five
cycles after it pops the context and result stores.

A stop or an engine reset empties the three stores and drops every group
that leaves the special-function chain until the chain is empty, and no new
group is taken meanwhile. The RECIP of a dropped group enters neither the
SIGMOIDW multiplier nor the exponential store, because its ``e`` was
cleared or never stored, but the group is counted until it would have left
the multiplier, so the stop ends only after the whole chain is empty.

7.5.4 Row operators
~~~~~~~~~~~~~~~~~~~

RMSNORM and SOFTMAX run on the row engine (``gn_pu_vec_row``), which takes the units of
whole rows of section 9.2.7 of the interface specification from the same two
slots. A unit of ``R`` rows lands by one descriptor of ``R`` rows, each
rounded up to 64 bytes and packed at that size in the slot, and P lands in
the activation buffer ahead of the first unit, followed by LEN. The engine
runs two passes over the rows of a unit, both through accumulator-buffer
port 10 and activation-buffer port 2.

* Pass 0 reads the valid length of each row, sends RECIP of its FP32 count
  to the special-function unit of lane 0 and streams the row into 16 fused
  multiply-adds (``gn_pu_vec_row_acc``), one per lane, each with eight
  accumulators. Group ``g`` of a row goes to accumulator ``g mod 8`` and
  starts from +0 in the first eight groups, and elements past the valid
  length enter as +0. The last result of every accumulator lands in a
  staging file of the 128 partials.
* The sum tree (``gn_pu_vec_row_tree``) combines the staging file in the
  seven levels of section 9.2.3 of the interface specification. Each level
  (``gn_pu_vec_row_level``) has its own adders (16, 8, 4, 2, 1, 1 and 1) and
  result registers and reads the level above in place. A level reads a row
  in four cycles and, by its schedule, can start a new row every eight
  cycles.
* The scalar step forms ``v = fma(Q, RECIP(nf), EPS)`` on its own fused
  multiply-add and ``g = RSQRT(v)`` on ``gn_vec_rsqrt``, and stores ``g`` for
  the row.
* Pass 1 issues a row once its ``g`` is stored and sends each group through
  the epilogue lanes with ``x`` as the input, ``g`` as the X scale,
  ``P[i]`` as the weight scale and no residual, ``x`` and ``P[i]`` moved as
  for every wide result (section 7.5), so the lanes form ``(x (x)w g) (x)w
  P[i]`` and round it once with the output scale. The second product is
  rounded in the lanes' fused multiply-add, which gives the side. Elements
  past the valid length are written as +0. A subnormal ``x`` or ``P[i]`` is normalized in
  the cycle that joins the two windows, and the offsets are summed in an
  output stage that hands the group to the lanes. The stage takes a new
  group in every cycle in which the lanes are ready.

SOFTMAX runs three passes over the rows of a unit, all through port 10 only,
on the softmax datapath of the engine (``gn_pu_vec_row_soft``). Each of its
16 lanes holds a multiplier and a fused multiply-add, which form ``s = x (x)
SCALE`` and then ``fma(x, SCALE, c)``.

* Pass 0 reads the valid length of each row and forms the pair ``(s, e)`` of
  every element with ``c = -s``. Each lane keeps a running pair maximum of
  its elements of the row, and elements past the valid length enter as
  (-inf, +0). The pair order of section 9.2.3 of the interface specification
  is a total order on the bit patterns, and a NaN ``s`` gives the NaN pair in
  any order, so the maximum does not depend on the order in which the
  elements are taken and equals that of the fixed order. At the end of the
  row the 16 lane maxima are combined in four registered levels and stored
  as ``(m, r)`` of the row.
* Pass 1 issues a row once its maximum is stored. It forms ``fma(x, SCALE,
  -m)`` and sends it with ``r`` to the 16 special-function units of the
  activation unit, whose input subtraction gives ``d``, so the units return
  ``EXP(d)``. With ``m`` infinite the argument is +0 where ``s = m`` and -inf
  elsewhere. The exponentials enter the accumulators of pass 0 of RMSNORM
  with a multiplier of 1.0, because ``fma(e, 1.0, q)`` is ``q (+) e``, and the
  sum tree forms ``l``.
* The sum of a row returns to the datapath as a RECIP argument for lane 0 in
  a cycle in which no EXP enters, and ``RECIP(l)`` is stored as the gain of
  the row. While a RECIP waits, no EXP group is issued, so it enters within
  the depth of the datapath.
* Pass 2 issues a row once its gain is stored, forms ``EXPW(d)`` on the
  same special-function units and sends its wide result, moved as in section
  7.5, through the epilogue lanes with 1.0 as the X scale and ``RECIP(l)``
  as the weight scale, so the lanes' fused multiply-add forms ``EXPW(d) (x)w
  RECIP(l)`` with its side and the lanes round it once with the output
  scale. A row whose maximum is -inf is written as +0 in OUT_FMT (all bits
  zero).

The special-function units cannot stall, so an output group is issued only
when the result FIFO (``SfuLatency + FmulStages + FmaStages + 6`` entries,
29) has an entry for it. Each pass issues one group per cycle, 3 issue cycles
per 16 elements where the cycle model charges 5.

The stores of the row engine are listed in the table below.

================= ============ ===============================================
Store             Entries      Contents
================= ============ ===============================================
Accumulators      8 per lane   Running sum of squares, or sum, of a row
Staging           128          Partials of the row that the accumulators finish
Held              128          Partials of the row that the tree reads
Tree levels       127          Sums of each level of one row
Lengths           16           Valid length of each row of the unit
Reciprocals       16           ``RECIP(nf)`` of each row
Gains             16           ``RSQRT(v)`` or ``RECIP(l)`` of each row and its ready flag
Row maxima        16           ``(m, r)`` of each row and its ready flag
Lane maxima       16           Running pair maximum of one row in each lane
Output stage      2            Normalized ``x`` and ``P[i]`` of an RMSNORM output group, the second while the lanes hold the first
Softmax results   29           EXPW of an output group, in the wide form, until the lanes take it
================= ============ ===============================================

A finished row moves from the staging file to the held file, which the
tree reads, so the accumulators can finish the next row while the tree
works. The tree releases the held file from a flop in its second read
cycle, before its last read, so the copy waits three cycles after the
release. A summing pass therefore starts a row
only while fewer than two rows are between its issue and the tree, and the
tree takes one row in eight cycles. For short rows this is above the ``S x
G`` cycles per row of section 12.2 of the interface specification, and for
SOFTMAX a row spends about 36 cycles between issue and the staging file. The
units of ``make test-pu`` still meet their bounds, because the bound charges
``Lg`` and ``Lt`` once per unit and the engine's own latency is shorter. The engine borrows the
special-function units of the activation unit through a second port of
``gn_pu_vec_act``, which is possible because VECTOR items run one at a time,
so no activation group is in the chain while a row operator runs. A stop
empties the order and response queues, the staging file, the tree levels and
the stored gains, and the engine ignores every RSQRT that leaves the scalar
step until 75 cycles after the stop began, the longest path through the
step, before it takes a new unit. The softmax datapath empties its result
FIFO, its waiting RECIP arguments and its row maxima in the same way, and
drops every result that leaves its FP32 units or the special-function units
until 31 cycles after the stop began.

SOFTMAX_BLOCK, LAYERNORM and TOPK are not built, and the PU completes them
UNSUPPORTED. The interface specification (section 9.2)
defines them to the bit, and the rest of this section gives the structure
they will be built on.

Each lane gains a special-function unit and eight accumulator registers, and
the core gains a microcode ROM, a cross-lane tree and a streaming top-k
unit. The special-function unit of a lane evaluates EXP or RECIP, one
argument per cycle in total, with its own fixed-point datapath and tables. No pass
needs more, because the densest (SILU, with EXP and RECIP in three issue
cycles) uses two arguments in three cycles. RSQRT is needed only in the
scalar step of the norms, so it is built once, on lane 0. This sizing is a
choice of this microarchitecture and is not visible at the interface. The
``S`` values of the interface specification (section 12.2) assume that the
unit closes at 2.6 ns, which it does after synthesis but before placement
(``make synth-sfu``). The input stage of
the special-function unit subtracts an optional second operand, which takes
the residual ``r`` of the softmax maximum off ``fma(x_i, SCALE, -m)``
without an issue cycle of the lane. The tables and constants are generated
by ``scripts/gn_vec_tables.py``. The lane's multiplier and
fused multiply-add carry every other operation. A step that needs a value and
its rounding error (the compensated sums of LayerNorm) is a short sequence
of ordinary rounded operations on the same units, so no wider adder is
needed, and the extra issue cycles are charged in the cycle model. The
rotary products use their own units, described below.

The special-function units are built as ``gn_vec_sfu`` (EXP and RECIP) and
``gn_vec_rsqrt``. ``gn_vec_sfu`` serves the activation unit and RECIP of
the row length of RMSNORM, and ``gn_vec_rsqrt`` the scalar step of
RMSNORM. They follow the
fixed-point steps of the interface specification (section 9.2.4) exactly.
Only the input subtraction of ``gn_vec_sfu`` is an FP32 operation, on its own
three-stage adder (``gn_vec_fadd``), because the definitions of the operators
round ``d_i`` before EXP. The argument is then reduced in integers. EXP
multiplies the significand by the 32-bit constant ``E_LOG2E`` and shifts the
product into ``T``, a signed fixed-point value with 23 fraction bits, whose
integer part becomes the ``ldexp`` exponent and whose fraction gives the
segment and ``t``. For the activation unit EXP runs as EXPW, a third
operation of the unit. Its lower clamp is -288, so ``T`` uses all 32
magnitude bits. The decompose stage keeps the top 33 bits of the product,
because an argument from -288 to -256 takes them unshifted. From the
decompose stage on EXPW runs as EXP, and the ``ldexp`` stage of
``gn_vec_sfu_poly`` adds ``n`` to the exponent of the rounded significand
into a second, wide output register in the same cycle as it applies
``ldexp`` to the FP32 result.
Passes 0 and 1 of SOFTMAX keep EXP with its FP32 result, pass 2 takes EXPW
with its wide result through the second port of the activation unit, and
``gn_vec_rsqrt`` and the attention units leave the wide output unread. RECIP and RSQRT normalize a subnormal argument
and take the segment and ``t`` from the fraction field directly. A 128-entry table per
function, read in a stage of its own, gives the three coefficients. The rest
is ``gn_vec_sfu_poly``, which both units instantiate. It evaluates the
quadratic in Horner form with two small multipliers (15 by 16 and 25 by 17
bits in ``gn_vec_sfu``), normalizes the sum by at most one place and rounds it
once to an FP32 significand. A special result of section 9.2.4 rides beside
the quadratic and replaces the value ahead of the final ``ldexp``
(``gn_vec_ldexp``), which applies the exponent in one stage and rounds a
subnormal result once more. EXP and RECIP share the table read, the
quadratic and the ``ldexp`` stage, so both functions have one latency. The
tables are the generated constant package
``gn_vec_tab_pkg``. The latencies are named in ``gn_vec_pkg`` and given in the
table below.

================ ======================= =====================================================
Unit             Stages                  Steps
================ ======================= =====================================================
``gn_vec_sfu``   12 (``SfuLatency``)     Subtract 3, product with ``E_LOG2E`` 1, shift to
                                         ``T`` 1, table read 1, quadratic and rounding 5,
                                         ``ldexp`` 1
``gn_vec_rsqrt`` 8 (``RsqrtLatency``)    Decompose 1, table read 1, quadratic and rounding 5,
                                         ``ldexp`` 1
================ ======================= =====================================================

The formats are sized to the vector accuracy target with margin. Against
float64 the functions are within 2.1 FP32 ulp (EXP), 0.9 (RECIP) and 1.5
(RSQRT) over the sweeps of ``make test-vec-accuracy``, and every operator
built on them stays within 0.51 BF16 ulp in the same run. RECIP is kept close
to a correctly rounded reciprocal because LAYERNORM corrects its mean pair
with ``rn = RECIP(nf)`` only once, so the error of the mean grows with the
square of the error of ``rn``. RSQRT has 64 segments per binade, because a
LAYERNORM output near zero, where ``d_i (x)w g`` cancels against ``B[i]``,
shows the error of ``g`` many times over. With 32 segments such an output of
the random cases reached 0.23 BF16 ulp in FP32. EXP needs less, and its error
comes mostly from truncating ``T`` to 23 fraction bits.

An operator is a fixed list of passes. A pass streams the unit in its
accumulator buffer slot through the lanes, 16 elements per issue cycle, and
spends as many issue cycles per 16 elements as it has multiply and
fused multiply-add operations per element. Element ``i`` of a pass goes to
lane ``i mod 16`` and, for a reduction, to accumulator ``(i / 16) mod 8`` of
that lane, so that a dependent add of the 7-stage fused multiply-add never
waits on its own result. The eight accumulators and then the 16 lanes are
combined in the fixed tree of the specification. Between passes a scalar step
on lane 0 turns the reduction into the next pass's operands (``m``,
``RECIP(l)``, the mean pair, ``RSQRT(v)``) and broadcasts them. The passes of
each operator are listed below, with the lane operations per element.

================= ============================================================ =========================================
Operator          Passes                                                       Issue cycles per 16 elements
================= ============================================================ =========================================
SOFTMAX           1: ``s`` and ``e``, pair maximum. 2: ``d``, EXP, sum.        1 + 2 + 2
                  3: ``d``, EXPW, ``EXPW (x)w RECIP(l)``, output
SOFTMAX_BLOCK     1: ``s`` and ``e``, pair maximum. 2: ``d``, EXP and EXPW,    1 + 2
                  sum, output
RMSNORM           1: sum of squares. 2: two products, output                   1 + 2
LAYERNORM         1: compensated sum (``two_sum`` and the residual add).       7 + 3 + 4
                  2: ``d``, sum of squares. 3: ``d``, product, FMA, output
SILU, GELU        1: argument, EXP, RECIP, products, output                    3, 6
ROTARY            1: exact two-product sum per output element, output          4
DEQUANT, REQUANT  1: product, output                                           1
ADD, MUL          1: sum or product (and the activation), output               1 (4 or 7 with SiLU or GELU)
TOPK              1: ``s`` and ``e``, streaming top-k. Scalar step: EXP of     16 (one candidate per cycle),
                  K values, sum, RECIP, weights. With TOPK_ALL, 2: ``d``,      18 with TOPK_ALL
                  EXP, sum
================= ============================================================ =========================================

In pass 1 of the softmax operators the multiplier forms ``s`` and the fused
multiply-add forms ``e`` from it in the same issue cycle, and the lane keeps
a running pair maximum per accumulator. A unit of a row operator can hold up
to 16 rows. Each pass issues the rows one after another, and the tree and
scalar step of a row run while the next rows issue, so their latency is paid
once per unit and not once per row. This is what lets one attention block of
8 rows of 256 scores finish in 480 cycles.

The output converters take the last pass's results to OUT_FMT and hand them
to the write coalescer at up to 64 bytes per cycle, the rate of the write
port, so a unit's results never return to a buffer. The sources of the next
unit land in the other 32 KB slot of the accumulator buffer while a unit
computes, and P, B, the valid lengths and the positions stay in the
activation buffer for the whole work item. The streaming top-k unit keeps the
best eight (pair, index) entries of the row in a sorted register file,
inserts one candidate per cycle and drops masked experts. The scalar step of
a row runs on lane 0 while the unit takes the next row. Attention uses its
own fixed-point form of the block step (section 7.6).

The streaming top-k unit is built as ``gn_vec_topk`` but is not yet
connected to the lanes. Every entry of its sorted file compares the candidate
with its own contents in the same cycle, and the entries below the insertion
point move down by one, so a candidate is inserted in one cycle without a
search. The file holds eight entries whatever K is, and the result gives K
and the count ``K'`` of ranked entries. The pair order is that of the
interface specification (section 9.2.3). Each word of the pair is compared
through an unsigned image in which -0 lies below +0, a NaN ``s`` lies below
every number, and equal pairs go to the lower index, so candidates may
arrive in any index order. A candidate whose masked flag is set or whose
``s`` is -inf takes no entry. A NaN ``e`` beside a number ``s`` does not
arise from section 9.2.3 and is ordered by its bits.

Within one cycle a row start empties the file, the candidate is inserted and
a row end copies the file to a two-entry result queue. The file is therefore
free for the next row in the cycle after a row end, and the queue head
appears two cycles after the row end. A row end waits in the input stage
only while both queue entries are held, and ``ready_o`` then holds every
input. Because ``ready_o`` is taken from flops, it has no path from
``res_ready_i``. When the scalar step takes longer per row than the rows
take to stream, the queue fills and the candidates wait, which the cycle
bound charges as ``Lrow`` per row (interface specification, section 12.2).
The unit closes 2.6 ns after synthesis but before placement, with 16,510
cells (``make synth-topk``).
The ports are listed in the table below, where the structures are those of
``gn_vec_pkg``.

================ ====== ============================================================================
Port             Dir    Function
================ ====== ============================================================================
``ready_o``      out    Inputs of this cycle are taken. Low only while a row end waits behind two
                        held results
``start_i``      in     Row start. Empties the file before the candidate of the same cycle
``k_i``          in     K of the row, 1 to 8, taken with ``start_i``
``cand_valid_i`` in     A candidate in ``cand_i``
``cand_i``       in     ``gn_topk_cand_t``: ``s`` and ``e`` (FP32), expert index (6 bits), masked flag
``end_i``        in     Row end, after the candidate of the same cycle. A row without candidates has
                        its start and end in one cycle or in two
``res_valid_o``  out    The queue head holds a row's result
``res_ready_i``  in     The scalar step takes the head
``res_k_o``      out    K of the row
``res_ranked_o`` out    ``K'``, the smaller of K and the number of ranked candidates
``res_entry_o``  out    Eight ``gn_topk_entry_t`` (``s``, ``e``, index) in rank order, rank 0 in
                        element 0. Entries at rank ``K'`` and above are not used
================ ====== ============================================================================

For a REDUCE at ROOT the PU's collective unit (section 8.6) drives the lanes
in place of the epilogue. Lanes 0 to 7 take the flit of sink 0 and lanes 8 to
15 the flit of sink 1. A half whose sink has no flit in that cycle enters with
its lanes masked, so each half advances on its own and one half never waits
for the other. The unit sets every lane's weight scale to 1.0 and turns the
residual off, so the multiply of step 3 returns ``f1`` unchanged and the lanes
give steps 1, 2 and 4 of the epilogue with SCALE in place of X_SCALE. The
vector tag carries each half's valid bit, poison bit and lane mask to the
unit's writers. INT64 output does not use the lanes.

7.6 Attention
-------------

ATTENTION is not built in this release. The interface specification defines
its body, its result and its bound (sections 9.1 and 12.4), and this section
gives the structure that the sequencer, the buffers and the vector core will
follow. Every PU of PU_MASK runs the command alone on its own memory.

**Tile schedule.** The sequencer alternates QK and PV tiles on the array in
the order QK(0), QK(1), PV(0), QK(2), PV(1) and so on, ending with PV(NB - 1).
The weight-class stream carries K and V in the same order, so the array never
waits for a block out of turn, and the vector core has the time of one PV
tile and one QK tile to turn the scores of block ``b`` into P before PV(b)
starts. The alternation is by tile, not by step. A PE has one 52-bit register
that serves as the IS partial-sum stage or the OS accumulator, so a QK step
and a PV step cannot share a PE in alternate cycles. Over a GQA block the
array still takes one K row and one V row per two cycles on average, which
is the 128 bytes per cycle that the two ports deliver.

The tiles of the two kinds of group are listed below.

====== ========= ========= =================== ======================================== =======================
Group  Tile      Dataflow  Shape               Operands per step                        Output
====== ========= ========= =================== ======================================== =======================
GQA    QK(b)     IS        8x128               Q stationary, one K row of 128 bytes     8 scores per cycle
GQA    PV(b)     OS        8x128               P column of 8 heads, one V row           8 x 128 lanes, drained
MQA    QK(b, g)  OS        32x32               Q column of 32 heads, one K panel row    32 x 32 scores, drained
MQA    PV(b, g)  OS        32x32               P column of 32 heads, one V panel row    32 x 32 lanes per slice
====== ========= ========= =================== ======================================== =======================

A GQA QK tile is the IS GEMM with M = HEADS, K = 128 and one token per
step, and its scores leave the combiner at one token per cycle. Q is loaded
into the stationary registers once per command and stays there through the
PV tiles, which do not use them. A GQA PV
tile is the OS GEMM with M = HEADS and N = 128 over the tokens of the block.
An MQA QK tile holds up to 32 heads as rows and 32 tokens as columns and
reduces over d inside the PEs, so only final scores are drained. An MQA PV
block runs as four d-slices of 32 columns. Rows beyond HEADS are masked, so
an MQA group of 9 to 32 heads runs in the 32x32 shape with the cycles of 32.

**Weight FIFO.** A GQA row of K or V is 128 bytes, so one 256-byte FIFO row
holds two steps. The FIFO runs with unrotated rows, as for a collective, and
the feeder reads one row every other cycle. For an MQA group of more than 32
heads, each block's K panels and V panels are read by every head group. The
feeder sets a mark at the first FIFO row of a block's K (or V) and rewinds to
it for the next group, and the rows are freed only after the last group has
read them. K(b + 1) and V(b) are 8 KB each and fill the 16 KB FIFO
together, so K(b + 2) enters only after the last QK group of block ``b + 1``
has released K(b + 1). It then lands during the PV tiles of block ``b``, which
take at least 388 cycles against the 64 that 8 KB needs at the FIFO's rate.
Its bursts are issued earlier and wait in the ports with RREADY low, which is
allowed for weight-class beats. Every KV byte is therefore fetched once.

**Buffers.** The accumulator buffer holds the scores and the PV results as
64-bit lanes, and the activation buffer holds Q, the valid lengths, P and the
running output. The architecture plan placed the running output in the
accumulator buffer, but the MQA score and PV slots take 48 KB of it, so the
output is kept in the activation buffer. Each buffer is divided into slots
as given below, in bytes.

==================== ====================================== ============ ============
Buffer               Slots                                  GQA          MQA, H = 80
==================== ====================================== ============ ============
Accumulator          Scores, two slots of one block         32,768       32,768
                     and head group
Accumulator          PV results, two slots of one tile      16,384       16,384
Activation           Q rows and valid lengths               1,088        10,560
Activation           P, two slots for every head group      4,096        12,288
Activation           Running output ``O``, FP32             4,096        40,960
==================== ====================================== ============ ============

Both buffers stay within 64 KB, and the activation buffer sets the limit of
80 heads for an MQA group. The clients and their ports are listed below.
They use the ports of section 7.2 that GEMM uses, and the pass and the
combine share the epilogue read port of the vector core.

=============================== ============ ========================= ======================================
Client                          Buffer       Port                      Rate
=============================== ============ ========================= ======================================
GQA scores (IS results)         Accumulator  Priority, IS drain        64 B per cycle while QK runs
MQA scores and all PV results   Accumulator  Priority, OS drain        8 KB per tile, 128 B per cycle
Pass reads of scores            Accumulator  Round-robin, epilogue     128 B per cycle
Combine reads of PV results     Accumulator  Round-robin, epilogue     128 B per cycle
P writes, output reads/writes   Activation   Round-robin, vector       Whole 32-byte words
Q and P reads of the array      Activation   Array feed                As for GEMM activations
=============================== ============ ========================= ======================================

Over a GQA block the accumulator buffer carries 16 KB of scores in, 16 KB
of score reads, 8 KB of drain and 8 KB of PV reads in 512 cycles, 96 bytes
per cycle against 256. In an MQA PV slice of 97 cycles it carries 8 KB of
drain, 8 KB of combine reads of the previous slice and on average 4 KB of
the next block's pass, 20 KB against 24.8 KB. The round-robin clients can
fall behind within one slice, which the interlocks below make safe, and the
bound charges no stall for it (Known Issues).

**Vector core step.** The maximum of each head over the block is taken on
the 64-bit scores of its valid tokens as they are written, by a comparator
tree on the score write port, so it is known when the last score of a block
lands. The block's pass then streams the scores through the 16 lanes. Each
lane subtracts the block maximum in integer form ahead of the fixed-to-FP32
converter, multiplies by SCALE, evaluates EXP in its special-function unit,
and encodes ``e_t x 256`` as E4M3 in its output converter. An integer adder
per head sums the P values exactly, and one scalar step per head compares
the block maximum with the running one, forms ``alpha`` or ``beta`` with one
EXP, and updates ``l``. A GQA pass runs token-major, two tokens of 8 heads per cycle, and a
word assembler per head writes P to the activation buffer in whole 32-byte
words. P of 32 tokens is complete after 16 cycles, so PV can start on the
first words while the pass continues at twice the rate at which PV takes
them. An MQA pass runs head-major, one head row of 64 scores in four cycles.
After each PV tile has drained, a combine pass forms ``fma(O[j], alpha,
PV_j)`` or ``fma(PV_j, beta, O[j])`` per element into the running output,
one issue cycle per 16 elements. After the last block a final
pass forms ``w`` per head, multiplies, converts to OUT_FMT and hands the rows
to the write coalescer.

**Interlocks.** The result must not depend on the rates above, so every
reuse of a slot is held by a flag and never left to timing. The holds are
listed below, and each cycle that one of them costs the array counts as a
result stall.

* A GQA P slot counts, per head, the 32-token words that the pass has
  written. A PV step for token ``t`` waits until word ``floor(t / 32)`` is
  written in every head. An MQA PV tile waits until the pass of its block
  and head group has written every P row.
* A score slot is free once the pass of its block has read its last score.
  A QK tile is not issued until its slot is free, so the score write, which
  cannot stall, never meets a full slot.
* A PV result slot is free once the combine has read it. A PV tile or slice
  is not issued until the slot for its drain is free.
* A P slot is free once the last PV step of its block and head group has
  read it, and the pass that would overwrite it waits for that.
* The combines of one head run in block order on the vector core, so the
  running output is never read before the previous combine has written it.

When the epilogue port is granted at its full rate, none of the holds is
taken in a GQA command after the first PV step of each block, and the bound
of the interface specification (section 12.4) charges only the wait for the
first P word.

**KV cache entries.** The write coalescer merges the pieces of one 64-byte
beat, so a column entry (Y_LAYOUT 1) leaves as 64 one-beat bursts, each with
the two strobed bytes that lie 32 bytes apart in its beat, and a pieces entry
(Y_LAYOUT 2) as four one-beat bursts of 32 strobed bytes, V_PANEL apart. An
abort completes a started burst with its own strobes (interface
specification, section 10).

**Errors.** An error or an abort stops the work item at the next burst
boundary and drains it as a GEMM item does, also when MQA bursts wait at the
read ports with RREADY low, and the Y rows then hold unspecified data.

8 Interconnect
==============

The link router, the mesh wiring between the tiles, the distributor's commit
of collectives and the PU's collective unit are built, and REDUCE, BROADCAST
and SHIFT run on them. The interface specification fixes the commands, their results
and their bounds (sections 9 and 12.1), and the rules that the model check of
the link protocol fixed are given in section 8.8.

8.1 Topology
------------

Each PU has one router, ``gn_link``, with four links to its mesh neighbours
and a local port into its own PU. PU ``p`` sits at row ``p / mesh_width`` and
column ``p % mesh_width``. A link is full duplex, one 512-bit channel each way,
and every channel is credit-flowed on its own. On ``GnCfgFull`` the 4x4 mesh
has 24 links. The chain 0-1-2-3-7-6-5-9-10-11-15-14-13-12-8-4 uses 16 of them
as a closed ring, and the links 1-5, 2-6, 4-5, 6-10, 7-11, 8-9, 9-13 and 10-14
carry only the mesh row and column shifts. On the two-PU configurations the
one E-W link is both the chain and the mesh row.

The routers hold no routing tables. For each collective the distributor
computes every router's streams from the constant chain table below and the
command, and hands them over at the commit (section 8.5). The table gives, for
each PU of ``GnCfgFull``, its chain position and the ports towards the next
and the previous position.

===== ========== ========== ==============
PU    Position   Next port  Previous port
===== ========== ========== ==============
0     0          E          S
1     1          E          W
2     2          E          W
3     3          S          W
4     15         N          S
5     6          S          E
6     5          W          E
7     4          W          N
8     14         N          S
9     7          E          N
10    8          E          W
11    9          S          W
12    13         N          E
13    12         W          E
14    11         W          E
15    10         W          N
===== ========== ========== ==============

On the two-PU configurations PU 0 reaches PU 1 through E and PU 1 reaches PU 0
through W, for the next and the previous position alike.

8.2 Ports and flits
-------------------

The router has the ports below. Link payloads are the ``gn_pkg`` structs
``gn_link_req_t`` (flit and valid, from sender to receiver) and
``gn_link_rsp_t`` (credit, from receiver to sender), passed as type
parameters.

================================ ===== ========================= ===============================================
Port                             Dir   Type                      Function
================================ ===== ========================= ===============================================
``clk_i``, ``rst_ni``            in    ``logic``                 Clock and asynchronous reset
``link_req_i[4]``                in    ``gn_link_req_t``         Incoming flits from N, E, S, W
``link_rsp_o[4]``                out   ``gn_link_rsp_t``         Credits returned to N, E, S, W
``link_req_o[4]``                out   ``gn_link_req_t``         Outgoing flits to N, E, S, W
``link_rsp_i[4]``                in    ``gn_link_rsp_t``         Credits returned by N, E, S, W
``cfg_valid_i``, ``cfg_i``       in    ``gn_link_cfg_t``         Streams of the committed collective
``ended_o``                      out   ``logic``                 Every stream past its last flit, credits home
``ended_count_o``                out   ``logic [2:0]``           Collectives ended on this router, modulo 8
``src_valid_i[2]``               in    ``logic``                 Local source flit offered
``src_flit_i[2]``                in    ``gn_link_flit_t``        Local source flit
``src_ready_o[2]``               out   ``logic``                 Local source can take a flit
``sink_valid_o[2]``              out   ``logic``                 Local sink flit offered
``sink_flit_o[2]``               out   ``gn_link_flit_t``        Local sink flit
``sink_ready_i[2]``              in    ``logic``                 Local sink taken
``clear_i``                      in    ``logic``                 Engine reset
================================ ===== ========================= ===============================================

The router takes the parameters below.

============= ==================== ================================================
Parameter     Default              Use
============= ==================== ================================================
``req_t``     ``gn_link_req_t``    Flit and valid of a channel
``rsp_t``     ``gn_link_rsp_t``    Credit of a channel
``flit_t``    ``gn_link_flit_t``   Flit, also of the local ports
``LaneWidth`` ``LaneBits`` (64)    Width of one adder lane, narrowed only by the
                                   credit proof
============= ==================== ================================================

The links are indexed 0 to 3 for N, E, S and W, which is the port
enumeration ``gn_link_port_e`` minus one. Stream ``s`` of the configuration
takes local flits from source ``s`` and hands local flits to sink ``s``, for
``s`` of 0 and 1. Stream 2 only forwards. The one exception is BROADCAST at
SRC_PU, where streams 0 and 1 are both Source and both send each flit of
source 0, which is taken when every such stream has taken it. A local source
drives ``data``, ``lane_mask``, ``last`` and ``poison``. The router sets
``op``, ``epoch`` and ``stream`` of every flit it sends. The router never
changes ``poison`` of a local flit and never poisons a flit itself except by
combining it with a poisoned one, because poison mode (section 8.7) is
produced by the PU's local sources and sinks.

The PU takes the router's local ports under the names ``link_src_*`` and
``link_sink_*``, and ``link_ended_count_i`` for its forward-only items. A
local sink is driven from a register. Each local source enters through a
two-flit skid buffer, and ``src_ready_o`` is high while the buffer has room
and the configuration reads that source, so it depends on no input of the
same cycle. A flit that arrives at an empty skid buffer reaches its streams
in the same cycle and is kept only when they do not take it, so the first
flit of a stream loses no cycle. A flit taken into the buffer stays there
until its streams take it, also across a commit, and only ``clear_i`` or
``rst_ni`` empties the buffer. The tile ``gn_pu_tile`` holds the PU and its
router, so the top level connects only the links, the configuration and
``ended_o``. The link repeater flops of section 8.3 sit in ``gn_top`` between
the tiles.

A flit is 527 bits. The fields of ``gn_link_flit_t`` are listed below.

============= ======== ==========================================================================
Field         Bits     Meaning
============= ======== ==========================================================================
``op``        526:524  Operation of the collective (``gn_link_op_e``), checked against the role
``epoch``     523      Commit count modulo 2, checked against the router's configuration
``stream``    522      Stream of a two-PU REDUCE that shares one channel (section 8.4), else 0
``lane_mask`` 521:514  Valid 64-bit lanes. Lane ``i`` is ``data[64i+63:64i]``, bytes ``8i`` to
                       ``8i+7`` of the beat
``last``      513      Last flit of a block
``poison``    512      The data is not valid (section 8.7)
``data``      511:0    Eight 64-bit lanes
============= ======== ==========================================================================

8.3 Flow control
----------------

A sender may put a flit on a channel only while its credit counter for that
channel is above zero. The router stage spends the credit in the cycle in
which it moves the flit, and the flit then passes the stage register and the
output register, neither of which ever stalls. The receiver writes each flit
into the input buffer of its port and returns one credit, on the credit wire
of the same link, in the cycle after it takes the flit out of the buffer. A
channel carries at most one flit and one credit per cycle. ``rst_ni`` sets
every counter to the buffer depth and empties every buffer, and nothing else
ever reloads a counter.

The depth is set by the credit round trip, counted from the cycle in which
the stage spends a credit to the first cycle in which it can spend the credit
that the flit gives back. The steps are listed below.

======================================================= ======
Step                                                    Cycles
======================================================= ======
Stage register                                          1
Output register                                         1
Link repeater flop                                      1
Receiver's input buffer, read by its stage              1
Credit register at the receiver                         1
Credit repeater flop                                    1
Counter update at the sender                            1
Round trip                                              7
======================================================= ======

A sender that has at least as many credits as the round trip never waits for
one while its receiver takes one flit per cycle, so the depth must be at least
seven. It is eight (``LinkCreditDepth``), which leaves one entry for a
receiver stage that is held for a cycle, for example by the local operand of
an adder. An input buffer of 8 flits of 527 bits per port is 4,216 flops, and
16,864 per router.

A hop is measured from a flit's entry into the output register of one router
to the entry of the flit it produces into the output register of the next.
It passes the repeater flop, the input buffer, the router stage (forward,
copy, or the 64-bit lane adders, one registered stage) and the output
register, four cycles in all. A flit for a local sink leaves the stage
register one cycle after the stage moves it, so the first flit of a stream
reaches the tail's sink ``4 H + 1`` cycles after the head takes it from its
local source, where ``H`` is the number of hops.

8.4 Streams and roles
---------------------

A router runs up to three streams at a time (``LinkStreams``), each described
by a ``gn_link_stream_t``: a role, an input port, an output port and the
number of blocks the stream carries. A stream has ended when its
``blocks``-th flit with ``last`` set has passed. A REDUCE or BROADCAST stream
carries one block (``blocks`` = 1), whose ``last`` flit is the final flit of
that stream's share of the command. A SHIFT stream carries STEPS blocks, each
ending in a ``last`` flit. An Idle stream has ``blocks`` = 0 and has ended at
once. The roles are listed below,
with the position each takes on a chain (head, middle or tail) and the
condition under which the router stage moves one flit.

============ ======== ============================================= ==================================================
Role         Position Data                                          Moves a flit when
============ ======== ============================================= ==================================================
Idle         none     none                                          never
Source       head     local to output                               local flit valid and output credit
Forward      middle   input to output                               input flit and output credit
Add          middle   input plus local to output, lane by lane      input flit, local flit and output credit
Copy         middle   input to output and to the local sink         input flit, output credit and sink ready
Sink         tail     input to the local sink                       input flit and sink ready
AddSink      tail     input plus local to the local sink            input flit, local flit and sink ready
Loop         none     local to the local sink                       local flit and sink ready
============ ======== ============================================= ==================================================

The adders are exact two's complement 64-bit adders, eight per stream, one
cycle, with the carry out dropped. They add every lane, masked or not, and the
lane mask and ``last`` of the output come from the input flit. The router
checks with assertions that the local flit has the same mask and ``last``.
A local sink is always reserved space (the vector lanes, the write engine or a
reserved slot of the activation buffer) and never waits on a link, so a sink
cannot close a cycle of waits around the ring.

Two streams share a port only in a REDUCE on two PUs. The Source router then
sends the flits of its two local sources in any order, setting ``stream`` to
the number of the stream, and ROOT hands each arriving flit to the AddSink
stream that the bit names. The router sets ``stream`` on every flit of a
stream whose output port another stream also uses, and reads it on every
input port that two streams use. When both streams have a flit and a credit,
the one granted last yields, so they alternate. A configuration against
these rules still sends one flit per credit, because stream 2 then yields
the port to the other streams. The input buffer stays one queue. A flit at its
head waits only for ROOT's own partial of its stream, which ROOT reads without
regard to the link, so sharing the buffer can delay a stream but never stop
it. The bit is used rather than a walk order that both routers
follow, because each read port of a member lands its beats on its own and no
unit holds the merged order. Every other flit has ``stream`` 0.

The distributor assigns the streams as follows. ``P`` is ``num_pu``, and the
first row that matches is used. Positions are chain positions, ``next`` and
``previous`` are the ports of section 8.1, and a PU that is not on a stream's
path has that stream Idle. Unused streams are Idle, and so is a REDUCE stream
whose direction holds no chunk (interface specification, section 9.3), on
every router.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Collective
     - Streams
   * - REDUCE, one member
     - ROOT: streams 0 and 1 Loop, one per half. Every other router is Idle.
   * - REDUCE, ``P >= 3``
     - Stream 0 carries the chunks with address bit 8 equal to 0 downstream. Its head is the first member after ROOT in increasing position and its path runs from the head to ROOT. Stream 1 carries the other chunks upstream, from the first member before ROOT in decreasing position to ROOT. On each path the head is Source, other members are Add, non-members are Forward and ROOT is AddSink. Stream 0 enters through ``previous`` and leaves through ``next``, and stream 1 the reverse.
   * - REDUCE, ``P = 2``
     - The other PU: streams 0 and 1 Source through the port to ROOT. ROOT: streams 0 and 1 AddSink from that port. The channel carries both streams, told apart by the ``stream`` bit.
   * - BROADCAST
     - Stream 0 runs downstream from SRC_PU to the member with the highest position, stream 1 upstream to the member with the lowest position. SRC_PU is Source on both, feeding both from one local flit, and also writes its own copy. Members on a path are Copy, non-members Forward, and the last member of each path Sink. A stream with no member beyond SRC_PU is Idle.
   * - SHIFT, TOPO 0, DIR 0
     - Every member: stream 0 Source through ``next`` and stream 1 Sink from ``previous``, each with STEPS blocks. Every non-member: stream 0 Forward from ``previous`` to ``next`` with STEPS blocks. DIR 1 exchanges ``next`` and ``previous``.
   * - SHIFT, TOPO 1, DIR 0
     - Column 0: Source out E, Sink in E. Columns 1 to ``mesh_width - 2``: Source out E, Sink in W, and stream 2 Forward from E to W for the wrap hop. Last column: Source out W, Sink in W. Every stream carries STEPS blocks. DIR 1 mirrors E and W and the column order. TOPO 2 is the same along columns with S, N and rows.
   * - GEMM with X_GATHER
     - The streams of a SHIFT with TOPO 0, DIR 1 and ``P - 1`` blocks over the members of PU_MASK, so each member sends through ``previous`` and receives from ``next``.
   * - Link transfers inside MOE
     - Specified with MoE dispatch when it is built, from the same roles.

For example, a REDUCE on PUs 0 to 3 to ROOT 0 on ``GnCfgFull`` gives stream 0
the path PU 1 (Source), 2 and 3 (Add), 7, 6, 5, 9, 10, 11, 15, 14, 13, 12, 8
and 4 (Forward) and 0 (AddSink), 15 hops, and stream 1 the path PU 3
(Source), 2 and 1 (Add) and 0 (AddSink), 3 hops. PUs 4 to 15 have stream 1
Idle, and every router ends once both streams have passed their last flits.

8.5 Work items, commit and end
------------------------------

A collective is committed when the distributor pushes its work items into
every PU queue in one cycle and, in the same cycle, drives ``cfg_valid_i``
and each router's ``gn_link_cfg_t``. It commits only when every queue has a
free slot and every router asserts ``ended_o``. It decides on the ready and
``ended_o`` of the previous cycle, which it registers on arrival. A PU's ready
comes from its queue count, so a ready that took no push is still high, and
``ended_o`` falls only after a commit. The configuration holds the
operation, the commit number (``commit``, the commit count modulo 8 including
this commit, whose bit 0 is the epoch of the flits) and the three streams. A router takes its
streams at the commit, not when its PU reaches the work item, so a Forward
stream never waits for its PU. Roles that use local data (Source, Add, Copy,
Sink, AddSink, Loop) wait for the PU to reach its item, and the flits that
arrive meanwhile wait in the input buffer under credit flow.

A router asserts ``ended_o`` when every stream has ended, its stage and sink
registers are empty, every input buffer is empty and every output credit
counter is at the depth. ``ended_o`` is a register, and both resets set it
with an Idle configuration. With ``cfg_valid_i`` in cycle ``t`` it is low in cycle ``t + 1``,
even when every stream is Idle, so the distributor can commit again in cycle
``t + 2`` at the earliest and never commits on the ``ended_o`` of the previous
configuration. In the cycle in which ``ended_o`` rises, ``ended_count_o``
advances by one. The commit count and ``ended_count_o`` are cleared together
by ``rst_ni`` and by the engine reset. Because the next commit waits for every router to end, at
most one collective has flits or credits on the links, and a router that sees
a flit on a port that no stream uses, or a flit whose epoch differs from its
configuration, has found a protocol error, which is an assertion.

A member's work item drives the PU's local part: its DMA streams, the local
sources and sinks of the router, and for REDUCE at ROOT the converter lanes. A
non-member's item is forward-only. It carries the commit number of its
collective and finishes when ``ended_count_o`` minus that number, modulo 8,
is below 4, which means that its router has ended that collective. The
later items of the PU therefore stay behind the collective, but the item
never waits for a later collective. A PU queue holds four items, so at most
three collectives can be committed after the one of a queued item and the
count modulo 8 is never ambiguous. The count is used rather than holding each
commit until every PU has finished the previous collective's item, because
that hold would stop the in-order dispatch of every later command behind the
longest work queued on any PU.

The work item carries this in its field ``coll`` (``gn_coll_t``), which
holds the fields below and is zero for every command that is not a
collective.

=================== ============================ ===============================================================
Field               Type                         Content
=================== ============================ ===============================================================
``link``            ``gn_link_cfg_t``            Router streams of this PU, also driven to the router at commit
``member``          ``logic``                    The PU reads or writes for the collective
``root``            ``logic``                    REDUCE ROOT or BROADCAST SRC_PU
``rows``            ``logic [15:0]``             ROWS
``width``           ``logic [15:0]``             COLS for REDUCE, ROW_BYTES otherwise
``steps``           ``logic [3:0]``              STEPS, 1 for REDUCE and BROADCAST
``dtype``           ``gn_dtype_e``               REDUCE DTYPE
``out_fmt``         ``logic [2:0]``              REDUCE OUT_FMT
``scale``           ``logic [31:0]``             REDUCE SCALE
``out_scale``       ``logic [31:0]``             REDUCE OUT_SCALE
``src_addr``        ``gn_laddr_t``               SRC_ADDR
``dst_addr``        ``gn_laddr_t``               DST_ADDR
``src_stride``      ``logic [31:0]``             SRC_STRIDE
``dst_stride``      ``logic [31:0]``             DST_STRIDE
``dst_step``        ``logic [31:0]``             SHIFT DST_STEP
=================== ============================ ===============================================================

The per-PU ``link``, ``member`` and ``root`` fields need one small
computation per PU from the chain table, and the rest is shared by every PU.

The PU's collective unit asks the DMA for its block reads with one
``gn_coll_rd_t`` (base, rows, row bytes, stride and ``split``). The DMA
returns up to two flit streams as valid/ready ``gn_link_flit_t`` with
``data``, ``lane_mask`` and ``last`` set and ``op``, ``epoch``, ``stream`` and
``poison`` zero. With ``split`` set (REDUCE) stream 0 carries the chunks with
address bit 8 equal to 0 and stream 1 the others, each in row order with
``last`` on its final flit. Without ``split`` (BROADCAST and SHIFT) stream 0
carries every flit of the block in row order and stream 1 is unused. A read
error of the block is reported on the DMA's error outputs as for a GEMM.

8.6 Collective datapaths
------------------------

**REDUCE.** Every member reads its partial as weight-class reads, in row
order. The weight FIFO runs for a REDUCE as two halves of 32 rows, one per
read port, each with its own landing order, read pointer and RREADY, and each
half feeds one stream at one flit per cycle. The DMA walks the chunks of each
pseudo-channel as a descriptor of its own, so a port whose half is full holds
back only its own issue. Because address bit 8 picks both the read port and
the direction, a stream never waits on the other's reads, and each direction
has its own port, FIFO half and RREADY. A split into the first and second
half of the block instead puts both directions on both ports. With the
in-order weight FIFO a member can then take its local flits only in the order
in which they landed, so each direction waits on the other's flits from the
neighbours, and the throughput collapses unless the halves are read one after
the other (Design Review Record, section 4). Whether that split can also
deadlock was not settled. It would work if landing space for each half were
reserved at issue. The split by pseudo-channel needs no reservation and keeps
the rate of one flit per direction per cycle from each member's 128 bytes
per cycle.

ROOT receives two sum flits per cycle, sixteen 64-bit values, and passes them
straight to the sixteen converter lanes of the vector core, lanes 0 to 7 for
the downstream stream and 8 to 15 for the upstream one, each half advancing
on its own (64-bit fixed
point to FP32 with the DTYPE LSB, the SCALE multiply and the output
conversion of the GEMM epilogue). An assembly register per direction collects
each chunk's results into 64-byte pieces, which go to the write engine. With
FP32 output each piece is a one-beat burst, 512 for the reduce target, and
each is outstanding for about ``Lb + 2`` cycles, so one burst per cycle needs
at least ``Lb + 4`` outstanding writes. The write engine allows 64
(``max_outstanding``), which is enough for ``Lb`` up to 60. Longer write
responses would need the assembly to emit one two-beat burst per FP32 chunk. FP32
output fills the write port exactly (two flits of eight values give 64 bytes
per cycle), narrower formats leave it idle part of the time, and INT64 output
needs two beats per cycle, so it runs at half rate, as the bound charges. A
REDUCE uses neither the activation buffer nor the accumulator buffer. ROOT's
own partial arrives up to ``4 (P - 1)`` cycles before the streams do, at most
60 flits per half. A FIFO half holds 32 rows of 256 bytes, and each port packs
four beats into a row whatever the chunk size (section 7.1), so the headroom
is 128 flits per half. Should the streams arrive later, RREADY of the port
stays low until they do. The stall delays only ROOT's own reads and cannot
hang the reduce. The reduction
phase of an IS-S GEMM will use the same streams with its partials read from
the accumulator buffers.

**BROADCAST.** SRC_PU reads its block as one weight-class stream at one flit
per cycle through the weight FIFO. Its chunks go to the port of their bit 8,
each port fills its own half of the FIFO, and the stream takes each chunk from
the half of its port (section 7.1). Its Source streams send every flit both
ways. Each Copy and Sink passes the flit to its write
engine, which writes one beat per flit with the lane mask as strobes.

**SHIFT.** Every member reads its own block through the weight FIFO and sends
it as the first block of its Source stream. Its Sink stream writes block
``k`` of STEPS to DST_ADDR plus ``(k - 1) x DST_STEP`` and, for ``k`` below
STEPS, also into reserved slot ``k`` of the activation buffer, from which the
Source stream sends it as block ``k + 1``. Each block that will be passed on
has its own slot, so the sink never waits. The Source stream waits only for
the flit it is about to pass on, and block ``k + 1`` of one member depends
only on block ``k`` of its predecessor, so the waits cannot close a cycle.
Forwarding is cut-through. The source sends a received flit as soon as its
group of four flits (below) is in the slot, so a step costs the block length
plus a few cycles and not the block length twice.

The sink and the source use the activation buffer 256 bytes at a time, all
eight banks in one access. The sink collects four flits in an assembly
register before it writes them, and the source reads four flits into an
output register, so at one flit per cycle each takes one buffer cycle in
four. No other client uses the activation buffer while a SHIFT item runs,
because a PU runs one work item at a time, and the sink has priority. A read
that loses to a write waits one cycle, which the four-flit register absorbs,
so at full rate neither side loses a flit to a bank conflict. The ``16`` of
the SHIFT bound covers the assembly of four flits, the write, the read and the
output register. A block end that leaves fewer than four flits is written and
read as one access with the unused lanes undefined, because the slots are
private to the item.

**GEMM all-gather.** A GEMM with X_GATHER (interface specification, section
8.14) is decoded as a collective with the plan of a SHIFT (TOPO 0, DIR 1,
``P - 1`` steps, ROWS = M, ROW_BYTES = ``Ks``) and the PU set of every PU.
``Ks`` comes from the same shift and odd-inverse multiply that gives ``Ns``,
and the limits that make the command UNSUPPORTED are checked in the decode
pipeline, so such a command is never committed. The distributor commits it
like any collective. A member receives the GEMM item with ``coll.member``
set and ``coll.link`` holding its streams. A non-member receives the same
item with its opcode changed to SHIFT and ``coll.member`` clear, which the
collective unit runs as a forward-only item.

The PU hands a member's item to the sequencer and to the gather unit
(``gn_pu_gather``) in the same cycle, when both are idle and the collective
unit is idle. While the gather unit is busy (``gather_busy``), it drives the
router's local source 0 and sink 1 and port 3 of the activation buffer in
place of the collective unit. The write engine's piece port and the vector
core stay with the sequencer, because their muxes follow the collective
unit's own busy flag. ``coll_active_o`` is the OR of both busy flags, so a
member of a gathering GEMM counts as having reached its item for the
collective watchdog from the cycle it leaves the queue.

The slots of the gather are whole 256-byte words. Slot ``j`` starts at byte
``j x Sb`` with ``Sb = roundup(M x Ks, 256)``, and row ``m`` of a slot starts
at ``m x Ks``. The sequencer's reserved read of X lands the own slice in slot
0 with a landing stride of ``Ks``. Once that read has landed, the gather unit
counts the words of slot 0 as written and its source sends them. The sink
writes each received slice into the next slot in arrival order, four flits to
a word, and the source reads every word once it is written and sends it on.
The DMA fills slot 0 beat by beat, so when ``M x Ks`` is not a multiple of
256 the last word of slot 0 has banks that the item never wrote. The source
therefore names only the banks of the flits it sends from a word (two banks
per flit), and the buffer checks ECC and queues scrubs only in the banks a
request names. The sink writes whole words, with undefined data in the unused
flits of a block's last word.

The gather unit gives the sequencer's feed the count of words present. The
feed loads chunk ``q`` of slot ``j`` from ``j x Sb + m x Ks + 64 q`` and
issues the load only when the words present reach the end of slot ``j``,
which is the hold rule per slot. The slot base advances by ``Sb`` at each
slot boundary, so no multiply is needed. A chunk held back this way has no
activation block in the feed's window, so the cycle counts as no stall. The
weight FIFO, the DMA and the write engine stay with the sequencer, so the
gather takes nothing from the weight stream.

The item ends when the sequencer has ended its GEMM part and the gather unit
has ended its streams. The sequencer holds its event until the gather unit
is idle, and the PU sends one event, failed with the gather unit's code if
the gather failed after the GEMM part had ended. The gather unit keeps the
index of the first poisoned flit of each slot, as the collective unit does
for SHIFT, and poisons every flit that it sends from that slot from that
index on. A received poisoned flit, or an uncorrectable ECC error on a slot
read, fails the gather with code 0x09 or 0x05 and stops the GEMM part through
the sequencer's error input. A stop of the sequencer before its own slice
has landed makes the gather send slot 0 poisoned without reading it and pass
the received slices on. A cancel of the item, at the queue or later, puts the
gather unit into poison mode, in which it sends every remaining flit
poisoned and drops the remaining flits of its sink. In both modes the sink
takes no flit beyond the last block of its stream. Any other stop of the sequencer
leaves the gather running clean.

**PU collective unit.** The work queue of the PU hands an item with opcode
REDUCE, BROADCAST or SHIFT to the collective unit (``gn_pu_coll``) and every
other item to the sequencer. Only one of the two holds an item at a time, so
events leave in queue order, and the unit shares the DMA's abort and clear,
the write engine's piece port and the vector core with the sequencer through
muxes that follow its busy flag (``coll_active_o``). A result leaves the
vector core to the unit that holds it when the result comes out, so each unit
that drives the core (the epilogue, the pass and row engines of the VECTOR
item unit and the collective unit) counts the vectors inside it and stays busy
until the count is zero, after a normal end as well as after a stop. The unit uses the
streams of ``coll.link`` as listed below, where ``s`` is 0 or 1.

================================= ==================================================================
Role of stream ``s``              Local use
================================= ==================================================================
Source, Add                       Source ``s`` carries the PU's own flits of stream ``s``
AddSink, Loop                     Source ``s`` as above, and sink ``s`` returns the sums
Copy, Sink                        Sink ``s`` is written to HBM, and for SHIFT kept in the slots
Forward, Idle                     Neither
================================= ==================================================================

At a BROADCAST SRC_PU only source 0 is used, whichever of its streams are
Source. A non-member's item is forward-only. The commit number in
``coll.link.commit`` counts the collective itself, so the item ends when
``link_ended_count_i`` minus that number, modulo 8, is below 4, which holds
from the cycle in which the router has ended that collective.

A walker (``gn_pu_coll_walk``) follows each local source and each
destination stream flit by flit from the item's fields. It holds the row,
the first 8-byte element of the flit, the row's address parity and, for
SHIFT, the block number. For REDUCE it visits only the chunks of its
direction, stepping over the other direction's chunk at each 256-byte
boundary and over a row that holds no chunk of its direction (possible only
for COLS up to 32, with SRC_STRIDE an odd multiple of 256). Every next
position is found in one cycle. A source walker whose stream has no local
source (a Forward or Idle stream, stream 1 at a BROADCAST SRC_PU and both
streams of a forward-only item) starts with no blocks and stays idle, because
a walker left valid would be checked against the next item's shape. The walker gives the lane mask and ``last``
of every flit, which poison mode needs, and the destination address of every
flit.

Two writers (``gn_pu_coll_wr``), one per direction, assemble results into
pieces of at most 64 bytes. A piece closes when it holds 64 bytes, at the end
of a chunk or row, and at the end of a block. Its ``nbytes`` gives the write
engine its strobes. The final piece of each writer carries ``last``, and the
item counts the write engine's done pulses, one per active writer, so it
ends only after the B response of every write. The unit hands the write
engine one piece per cycle through a register, because the choice follows
the destination walks and leaves too little of the cycle for the write
engine. A piece that continues the burst of the last piece handed over, in
the same beat or the next beat of its 256-byte range, goes first, so the
pieces of neighbouring chunks, which come from different directions, extend
one burst. Otherwise the lower address goes first. No writer waits for the
other, because the write engine takes pieces that do not extend a burst at
the same rate, and because both directions leave the converter lanes in one
vector, so a waiting writer would hold back both. When one direction runs
ahead of the other, as at ROOT of a member subset whose two paths differ in
length, its pieces leave as bursts of their own. A lead of 48 cycles took
ROOT's part of the reduce target block to 1,250 cycles against 882 while a
writer waited for the other's lower piece and the write engine spent a cycle
on each burst that a beat could not extend, and takes 821 cycles now
(``reduce_root_skewed_streams``, ``make test-pu``). Each piece queue holds
four pieces, and a writer accepts a flit that closes no piece even when its
queue is full, so a full queue holds the converter lanes only for a flit
that closes a piece. A piece that holds a byte of a poisoned flit is
dropped. The final piece is then sent empty, because its
``last`` is still needed. At BROADCAST SRC_PU writer 0 takes its own copy from
the flit that source 0 sends, and the DMA flit is taken only when both the
router and the writer take it.

The DMA flits and the router's sink flits enter the unit through two-entry
queues (``gn_fifo``), whose ready outputs follow their counts and the item
state only. A DMA queue takes flits while the item runs with that source
active, and in poison mode the DMA flits are dropped as they come. The sink
queue of an active sink takes flits while the item runs and in poison mode,
when it is emptied at one flit per cycle, until the last flit of every block
of its stream has entered. The count of
those last flits starts at zero with each item and is compared with the
block count of the stream. The limit is needed because a router passes the
next collective's flits to its sink as soon as it has ended the current one,
which at REDUCE ROOT is before the item has converted and written its sums,
and those flits belong to the next item. Each queue adds one cycle between
the DMA and the router and between the router and the converter lanes or
writers, and keeps one flit per cycle. The DMA queues are emptied by the DMA
clear of a failed item, the sink queues only by the engine reset.

For SHIFT, sink 1 writes received block ``k`` through writer 1 at DST_ADDR
plus ``(k - 1) x DST_STEP`` and, for ``k`` below STEPS, into the slots
(``gn_pu_coll_slot``) on port 3 of the activation buffer. The slots are
whole 256-byte words written in arrival order from row 0, so slot ``k``
starts where slot ``k - 1`` ends and no multiply is needed. The sink collects
four flits, or fewer at a block end, in an assembly register and writes them
as one word. Source 0 sends its own block from the DMA, then reads word ``w``
as soon as ``w`` words have been written and sends its flits from a
two-word output FIFO, which hides the buffer's read latency at one flit per
cycle. A write waits for no read, and a read is issued only in a cycle
without a write. For each slot the unit keeps the index of the first
poisoned flit it received, and every flit sent from that slot from that
index on is poisoned.

On a cancel, on an HBM or ECC error of its own, on the critical flag
(section 9.2), or for an item that is cancelled before it starts, the unit
enters poison mode. It aborts and
drains the DMA as the sequencer does, sends every remaining flit of each
active source with ``poison`` set and the walker's mask and ``last``, takes
and drops the remaining flits of each active sink, and ends the item when the
streams have ended, the DMA has drained and every sum that the item put into
the converter lanes has come out. An item that is cancelled before it starts issues no
read. A member that sinks a poisoned flit without an error of its own
reports link poison (0x09) and keeps running.

The budget of the reduce target (REDUCE of 16 partial 8x1024 blocks, FP32
output, ``GnCfgFull``, ``Lr`` = 150, ``Lb`` = 60) is given below. It adds up
to the specification's bound for that case.

=============================================================== ======
Contribution                                                    Cycles
=============================================================== ======
Fetch, decode, commit and work-item start                       64
First read beat of every member                                 150
Fifteen hops of the longer path                                 60
512 flits per direction at one per cycle                        512
FIFO, local stage, root adder, converter lanes, write assembly  48
Write response of the last burst                                60
Completion events and record                                    64
Total                                                           958
=============================================================== ======

8.7 Poison, abort and reset
---------------------------

A PU whose work item fails or is cancelled keeps its router running and puts
its local sources and sinks into poison mode. Every local flit that a stream
has not yet taken is then replaced by a flit with ``poison`` set, the same
lane mask and ``last`` and undefined data, produced at the rate the stream
takes it, so the stream keeps its length. The local sinks take and drop
every flit. A router stage that combines a poisoned flit with anything sends
a poisoned flit. A healthy member that sinks a poisoned flit drops its data
and reports link poison in its completion event. A SHIFT member poisons every
flit that it passes on from the first poisoned flit of the block on, because
the earlier flits have already left under cut-through. Poison never changes
flow control, credits or ``last``.

An abort never clears a committed configuration. The distributor drops a
collective that it has not yet committed, and after the commit every item of
the collective runs, as a cancelled item where its PU was cancelled. For the
engine reset the PUs drop their queued items except those of committed
collectives, which run as cancelled items, and the engine reset waits for
every router's ``ended_o`` as well as for the AXI drain. It then resets the
routers with the PUs. At that moment every input buffer is empty and every
credit counter is at the depth, which assertions check, so the reset loses no
credit and no flit of the old collective can reach the next one. The router
takes the engine reset on ``clear_i``, which clears its configuration, its
block counts and ``ended_count_o`` but leaves the buffers and counters alone. ``rst_ni``
resets every router in the same cycle, empties the buffers and fills the
counters. Every router takes the staged reset of its tile, and every tile
leaves reset in the same cycle, so every router does too. The valid bit and the credit bit of every
link repeater flop are reset by ``rst_ni`` and their data bits are not, so a
flit or credit in flight on a repeater flop is lost with everything else. No
router port accepts a flit while the router is in reset.

8.8 Model check of the link protocol
------------------------------------

The Murphi model of the link protocol (``make model-link``) checks three
routers on a closed ring with a channel each way on every link, two flits per
stream and a credit depth of two, with a reduce in both directions at once, a
subset reduce through a forwarding non-member, broadcasts from the end and
the middle of the chain, and an all-gather by two shifts, each with one PU
failure, an abort or an engine reset at any point. Collectives follow one
another under the commit rule of section 8.5, and a PU can still hold its
forward-only item of the previous collective when the next one commits. It
checks that no flit is
lost, duplicated or reordered, that a clean flit carries exactly the expected
contributions, that credits are conserved on every channel and all home when
no collective is active, that no flit outlives its collective, that the
engine reset finds empty links and full counters, that nothing deadlocks and
that every collective and every queued forward-only item finishes. Its last
run found no error in 1,567,327 states. The rules below are the ones it required. The Test Plan (section 6.2)
lists what the model leaves out and the test that covers each of its
counterexamples.

1. The distributor loads the roles of every router in one step, and that
   step commits the collective. An abort before it drops the collective
   whole. An abort after it never cancels a router role, so no distributed
   agreement on whether a collective has started is needed.
2. A cancelled or failed PU keeps its router roles running. Its local flits
   are replaced by poisoned flits and its sinks keep consuming and returning
   credits. A PU that stops sending deadlocks the stream.
3. An adding router poisons its output when either operand is poisoned, so a
   clean flit is always a complete and exact sum.
4. A sink always consumes into reserved space and never waits on the
   network. An all-gather sink that waited for its output channel to drain
   deadlocks the ring.
5. A router has ended only when its output credits are home. The next commit
   and the reset of the routers by the engine reset both wait for every
   router to end, so credit counters are never reloaded while a credit is in
   flight.
6. An all-gather member sends its own block without waiting for its input,
   and passes on each flit of a received block only after it has received
   that flit.
7. A flit that arrives on a port with no input role, or from another
   collective, is a protocol error, and so is a credit returned to a full
   counter.
8. The next commit waits only for every router to end, not for every PU to
   reach its item. A forward-only item then finishes when its router has
   ended that item's collective. An item that waited for its router's
   present ``ended_o`` deadlocks a PU that reaches it after the next commit.

The GEMM all-gather adds no message and no router rule. It uses the roles of
the model's all-gather by shifts, and its differences are local to a member:
the source starts only once the DMA has filled slot 0, which is a member that
reaches its item late, and the item outlives its streams by its GEMM part,
which is a PU that holds an item past the next commit, as the model's
forward-only items do. A failure before slot 0 has landed poisons one block,
and a later failure of the GEMM part changes no flit. The model was not run
again for the gather, and it does not contain the GEMM part or the feed's
hold rule, which wait only on local state.

8.9 Router structure and checks
-------------------------------

The router is split into the modules below, one per file.

======================= ===========================================================
Module                  Content
======================= ===========================================================
``gn_link``             Configuration register, local source skid buffers (``gn_fifo``,
                        two flits), operand selection, output arbitration, output
                        registers and the end of a collective
``gn_link_inbuf``       Input buffer of one port (``gn_fifo``, eight flits) and its
                        credit register
``gn_link_credit``      Credit counter of one output channel
``gn_link_stage``       One stream, with its move condition, eight lane adders, stage
                        register, sink register and block count
``gn_link_repeater``    Repeater flop of one channel between tiles, in ``gn_top``
======================= ===========================================================

``gn_top`` places PU ``p`` of the mesh as in section 8.1, joins every pair of
neighbours by one channel each way through a repeater flop, and ties the
input and credit of every port on the mesh edge to zero. Every output of a
tile that faces a link comes from a register, so no path runs
combinationally from a tile input to a tile output.

The assertions at the end of the modules check the rules below in
simulation.

===================================================================== ======================
Rule                                                                  Module
===================================================================== ======================
Credit counter never above the depth, never spent at zero             ``gn_link_credit``
No credit returned to a full counter                                  ``gn_link_credit``
No flit into a full input buffer                                      ``gn_link_inbuf``
No flit into a full skid buffer                                       ``gn_fifo``
No flit on a port that no stream takes input from                     ``gn_link``
No flit with another epoch or operation than the configuration        ``gn_link``
Commit and engine reset only while ``ended_o`` is high, and the       ``gn_link``
engine reset only with empty buffers and full counters
``ended_o`` implies empty buffers, full counters and idle outputs     ``gn_link``
``ended_count_o`` advances when ``ended_o`` rises                     ``gn_link``
At most one pop per input port and one flit per output per cycle      ``gn_link``
Stream 2 never uses a local port and never shares a port              ``gn_link``
Local flit of Add and AddSink has the input flit's mask and ``last``  ``gn_link_stage``
A held sink flit stays unchanged                                      ``gn_link_stage``
Valid and credit low in the cycle after reset                         ``gn_link_repeater``
===================================================================== ======================

8.10 Links of partitioned GEMM and MOE
--------------------------------------

The table gives the streams of each transfer that a GEMM or MOE command
puts on the links. Each is committed and ended under the rules of section
8.5, and the command holds the links from its commit until every router has
ended it.

=================== ============================== ============================== ========================
Transfer            Source                         Path                           Sink
=================== ============================== ============================== ========================
IS-S reduce         Accumulator buffer, 128 B per  Closed ring, both directions,  ROOT epilogue lanes
                    cycle                          add and forward
OS-ST broadcast     Head's activation buffer       E along a mesh row             Activation buffers
OS-ST reduce        Accumulator buffer, 64 B       N along a mesh column, add     Root epilogue lanes
                    per cycle                      and forward
IS-ST broadcast     Head's activation buffer       S along a mesh column          Activation buffers
IS-ST reduce        Accumulator buffer, 64 B       W along a mesh row, add and    Root epilogue lanes
                    per cycle                      forward
MOE combine         Staging rows through the       Downstream on the chain ring,  DST_PU FP32 adders
                    weight FIFO                    forward or source by schedule
=================== ============================== ============================== ========================

A row broadcast and a column reduce use different link directions, so one
command of OS-ST or IS-ST has at most two streams on a router and each port
direction carries one. The MOE combine schedule of a router is a list of up
to 256 segments, each one bit (own or forwarded) with the fixed flit count of
a row. The router's downstream output takes the segments in list order. An
upstream segment that arrives while the router still sends its own waits in
the input buffer and holds its sender through the credits, so segments reach
DST_PU one after another in token and rank order and DST_PU needs no reorder
buffer. A source in poison mode still takes its turns and sends each of its
segments as poisoned flits without reading them, so every router reaches the
end of its list. A sink always has room: a broadcast sink reserves its
activation buffer space when its item starts, before it returns the first
credit, the epilogue lanes of a root take one flit per cycle and direction,
and DST_PU adds a combine flit into the FP32 row of the current token. A
member that has not yet reached its item holds its line through the credits,
which the bounds do not charge because they assume an idle block. The merge
of own and forwarded segments is a role that the link model of section 8.8
does not contain, and the model must be extended with it before the RTL is
written.

9 Thermal governor
==================

The interface specification fixes the behaviour of the governor in sections
5, 12.3 and 14. This section gives the design.

9.1 Structure
-------------

Each PU tile holds one ``gn_thermal``. The tile resets it with ``rst_ni`` and
never with the PU's engine reset, because a temperature outlives any command.
``temp_i`` is synchronous to ``clk_i`` and needs no synchronizer. A sensor in
another clock domain must be brought in outside the block through a
handshake, because a multi-bit code cannot pass through per-bit
synchronizers.

The governor is a pipeline of three register stages, which gives the latency
of three cycles from a reading to its effect. The stages are listed below.

================ ==============================================================
Stage            Work
================ ==============================================================
Sample           The code of a valid reading held at the tile boundary, with
                 SEEN
Compare          Six comparisons of the held code with SET and RELEASE of the
                 three levels, taken from the staged thresholds, registered
Flags            Warn, throttle and critical flags updated by the hysteresis
                 rule in every cycle, and a change bit registered
================ ==============================================================

The threshold registers and THERM_DUTY live in ``gn_regs``. Each tile
registers them once on entry, so the wire across the die has a cycle of its
own and the compare stage starts from a flop. A threshold write whose access
phase is in cycle ``a`` is in the register from ``a + 1``, in the tile from
``a + 2`` and in the flags from ``a + 4``. The stage on ``temp_i`` that the
specification's ``t - 1`` rule asks for is the sample stage itself.

The tile sends the flags, the held code and the change bit to ``gn_ctl``,
which registers them on arrival for the same reason, so the state registers
and THERM_CODE show a reading one cycle after the PU acts on it and
IRQ_STATUS.THERMAL one cycle after that.

A 4-bit window phase counts cycles in every ``gn_thermal``. The tiles leave
reset in the same cycle (section 3), so their phases agree, but nothing
relies on it. The gate is computed one cycle
ahead, from the next phase, the next flags and the staged duty, and
registered (``open_o``). The array and the read ports take the unregistered
next-cycle gate (``open_next_o``). The array registers it again beside its
own step handshake, and the read ports need it because an AR
decided in cycle ``x`` raises ARVALID in ``x + 1``, which is the cycle to
which the gate and the allowance apply.

9.2 Gating
----------

The sequencer sees ``open_o`` and the array its own registered copy of the
same gate on the step handshake, so a step is never issued in a closed cycle
and the step that was due waits with its operands in place. Each DMA read port keeps
a 3-bit allowance next to its pacing count. The register holds the allowance
of the next cycle, because that is the cycle in which an AR popped now is
first presented. It is set to 4 after a cycle with the throttle flag at 0 and
otherwise follows ``min(4, a + open - beats)``. A burst leaves the queue only
when the next cycle is open and the allowance covers it. An AR already
presented is never withdrawn. The port's burst queue and its two-burst intake
are not changed. Nothing else in the PU sees the gate.

The critical flag goes to the sequencer as an error source of the running
work item with code 0x08 and address 0, next to the HBM and ECC errors. It is
taken in the descriptor, load and run states, and never once the epilogue has
handed over the last result, nor for an item that is cancelled or cancelled
in the same cycle. The item then stops and drains on the path that an HBM
error uses, and an item that leaves the queue while the flag is set reports
the error before it issues anything. An HBM or ECC error of the same cycle is
taken first. Forward-only items of a collective never reach the sequencer,
so a critical PU never stops a ring.

The collective unit takes the flag in the same way for a member item, from
the cycle in which the item leaves the queue until its sources have sent
their last flits, its sinks have taken theirs and the write engine has taken
the last piece of every active writer. The item then fails with code 0x08 and
address 0 and enters poison mode (section 8.6). A member item that leaves the
queue under the flag fails in that cycle and issues no read. A forward-only
item never takes the flag, because the router is not gated.

9.3 Placement
-------------

The distributor receives the throttle flags of every PU. Only work whose
inputs are replicated or delivered by the interconnect and whose output goes
to a named destination may move away from a throttled PU, and collective
roles are planned after placement. The expert items of a MOE with REPLICA
set are the only work of that kind (section 5.6), and MOE is not built, so
the flags do not change a placement yet, and every throttled PU runs its
own items at the reduced duty. The ROOT of a REDUCE is not placement-free and
never moves, because a PU writes only its own pseudo-channels and the sums
belong in ROOT's memory. A throttled member of a collective, ROOT included,
slows the collective, because its reads are gated, while a throttled
non-member does not, because a router forwards and adds at full rate.

9.4 Counter sources
-------------------

The counters of the interface specification (section 5.2) are kept in
``gn_perf``. Each PU reports the events of a cycle in ``gn_pu_perf_t``, which
holds the fields below.

=================== ============= ============================================================
Field               Source        Meaning in the cycle
=================== ============= ============================================================
``wr_bytes``        PU shell      WSTRB bits set in the accepted W beat, 0 to 64
``stall_weight``    Sequencer     Gate open, no step, activations present, weight rows missing
``stall_result``    PU shell      Gate open, step offered, array not ready
``item_done``       PU shell      A work item finished with status done
``throttle``        Governor      Throttle flag in effect
``critical``        Governor      Critical flag in effect
=================== ============= ============================================================

The WSTRB count replaces ``wr_beat``. It is a 64-bit population count of the
accepted W beat, which the PU shell registers once, so the count trails the
beat by one more cycle than the other PU events. The weight stall is taken
from the array feed (active, next weight rows missing from the FIFO, an
activation block or the stationary load present), and the result stall from
a step that the array refuses in an open cycle. The command
processor adds pulses for records retired FAILED and ABORTED. The counter
index decode becomes sparse (0 to ``1 + 4P``, 120 to 123, 128 to ``127 +
4P``), and an index outside it answers with PSLVERR, as any unmapped offset
does.

10 Performance
==============

The HBM model for all targets has a read latency of 150 cycles, full rate and
no refresh. Its write-response latency is part of every budget, because a
command completes only on its B responses. The projection target of the
interface specification (section 13) is the only target measured in this
release.

The projection moves 1 MiB of weights per PU at 128 bytes per cycle, which
takes 8,192 cycles. The read latency, the gap that the hold rule leaves while
the weight FIFO fills, the drain, epilogue and write of the last tile, the
write response and dispatch and retire add to that. With X_GATHER each PU
reads only its own 2 KB slice of X, and the other fifteen slices arrive over
the ring while the weights stream (section 8.6). Without it each PU reads the
whole 32 KB of X before its weight stream passes the FIFO, which costs 256
cycles of port time. The budget below follows the cycle model of the
interface specification (section 12) term by term.

=============================================================== ======
Contribution                                                    Cycles
=============================================================== ======
Fetch, decode, commit and work-item start                       64
Own slice, scales (``Tres``)                                    24
Read latency of the slice and of the first weights              300
Weight stream, 1 MiB at 128 B per cycle (``Tsteps``)            8,192
Drain of the last tile                                          96
Epilogue and write of the last tile (``Ttail``)                 96
Write response                                                  60
Completion events and record                                    64
First gather step and its hop (``Tag``)                         36
Total                                                           8,932
=============================================================== ======

Each gather step moves 32 flits in 32 cycles, while the array needs 256
steps per slice, so the gather runs ahead of the array after its first step
and adds nothing later. ``make test-top-full`` measured the projection at
8,704 cycles.
