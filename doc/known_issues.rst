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
     - Next stage of the build order. REDUCE, BROADCAST and SHIFT complete UNSUPPORTED.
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
     - Needs the link router. Every PU reads its activations from its own HBM, which leaves the projection a small margin against its 9,000-cycle limit.
   * - Attention, reduce and vector accuracy targets
     - The features they measure are not built, so the 9,400-cycle attention target, the 1,200-cycle reduce target and the vector accuracy target are not measured.
   * - Coverage, synthesis and layout targets
     - ``make coverage``, ``make synth`` and ``make pnr`` are not in this release.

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
   * - Bodies of ATTENTION, VECTOR, REDUCE, BROADCAST, SHIFT and MOE
     - Each body is defined when its command is built.
   * - MQA partial scores against the accumulator buffer's bandwidth and capacity
     - Settled when attention is built.
   * - HBM read of the partials in the reduce budget
     - Settled with the REDUCE command.
   * - Compensated sums for LayerNorm
     - Specified with the vector operators.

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
   * - Verilator ``-Wall`` does not run on the 16-PU top
     - Flattening 16 PUs of 1,024 PEs needs more than the 23 GB of this machine, even with ``gn_array`` as a hierarchical block. ``make lint`` runs Verilator on the layout top, the full-size ``gn_pu`` and the 16-PU ``gn_ctl``, and slang on both shipped tops.
   * - ``make elab`` does not flatten the 16-PU top
     - For the same reason it checks the layout top whole and the full-size ``gn_pu`` and 16-PU ``gn_ctl`` separately.
   * - Only the PE has been synthesized
     - ``gn_pe`` meets 2.6 ns with 1,276 ps of slack (syn/pe, ORFS synthesis and STA at the slow corner). One vector lane was estimated at +356 ps outside the make targets. Nothing else is timed, in particular the single drain and stationary shift enables that fan out to every PE, the abort search in the command processor and the merge paths of the buffers.
   * - ``make test`` takes longer than the ten-minute aim
     - The top-level and PU testbenches of the 32x32 configuration take several minutes each to verilate, and ``make mutants-ci`` builds 30 copies. A CI run takes about an hour.
   * - Corrected ECC errors are undercounted in the weight FIFO and banked buffers
     - Each reports at most one corrected error per cycle, and partial writes do not scrub a corrected word, so a stored single-bit error is counted again on every read.
   * - Fixed priority in the accumulator buffer
     - The lowest-priority client can be starved for long stretches under heavy traffic. The sequencer's client set has not been shown to need more.
   * - Result collector drops a stalled buffer write on a stop
     - Found by reading ``gn_seq_collect``. When a stop arrives while an accumulator-buffer write of the collector is stalled, the request is withdrawn, which trips the buffer's request-hold assertion. No test provokes it.
   * - Reserved reads of short rows
     - The DMA generates one burst per cycle over both ports, so rows shorter than 128 bytes load at 64 bytes per cycle while the cycle model's Tres assumes 128.
   * - The link model leaves out payload values, mesh shapes, concurrent collectives and the resets
     - Kept small enough to run in about two minutes. Each left-out part needs its own model or a larger one.
   * - Review findings without a covering test
     - The rows marked "test not yet written" in the design review record belong to features that are not built.
   * - Cover point hits are not counted
     - The coverage target is not in this release.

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
     - M = 32 and K = 8 over ten 32x32 tiles takes 1,720 cycles against a bound of 818. The 16-lane epilogue needs 64 cycles per tile, and the cycle model of the interface specification charges only the last tile's epilogue, so no design meets this bound. The cycle model needs a per-tile term for short K.
   * - 4096x4096 projection over 16 PUs (make perf)
     - Not measured. Verilating the 16-PU build ran out of memory twice when flat, and a hierarchical build failed (Verilator stops with an internal error on the type-parameter blocks, and with only ``gn_pe`` as a block the top step needs more than 12 GB). The same per-PU workload on two PUs (``make perf-dual``) takes 8,982 cycles, so the target is expected to hold, but it is not measured. The specification's cycle bound for the command, 9,136 cycles with BF16 output, lies above the 9,000-cycle target.
   * - Mutant M11 (make mutants-ci)
     - Skipping the four-cycle settle wait of the PU's stop sequence (``gn_seq_ctl``) is not caught by ``test-pu``. No test yet stops a work item at a moment when a unit reports idle before the stop has reached it.
   * - Mutant M17 (make mutants-ci)
     - Turning the weight FIFO read handshake of the feeder into an OR makes ``test-pu`` hang. Its cycle watchdog of 400,000 cycles did not fire within the 40-minute wall-clock limit of the mutant run on a loaded machine, and a time-out is not a kill.
   * - Layout build cannot run a GEMM
     - The sequencer supports only D = 32, so the 8x8 layout configuration elaborates and lints but stops at an assertion when a GEMM starts. ``make synth`` and ``make pnr`` are not built.

