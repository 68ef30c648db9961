.. ============================================================================
.. known_issues.rst : features not built, open points, failing tests
.. ============================================================================

###############################
gloucester-nmp Known Issues
###############################

1 Features not built
====================

The features below are not built in this release. The requirements build the
block in stages (GEMV on one PU, then all PUs with reduce, then attention,
then partitioning and MoE, then throttling), and this release covers GEMM and
GEMV on one or more PUs, the REDUCE, BROADCAST and SHIFT collectives on the
link router, and the thermal governor. Each item gives the reason it is
missing and what a user sees.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Feature
     - Reason and visible effect
   * - ATTENTION
     - Needs the vector operators. ATTENTION completes UNSUPPORTED.
   * - Vector operators beyond the GEMM epilogue
     - Built together with attention. The VECTOR body, its operators, legality and cycle bound are specified (interface specification, sections 6.5, 9.2 and 12.2) and the reference model implements them (``dv/model/gn_vector.cpp``), but no RTL exists, so VECTOR completes UNSUPPORTED.
   * - IS-S, OS-ST and IS-ST partitioning
     - The collectives they need are built, but the link transfers inside a GEMM are not specified. These policies complete UNSUPPORTED.
   * - Input-stationary across several K tiles
     - Needs partial accumulation in the accumulator buffer. IS with K > C completes UNSUPPORTED.
   * - Chunked activation loads
     - Needs the per-chunk hold rule in the sequencer and DMA. GEMMs beyond the activation buffer limit complete UNSUPPORTED.
   * - MoE gating and expert dispatch
     - Last stage of the build order with partitioning. MOE completes UNSUPPORTED.
   * - Throttle-aware placement
     - No work of this release is placement-free (interface specification, section 14.5), so the distributor never moves work away from a throttled PU. A throttled PU runs its own items at the reduced duty, and no test can show a skip.
   * - Critical failure of a collective member
     - The governor fails the running GEMM item through the sequencer. The PU's collective unit does not take the critical flag, so a member whose critical flag is set keeps running its collective item instead of failing with code 0x08 and sending poisoned flits (interface specification, section 14.4). By reading of the RTL, its collective reads pass the same read-port gate, so it issues no read while critical and the collective waits on it until the flag clears or the watchdog expires. No test covers the case.
   * - Per-PU count of corrected ECC lanes
     - ECC_CORRECTED is one saturating count for the block (interface specification, section 5.2), so a PU with a weak macro cannot be located from the counters.
   * - Uneven all-gather slices and IS with X_GATHER
     - X_GATHER takes only K a multiple of ``64 x P`` and the OS dataflow (interface specification, section 8.8). Other shapes, for example K = 11,008 over 16 PUs, complete UNSUPPORTED and run without X_GATHER, reading the whole of X from HBM.
   * - Plain weight layout with X_GATHER
     - A gathering GEMM needs its weights in the gathered OS layout, whose row order depends on PU_MASK and the chain table (interface specification, sections 8.4 and 8.8), so one stored tensor serves one PU_MASK and cannot also run without X_GATHER. Weight descriptors per slice in arrival order would keep the plain layout, but the sequencer issues all its descriptors before the array starts and the DMA queues two, so they need a descriptor issuer that runs alongside the array.
   * - Weight bursts shorter than 256 bytes
     - The DMA reads weights only as full 256-byte bursts. With D < 32 (the layout configuration) a GEMM whose panel length is not a whole number of bursts completes UNSUPPORTED (interface specification, section 8.6). D = 16 is accepted by the sequencer but has not been built or run.
   * - Attention and vector accuracy targets
     - The features they measure are not built, so the 9,400-cycle attention target and the vector accuracy target are not measured on the design. The vector accuracy of the specified arithmetic is measured on the reference model (``make test-vec-accuracy``).
   * - Coverage and layout targets
     - ``make coverage`` and ``make pnr`` are not in this release.

2 Points not yet specified
==========================

The interface specification does not yet fix the points below. A test must
not depend on them until it does.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Reason
   * - Bodies of ATTENTION and MOE
     - Each body is defined when its command is built. MOE gating will use the TOPK definition of the VECTOR command.
   * - MQA partial scores against the accumulator buffer's bandwidth and capacity
     - Settled when attention is built.
   * - 64-bit GEMM output for REDUCE partials
     - No command writes the exact 64-bit partials that REDUCE reads. A GEMM output format INT64 would widen the OUT_FMT field and change the epilogue, the write path and the output term of the GEMM bound, so it is left open.
   * - ERR_CODE and ERR_ADDR of a GEMM that fails on several PUs with different codes or addresses
     - The design takes the code and addresses from the first error in time and names the lowest failing PU in the error record, while the reference model takes all of them from the lowest failing PU. Every test gives the failing PUs one code and one address. The rule is stated for collectives only.
   * - Items of a command that fails on the watchdog
     - Section 10 of the interface specification cancels only later commands. The design also stops the items of a command that fails on the watchdog, because a hung item would otherwise keep it from retiring.
   * - A later command that fails before an earlier one
     - The design retires it FAILED with its own error record. Whether step 4 of section 10 makes it ABORTED is not specified. ``errors_two_commands`` delays the later error.
   * - Whether the half-block reduce split can deadlock
     - Not settled. The specification splits the block by pseudo-channel instead.
   * - Abort followed by an engine reset of the same committed collective
     - The text handles it, but no model checks it.
   * - ECC-flagged flit leaving a link member unpoisoned
     - Not analysed.
   * - Vector cycle bound constants
     - The issue cycles ``S`` of section 12.2 follow from the operation counts of the definitions, but the latencies ``Lg``, ``Lt`` and ``Lrow`` are estimates made without RTL or a cycle-level model. A hand count of the single-row latencies gave about 150 cycles for SOFTMAX_BLOCK against ``Lg + Lt`` = 176, so the 480-cycle attention block leaves 32 cycles of the 512-cycle window. The bound charges no wait for the lane read, which rests on the bank placement of Microarchitecture section 7.2 and on no corrected error being found. These are to be confirmed when the vector core is built.
   * - Size of the special-function unit
     - Each lane gets one EXP or RECIP argument per cycle and RSQRT is built on lane 0 only (Microarchitecture, section 7.5). EXP alone still takes eight dependent FP32 operations, and the input stage adds a subtraction. The 16 units have not been synthesized, so their area and whether they close at 2.6 ns are unknown.
   * - Scaled logits beyond the FP32 range
     - SOFTMAX, SOFTMAX_BLOCK and TOPK round ``x_i x SCALE`` to FP32, so a product above the FP32 range becomes infinite and the result departs from the real softmax, which still orders such logits. Such rows are outside the range of the accuracy target, and the check compares one of them, (3e38, 2e38, 0) at SCALE 2, with the (0.5, 0.5, 0) that the definition gives.
   * - Norm rows outside the FP32 range
     - RMSNORM and LAYERNORM give ±0 (LAYERNORM ``B[i]``) at every element of a row whose FP32 sum of squares overflows (elements near 2^64 and above), where the real operator is finite, and lose squares below 2^-149, so sixteen RMSNORM elements of 2^-76 with EPS 2^-149 give 0.354 where the real operator gives 0.333. Such rows are outside the range of the accuracy target, and so is every LAYERNORM row above about 2^78 that holds two different values, because the square of one FP32 step there overflows. Scaling each row by a power of two before squaring, which the review proposed as the other fix, would remove both at the cost of a pass and was not adopted.
   * - Element-wise operators are bound by the read latency
     - Element-wise units are loaded one ahead in two 32 KB slots, so each unit after the first takes at least ``Lr`` plus its load. ADD of 8 rows of 4,096 FP32 values to FP32 values has a bound of 4,844 cycles against 2,048 cycles of port time. Loading further ahead needs more or smaller slots, which conflicts with the bank placement that gives the lane read its 128 bytes per cycle, and was not attempted.
   * - Masked experts in MOE
     - TOPK writes index 0xFFFFFFFF for a rank without an expert, and MOE is to dispatch nothing for it. The MOE body is not defined, so this is a rule for that body, not yet a tested behaviour.
   * - LayerNorm outputs that nearly cancel against the bias
     - ``fma(d_i (x) g, P[i], B[i])`` rounds the product ``d_i x g`` first, so an output smaller than about 2^-16 of ``d_i x g x P[i]`` can miss the 2-ulp bound. No random case came within 1 ulp of it (worst 0.13 ulp with FP32 output).
   * - Short element-wise rows are bound by the read latency
     - An element-wise unit never spans two rows, so each short row pays about ``Lr``. SILU on 64 rows of 16 elements has a bound of 9,999 cycles at ``Lr`` = 150, against 706 for the same 1,024 elements in one row. Row operators put up to 16 short rows in one unit and do not have this cost.
   * - LayerNorm and softmax throughput
     - The compensated sum costs 7 issue cycles per 16 elements, so LAYERNORM takes 14 issue cycles per 16 elements in all, and a row of 5,120 elements has a bound of 5,762 cycles on one PU. SOFTMAX of 8 rows of 4,096 has a bound of 11,362 cycles. Rows spread over PUs (every PU of PU_MASK runs its own rows at the same addresses) divide these times, but no measurement against a decode-step budget has been made.
   * - Attention scores and the block step
     - SOFTMAX_BLOCK reads its logits from HBM as FP32, BF16, FP8 or INT8. Attention keeps its scores as 64-bit fixed-point lanes in the accumulator buffer and takes the running maximum on them, so the ATTENTION body will need its own form of the step, built from the same EXP and reductions.
   * - ERR_PU_MASK of a gathering GEMM after an early error
     - A weight burst within the first 16 KB of the weight stream (64 bursts, which take every panel of a tile in turn) is issued together with the member's slice read, so its error can stop the member before or after its slice lands. ``gather_weight_err`` first placed its errors 32 KB and 48 KB into the stored tensor, which are the third and fourth bursts of the stream on ``GnCfgDual``, and saw both outcomes (ERR_PU_MASK 0x0002 and 0x0003). Before, the slice goes out poisoned and every member reports. After, only the failing PU reports. Section 8.8 allows both, the model predicts the second, and the tests place weight errors beyond the first 16 KB. The same holds for a slot ECC error, after which any of the later members can report.
   * - ERR_PU_MASK after a collective watchdog expiry
     - Section 9 cancels every unfinished item and puts its sources and sinks into poison mode, but does not say whether a PU that then takes a poisoned flit reports link poison and joins ERR_PU_MASK. ``collective_watchdog`` is not written until it does.
   * - A failed SHIFT member that passes on received blocks
     - Section 9 poisons the flits a failed member forms from its own data. Whether the blocks of other members that it still passes on stay clean, and so which later members report link poison, is not stated. The model takes them as clean, and the tests inject SHIFT errors only in an all-gather over every member, where every member reports either way.
   * - ERR_PU_MASK of a failing ROOT
     - A ROOT whose own partial read fails reports its read error. The model does not also count it as a link-poison report, which leaves ERR_PU_MASK the same.
   * - A source flit replaced while the router holds it
     - On entering poison mode the PU replaces a local flit that the router has not yet taken with a poisoned one, so ``data`` and ``poison`` of a valid flit can change before it is taken. The router must not assume a held flit stays stable.
   * - How the distributor chooses among unthrottled candidates
     - Left to the commands that bring placement-free work.
   * - Step count of an IS work item in the 32-row shape
     - Section 5.2 of the interface specification counts ``Ns`` steps for an IS item. This follows the cycle model's one step per output column, but no test has yet compared it with the MAC counter in the 32-row shape, where the cycle model spaces steps two cycles apart.
   * - One throttle level and one duty for every PU
     - The governor has a single throttle level, and THERM_DUTY applies to every throttled PU. Deeper throttling, such as a quarter duty above a half-duty level, needs software to lower THERM_DUTY on the THERMAL interrupt.
   * - Every PU opens its window in the same cycles
     - The specification leaves the phase after reset open (section 14.3). In this design every tile leaves reset in the same cycle, so throttled PUs issue in the same cycles of each window and the supply sees their steps together. Staggering the phases by PU would spread that load.
   * - Sensor readings in another clock domain
     - ``temp_i`` is synchronous to ``clk_i``. A sensor that runs on its own clock needs a handshake outside the block, which the specification leaves to the integrator.

3 Verification gaps
===================

The checks below are missing or limited in this release.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Gap
     - Reason
   * - The ring protocol model is cut down
     - To finish within five minutes it leaves out the engine reset, interrupts, the watchdog and NOP, and uses two-deep queues and a one-record completion ring. Its header lists every cut.
   * - The link model is cut down
     - It leaves out payload values, the 16-router ring, the two-PU shared channel and stream bit, mesh shapes, the read side that feeds a router, more than one queued forward-only item and more than one failure per collective, commit numbers modulo 8, and ``rst_ni``. It runs in about three minutes (1,567,327 states, ``make model-link``).
   * - The RREADY rule is not checked during collective reads
     - The DMA testbench excuses RREADY low on weight beats while a collective read runs. That a full FIFO half holds back only its own port is checked only through progress (``coll_own_half``: stream 0 completes while stream 1 is held).
   * - The collective pipeline allowance has no margin
     - The 8 x 8,192-byte split block delivers its last flit 16 cycles after ``Lr + max(F, Tr)``, exactly the allowance that ``coll_rate`` checks (``make test-dma``).
   * - Part-filled FIFO rows under AR stalls
     - A port that has nothing outstanding closes its part-filled row. With the AR channel stalled this can happen in mid-stream and costs FIFO rows and read cycles. The rate under such stalls is not measured, only the data and order.
   * - The collective read path has no formal proof
     - The tracker proof (``make formal-dma``) is unchanged. The packing into halves, the row counts and the flit walk are checked by simulation and assertions only.
   * - The specification's issue rate for collectives is out of date
     - Section 12.1 of the interface specification says that the DMA issues at most one burst per cycle over both ports. With ``split`` the two walkers issue one burst per port per cycle. More issue can only shorten a read, so the bound is unaffected, but the text needs a change.
   * - ROOT's FIFO headroom and outstanding writes are not observed
     - The 16-PU testbench sees only the ports of the PU tiles, so ``collective_short_rows`` and ``perf_reduce`` check the bounds but not the FIFO peak of 32 chunks or the number of writes outstanding at ROOT.
   * - The collective tests lengthen ``make test-top-full``
     - The 25 collective tests run in the 16-PU list, in five shards. In the last CI run ``make test-top-full`` took 1,363 s and ``make test-top`` 1,103 s side by side, and ``reduce_every_root`` alone takes about 420 s on 16 PUs. The tests of ``allgather_poison_mid_block``, ``collective_watchdog``, ``collective_ended_timing``, ``engine_reset_at_collective_end`` and ``allgather_full_buffers`` are not written (Test Plan, section 5.1).
   * - Collective errors are injected by address only
     - A fault hits the first burst that covers its address. The tests place it in the middle of a block, but cannot tie it to a cycle or to a member's progress through a received block.
   * - Gathering GEMM checks not written
     - ``gather_watchdog`` (one member's slice read held until the watchdog expires), ``gather_two_critical`` (the error precedence of section 14.4 against section 9) and a counter check of weight stalls while a slot is partly written are not written. No ``make test-mem`` case runs port 3 of the activation buffer together with the feed, so the wait bound of 7 cycles for four round-robin ports is carried only by ``a_round_robin_wait`` in the top-level runs.
   * - The link model was not run for the gather
     - The Microarchitecture (section 8.8) argues why the Murphi model of the link protocol covers the GEMM all-gather, but no model of the gather item (slot 0 filled by the DMA, the GEMM part that outlives the streams, the per-slot poison index) was written or run.
   * - The gather decode is not timed
     - ``gn_cmd_fetch`` checks the UNSUPPORTED shapes of X_GATHER in its last decode stage, which chains a 6 by 8-bit and a 5 by 9-bit product and a 6 by 34-bit product into compares. ``make synth`` was not run on it, nor on ``gn_pu_gather`` and the changed sequencer. ``gn_pu.sv`` holds about 900 lines and was not split.
   * - The four-PU control test uses a 2x2 mesh
     - The specification gives the chain of ``GnCfgFull`` and of the two-PU configurations only. The distributor builds the chain by one rule for every mesh with one row of two PUs or an even number of rows, which gives both specified chains and 0-1-3-2 on 2x2, and the four-PU build of test-ctl relies on that. An elaboration check stops any other mesh shape.
   * - The collective control logic is not timed
     - ``make synth`` has not been run on ``gn_ctl`` since the collectives were added. The range check of a collective multiplies ROWS by a 32-bit stride in one decode stage, the stream planner is a cycle of logic from the decoded plan to a register per PU, and the event gathering now ranks link poison below other codes in its PU chain.
   * - The start of a collective's watchdog depends on the PU active signal
     - The command processor marks a member as started when the PU's active signal is high while the PU's count of finished collective items is one below the item's commit number. An item that is active for a single cycle right after the previous collective item of that PU, before that item's event has passed the distributor's register, is not seen, and its member then counts as started only when its own event arrives. Found by reading, not provoked.
   * - SHIFT cycle counts are not checked
     - The stand-in router delivers the predecessor's blocks on its own schedule, so the SHIFT bound of the interface specification (section 12.1) cannot be applied at the PU.
   * - The collective unit is not timed
     - ``gn_pu_coll`` and its walkers, writers and slots have not been through ``make synth``. The writer's merge of a flit into its 64-byte assembly and the walker's choice of the next position are the likely long paths.
   * - Clean bytes next to a poisoned flit can stay unwritten
     - A write piece that holds a byte of a poisoned flit is dropped whole, so a clean flit that shares the piece is not written either. The destination of a failed collective is unspecified, so the tests accept it.
   * - REDUCE rows above 8,191 columns are tested at two sizes only
     - ``gn_coll_rd_t.row_bytes`` now has 19 bits (8 x 65,535 bytes). ``coll_wide_rows`` (``make test-dma``) reads split rows of 8,192, 12,000 and 65,535 columns, and ``reduce_wide_rows`` (``make test-pu``) reduces two rows of 9,000 columns at ROOT. No top-level test uses COLS above 8,191, and neither test was run against the 16-bit field.
   * - The two-PU reduce target is measured once
     - ``perf_reduce`` on ``GnCfgDual`` (``make perf-reduce-dual``, seed 11) now completes in 1,306 cycles against the bound of 1,414, where it took 1,650 before the writer change below. The 16-PU run (``make test-top-full``) was not repeated after the change.
   * - ``collective_short_rows`` still misses its first bound
     - Its first REDUCE (F0 = F1 = 1,024, Bp = 1,024) takes 4,376 cycles against 2,806 in ``make test-top`` (5,838 before the writer change), and its second REDUCE now meets its bound of 4,486. The remaining gap was not analysed. ``collective_ragged``, ``reduce_one_direction`` and ``collective_illegal`` fail on ``a_col_in_row`` or ``a_row_in_block`` of the write walker of an unused direction, which the writer change does not touch.
   * - ROOT's writer queues are sized by measurement
     - Integrated with the real DMA, ROOT's part of the reduce target block took 1,384 cycles against its bound of 834 (``reduce_root_target_block``, ``make test-pu``). Both flit streams ran at one flit per cycle from the DMA, but the converter lanes were taken only two cycles in four, because the writer that waits for the other direction's lower piece filled its two-entry piece queue and then refused every flit. Taking flits that close no piece without a queue entry gave 1,130 cycles, and four entries per queue give 782. The depth of four is not derived for other output formats, strides or ROOT positions.
   * - Verilator lints the 16-PU top hierarchically
     - A flat ``--lint-only`` of ``gn_top`` passed 11 GB after 259 s and was stopped. ``make lint`` therefore runs ``-Wall`` as a hierarchical verilation with ``gn_pu_tile`` as the block and compiles no C++ (96 s, 2.8 GB). Every module is checked, the tile once with ``GnCfgFull``.
   * - ``make elab`` reads the PU tile once per top
     - The elaboration script reads each top with ``gn_pu_tile`` as a black box, then elaborates the tile once with the parameters that all its instances share. ``elab-gn_top`` takes about 456 s and 3.6 GB, most of it in the ``check`` pass.
   * - The 16-PU build relies on two Verilator 5.052 workarounds
     - The final run ignores a parameterized block's library unless a hierarchical parameter file is given, so the build passes an empty one. Verilation and compilation run as two steps, because a parallel ``--build`` verilates the block twice at once.
   * - The HBM port types of ``gn_top`` are fixed to the package structs
     - ``gn_pu_tile`` has no type parameters, because Verilator 5.052 stops with an internal error on a block that has one. ``gn_top`` keeps its type parameters and stops elaboration if they differ from the package structs.
   * - Signals inside the PUs are not visible in the 16-PU testbench
     - The tile is a hierarchical block, so the testbench sees only its ports.
   * - slang warnings do not fail lint
     - About 120 warnings per top are printed and not waived one by one.
   * - Only parts of the design are timed
     - ``make synth`` times the PE, the vector lane, the array (with the PE as a timing model) and the shared control. The full-size PU did not finish synthesis (slang keeps one module per instance, and Yosys spends about eight minutes per ``check`` pass on ``gn_pu``), so the sequencer, DMA and buffers are untimed. The collective read path adds four row buffers of 2,048 bits, a 512-bit four-to-one beat select and a row address select in front of the weight FIFO macros, all untimed. The buffers' new read-modify-write and scrub path, the round-robin grant chain and the weight FIFO's corrected-lane count, which is combinational from the macro output to the performance outputs, are among the untimed paths.
   * - Timing is before placement
     - No wire load and no buffering. Every port has half the cycle as input and output delay, so a path from an input to an output gets no time. The PE and lane models use scalar setup and delay values.
   * - The shared control passes 2.6 ns with 96 ps to spare
     - The worst path of ``gn_ctl`` (``make synth-top``) runs from a ring memory macro output through the SECDED decoder and the corrected-lane count to the ECC counter, 46 cells deep. Any growth of the counter block or of the ring decoder can make it fail.
   * - A CI run takes 35 minutes
     - ``.ci/run`` took 2,114 s on an otherwise idle 8-core machine (lint 169 s, elaboration 727 s and tests 1,368 s side by side, then mutants 746 s), above the half hour that the run is allowed and far above the ten-minute aim. The 16-PU tests (``make test-top-full``, 1,363 s in five shards) set the test stage, and the 54 CI mutants, whose PU and collective rows rebuild the PU testbench, set the mutant stage. This is a defect. It is not yet fixed, and no test was dropped or shortened for it.
   * - The backpressure mode covers the HBM ports only
     - The host and MSI models answer at once, and the HBM write model never takes W before its AW.
   * - The reference model reports the lowest failing PU's code and address
     - Exact only while every failing PU has the same code and address, as in the tests.
   * - Random shapes are capped
     - K at most 640 and Ns at most 144 (more in ``random_short_k``), to keep ``make test-top`` within minutes.
   * - Result write stalls are injected in the PU test
     - Arbitration never stalls the result collector today, so ``gn_pu_tb.sv`` hides the buffer's grant to provoke a stop during a stalled write.
   * - The stationary-load hold across a stop is not provoked
     - No PU test makes a stationary-load stall coincide with a stop.
   * - Descriptor, write-piece and vector-core inputs are withdrawn on a stop
     - The DMA and the vector core accept it, but it departs from the rule that a stalled request is held.
   * - Items of a failed command are not watched
     - After a PU error the other items of a command that is not a collective keep running, but the watchdog no longer covers them. A hang among them keeps the block busy until an engine reset.
   * - The error record waits for the failed command's items
     - STATUS.ERR_HALT is set at the failure, and the error record and IRQ_STATUS.ERROR follow when every item of the command has reported, for a collective when it retires. A new failure after CLEAR_ERROR, or an engine reset, pushes a waiting record early with the lowest PU seen so far, or for a collective with the fields merged so far.
   * - A watchdog expiry after a collective's first error halts the ring again
     - The expiry cancels the collective's unfinished items through the same abort as a first failure, so it sets STATUS.ERR_HALT even when software has written CLEAR_ERROR since, and aborts the commands fetched after it, which wait behind the collective on every PU. It pushes no second record (interface specification, section 9).
   * - OS drains have priority in the accumulator buffer
     - Port 0 carries the input-stationary drain, which cannot stall, and the output-stationary drain, so both have priority, although the architecture puts drains below streams that cannot stall. A round-robin client waits up to 41 cycles behind a 32-row drain.
   * - Tres assumes both pseudo-channels
     - Reserved rows whose stride is a multiple of 512 bytes all fall on one read port and load at no more than 64 bytes per cycle. A port holds at most 63 reserved bursts, so single-beat bursts sustain about 63 beats per ``Lr`` cycles on one port.
   * - Read-port pacing was chosen against the testbench HBM model
     - The DMA issues at most two beats of data per cycle on each port, a value measured with the testbench model only.
   * - The weight FIFO does not write back corrected words
     - Each word is read once per fill, so a stored error is counted once. A replay of the FIFO (MQA groups beyond 32 heads, not built) would count it once per pass.
   * - The buffer scrub queue can overflow if a priority port reads
     - Four entries per bank suffice while the priority ports only write, as now. A dropped scrub leaves its error to be counted again, and the assertion ``a_scrub_room`` flags it.
   * - The array's drain fix leaves stale values in the upper drain rows
     - Each grid row now shifts only during the beats that reach it. This relies on every OS tile capturing into every PE, which holds for every shape of this release.
   * - The link mesh of ``gn_top`` carries no traffic in any test
     - The top-level tests run with the routers idle, because nothing commits a collective yet. The neighbour wiring of ``gn_top`` was read but not simulated with flits, and test-link wires its routers itself.
   * - The router is not timed
     - ``make synth`` does not include ``gn_link``. The stage reads the input buffer through an 8-to-1 and a 4-to-1 flit multiplexer ahead of the 64-bit lane adders in one cycle, and ``src_ready_o`` is combinational from the local source, the sink ready, the buffer heads and the credit counters, so both paths are unmeasured against 2.6 ns.
   * - The router's credit round trip leaves one spare buffer entry
     - The stage register adds a cycle to the round trip (seven cycles against a depth of eight), so a receiver stage held for two cycles in a row slows a full-rate stream. test-link measured full rate only with local operands always ready.
   * - test-link passes on SHIFT poison flit by flit
     - The test's member model passes each received flit on with its own poison bit. The rule that a member poisons every later flit of a block after the first poisoned one belongs to the PU's collective unit and is not tested.
   * - Cover point hits are not counted
     - The coverage target is not in this release.
   * - Thermal tests compare cycles from two edges
     - The harness and the block count cycles from different clock edges. Exact thermal counts are compared as lengths of intervals, whose offsets cancel, and the read allowance and the critical stop are checked with a margin of four and two cycles at the ends of each interval.
   * - Busy and stall counters are checked by relations only
     - The model cannot predict stall cycles, so ``thermal_counters`` checks that steps and stalls never exceed busy cycles, that busy cycles cover every step and one read latency per item, and that they stay within the in-flight cycles. A wrong split between weight and result stalls passes these checks.
   * - The throttled bound is not tight
     - Section 12.3 scales the whole of ``Tres`` and ``Tsteps``, including the epilogue and buffer terms that the gate does not slow. A design that throttles less than specified can still meet it, so the tests check the read allowance of each port directly, and a lower limit on the time of a command run at duty 4 throughout.
   * - Stall counters follow signals of the sequencer, not the text word for word
     - A weight stall is counted in an open busy cycle in which the array feed is active, its next weight rows are missing from the FIFO and an activation block (or the IS stationary load) is present. A result stall is counted when a step is offered and the array refuses it in an open cycle, which includes the array's wavefront hold between shapes. These are the nearest signals to the definitions of section 5.2 of the interface specification, and no test has a lower bound on either count.
   * - Register write timings are checked in the unit only
     - ``test-therm`` checks the flags ``a + 3`` cycles after thresholds reach ``gn_thermal`` and the gate ``a + 2`` cycles after the duty does, against its own cycle model. The register stage in ``gn_regs`` that makes these ``a + 4`` and ``a + 3`` after the APB access phase is not checked by any top-level test, whose thermal model places every write in the cycle after the test's last APB write and checks the state twenty cycles later.
   * - Visibility latencies of section 14.1 are not measured
     - The tests read the state registers, THERM_CODE, IRQ_STATUS.THERMAL and the counters well away from a change. The stated latencies (setup phase ``t + 4`` and ``t + 5``) follow from the register stages described in the microarchitecture, section 9.1, and are not checked cycle by cycle.
   * - The throttled REDUCE test needs the collectives
     - ``thermal_reduce_throttled`` checks its sums and bound itself, but the end-of-test memory and read checks of the scoreboard rely on the model's REDUCE, which belongs to the collective work.
   * - Thermal mutants outside CI
     - Rows M70 to M75 need ``test-top`` and are not run in CI. M71 (allowance held at 4 only while throttled) and M73 (a same-cycle cancel fails for temperature) were not run, and no test reaches the case of M73.
   * - Review findings without a covering test
     - The rows marked "test not yet written" in the design review record belong to features that are not built. In the vector review, finding 8 (synthesis of the special-function unit) has no covering run, and the top-level parts of findings 2, 7 and 12 (the attention target, MOE with a masked expert and the HBM byte counters) wait for the ATTENTION, MOE and VECTOR RTL.
   * - Bit exactness of the vector model is not checked independently
     - ``make test-vec-accuracy`` compares the model with float64 to within the accuracy target, so a departure from the bit-level definitions that stays within the target would pass. Exact checks cover the SOFTMAX_BLOCK state pair, the TOPK indices, the FP8 and INT8 codes against the FP32 values before encoding, and the NaN state encodings, but no second bit-exact implementation of section 9.2 exists.
   * - Vector legality is checked on a sample
     - The check offers the model 21 illegal VECTOR bodies, one per rule or less, and two legal boundaries. Not every rule of section 6.5 has a case.
   * - Thermal review findings without a covering test
     - The rows of the thermal and counter review that name a test as not written have none: ``thermal_critical_mid_gemm`` with AR backpressure, ``thermal_critical_during_abort``, ``thermal_critical_engine_reset``, ``thermal_visibility_latency``, ``thermal_duty_write_timing``, ``thermal_critical_at_finish``, ``thermal_critical_with_slverr``, ``perf_interleaved_reads``, ``perf_stall_weight``, ``perf_stall_result``, ``thermal_critical_reduce_member``, ``thermal_counters`` with a collective and ``thermal_allowance_exact``. The cancel rule of a critical PU (the cancel wins in the same cycle) is in the RTL but is not exercised by any test. Rows of the earlier reviews marked "test not yet written" belong to features that are not built.

4 Failing tests and missed targets
==================================

Every failing test and every missed target of the release is listed in this
section, with its reason. A failing test stays in the suite and is reported
as a known failure, so it does not fail CI.

The failing test cases and missed targets are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test or target
     - Reason
   * - ``int8_m32_k8_many_tiles`` (test-pu-known)
     - M = 32 and K = 8 over ten 32x32 tiles takes 1,486 cycles against the corrected bound of 1,331. The cycle model now charges every tile the longest of its compute, drain, epilogue and accumulator buffer traffic (65 cycles for this tile), but the design spends about 108 cycles per tile, because the array holds a tile's last step until the previous drain has finished, and the result drain takes every accumulator bank for 32 cycles and so delays the epilogue's reads.
   * - ``gather_after_subset_reduce`` (test-top-full)
     - A REDUCE on {0, 1, 2, 3}, a gathering GEMM over every PU and a plain OS-S GEMM, submitted together. The subset REDUCE takes 1,510 cycles against its bound of 958, as in ``subset_reduce_then_gemm``, and the gathering GEMM and the GEMM behind it inherit the delay (3,948 cycles against the chained bound of 3,686, and 4,880 against 4,864). Results are exact, and the test passes on ``GnCfgDual``.
   * - The projection with an FP32 residual
     - The target of the interface specification (section 13) is measured with BF16 output and no residual, at 8,710 cycles (``make test-top-full``). The cycle model gives 8,996 cycles for the same projection with an FP32 residual and 9,028 with FP32 output and an FP32 residual, so the bound of the second is above the 9,000-cycle target. Neither variant was run.
   * - ``random_short_k`` (test-top)
     - OS GEMMs of several tiles with short K exceed the cycle bound for the same reason, for example 1,368 cycles against 1,308.
   * - ``collective_short_rows`` (test-top, test-top-full)
     - The first REDUCE of the test, 2,048 rows of 64-byte partials whose bound is set by the 64 outstanding reads per port (``Tr``), takes 4,376 cycles against its bound of 2,806 on ``GnCfgDual`` and 4,432 against 2,862 on ``GnCfgFull``. The two longer cases of the test meet their bounds, and every result is exact. The cause has not been found. The collective writer's change that brought the target block within its bound moved this case from 5,838 cycles to 4,376.
   * - ``subset_reduce_then_gemm`` (test-top-full)
     - A REDUCE over a subset of the 16 PUs followed at once by an OS-S GEMM over every PU. The subset REDUCE takes 1,510 and 1,272 cycles against its bound of 958 in the two rounds of the test, and the GEMM behind it inherits the delay (2,440 against 2,136 and 2,038 against 1,947). The same block over all 16 PUs takes 860 cycles (``perf_reduce``), so the loss lies in a path that non-members forward. Results are exact. The cause has not been found. The test passes on ``GnCfgDual``.
   * - Mutant M11 (make mutants-ci)
     - Skipping the four-cycle settle wait of the PU's stop sequence (``gn_seq_ctl``) survives ``test-pu``, including ``cancel_sweep`` with 128 cancel points. By reading, every unit that the stop sequence polls reports busy from the first drain cycle, so the wait only delays the cancelled event by four cycles, which the specification leaves free. This is not proved by eqy, and the table already holds its two waivers, so the row stays open.
   * - Mutant M33 (make mutants-ci)
     - Setting the reset value of ``mul_valid_q`` in ``gn_pe`` to 1 survives ``test-array``. The flop only lets the accumulator load during reset, and every tile's first wavefront overwrites the accumulator, so by reading the fault is invisible at the array's ports. No eqy proof was run, and the table already holds its two waivers, so the row stays open.
   * - Mutant M52 (make mutants-ci)
     - Setting the sink ready of the router's stream 2 to 1 survives ``test-link``. Stream 2 only forwards and never takes a sink role in a legal configuration, which an assertion checks, so by reading the fault is invisible. No eqy proof was run, and the table already holds its two waivers, so the row stays open.
   * - Stationary shift enable of the array (make synth)
     - One enable, decoded from the step controls, drives all 1,024 PEs (4.3 pF) and fails 2.6 ns by 12,620 ps before placement. A per-row enable needs a row-by-row stationary load. Not fixed after one attempt at the array's enables (the drain enables were fixed).
   * - Array step handshake (make synth)
     - ``step_ctl_i`` to ``step_ready_o`` is combinational through four cells and fails the half-cycle port budget by 157 ps.
   * - Full-size PU timing (make synth)
     - Not measured. Two runs did not finish, the first stopped on a flop FIFO of 6,144 bits in the epilogue above the flow's memory limit, the second was still in Yosys optimization after the PE and lane had been replaced by timing models.
