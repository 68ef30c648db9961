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
HBM on one or more PUs. The units and features below are not built in this
release, and the commands that need them complete UNSUPPORTED as the
interface specification describes in section 9.

=============================================== ===================================================
Not built                                       Visible effect
=============================================== ===================================================
Link router and interconnect                    REDUCE, BROADCAST and SHIFT complete UNSUPPORTED
Thermal governor                                ``temp_i`` is ignored, THERMAL is never set
Vector operators beyond the GEMM epilogue       VECTOR and ATTENTION complete UNSUPPORTED
Input-stationary across several K tiles         IS with K > C completes UNSUPPORTED
Chunked activation loads                        GEMMs beyond the activation buffer complete UNSUPPORTED
Policies other than single and OS-S             IS-S, OS-ST and IS-ST complete UNSUPPORTED
MoE gating and expert dispatch                  MOE completes UNSUPPORTED
=============================================== ===================================================

The sections below describe the whole architecture. Where a part is not built,
its section says so, and the text gives the rules that the unit will follow
when it is built.

3 Clock, reset and configuration
================================

There is one clock, with a target period of 2.6 ns, and one active-low
asynchronous reset. Its deassertion is synchronized by ``gn_rst_sync``, and
every control flop is reset, so nothing depends on initial values. The
engine reset is a register bit. It drains the PUs and then clears the command
processor, the distributor and the PUs while the registers, ring memory and
host port stay alive.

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
Distributor            ``gn_dist``                                  block    Placement and per-PU work queues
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
Link router            not built                                    PU       Credit-flowed links, broadcast, reduce, shift
Thermal governor       not built                                    PU       Thresholds, hysteresis, issue-duty throttle
====================== ============================================ ======== =====================================================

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
queue. A PU runs its queue in order, so commands on disjoint PU sets run
concurrently and commands that share a PU are ordered on it.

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

6 Errors, abort and drain
=========================

The first error of a command (an AXI error response, an uncorrectable ECC
error, an illegal command or the watchdog) fails the command. The command
processor stops fetching, sends a cancel with the sequence number of the
first later command to every PU, retires earlier commands normally, retires
the failed command with its code and the later ones as aborted, logs one
record and raises the error interrupt. The ring stays halted until software
clears the error.

A PU drops cancelled items from its queue and stops a running item at the
next burst boundary. The running item still owns its outstanding AXI
transactions, and its DMA drains them. Reads switch to discard mode, in which
RREADY is high, weight-class beats are dropped instead of entering the weight
FIFO, and tracker entries are freed on their last beats. Started write bursts
get all their W beats and their B responses are awaited. The engine reset
uses the same drain before it clears the PUs.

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
four beats that never cross 256 bytes.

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
Each data macro has its own check macro (fakeram7_256x32, of which 64 words
are used), because one read addresses every data macro at a different row.

The activation and accumulator buffers are eight banks of 256 rows of 256
bits. A request names one row, a set of banks and, for a write, the lanes it
replaces. It is granted when every bank it names is free, and read data
returns three cycles after the grant. Because the macros have no write mask, a
write of part of a bank's word is a read-modify-write that holds its bank for
two cycles.

Each buffer serves a fixed list of client ports. The first ports of the list
are priority ports, which carry the streams that cannot stall, and the others
are round-robin ports. The clients of this release are listed in the table
below, with the rate each can reach when no other client holds its banks.

================== ======== ================================================ ============ =========== ==========================
Buffer             Ports    Client                                           Class        Banks       Rate
================== ======== ================================================ ============ =========== ==========================
Activation         0, 1     DMA landing of read ports 0 and 1                round-robin  2           64 B per cycle each
Activation         2        Array operand feed                               round-robin  1 to 8      256 B per cycle
Accumulator        0        Array results, OS drain (whole rows)             priority     8           256 B per cycle
Accumulator        0 to 7   Array results, IS drain, port p writes bank p    priority     1           32 B per cycle each
Accumulator        8, 9     DMA landing of read ports 0 and 1                round-robin  2           64 B per cycle each
Accumulator        10       Epilogue read of results                         round-robin  1 to 4      128 B per cycle
Accumulator        11       Epilogue read of weight scales                   round-robin  2           64 B per cycle
Accumulator        12       Epilogue read of the residual                    round-robin  1 or 2      64 B per cycle
================== ======== ================================================ ============ =========== ==========================

Arbitration runs once per cycle in three steps.

1. Priority ports are taken in port order. A waiting priority port claims its
   banks, so no later port can take them.
2. Each bank with a queued scrub (below) gives its next cycle to the scrub if
   the bank is still free.
3. Round-robin ports are taken in turn, starting at the head. The head claims
   its banks even when it is not granted, and it moves to the next port once
   it is idle or granted.

A round-robin port is therefore granted after at most ``2 Nrr - 1`` cycles
of waiting, where ``Nrr`` is the number of round-robin ports. Cycles in which
a priority port or a scrub holds or claims a bank that the head asks for are
not counted. Every port ahead of it is head for at most two counted cycles,
one while the write-back of an earlier read-modify-write blocks it and one in
which it is granted, and the port itself waits at most one counted cycle as
head. A priority port waits at most one cycle when no earlier priority port
asks for its banks. The bound is carried by the assertions
``a_round_robin_wait`` and ``a_priority_wait`` of ``gn_bankbuf``.

Priority ports keep their rate, less one cycle after a read-modify-write of
another client in their banks. A round-robin port is guaranteed one grant in
every ``2 Nrr`` counted cycles and reaches its full rate when no other port
shares its banks. The bounds of this release are given in the table below.
An OS drain holds every bank for at most 32 consecutive cycles once per tile,
and IS drains hold a bank for at most 4 cycles in every 8, which gives the
bounds with priority traffic. Each scrub adds at most two cycles in its bank.

==================== ====== ================================= ======== ========================
Buffer               Nrr    Case                              Bound    Longest measured wait
==================== ====== ================================= ======== ========================
Activation           3      round-robin ports only            5        5 (``make test-mem``)
Accumulator          5      round-robin ports only            9        9 (``make test-mem``)
Accumulator          5      with an OS drain of 32 rows       41       41 (``make test-mem``)
Accumulator          5      with IS drains                    21       21 (``make test-mem``)
==================== ====== ================================= ======== ========================

Corrected errors are counted per 64-bit lane, that is per SECDED code word
with a corrected single-bit error, and reported as a count per cycle. A
double-bit error is flagged to the reader and never counted. The weight FIFO
counts every corrected lane of every read. It does not write corrected words
back, because the feeder reads each word of a row once before it releases
the row, and the next burst into the row replaces every lane.

The activation and accumulator buffers count each stored single-bit error
once, and write it back corrected.

* A client read counts the corrected lanes of the banks it reads and queues a
  scrub of that row in each such bank.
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
bank at the first cycle that no priority port holds or claims, and round-robin
reads of the bank wait behind it. The priority ports of the client lists above
only write, so at most three reads of one bank are in flight when a scrub is
queued and the queue cannot overflow. The assertion ``a_scrub_room`` checks
this.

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
a tile each PE moves its sum into a drain register, and the drain registers
shift out while the next tile computes. In input-stationary (IS) mode each PE
holds one activation loaded through a shadow register, partial sums flow
right, and a combiner adds the group outputs into one result per step.

The mode, clear and capture controls travel with the operand wavefront, so a
tile in one mode or shape can follow a tile in another on the next cycle. A
tile never enters a PE before the previous tile's wavefront has passed it.
When the group height shrinks, the array holds its step input until the old
wavefront has passed every PE that the new one would reach, which costs up to
24 cycles. A change of dataflow alone needs no hold, because each PE keeps
its order. Each PE holds one drain, so an OS tile that follows another OS tile
of R rows runs without a stall only when it has at least R + 2D + 1 steps.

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
and never from M, so one stored tensor serves every batch size. IS across
several K tiles would accumulate partials in the accumulator buffer, which in
the 16x64 and 32x32 shapes is faster than the buffer allows. It is not built
in this release, and an IS work item with K above C completes UNSUPPORTED.

7.5 Vector core
---------------

The vector core in this release is the GEMM epilogue. It has 16 FP32 lanes,
is fully pipelined with one vector per cycle, and contains the fixed-to-FP32
converter (which takes the full 64-bit lane), an FP32 multiplier, a fused
multiply-add and the converters to BF16, FP8 E4M3 and INT8. The softmax,
normalization, activation, rotary, quantization and top-k operators are not
built.

8 Interconnect
==============

The link router is not built in this release. This section gives the design
it will follow, including the rules that the model check of the credit
protocol fixed.

8.1 Topology and flits
----------------------

Each PU's router will have four 512-bit links (N, S, E, W) to its mesh
neighbours and a local port to its buffers. PU ``p`` sits at row ``p/4`` and
column ``p%4``. The 1x16 chain is the Hamiltonian cycle
0-1-2-3-7-6-5-9-10-11-15-14-13-12-8-4, so every step, the closing one
included, is one hop. Reduce and broadcast use it as an open chain, and shift
uses it as a ring. A flit (``gn_link_flit_t``) carries 512 data bits, an
operation, an eight-lane mask, a last bit and a poison bit. Links are
credit-flowed with one credit per flit and an input buffer deep enough for the
credit round trip, and a hop takes at most four cycles.

There are no routing tables. For each collective the distributor gives every
participating router a role per port (source, forward, sink, or add and
forward). Broadcast copies one stream to every PU of the group, reduce adds
eight 64-bit lanes per flit exactly as each PU adds its own partial, and
shift moves each PU's block to the next PU, so 15 shifts make an all-gather.

8.2 Credit and abort rules
--------------------------

The Murphi model of the link (``make model-link``) checks three
routers, two flits per stream and a credit depth of two, with broadcast,
reduce and shift, PU failures and aborts at any point. It checks that no flit
is lost, duplicated or reordered, that a clean flit carries exactly the
expected contributions, that credits are conserved on every link, that no
flit outlives its collective, and that every collective retires. The rules
below are the ones it required.

1. The distributor loads the roles of every participant in one step, and that
   step commits the collective. An abort before it drops the collective whole.
   An abort after it never cancels a router role, so no distributed agreement
   on whether a collective has started is needed.
2. A cancelled or failed PU keeps its router roles running. Its local data
   slots are filled with poisoned flits, and its sink ports keep consuming,
   discarding and returning credits. A PU that stops sending deadlocks the
   stream.
3. An add-and-forward router poisons its output when either input is
   poisoned. A clean flit is therefore always a complete and exact sum.
4. A sink always consumes into reserved buffer space and never waits on the
   network. A sink that waited for its own output credit deadlocks the shift
   ring.
5. Credit counters are never reinitialized when a collective starts, because
   credits of the previous collective can still be in flight. Only the two
   resets set them, and the engine reset does so only after the links have
   drained.
6. A flit that arrives on a port with no input role, or from an earlier
   collective, is a protocol error, and so is a credit returned to a full
   counter.

The model leaves out the data path (payload values are replaced by a count of
contributions per router), the mesh shapes of the ST policies, more than one
collective in flight, and the two resets. Its sanity mutants, which are
deliberate test bugs applied to copies of the model, show that each of the
checks above can fail.

9 Thermal governor
==================

The thermal governor is not built in this release. Each PU will compare its
sensor code with warn, throttle and critical thresholds, each with a release
threshold for hysteresis. Throttling lowers the array's issue duty without
changing any result, and a critical temperature stops issue and fails the
running work item. Only work whose inputs are replicated or delivered by the
interconnect and whose output goes to a named destination may move away from
a throttled PU, and collective roles are planned after placement.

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
write response and dispatch and retire add to that. In this release the
activations of every PU are read from its own HBM before the weight stream
starts, because the interconnect that would deliver them by all-gather is not
built.
