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
   * - No Murphi model of the command ring, barrier and retire pipeline
     - Only the link credit protocol has a model in this release.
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

The results of this release have not been entered in this section yet.
