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
the interconnect and the collectives. Every finding is listed below with
its severity, the fix or the reason for none, and the test or run that covers
it. Test names are those of ``make test`` (the target is given in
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
     - Test not yet written. Shift on a closed ring is checked by make model-link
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
     - make model-link. Top-level test not yet written
   * - 9
     - With pair-replicated weights, a throttled PU's item moves to its partner, which writes the same local output address and overwrites the partner's slice.
     - High
     - Pair replication is removed. Only placement-free work moves, and collective roles are planned after placement. The thermal governor is not built in this release.
     - Test not yet written
   * - 10
     - IS with K over several tiles accumulates partials faster than the accumulator buffer allows in the 16x64 and 32x32 shapes, so M = 32, K = 256, N = 4096 takes twice the OS time.
     - High
     - The dataflow belongs to the stored weight tensor (second review, case 1), so an IS tensor is never switched to OS. IS across several K tiles is not built in this release, and an IS GEMM with K > C completes UNSUPPORTED. When it is built, its accumulator-buffer rate in the 16x64 and 32x32 shapes will be charged by the cycle model.
     - ``is_k_over_c_unsupported`` (test-pu). The M = 32, K = 256, N = 4096 case waits for IS across K tiles
   * - 11
     - The 16 KB weight FIFO is below the bandwidth-delay product at 150 cycles, so the hold rule leaves a gap per work item, and the projection margin is about 1 %.
     - Medium
     - The FIFO stays at 16 KB and the write-response latency is stated in the cycle model. Delivering activations by all-gather waits for the link router.
     - ``perf`` (make test-top-full and make perf) measures the projection over 16 PUs at 8,968 cycles, 32 cycles of margin while the activations are read from HBM. ``perf_dual`` (make perf-dual) measures the per-PU workload at 8,958 cycles
   * - 12
     - In attention the PV drain, the score stream and a vector pass meet on the accumulator buffer, and the vector work per block does not fit in one QK tile.
     - Medium
     - Blocks of 256 tokens, drain at lowest priority, scores first, running max on fixed-point scores. Attention is not built in this release.
     - Test not yet written
   * - 13
     - An IS-S FP8 reduce over 16 PUs at K = 16384 exceeds 2^51, which a 52-bit converter input cannot hold.
     - Medium
     - The fixed-to-FP32 converter takes the full 64-bit lane. IS-S is not built in this release.
     - Test not yet written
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
     - The link router is not built. Every link transfer inside a GEMM or MOE command will count as a collective and follow the collective abort rule.
     - make model-link covers the collective rule. Test not yet written
   * - 4
     - The reduce budget leaves out the HBM read of the partials.
     - Medium
     - Reduce is not built. The budget will be settled with the REDUCE command.
     - Test not yet written
   * - 5
     - LayerNorm in plain FP32 loses more than 2 BF16 ulp to cancellation.
     - Medium
     - The vector operators are not built. Compensated sums will be specified with them.
     - Test not yet written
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
built in this release, so no row has a test yet, and each names the test of
the Test Plan that will cover it.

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
     - ``collective_behind_forward_item``, test not yet written. make model-link, with the mutant ``forward_item_waits_on_ended_o``
   * - 2
     - A REDUCE whose chunks all lie in one pseudo-channel (ROWS = 1 and COLS = 8 at SRC_ADDR 0, or ROWS = 8, COLS = 32, SRC_STRIDE = 512) still assigns the empty direction a stream, which never sees a last flit, so no router ends.
     - High
     - A REDUCE stream whose direction holds no chunk is Idle on every router, and its read descriptor and converter half are unused (interface specification, section 9.3).
     - ``reduce_one_direction``, test not yet written
   * - 3
     - Short rows (REDUCE with COLS = 8, ROWS = 2048, SRC_STRIDE = 256, or BROADCAST of 64-byte rows) are limited by 64 outstanding reads per port. The case above takes about 2,774 cycles against a bound of 2,494.
     - Medium
     - The stream term of every collective bound includes ``Tr = ceil(Bp / 64) x (Lr + 1)`` for the largest number of bursts ``Bp`` on one read port (interface specification, section 12.1).
     - ``collective_short_rows``, test not yet written
   * - 4
     - The SHIFT bound assumes cut-through forwarding, but the specification passed on a block only after receiving it whole and poisoned a whole block for one poisoned flit, which costs about 300 cycles over the bound of a 16-PU all-gather of 64-flit blocks.
     - Medium
     - Forwarding is cut-through, and a member poisons every flit it passes on from the first poisoned flit of the block on. The rule of the link model reads flit by flit.
     - ``allgather_cut_through``, ``allgather_poison_mid_block``, test not yet written
   * - 5
     - On two PUs both REDUCE streams share one channel, but no unit holds the merged walk order that both routers were to follow, so ROOT cannot tell the two streams apart (COLS = 40).
     - Medium
     - The flit carries a ``stream`` bit (527 bits in all). The source PU interleaves its two streams freely and ROOT sorts the flits by the bit. The walk-order rule is removed.
     - ``reduce_two_pu_interleave``, test not yet written
   * - 6
     - The watchdog of a collective had no start point, no record timing and no rule for the stalled members, so a REDUCE behind a long GEMM had no defined outcome at WATCHDOG = 500.
     - Medium
     - The timer starts when the last member reaches its item, so queued time does not count. At expiry the unfinished items are cancelled and run in poison mode, the streams end, and the FAILED record (code 0x07, PU 0xFF) is pushed at retire.
     - ``collective_watchdog``, test not yet written
   * - 7
     - With a read SLVERR on PU 9 and a later read DECERR on PU 3, ERR_CODE came from PU 3 but ERR_ADDR from PU 9's earlier access.
     - Medium
     - For a collective, ERR_CODE, the record's PU and ERR_ADDR come from the same PU, and the record is pushed when the collective retires. The same choice for GEMM is left to the GEMM text of section 10.
     - ``collective_two_errors``, test not yet written
   * - 8
     - The reduce target depends on an outstanding-write limit that was not stated. ROOT writes 512 one-beat bursts, and with ``Lb`` = 60 one per cycle needs about 62 outstanding writes.
     - Medium
     - At most 64 write bursts are outstanding per write port, the value of the write engine (interface specification, section 3.4), which is enough for ``Lb`` up to 60.
     - ``perf_reduce``, test not yet written
   * - 9
     - REDUCE has no producer in this release, because GEMM has no 64-bit output format.
     - Low
     - None in this release. A 64-bit GEMM output widens the two-bit OUT_FMT field and changes the epilogue, the write path and the output term of the GEMM bound, so it is not a small addition and is left open.
     - ``gemm_k_split_reduce``, test not yet written
   * - 10
     - The engine reset said that every PU drops its queued work and that the reset waits only for the drain, against the collective rules, which keep committed items and wait for every router.
     - Low
     - Section 4.3 of the interface specification states the exception for committed collectives and the wait for every router's ``ended_o``.
     - ``engine_reset_mid_collective``, test not yet written
   * - 11
     - The partials of the 52-bit accumulator were said to be below 2^51 in magnitude, but -2^51 has magnitude exactly 2^51.
     - Low
     - "At most 2^51".
     - ``reduce_exact_extremes``, test not yet written
   * - 12
     - ``P`` was undefined in the stream table, so a two-member REDUCE on ``GnCfgFull`` and a one-member REDUCE on ``GnCfgDual`` matched no row or two rows.
     - Low
     - ``P`` is ``num_pu`` and the first matching row applies (Microarchitecture, section 8.4).
     - ``reduce_member_rows``, test not yet written
   * - 13
     - ROOT's early flits were said to fit in the 128 flits of a FIFO half, but with one-flit chunks a half of 32 rows holds 32 flits and RREADY stalls.
     - Low
     - The headroom is stated as 32 chunks, with the stall and its cost.
     - ``collective_short_rows``, test not yet written
   * - 14
     - The reason given for the split by pseudo-channel was a deadlock of the plan's split into first and second halves, and a reduce root was still called placement-free.
     - Low
     - The plan's split fails by a throughput collapse with the in-order weight FIFO (worked through cycle by cycle for 16 members and 512 flits per direction on ideal links, about 58,000 cycles with the halves interleaved in the FIFO against about 1,100 with the halves read in sequence), and whether it deadlocks is not settled. It would work if landing space were reserved at issue. The fixed ROOT stands because a PU writes only its own pseudo-channels, and the thermal section now says that a REDUCE root never moves. A throttled ROOT slows the reduce like any throttled member, because the read issue of a throttled PU is gated.
     - ``reduce_skewed_start``, test not yet written
