.. ============================================================================
.. design_review.rst : design review findings and their resolution
.. ============================================================================

#####################################
gloucester-nmp Design Review Record
#####################################

1 Scope
=======

The architecture was reviewed before design work from the requirements and
the plan alone. The review worked concrete cases through the plan and kept
only faults that could be shown, each with its failing case. A second
review covered the weight layout, the attention and collective plans, the
vector accuracy and the completion ring, and a third the specification of
the interconnect and the collectives. A fourth review covered the VECTOR
command and the vector operators before their RTL, and a fifth the
specification of the thermal governor and the extended counters. A sixth
review covered the ATTENTION command and the KV cache entries before their
RTL, a seventh input-stationary GEMM across K tiles and chunked activation
loads, and an eighth the partition policies and the MOE command. A ninth
review covered the placement of the VECTOR slots in the accumulator buffer
after its RTL was written, a tenth the all-gather of the OS-S GEMM's
activations, and an eleventh the fixed-point special functions before their
units were rebuilt. After a code review of the RTL, the error and retire
rules of the command processor and the VERSION register were checked against
the interface specification, the array's timing and short OS tiles
against the synthesis reports and the cycle model, and the port paths of
the router and the collective unit and the buffers' scrub queue against the
synthesis reports and the buffer rules. Every finding is listed
below with its severity, the fix or the reason for none, and the test or run
that covers it. Test names are those of ``make test`` (the target is given in
parentheses). A row that says "test not yet written" has no covering test in
this release, and the interface specification and the known-issues list say
what is missing.

2 Architecture review
=====================

The findings of the architecture review are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - A 32x32 OS tile followed by an 8x128 tile gives the lower row group its new operands while the old wavefront is still in its rows, so old and new products mix in one accumulator. The same holds for 16x64 to 8x128 and in IS.
     - High
     - No tile enters a PE before the previous wavefront has passed it. When the group height shrinks, the array holds its step input until the old wavefront has left the lower groups (D/4 to 3D/4 cycles, 24 at most for D = 32), and the cycle model counts the delay. A change of dataflow alone needs no hold, because every PE keeps its order.
     - ``back_to_back_shapes`` (test-top) runs 32x32 OS, 8x128 OS, 8x128 IS, 16x64 OS, 8x128 OS. ``switch_pairs`` (test-array), ``back_to_back_shapes`` (test-pu)
   * - 2
     - A 32 KB activation load takes every tracker ID of a port, so the weight-class ID collides with a reserved ID and 64 reserved plus 64 weight bursts exceed the outstanding limit.
     - High
     - ARID 0 is the weight class and reserved reads use IDs 1 to 63. Both classes share one limit of 64 bursts per port.
     - ``mixed_outstanding`` (test-dma), tracker proof (make formal-dma)
   * - 3
     - A GEMV writes y and the next work item on the same PU reads y. The read port is not ordered against the write port, so the memory can serve the stale read first.
     - High
     - Before a PU issues the reads of a work item it waits for the B responses of every earlier write of that PU, and the cycle model charges the wait.
     - ``read_after_write`` (test-top) with write response slower than read latency, ``read_after_write`` (test-dma, test-pu). The attention case waits for attention
   * - 4
     - MOE after top-k has no path from the gating result to the distributor, and an integer reduce of expert outputs ignores gate weights and scales.
     - High
     - Gating results go to a table in the distributor, experts apply scales and gate weight in FP32, and the destination sums in FP32 in ascending rank order. MoE is not built in this release.
     - Test not yet written
   * - 5
     - An all-gather by shifts along the open chain never reaches PU 0, because the chain ends are not linked.
     - Medium
     - The chain is the Hamiltonian cycle 0-1-2-3-7-6-5-9-10-11-15-14-13-12-8-4, open for reduce and broadcast and closed for shift. The link router is not built in this release.
     - ``allgather_cut_through`` (test-top, test-top-full) (written, fails until the link router is built). Shift on a closed ring is checked by make model-link
   * - 6
     - A weight burst returns SLVERR while the weight FIFO is full. RREADY stays low, the drain never ends, and the engine reset hangs as well.
     - High
     - A stopped work item reads in discard mode with RREADY high and weight beats dropped, completes its started writes and awaits their B responses. The engine reset uses the same drain.
     - ``slverr_weight_fifo_full`` (test-top), ``read_error_fifo_full`` (test-dma), ``engine_reset_in_traffic`` (test-top). An engine reset with the FIFO known to be full has no test yet
   * - 7
     - M = 32 with K = 4096, or M = 8 with K = 16384, on one PU needs 128 KB of activations, and a chunked load deadlocks behind blocked weight beats.
     - High
     - Chunked loads with the hold rule per chunk are the planned fix. They are not built in this release, so such a GEMM completes UNSUPPORTED.
     - ``abuf_limit_unsupported`` (test-pu), ``unsupported`` (test-top)
   * - 8
     - A command fails while a later REDUCE has started on the other PUs. Cancelling the reduce leaves stale flits and spent credits on the links.
     - High
     - A collective that any participant has started runs to its last flit, and a failing participant sends poisoned flits. The link router is not built in this release.
     - ``abort_after_commit`` (test-top, test-top-full) (written, fails until the link router is built), make model-link
   * - 9
     - With pair-replicated weights, a throttled PU's item moves to its partner, which writes the same local output address and overwrites the partner's slice.
     - High
     - Pair replication is removed. Only placement-free work moves, and collective roles are planned after placement. The thermal governor is not built in this release.
     - Test not yet written
   * - 10
     - IS with K over several tiles accumulates partials faster than the accumulator buffer allows in the 16x64 and 32x32 shapes, so M = 32, K = 256, N = 4096 takes twice the OS time.
     - High
     - The dataflow belongs to the stored weight tensor (second review, case 1), so an IS tensor is never switched to OS. IS across several K tiles is not built in this release, and an IS GEMM with K > C completes UNSUPPORTED. When it is built, its accumulator-buffer rate in the 16x64 and 32x32 shapes will be charged by the cycle model.
     - ``is_k_over_c_two_k_tiles`` and the ``ktile_`` cases (test-pu). The M = 32, K = 256, N = 4096 case is not run
   * - 11
     - The 16 KB weight FIFO is below the bandwidth-delay product at 150 cycles, so the hold rule leaves a gap per work item, and the projection margin is about 1 %.
     - Medium
     - The FIFO stays at 16 KB and the write-response latency is stated in the cycle model. The OS-S GEMM gathers its activations over the ring with X_GATHER, each PU reading only its own slice and its weight stream starting with that slice (interface specification, section 8.14).
     - ``perf`` (make test-top-full and make perf) measures the projection with X_GATHER (interface specification, section 13) at 8,704 cycles against the bound of 8,932. Before the gather it measured 8,968 cycles with the activations read from HBM. ``perf_dual`` (make perf-dual) measures the per-PU workload without the gather at 8,958 cycles, and ``gather_perf_dual`` (test-top) with it
   * - 12
     - In attention the PV drain, the score stream and a vector pass meet on the accumulator buffer, and the vector work per block does not fit in one QK tile.
     - Medium
     - Blocks of 256 tokens, drain at lowest priority, scores first, running max on fixed-point scores. Attention is not built in this release.
     - Test not yet written
   * - 13
     - An IS-S FP8 reduce over 16 PUs at K = 16384 exceeds 2^51, which a 52-bit converter input cannot hold.
     - Medium
     - The fixed-to-FP32 converter takes the full 64-bit lane. IS-S is not built in this release.
     - The reference model's converter on lane values around ±2^51, ±2^52, ±2^62 and the ends of the lane, ties included, against exact rounding (test-vec-accuracy). The top-level test is not yet written
   * - 14
     - MQA with 32 query heads on one KV head does not fit the array as a stationary operand.
     - Medium
     - QK runs in chunks of d with partial scores accumulated across chunks. Attention is not built in this release.
     - Test not yet written
   * - 15
     - The macros have no write mask, so a 16-byte FP8 write or one ECC lane cannot be written alone.
     - Medium
     - Buffer write ports assemble whole words and use a read-modify-write for a partial word, charged in the cycle model.
     - test-mem (activation and accumulator buffer cases with partial-word writes and ECC injection)

3 Second review
===============

The cases of the second review are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - Weights stored once in HBM need a different order when the batch size changes, so one stored tensor cannot serve every M.
     - High
     - The panel layout does not depend on M, and the dataflow is a property of the stored tensor chosen from K and N only (interface specification, sections 8.4 and 8.6).
     - ``weights_shared_across_batch`` (test-top) runs one stored tensor at M = 8, 9 and 17, ``dataflow_os_rule`` and ``dataflow_is_rule`` (test-top), ``os_by_rule_m8`` and ``is_rule_m16_fp8`` (test-pu)
   * - 2
     - In MQA the partial scores exceed the bandwidth and capacity of the accumulator buffer.
     - Medium
     - Attention is not built. The rule will be settled in the specification when attention is built.
     - Case kept in the test plan, test not yet written
   * - 3
     - An abort can leave the flits of a GEMM all-gather in a link buffer.
     - High
     - Every link transfer inside a GEMM or MOE command counts as a collective and follows the collective abort rule. The GEMM all-gather is specified as one (interface specification, section 8.14).
     - make model-link covers the collective rule. ``gather_abort_in_flight`` and ``gather_engine_reset`` (test-top, test-top-full)
   * - 4
     - The reduce budget leaves out the HBM read of the partials.
     - Medium
     - Reduce is not built. The budget will be settled with the REDUCE command.
     - ``perf_reduce`` (test-top-full) (written, fails until the link router is built)
   * - 5
     - LayerNorm in plain FP32 loses more than 2 BF16 ulp to cancellation.
     - Medium
     - LAYERNORM carries its sum and mean as FP32 value-plus-residual pairs (interface specification, section 9.2.5). The vector operators are not built.
     - ``mean pair at 0``, ``777`` and ``5119`` (test-vec-accuracy, on the reference model, within 10^-4 BF16 ulp where a plain FP32 mean misses by 19). RTL test not yet written
   * - 6
     - A full completion ring overwrote records that the host had not read.
     - High
     - CPL_HEAD is a register and retirement waits while the ring is full (interface specification, section 6.6).
     - ``cpl_ring_full`` (test-top), ``cpl_full`` (test-ctl)

4 Collective review
===================

The specification of the interconnect and of REDUCE, BROADCAST and SHIFT was
reviewed before any RTL by working concrete cases through it, and the cases
that it could not carry are listed in the table. The review found the REDUCE
budget of 958 cycles against the 1,200-cycle target, the link buffer depth,
the path lengths and the channel use of every collective on ``GnCfgFull`` to
hold, and both departures from the plan (the split by pseudo-channel and the
fixed ROOT) to hold with the reasons given in row 14. The collectives are not
built in this release. The tests named in the table are written against the
reference model and run in ``make test-top`` and ``make test-top-full``, and
they fail as known failures until the link router is built. A row that says
"test not yet written" gives its reason in the Test Plan (section 5.1).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - A long GEMM on PU 5, a REDUCE on PUs 0 to 3 and a REDUCE on all PUs. The second REDUCE commits while PU 5 still runs the GEMM, and PU 5's forward-only item of the first REDUCE then waits for its router's ``ended_o``, which waits for PU 5 to reach the second REDUCE. The block hangs, and the engine reset cannot recover it. A copy of the link model with a second collective and a busy PU reached the deadlock in 3,245 states.
     - High
     - Every commit carries a commit number modulo 8, every router counts its ended collectives modulo 8 (``ended_count_o``), and a forward-only item finishes when its router has ended the item's collective (interface specification, section 9, and Microarchitecture, section 8.5). The link model now keeps forward-only items queued across later commits, as the specification does.
     - ``collective_behind_forward_item``, make model-link, with the mutant ``forward_item_waits_on_ended_o``
   * - 2
     - A REDUCE whose chunks all lie in one pseudo-channel (ROWS = 1 and COLS = 8 at SRC_ADDR 0, or ROWS = 8, COLS = 32, SRC_STRIDE = 512) still assigns the empty direction a stream, which never sees a last flit, so no router ends.
     - High
     - A REDUCE stream whose direction holds no chunk is Idle on every router, and its read descriptor and converter half are unused (interface specification, section 9.3).
     - ``reduce_one_direction``
   * - 3
     - Short rows (REDUCE with COLS = 8, ROWS = 2048, SRC_STRIDE = 256, or BROADCAST of 64-byte rows) are limited by 64 outstanding reads per port. The case above takes about 2,774 cycles against a bound of 2,494.
     - Medium
     - The stream term of every collective bound includes ``Tr = ceil(Bp / 64) x (Lr + 1)`` for the largest number of bursts ``Bp`` on one read port (interface specification, section 12.1).
     - ``collective_short_rows`` (the bound with ``Tr``)
   * - 4
     - The SHIFT bound assumes cut-through forwarding, but the specification passed on a block only after receiving it whole and poisoned a whole block for one poisoned flit, which costs about 300 cycles over the bound of a 16-PU all-gather of 64-flit blocks.
     - Medium
     - Forwarding is cut-through, and a member poisons every flit it passes on from the first poisoned flit of the block on. The rule of the link model reads flit by flit.
     - ``allgather_cut_through`` and ``allgather_poison_mid_block``
   * - 5
     - On two PUs both REDUCE streams share one channel, but no unit holds the merged walk order that both routers were to follow, so ROOT cannot tell the two streams apart (COLS = 40).
     - Medium
     - The flit carries a ``stream`` bit (527 bits in all). The source PU interleaves its two streams freely and ROOT sorts the flits by the bit. The walk-order rule is removed.
     - ``reduce_two_pu_interleave`` (test-top only)
   * - 6
     - The watchdog of a collective had no start point, no record timing and no rule for the stalled members, so a REDUCE behind a long GEMM had no defined outcome at WATCHDOG = 500.
     - Medium
     - The timer starts when the last member reaches its item, so queued time does not count. At expiry the unfinished items are cancelled and run in poison mode, the streams end, and the FAILED record (code 0x07, PU 0xFF) is pushed at retire.
     - ``collective_watchdog``
   * - 7
     - With a read SLVERR on PU 9 and a later read DECERR on PU 3, ERR_CODE came from PU 3 but ERR_ADDR from PU 9's earlier access.
     - Medium
     - For a collective, ERR_CODE, the record's PU and ERR_ADDR come from the same PU, and the record is pushed when the collective retires. The same choice for GEMM is left to the GEMM text of section 10.
     - ``collective_two_errors``
   * - 8
     - The reduce target depends on an outstanding-write limit that was not stated. ROOT writes 512 one-beat bursts, and with ``Lb`` = 60 one per cycle needs about 62 outstanding writes.
     - Medium
     - At most 64 write bursts are outstanding per write port, the value of the write engine (interface specification, section 3.4), which is enough for ``Lb`` up to 60.
     - ``perf_reduce``, which prints the cycle count, the bound terms and ROOT's write bursts. The peak number of outstanding writes is not measured
   * - 9
     - REDUCE has no producer in this release, because GEMM has no 64-bit output format.
     - Low
     - None in this release. A 64-bit GEMM output widens the two-bit OUT_FMT field and changes the epilogue, the write path and the output term of the GEMM bound, so it is not a small addition and is left open.
     - ``gemm_k_split_reduce``, test not yet written
   * - 10
     - The engine reset said that every PU drops its queued work and that the reset waits only for the drain, against the collective rules, which keep committed items and wait for every router.
     - Low
     - Section 4.3 of the interface specification states the exception for committed collectives and the wait for every router's ``ended_o``.
     - ``engine_reset_mid_collective``, ``collective_behind_forward_item``
   * - 11
     - The partials of the 52-bit accumulator were said to be below 2^51 in magnitude, but -2^51 has magnitude exactly 2^51.
     - Low
     - "At most 2^51".
     - ``reduce_exact_extremes``
   * - 12
     - ``P`` was undefined in the stream table, so a two-member REDUCE on ``GnCfgFull`` and a one-member REDUCE on ``GnCfgDual`` matched no row or two rows.
     - Low
     - ``P`` is ``num_pu`` and the first matching row applies (Microarchitecture, section 8.4).
     - ``reduce_subsets`` ({0, 10} on ``GnCfgFull``, {0} and {1} on ``GnCfgDual``)
   * - 13
     - ROOT's early flits were said to fit in the 128 flits of a FIFO half, but with one-flit chunks a half of 32 rows holds 32 flits and RREADY stalls.
     - Low
     - The headroom is stated as 32 chunks, with the stall and its cost.
     - ``collective_short_rows`` covers the bound. The FIFO headroom is inside the PU and is not visible to the 16-PU testbench
   * - 14
     - The reason given for the split by pseudo-channel was a deadlock of the plan's split into first and second halves, and a reduce root was still called placement-free.
     - Low
     - The plan's split fails by a throughput collapse with the in-order weight FIFO (worked through cycle by cycle for 16 members and 512 flits per direction on ideal links, about 58,000 cycles with the halves interleaved in the FIFO against about 1,100 with the halves read in sequence), and whether it deadlocks is not settled. It would work if landing space were reserved at issue. The fixed ROOT stands because a PU writes only its own pseudo-channels, and the thermal section now says that a REDUCE root never moves. A throttled ROOT slows the reduce like any throttled member, because the read issue of a throttled PU is gated.
     - ``reduce_skewed_start``

5 Vector review
===============

The VECTOR command was reviewed before any RTL against the requirements and
the architecture plan. The text read was the VECTOR legality rules of section
6.5, its rows of section 7.3, section 9.2 and the vector bound of section 12.2
of the interface specification, and section 7.5 of the Microarchitecture with
the buffer rules of its section 7.2. ``make test-vec-accuracy`` was run and
passed. Probe cases were then run through the reference model and scored with
the functions of the float64 check, outside the test suite, and the pipeline
latencies were counted by hand from the 7-stage fused multiply-add of the
Microarchitecture, section 7.5. Several probes found no fault: LAYERNORM on
rows of 8,192 elements at a mean of 2^20 with a spread of one to four FP32 ulp
(worst 10^-4 BF16 ulp), SOFTMAX, RMSNORM and LAYERNORM on rows of 1, 2, 15,
16, 17, 127 and 129 elements (worst 0.5 ulp with BF16 output), RMSNORM and
LAYERNORM near 2^-70 with EPS of 2^-140, the reduction order against the lane
and accumulator assignment of the Microarchitecture, and the capacity rules at
LAYERNORM of 8,192 FP32 elements (legal, with P and B filling the activation
buffer) and 12,288 BF16 elements (illegal). The hand count of the latencies,
in which the levels of each reduction tree overlap, gave about 235 cycles for
SOFTMAX, 150 for SOFTMAX_BLOCK, 125 for RMSNORM, 385 for LAYERNORM and 215 for
TOPK, each within its ``L``. The cases that the text could not carry are
listed in the table. The specification and the reference model were then
changed for every finding, and each fix column says where the text now handles
the case. The new cases of ``make test-vec-accuracy`` were run on the
reference model as it was before the change. Those of findings 1, 2, 7, 9, 10,
11 and 12 failed there, except the pair near 8.59e10 at SCALE 1/sqrt(128) and
the two illegal bodies of finding 9, which passed. Those of findings 3 and 6
test the scoring rule, not the model. Scored by the old rule, the two REQUANT
ties, the FP8 run and the three rows outside the range failed, and the INT8
output case passed. The bank check of finding 4 runs on the accumulator buffer
RTL and failed when the landing ports were moved into the banks of the slot
being read. Every case passes on the changed model.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 26 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - SOFTMAX, SOFTMAX_BLOCK and TOPK subtract the rounded maximum ``m`` from the exact product, so the largest element gets ``d`` equal to the rounding error of its product, up to half an FP32 ulp of ``m``. From ``|m|`` of 2^32 on, that can exceed 128, and EXP then gives +inf or +0. One valid logit of 1e30 at SCALE 0.1 gives NaN where sections 9.2.5 and 9.2.6 promise exactly 1, and so does a row of 8.59e10 and 8.59e10 - 2048. TOPK weights of such rows are NaN. SOFTMAX_BLOCK on (1e30, 0.999e30) writes y = (+inf, 0) and the state (1e29, +inf, 0), which section 9.2.8 accepts because its reference takes the written ``m_new``. At SCALE 1/sqrt(128), single logits between 2^20 and 2^21 gave 0.99999994 in 7 of 64 rows (smaller logits were not tried). The near-limit cases of the check use only the scales 1, 0.5 and 0.0625, whose products are exact, and its case at scale 0.7 stays near 10^6.
     - High
     - Fixed as proposed, with ``r`` found without a tie rule. Every scaled logit is carried as the pair ``(s_i, e_i)`` with ``e_i = fma(x_i, SCALE, -s_i)``, and the row maximum ``(m, r)`` is the maximum of the pairs, which orders as the exact products (interface specification, section 9.2.3). SOFTMAX forms ``d_i = fma(x_i, SCALE, -m) (-) r`` (section 9.2.5), SOFTMAX_BLOCK keeps ``r`` in state word 3 and forms ``alpha`` from both pairs, and TOPK ranks by the pairs. Section 9.2.8 scores SOFTMAX_BLOCK against the real maximum and requires the written pair exactly. The subtraction of ``r`` runs in the input stage of the special-function unit, so ``S`` is unchanged (Microarchitecture, section 7.5).
     - test-vec-accuracy cases "one logit of 1e30, scale 0.1", "pair near 8.59e10" at SCALE 0.1 and 1/sqrt(128) (SOFTMAX and TOPK), "single logits 2^20 to 2^21, scale 1/sqrt(128)", "large-magnitude rows" at SCALE 0.1, 1/sqrt(128) and 0.7 (SOFTMAX, SOFTMAX_BLOCK and TOPK), "pair near 1e30, scale 0.1", "carried pair near 1e29, scale 0.1", and the SOFTMAX_BLOCK chains at 10^9 and 10^30. An exact check that one valid SOFTMAX element, or one selected TOPK expert, gives 1.0 also failed before on random TOPK rows with K = 1 at SCALE 0.7
   * - 2
     - Attention is to use the SOFTMAX_BLOCK passes, but every row runs its passes and scalar steps alone. One block of 8 heads by 256 scores costs ``8 x (3 x 16 + 2 x 9 + 256) = 2,576`` cycles of vector work against the 512 cycles in which the array runs the block's QK and PV tiles (a 32 KB K block and a 32 KB V block at 128 B per cycle), the window that the 256-token block of row 12 of section 2 was chosen to give. Over 16 blocks that is about 41,000 cycles against the 9,400-cycle target. The 9-cycle waits and the latency ``L`` are paid per row, and the issue cycles alone are 384.
     - High
     - Fixed as proposed. A unit of a row operator holds up to 16 whole rows (section 9.2.7), each pass runs over all of them, and section 12.2 charges the gap between passes only where the other rows do not hide it. The block of 8 rows of 256 FP32 scores is one unit of 480 cycles, which section 12.2 states against the 512-cycle window.
     - test-vec-accuracy: the SOFTMAX_BLOCK block-window check (480 cycles) and the case "attention block of 8 rows of 256", whose model bound is compared with the check's own reading of section 12.2. The attention target run needs the ATTENTION command, which is not built
   * - 3
     - For FP8 and INT8 outputs section 9.2.8 calls any difference of code from the encoded float64 result a miss, yet the bit-exact definition rounds ``y x OUT_SCALE`` to FP32 before encoding. REQUANT to INT8 of x = 1 + 2^-23 at SCALE 2.5 - 2^-22 has the exact product 2.5 + 2^-24 - 2^-45, which rounds to 2.5 and then to code 2, where float64 gives 3 (scored 64 ulp). REQUANT to FP8 at SCALE 1.0625 - 2^-23 misses by one code (scored 16 ulp). SOFTMAX with FP8 output on 48 random rows of 4,096 missed on 1 of 196,608 elements, so the rule of 2 ulp on all elements fails as soon as a run is long enough.
     - High
     - Fixed as proposed. Section 9.2.8 scores an FP8 or INT8 element on its FP32 value ``y (x) OUT_SCALE`` (``y_i`` for REQUANT) in BF16 ulps, and requires its code to be the encoding of that value by step 4 of section 8.3. The accuracy target itself is unchanged.
     - test-vec-accuracy cases "INT8 tie after FP32 rounding", "FP8 tie after FP32 rounding", "FP8 output, 10^6 elements" (SOFTMAX, 1,003,520 elements) and "INT8 output", each checked against an FP32 run of the same case
   * - 4
     - The vector bound charges one 9-cycle wait per pass and says that 128 B per cycle of landing and 128 B per cycle of lane reads fit the buffer's 256. The buffer gives a round-robin port only one grant in every ``2 Nrr`` = 10 counted cycles, the client table of Microarchitecture section 7.2 offers the lane reads only the epilogue's result port, and nothing keeps the two 32 KB slots in separate banks. ADD of FP32 and FP32 reads four banks per cycle while the two landing ports write two banks each, so every bank is needed every cycle, and a bank conflict stalls the lane read. By the stated rules a pass of 128 reads takes up to 1,280 cycles, not 137. Scrubs add up to two cycles per bank.
     - Medium
     - Fixed with the proposed placement, but the lane read keeps port 10, which no other client uses during a VECTOR work item. Slot ``s`` occupies banks ``4s`` to ``4s + 3``, landing port ``p`` writes only banks ``4s + 2p`` and ``4s + 2p + 1`` of the loading slot, and X and X2 land through different ports (Microarchitecture, section 7.2). Section 12.2 therefore charges no wait and states that each corrected error adds at most two cycles. ADD and MUL load at the rate of the busier port.
     - test-mem: 512 lane reads of 128 bytes on port 10 from each slot beside both landing ports writing the other slot at 64 bytes per cycle take 512 cycles with no wait on the accumulator buffer RTL. With the landing ports moved into the read slot the same run takes 1,024 cycles and waits 4, so the check fails. The load term is checked in test-vec-accuracy on every ADD and MUL case, including mixed formats
   * - 5
     - Units are loaded only one ahead, so the read latency is exposed on every unit, not only on short ones. ADD of 8 rows of 4,096 FP32 and FP32 takes ``max(201, 150 + 128) = 278`` cycles per 2,048-element unit and has a bound of 4,853 cycles, where its 256 KB need 2,048 cycles of port time. TOPK of 8 rows of 64, one decode batch of MoE gating, has a bound of 2,508 cycles because each row pays the 256-cycle latency alone.
     - Medium
     - Fixed in part. Short rows of the row operators share a unit (section 9.2.7), so TOPK of 8 rows of 64 is one unit with a bound of 1,074 cycles. Element-wise units are still loaded one ahead, because smaller slots would break the bank placement of finding 4, and section 12.2 now states the cost (ADD of 8 rows of 4,096 at 4,844 cycles against 2,048 of port time). It is listed as a known issue.
     - test-vec-accuracy compares the model's bound with the check's reading of section 12.2 on every legal case, including multi-row TOPK units. No streaming bound for element-wise operators exists to test
   * - 6
     - Section 9.2.8 asks for 2 ulp on every element of every test but states no input range, and legal rows miss it. RMSNORM of sixteen elements of 2^-76 with EPS 2^-149 squares them to zero and gives 0.354 against 0.333 (10.4 ulp on every element). RMSNORM at 2^65 overflows the sum of squares and gives 0 against 1 (128 ulp), which section 9.2.6 prescribes. SOFTMAX of (3e38, 2e38, 0) at SCALE 2 gives 0.5 and 0.5 against 1 and 0. The known-issues list names the last two but no test reaches them.
     - Medium
     - Fixed by the second proposal. Section 9.2.8 gives the range of the accuracy target in a table (scaled logits that round to finite values, mean squares between 2^-120 and 2^110 with EPS, results below the overflow threshold), and section 9.2.6 lists the results outside it that tests check. The row scaling was not adopted, and the loss is listed as a known issue.
     - test-vec-accuracy cases "squares below the FP32 range", "sum of squares above the FP32 range" (RMSNORM) and "scaled logits above the FP32 range" (SOFTMAX), scored against the values of section 9.2.6 and printed as "outside the range"
   * - 7
     - TOPK ranks a logit of -inf as an expert. A row (1, -inf, -inf, 0.5) with TOPK_K = 3 gives experts 0, 3 and 1, the last with weight 0, so a masked expert reaches the MoE dispatcher and its FFN runs for nothing. A fully masked row and a rank at or above ``n`` give 0xFFFFFFFF instead.
     - Medium
     - Fixed as proposed. An expert whose ``s_i`` is -inf takes no rank, and ranks past the last ranked expert hold 0xFFFFFFFF and +0, which names no expert for MOE (section 9.2.5 and the edge cases of section 9.2.6).
     - test-vec-accuracy cases "masked experts" (the row of the finding and three others) and "mostly masked experts". The top-level MOE test needs the MOE command, which is not built
   * - 8
     - Each of the 16 lanes gets EXP, RECIP and RSQRT at one argument per cycle, which is 15 FP32 operations with their own stages in each lane and 240 per PU beyond the lane's own multiplier and fused multiply-add, with no area or timing estimate at 2.6 ns. RSQRT is used only in the scalar step of the norms on lane 0, and no pass needs more than two special functions in three issue cycles (SILU, EXP and RECIP at ``S`` = 3).
     - Medium
     - Fixed in the text. Microarchitecture, section 7.5, states as its own choice one EXP or RECIP argument per lane per cycle and RSQRT on lane 0 only. It has not been synthesized, which is listed as a known issue.
     - make synth of the vector core at 2.6 ns, not possible until the vector core RTL exists
   * - 9
     - TOPK always renormalizes over the selected experts, so top-1 gating gives weight 1.0 for every token. Gating that scales an expert by its softmax probability over all experts, with top-1 or without renormalization, cannot be expressed.
     - Low
     - Fixed as proposed. Body bit TOPK_ALL (word 3, bit 18) selects the weight ``e_i (x) RECIP(W)`` with ``W`` the plain sum over all valid experts (interface specification, sections 9.2.1 and 9.2.5), and section 12.2 charges its second pass.
     - test-vec-accuracy: every random TOPK batch again with TOPK_ALL, "masked experts, weights over all experts", and the illegal bodies "TOPK_ALL without TOPK" and "reserved bit"
   * - 10
     - SOFTMAX_BLOCK with ``n`` = 0 and a NaN ``m_prev`` writes (NaN, NaN, NaN, 0) by section 9.2.5, and the model does so, but the table of section 9.2.6 gives ``(m_prev, l_prev, 1, 0)``. ``max`` returns "a NaN" without its bits, so a state word holding a NaN other than 0x7FC00000 leaves the written ``m_new`` undefined.
     - Low
     - Fixed as proposed. ``max`` returns 0x7FC00000 (section 9.2.3), a NaN maximum writes all four state words as 0x7FC00000 (section 9.2.5), and the edge-case row for ``n`` = 0 names the NaN and -inf states (section 9.2.6).
     - test-vec-accuracy case "no valid element, NaN states" with states 0x7FC00000 and 0xFFC00001, checked to the bit
   * - 11
     - OUT_SCALE of 0, infinity or NaN is legal with FP8 or INT8 output (SILU to FP8 with OUT_SCALE 0 writes 0x00 everywhere, with a NaN 0x7F), while REQUANT with a nonzero OUT_SCALE is illegal although section 9.2.2 says that OUT_SCALE is used for those two formats.
     - Low
     - Fixed as proposed in sections 6.5 and 9.2.2.
     - test-vec-accuracy illegal bodies "OUT_SCALE zero", "infinite" and "NaN with FP8 output" and "OUT_SCALE with REQUANT"
   * - 12
     - Section 9.2.7 reads every state byte once per PU in whole beats, but the bound charges 64 bytes of state for every row, so the beat that holds the states of rows 0 to 3 is loaded four times. Element-wise units are "at most 2,048 elements" while the model and the check split at exactly 2,048 (whole heads for ROTARY), and the text does not say whether X bytes past ``LEN`` are read, which the bound counts.
     - Low
     - Fixed as proposed. Section 9.2.7 gives the exact unit split, says that all COLS elements of a row are read whatever its valid length, and reads the states of a unit's rows in the beats they touch, which ``Tld`` of section 12.2 counts.
     - test-vec-accuracy compares the model's bound, which counts these bytes, with the check's reading of section 12.2. The HBM byte counters need the vector core RTL
   * - 13
     - Once synthesized, the units of finding 8 were large. ``gn_vec_sfu``, which followed EXP and RECIP step by step with FP32 adders, multipliers and fused multiply-adds, took 65,632 cells and ``gn_vec_rsqrt`` 37,741, so the 16 lane units alone added about 1.05 million cells to a PU, half the PE array. The vector accuracy target needs far less than FP32-level special functions.
     - Medium
     - Fixed by redefining EXP, RECIP and RSQRT as fixed-point steps (interface specification, section 9.2.4): an integer range reduction, a 128-entry coefficient table and a segment quadratic evaluated in integers, rounded once to FP32 before the final ``ldexp``. The special values and the results of section 9.2.6 are unchanged. The units were rebuilt on these steps (Microarchitecture, section 7.5) at 12 and 8 cycles of latency, and the reference model, the table generator and the NumPy checks follow the new steps. Before placement ``gn_vec_sfu`` takes 15,838 cells and ``gn_vec_rsqrt`` 8,841, 262,249 for the units of a PU against the 350,000 set for them, with no negative slack at 2.6 ns on the slow corner.
     - make synth-sfu and make synth-rsqrt for the size and slack. test-vec-sfu checks both units against the model to the bit. test-vec-accuracy checks the model's functions against a NumPy reading of section 9.2.4 to the bit and every operator against the accuracy target, including the compensated LAYERNORM rows and the near-cancelling ROTARY rows

6 Thermal and counter review
============================

The specification of the thermal governor and of the extended performance
counters was reviewed before any of their RTL by working concrete cases
through it. The review read the requirements where they touch thermal
behaviour, throttling, counters, registers, errors and interrupts, the
architecture plan and the first review on the same points, and the changed
text of the interface specification (sections 4.2 to 4.4, 5.1, 5.2, 6.8, 10,
11, 12.3 and 14, with the ordering table of section 7.3) and of the
Microarchitecture (section 9). It also read the register header, the read
path of ``gn_regs`` and ``gn_perf`` and the GEMM shapes used by the thermal
tests. Nothing was simulated, and every case below was worked by hand.

Several points held. The reset values of the threshold registers agree with
the register header, and the last counter offset (0x9FC for counter 191) lies
below every other use of the APB space. A port of a throttled PU issues at
most ``4 + N x w`` beats in any ``16 w`` consecutive cycles, whether or not
they are aligned to windows, and at ``N = 8`` the 8x128 shape runs at
exactly half rate. The retire allowance of section 12.3 for a critical
failure covers the worst read drain, at most ``Lr + 128`` cycles for 64
outstanding four-beat bursts issued at two beats per cycle, with the write
response and the record on top. A RELEASE above SET reduces to a plain
comparison as stated, and a low-word read that meets a carry still returns a
consistent pair. The THERMAL cause is not coalesced, and the MSI merge rule
of section 11 bounds the writes that a toggling flag can cause.

The cases that the text could not carry are listed in the table. The fix
column gives what the specification now says and where, and the test column
names the test or check that covers it. A test that is named as not written
is listed in Known Issues.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - PU 0 is throttled at DUTY 8. Read port 0 raises ARVALID for a four-beat weight burst at phase 7 with an allowance of 4, and the HBM model holds ARREADY low for three cycles, so the handshake falls at phase 10, in a closed cycle. The same happens when the critical flag takes effect while an AR waits for ARREADY. AXI forbids withdrawing ARVALID, yet section 14.3 allows an AR only in an open cycle and section 14.4 allows none from the cycle in which the flag takes effect. Neither says whether the allowance falls at ARVALID or at the handshake. The harness logs each AR at its handshake, so ``thermal_critical_mid_gemm`` fails a design that obeys AXI whenever ARREADY is held longer than the two-cycle margin of its check.
     - High
     - The interface specification, section 14.3, now says that an AR is issued in the first cycle in which ARVALID is asserted for it, that the gate and the allowance apply to that cycle, and that an AR once presented stays valid until ARREADY whatever the flags do. Section 14.4 repeats this for the critical flag. The harness logs each AR at the cycle in which its ARVALID rose.
     - ``thermal_throttle_backpressure`` (AR backpressure, allowance checked on the rise cycles) and the assertions ``a_ar_in_allowance`` of ``gn_dma_rd_port`` and ``a_no_ar_raised_when_closed`` of ``gn_pu``. ``thermal_critical_mid_gemm_backpressure`` (an AR held across the flag)
   * - 2
     - Command C1 on PU 0 gets a read SLVERR, and C2, later in ring order on PU 1, is cancelled with 64 reads outstanding. While C2's item drains, PU 1's critical flag takes effect. Section 14.4 fails the running item with code 0x08 unless it has already failed, and a cancelled item has not, so C2 would retire FAILED and push a second error record. Section 10 retires C2 ABORTED with code 0 and pushes one record. With CTRL.ENG_RESET in place of the SLVERR, the text does not say whether the failure pushes an error record and sets ERR_HALT, which the engine reset then clears, or is dropped with the cancelled command.
     - High
     - Section 14.4 now says that an item cancelled by an abort or an engine reset never fails for temperature, also when the cancel and the flag arrive in one cycle, that the flag only closes its gate, and that no error record is pushed for it. The ordering table of section 7.3 has a row for the same cycle.
     - ``thermal_critical_during_abort`` (a known failure, the ABORTED record names the critical PU) and ``thermal_critical_engine_reset``
   * - 3
     - PU 1 reads 600 once and its sensor then stops asserting ``valid``. The critical flag holds until ``rst_ni``, because flags change only on readings, a threshold write alone changes no flag and the engine reset keeps the flags. Every item that reaches PU 1 fails and halts the ring, and the recovery of section 14.4, which waits until THERM_STATE_CRIT shows no critical PU, never ends. CRIT.RELEASE of 0 gives the same latch with a working sensor. A sensor that stops while cool leaves its PU unthrottled for good, and only THERM_CODE shows it.
     - Medium
     - Section 14.2 now applies the hysteresis rule to the held code in every cycle, so a threshold write acts without a reading, and a SET of 1024 or more clears the flag. Section 14.4 gives that write as the way to release a PU whose sensor has stopped, and section 14.1 says that a silent sensor is not detected.
     - ``thermal_sensor_silent`` (test-top) and the model check ``check_timeline``
   * - 4
     - PU 0 is throttled with steady readings of 530. Software writes THERM_THROTTLE with SET 2047 and RELEASE 520 to turn throttling off, which section 14.2 offers by saying that a SET of 1024 or more disables the level. By the rule ``flag = (c >= SET) or (flag and c >= RELEASE)`` the flag stays 1 while the readings stay at 520 or above, so the level can no longer be entered but is not left.
     - Medium
     - Section 14.2 now holds a flag at 0 while its SET is 1024 or more, so the write leaves the level at once.
     - ``thermal_disable_while_set`` (test-top) and the model check ``check_timeline``
   * - 5
     - A reading in cycle ``t`` changes the throttle flag of PU 1. Section 14.1 says that APB reads of THERM_STATE_THROT, THERM_CODE and IRQ_STATUS return it from ``t + 3``, and section 14.2 sets IRQ_STATUS.THERMAL in ``t + 3``. In the Microarchitecture (section 9.1) the flags and the change bit are registered in the tile at the end of ``t + 2``, so IRQ_STATUS, a flop in ``gn_irq``, holds the bit at ``t + 4`` at the earliest. ``gn_regs`` samples read data in the setup phase, so a read whose access phase is ``t + 3`` returns the state of ``t + 2``. The path from the tiles to the registers also crosses the die, and ``gn_perf`` registers the PU events from the tiles for that reason, which moves counters ``130 + 4p`` by one more cycle. The text does not say which APB phase a read in cycle ``t`` refers to.
     - Medium
     - Section 14.1 now has a table of latencies. The flags, the gate and the failure follow a reading from ``t + 3``, the state registers and THERM_CODE from reads with setup phase ``t + 4``, IRQ_STATUS.THERMAL and the flag counters from setup phase ``t + 5``. Section 5.2 says that a counter read at setup phase ``s`` holds the PU events up to ``s - 2``.
     - ``thermal_visibility_latency`` is not written. ``thermal_levels`` and ``thermal_counters`` check the values away from the edges
   * - 6
     - Software writes THERM_DUTY from 8 to 4 with its access phase in cycle ``a`` while PU 0 is throttled, and cycle ``a + 1`` has phase 5. Section 14.3 and the ordering table make ``a + 1`` closed. The Microarchitecture (section 9.1) registers the gate one cycle ahead from the next phase and the next flags, so the gate of ``a + 1`` was computed in ``a`` with the old duty and is open, unless PWDATA reaches the gate flop of every tile in the same cycle. The threshold registers also reach the compare stage of all 16 tiles with no register stage, so a wire across the die and an 11-bit compare must fit in one 2.6 ns cycle.
     - Medium
     - Section 14.2 now says that a threshold write with access phase ``a`` acts on the held code from ``a + 4`` and that a reading in ``t`` meets the writes up to ``t - 1``, and section 14.3 that a duty write acts on the gate from ``a + 3``. The Microarchitecture (section 9.1) stages the thresholds and the duty once in each tile, and the ordering table of section 7.3 agrees.
     - Model check ``check_timeline`` and ``thermal_duty_write_timing``, which places the duty write to within a window only
   * - 7
     - The last B response of PU 1's GEMM item arrives in cycle ``f``, the item sends its done event in ``f + 1``, and PU 1's critical flag takes effect in ``f + 1``. Section 14.4 fails a running item, and an item runs until its finish event, but the text does not say whether the cycle of that event is included, so the record can be OK or FAILED. A flag that takes effect after the item's last step and last AR, while only its writes remain, also fails a command whose result is completely written, although nothing that remains is gated.
     - Medium
     - Section 14.4 now exposes an item from the cycle it leaves its queue to the cycle in which its epilogue has handed over its last result, by which every step and AR have issued, and a flag that takes effect later fails nothing.
     - ``thermal_critical_at_finish`` (the flag after the last W beat and before the last AR)
   * - 8
     - A GEMM runs on PUs 0 to 3. PU 3's critical flag takes effect in the cycle in which PU 2 reports a read SLVERR, or in which the command's watchdog expires, and PU 0 goes critical 50 cycles later while its item still runs. Section 14.4 orders only errors of the same item, section 10 takes the first error and the lowest PU that reported it, and the rule of section 9 that fixes the code, the PU and the address together at retire applies to collectives only. ERR_CODE, the record's PU (0, 2 or 3) and ERR_ADDR are therefore open. Neighbouring PUs heat together, so such ties are likely.
     - Medium
     - Section 14.4 now says that the code, the address and the record's PU are those of the error that reaches the command processor first, with same-cycle ties to the lowest PU, that ERR_PU_MASK shows every PU that reported one, and that the order of reports from different PUs is not specified. The collective rule was not taken for every command, because it would change the command processor's retire path.
     - ``thermal_critical_with_slverr`` (a known failure, the error record names the lowest PU)
   * - 9
     - WATCHDOG is 40,000 and THERM_DUTY is 1. Four GEMMs on PU 1, each with a throttled bound near 20,000 cycles, are dispatched together into its four-deep queue. The text counts the watchdog from dispatch (WATCHDOG in section 5.1) and gives a GEMM no later start, so the third and the fourth time out while they wait behind the others, although each runs within its own throttled bound. Section 14.3 asks only that WATCHDOG allow for the throttled bounds, which is not enough.
     - Medium
     - Section 14.3 now says that the watchdog runs from dispatch while a command waits in a PU queue and that WATCHDOG must cover the throttled bounds of every command that can be queued ahead of it on one of its PUs.
     - None, a rule for software
   * - 10
     - A driver built on the register header computes write bandwidth from counter ``4 + 4p``. When the governor is built, the same index changes from 64 bytes per W beat to strobed bytes while VERSION stays 0x00010000, so one driver cannot tell which meaning a part has, and the figure for a strobed workload drops without notice. The thermal registers and the new counters are also found only through PSLVERR.
     - Medium
     - VERSION is now 0x00010100 (section 5.1), and section 5.2 says that counter ``4 + 4p`` counts strobed bytes, and the thermal registers and counters 120 and up exist, from that version on.
     - The VERSION check of every test-top setup and of ``test-ctl``, and ``thermal_counters`` for the byte counts
   * - 11
     - Software reads the low word of counter 130, an interrupt handler then reads both words of counter 2, and software reads the high word of counter 130. ``gn_perf`` has one high-word latch for every counter, so the last read returns the high word of counter 2. Two APB masters interleave in the same way. Section 5.2 says only that the low word latches the high word.
     - Medium
     - Section 5.2 now says that one latch serves every counter, that a high-word read returns the word latched by the last low-word read of any counter, and that software must read the two words of a counter with nothing between them.
     - ``perf_interleaved_reads`` is not written, because no counter passes 2^32 in a simulation of this length and every high word reads 0
   * - 12
     - A design whose counters ``128 + 4p`` and ``129 + 4p`` never count passes ``thermal_counters``, because the relations of section 5.2 (steps and stalls never exceed busy cycles) hold at zero, and so does a design that swaps the two causes. The counters are specified, but no test can fail on them.
     - Medium
     - No text change. The directed cases are tests.
     - ``perf_stall_weight`` and ``perf_stall_result``
   * - 13
     - Every GEMM of the thermal tests has M of 8 or less, so it runs in the 8x128 shape, where the read allowance at DUTY ``N`` supplies the weights of exactly ``N`` steps per window. A design that never gates the array passes all of them. In the 32x32 shape a step takes 32 weight bytes, the allowance feeds ``4 N`` steps per window, and the step gate is the only limit, which no test exercises.
     - Medium
     - Section 14.3 now says that in the 32x32 shape the step gate alone sets the rate. ``gn_pu`` asserts that no step issues while ``open_o`` is low.
     - ``thermal_throttle_m32`` (test-top) and the assertion ``a_step_in_open_cycle`` of ``gn_pu``
   * - 14
     - The requirements give the work distributor the job of skipping throttled PUs. Section 14.5 makes every work item of this release pinned, so the distributor never moves work, and the known-issues list files this among the points not yet specified rather than among the features not built. Throttling PU 1 during an OS-S GEMM over PUs 0 and 1 only slows it, and no test can show a skip.
     - Medium
     - Section 14.5 and the build status of the Microarchitecture now list throttle-aware placement as not built, and Known Issues lists it among the features not built.
     - None, not built
   * - 15
     - Software writes 0x28 to THERM_DUTY. Section 14.3 says that a write above 16 stores 16, and 0x28 is 40, but section 5.1 says that bits outside [4:0] ignore writes, which leaves 8. ``thermal_registers`` expects 8.
     - Low
     - Section 14.3 now says that bits [4:0] of the written value are clamped and the other bits ignored, so 0x28 stores 8.
     - ``thermal_registers`` (test-top)
   * - 16
     - The sensor's first reading after power-up is 1023, or its code alternates between 545 and 515 on successive readings. Both are taken at face value. The first fails the running item at once, and the second toggles the throttle flag and sets IRQ_STATUS.THERMAL on every reading. The text does not say that the governor has no filter.
     - Low
     - Section 14.1 now says that every reading counts, that the governor has no filter and that the sensor must deliver settled codes.
     - ``thermal_levels`` (test-top) for the hysteresis band. A glitch test is not needed for a rule with no filter
   * - 17
     - Section 14.3 promises the same window phase on every PU, and the Microarchitecture (section 9.1) gets it from the synchronized ``rst_ni`` leaving reset in the same cycle in all 16 tiles. A reset that crosses the die at 2.6 ns is likely to need a stage per tile, which breaks the promise, and no rule of the text needs the phases to agree.
     - Low
     - Section 14.3 no longer promises equal phases. The phase after ``rst_ni`` is not specified and the phases of different PUs need not agree.
     - None needed, the allowance checks hold for any phase
   * - 18
     - PU 2 is critical when its REDUCE member item leaves the queue. Section 14.4 fails the item at once with no read or write, while section 9 requires a failed member to send poisoned flits to the last flit before its item finishes. Failing at once can be read as a finish event at once, which would retire the collective before its routers have ended.
     - Low
     - Section 14.4 now says that a member item that leaves the queue while the flag is 1 fails at once, runs its streams in poison mode and finishes as every failed member does.
     - ``thermal_critical_reduce_member``, a known failure until the collective unit takes the critical flag
   * - 19
     - A non-member PU holds a forward-only item of a REDUCE for the whole collective. By section 5.2 it is busy in every one of those cycles, with no step and no stall, and counter ``131 + 4p`` counts the item as done, so the busy and item counts of non-members rise with collectives that they do not compute.
     - Low
     - Section 5.2 now says that a forward-only item is busy while held, counts no step and no stall, and counts as done when it finishes with status done.
     - ``thermal_counters_collective``
   * - 20
     - PU 0 is throttled at DUTY 1 with an allowance of 4 and issues a four-beat burst in an open cycle. The text gives the rise and the fall of the allowance separately, so it ends the cycle at 0 or at 1 depending on their order, which moves every later AR of the port by one window. The allowance after an engine reset that meets a set throttle flag is not given either.
     - Low
     - Section 14.3 now gives the allowance as ``a' = min(4, a + open - beats)`` after a throttled cycle, 4 after either reset and after every unthrottled cycle, with ``beats <= a`` required for an AR.
     - The assertions ``a_ar_in_allowance`` and ``a_allowance_range`` of ``gn_dma_rd_port``, and the windowed beat checks of every throttled test. ``thermal_allowance_exact`` is not written
   * - 21
     - The architecture plan lists corrected ECC errors among the per-PU counters, but section 5.2 adds none and keeps one 32-bit saturating ECC_CORRECTED for all buffers, so a PU with a weak macro cannot be located.
     - Low
     - Section 5.2 now says that ECC_CORRECTED stays one count for the block and that no per-PU count is kept. Known Issues lists it.
     - None, not built

7 Attention review
==================

The ATTENTION command, its KV cache layouts, its bound and the VECTOR field
that writes KV cache entries were reviewed before any of their RTL. The
review read the requirements, the architecture plan and its review, the
changed sections of the interface specification (sections 5.2, 6.5, 7.3, 9,
9.1, 10, 12.3, 12.4, 13 and 14) and of the Microarchitecture (sections 7.1 to
7.6), and the attention parts of the reference model. It ran one probe of
its own against the model, outside the repository, for findings 3 and 4,
and worked every other case by hand.

Several points held. The target budget adds up to 9,072 cycles (9,040 with
BF16 output), no block of the target waits for P, the buffer capacities of
both kinds of group are within 64 KB, the MQA replay fits the weight FIFO,
every sum is exact within the 52-bit accumulator and the state stays
finite. The edge cases of section 9.1.4 follow from the definition, the read
ranges are whole bursts, and the KV write followed by ATTENTION is ordered
on one PU. The review also asked that the test plan add an error on a K
burst, an abort during the MQA replay and an engine reset during the output
writes, which section 5.3 of the test plan now lists.

The findings are listed in the table. A test named as not written waits for
the ATTENTION RTL and is listed in Known Issues.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - The target body, block 0. PV(0) starts when the pass has written the first P word of every head, and the text relies on the pass staying ahead at twice the PV rate. The pass reads its scores through a round-robin port, which is guaranteed one grant in 10 cycles, so PV can reach token 32 before the second P word is written and read stale P. Score and PV result slots are reused on the same rate argument.
     - High
     - Microarchitecture 7.6 now holds every slot reuse by a flag: per-head P word counts gate each PV step, score and PV result slots gate QK and PV issue, and P slots gate the pass. Each hold counts as a result stall, and the rates are used only for the bound. Section 9.1.3 says that the result never depends on timing.
     - ``attention_interlocks`` (not yet written, ATTENTION is not built)
   * - 2
     - Two tokens with a scaled score difference of ln 0.53 give ``y`` = 0.6667 against 0.6536, 3.3 BF16 ulps, so ATTENTION misses the vector accuracy target that the requirements set for the vector path, and the specification had declared the target not to apply.
     - High
     - Not fixed. The conflict with the 9,400-cycle target is recorded in Known Issues as a missed requirement for the customer to settle. ``make test-py`` reports the ulp distribution of the model (32.0 % within 1 ulp, 45.6 % within 2).
     - ``make test-py`` (``check_attn.py``), measured and reported
   * - 3
     - One head at 32,768 tokens in which every token but the first has ``e`` = 0.9 x 2^-18 relative to the first. Every P rounds to zero, so the model gives 0 where float64 gives 0.1011, and the stated bound of 6 % of the largest ``|V|`` did not hold.
     - Medium
     - Section 9.1.3 now takes each block's P against the block's own maximum and scales a block below the running maximum once by ``beta``, with one fused multiply-add per element as before. The bound is ``1/15 + B x 2^-18`` of the range of V. The case now gives 0.1004 against 0.1011.
     - ``make test-model`` (low blocks against float64) and ``make test-py`` (both SCALE values, bit-exact and against float64)
   * - 4
     - The same head gives different bits in a command of 8 heads (blocks of 256) and of 9 heads (blocks of 64), which departs from the invariant that results do not depend on the partition.
     - Medium
     - Not fixed, because one block size does not fit the buffers with the GQA schedule. Section 9.1.3 states that HEADS decides the result, and Known Issues lists the departure for the customer.
     - ``attention_head_groups`` (not yet written)
   * - 5
     - Whether Q stays in the PE stationary registers across the OS PV tiles was not stated. A reload before each QK tile would cost about 480 cycles and miss the target.
     - Medium
     - Microarchitecture 7.6 says that Q is loaded once per command and that the PV tiles do not use the stationary registers.
     - ``perf_attention`` (not yet written)
   * - 6
     - MQA, 32 heads, 4,096 tokens. A PV slice of 97 cycles drains 8 KB while the combine reads 8 KB and the next pass up to 12 KB, 296 bytes per cycle against 256, and the attention clients were not in the client table.
     - Medium
     - Microarchitecture 7.6 now lists the attention clients and ports (both drains on priority ports) and the per-slice budget of 20 KB on average against 24.8 KB. The interlocks of finding 1 keep the result safe when a slice falls behind, and Known Issues lists the stall that the bound does not charge.
     - ``attention_interlocks`` and ``attention_mqa_contexts`` (not yet written)
   * - 7
     - The target body at THERM_DUTY 8 needs at least 16,384 cycles, and ATTENTION had no throttled bound. The exposure window of section 14.4 ended at an epilogue that ATTENTION does not have.
     - Medium
     - Section 12.3 gives ATTENTION ``thr(Tq)`` and ``thr(Tsteps)``, and section 14.4 ends the exposure at the pass that converts the output.
     - ``attention_throttled`` (not yet written)
   * - 8
     - HEADS 32 with K_ADDR 0x10100 is legal, but no legal VECTOR column entry can write its K panels, because the entry must start in row 0 of a 4,096-byte panel.
     - Medium
     - Section 6.5 now requires K_ADDR of an MQA group to be a multiple of 4,096, and section 9.1.7 says that a column entry is always 64 beats.
     - ``make test-model`` and ``make test-py`` (illegal K_ADDR, column entry placement)
   * - 9
     - A column entry that fails on its tenth beat leaves its whole 4 KB panel unspecified by the wording of section 10, which would corrupt 31 other tokens of the cache.
     - Medium
     - Section 10 now completes started bursts with their own strobes and defines the Y block of a KV entry as its 128 bytes.
     - ``attention_after_kv_write`` (not yet written)
   * - 10
     - The VECTOR model rejected every command with Y_LAYOUT set, so the KV entry write had no expected values.
     - Medium
     - Already fixed before the review ended. The model decodes Y_LAYOUT, checks its rules and places the entries.
     - ``make test-model`` (entries beside pre-filled neighbours and 7 illegal forms)
   * - 11
     - The cap of 64 heads was explained by the activation buffer, but 80 heads fit it.
     - Medium
     - The cap is now 80 heads (three head groups), the limit that the activation buffer sets. A larger group split over two commands reads its cache twice, which Known Issues lists.
     - ``make test-model`` and ``make test-py`` (80 heads legal, 81 illegal)
   * - 12
     - 64 heads with Q_STRIDE 512 load all Q rows through one port, 128 cycles against ``Tq`` = 64.
     - Low
     - ``Tq`` is now the larger of the beat counts of the two ports.
     - ``make test-model`` and ``make test-py`` (Q rows on one port). ``attention_q_one_port`` not yet written
   * - 13
     - Y_LAYOUT 2 with Y_STRIDE 0 is legal and writes four pieces over the same 32 bytes.
     - Low
     - Section 6.5 makes Y_STRIDE 0 illegal with Y_LAYOUT 2.
     - ``make test-model``
   * - 14
     - The step and stall counters were not defined for ATTENTION tiles, their padding steps and the waits for P and the drain.
     - Low
     - Section 5.2 now counts the steps of each tile kind, padding included, and counts waits for P and for the drain as result stalls.
     - Counter checks in the attention tests (not yet written)
   * - 15
     - The buffer table said two score blocks of 32 KB for MQA, which is one block of 64 heads, and moved the running output away from the accumulator buffer without saying so.
     - Low
     - The table now names two slots of one block and head group and says why the running output is in the activation buffer.
     - None, text only
   * - 16
     - Cycles jump from about 65,536 at 8 heads to 329,728 at 9 heads for 32,768 tokens, which the text did not say.
     - Low
     - Known Issues states it. The bound gives both.
     - ``make test-model`` and ``make test-py`` (bounds of both kinds)
   * - 17
     - The write engine's handling of column and pieces entries was not described.
     - Low
     - Microarchitecture 7.6 now describes the one-beat bursts and their strobes.
     - Write engine unit test of both layouts (not yet written)

8 K-tile and chunked-load review
================================

The specification of input-stationary GEMM across several K tiles and of
chunked activation loads was reviewed before any of their RTL. The review
read the requirements, the architecture plan and its review, the changed text
of the interface specification (sections 5.2, 6.3, 6.5 to 6.8, 7.3, 8, 10,
11, 12 and 12.3, 14.3 to 14.5) and of the Microarchitecture (sections 7.1 to
7.4.1), and the chunk helpers, limits, step count and bound terms of the
reference model. Nothing was simulated, and every figure was worked by hand
from the formulas.

Several points held. The exactness argument of section 8.2 holds (at most
862,017,116,176,384 units, below 2^50, at K = 16384, and the 52-bit register
would first wrap after 42,800 FP8 products), and so do the chunk widths and
counts, the hand-worked bounds of the model check, the per-bank rate of IS
accumulation and the throttled bounds. The three chunk rules of section 8.9
were worked with segment ``c`` unlimited while chunk ``c + 1`` sits behind a
blocked weight beat, with IS stationary loads waiting for chunk ``c + 1``
during the last pass of chunk ``c``, and with chunk 1 issued at once. In
each case the array keeps consuming and the item makes progress.

The cases that the text could not carry are listed in the table, numbered
on from the earlier reviews. The fix column gives what the specification now
says. The tests are planned in the Test Plan (section 5.4 and the
unit cases there) and are not written, because no RTL exists. The
reference-model checks of ``make test-model`` cover the figures they name.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 22
     - M = 32, K = 4096, N = 4096 as OS-S over 16 PUs gives Ns = 256, eight output tiles in 32x32 and a chunked load. The limit of four tiles per chunked item made it UNSUPPORTED, and the suggested remedy of more PUs does not exist once every PU is used.
     - High
     - Chunked items take their output tiles in groups of four, with groups outside chunks. X is read once per group, which section 8.7 now states as the one exception to fetch once (the requirements bind weight and KV bytes), and the weights, scales and residual are still read once. ``Tres`` counts X once per group and ``Twait`` each chunk load (sections 8.9 and 12). The limit is gone.
     - ``chunked_os_s_m32`` and ``chunked_groups`` (test-top, not written). test-model checks the groups, the X reads and the bounds of 36,842 and 86,003 cycles
   * - 23
     - With K > C the automatic rule chose IS, which is never faster than OS and is about four times slower in 32x32. M = 32, K = 256, N = 4096 has a bound of 131,976 cycles in IS against 33,672 in OS, and M = 8, K = 136 pays a full pass for a K tile of eight columns.
     - Medium
     - The rule of section 8.6 gives OS first whenever K > 4D, where IS needs K tiles in every shape. It stays independent of M, so one stored tensor still serves every batch size. Automatic IS with K > C remains only for K from C + 1 to 4D at M above D/4, with its cost stated. The row applies once the feature is built, because such a shard completes UNSUPPORTED today. This takes up case 10 of the architecture review.
     - ``dataflow_rule_k_over_4d`` (test-top, not written). test-model checks the rule and the two bounds
   * - 24
     - Accumulation reads through priority ports would each count a corrected lane and queue a scrub, up to 32 per bank in one drain against a queue of four, so ``a_scrub_room`` fails and ECC_CORRECTED cannot be predicted.
     - Medium
     - An accumulation read counts the corrected lanes it reads and queues no scrub, because the sum replaces every lane of the word. A double-bit error fails the item with code 0x05. The scrub-queue argument is restated (Microarchitecture, sections 7.2 and 7.4.1).
     - test-mem cases with single-bit errors in every row of one bank, planned
   * - 25
     - The Microarchitecture began each IS pass with a swap step. If it took an issue cycle, DATAFLOW 2 with M = 4, K = 16384, N = 512 (512 passes in 8x128 at the full weight rate) would run 512 cycles past its bound.
     - Medium
     - The swap rides on the first step of the pass and takes no cycle of its own (interface specification, section 8.8, and Microarchitecture, section 7.4.1), as the array of this release already takes it.
     - ``is_swap_cost`` (test-top, not written)
   * - 26
     - A spacing cycle with the weights also missing fitted both the weight-stall rule and the spacing rule, and section 8.8 stepped the padded width while section 5.2 and the model counted Ns steps (M = 32, K = 100, N = 203).
     - Medium
     - Section 5.2 counts a cycle within the spacing as neither stall whatever the FIFO holds, and sections 5.2 and 8.8 say that padding rows and columns are streamed but never stepped.
     - ``is_k_tiles_spaced`` (test-top, not written). test-model checks 4 x 203 steps
   * - 27
     - ``Tlast`` assumed that the epilogue reads at 256 bytes per cycle beside an accumulating drain that holds every bank for 2D cycles. M = 8, K = 8193, Ns = 512 needs at least 128 cycles per last-chunk tile against 105.
     - Low
     - ``Tlast`` gains the term ``2D + Tread`` for the drain followed by the epilogue reads at 128 bytes per cycle (section 12).
     - ``chunk_last_one_column`` (test-top, not written). test-model checks the bound of that case at Ns = 128
   * - 28
     - The OS weight run of the last chunk was given as ``Kc x D`` bytes, 32 bytes for K = 8193, not a whole burst.
     - Low
     - The run of the last chunk ends at row ``Kp - 1`` (Microarchitecture, section 7.4.1).
     - ``chunk_last_one_column`` checks ``Pn x Kp x D / 64`` weight beats (not written)
   * - 29
     - Section 8.9 said that chunk reads in flight land after a stop, and section 10 that outstanding reads are discarded.
     - Low
     - Section 8.9 now uses the discard wording of section 10.
     - ``chunked_errors`` (test-top, not written)
   * - 30
     - At ``S_K = 1`` the collector read the old words one block ahead, four cycles, against a read latency of three cycles after a grant that can slip by one behind a scrub, while IS results cannot stall.
     - Low
     - The collector reads two blocks ahead into a buffer of two words per port (Microarchitecture, section 7.4.1).
     - test-mem case with a scrub queued in every bank at every block boundary, planned
   * - 31
     - Chunked IS is reachable only with DATAFLOW 2, because a chunked item has K > 2048 and the rule gives OS.
     - Low
     - Kept, because a tensor that software stores for IS with DATAFLOW 2 must run at every batch size, one whose activations exceed the buffer included. Section 8.9 says that only DATAFLOW 2 reaches it.
     - ``chunked_is_m32_k16384`` (test-top, not written). test-model checks its result at K = 16384 and its bound

9 Partition and MoE review
==========================

The specification of the IS-S, OS-ST and IS-ST policies, the POLICY 0
selection table and the MOE command was reviewed before any of their RTL by
working concrete cases through it. The review read the requirements, the
architecture plan and the first review, the changed text of the interface
specification (sections 6.3, 6.5, 7.3, 8, 9, 9.6, 10, 12 and 14.5) and of
the Microarchitecture (sections 5.5, 5.6, 7.2, 7.4.2, 8.2 to 8.6 and 8.10),
and the specification changes of the activation all-gather and of the long
GEMMs on their branches. It ran the model's planner and bound on a few
shapes. Nothing was simulated, and the cycle figures of the cases are
hand-worked.

Several points held. The uneven split and its table, the exactness argument
of section 8.10 (every partial below 2^50 in a 64-bit lane, the epilogue run
once per element), the grid test, the link directions of OS-ST and IS-ST on
grids with holes, the home and replica rule, the rank-order FP32 sum at
DST_PU and the cases of TOPK_K 1, 2 and 8 were found sound.

The cases that the text could not carry are listed in the table. The fix
column gives what the specification now says and where. The covering checks
of ``make test-model`` run on the reference model, and every top-level test
named below is not written, because the partitioned policies and MOE have no
RTL. Known Issues lists them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - GEMM INT8, M = 8, K = 11008, N = 4096, 16 PUs, POLICY 0. Row 4 of the selection table picks IS-S, each shard of 688 x 4096 gets IS from the rule of section 8.6 with K above C, and the command completes UNSUPPORTED. With a BF16 residual ROOT needs 81,920 bytes of scales and residual against 32,768. N of 4100 on 13 or 16 PUs and the 12.4 example with an FP32 residual fail the same way, while OS-ST runs them.
     - High
     - Sections 8.11 and 8.12 now run every member of IS-S, OS-ST and IS-ST as OS under DATAFLOW 0. ROOT and the mesh roots load their scales and residual per tile while the previous tile is reduced, so no root limit is left.
     - ``gn_partition_check``: the four cases run on the policy that POLICY 0 gives. Top-level run of the 11008 x 4096 case with a residual on POLICY 0, not written
   * - 2
     - MOE, E = 8, k = 2, DST_PU 0. An engine reset, the watchdog or a critical flag on DST_PU arrives in mid-combine. Nothing said that a cancelled DST_PU keeps granting segments, so the sources' streams never end and the engine reset hangs. The grant and the merge of own and forwarded segments also fit no router role, and the grant is a request and response on the links that the link model does not contain.
     - High
     - Section 9.6.5 now drops the grant. The distributor gives every router a fixed schedule of own and forwarded segments at the commit, every router runs it to its end whatever the state of its PU, and a source in poison mode sends its segments poisoned without reads. The Microarchitecture (section 8.10) describes the merge role and says that the link model must be extended with it before RTL.
     - Engine reset, watchdog expiry and a critical flag on DST_PU and on a source in mid-combine, each followed by a clean REDUCE, not written. Link model with the merge role, not written
   * - 3
     - IS-S, M = 8, K = 16384, N = 896, FP32 residual. In the reduction ROOT reads its partials (128 B per cycle), 16 scales (64 B) and 16 residual elements (64 B) per cycle, the whole 256 B per cycle of the accumulator buffer, and no buffer port was given for the router, so ``Fr`` was not shown.
     - High
     - ROOT keeps the scales of a tile in a register read once per tile, and the router reads partials through a priority port (Microarchitecture, section 7.4.2). Section 12.4 charges ``Br``, the buffer time of ROOT for partials written and read and the residual, inside ``Fr``.
     - ``gn_partition_check`` computes ``Br`` for every IS-S case. Top-level run of the case against section 12.4, not written
   * - 4
     - MOE INT8, M = 8, H = 4608, F = 1024. The token rows fill 36,864 bytes, and ``h`` written to the second half of the activation buffer overwrites token row 7 while later tiles still read it.
     - High
     - Section 9.6.4 and the Microarchitecture (section 7.4.2) now place ``h`` from ``Ah = roundup(M x roundup(H, 64), 256)``, and the limit is ``Ah + M x roundup(F, 64) <= 65536``.
     - ``gn_partition_check`` applies the limit. Top-level MOE with these sizes against the model, not written
   * - 5
     - MOE on two PUs, E = 32, k = 1, M = 16, with 8 experts on each PU. Dispatch in ascending expert index stalls on PU 0's full queue, so PU 1 starts about 4 ``Texp`` late and ends near 12 ``Texp`` against a bound of 8. The 32 cycles of 12.5 also did not cover a 256-entry table push or 64 dispatches.
     - High
     - Section 9.6.4 now dispatches one item per cycle to any PU with room, in ascending index per PU, and the Microarchitecture (section 5.6) gives the per-PU pending masks. Section 12.5 charges ``M x k`` push cycles and ``Ep`` dispatch cycles.
     - Top-level run of the case against section 12.5, not written. The model computes the bound but does not simulate the queues
   * - 6
     - MOE on two PUs, E = 64, k = 8, M = 32. An SLVERR in the first expert item arrives while dispatch still runs. The text did not say whether the rest is dispatched and the combine committed, so ERR_PU_MASK was open, and the MOE watchdog was defined twice.
     - Medium
     - Section 9.6.7 now says that after a clean gating item every expert item is dispatched and the combine committed, gives ERR_PU_MASK (the failing PU and DST_PU), and gives one watchdog rule for the three phases and what its expiry cancels in each.
     - ``gn_partition_check`` checks the error outcome of an expert item. Top-level SLVERR during dispatch and watchdog expiry in each phase, not written
   * - 7
     - MOE with GATE_PU 2 and SLVERR on the B of the last T row. The table push ends about 60 cycles before the B arrives, so experts are already dispatched when the gating fails.
     - Medium
     - Section 9.6.2 now starts the expert phase only after the gating item has finished, B responses included. ``Tgate`` already holds ``Lb``.
     - Top-level B error on the last T row with no expert read, not written
   * - 8
     - IS-S, M = 4, K = 512, N = 8192, PU 7 at half duty. ROOT starts 256 cycles late for its scales, and the members are coupled through four result slots during the whole item, so PU 7 stalls about 100 cycles that no term charged.
     - Medium
     - Section 12.4 adds ``Tcpl``, the largest difference of member start times plus one reduction latency. The term is argued, not proved, and Known Issues says so.
     - Top-level run of the case with the throttle against section 12.4, not written
   * - 9
     - Four IS-S GEMMs on PU_MASK 0x000F, 0x00F0, 0x0F00 and 0xF000, or an IS-ST GEMM on 0x0033 followed by a GEMM on PU 8. Each partitioned GEMM holds every PU and link, so nothing runs side by side.
     - Medium
     - Not changed, because a collective that occupies every router is the rule that keeps link transfers in ring order. Section 8.13 and Known Issues now state the cost.
     - Performance run of the four-quad case, not written
   * - 10
     - The change did not agree with the long-GEMM and all-gather specifications: a slot read after its first IS pass, activation limits without chunks, row 2 naming X_GATHER that exists only with the all-gather, collective rows that name IS-S, OS-ST and IS-ST but not the OS-S GEMM with X_GATHER, and both other changes numbered 8.8.
     - Medium
     - A slot is now read only after the last pass or chunk of its tile (section 8.11), members use the activation limit of section 8.6 as the build defines it, chunks included, and the expert layout no longer cites IS with K above C. Row 2 and the numbering are left to the merge of the three changes, which must also add the OS-S GEMM with X_GATHER to the collective rows of sections 7.3 and 8.13.
     - ``gn_partition_check`` after the merge, for the chunked and gathered cases
   * - 11
     - MOE with E = 64 on 16 PUs and H = 2048, F = 3072. Each PU needed the range up to ``W_ADDR + 63 x E_STRIDE + Se``, about 1.2 GB, to hold 4 blocks, and wider experts would make the command illegal.
     - Low
     - Section 9.6.3 now stores expert ``e`` at home slot ``floor(e / P)`` and at replica slot ``Q + floor(e / P)``, and the legality rule of section 6.5 uses ``Q`` or ``2Q`` slots.
     - ``gn_partition_check`` lays out the experts by these slots and checks Y on homes and replicas
   * - 12
     - An expert item needs up to 32 tokens with rank and gate weight, about 1.2 kbit, and no work item field carried them.
     - Low
     - Section 9.6.4 lists the fields of an item, and the Microarchitecture (section 5.6) holds them in a four-entry item table per PU read at the start of the item.
     - Top-level MOE runs, not written
   * - 13
     - IS-S with a BF16 residual and BF16 output, Y_ADDR equal to R_ADDR on ROOT. The overlap was unspecified, although the residual could be read first.
     - Low
     - Section 8.11 and the ordering table of section 7.3 now allow Y exactly on the residual, because every residual element of a tile is read before any Y byte of that tile.
     - Top-level in-place residual on IS-S, not written
   * - 14
     - X_STRIDE rules of 8.11 and 8.12 were not legality rules, a broadcast sink reserved space before its item existed, a stalled member and the MOE combine items had no counter rule, and the table did not say that POLICY 0 can move Y between 16 PUs and ROOT when N changes from 4096 to 4100.
     - Low
     - Section 6.5 now makes X_STRIDE below the longest K part illegal for the partitioned policies. The Microarchitecture (section 8.10) reserves sink space when the item starts and states the stalled line. Sections 8.13 and 9.6.7 give the counter rules, and section 8.5 gives the example of the moved Y.
     - ``gn_partition_check`` legality of the stride. Counter check of a stalled member, not written

10 VECTOR slot review
=====================

The VECTOR unit of the PU places its two source slots in rows 0 to 127 and
128 to 255 of every accumulator buffer bank and reads X through port 10 and
X2 through port 11, where the Microarchitecture (section 7.2) placed slot
``s`` in banks ``4s`` to ``4s + 3`` and read it through port 10 only. The
change was made in the RTL because the DMA lands each burst across all
eight banks, and it was reviewed only afterwards, against the requirements,
the Microarchitecture (sections 7.1, 7.2 and 7.5), the interface
specification (sections 3.4, 9.2 and 12.2) and the RTL of the VECTOR unit and
the buffer. The review ran no RTL. Its cycle figures come from a sketch of
the arbiter written outside the repository, and finding 3 from the address
arithmetic of the pass.

The review found no starvation, no deadlock between the landing of one unit
and the reads of the one before it, no dependence of the results on timing
and no change to fetch-once. None of the findings below is fixed in this
release, and none has a covering test. Known Issues lists them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Case and fault
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - ADD, FP32 in, second source and out, ROWS = 32, COLS = 2048, strides 8192, with a read latency below 64 cycles, so that the landing of unit ``u + 1`` on ports 8 and 9 overlaps the lane reads of unit ``u`` on ports 10 and 11. Both ask for all eight banks, so lane reads wait, while section 12.2 charges no wait. The sketch gives up to 199 cycles per unit against 192 charged.
     - High
     - Not fixed. Either slots by bank halves with a VECTOR landing map in the DMA, or a proven per-group wait in section 12.2, specified and reviewed first.
     - The case in test-pu at latencies 0 to 100 against ``vector_bound``, not written
   * - 2
     - The same ADD with one corrected single-bit error in a slot row. The scrub shifts the alignment of landing and lane reads, and the sketch gives up to 71 cycles for one error against the two cycles that sections 7.2 and 12.2 allow.
     - Medium
     - Not fixed, as for finding 1.
     - The case with an injected error swept over bank and unit, not written
   * - 3
     - ADD or MUL with sources of different widths (FP32 with BF16, FP8 or INT8). X2 lies at the slot base plus 16,512 bytes and walks the banks at another rate than X, so 32 of 128 groups (16 of 128 for BF16 with FP8 or INT8) read both sources from one bank and take two cycles.
     - Medium
     - Not fixed. Reading the narrower source from the bank pair opposite X, or charging the extra cycles in section 12.2.
     - test-pu runs of mixed widths against the bound, not written
   * - 4
     - Section 7.2 still describes the planned slots while section 7.5 describes the built ones, the 7.2 measurement of the slot pattern comes from a test of the planned pattern, section 12.2 gives a wrong reason for its load term (each source uses both read ports by address bit 8), and section 3.4 gives no number for how long RREADY may stay low while landing writes wait.
     - Medium
     - Not fixed. One reviewed slot text in section 7.2, the load-term reason corrected and a number in section 3.4.
     - ``vector_slots`` of test-mem rewritten for the built pattern, not written
   * - 5
     - The change reached the RTL without a review, and the known-issues row said that the operators meet their bounds, which was shown only at read latencies 150 and 200 without ECC errors.
     - Low
     - Known Issues now limits the claim to those latencies and lists findings 1 to 4.
     - None
   * - 6
     - Both slots span all eight banks, so no bank is left for array drains if the vector core later runs beside the array (the attention step of section 7.6).
     - Low
     - Not fixed. Items exclude each other in this release, which an assertion in ``gn_pu`` checks. The attention step needs its own placement.
     - None, the case does not arise in this release

11 Activation all-gather review
===============================

The specification of the OS-S GEMM with X_GATHER was reviewed before its RTL
by a reviewer who had no part in it. The review read the requirements, the
architecture plan and its review, the changed text of the interface
specification (sections 6, 7, 8, 9 and 12 to 14) and of the Microarchitecture
(sections 2, 7 and 8 and 10), the reference model of the change and, to check
claims about the existing design, parts of ``gn_pu``, ``gn_cmd_coll``,
``gn_pu_coll_slot``, ``gn_bankbuf`` and ``gn_cmd_fetch``. Nothing was run, and
every cycle figure was worked by hand from section 12.

Several points held: no credit deadlock, because sinks write reserved slots
and the own slice loads ahead of held weight bursts; queue order and commit
numbers; cancelled members keeping their flit counts; the arithmetic of the
slot order; the removal of every UNSUPPORTED cause for D = 32 and D = 8 by the
K rule; the unchanged ``Tag`` under throttling; and the projection bound of
8,932 cycles for BF16 output without a residual.

The findings and their fixes are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - An OS-S GEMM writes Y, and a GEMM with X_GATHER reads it as X. Slices were numbered by chain rank at ``X_ADDR + c x Ks``, while the OS-S shards are numbered by PU index at offset 0 of Y_ADDR, so one X_ADDR cannot serve two PUs and on ``GnCfgFull`` the data sits in the wrong PU.
     - High
     - Slice ``i`` belongs to the ``i``-th PU in ascending index order, the owner of shard ``i``, and every member holds it at the same local address ``X_ADDR + m x X_STRIDE + k`` with X_STRIDE down to ``Ks`` (section 8.14). The slots still fill in chain order, and the weight rows follow them (finding 2).
     - ``gather_chain`` (test-top, test-top-full), an OS-S GEMM whose Y is the X of a gathering GEMM, and the subset masks of ``gather_shapes``
   * - 2
     - A rotated weight tensor run without X_GATHER, or laid out with ranks taken from PU index, gives a wrong Y with status OK, and one tensor no longer serves every case.
     - Medium
     - The gathered OS layout stays a property of the stored tensor, as the dataflow already is, so the weight stream keeps one descriptor and the DMA is unchanged. Section 8.4 lists it as its own layout (OS-G), and section 8.14 says that it depends on PU_MASK and the chain table and that a plain OS tensor cannot be used with X_GATHER. The per-slice weight descriptors proposed instead would keep the plain layout, but the sequencer issues all its descriptors before the array starts, so a list of ``P`` descriptors per tile needs a descriptor issuer that runs alongside the array, which this change does not build.
     - The reference model check compares the gathered result with the replicated OS-S result on the same weights laid out both ways (test-model)
   * - 3
     - A weight SLVERR or a critical flag of one member poisons its sends for the rest of the gather, and the poison spreads around the ring, so ERR_PU_MASK is 0xFFFF early and one PU late, which a testbench cannot predict.
     - Medium
     - A member poisons a flit only when its data is bad: its own slice did not land, a received flit was poisoned, a slot word had an uncorrectable error, or the item was cancelled. Any other error stops only the GEMM part. Section 8.14 gives ERR_PU_MASK for each case.
     - ``gather_slverr_slice`` (every member reports), ``gather_weight_err`` (one PU reports, early and late) (test-top, test-top-full)
   * - 4
     - ``coll_active_o`` also selects the write engine's pieces and the vector core, and marks a collective member as reached for the watchdog. Raising it for the gather takes the epilogue from the sequencer, and not raising it leaves the watchdog unstarted.
     - Medium
     - The Microarchitecture (section 8.6) names a separate select, ``gather_busy``, for the router's local ports and port 3, while the write and vector muxes follow the collective unit's own busy flag. ``coll_active_o`` is the OR of both, so the watchdog starts.
     - Every gathering test checks Y, which covers the epilogue path. ``gather_watchdog`` is not written
   * - 5
     - M = 1, K = 1024 over 16 PUs: the DMA fills slot 0 beat by beat, and the source reads whole words, so banks never written by the item raise an uncorrectable ECC error or count corrections after power-up.
     - Medium
     - The source names only the banks of the flits it sends, and the buffer checks ECC and queues scrubs only in named banks (Microarchitecture, section 8.6).
     - ``gather_shapes`` with M = 1 and M = 3 from random initial buffer contents, checking ECC_CORRECTED through the scoreboard's register check (test-top, test-top-full)
   * - 6
     - ``Tres`` charged the own slice at 128 bytes per cycle, but with a 256-byte slice row and a stride that is a multiple of 512 every row sits on one read port.
     - Medium
     - ``Tres`` of a gathering GEMM is the beat count of the busier read port (section 12). The model computes it from the addresses.
     - The model check of the projection bound, and every gathering test against that bound
   * - 7
     - The target row left OUT_FMT and RESIDUAL_EN open, and with an FP32 residual the bound of the same projection is above 9,000.
     - Medium
     - Section 13 states the whole body (INT8, BF16 output, no residual, DATAFLOW 1, the alignments and X_STRIDE 320). Section 12 gives the bounds with an FP32 residual (8,996) and with FP32 output and residual (9,028), and Known Issues lists the second as above the target.
     - ``perf`` (make perf), 8,704 cycles
   * - 8
     - K = 11008 over 16, 8 or 3 PUs, or DATAFLOW 0, halts the ring as ILLEGAL, while the same body without X_GATHER runs or completes UNSUPPORTED.
     - Medium
     - Those bodies complete UNSUPPORTED before the commit, touching no link, and DATAFLOW 0 is accepted when ``2K >= 3 Ns``. Only POLICY and a single PU stay illegal. Uneven slices are not built.
     - ``gather_legality`` (test-top, test-top-full) and the model check
   * - 9
     - Port 3 of the activation buffer now shares the buffer with the feed, but its class and wait bound were not stated.
     - Low
     - Section 7.2 of the Microarchitecture lists port 3 as a round-robin port and gives the bound of 7 cycles for four round-robin ports.
     - The assertion ``a_round_robin_wait`` of ``gn_bankbuf`` in every gathering test. No ``make test-mem`` case with port 3 was written
   * - 10
     - While a slot is partly written, a step whose first chunk is present could count as a weight stall or as nothing.
     - Low
     - Section 5.2 counts the activations of a step as present only once their whole slot is.
     - Not covered by a counter check
   * - 11
     - The error precedence of section 14.4 (first report wins) conflicts with section 9 (lowest PU) for a gathering GEMM.
     - Low
     - Section 14.4 now applies its rule to commands that are not collectives and names the gathering GEMM as a collective.
     - Not covered, ``gather_two_critical`` is not written
   * - 12
     - The specification accepts X_GATHER while the RTL rejects it, VERSION does not change, and design review rows claim the fix.
     - Low
     - The rows of the earlier reviews name the gathering tests. VERSION is not changed, because other work on the same branch point changes it and the integrator sets it once. Known Issues says what is not built or not measured.
     - ``registers`` (VERSION)
   * - 13
     - Wording: the fetch-once rule for subsets, the pass-on granularity, the timing of the rank and address, and whether the link model covers the gather.
     - Low
     - Section 8.7 now says that every member receives each other member's slice once. Section 8.8 gives four flits as the pass-on granularity. The decode pipeline computes ``Ks`` and the limits, and no per-PU address is needed since every slice sits at X_ADDR. The Microarchitecture (section 8.8) says why the link model covers the gather and what it leaves out.
     - None

12 Special-function review
==========================

The fixed-point definitions of EXP, RECIP and RSQRT (interface
specification, section 9.2.4) were reviewed by a reviewer who had no part in
them, from the requirements and the commit that changed the specification,
the reference model, the table generator and the NumPy check, before the
units were rebuilt. The review checked every segment at every fraction
against the stated ranges, recomputed the coefficient tables with exact and
150-digit arithmetic, compared the model with its own integer reading of the
text on all 2^32 inputs of each function, measured each function against a
long-double reference on all 2^32 inputs, ran SIGMOID, SILU and GELU over
752 million inputs, and synthesized the multipliers and a table read before
placement. None of these found a fault. The worst errors are 2.06 FP32 ulp
for EXP, 0.92 for RECIP and 1.47 for RSQRT, and the review put a unit at
about 10,000 to 11,000 cells with one EXP per lane per cycle in six or seven
stages. The findings are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - The commit that changed the definitions regenerated the table package without the tables of the old units, so the RTL did not build at that commit.
     - Medium
     - The rebuilt units landed in the same merge as the definitions, so no landed tree has the old units with the new tables.
     - make lint and test-vec-sfu on the merged tree
   * - 2
     - The table of special values said that EXP results below 2^-126 are rounded once by ``ldexp``, but the definition rounds twice, by ``fix`` and then by ``ldexp``. The readings differ on 44,952 EXP and 6,027,544 RECIP inputs, for example EXP(0xC2AEAC54) gives 0x007FFEE6 by the definition and 0x007FFEE7 by one rounding, and RECIP(0x7E800563) gives 0x007FFA9E against 0x007FFA9D.
     - Low
     - The table of section 9.2.6 now says that EXP and RECIP results below 2^-126 are rounded twice. The three inputs of the finding are special values of the unit test.
     - test-vec-sfu
   * - 3
     - ``T`` named both the bit count of the fraction in the format table and the integer of EXP's step 2.
     - Low
     - The bit count is now ``L``.
     - None
   * - 4
     - The generated constant ``E_LOG2E`` was an unsized decimal literal above 2^31, which slang truncates with a warning.
     - Low
     - The generator writes it as a sized 32-bit literal.
     - make lint
   * - 5
     - The Microarchitecture, the known issues, the test plan and the unit test still described the old FP32 steps, and the new tie and subnormal cases of the definition were not named as test classes.
     - Low
     - The texts were updated with the rebuilt units. The subnormal double roundings are special values of the unit test, and the ties of ``fix`` are reached by its random segment-edge inputs but not counted.
     - test-vec-sfu

13 Error rule and version review
================================

The error and retire rules of the command processor, the reference model and
sections 5, 7, 10 and 14.4 of the interface specification were read
together, and each finding below was first shown by a failing case in
``make test-ctl`` or in the ``GnCfgDual`` top-level testbench before it was
fixed. The failing runs were made with the RTL and model before the fix and
the tests after it.

The findings and their fixes are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - PU 0 of an OS-S GEMM fails with a read SLVERR while the HBM model holds PU 1's read ports. The watchdog stopped counting for the failed command, so PU 1's item ran its whole GEMM once the hold ended (record 9,711 cycles after the doorbell with a 5,000-cycle hold), and a hold that never ends would keep the block busy until ``rst_ni``.
     - High
     - The watchdog keeps counting for a failed command, and its expiry cancels the command's unfinished items through the late-failure path that collectives already used, without a second record (section 10).
     - ``watchdog_after_error`` (test-top, test-ctl)
   * - 2
     - One GEMM fails on PU 1 (DECERR on its first X read) and later on PU 0 (SLVERR on a weight burst). The record took the code and address of the first report (0x02, PU 1's address) but named PU 0, and the model took all three from PU 0.
     - Medium
     - One rule for every command in section 10: the lowest PU with an error other than link poison, else the watchdog, else the lowest PU with link poison gives ERR_CODE, ERR_ADDR and the record's PU, whatever the order of the reports. The command processor uses the collective merge for every command, and the model takes the lowest failing PU, the critical flag included.
     - ``error_codes_two_pus`` (test-top, test-ctl), ``thermal_critical_with_slverr`` (test-top)
   * - 3
     - The watchdog fails a command whose item on PU 0 hangs while PU 1's item had already failed. The record kept code 0x07 and PU 0xFF although a PU error was reported before the retire, unlike a collective, and section 10 did not say that the expiry stops the command's own items.
     - Medium
     - Section 10 states that the expiry cancels the command's own unfinished items and that a PU error reported before the retire gives the fields. The record of a watchdog failure waits for the items like any other.
     - ``watchdog_own_items`` (test-ctl)
   * - 4
     - A read SLVERR on PU 0's GEMM aborts the later GEMM on PU 1, whose item fails for a critical flag and reports after the abort. The ABORTED record had ERR_PU_MASK 0x0002.
     - Medium
     - Reports that reach a cancelled command are dropped, and every ABORTED record has ERR_CODE, ERR_PU_MASK and ERR_ADDR of 0 (sections 10 and 14.4). The unit test now also compares these fields of ABORTED records, which it skipped before.
     - ``thermal_critical_during_abort`` (test-top), ``fault_in_aborted`` (test-ctl)
   * - 5
     - A later command fails before an earlier one. Section 10 step 4 read as if the later command should turn ABORTED when the earlier one fails, while its error record may already be in the log.
     - Low
     - The status is fixed by the order in which the command processor takes the reports. The later command keeps FAILED and its own record, and the log holds the records in the order of the failures, as the design did. The model takes such a command from a list that the test fills.
     - ``errors_later_first`` (test-top), ``earlier_fault_second`` and ``watchdog_and_fault`` (test-ctl). This rule matched the design, so these passed before as well
   * - 6
     - A weight SLVERR on one of the first four bursts of PU 1's weight stream in a gathering GEMM gave ERR_PU_MASK 0x0003 for the first three (the slice went out poisoned and PU 0 wrote nothing) and 0x0002 for the fourth.
     - Medium
     - ERR_PU_MASK of a gathering GEMM lists the members with errors of their own, and members with link poison only when no member has another error (section 8.14). The distributor reports which PUs sent link poison, and the retire stage removes them. Making the slice clean instead would need the DMA to keep landing the own slice after a weight error.
     - ``gather_weight_err_early`` (test-top), ``gather_slverr_slice`` and ``gather_weight_err`` (test-top)
   * - 7
     - VERSION still read 0x00010100 although GEMM X_GATHER and ROOT and the bodies of ATTENTION, VECTOR (Y_LAYOUT) and MOE were added, so a driver could not tell whether the block accepts them.
     - Medium
     - Section 5.3 gives a table of versions and the rule that every command-format change steps VERSION. VERSION is 0x00010200, and ``gn_regs.h`` names each step and the Y_LAYOUT field.
     - ``registers`` (test-ctl), every top-level test (the bench setup reads VERSION), ``test-swhdr``

14 Array timing and tile overlap
================================

The findings on the array's timing before placement and on OS tiles with few
steps are listed in the table. They were found after the array's RTL was
written.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - The stationary shift enable of ``gn_array`` drives all 1,024 PEs from one flop and fails 2.6 ns by 12,620 ps before placement, and ``step_ctl_i`` reaches ``step_ready_o`` through four cells (-157 ps), a path from an input port to an output port.
     - High
     - The shift enable, the stationary row and the new load enable are registered once per grid row. The step port takes a one-entry skid, so ``step_ready_o`` and ``stat_ready_o`` come from flops, and the array registers the next-cycle thermal gate itself. A stationary load lands a cycle after accept, inside the 2D cycles that a swap already keeps from the next load, so the sequencer and the cycle model need no change.
     - ``make synth-array``: +927 ps worst in the array logic, +1,117 ps at the PE pins and no failing endpoint. OpenSTA on the same netlist finds no path from an input port to an output port. ``switch_pairs``, ``is_resume`` and ``random_mix`` (test-array) time every step from the skid
   * - 2
     - M = 32, K = 8 over ten 32x32 tiles (``int8_m32_k8_many_tiles``, test-pu) takes 1,486 cycles against a bound of 1,331, and ``random_short_k`` (test-top) 1,368 against 1,308, because the array held a tile's last step until the previous drain had finished (about 108 cycles a tile).
     - High
     - Each PE has a capture register beside its drain register. The capture registers move into the drain registers in the cycle in which the last PE captures, once the previous drain has left, and the array takes the next tile's last step one cycle before that move, so OS tiles can follow each other every ``R + D - 1`` cycles. The cycle model of the interface specification (section 12) charges an OS tile at least ``R + D`` cycles. The drain still holds every accumulator bank for D cycles per tile.
     - ``short_k_overlap`` (test-array) and ``random_gemm_bounds`` (test-pu). The rest of the excess is the accumulator buffer, which section 16 (row 4) charges in the cycle model
   * - 3
     - The drain fix left stale values in the upper drain rows and relied, unchecked, on every OS tile capturing into every PE, so a PE left out of a capture would drain an earlier tile's sum.
     - Medium
     - Every drain register is loaded from its capture register before a drain, so no stale value is drained. The assumption that every PE has captured since the last load is a concurrent assertion in ``gn_pe``.
     - The assertion in every test that runs the array, among them ``random_gemm_bounds`` (test-pu) with M below the shape's rows and a short last N tile (for example M = 28, N = 389 and M = 13, N = 375) and ``fp8_m5_stream_x_fp8_out_resid`` (test-pu)

15 Port paths and scrub queue
=============================

The paths below were found by ``make synth`` and the scrub queue case by
reading ``gn_bankbuf``. The findings are listed in the table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - A priority port that reads rows of one bank with corrected lanes queues a scrub per read, and no queued scrub takes the bank while the priority port holds it, so the fifth read drops its scrub and ``a_scrub_room`` fails. The release's priority ports only write, but the accumulation reads of the Microarchitecture (section 7.4.1) would reach the case.
     - Medium
     - A priority read counts its corrected lanes and queues no scrub. Only round-robin reads queue scrubs, and they wait behind a queued scrub, so a bank holds at most three (Microarchitecture, section 7.2), which the assertion ``a_scrub_bound`` checks.
     - ``scrub_queue_limit`` (test-mem) fills the queue of bank 0 to three behind a priority port and checks that priority reads queue none. ``a_scrub_bound`` and ``a_scrub_room`` run in every buffer test
   * - 2
     - ``src_ready_o`` of the router was combinational from ``src_valid_i`` and ``sink_ready_i`` through 22 cells and failed the half-cycle port budget by 745 ps.
     - Medium
     - Each local source enters through a two-flit skid buffer, and ``src_ready_o`` follows its count and the configuration (Microarchitecture, section 8.2). A flit that finds the buffer empty reaches its streams in the same cycle, so the hop bound keeps its margin.
     - ``make synth-link``, and every case of test-link, which checks in each cycle that ``src_ready_o`` does not follow the local inputs
   * - 3
     - The collective unit passed the router's sink flits to the converter lanes, the DMA flits to the router and the buffer's ready to ``link_sink_ready_o`` without a register, and failed by 210 ps on 2,110 endpoints.
     - Medium
     - Two-entry queues on the DMA flits and the sink flits, whose ready outputs follow their counts and the item state (Microarchitecture, section 8.6).
     - ``make synth-coll`` and the collective cases of test-pu
   * - 4
     - No rule forbade a path from an input port to an output port of a unit, so such paths were found only when a unit was timed alone.
     - Low
     - Microarchitecture section 4 states the rule, and ``make synth`` fails a build in which it finds such a path, at the build's ports or at the ports of a unit of the PU tile or the shared control.
     - ``make synth``. The paths it still finds are listed in Known Issues

16 Selection table, watchdog and GEMM bounds
============================================

A code review of the command processor, the cycle model and their tests
found the cases below. Each was worked through the specification and then
run on the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - Row 7 of the POLICY 0 selection table (OS-ST for a grid with ``N >= nc`` and ``K >= nr``) could never apply. A grid command that meets it and fails row 5 has ``(N >= K) != (nc >= nr)``, and then ``K >= nc`` and ``N >= nr`` hold as well, so row 6 always took it.
     - Low
     - IS-ST keeps the shapes of the old row 7, which puts the longer of N and K over the longer side of the grid, as for every other grid shape. The bound of section 12.5 is lower for IS-ST on most of them. Row 6 now states the opposite orientation of row 5, and the old row 7 is removed, so the table has seven rows and the old row 8 is row 7. The selected policy of every command is unchanged.
     - ``policy_table`` (test-ctl) reaches every row and tells OS-ST from IS-ST by X_STRIDE on grids of 1x2, 2x1 and 4x1, ``policy_table_dual`` (test-top) does the same for rows 5 and 6. ``gn_partition_check`` (test-model) checks on all 209 grids that a shape which fits either mesh policy fits the one that rows 5 and 6 give
   * - 2
     - PU 0 fails a GEMM on PUs 0 and 1 while PU 1 hangs, and the host writes CTRL.CLEAR_ERROR before the watchdog expires. The commands fetched after the clear were dispatched, and the late expiry set STATUS.ERR_HALT again and aborted them, although their failed predecessor had already been reported and cleared.
     - Medium
     - A command fetched after the clear is not dispatched while a failed command still has an unfinished work item (interface specification, section 10). A late expiry then cancels only the items of the failed command, pushes no record and neither halts nor aborts. Completion records are not delayed, because commands retire in order.
     - ``watchdog_after_clear`` (test-ctl), which failed with the three later commands ABORTED and the halt set again before the fix
   * - 3
     - A REDUCE over every PU whose member has its AR held fails by the watchdog. The specification left ERR_PU_MASK open on the members, so the test accepted any of them.
     - Low
     - The expiry cancels every member in one cycle and a cancelled member reports no link poison, so ERR_PU_MASK holds only the PUs whose items met an error before the cancel, and 0 for an expiry alone (section 9). The hung member is not named. The model now gives the mask exactly.
     - ``collective_watchdog`` (test-top, test-top-full) checks ERR_PU_MASK 0, ``coll_watchdog`` (test-ctl) a mask of the PU that met link poison before the expiry
   * - 4
     - Short-K GEMMs of many tiles missed their bounds: ``random_short_k`` (test-top) 1,364 cycles against 1,308, ``int8_m32_k8_many_tiles`` (test-pu) 1,341 against 1,331 and M = 28, K = 14, N = 389 FP8 in ``random_gemm_bounds`` (test-pu) 1,520 against 1,515. Cycle traces of the sequencer, from a build of the PU testbench with a bound-in monitor that is not kept, showed that the first four tiles run at ``R + D - 1`` cycles while the result slots fill, and every later tile takes the result writes of the next tile plus the epilogue reads of its own, 96 to 99 cycles at M = 32, 16 and 8 with K = 8 in OS, 97 in IS at K = 14 and up to 130 with an FP32 residual, against a charge of 65. A drain beat holds every bank at priority, so the 16-lane epilogue cannot read while it lasts. M = 32, K = 8, N = 2048 in OS (``os_short_k_steady_32x32``, test-pu) took 6,533 cycles against the bound of 4,895 that the model then gave. The last case runs IS by the dataflow rule, not OS.
     - Medium
     - Structural, so charged in the cycle model: the specification (section 12), the reference model and the PU testbench's own bound charge a tile ``Twr + Tlane``, the result writes and then the lane, scale and residual reads. Bounds only grow, and only where K is short. The projection target (8,932 cycles) and the reduce target (958 and 1,414) keep their bounds, which ``make test-model`` checks. The chunked OS terms, which the RTL does not build, were not revised.
     - ``os_short_k_steady_32x32``, ``os_short_k_steady_8x128``, ``os_short_k_steady_resid``, ``is_short_k_steady_32x32``, ``is_short_k_steady_16x64``, ``int8_m32_k8_many_tiles``, ``random_gemm_bounds`` and, in make regress, ``random_gemm_bounds_500`` (test-pu), ``random_short_k`` (test-top)
   * - 5
     - ``vector_softmax_backpressure_seed179`` (test-pu) stopped after its first item, with no handshake at the PU's ports for 3,888 cycles. The second item is SOFTMAX on 17 rows of 2,005 INT8 logits, whose first unit holds 16 rows of 126 groups. Both units had landed by cycle 3,783, and the row engine then ran the maximum pass at 127 cycles per row and the sum pass at 126 to 138, so the ports saw no handshake for 4,289 cycles until its first write. The PU met the specification. The testbench's quiet limit covered the latencies and the array of a GEMM only, while section 12.2 allows a row operator's unit ``Tu`` cycles of compute (10,208 for this unit), in which only the last pass writes.
     - Low
     - Testbench only. A case with a row operator adds the bound of its largest unit run alone to the quiet limit. The RTL is unchanged.
     - ``vector_softmax_backpressure_seed179`` (test-pu) passes with all 12 items in 33,976 cycles against a bound of 49,777, and is no longer a known failure
   * - 6
     - CI ran 30 of the 263 mutant rows, each in a copy of its own at about 150 CPU seconds per PU row, and the CI run took 13,146 CPU seconds against 9,000, so the whole table could not join it. A survivor ran its whole target, up to 640 CPU seconds of ``test-pu``.
     - High
     - Every row names the case that kills it, and CI runs every row that is not waived or proved in one schema copy by that case, confirmed by the same case without a selection, with the whole target as the fallback. A listed survivor runs its whole target in ``make regress`` only. The top-level CI list keeps one case per feature and configuration, and the elaboration reads the PU tile, the PE and the vector lane once each.
     - ``.ci/run`` on a fresh clone, measured on two cores and on six (test plan, section 2.1)
   * - 7
     - Section 9.2.7 of the interface specification read every X byte once, while the ``Tld`` term of section 12.2 charged a beat shared by two ROTARY units to both, and the design read it twice.
     - Low
     - Section 9.2.7 now states that such a beat is read by each unit, because X is an activation and the fetch-once rule binds weight and KV bytes.
     - ``vector_rotary_d48_4`` and the other ROTARY cases of test-pu, which expect the shared beat twice
   * - 8
     - ROTARY and KV cache entries miss their bounds: the table row waits for a second read latency after the position, heads below 32 elements issue one head per block, and a column entry leaves the output stage one byte per piece (``vector_rotary_d24_6``, ``_d6_7``, ``_d16_8``, ``_d2_9`` and ``vector_rotary_entries``, test-pu).
     - Medium
     - Not fixed in this release. The cases stay in the suite as known failures with their figures.
     - ``make test-pu-known``
   * - 9
     - The row engine, the rotary datapath, the output stage, the response unit and the activation unit were never synthesized, and ``gn_pu_coll`` missed 2.6 ns by 148 ps.
     - Medium
     - The output stage takes a two-entry input queue and a piece register, the row length reaches the special-function unit from a register, the position product is split into two 16-bit halves, the activation unit's exponential queue is sized to its wait, and the collective unit queues its own BROADCAST copy. The row engine's own logic, its tree, the rotary datapath, the activation unit and ``gn_pu_vec`` still fail timing or were not run, and the banked buffers keep their path from ``req_valid_i`` to ``req_ready_o``.
     - ``make synth-vec_out`` (+917 ps), ``make synth-vec_rsp`` (+872 ps), ``make synth-coll`` (+0.9 ps), ``make synth-vec_row_top`` (-739 ps) and ``make synth-bankbuf`` (-1,006 ps). The rest is listed in Known Issues
   * - 10
     - ``dv/known_failures.txt`` said that Y_LAYOUT 1 and 2, the POLICY 0 table and the MOE legality rules were not built, after they were.
     - Low
     - The comments of the list name the present reasons, and ``errors_two_commands_backpressure``, whose failure lay in the test, runs a GEMM with longer rows after its base sequence.
     - ``errors_two_commands_backpressure`` (test-top, harness seeds 1, 7 and 11)

17 Wide activation review
=========================

The activations of SILU, GELU and MUL were redefined in a wide form
(interface specification, sections 9.2.4 and 9.2.5), because MUL with ACT 1
or 2 lost a product with a large X2 whenever the activation fell below the
FP32 range. The changed text was given, with the requirements, to a reviewer
who had no part in it. The reviewer worked the cases below in exact rational
arithmetic with the project's own tables, and found the exponent range, the
clamp of EXPW at -256, the special cases, the ``1 (+) e`` step and the
unchanged issue cycles sound.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - MUL with ACT 1, ``x = -100``, ``x2 = 2^-11``, INT8 output, OUT_SCALE 2^127. ``y`` rounds to -2^-149, so the scored value ``y (x) OUT_SCALE`` is -2.384e-7 against -3.0905e-7, 37.9 BF16 ulp. ACT 0 and DEQUANT take the same path (51 ulp at ``x = 2^-75``, ``x2 = 1.4 x 2^-74``). The fault is older than the change.
     - Medium
     - Not fixed. The target is not rewritten, and the miss is listed in Known Issues as a missed requirement for these inputs.
     - None. The figures come from the review's exact arithmetic
   * - 2
     - SILU at ``x`` = 0xC2CA469B. The wide product rounds ``x x SIGMOIDW(x)`` = -860.50001 x 2^-149 to the tie -860.5 x 2^-149, and FP32 then gives -860 x 2^-149 where one rounding gives -861 x 2^-149. The edge-case table said that the activations round into the subnormal range once.
     - Low
     - The edge-case row now states the two roundings with this example. The definition itself was already exact.
     - ``make test-vec-accuracy`` checks the model's SILU, GELU and MUL to the bit against an independent reading of the definitions, the stated value at 0xC2CA469B among them
   * - 3
     - The float64 reference of GELU in the tanh form cancels for negative ``x``, giving -0 at ``x = -13``, so a reference computed literally would score the defect case as correct.
     - Low
     - Section 9.2.8 names the logistic form ``x sigma(t)`` with ``sigma(t) = exp(t) / (1 + exp(t))`` for negative ``t``.
     - ``make test-vec-accuracy``


18 Wide result review
=====================

RMSNORM rounded ``x_i (x) g`` to FP32 before ``P[i]``, and the FP8 E4M3 and
INT8 conversions of vector results rounded ``y`` to FP32 before OUT_SCALE, so
a value in the FP32 subnormal range kept a few bits and a large later factor
magnified the error. The results of the vector operators were redefined as
wide values rounded once at the output, with OUT_SCALE inside that rounding
(interface specification, sections 9.2.2, 9.2.4 and 9.2.5), and the
architecture moves operand exponents to zero ahead of the epilogue lanes
(section 7.5). The changed text was given, with the requirements, to a
reviewer who had no part in it. The reviewer worked the cases below with
300-bit arithmetic that rounds exactly to FP32 with subnormals kept, and
found the X-scale range, the saturation of the offset, the clamp case of the
activation, the RMSNORM fix, REQUANT, TOPK and the fully masked SOFTMAX rows
sound.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - MUL with ACT 1, ``x = -256.5``, ``x2`` = 0x7F7FFFFF, FP8 or INT8 output, OUT_SCALE 0x7F7FFFFF. EXPW clamped at -256 gives ``q`` = -0 against -1.19e-32 (247.5 BF16 ulp). SiLU misses down to about ``x = -274.6`` and GELU down to about ``z = -271.7``, because OUT_SCALE now lies inside the one rounding.
     - High
     - The lower clamp of EXPW moves to ``x <= -288``. ``T`` stays below 2^32 and ``n`` at least -416, which the 10-bit wide exponent holds.
     - ``make test-vec-accuracy`` (MUL with ACT 1 and 2 near the clamp to FP8 and INT8 at the FP32 maximum of OUT_SCALE, which fail with the clamp at -256, worst 255.4 ulp) and ``make test-vec-sfu`` (the -288 edges and arguments down to -300)
   * - 2
     - ROTARY with FP8 or INT8 output keeps FP32 products. ``a`` = 0x00000001, ``c_j`` = 0x3EFF0000, ``b`` = +0, OUT_SCALE 0x7F7FFFFF gives +0 against 2.375e-7 (255 ulp).
     - High
     - Not fixed by that change. Section 19 makes ``dp`` a wide result.
     - See section 19
   * - 3
     - ADD of ``x = x2`` = 0x7F7FFFFF with FP8 or INT8 output and OUT_SCALE 0.5 gives +inf where the scaled sum is exactly 0x7F7FFFFF. ROTARY overflows in the same way (``a = b`` = 0x7F61B1E6, ``c = s`` = 0x3F3504F3).
     - High
     - ADD is a wide result, the exact sum rounded to 24 significant bits. Its terms are moved by the larger exponent ahead of the lanes. ROTARY is listed with item 2.
     - ``make test-vec-accuracy`` (ADD sums beyond the FP32 range at three OUT_SCALE values) and ``vector_add_beyond_fp32`` (test-top)
   * - 4
     - The plan of moved exponents cannot form LAYERNORM's ``y_w``, because ``B[i]`` times a power of two is often not an FP32 value (``P[i]`` = 2^-149 and ``B[i]`` = 1 overflow the moved addend).
     - Medium
     - LAYERNORM is not built. The architecture now states that its fused multiply-add will need an addend with an exponent of its own.
     - None, LAYERNORM is not built
   * - 5
     - The test plan scored FP8 and INT8 outputs of the accuracy check on an FP32 run, which is the old value.
     - Medium
     - The accuracy check forms ``q`` from the wide result (test plan, section 7).
     - ``make test-vec-accuracy``
   * - 6
     - Stale text: the SOFTMAX and SOFTMAX_BLOCK passes of the architecture, ``d_i (x) g`` in the RSQRT sizing paragraph, the LAYERNORM row of Known Issues, ``y_i`` in the NaN rule of SOFTMAX_BLOCK, and section 9.2.3 not citing 9.2.2.
     - Low
     - Each was changed to the new definitions.
     - None, text only
   * - 7
     - Wording: the product ``y_w x OUT_SCALE`` did not say how zeros, infinities and NaN behave, the X-scale range holds for a finite nonzero ``g`` only, and no offset reaches the upper end of its range.
     - Low
     - Stated in sections 9.2.2 of the interface specification and 7.5 of the architecture.
     - None, text only
   * - 8
     - Older than the change: the edge-case table gave ``B[0]`` for LAYERNORM with one valid element, which is +0 for ``B[0]`` = -0 with a nonnegative ``P[0]``, and ±0 at every finite element for an overflowing sum of squares, which is NaN where ``P[i]`` is infinite.
     - Low
     - The table rows were corrected.
     - None, text only

19 Wide rotary review
=====================

ROTARY kept FP32 products, so a result beyond the FP32 range overflowed
before a small OUT_SCALE could bring it back, and a product on the FP32
subnormal grid lost its bits before a large OUT_SCALE magnified it. ``dp`` of
section 9.2.5 of the interface specification was redefined as the exact
value of the two products rounded once to 24 significant bits, a wide result
rounded again only at the output, and the architecture replaces the rotary
multiplier and fused multiply-adds by one exact two-product unit per lane
(section 7.5.1). The changed text was given, with the requirements, to a
reviewer who had no part in it. The reviewer worked the cases below with
exact rational arithmetic and found the range of ``dp`` (2^-298 to below
2^257, so the offset never saturates), the output-scale multiplier with the
moved result at OUT_SCALE from 0x00000001 to 0x7F7FFFFF, every combination
of zeros, infinities and NaN, ties at 24 bits broken by far smaller terms,
the two worked cases of section 9.2.6 and the latency sound.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - The window argument holds only for normalized products. With ``a`` = 0x00000001, ``c_j`` = 1.0, ``b`` = 0x1A7FFFFF and ``s_j`` = 0x1A000001 the exact result is -(2^23 - 1) x 2^-196, but a unit that orders unnormalized products by their exponent sums sends the larger one to the sticky bit and gives -3 x 2^-175. 4,364 of 59,865 random cases missed that way, none with normalized products.
     - Medium
     - The architecture states that both products are normalized by a leading-zero count before the alignment.
     - ``make test-vec-dot2`` (subnormal operands and products against an exact sum)
   * - 2
     - The text placed the rounding point above the window and left out the carry bit of the sum.
     - Low
     - The window is a 52-bit sum, and bits leave it only for exponent differences of 3 or more, where the kept result ends at bit 23 of the larger product or above.
     - None, text only
   * - 3
     - Older than the change and shared by every wide result: a result rounded to 24 bits can land exactly on a tie at an overflow threshold that the exact value lies below. ``a`` = 0x5D118E00, ``b`` = 0x49118E00, ``c_j = s_j`` = 1.0 and OUT_SCALE 0x61E12000 give ``q`` = +inf against a float64 result of 3.4028235677942418e38 (the codes 0x7E and 127 are those of the reference). ``a`` = 0x7F7F8000, ``b = s_j`` = 0x53800000 and ``c_j`` = 1.0 give FP32 0x7F7F8000, which BF16 rounds to +inf although the exact result is below the BF16 threshold.
     - Medium
     - Fixed by the output rounding of section 20, which takes a tie to the side of the exact value and saturates a finite result. The range of section 9.2.8 is not narrowed.
     - None. The figures come from the review's arithmetic
   * - 4
     - Stale text: the test plan's two-ulp claim for rotary, the known-issues row of FP32 products, the reference model's ``dp`` and its comment, and the cycle-model row of four operations per element.
     - Medium
     - Each was changed to the new definition.
     - ``make test-model`` and ``make test-vec-accuracy``
   * - 5
     - The architecture did not say where ROTARY moves its result, and a stage more would cost the short heads a cycle.
     - Low
     - The unit's last stage hands the moved result and its offset, so ROTARY adds no cycle ahead of the lanes.
     - The ROTARY bound cases of ``make test-pu``
   * - 6
     - The worked case of section 9.2.6 gave 2.5e38, which is not an FP32 value.
     - Low
     - The row gives the bits, 0x7F3C1440.
     - None, text only
   * - 7
     - The largest offset is 256, not 257.
     - Low
     - Corrected in section 7.5 of the architecture.
     - None, text only

20 Output rounding review
=========================

A wide result whose exact value lay just below an overflow threshold could
round onto the threshold at 24 bits and then to infinity at the output. The
output rounding of wide results was redefined so that every 24-bit rounding
that forms a wide value records the side of its exact value ``v``, the FP32
and BF16 outputs are ``v`` rounded once, and ``q`` takes a tie to the side
of ``v x OUT_SCALE`` and saturates at the largest finite FP32 value
(interface specification, sections 9.2.2, 9.2.4 and 9.2.6). The review
worked the cases below in exact rational arithmetic, took the values of
SIGMOIDW and RSQRT from the reference model's own functions, and compared
the float64 references computed as section 9.2.8 gives them. It found the
following sound: one rounding of ``v`` from ``y_w`` and
its side for FP32 normal, subnormal and overflowing results and for BF16
taken straight from ``y_w``, including both BF16 thresholds and the worked
cases of section 9.2.6. It also found the one-ulp bound between
``q`` and the rounding of ``v x OUT_SCALE`` sound, and the saturation of
``q`` is honest. With a legal OUT_SCALE (finite and nonzero), no in-range
float64 result times OUT_SCALE is infinite for finite inputs, because the
largest in-range result is below 2^320. A saturated ``q`` also gives the
same code as an infinite one. Neither the RTL nor the cycle bounds of
section 12.2 were checked, and no test was run.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - 1
     - An infinity still appears where the float64 result is finite and in range, because ``v`` is the exact value of the last rounding and carries the error of the steps before it. MUL with ACT 1, ``x`` = 0x41F80000 (31) and ``x2`` = 0x7D042108 has SIGMOIDW(31) = 1 exactly and ``v`` = 2^128 - 2^103, the FP32 threshold, so the FP32 output is +inf against 3.4028235677972e38. With ``x`` = 0x41E00000 (28) and ``x2`` = 0x7D120000, ``v`` is 2^128 - 2^119 and the BF16 output is +inf against 3.3961775292281e38. RMSNORM of one element ``x = 1.0`` with EPS 0x30800000 (2^-30) and ``P[0]`` = 0x7F7F8000 gives ``v = P[0]`` and a BF16 +inf against 3.3961775276490e38. The 9.2.6 row "overflows only where ``v`` does" is true but does not meet section 9.2.8.
     - High
     - A finite ``y_w`` now gives the largest finite value of its format wherever its output rounding would overflow, for FP32, BF16 and ``q`` (section 9.2.2), so only an infinite ``y_w`` gives an infinity. The lanes saturate in the output-scale multiplier and the BF16 converter, for wide results only, and the GEMM epilogue still overflows to infinity.
     - ``vector_wide_overflow_ties`` (``make test-top``), the threshold rows of ``make test-vec-accuracy``
   * - 2
     - BF16 output through the FP32 value double rounds when ``y_w`` is an FP32 subnormal. MUL with ACT 0, ``x`` = 0x3F000000 and ``x2`` = 0x00010001 gives ``y_w = v`` = 2^-134 + 2^-150, so the BF16 output by the definition is 0x0001. The intended datapath rounds to FP32 with a tie to even (0x00008000, the BF16 tie 2^-134) and then to BF16 with a tie to the side of ``v``, which is "exact", and writes 0x0000. Both are within target (0.49999 and 0.50001 BF16 ulp), but the RTL would not match the definition bit for bit. An inexact ``y_w`` one 2^-150 above a BF16 tie with ``v`` below it fails the same way, because the side then points away from the tie.
     - Medium
     - The lanes take the BF16 tie to the side of the FP32 rounding where that rounding was inexact and to the side of ``v`` otherwise, which equals the rounding of ``y_w`` to BF16 with its side (architecture, section 7.5). The model rounds ``y_w`` to BF16 directly.
     - The subnormal BF16 cases of ``make test-vec``
   * - 3
     - The change rewrites a bit-exact definition without changing the reference model or the RTL. The model still forms ``static_cast<float>(y)`` and encodes BF16 from it with ties to even, and ``q`` as the FP32 rounding of ``y x OUT_SCALE`` with no side and no saturation, so ADD of 0x7F7F8000 and 0xF13CD620 still gives 0x7F80 there against 0x7F7F in section 9.2.6. The RTL gains an enum that nothing uses. Every 9.2.6 row of the change is therefore a failing check once tests assert it.
     - High
     - The model, the NumPy check and the lanes were changed with the text, and the rows of section 9.2.6 were added to the accuracy check, the PU testbench and the top-level tests.
     - ``make test-vec-accuracy``, ``vector_add_side_ties``, ``vector_rotary_side_ties``, ``vector_silu_subnormal_tie`` (``make test-pu``), ``vector_wide_overflow_ties`` (``make test-top``)
   * - 4
     - EXPW is defined inconsistently. Section 9.2.4 says every rounding to 24 significant bits that forms a wide value records a side, and ``fix`` is such a rounding, yet the same paragraph says that no rounding forms EXPW and that EXPW equals its ``v``. Section 9.2.2 defines ``v`` as the value that the last rounding took, which for SOFTMAX_BLOCK is ``POLY(j, t) x 2^(n-W)``. The two readings differ whenever EXPW is a tie of the output grid and ``fix`` was inexact, which is common for FP32 output below 2^-126, where every odd multiple of 2^-150 is a tie. No such ``d`` was computed, because the review did not evaluate ``POLY`` exactly.
     - Medium
     - Section 9.2.4 now says that ``fix`` records no side and that EXPW is taken as exact, and section 9.2.2 defines ``v`` by the last rounding of section 9.2.4.
     - None, text only
   * - 5
     - For RMSNORM, MUL with ACT 1 or 2, SOFTMAX and LAYERNORM, ``y_w`` follows one or two earlier 24-bit roundings whose sides are dropped when the value enters the next ``(x)w``. The text calls ``v`` "the exact value of ``y_w``" and the change describes the result as one rounding of the exact value. Neither holds beyond the last rounding (``(x (x)w g) x P[i]`` for RMSNORM, ``f(x) x x2`` for MUL).
     - Low
     - Section 9.2.4 now says that ``v`` is the exact value of the operands of the last rounding and that earlier roundings keep no side. MUL with ACT 1 or 2 therefore rounds ``f(x) x x2`` with the side of that product alone.
     - ``vector_silu_subnormal_tie`` (``make test-pu``, MUL at ``x2`` = 1.0 beside SILU)
   * - 6
     - The reason given in section 9.2.2, that every midpoint ``y_w`` can meet has at most 24 significant bits, fails at the FP32 threshold 2^128 - 2^103, which has 25. The result still holds there, because ``v`` from the threshold up to 2^128 gives ``y_w`` = 2^128 and +inf, and a smaller ``v`` gives 0x7F7FFFFF, but the argument in the text does not cover this case.
     - Low
     - Section 9.2.2 now says that the FP32 threshold is a tie of the 24-bit grid itself.
     - None, text only
   * - 7
     - The tie rule of ``q`` buys nothing that section 9.2.8 needs. ``q`` can already differ by one FP32 ulp from the rounding of ``v x OUT_SCALE``, and the saturation alone handles the threshold. In the ROTARY case of section 9.2.6, the element ``a c_j - b s_j`` has ``v x OUT_SCALE`` about 3.4028235678004e38, above the threshold, so only ``b c_j + a s_j`` shows the filed fault.
     - Low
     - The rule is kept, because the multiplier that forms ``q`` also rounds the FP32 subnormal grid with the side. Worked again in exact arithmetic, ``a c_j - b s_j`` of the filed case times OUT_SCALE is 3.4028235677942e38, below the threshold, and ``b c_j + a s_j`` is 3.4028235678004e38, above it, so the row of section 9.2.6 names ``a c_j - b s_j``.
     - None, text only

The saturation of section 9.2.2 and the revised text of sections 9.2.2 and
9.2.4 that answer these findings were not given to a second review.
