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
GEMV on one or more PUs. Each item gives the reason it is missing and what a
user sees.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Feature
     - Reason and visible effect
   * - Link router and interconnect
     - Next stage of the build order. The REDUCE, BROADCAST and SHIFT bodies, the link router, its roles, credits, commit numbers, poison and watchdog rules are specified (interface specification, sections 9 and 12.1, and the microarchitecture, section 8), but no RTL exists. REDUCE, BROADCAST and SHIFT complete UNSUPPORTED.
   * - ATTENTION
     - Needs the vector operators and the link router. ATTENTION completes UNSUPPORTED.
   * - Vector operators beyond the GEMM epilogue
     - Built together with attention. VECTOR completes UNSUPPORTED.
   * - IS-S, OS-ST and IS-ST partitioning
     - Need the reduce and broadcast collectives. These policies complete UNSUPPORTED.
   * - Input-stationary across several K tiles
     - Needs partial accumulation in the accumulator buffer. IS with K > C completes UNSUPPORTED.
   * - Chunked activation loads
     - Needs the per-chunk hold rule in the sequencer and DMA. GEMMs beyond the activation buffer limit complete UNSUPPORTED.
   * - MoE gating and expert dispatch
     - Last stage of the build order with partitioning. MOE completes UNSUPPORTED.
   * - Thermal governor
     - Last stage of the build order. ``temp_i`` is ignored, IRQ_STATUS.THERMAL is never set and the critical temperature error is never raised.
   * - Activations by all-gather for the projection
     - Needs the link router. Every PU reads its activations from its own HBM, which leaves the projection a margin of 32 cycles against its 9,000-cycle limit (8,968 cycles, ``make test-top-full``).
   * - Weight bursts shorter than 256 bytes
     - The DMA reads weights only as full 256-byte bursts. With D < 32 (the layout configuration) a GEMM whose panel length is not a whole number of bursts completes UNSUPPORTED (interface specification, section 8.6). D = 16 is accepted by the sequencer but has not been built or run.
   * - Attention, reduce and vector accuracy targets
     - The features they measure are not built, so the 9,400-cycle attention target, the 1,200-cycle reduce target and the vector accuracy target are not measured.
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
   * - Vector operator results for fully masked rows, huge logits and FP8 saturation
     - The vector operators are not built in this release.
   * - Bodies of ATTENTION, VECTOR and MOE
     - Each body is defined when its command is built.
   * - MQA partial scores against the accumulator buffer's bandwidth and capacity
     - Settled when attention is built.
   * - Compensated sums for LayerNorm
     - Specified with the vector operators.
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
   * - Commit number of a forward-only item
     - The PU reads ``coll.link.commit`` as the commit count including the item's own collective, so the item ends when the router's ended count has reached it. The distributor, not yet built, must number commits the same way.
   * - A source flit replaced while the router holds it
     - On entering poison mode the PU replaces a local flit that the router has not yet taken with a poisoned one, so ``data`` and ``poison`` of a valid flit can change before it is taken. The router must not assume a held flit stays stable.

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
   * - Collective tests run at the PU only
     - ``test-pu`` runs the PU's collective items against a router stand-in and a collective read stand-in in the testbench (Test Plan, section 5.1). The system cases of that section are not written, because the router is not built.
   * - Collective reads come from a testbench stand-in
     - The DMA does not yet serve ``gn_coll_rd_t`` reads, so the PU tests force a C++ model onto the DMA's collective read signals. Its timing (first flit after the read latency, one flit per cycle per stream) sets the measured REDUCE and BROADCAST cycle counts, it has no error path, so no collective read error is injected, and the fetch-once rule of the collective reads is not checked. The tests switch to the DMA when the ``GN_PU_TB_COLL_STANDIN`` define is dropped from the PU test's build.
   * - SHIFT cycle counts are not checked
     - The stand-in router delivers the predecessor's blocks on its own schedule, so the SHIFT bound of the interface specification (section 12.1) cannot be applied at the PU.
   * - The collective unit is not timed
     - ``gn_pu_coll`` and its walkers, writers and slots have not been through ``make synth``. The writer's merge of a flit into its 64-byte assembly and the walker's choice of the next position are the likely long paths.
   * - Clean bytes next to a poisoned flit can stay unwritten
     - A write piece that holds a byte of a poisoned flit is dropped whole, so a clean flit that shares the piece is not written either. The destination of a failed collective is unspecified, so the tests accept it.
   * - The collective read descriptor limits REDUCE rows
     - ``gn_coll_rd_t.row_bytes`` has 16 bits, so a REDUCE with COLS above 8,191 cannot be described to the DMA. The specification allows COLS up to 65,535.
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
     - ``make synth`` times the PE, the vector lane, the array (with the PE as a timing model) and the shared control. The full-size PU did not finish synthesis (slang keeps one module per instance, and Yosys spends about eight minutes per ``check`` pass on ``gn_pu``), so the sequencer, DMA and buffers are untimed. The buffers' new read-modify-write and scrub path, the round-robin grant chain and the weight FIFO's corrected-lane count, which is combinational from the macro output to the performance outputs, are among the untimed paths.
   * - Timing is before placement
     - No wire load and no buffering. Every port has half the cycle as input and output delay, so a path from an input to an output gets no time. The PE and lane models use scalar setup and delay values.
   * - The host port W_READY change has not been timed again
     - ``gn_ctl`` showed -329 ps from W_VALID to W_READY before the change that removes this path, and ``make synth`` has not been run on ``gn_ctl`` since.
   * - A CI run takes about 17 minutes
     - ``.ci/run`` took 1,018 s on an otherwise idle 8-core machine, above the ten-minute aim and within the half hour. On a machine shared with other builds an earlier version took 2,720 s, and on 2 cores it would take about 45 minutes. The 16-PU tests (``make test-top-full``, 731 s) set the length of the test stage.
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
     - After a PU error the other items of the command keep running, but the watchdog no longer covers them. A hang among them keeps the block busy until an engine reset.
   * - The error record waits for the failed command's items
     - STATUS.ERR_HALT is set at the failure, and the error record and IRQ_STATUS.ERROR follow when every item of the command has reported. A new failure after CLEAR_ERROR, or an engine reset, pushes a waiting record early with the lowest PU seen so far.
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
   * - Cover point hits are not counted
     - The coverage target is not in this release.
   * - Review findings without a covering test
     - The rows marked "test not yet written" in the design review record belong to features that are not built.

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
   * - ``reduce_root_target_block`` (test-pu-known)
     - ROOT's part of the reduce target's block (8 x 1,024 partials, FP32 output, both directions AddSink) takes 1,013 cycles in the PU test against the PU's part of the bound, 834 cycles (150 + 512 + 48 + 60 + 64). The flits and the 512 write pieces should pass at one per cycle, so about 180 cycles are lost in ROOT's sink, converter or write path. Taking the two directions' pieces in destination order instead of in turn brought it from 1,048 cycles. The cause of the rest was not found. Suspects are the write engine, which spends a cycle closing every burst that the next piece cannot extend, and the converter lanes' output buffer, whose ready follows the writers' piece queues with a cycle's delay.
   * - ``random_short_k`` (test-top)
     - OS GEMMs of several tiles with short K exceed the cycle bound for the same reason, for example 1,368 cycles against 1,308.
   * - ``errors_two_commands_backpressure`` (test-top)
     - The test checks that every kind of HBM stall was applied. With the present design the two failing commands write so few beats that no W stall was drawn (98 AR, 5 AW and 0 W stalls), so the check fails. The results, records and recovery it checks are correct.
   * - Mutant M11 (make mutants-ci)
     - Skipping the four-cycle settle wait of the PU's stop sequence (``gn_seq_ctl``) survives ``test-pu``, including ``cancel_sweep`` with 128 cancel points. By reading, every unit that the stop sequence polls reports busy from the first drain cycle, so the wait only delays the cancelled event by four cycles, which the specification leaves free. This is not proved by eqy, and the table already holds its two waivers, so the row stays open.
   * - Mutant M33 (make mutants-ci)
     - Setting the reset value of ``mul_valid_q`` in ``gn_pe`` to 1 survives ``test-array``. The flop only lets the accumulator load during reset, and every tile's first wavefront overwrites the accumulator, so by reading the fault is invisible at the array's ports. No eqy proof was run, and the table already holds its two waivers, so the row stays open.
   * - Mutant M39 (make mutants-ci)
     - Leaving the SHIFT slots uncleared at the start of an item survived ``test-pu``, because the slot counters of a clean item end equal and the buffer rows wrap. The fault shows only once the word counters wrap past twice the buffer's rows across items. ``shift_slots_refilled`` was added for it (three items of 192 slot words each), and the mutant has not been run against it yet, so the row stays open.
   * - Stationary shift enable of the array (make synth)
     - One enable, decoded from the step controls, drives all 1,024 PEs (4.3 pF) and fails 2.6 ns by 12,620 ps before placement. A per-row enable needs a row-by-row stationary load. Not fixed after one attempt at the array's enables (the drain enables were fixed).
   * - Array step handshake (make synth)
     - ``step_ctl_i`` to ``step_ready_o`` is combinational through four cells and fails the half-cycle port budget by 157 ps.
   * - Full-size PU timing (make synth)
     - Not measured. Two runs did not finish, the first stopped on a flop FIFO of 6,144 bits in the epilogue above the flow's memory limit, the second was still in Yosys optimization after the PE and lane had been replaced by timing models.
