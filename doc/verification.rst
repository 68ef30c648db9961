.. ============================================================================
.. verification.rst : gloucester-nmp test plan
.. ============================================================================

###############################
gloucester-nmp Test Plan
###############################

1 Approach
==========

Every expected value comes from a model written from the interface
specification, never from the design. The block has one transaction-level
reference model in C++ (``dv/model``), which gives the expected HBM contents,
completion records, register values and cycle bounds of the top-level tests.
NumPy with ml-dtypes checks the FP8 conversions and GEMM results of that model
independently. The harder units have their own testbenches, each with its own
model of the unit contract.

Every simulation test follows the same rules:

* Verilator builds with ``--assert``, ``--x-assign unique`` and
  ``--x-initial unique``, and runs with ``+verilator+rand+reset+2`` and a
  fixed seed, so every run starts from a random but repeatable state.
* The concurrent assertions at the end of every module are on.
* Backpressure, error responses and resets are applied in mid-traffic where
  the unit has them.
* Every test has a cycle watchdog. A watchdog expiry is a failure.
* A test ends with the line ``N passed, N failed`` and exits non-zero on any
  failure.

2 Make targets
==============

CI runs the targets below on every change, in this order.

==================== =================================================================================
Target               Content
==================== =================================================================================
``make lint``        Verilator ``-Wall`` on the 16-PU ``gn_top`` (a hierarchical verilation with
                     ``gn_pu_tile`` as the block, no C++ compiled) and on the layout top, and slang on
                     both shipped tops, every waiver with a reason
``make test``        Every unit test and the top-level tests on ``GnCfgDual`` and ``GnCfgFull``,
                     totalled from their closing lines, with the failing cases of
                     ``dv/known_failures.txt`` reported as known failures
``make elab``        Yosys reads the 16-PU ``gn_top`` with the PU tile elaborated once and the layout
                     top whole, and reports no latch, combinational loop, undriven or multiply driven
                     net
``make mutants-ci``  The RTL mutants of section 7 whose units pass their own tests
==================== =================================================================================

Verilator cannot flatten the 16-PU top within the memory of the build
machine, so it verilates the 16-PU top hierarchically with ``gn_pu_tile`` as
the block, once for lint and once for the ``GnCfgFull`` testbench. Yosys
reads each top with the tile as a black box and elaborates the tile once.

The targets below run outside CI because of their run time or their tools.

================= ====================================================================================
Target            Content
================= ====================================================================================
``make model``    Murphi models (``make model-ring``, ``make model-link``), generated with rumur and compiled with
                  ``-O2 -mcx16``
``make formal``   SymbiYosys proofs (``make formal-dma``)
``make perf``     The projection target on ``GnCfgFull`` alone (it also runs in ``make test``)
``make synth``    ORFS synthesis and OpenSTA of the PE, vector lane, array, shared control and PU
``make mutants``  The one-line RTL mutants of section 7
================= ====================================================================================

A coverage target is not in this release, so the cover points of section 3
are assigned to tests but their hits are not counted yet.

3 Cover points
==============

The cover points below come from the corner cases of the requirements and
from the review findings. Each is assigned to the tests meant to hit it.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Point
     - Condition
     - Tests
   * - CP01
     - Logical shape shrinks between back-to-back operators (32x32 to 8x128, 16x64 to 8x128)
     - ``back_to_back_shapes`` (test-top, test-pu), ``switch_pairs`` (test-array)
   * - CP02
     - Dataflow changes between back-to-back operators
     - ``back_to_back_shapes`` (test-top), ``switch_pairs`` and ``random_mix`` (test-array)
   * - CP03
     - M = 1, and K or N not a multiple of 32
     - ``gemv_int8`` (test-top), ``int8_m1_one_tile``, ``int8_m16_odd_kn`` and ``int8_m32_odd_kn`` (test-pu)
   * - CP04
     - Every DTYPE with every OUT_FMT, residual FP32 and BF16
     - ``gemm_int8_formats`` and ``gemm_fp8_formats`` (test-top), ``fp8_m12_bf16_resid`` and ``fp8_m5_stream_x_fp8_out_resid`` (test-pu), test-vec
   * - CP05
     - Automatic dataflow picks OS and IS, and each override against the rule
     - ``gemm_dataflow`` (test-top), ``os_by_rule_m8``, ``is_by_rule``, ``is_by_override`` and ``os_override_n_heavy`` (test-pu)
   * - CP06
     - RREADY low on a weight beat because the weight FIFO is full
     - ``latency_200_reorder`` and ``slverr_weight_fifo_full`` (test-top), ``weight_stream`` (test-dma)
   * - CP07
     - 64 outstanding bursts of both classes on one port with out-of-order returns
     - ``mixed_outstanding`` (test-dma), ``latency_200_reorder`` (test-top)
   * - CP08
     - Read SLVERR on a weight burst with the FIFO full, then a clean command
     - ``slverr_weight_fifo_full`` (test-top), ``read_error_fifo_full`` (test-dma), ``slverr_mid_operator`` (test-pu)
   * - CP09
     - Read DECERR on a reserved burst, and a write error response
     - ``decerr_reserved`` (test-top), ``reserved_decerr`` and ``write_error`` (test-dma)
   * - CP10
     - Every illegal form of section 6.5 of the interface specification
     - ``illegal_command`` (test-top), ``illegal_forms``, ``unknown opcode`` and ``reserved header bit`` (test-ctl)
   * - CP11
     - Every opcode and GEMM form that completes UNSUPPORTED
     - ``unsupported`` (test-top), ``abuf_limit_unsupported`` and ``is_k_over_c_unsupported`` (test-pu)
   * - CP12
     - BARRIER, SEMAPHORE ADD and WAIT, header wait and signal fields
     - ``nop_barrier_semaphore`` (test-top), ``barrier`` and ``semaphores`` (test-ctl)
   * - CP13
     - CMD_TAIL written while a fetch is in progress
     - ``tail_race`` (test-ctl)
   * - CP14
     - Completion ring full, CPL_FULL raised, retirement resumes after CPL_HEAD moves
     - ``cpl_ring_full`` (test-top), ``cpl_full`` (test-ctl)
   * - CP15
     - Error log full and ERR_OVERFLOW counting
     - ``errlog_overflow`` (test-ctl)
   * - CP16
     - Watchdog expiry
     - ``watchdog`` (test-ctl)
   * - CP17
     - Error with later commands in flight, which retire ABORTED
     - ``abort_inflight`` (test-ctl), ``slverr_weight_fifo_full`` (test-top), ``cancel_mid_operator`` (test-pu), ``abort_mid_traffic`` (test-dma)
   * - CP18
     - ``rst_ni`` in mid-traffic and an access in the first cycle after it
     - ``rst_in_traffic`` (test-top), ``reset_midtraffic`` (test-ctl), ``reset_mid_operator`` (test-pu), ``reset_mid_traffic`` (test-dma), ``reset_mid_tile`` (test-array)
   * - CP19
     - Engine reset in mid-traffic, a tail write during it and an access in the first cycle after it
     - ``engine_reset_in_traffic`` (test-top), ``engine_reset`` (test-ctl), ``engine_clear_when_idle`` (test-pu)
   * - CP20
     - A work item reads what the previous command on its PU wrote, with the write response slower than the read
     - ``read_after_write`` (test-top, test-dma, test-pu)
   * - CP21
     - Commands on disjoint PU sets finish out of order and retire in order
     - ``disjoint_out_of_order`` (test-top)
   * - CP22
     - Read latency of 200 cycles with reordering across IDs
     - ``latency_200_reorder`` (test-top), ``read_throughput_200`` (test-dma)
   * - CP23
     - Corrected single-bit and detected double-bit ECC errors in each buffer
     - test-mem
   * - CP24
     - Partial-word write to a banked buffer (read-modify-write)
     - test-mem
   * - CP25
     - Host port DECERR, SLVERR and register PSLVERR
     - ``host_port`` and ``registers`` (test-ctl)
   * - CP26
     - Every register offset and command field matches the specification and ``gn_pkg``
     - test-swhdr
   * - CP27
     - Projection target within 9,000 cycles
     - ``perf`` (make perf)
   * - CP28
     - The seven covers of the link model (section 6.2)
     - make model-link (covers of the model)
   * - CP29
     - REDUCE to every ROOT position, over all PUs and over subsets, and on the two-PU ring
     - ``reduce_every_root``, ``reduce_subsets``, ``reduce_two_pu`` (not yet written)
   * - CP30
     - Collective blocks that are not a multiple of the flit, and REDUCE rows that start on either pseudo-channel
     - ``collective_ragged`` (not yet written)
   * - CP31
     - HBM error on one member in mid-REDUCE and in mid-all-gather, poisoned flits reaching ROOT or a member
     - ``reduce_slverr_mid``, ``allgather_slverr_mid`` (not yet written), make model-link
   * - CP32
     - Abort with a committed collective in flight, and engine reset in mid-collective
     - ``abort_after_commit``, ``engine_reset_mid_collective``, ``engine_reset_at_collective_end`` (not yet written), make model-link
   * - CP33
     - A collective commits in the cycle after the previous one ends on every router, with changed roles
     - ``back_to_back_collectives``, ``subset_reduce_then_allgather`` (not yet written)
   * - CP34
     - REDUCE partials near plus and minus 2^51, sums at the wrap limit, every OUT_FMT
     - ``reduce_exact_extremes`` (not yet written)
   * - CP35
     - Reduce target within 1,200 cycles
     - ``perf_reduce`` (not yet written)
   * - CP36
     - A collective committed while a non-member PU has not yet reached its forward-only item of the previous one
     - ``collective_behind_forward_item`` (not yet written), make model-link
   * - CP37
     - REDUCE with one direction empty, and both streams interleaved on the two-PU channel
     - ``reduce_one_direction``, ``reduce_two_pu_interleave`` (not yet written)
   * - CP38
     - Collectives limited by 64 outstanding reads per port, and SHIFT with cut-through forwarding
     - ``collective_short_rows``, ``allgather_cut_through`` (not yet written)
   * - CP39
     - Watchdog expiry, two HBM errors on different PUs and an ABORTED record of a collective
     - ``collective_watchdog``, ``collective_two_errors`` (not yet written)
   * - CP40
     - Poison from the middle of a passed-on block, and ``ended_o`` timing at the commit
     - ``allgather_poison_mid_block``, ``collective_ended_timing`` (not yet written)
   * - CP41
     - Every thermal level entered and left through its release threshold, and a reading held between RELEASE and SET
     - ``thermal_levels``, ``thermal_throttle_mid_gemm``
   * - CP42
     - Throttle entered and left during a GEMM and during a REDUCE, at duties 4 and 8
     - ``thermal_throttle_mid_gemm``, ``thermal_throttle_duty4``, ``thermal_throttle_backpressure``, ``thermal_reduce_throttled``
   * - CP43
     - Critical temperature during a work item and on an idle PU, and recovery
     - ``thermal_critical_mid_gemm``, ``thermal_critical_idle``
   * - CP44
     - Every counter of section 5.2 after a workload with every record status
     - ``thermal_counters`` (fails until the counters are built)

4 Unit tests
============

Each unit test lives in its own folder and builds into its own folder under
``build``. The unit tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Target
     - Unit
     - Cases
   * - test-mem
     - SECDED, FIFO, weight FIFO, banked buffers
     - Encoder and decoder, flop FIFO, weight FIFO, activation buffer with three clients and accumulator buffer with thirteen (eight of them priority ports), each against its own model with ECC injection, with corrected-lane counts, scrubbing of corrected words and the longest arbitration wait against its stated bound
   * - test-array
     - Systolic array at D = 32 and D = 8
     - ``os_int8_isolated``, ``os_fp8_isolated``, ``is_int8_isolated``, ``is_fp8_isolated``, ``quarter``, ``long_k_maximum``, ``os_backpressure``, ``drain_overlap``, ``is_resume``, ``switch_pairs``, ``random_mix``, ``random_mix_bubbles``, ``reset_mid_tile``
   * - test-dma
     - Stream DMA and read tracker
     - ``weight_stream``, ``reserved_landing``, ``mixed_outstanding``, ``read_throughput_150``, ``read_throughput_200``, ``write_coalesce``, ``write_throughput``, ``read_after_write``, ``read_error_fifo_full``, ``reserved_decerr``, ``write_error``, ``abort_mid_traffic``, ``reset_mid_traffic``, ``short_rows`` (reserved rows of 64 to 192 bytes at 128 bytes per cycle, with the issue pacing), and the tracker properties in simulation
   * - test-vec
     - GEMM epilogue
     - Random and edge-value vectors for every DTYPE and OUT_FMT against an independent model of the epilogue
   * - test-pu
     - PU with sequencer, DMA, buffers, array and epilogue
     - ``int8_m1_one_tile``, ``int8_m8_two_tiles``, ``int8_m16_odd_kn``, ``int8_m32_odd_kn``, ``fp8_m12_bf16_resid``, ``fp8_m32_k1_int8_out``, ``fp8_m5_stream_x_fp8_out_resid``, ``os_by_rule_m8``, ``is_by_rule``, ``is_by_override``, ``os_override_n_heavy``, ``is_k_over_c_unsupported``, ``abuf_limit_unsupported``, ``back_to_back_shapes``, ``read_after_write``, ``slverr_mid_operator``, ``cancel_mid_operator``, ``reset_mid_operator``, ``engine_clear_when_idle``, ``stop_during_stalled_result_write_os`` and ``_is`` (a stop while a result write is held by the buffer), ``cancel_sweep`` (a cancel at 128 points of one item's life, with a spared item behind it). Every case has a progress watchdog of 3,888 cycles without a handshake
   * - test-pu-layout
     - PU at D = 8
     - Seven directed shapes, three random batches of twelve items (those whose panels are not whole bursts must complete UNSUPPORTED) and a cancel, both dataflows, INT8 and FP8, every output format, within the cycle bound
   * - test-ctl
     - Ring, command processor, distributor, registers, error log, interrupts
     - ``registers``, ``host_port``, ``nop_order``, ``barrier``, ``semaphores``, ``tail_race``, ``cpl_full``, ``illegal_forms``, ``unknown opcode``, ``reserved header bit``, ``illegal_halt``, ``abort_inflight``, ``abort_held_in_dist``, ``error_two_pus``, ``error_two_pus_staggered``, ``errlog_overflow``, ``watchdog``, ``engine_reset``, ``reset_midtraffic``, ``gemm_random``
   * - test-therm
     - Thermal governor
     - Six runs of 40,000 cycles from a reset with random inputs, with readings that wander around the levels in bursts and pauses, rare threshold and duty changes (SET of 1024 and up, RELEASE above SET among them) and odd codes, against a cycle model written from the specification's latencies: flags, change bit, held code and SEEN, the gate and the next-cycle gate and throttle flag in every cycle
   * - test-swhdr
     - Register header
     - Compile-time checks of every offset and record field against the values of the specification, and run-time checks of every register offset, opcode, code and packed field position against ``gn_pkg``, plus the byte images of a command slot and a completion record
   * - test-model
     - Reference model
     - Self-checks of the reference model on hand-worked cases
   * - test-py
     - Reference model
     - NumPy and ml-dtypes check of the model's FP8 decoding and encoding and of its GEMM results

5 Top-level tests
=================

The top-level tests run ``gn_top`` on ``GnCfgDual`` (``make test-top``)
and on ``GnCfgFull`` (``make test-top-full``) against the reference model,
with the HBM model at the read and write latencies given. Tests named with
backpressure run the HBM port models in their backpressure mode. Each model
then holds ARREADY, AWREADY and WREADY low on 30 % of the cycles, sends no R
beat on 25 % of the cycles in which one is ready, interleaves the beats of
bursts with different IDs and delays every B by up to 120 further cycles, all
drawn from the test seed. A beat that is presented is held until it is taken,
the bursts of one ID are never interleaved and ID 0 bursts return in issue
order. The cycle bound is checked only at full rate, because the cycle model
assumes full rate, and a backpressure test checks instead that every kind of
stall was applied. The tests ``os_s_all_pus``, ``single_pu_mask``,
``slverr_two_pus_one_command``, ``slverr_two_pus_staggered``,
``errors_two_commands`` and ``errors_two_commands_backpressure`` are written
for any PU count and run in both builds. Every GEMM result is compared bit for bit, and every command
is checked against its cycle bound unless the test marks it as irregular (a
test that injects an error or a reset).

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Test
     - Lr / Lb
     - Checks
   * - ``gemv_int8``
     - 150 / 60
     - GEMV from ring to HBM on one PU
   * - ``gemm_int8_formats``
     - 150 / 60
     - INT8 GEMM with every output format and both residual formats
   * - ``gemm_fp8_formats``
     - 150 / 60
     - FP8 GEMM with every output format and both residual formats
   * - ``gemm_dataflow``
     - 150 / 60
     - Automatic OS and IS choices and overrides against the rule
   * - ``back_to_back_shapes``
     - 150 / 60
     - Shape and dataflow changes between consecutive commands on one PU
   * - ``disjoint_out_of_order``
     - 150 / 60
     - A short command on PU 1 finishes before a long one on PU 0, records stay in ring order
   * - ``nop_barrier_semaphore``
     - 150 / 60
     - NOP, BARRIER and SEMAPHORE ordering across PUs
   * - ``illegal_command``
     - 150 / 60
     - Illegal commands fail, halt the ring and are logged
   * - ``unsupported``
     - 150 / 60
     - Opcodes and GEMM forms that complete UNSUPPORTED
   * - ``slverr_weight_fifo_full``
     - 150 / 60
     - SLVERR on a weight burst with the FIFO full, drain, error log, MSI, clear and a clean command
   * - ``decerr_reserved``
     - 150 / 60
     - DECERR on a reserved burst, then the same recovery
   * - ``read_after_write``
     - 100 / 250
     - A command reads the previous command's output on the same PU
   * - ``cpl_ring_full``
     - 150 / 60
     - A ring of four records holds three, CPL_FULL, retirement resumes
   * - ``rst_in_traffic``
     - 150 / 60
     - ``rst_ni`` during two running GEMMs, quiet ports, then a clean command
   * - ``engine_reset_in_traffic``
     - 150 / 60
     - Engine reset during two running GEMMs, host port available, tail write kept
   * - ``latency_200_reorder``
     - 200 / 60
     - Read latency of 200 with reordering, RREADY backpressure seen
   * - ``perf``
     - 150 / 60
     - Projection on ``GnCfgFull`` (``make test-top-full`` and ``make perf``) against 9,000 cycles
   * - ``random_full_rate_a``, ``random_full_rate_b``
     - 150 / 60, 200 / 60
     - Constrained-random GEMMs in batches of one to five commands under one doorbell, at least two in flight: M from 1 to 32, K and Ns mostly off multiples of 32, INT8 and FP8, every OUT_FMT, no, FP32 and BF16 residual, automatic and forced dataflow, one PU and OS-S. At least 24 commands, more until every category has been drawn. Bit-exact, fetch-once, within the cycle bound
   * - ``random_backpressure_a``, ``random_backpressure_b``
     - 150 / 60, 200 / 60
     - The same draw, short K included, under backpressure
   * - ``random_short_k``
     - 150 / 60
     - Eight OS GEMMs of 3 to 10 tiles with K below 57, against the cycle bound
   * - ``read_after_write_backpressure``
     - 100 / 250
     - ``read_after_write`` and ``back_to_back_shapes`` under backpressure
   * - ``slverr_weight_fifo_full_backpressure``, ``decerr_reserved_backpressure``, ``rst_in_traffic_backpressure``
     - 150 / 60
     - The error, recovery and reset tests under backpressure
   * - ``engine_reset_mid_write``, ``engine_reset_mid_write_backpressure``
     - 150 / 60
     - Engine reset while both PUs have write bursts open: every open burst completes before the reset ends, CMD_HEAD at the tail, no records for cancelled commands, then clean commands
   * - ``os_s_all_pus``
     - 150 / 60
     - OS-S over every PU: INT8 GEMV, FP8 GEMV with BF16 residual and an M = 9 IS GEMM, every PU writing its shard
   * - ``single_pu_mask``
     - 150 / 60
     - A one-PU command on the highest PU and on PU 0, with no read or write on any other PU
   * - ``slverr_two_pus_one_command``
     - 150 / 60
     - SLVERR on a weight burst of two PUs (3 and 12, or 0 and 1 on ``GnCfgDual``) of one OS-S command over every PU: both PUs in ERR_PU_MASK, later commands ABORTED, one error record with the lower PU, one MSI, no fetch while halted, then clean commands
   * - ``slverr_two_pus_staggered``
     - 150 / 60
     - As above, with the second PU's item queued behind an earlier command, which still runs and fails
   * - ``errors_two_commands``, ``errors_two_commands_backpressure``
     - 150 / 60
     - DECERR in a command on one PU and a delayed SLVERR in the next command on another PU: the first FAILED, the second and later ones ABORTED, one error record, one MSI, then a clean OS-S command over every PU

5.1 Collective tests
--------------------

The tests below are planned for REDUCE, BROADCAST and SHIFT. None of them is
written or run in this release, because the collectives complete UNSUPPORTED
until the link router is built. Each compares every destination byte with the
reference model, checks guard bytes around every destination row and the
memory of every non-member for writes that must not happen, and checks every
command against its bound of the interface specification (section 12.1),
except where the test injects an error or a reset. Cases marked Mesh need 16
PUs and are planned on ``GnCfgFull``, which is verilated as a hierarchical
build, as for ``make perf``.

.. list-table::
   :header-rows: 1
   :widths: 26 10 10 54

   * - Test
     - Config
     - Lr / Lb
     - Checks
   * - ``reduce_every_root``
     - Mesh
     - 150 / 60
     - REDUCE of 8x1024 partials over all 16 PUs to each ROOT from 0 to 15, FP32 output
   * - ``reduce_subsets``
     - Mesh
     - 150 / 60
     - Member sets {0, 1, 2, 3} to ROOT 0, {0, 1} to ROOT 1 (one path of 1 hop, the other of 15), {0, 5, 10, 15} to ROOT 10, {3} alone, every PU but the two chain neighbours of ROOT 6, and ROOT 4 at chain position 15
   * - ``reduce_two_pu``
     - Dual
     - 150 / 60
     - REDUCE to ROOT 0 and to ROOT 1, both halves on the one channel, bound with ``Fd = F0 + F1``
   * - ``collective_ragged``
     - Mesh, Dual
     - 150 / 60
     - REDUCE with COLS of 1, 7, 33 and 1000, ROWS of 1 and 3, SRC_STRIDE an odd multiple of 256 so that rows start on alternate pseudo-channels, every OUT_FMT; BROADCAST and SHIFT with ROW_BYTES of 8, 72 and 200
   * - ``reduce_exact_extremes``
     - Mesh, Dual
     - 150 / 60
     - Partials of 2^51 - 1 and -2^51 in equal and mixed signs, sixteen partials of -2^51, sixteen of 2^51 - 1, sixteen of 2^59 - 1 (sum 2^63 - 16, FP32 0x5F000000), sixteen of -2^59 (sum -2^63, FP32 0xDF000000) and sixteen of +2^59 (sum wraps to -2^63). INT64 output bit for bit, FP32 with the values given, the other formats against the model's single rounding
   * - ``reduce_one_direction``
     - Mesh, Dual
     - 150 / 60
     - REDUCE whose chunks all lie in one pseudo-channel: ROWS = 1 with COLS of 1, 8 and 32 at a SRC_ADDR with bit 8 equal to 0 and to 1, and ROWS = 8, COLS = 32, SRC_STRIDE = 512. The empty direction's stream is Idle on every router, the command completes OK within its bound, and a clean REDUCE follows each
   * - ``reduce_two_pu_interleave``
     - Dual
     - 150 / 60
     - REDUCE with COLS of 40, 33 and 1000, SRC_STRIDE 768, read latencies of 100 and 200 on the two read ports of the source PU, ROOT 0 and ROOT 1. Flits of both streams arrive interleaved on the one channel and ROOT sorts them by the ``stream`` bit. Sums exact
   * - ``reduce_member_rows``
     - Mesh, Dual
     - 150 / 60
     - A two-member REDUCE on ``GnCfgFull`` with members 0 and 10 (the ``P >= 3`` row), and a one-member REDUCE on ``GnCfgDual`` (the Loop row, not the ``P = 2`` row)
   * - ``collective_short_rows``
     - Mesh
     - 150 / 60
     - REDUCE of 16 members with ROWS = 2048, COLS of 8 and 16, SRC_STRIDE = 256, DST_STRIDE = 64, FP32 output, and BROADCAST with ROWS = 4096, ROW_BYTES = 64, SRC_STRIDE = 256. Each within its bound with the ``Tr`` term, which these cases make the largest term, and the peak of ROOT's FIFO half at 32 chunks with one-flit chunks
   * - ``allgather_cut_through``
     - Mesh
     - 150 / 60
     - SHIFT all-gather on 16 PUs, TOPO 0, STEPS = 15, ROWS = 8, ROW_BYTES = 512, within its bound, which holds only with cut-through forwarding. Also TOPO 1 and 2
   * - ``allgather_poison_mid_block``
     - Mesh
     - 150 / 60
     - One member fails halfway through passing on a block of the all-gather above. Every flit after the first poisoned one is poisoned downstream, each sink writes its clean flits and no byte of a poisoned flit, and the sinks that took a poisoned flit report link poison
   * - ``collective_behind_forward_item``
     - Mesh
     - 150 / 60
     - A GEMM of about 9,000 cycles on PU 5, then a REDUCE on PUs 0 to 3 to ROOT 0, then a REDUCE on all PUs, submitted together. The second REDUCE commits while PU 5 still runs the GEMM, PU 5 later finishes its forward-only item of the first REDUCE at once, and all three complete OK. Run again with ENG_RESET written after the second commit, which must complete with both collectives ended
   * - ``collective_watchdog``
     - Mesh
     - 150 / 60
     - REDUCE behind a 9,000-cycle GEMM on one member with WATCHDOG 500 and 20,000: neither expires, because the queued time does not count. An HBM model that holds back one member's R beats for 5,000 cycles with WATCHDOG 500: the REDUCE fails with code 0x07 and PU 0xFF, every stream ends, the record is written at retire, and a clean REDUCE follows
   * - ``collective_two_errors``
     - Mesh
     - 150 / 60
     - Read SLVERR at 0x1000 on PU 9 at cycle 300 and read DECERR at 0x2100 on PU 3 at cycle 400 of one REDUCE. ERR_CODE 0x02, record PU 3, ERR_ADDR 0x2100, PUs 3 and 9 and every PU that reported link poison in ERR_PU_MASK, one error record pushed at retire. Also a later ABORTED collective, whose record has ERR_CODE, ERR_PU_MASK and ERR_ADDR of 0
   * - ``collective_ended_timing``
     - Dual
     - 150 / 60
     - Assertions on the router of ``ended_o`` low in the cycle after ``cfg_valid_i`` and of ``ended_count_o`` advancing once per collective, with two collectives whose streams are all Idle on one router committed back to back
   * - ``gemm_k_split_reduce``
     - Mesh
     - 150 / 60
     - GEMM with K split over 16 PUs into 64-bit partials, then REDUCE, compared bit for bit with the unsplit GEMM. Waits for a 64-bit GEMM output format, which is not specified in this release
   * - ``subset_reduce_then_allgather``
     - Mesh
     - 150 / 60
     - REDUCE on {0, 1, 2, 3} followed at once by a 16-PU all-gather (SHIFT with STEPS 15) on the same channels, and by the 16-PU OS-S GEMM whose all-gather uses them once that is built. The second commit waits for the first collective to end on every router
   * - ``back_to_back_collectives``
     - Mesh
     - 150 / 60
     - REDUCE to ROOT 3, BROADCAST from PU 9, SHIFT along mesh rows, REDUCE on {12, 13} to ROOT 12 and a reverse chain all-gather, submitted together, so every commit changes the roles of every router. Total within the sum of the bounds
   * - ``reduce_slverr_mid``
     - Mesh, Dual
     - 150 / 60
     - Read SLVERR on a partial burst of a middle member halfway through the stream. FAILED with the read SLVERR code and that PU, ROOT in ERR_PU_MASK for link poison, nothing written outside DST, no hang, then a clean REDUCE exact
   * - ``allgather_slverr_mid``
     - Mesh
     - 150 / 60
     - Read SLVERR on one member's own block in a 15-step all-gather, with the same checks
   * - ``abort_after_commit``
     - Mesh
     - 150 / 60
     - A GEMM fails while a later committed REDUCE, and once built a later GEMM's all-gather, is in flight: the later command retires ABORTED, the links drain, and the next collective is exact. A collective held before its commit by full queues is dropped and causes no HBM traffic
   * - ``engine_reset_mid_collective``
     - Mesh
     - 150 / 60
     - Engine reset while REDUCE streams are in flight and a second collective is committed behind a long GEMM on one PU, and once more with the GEMM still running and the collective committed but not started on that PU. STATUS.ENG_RESET clears only after both collectives have ended, the committed items cause no HBM traffic, an access in the first cycle after works, and a clean REDUCE is exact and within its bound
   * - ``engine_reset_at_collective_end``
     - Mesh
     - 150 / 60
     - Engine reset in each of the ten cycles after ROOT takes the last flit, while credits are still returning, then a clean REDUCE
   * - ``reduce_skewed_start``
     - Mesh
     - 200 / 60
     - Members reach the REDUCE at different times (a long GEMM on PU 5 before it, read latency 200 on PU 9), so one direction's flits wait at a member while the other runs. No hang, exact sums
   * - ``allgather_full_buffers``
     - Mesh
     - 150 / 60
     - All-gather of 64-flit blocks on 16 PUs with write backpressure at one member, so every link buffer of the ring fills. No hang, every block exact
   * - ``rst_in_collective``
     - Dual
     - 150 / 60
     - ``rst_ni`` in mid-REDUCE, quiet ports, an access in the first cycle after, then a clean REDUCE
   * - ``collective_illegal``
     - Dual
     - 150 / 60
     - Every illegal collective form of section 6.5 of the interface specification
   * - ``perf_reduce``
     - Full
     - 150 / 60
     - The reduce target: 16 partial 8x1024 blocks to one PU within 1,200 cycles (``make perf-reduce``), with ROOT's count of write bursts (512) and its peak number of outstanding writes recorded

5.2 Thermal and counter tests
-----------------------------

The tests below check the thermal governor and the performance counters of
the interface specification (sections 5.2, 12.2 and 14) on ``GnCfgDual``.
The harness drives ``temp_i`` from a script per PU, which the thermal model
of ``dv/model`` reads as well, and logs every AR with the cycle in which its
ARVALID rose and its beat count. A read port
is checked against its allowance in every interval of 16, 64, 256 and 1,024
cycles that lies inside a throttled interval, four cycles in from each end.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Test
     - Lr / Lb
     - Checks
   * - ``thermal_registers``
     - 150 / 60
     - Reset values, field widths, the duty clamp, read-only state registers, unmapped THERM_CODE and counter offsets
   * - ``thermal_levels``
     - 150 / 60
     - PU 1 ramped through every level and back while idle: state registers and THERM_CODE at each plateau, hysteresis between RELEASE and SET, readings stopped and resumed, THERMAL set, cleared and set again, MSI, no failure of an idle critical PU, exact throttled and any-PU counters, a threshold write applied to a steady reading
   * - ``thermal_throttle_mid_gemm``
     - 150 / 60
     - Throttle at duty 8 entered, held between the thresholds and released during one GEMM: bit-exact result, the throttled bound, the read allowance while throttled, reads after the release, exact throttled cycles and MACs
   * - ``thermal_throttle_duty4``
     - 150 / 60
     - OS-S GEMM with PU 1 throttled at duty 4 throughout: bit-exact, within the throttled bound and no faster than the allowance allows, then release through hysteresis and the plain bound
   * - ``thermal_throttle_backpressure``
     - 150 / 60
     - Throttle entered and left during a GEMM under HBM backpressure: bit-exact result, the read allowance while throttled, exact throttled cycles, AR backpressure applied
   * - ``thermal_resets``
     - 150 / 60
     - Levels, THERM_CODE and the thermal registers kept through an engine reset in mid-GEMM, cleared by ``rst_ni`` in mid-GEMM and set again by the next readings, throttled cycles counted from ``rst_ni``, then a clean GEMM
   * - ``thermal_critical_mid_gemm``
     - 150 / 60
     - Critical on PU 1 in mid-GEMM: FAILED with code 0x08 and ERR_PU_MASK of PU 1, later commands ABORTED, the error record, ERROR and THERMAL, no AR after the flag, the retire bound of section 12.2, recovery by cooling and CLEAR_ERROR
   * - ``thermal_critical_idle``
     - 150 / 60
     - Critical on an idle PU fails nothing, the next item on it fails at its start with no read or write, then recovery
   * - ``thermal_reduce_throttled``
     - 150 / 60
     - REDUCE of 8x1024 INT64 partials with the last PU throttled at duty 4: exact sums computed in the test, the throttled bound of section 12.2, no faster than the member's allowance
   * - ``thermal_counters``
     - 150 / 60
     - A workload of GEMMs on both PUs (OS, OS-S, IS under a throttle window), NOP, BARRIER, SEMAPHORE and an illegal command with aborted commands behind it, then every counter: exact record, status, byte, MAC, item and throttle counts against the model and the port observations, and busy and stall cycles against their stated relations, kept through an engine reset
   * - ``thermal_sensor_silent``
     - 150 / 60
     - PU 1 reads 600 once and its sensor stops: critical held, released by a CRIT.SET of 2047 while throttle stays, a throttled GEMM that completes, every level disabled, restored thresholds setting the levels from the held code
   * - ``thermal_disable_while_set``
     - 150 / 60
     - Throttle held at 530 and left at once by a THROTTLE.SET of 2047, a GEMM at the plain bound, the level set again by restored thresholds
   * - ``thermal_throttle_m32``
     - 150 / 60
     - A GEMM with M = 32 in the 32x32 shape on PU 1 at duty 4: bit-exact, MACs, at least 16 / 4 cycles per step, the read allowance

6 Formal proofs and model checking
==================================

6.1 DMA read tracker
--------------------

``make formal-dma`` proves with SymbiYosys (``abc pdr``, unbounded) that the
read tracker of the DMA loses and duplicates no burst. The same properties run
as assertions in simulation in test-dma.

6.2 Link credit protocol
------------------------

``make model-link`` checks the Murphi model of the link protocol with rumur.
The model has three routers on a closed ring with a channel each way on every
link, two flits per stream and a credit depth of two, which is the smallest
size at which flits and credits of both ring directions collide. It runs a
reduce over all three routers in both directions at once, a reduce over two
members whose downstream stream passes the third router as a forwarder, a
broadcast from a chain end through a copying router, a broadcast from the
middle of the chain both ways, and an all-gather by two shifts that passes on
each received block. One PU can fail in each collective, and an abort or an
engine reset can arrive before or after the commit. Collectives follow one
another in any order, and the next commit waits only for every router to
end, as in the specification. A PU that has not reached its forward-only
item when the next collective commits keeps the item queued ahead of the new
one, up to two such items, and finishes it when it reaches it, because its
collective has ended on its router. A message that a state
does not expect is an error. The checked properties are listed below.

=================================================== ==============================================
Property                                            Form
=================================================== ==============================================
No flit lost, duplicated or out of order            Error at every sink and forward step
Clean flits carry exactly the expected data         Error at every sink
Credits conserved on every channel                  Invariant
No flit outside its committed collective            Invariant and error on arrival
Every credit home when no collective is active      Invariant
Empty links and full counters at the engine reset   Error when the routers are reset
Poison only after a failure or an abort             Invariant
No deadlock                                         Deadlock detection of the verifier
Every collective ends                               Liveness
Every queued forward-only item finishes             Liveness
=================================================== ==============================================

The run also reports eight covers (poison at a sink, abort after the commit
with flits on a link, engine reset waiting for flits on a link, reduce flits
entering the root from both directions, a subset reduce forwarded by a
non-member, every all-gather input buffer holding a flit, an all-gather
passing on received blocks, and a forward-only item still queued while the
next reduce runs), and it fails if any of them is never hit.

The last run of ``make model-link`` found no error in 1,567,327 states (158
seconds), hit every cover, and ended every one of the eleven mutants below in
an error trace. The whole target, with the compilation of every copy, took
13 minutes.

The sanity mutants in the table are deliberate test bugs. Each is applied by
``sed`` to a copy of the model, and the run fails unless every copy ends in an
error trace. The counterexample of each is also the scenario of a top-level
test of section 5.1.

.. list-table::
   :header-rows: 1
   :widths: 22 34 20 24

   * - Mutant
     - Change
     - Expected result
     - Top-level test of the scenario
   * - end_ignores_credits
     - A router ends its streams before its output credits are back
     - Credit not home when idle
     - ``engine_reset_at_collective_end``
   * - poison_dropped_in_add
     - Add-and-forward drops the poison of its local operand
     - Wrong data at a sink
     - ``reduce_slverr_mid``
   * - abort_cancels_committed
     - Abort after the commit drops the collective
     - Flit outside a collective
     - ``abort_after_commit``
   * - failed_pu_stops_sending
     - A failed or cancelled PU sends nothing
     - Deadlock
     - ``reduce_slverr_mid``, ``allgather_slverr_mid``
   * - forward_keeps_credit
     - A forwarding router does not return the credit
     - Credit conservation fails
     - ``reduce_subsets``
   * - sink_waits_on_network
     - An all-gather sink waits until its own output channel has drained
     - Deadlock
     - ``allgather_full_buffers``
   * - source_waits_for_input
     - An all-gather member holds back its own block until it has received one
     - Deadlock
     - ``subset_reduce_then_allgather``
   * - engine_reset_skips_drain
     - The engine reset resets the routers without waiting for the collective
     - Flit or credit on a link at the reset
     - ``engine_reset_mid_collective``
   * - end_before_links_drain
     - The collective ends before its routers have ended
     - Flit left in a link
     - ``back_to_back_collectives``, ``subset_reduce_then_allgather``
   * - shift_resends_own_block
     - An all-gather passes on its own block instead of the received one
     - Wrong data at a sink
     - ``back_to_back_collectives``
   * - forward_item_waits_on_ended_o
     - A queued forward-only item waits for its router's present ``ended_o`` instead of the end of its own collective
     - Deadlock
     - ``collective_behind_forward_item``

A sink that waits for a single output credit does not deadlock at this
size, because a member passes on only what it has received and its own block
is one flit, so its output always holds a credit. The mutant therefore waits
for the whole channel to drain, and blocks longer than the credit depth are
left to ``allgather_full_buffers``.

The model leaves out the payload values (it tracks which routers' data a flit
holds), the 16-router ring, the shared channel of the two-PU ring and its
``stream`` bit, the mesh row and column shifts with three streams per router,
the local supply (DMA, the weight FIFO halves and the activation buffer
slots), more than one failure per collective, an abort and an engine reset of
the same collective, ``rst_ni``, more than two flits per stream and all
timing. The PU queue is cut down to one forward-only item of an ended
collective ahead of the current item, where the block allows three, and the
other work of a PU appears only as an arbitrary delay before it reaches an
item. The commit number and the count of ended collectives are not modelled
as counters. The model uses instead the fact that a queued item's collective
has ended on every router once a later collective has been committed, which
is what the count modulo 8 tells the PU.

Before the queue was added, the model ended a collective only when every PU
had reached its item and held one collective at a time, so it could not show
a forward-only item waiting on a later collective. A copy extended with a
second collective and a busy PU, with failures and aborts switched off,
reached that deadlock in 3,245 states under the old rule and found none in
8,803 states under the present one. That copy
is not part of ``make model-link``, whose own queue and the mutant
``forward_item_waits_on_ended_o`` check the same case.

The coupling of the two reduce directions through one in-order read port,
which stalls a split of the block into a first and a second half, lies in the
local supply, so it was found by working the case through and not by the
model. It is covered by ``reduce_skewed_start``. The command ring, barrier,
semaphore, retire and abort protocol has its own model (``make model-ring``),
cut down as its header states.

7 RTL mutants
=============

The RTL mutants are deliberate test bugs. ``scripts/mutants.py`` draws lines
with ``shuf`` from a fixed seed, gives each the first fault from a fixed list
of operators that applies, and adds a row to the table in ``dv/mutants``. The
table is committed before any run, and later draws only add rows. ``make
mutants`` applies each row to a copy of the repository and runs the unit test
named in its row. A mutant is killed when that test reports a failure or its
cycle watchdog fires. A build error or a wall-clock time-out is not a kill.

The table holds 30 rows, five for each unit: ``gn_pe`` and the array, the
buffers and common library, the DMA, the vector epilogue, the sequencer and
PU, and the control block. Rows M04 and M10 were dropped because their faults
do not build (an out-of-range loop bound and a truncated literal under
``-Wall``), and M31 and M32 were drawn in their place. Rows M01 and M28 left
the table because their lines are gone (the array's result register and the
buffers' corrected-error output were rewritten), and M33 (array) and M34
(buffers) were drawn in their place. Rows whose text moved keep their text
with the new line number.

Rows M35 to M46 were written by hand for the thermal governor and its gate
terms, not drawn. M35 to M40 change ``gn_thermal`` and run in CI against
``test-therm``. M41 to M46 change the read allowance, the step gate, the
cancel rule of the critical failure, the any-throttled counter and the duty
clamp, which only the top-level tests reach, so they are marked ``no`` and
run in ``make mutants`` only. ``make mutants-ci``
runs every row marked ``yes`` in CI through the test runner, so a listed
survivor is reported as a known failure. The outcome of the last CI run
(``make mutants-ci`` in ``.ci/run``) is given below.

=========== ========================================================================
Outcome     Rows
=========== ========================================================================
Killed      M03, M05 to M09, M12 to M16, M18 to M20, M22, M24, M25, M27, M29 to M32, M34
Killed      M02 and M26, after the control test gained the exact coalescing-timer
after new   check (``irq_timer``) and the reserved GEMM words 12 to 15 in
tests       ``illegal_forms``
Waived      M21 and M23, see below
Killed      M17, by the PU test's progress watchdog
Open        M11 and M33, listed in the known issues
=========== ========================================================================

The thermal rows were run one by one with ``scripts/mutants.py run --ids``.
M35 to M40 were killed by ``test-therm``, and M41 (read allowance) and M43
(step gate) by ``test-top``, M41 through the allowance assertion of the read
port. M45 (any-throttled counter) and M46 (duty clamp) were killed by
``test-top``, M46 in ``thermal_registers``. M42 and M44 were not run for lack of time, and M44, a cancel in the same
cycle as a critical flag, has no test that reaches it.

Two rows are waived as equivalent. M21 raises a loop bound in the DMA write
engine from ``lane < HbmStrbBits`` to ``lane <= HbmStrbBits``. The extra
iteration addresses strobe bit 64 of a 64-bit vector, which SystemVerilog
reads as zero and never writes, so the logic is unchanged. M23 replaces
``head_q + 1'b1`` by ``head_q + 2'b1`` in the PU work queue. The literal
``2'b1`` has the value 1, so the line is unchanged in function. Neither was
checked with eqy.
