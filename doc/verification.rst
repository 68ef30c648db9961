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
independently, and checks its vector operators against the same operators
computed in float64. The harder units have their own testbenches, each with its own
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
                     ``gn_pu_tile`` as the block, no C++ compiled) and on the layout top, and slang
                     ``-Weverything`` on both shipped tops. Every slang warning must match a line of
                     ``rtl/lint/slang_waivers.tsv`` (reason, option, file, source text), and a new
                     warning, a waiver that matches nothing or an undefined reason fails the target
``make test``        Every unit test and the CI set of the top-level tests (section 2.1), totalled
                     from their closing lines, with the failing cases of
                     ``dv/known_failures.txt`` reported as known failures
``make elab``        Yosys on the 16-PU ``gn_top`` and on the layout top, each block elaborated once
                     for all its instances: no unbound instance, latch, combinational loop, undriven
                     or multiply driven net, and no path through the PE or the vector lane from an
                     input to an output without a flop
``make mutants-run`` Every row of the RTL mutant table (section 7) but those marked ``waived`` or
                     ``proved``, each against its named case and, where that does not kill it, its
                     whole test (run by ``make test MUTANTS=ci``)
==================== =================================================================================

Verilator cannot flatten the 16-PU top within the memory of the build
machine, so it verilates the 16-PU top hierarchically with ``gn_pu_tile`` as
the block, once for lint and once for the ``GnCfgFull`` testbench. The
``GnCfgDual`` testbench is verilated in the same way, because a flat build
writes the evaluation code of each tile instance separately.

``make elab`` reads each shipped top with ``read_slang`` and the RAM macro
view. The blocks of a top are read as black boxes first and then elaborated
once each, with the parameters that all their instances carry (instances that
differ fail the run). On ``gn_top`` the blocks are the PU tile at
``GnCfgFull``, the PE and the vector lane. On the layout top they are the PE
and the vector lane, so its two tiles at ``GnCfgLayout`` are part of the top
module. The rest of each top, the shared control ``gn_ctl`` among it, is
elaborated into the top module, where the blocks are instances and wires.
Every module is then checked as follows.

* Every instance binds to a module and to ports that it has (``hierarchy -check``).
* No latch is left after ``proc``.
* No combinational loop, no used net without a driver and no net with two
  drivers (``check -assert``).
* No input port of the PE or of the vector lane reaches an output port
  without passing a flop.

``check`` sees a loop only inside one module, and the last check rules out a
loop through a PE or a lane. A loop through the boundary of a tile is seen in
the layout top, whose tiles are part of the top module, and not in
``gn_top``. A loop that only the ``GnCfgFull`` parameters would form at a tile
boundary is therefore not found by ``make elab``. The path check is not
applied to the tile, because its reset input reaches its ready outputs on
purpose (the ports are quiet in reset), and the search, which follows whole
nets, also reports paths from ``clear_i`` to ``perf_o`` that were not
resolved bit by bit.

The targets below run outside CI because of their run time or their tools.

================= ====================================================================================
Target            Content
================= ====================================================================================
``make model``    Murphi models (``make model-ring``, ``make model-link``), generated with rumur and compiled with
                  ``-O2 -mcx16``
``make formal``   SymbiYosys proofs (``make formal-dma``, ``make formal-link``, which also runs in
                  ``make test``)
``make regress``  Lint, elaboration, every unit test, every top-level test on both configurations,
                  ``make test-pu-layout``, ``make perf-dual`` and every mutant row (section 2.1)
``make perf``     The projection target on ``GnCfgFull`` alone (it also runs in ``make test``).
                  ``make perf-reduce`` runs the reduce target in the same way, and
                  ``make perf-reduce-dual`` the same block on ``GnCfgDual``
``make synth``    ORFS synthesis and OpenSTA of the PE, vector lane, special-function units, top-k
                  unit, array, shared control, reset tree of ``gn_top``, link router, collective
                  unit, accumulator buffer, VECTOR units and PU tile, with a search for paths
                  from an input port to an output port and the reset checks (recovery, removal
                  and the reset-gated ready paths)
``make mutants``  The one-line RTL mutants of section 7
``make coverage`` Line, branch and cover-property coverage of the ``GnCfgDual`` top-level tests
                  (section 8). ``make coverage-report`` prints the summary again from the last run
================= ====================================================================================

2.1 CI and regression sets
--------------------------

A CI run must finish within 30 minutes on 8 cores and within 150 CPU-minutes
(9,000 CPU seconds, user plus system time of every process of the run), so
that it also ends within the two-hour limit of CI on a 2-core machine.
``make test`` therefore runs the CI set, and ``make regress`` runs every test.
``make regress`` is run in every session that changes RTL and is recorded in
section 2.2. It fails on any failure not listed in ``dv/known_failures.txt``,
as ``make test`` does.

The top-level and PU cases that run in ``make regress`` only are listed in
``dv/tests/regress_only.txt``, one ``target case`` line each, in the format of
``dv/known_failures.txt``. The shard runner (``dv/tests/gn_run_shards.sh``)
takes the test list from the testbench (``--list``), leaves out the listed
cases unless ``SUITE=regress`` is set, which ``make regress`` does, and runs
each remaining test in a process of its own from one queue. A line that names
no test of its target fails the target. A new test is in CI until a line moves
it. The queue starts the tests that have no time from an earlier run first, in
table order, then the others by their CPU seconds of that run, longest first.
Each test keeps its log and CPU seconds under ``build/top/*/logs/tests``
(``build/pu/logs/tests`` for ``make test-pu``), and the target prints the CPU
seconds of its tests.

The table below gives the set that runs each group of tests.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Tests
     - ``make test`` (CI)
     - ``make regress``
   * - Unit tests, reference model and NumPy checks (section 4)
     - Every target but ``test-pu-layout``
     - Every target
   * - ``test-pu-layout`` (the PU testbench at D = 8, the second configuration of ``test-pu``)
     - No
     - Yes
   * - ``gn_top`` tests on ``GnCfgDual`` only (``make test-top``)
     - One case per feature and configuration, every case but those of the next table
     - Every case
   * - ``gn_top`` tests written for any PU count (54 tests)
     - On ``GnCfgDual`` unless the next table moves them, except ``perf_reduce``, which runs on ``GnCfgFull``
     - On both configurations
   * - ``perf`` (``GnCfgFull`` only)
     - Yes
     - Yes
   * - ``perf_dual`` (``make perf-dual``)
     - No
     - Yes
   * - Mutant rows not marked ``waived`` or ``proved`` (section 7)
     - Yes
     - Yes
   * - Mutant rows marked ``waived`` or ``proved``
     - No
     - No
   * - Equivalence proofs of the mutant rows marked ``proved`` (section 7.3)
     - Yes
     - Yes
   * - ``make lint`` and ``make elab``
     - Yes
     - Yes

The ``GnCfgDual`` cases below run in ``make regress`` only. CI keeps one
case per feature and configuration, with its error, backpressure and reset
cases, and every test starts from a random initial state
(``+verilator+rand+reset+2``). The cases moved are further seeds, shapes,
corner cases and variants of a feature whose CI case is named, and known
failures that run to their end.

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Case
     - Reason
     - Runs in CI instead
   * - ``random_full_rate_a``, ``random_full_rate_b``, ``random_backpressure_b``
     - Further seeds of the random GEMMs (20,512 cycles for ``random_full_rate_a``)
     - ``random_backpressure_a``, and the cycle bound at full rate in every GEMM test
   * - ``gemv_int8_small``, ``gemv_fp8``, ``dataflow_os_rule``, ``dataflow_is_override``
     - Further shapes, formats and dataflow choices of the GEMM
     - ``gemv_int8_os``, ``gemv_int8_is``, ``gemm_fp8_formats``, ``dataflow_is_rule``, ``dataflow_os_override``
   * - ``read_after_write_backpressure``, ``decerr_reserved_backpressure``, ``rst_in_traffic_backpressure``, ``engine_reset_mid_write_backpressure``, ``thermal_critical_mid_gemm_backpressure``
     - Backpressure variants beyond one per feature
     - ``random_backpressure_a``, ``slverr_weight_fifo_full_backpressure``, ``thermal_throttle_backpressure``, ``collective_backpressure``, ``gather_backpressure``, ``is_k_tiles_backpressure``
   * - ``slverr_two_pus_staggered``, ``errors_later_first``, ``gather_weight_err_early``
     - Further error orders
     - ``slverr_two_pus_one_command``, ``error_codes_two_pus``, ``watchdog_after_error``, ``gather_weight_err``
   * - ``perf_stall_result``
     - Second stall counter
     - ``perf_stall_weight``
   * - ``thermal_throttle_duty4``, ``thermal_throttle_m32``, ``thermal_duty_write_timing``, ``thermal_disable_while_set``, ``thermal_critical_idle``, ``thermal_critical_at_finish``, ``thermal_critical_during_abort``, ``thermal_critical_engine_reset``, ``thermal_critical_with_slverr``, ``thermal_critical_reduce_member``, ``thermal_counters_collective``
     - Thermal corner cases (section 5.2)
     - ``thermal_registers``, ``thermal_levels``, ``thermal_throttle_mid_gemm``, ``thermal_resets``, ``thermal_critical_mid_gemm``, ``thermal_counters``, ``thermal_sensor_silent``, ``thermal_reduce_throttled``
   * - ``collective_ragged``, ``reduce_exact_extremes``, ``reduce_converter_extremes``, ``reduce_one_direction``, ``reduce_two_pu_interleave``, ``subset_reduce_then_gemm``, ``collective_short_rows``, ``reduce_skewed_start``, ``collective_behind_forward_item``, ``back_to_back_collectives``
     - Further shapes, values and orders of the collectives
     - ``reduce_every_root``, ``reduce_subsets``, ``reduce_formats``, ``broadcast_placement``, ``allgather_cut_through``, ``shift_forms``, ``collectives_with_gemms``
   * - ``allgather_slverr_mid``, ``abort_before_commit``, ``collective_two_errors``, ``collective_ended_timing``, ``engine_reset_at_collective_end``, ``allgather_full_buffers``
     - Further error, abort and reset points of the collectives
     - ``reduce_slverr_mid``, ``abort_after_commit``, ``engine_reset_mid_collective``, ``rst_in_collective``, ``collective_illegal``, ``collective_watchdog``, ``allgather_poison_mid_block``
   * - ``gather_abort_in_flight``, ``gather_after_subset_reduce``, ``gather_chain``, ``gather_perf_dual``
     - Further X_GATHER cases, and the two-PU share of the projection, whose target is checked by ``perf``
     - ``gather_shapes``, ``gather_slverr_slice``, ``gather_engine_reset``, ``gather_backpressure``, ``gather_legality``, ``gather_weight_err``, ``perf`` on ``GnCfgFull``
   * - ``perf_reduce``
     - Second configuration
     - ``perf_reduce`` on ``GnCfgFull``
   * - ``is_k_tiles_k4096``, ``is_k_tiles_shapes``, ``dataflow_rule_example``, ``chunked_os_s_dual``, ``chunked_os_m8_k16384``, ``chunked_os_m32_k4096``, ``chunked_os_m5``, ``chunked_groups``, ``chunked_groups_short``, ``chunked_is_short``, ``is_long_k``, ``exactness_limit``
     - K tiles and chunked loads with long K or further shapes, up to 325,000 cycles per case by their bounds (section 5.4)
     - ``is_k_tiles_m8``, ``dataflow_rule_k_over_4d``, ``is_k_tiles_errors``, ``is_k_tiles_backpressure``, ``chunked_os_short``, ``chunked_errors``, ``chunked_backpressure``
   * - ``chunked_latency_200``
     - Second latency variant of the chunked loads
     - ``chunked_backpressure``
   * - ``policy_table_full`` (``GnCfgFull``)
     - The 16-PU build
     - ``policy_table_dual``
   * - ``reduce_sparse_then_reduce``, ``reduce_sparse_then_broadcast``, ``reduce_sparse_then_allgather`` (``GnCfgFull``)
     - The 16-PU build, with a REDUCE over every PU but PU 0 ahead of a collective over every PU
     - None
   * - ``vector_units_softmax``, ``vector_units_rmsnorm``, ``vector_units_layernorm``
     - Unit shapes of the longer row operators, whose bounds (``vector_bound`` of the model) add up to 33,858, 32,172 and 60,349 cycles
     - ``vector_units_softmax_block``, ``vector_units_topk``, ``vector_units_elementwise``
   * - ``vector_mul_gelu``, ``vector_edge_masked_elementwise``, ``vector_edge_squares_below``, ``vector_edge_fp8_input``, ``vector_edge_fp8_output``, ``vector_edge_int8_output``, ``vector_edge_bf16_overflow``
     - Further operators and edge values of the element-wise VECTOR forms
     - ``vector_mul_silu``, ``vector_edge_nan_elementwise``, ``vector_edge_subnormal``, ``vector_dequant``, ``vector_requant``
   * - ``vector_reset_offsets``
     - Engine reset at 41 points of a GELU's start, each followed by a GEMM and a GELU
     - ``vector_engine_reset``, ``vector_row_engine_reset``
   * - ``random_short_k``, ``errors_two_commands_backpressure``, ``vector_edge_inputs``, ``vector_units_rotary``, ``vector_rotary``, ``vector_rotary_cancel``, ``vector_illegal``, ``vector_rows_backpressure``, ``vector_slverr_read_layernorm``, ``vector_slverr_write_layernorm``, ``vector_kv_entry_column``, ``vector_kv_entry_pieces``
     - Known failures (``dv/known_failures.txt``) that run to their end, 3 to 20 CPU seconds each. The known failures that end at once stay in CI
     - ``vector_slverr_read``, ``vector_slverr_write`` and ``vector_row_slverr_read`` for VECTOR errors, ``vector_backpressure`` and ``make test-pu`` for VECTOR items under backpressure
   * - ``watchdog_item_start_sweep``, ``is_k_tiles_cancel_sweep``, ``thermal_is_k_tiles_sweep``
     - Further stop points and K lengths, 32 shapes, 23 points and five K lengths
     - ``watchdog_item_start``, ``is_k_tiles_cancel``, ``thermal_is_k_tiles``
   * - ``eng_reset_withdrawn_offer_sweep``, ``read_error_beside_critical_sweep``
     - Further reset delays and sensor offsets, 26 delays and 71 offsets on two layouts, about 48 CPU seconds each
     - ``eng_reset_withdrawn_offer``, ``read_error_beside_critical``
   * - The 29 ``*_profile2`` and ``*_host_stall`` cases listed in ``dv/tests/regress_only.txt``, ``perf_reduce_profile2``, ``vector_requant_profile2``, ``engine_reset_in_traffic_profile2``, ``errors_two_commands_host_stall`` and ``irq_coalescing``
     - Further GEMM, REDUCE, VECTOR, ring and error tests under HBM timing profile 2 or the host and MSI stalls (section 5.7)
     - ``gemv_int8_os_profile2``, ``registers_host_stall``, ``irq_coalescing_host_stall``

Every other test written for any PU count runs on ``GnCfgFull`` in ``make
regress`` only, because a 16-PU cycle costs about eight times the CPU time
of a two-PU cycle (``os_s_all_pus`` takes 1,578 cycles in both builds). The cases that only 16 PUs reach (routes over the 4x4 mesh,
subsets whose chain order differs from their index order, errors on PUs 3
and 12) are therefore checked in CI only as far as ``perf`` and
``perf_reduce`` reach them, and otherwise by ``make regress``.

The two last runs of ``.ci/run`` before this split, each on a fresh clone in
8 job slots with the 30 mutant rows then marked ``yes``, took 1,714 s and
12,385 CPU seconds, and 1,927 s and 13,146 CPU seconds (user plus system
time): lint 373 and 380, elaboration 1,050 and 1,118, and ``make test
MUTANTS=ci`` 10,962 and 11,648. CI now runs every row of the mutant table
(section 7), so elaboration and the ``GnCfgDual`` list were cut.

The table below gives each part that changed, measured one target at a
time from a clean build folder with an empty ccache of its own
(``CCACHE_DIR`` under the build folder). The machine was shared with other
builds and a regression, so the load average is given, and CPU seconds grow
with it.

================================= ========== ========== ========== ===============================================
Part                              CPU s      CPU s      Load       Measured by
                                  before     after      average
================================= ========== ========== ========== ===============================================
``make elab``                     1,050 and  481        26 to 29   ``.ci/run`` (before), ``make elab-gn_top`` and
                                  1,118                            ``make elab-gn_top_layout`` (after)
``make elab-gn_top``              not taken  266        26 to 29   ``make elab-gn_top``
``make elab-gn_top_layout``       not taken  215        26 to 29   ``make elab-gn_top_layout``
``GnCfgDual`` CI tests            1,089      545        20 to 29   ``make test-top TOP_SHARDS=2`` (its CPU line),
                                  (181)      (112)                 the moved cases by ``gn_tb --test`` one by one
``GnCfgDual`` testbench build     707        unchanged  21 to 41   ``make -j2 build/top/dual/tb/gn_tb``
================================= ========== ========== ========== ===============================================

The PE and the vector lane are now elaborated once per top instead of once
per instance (1,024 PEs and 16 lanes in the tile of ``gn_top``, 128 PEs and
32 lanes in the layout top). The ``GnCfgDual`` cases
moved to ``make regress`` are the 69 of the table above, of which the known
failures that run to their end and ``random_full_rate_a`` carried 164 CPU
seconds. The testbench builds were checked for a second build of the same
design and for optimization spent on code that runs once. The model and
scoreboard objects are shared, the constructor and settle code of the large
builds is compiled with ``-O0``, and the two ``gn_top`` builds differ in the
parameters of their tile, so no build was removed. ``make lint`` was not
changed.

The unchanged parts were last measured one target at a time at a load of
about 25 without ccache (``make test-pu`` 871, ``make test-array`` 340,
``make test-mem`` 285, ``make test-ctl`` 235, ``make test-link`` 220, ``make
test-dma`` 143, ``make test-py`` 130, ``make test-vec`` 112, the model
programs 58, ``make test-vec-sfu`` 66, ``make test-vec-topk`` 36, the other
unit targets 55, the ``GnCfgFull`` build 576, and ``perf`` with
``perf_reduce`` 387 in the first CI run), and ``make mutants-prove`` took 196 s
in the last CI run. On these figures, lint, elaboration and ``make test``
without the mutants add up to about 5,800 CPU seconds (5,600 without ``make
mutants-prove``). In the last two CI runs the tests without the mutants took
about 9,000 CPU seconds, more than the same parts measured one at a time,
because eight jobs share the memory bandwidth and the caches. Applying the
savings of the table to the last run instead (1,181 CPU seconds) puts this
part of a CI run at about 9,300 CPU seconds, above its share of 5,500, before
the mutant rows, for which section 7 aims at about 2,500. The run is not yet
within its budget of 9,000 CPU seconds, which the Known Issues list. The
largest parts left are ``make test-pu`` (its testbench cannot yet list its
cases, so its CI set cannot be named), the two ``gn_top`` testbench builds and
the unit testbench builds.

On 2 cores the run is bound by its total CPU time rather than by one chain of
jobs. The longest chain is the ``GnCfgFull`` build (576 CPU seconds,
compiled with two jobs of its own) followed by ``perf`` and ``perf_reduce``
(387), about 16 minutes, which ends long before the other work. At about
9,300 plus 2,500 CPU seconds the run needs about 98 minutes on 2 cores,
assuming the CPU seconds of the 8-core run. That meets the 100 minutes with
almost no room, and only if the mutant rows stay near 2,500. On 8 cores the
last run took 1,927 s with 1,181 CPU seconds more of this part and 30 mutant
rows, so the 30 minutes depend on the wall time that the whole mutant table
adds.

The release that put every mutant row into CI was measured four times with
``.ci/run`` on fresh clones with an empty home directory. The table gives the
runs. Only the last two ran on the whole machine alone.

============ ========== ============ ========= ====================================================
Commit       Cores      Wall         CPU s     Note
============ ========== ============ ========= ====================================================
a27e1dc      2          5,832 s      7,579     ``taskset -c 0,1``. The ``GnCfgFull`` build was
                                               stopped by the out-of-memory killer while the next
                                               run shared the machine, so ``perf`` and
                                               ``perf_reduce`` did not run, and the four attention
                                               unit tests printed no closing line
b1815d1      6          1,805 s      8,354     ``taskset -c 2-7``, beside the run above. Four
                                               mutant rows whose cases no longer killed after the
                                               vector units were retimed ran their whole target
                                               (about 1,000 CPU s), and M842 survived
e3673c3      8          1,259 s      8,025     Lint 200, elaboration 424, ``make test
                                               MUTANTS=ci`` 7,401 CPU s, of which the mutant table
                                               3,906. A new PU case had shifted the seeds of the
                                               cases behind it, so ``vector_softmax_edges`` failed
                                               and three rows ran their whole target
9ac73ea      8          1,251 s      8,695     Passed. Lint 222, elaboration 474, ``make test
                                               MUTANTS=ci`` 7,998 CPU s, of which the mutant table
                                               3,939: 263 rows, 254 killed, 3 proved, 2 waived,
                                               4 survived (4 listed)
0db396c      8          1,781 s      8,306     Beside ``make regress`` on the same machine.
                                               Lint and ``make test MUTANTS=ci`` passed (7,804
                                               CPU s, of which the mutant table 3,794: 263 rows,
                                               255 killed, 2 proved, 2 waived, 4 survived, all
                                               listed). The out-of-memory killer ended the
                                               elaboration of ``gn_top``, so the run failed;
                                               ``make elab`` alone on the same commit passed
51f7b7b      4          2,121 s      7,096     Passed, with ``JOBS=4`` beside ``make regress``
                                               (four slots) on the same machine, from a fresh
                                               clone with an empty home directory. Lint 182 CPU
                                               s, elaboration 399, ``make test MUTANTS=ci`` 6,512,
                                               of which the mutant table 3,200: 263 rows, 255
                                               killed, 2 proved, 2 waived, 4 survived (4 listed).
                                               The wall time is not the 8-core figure
============ ========== ============ ========= ====================================================

The faults found by these runs were fixed in the commits after them: cases
named for the rows that had run whole, the closing lines of the attention
tests, M842 killed by ``vector_rotary_write_stall``, and the new case moved
to the end of the PU list with the stimulus it was written on.

2.2 Regression runs
-------------------

Every ``make regress`` run of a session that changes RTL is recorded below
with its commit, its date and the closing counts of the test runner (passed,
failed, known failures) and of the mutants (killed of all rows).

=========== ========== ========= ======== ========= ===============
Commit      Date       Passed    Failed   Known     Mutants killed
=========== ========== ========= ======== ========= ===============
b47884e     2027-01-04 8,582,587 0        76        258 of 267
68cd029     2026-12-23 8,605,799 1        46        258 of 267 (CI)
d43c098     2026-12-23 3,446,424 0        70        stopped
51f7b7b     2026-12-23 355       0        64        CI run only
b494288     2026-12-23 8,590,582 0        74        255 of 263
f7f8a3f     2026-12-23 see below 2        70        not reached
c7e87a6     2026-12-23 see below 0        69        stopped
6e7f35b     2026-12-21 see below 1        18        49 of 51 run
46f68bb     2026-12-21 see below 0        see below 19 of 21 run
SOFTMAX     2026-12-21 see below 0        see below see below
ded628f     2026-12-21 stopped   none     none      none
=========== ========== ========= ======== ========= ===============

``make regress`` ran whole on b47884e, the landed head of the release that
added the layout flow, before the output rounding of wide results took the
side of their exact value, with four job slots at low priority beside other
builds. Lint, elaboration and
every target finished with no failure outside the list: ``test-pu`` (210),
``test-pu-layout`` (144, ``vector_softmax_reset`` listed), the ``GnCfgDual``
list (215 passed, 63 listed), the ``GnCfgFull`` list (59 of 59),
``perf_dual``, ``make mutants-prove`` (2 rows) and the mutant table (258
killed and the 5 listed survivors). This covers the cases that the paragraph
below names as not run on that RTL.

On 7eac064, whose wide results take the side of their exact value and
saturate, the CI run of section 2.1 ran from a fresh clone with an empty
home and passed every stage: lint, elaboration, the CI set with 8,582,527
checks passed, 0 failed and the listed failures, and the mutant table (258
killed, 2 proved, 2 waived, the 5 listed survivors). It took 1,636 s and
11,227 CPU s, above the budget of 9,000 CPU s. ``make regress`` was not run
on this RTL, so its regress-only cases, ``test-pu-layout`` as a whole,
``perf_dual`` and the whole targets of the listed survivors did not run on it.

Before that run, ``make regress`` had not been run on the RTL of the release that added the
layout flow and registered the ports of the control, the buffers, the row
engine, the VECTOR pass, the DMA, the gather unit and the sequencer, so the
regress-only cases of ``test-pu`` and of the ``GnCfgFull`` list,
``test-pu-layout`` as a whole, ``perf_dual`` and the whole targets of the
listed mutant survivors did not run on it. The CI run of section 2.1 ran
twice from a fresh clone with an empty home. The first, on the merged RTL
before two fixes, passed lint and elaboration and every target of the CI
set but two: ``test-mem`` failed three checks of the weight FIFO's readies,
after which that FIFO's readies were restored, and mutant M802 survived and
is listed. ``test-pu`` passed 203 cases, ``test-top`` 113 with 39 listed,
``test-top-full`` 2, and the mutant table ended with 258 killed, 2 proved,
2 waived and 5 survivors. That run took 2,354 s and 14,873 CPU s on a host
shared with other builds. The second run, on 7bbcfe2 (the RTL, testbench
and Makefile of this release, before its last document changes), passed
every stage: lint, elaboration, 26 test targets with 8,582,276 checks
passed, 0 failed and 51 listed failures, among them ``test-pu``, ``test-top``,
``test-top-full``, ``test-mem``, ``test-gate`` and the mutant table (258
killed, 2 proved, 2 waived, the 5 listed survivors). It took 1,957 s and
11,831 CPU s, above the budget of 9,000 CPU s, on a host that ran
synthesis and layout jobs at low priority beside it, so the figure is no
measure of the CI machine.

On 68cd029, the head of the changed RTL, the CI run of section 2.1 ran from
a fresh clone with an empty home beside that session's last builds. Lint and
elaboration passed, and every target of the CI set passed with its listed
failures (``test-top`` 113 passed and 39 listed, ``test-pu`` 203, ``test-ctl``
one listed, ``test-pu-known`` its 6), among them ``test-vec-dot2`` and the new
ROTARY and activation cases. The mutant table ended with 258 killed, 2 proved,
2 waived and the 4 listed survivors, and row M402 failed as "line gone",
because the element-wise pass no longer names ROTARY in the line that it
changes. The row's text was moved to the new line, which keeps its fault
(no residual for ADD), and run alone afterwards it was killed by
``vector_add_formats``. The run took
2,604 s and 17,369 CPU s on a host shared with other builds, so it is no
measure of the 8-core CI time or of the CPU budget. ``make regress`` did not
run on this RTL.

``make regress`` ran on d43c098, the landed head at the start of the
session that made ROTARY a wide result, mended the activation unit's flush
and registered the row engine's input format, with four job slots at low
priority beside that session's builds. Lint, elaboration and all 25 test
targets finished: every unit test, ``test-pu`` (207 cases, the regress-only
ones among them), ``test-pu-layout`` (141 passed, ``vector_softmax_reset``
listed), ``test-pu-known`` (its 6 listed cases), the ``GnCfgDual`` list (213
passed, 63 listed), the ``GnCfgFull`` list (59 of 59), ``perf_dual`` and
``make mutants-prove`` (2 rows), with no failure outside the list. These
cover the regress-only cases that had not run on the wide-result RTL of
51f7b7b, which d43c098 carries unchanged. The mutant rows had started three
builds when the run was stopped to free the machine for the CI run of the
changed RTL, so no row finished in this run.

``make regress`` ran whole on b494288, the landed head at the start of the
session that made the wide vector results and the cancel rules, with six job
slots in 5,363 s beside that session's smaller builds. Lint, elaboration and
all 26 targets finished: every unit test, ``test-pu`` (202), ``test-pu-layout``
(136, with ``vector_softmax_reset`` listed), the ``GnCfgDual`` list (205
passed, 63 listed), the ``GnCfgFull`` list (59 of 59), ``perf_dual`` and
``make mutants-prove``. The mutant rows ended with 255 killed, 2 proved, 2
waived and the 4 listed survivors, whose whole targets ran. It is the first
run of the table to finish in ``make regress``. It ran on the RTL before that
session's changes. A second run meant for the changed RTL checked out
b494288 again by mistake and was stopped, so ``make regress`` did not run
whole on the changed RTL.

On 51f7b7b, the head of the changed RTL, the CI run of section 2.1 ran lint,
elaboration, the CI set and every mutant row (255 killed, 2 proved, 2
waived, 4 listed survivors). Beside it, ``SUITE=regress`` ran the
``GnCfgDual`` list whole (213 passed, 63 listed), ``test-pu-layout`` (141
passed, ``vector_softmax_reset`` listed) and ``perf_dual`` (8,954 cycles
against its bound of 9,136), 355 passed and 0 failed in all. The regress-only
cases of ``test-pu`` and of the ``GnCfgFull`` list and the whole targets of
the four listed mutant survivors did not run on this RTL.

``make regress`` ran whole on f7f8a3f, the head of the RTL of its release,
in a fresh clone with six job slots beside a CI run. Lint and elaboration
passed. Every unit test passed but ``test-model``, whose thermal timeline
check still expected the reset release of two cycles (fixed in the test
program, after which ``make test-model`` passed 1,001 checks). ``test-pu``
passed 202 cases, ``test-pu-layout`` 136 with ``vector_softmax_reset`` as a
listed failure, ``test-pu-known`` failed its 6 listed cases, the
``GnCfgDual`` list passed 205 cases with 63 listed failures, the
``GnCfgFull`` list passed all 59 cases, and ``perf_dual`` took 8,954 cycles
against its bound of 9,136. ``make mutants-prove`` failed M885, whose
proof found a difference on the wide EXP output that the same release added.
The row was changed to run by its case, and a new check of ``test-vec-sfu``
kills it (section 7). The run was stopped in its mutant rows, with 14
rows started and none finished, because the kernel's out-of-memory killer
had stopped the elaboration of the CI run beside it. So the whole targets of
the listed mutant survivors, the waived rows and every row's fallback were
not run on this release by ``make regress``. The CI runs of the release run
every row that is not waived or proved by its named case (section 2.1).

The run on c7e87a6, the head at the start of the same session, was stopped
in its mutant rows to free the machine for the run above. Before that every
unit test passed, ``test-pu`` passed 190 cases, the ``GnCfgDual`` list 187
with 62 listed failures, the ``GnCfgFull`` list all 51, and ``perf_dual``
took 8,954 cycles. ``test-pu-layout`` passed 135 cases and failed
``vector_softmax_reset``, which was not listed and is now a known failure
with the fault of ``vector_softmax_edges_seed164``.

The run on 6e7f35b did not finish within its session, so its runner printed
no closing count, and the figures above were read from the logs of the
targets and of each mutant copy. Every unit test of the CI set passed as in
the CI run of the same commit. ``test-pu-layout`` passed 80 cases and failed
``vector_add_formats``, which was not listed and is now a known failure. The
``GnCfgDual`` list ran all 172 cases (the CI set and the regress-only cases),
of which 155 passed and 17 failed, all listed, and the ``GnCfgFull`` list ran
50 cases, of which 49 passed and ``vector_pu_masks`` failed as listed.
``perf_dual`` was not reached. Of the 134 mutant rows, 51 had finished when
the figures were taken: 49 killed, M11 survived (open, listed) and M23
survived (waived). The other 83 rows were not run to the end.

``make regress`` was not run whole on 46f68bb, the release with the row
engine, ROTARY, the KV entry layouts, IS across K tiles and the POLICY 0
table, because it takes more than an hour on 8 cores, longer than the
time left before the release. Its parts that the CI run of the same RTL does not cover were
run in order of risk, and only these are recorded. ``make test-pu-layout``
passed 113 cases with 5 listed failures (the ROTARY bound cases) and no
other failure. The regress-only top-level cases ``is_k_tiles_k4096``,
``dataflow_rule_example`` and ``vector_units_rmsnorm`` passed, and
``is_long_k``, ``exactness_limit``, ``chunked_os_m5``,
``vector_units_layernorm`` and ``vector_rows_backpressure`` failed as
listed, each run alone on the ``GnCfgDual`` testbench. Of the new mutant
rows that had not been run to the end, 27 were started: M810, M812,
M814, M816 to M824, M827, M843 and M845 to M849 were killed, M806 and
M808 survived (Known Issues, section 4), and M825, M826, M828, M829, M873
and M874 were stopped before they ended. M879 and M880 were not started.
The ``GnCfgFull`` list, ``perf_dual``, the other regress-only cases and
the other mutant rows were not run on this release.

``make regress`` was not run whole on the release that added SOFTMAX (the last
row of the table), the mutant proofs and the fix of the critical flag at the
take either. Its parts were run as follows. ``make test-top-full
SUITE=regress`` ran on the RTL of the previous release (commit 53071e7, which
changed only the mutant table) and passed all 51 cases, ``vector_pu_masks``
among them, which then left the known failures (8,962 CPU seconds, 2 h 15 min
at low priority on a shared machine). On the RTL of this release, the
``GnCfgDual`` CI list and ``make test-pu`` ran in CI (section 2.1). Mutant
rows were run one at a time with ``scripts/mutants.py run --ids``: 88 rows of
the control, DMA, buffer, link, thermal and vector units (all killed but M885,
since proved equivalent), 18 rows of the sequencer, the collective unit, the K tiles and
the top level (all killed), 21 vector rows of the PU (all killed but M762 and
M802) and the new M886 and M887 (killed). After the CI run, the new SOFTMAX
rows M900 to M929 and rows M402, M404 and M405 were run in copies of their own
(28 of 33 killed, M900, M903, M905, M914 and M918 survived, section 7).
``test-pu-layout``, ``perf_dual`` and the regress-only ``GnCfgDual`` cases
were not run on this release. The first partial runs of the schema copy are
described in section 7.1.

``make regress`` was started on ded628f, the head at the start of the
session that built the whole-table mutant flow, the attention units, the
selection table and the retimed vector units. Its elaboration of ``gn_top``
was ended by the kernel's out-of-memory killer while other builds shared the
machine, and the run was stopped before its tests ran, so it has no counts.
No whole ``make regress`` ran on the RTL of that release. Its CI set ran
three times on fresh clones (section 2.1), and every mutant row ran there by
its case. The regress-only cases, ``test-pu-layout``, ``perf_dual``, the
``GnCfgFull`` list and the whole targets of the four listed mutant survivors
were not run on it.

3 Cover points
==============

The cover points below come from the corner cases of the requirements and
from the review findings. Each is assigned to the tests meant to hit it.
Section 8.4 says which of them ``make coverage`` counts.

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
     - ``illegal_command`` and ``collective_illegal`` (test-top), ``illegal_forms``, ``unknown opcode``, ``reserved header bit``, ``policy_table`` and ``moe_legality`` (test-ctl)
   * - CP11
     - Every opcode and GEMM form that completes UNSUPPORTED
     - ``unsupported`` (test-top), ``abuf_limit_unsupported`` (test-pu), ``policy_table`` and ``moe_legality`` (test-ctl)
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
     - ``reduce_every_root``, ``reduce_subsets`` (test-top, test-top-full); router streams alone in ``coll_config`` (test-ctl)
   * - CP30
     - Collective blocks that are not a multiple of the flit, and REDUCE rows that start on either pseudo-channel
     - ``collective_ragged`` (test-top, test-top-full)
   * - CP31
     - HBM error on one member in mid-REDUCE and in mid-all-gather, poisoned flits reaching ROOT or a member
     - ``reduce_slverr_mid``, ``allgather_slverr_mid`` (test-top, test-top-full), make model-link
   * - CP32
     - Abort with a committed collective in flight, and engine reset in mid-collective
     - ``abort_after_commit``, ``abort_before_commit``, ``engine_reset_mid_collective`` (test-top, test-top-full), make model-link; the control side in ``coll_abort_before_commit``, ``coll_abort_after_commit`` and ``coll_eng_reset`` (test-ctl)
   * - CP33
     - A collective commits in the cycle after the previous one ends on every router, with changed roles
     - ``back_to_back_collectives``, ``subset_reduce_then_gemm`` (test-top, test-top-full)
   * - CP34
     - REDUCE partials near plus and minus 2^51, sums at the wrap limit, every OUT_FMT
     - ``reduce_exact_extremes``, ``reduce_formats``, ``reduce_converter_extremes`` (test-top, test-top-full), test-py
   * - CP35
     - Reduce target within 1,200 cycles
     - ``perf_reduce`` (test-top-full, make perf-reduce)
   * - CP36
     - A collective committed while a non-member PU has not yet reached its forward-only item of the previous one
     - ``collective_behind_forward_item`` (test-top, test-top-full), make model-link; the commit against ``ended_o`` in ``coll_commit`` (test-ctl)
   * - CP37
     - REDUCE with one direction empty, and both streams interleaved on the two-PU channel
     - ``reduce_one_direction`` (test-top, test-top-full), ``reduce_two_pu_interleave`` (test-top)
   * - CP38
     - Collectives limited by 64 outstanding reads per port, and SHIFT with cut-through forwarding
     - ``collective_short_rows``, ``allgather_cut_through`` (test-top, test-top-full)
   * - CP39
     - Watchdog expiry, two HBM errors on different PUs and an ABORTED record of a collective
     - ``collective_two_errors`` (test-top, test-top-full); the control side in ``coll_watchdog`` and ``coll_error_merge`` (test-ctl), ``collective_watchdog`` (test-top, test-top-full)
   * - CP40
     - Poison from the middle of a passed-on block, and ``ended_o`` timing at the commit
     - ``allgather_poison_mid_block``, ``collective_ended_timing`` (test-top, test-top-full). Both see the case only through results, records and link-poison reports
   * - CP41
     - Vector rows fully masked and with one valid element, logits near the FP32 limit and infinite, large logits whose FP32 step exceeds the EXP range (single logits, pairs and rows from 2^20 to 2^120 at SCALE 0.1, 1/sqrt(128) and 0.7), masked TOPK experts, NaN softmax states of two encodings, subnormal inputs and exponentials, FP8 E4M3 at and past 448, INT8 saturation, FP8 and INT8 outputs on a rounding tie after the FP32 product, norm rows at the ends of the range of the accuracy target, and rows outside it. Activations of SILU, GELU and MUL with ACT 1 and 2 that are subnormal or below the FP32 range, at the clamps of EXP and EXPW, times large, tiny and infinite X2. Wide results below the FP32 range: RMSNORM products ``x_i (x)w g`` in the subnormal range times ``P[i]`` up to 2^127, and FP8 and INT8 outputs at OUT_SCALE from 2^100 to 2^127 of results in the FP32 subnormal range. ROTARY results beyond the FP32 range (the row of section 9.2.6 at FP8 2^-126 and INT8 2^-123), ROTARY products in the FP32 subnormal range under OUT_SCALE up to 0x7F7FFFFF, and ROTARY ``q`` just below the FP32 overflow threshold
     - test-vec-accuracy on the reference model, the masked TOPK experts also at the top-k unit (test-vec-topk), ``vector_edge_inputs`` (test-top, listed as failing until the VECTOR RTL is merged) and ``vector_mul_act_underflow`` (test-top). The wide results also in ``vector_rmsnorm_subnormal_products`` and ``vector_wide_fp8_scale`` (test-top) and ``vector_wide_results`` (test-pu), and the ROTARY ones in ``vector_rotary_beyond_fp32`` and ``vector_rotary_subnormal_products`` (test-top) and ``vector_rotary_wide`` (test-pu)
   * - CP42
     - The LayerNorm row of 5,118 ones, one ``1 + 2^-7`` and one ``1 - 2^-8``, and rotary products that nearly or exactly cancel
     - test-vec-accuracy on the reference model, ``vector_edge_inputs`` (test-top, listed as failing until the VECTOR RTL is merged)
   * - CP43
     - Every thermal level entered and left through its release threshold, and a reading held between RELEASE and SET
     - ``thermal_levels``, ``thermal_throttle_mid_gemm``
   * - CP44
     - Throttle entered and left during a GEMM and during a REDUCE, at duties 4 and 8
     - ``thermal_throttle_mid_gemm``, ``thermal_throttle_duty4``, ``thermal_throttle_backpressure``, ``thermal_reduce_throttled``
   * - CP45
     - Critical temperature during a work item and on an idle PU, and recovery
     - ``thermal_critical_mid_gemm``, ``thermal_critical_idle``
   * - CP46
     - Every counter of section 5.2 after a workload with every record status
     - ``thermal_counters``
   * - CP47
     - ATTENTION on a GQA group at contexts 1, 255, 256, 257 and 32,768, and on an MQA group of 64 and 80 heads at contexts 1 and 32,768
     - test-py and test-model on the reference model. The top-level tests of section 5.3 are not yet written
   * - CP48
     - ATTENTION heads fully masked, with one valid token, with a length past CTX, logits near the FP32 limit and FP8 Q, K and V at saturation and NaN codes
     - test-py and test-model on the reference model. The top-level tests of section 5.3 are not yet written
   * - CP49
     - An HBM error response on a K and on a V burst, an abort while MQA bursts wait at RREADY low, an engine reset in mid-ATTENTION and during its output writes, and ATTENTION followed at once by a GEMM that changes shape and dataflow
     - Section 5.3, not yet written
   * - CP51
     - Every attention interlock of Microarchitecture section 7.6 taken, with round-robin grants withheld and scrubs queued
     - ``attention_interlocks`` (section 5.3), not yet written
   * - CP50
     - KV cache entries written by VECTOR (Y_LAYOUT 1 and 2) and by GEMM, then read by the next ATTENTION on the same PU
     - Placement and strobes on the reference model in test-model. ``attention_after_kv_write`` (section 5.3) is not yet written
   * - CP52
     - IS with K > C in each shape, with a narrow last output tile and a last K tile of fewer panels
     - The ``ktile_`` cases of test-pu, ``is_k_tiles_m8``, ``is_k_tiles_shapes`` and ``is_k_tiles_k4096`` (section 5.4), and test-model on the reference model
   * - CP53
     - Chunked activations in OS and IS, with M of 5, 8, 16 and 32 and a last chunk of one column
     - test-model on the reference model, ``chunked_os_short``, ``chunked_is_short`` and ``chunked_os_m5`` (section 5.4, failing until the RTL builds chunked loads)
   * - CP54
     - A chunk load held for its half while the weight FIFO is full, and weight bursts held by the per-chunk hold rule
     - ``chunked_latency_200`` (section 5.4) sees RREADY held on weight beats but not the hold itself, which only the planned unit case ``chunk_hold_rule`` can observe
   * - CP55
     - Every product at the largest magnitude and one sign at K = 16384, OS and IS, M = 8 and 32
     - test-model on the reference model, ``ktile_k16384_fp8_max`` and ``ktile_k16384_int8`` (test-pu), which take IS at M = 4, the largest M whose X fits without chunks, and ``exactness_limit`` (section 5.4, ``make regress``)
   * - CP56
     - Error, abort and engine reset in each chunk and during an accumulating drain
     - ``is_k_tiles_errors`` and ``chunked_errors`` (section 5.4) place errors in a later K tile, on a chunk read of X and in a weight segment of chunk 1, and an engine reset in a K-tiled and in a chunked item. No case targets an accumulating drain
   * - CP57
     - A chunked GEMM with more than four output tiles, run in groups that read X once each
     - test-model on the reference model, ``chunked_groups_short`` and ``chunked_groups`` (section 5.4). ``chunked_os_s_m32`` is not written
   * - CP58
     - SOFTMAX on the row engine: a row maximum decided by the residual of two equal products, an infinite maximum with one and two elements equal to it, a row of -inf logits, a NaN logit, a valid length of 0 and past COLS, units of 16 to 1 rows, output groups held by the lanes, and a stop while rows are in the maximum, sum and output passes
     - ``vector_softmax_formats``, ``vector_softmax_edges``, ``vector_softmax_pairs``, the eight ``vector_softmax_bound_*`` cases, ``vector_softmax_backpressure``, ``vector_softmax_read_error``, ``vector_softmax_cancel`` and ``vector_softmax_reset`` (test-pu)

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
     - Encoder and decoder, flop FIFO, weight FIFO, activation buffer with three clients and accumulator buffer with thirteen (eight of them priority ports), each against its own model with ECC injection, with corrected-lane counts, scrubbing of corrected words and the longest arbitration wait against its stated bound. The accumulator buffer also runs 512 lane reads of one vector slot's four banks on port 10 beside whole-word landing writes of the other slot on ports 8 and 9, which must finish in 512 cycles with no wait, and ``scrub_queue_limit``, in which three round-robin reads of corrected rows queue three scrubs in bank 0 while a priority port holds the bank (the queue state is read through VPI and must reach exactly three, the bound of ``a_scrub_bound``), and a priority read counts a corrected lane at each read and queues no scrub
   * - test-array
     - Systolic array at D = 32 and D = 8
     - ``os_int8_isolated``, ``os_fp8_isolated``, ``is_int8_isolated``, ``is_fp8_isolated``, ``quarter``, ``long_k_maximum``, ``os_backpressure``, ``drain_overlap``, ``is_resume``, ``switch_pairs``, ``random_mix``, ``random_mix_bubbles``, ``reset_mid_tile``, ``short_k_overlap`` (OS tiles of ``R + D - 1`` steps back to back, tiles of 8 steps whose last steps must be exactly ``R + D - 1`` cycles apart, and 24 short tiles of mixed shapes under result backpressure)
   * - test-dma
     - Stream DMA and read tracker
     - ``weight_stream``, ``reserved_landing``, ``mixed_outstanding``, ``read_throughput_150``, ``read_throughput_200``, ``write_coalesce``, ``write_throughput``, ``write_sparse_pieces`` (one W beat per cycle for 32-byte pieces at a 64-byte stride, 64-byte pieces at a 128-byte stride and pairs of 64-byte pieces at a 256-byte stride), ``read_after_write``, ``read_error_fifo_full``, ``reserved_decerr``, ``write_error``, ``abort_mid_traffic``, ``reset_mid_traffic``, ``abort_withdraws_descriptor`` (a descriptor that waits for room is withdrawn in the cycle of the abort, after zero to five cycles of waiting, then a clean item), ``short_rows`` (reserved rows of 64 to 192 bytes at 128 bytes per cycle, with the issue pacing), the tracker properties in simulation, and the collective block reads through a real weight FIFO: ``coll_random`` (40 random shapes, strides and bases in both modes, random HBM latency and AR stalls, random flit backpressure), ``coll_shapes`` (an idle stream, one-beat chunks, rows ending mid-beat, the longest rows), ``coll_rate`` (one flit per cycle per stream and the last flit within ``Lr + max(F, Tr) + 16``), ``coll_own_half`` (one stream held while the other completes), ``coll_slverr``, ``coll_decerr``, ``coll_abort``, ``coll_with_gemm`` (a GEMM item and a collective read in both orders), ``coll_ecc`` (a corrected and an uncorrectable FIFO error) and ``coll_reset``. Each checks every chunk read as one burst with ARID 0, every beat read once, and each flit's data, lane mask and ``last`` against a model of the walk
   * - test-vec
     - GEMM epilogue
     - Random and edge-value vectors for every DTYPE and OUT_FMT against an independent model of the epilogue, with half of the operand vectors given as FP32 lane inputs that pass the fixed-point converter, as VECTOR items use them
   * - test-vec-sfu
     - Special-function units and the FP32 adder
     - EXP, RECIP and RSQRT against the reference model's functions and the adder against host FP32 addition, bit for bit, on about 930,000 inputs: every pair of 42 special values (zeros, subnormals, the normal and infinite limits, NaNs, the EXP range limits and the edges of its subnormal and zero results), every table segment start and its neighbours in several binades, EXP arguments whose ``T`` lies on a segment edge, and random operands over the whole range and the working ranges, with valid gaps and resets in mid-stream. Every result must arrive exactly ``SfuLatency``, ``RsqrtLatency`` or ``FaddStages`` cycles after its input, nothing may come out without one, and the two latencies must be the 12 and 8 cycles of the Microarchitecture, section 7.5. The test fails if a result class (subnormal, infinite, zero, NaN, with no subnormal class for RSQRT, which has none) or one of the 128 table segments of a function is never reached, and if the dependent chain of the last GELU or SILU pass exceeds ``Lt``. EXPW is checked on the unit's wide output against the model on about 40,000 arguments down to -260, and the test fails unless results below 2^-126 and the lower clamp are both reached. SIGMOIDW, SILU and GELU of about 9,000 arguments are composed from the design's EXPW, adder and RECIP with the wide products and the final rounding done by the testbench, and must match the model's compositions to the bit. The target also checks the committed table package against its generator
   * - test-vec-topk
     - Streaming top-k unit
     - Rows of 1 to 64 experts with K from 1 to 8, valid lengths shorter than COLS (the experts past them sent masked or not sent), -inf, +inf and NaN logits, scaled logits past the FP32 range and below it, equal pairs and pairs with equal ``s`` and different ``e``, candidates in random index order in a fifth of the rows, and rows left without an end. The cases are ``back_to_back`` (each row start with its first candidate and each row end with its last, every result taken at once, which must cost no input cycle), ``random_gaps``, ``long_stalls`` (results held 97 % of the cycles), ``special_values``, ``reset_mid_row`` (a reset in mid-row in about one row of 40), ``directed`` (16 fixed rows four times), ``signed_zero`` and ``signed_zero_spec``. Each case starts from random flop contents and a reset, and drives noise on every idle input field. The K entries of every row are checked against ``vec_topk`` of the reference model (index, ``s`` and ``e``) and ``K'`` against its count of ranked experts. ``signed_zero`` checks rows that mix +0 and -0 against the model, and ``signed_zero_spec`` checks the same rows against the pair order of the interface specification (section 9.2.3) written out in the test. Every result must appear exactly two cycles after its row end, or one cycle after the previous result is taken if that is later, and the input may wait only behind a row end with two results held
   * - test-vec-dot2
     - Exact two-product unit of ROTARY (``gn_vec_dot2``)
     - ``dp(a, b, c, d)`` against the testbench's own exact sum, in which both products are placed as signed integers in units of 2^-298 in a 640-bit word, added and rounded once to 24 bits from all of their bits, with zeros, infinities and NaN taken from the two products formed in float64. The groups are ``directed`` (the operands of ``dv/tests/cases/vec_dot2_directed.txt``, whose hand-worked results are also checked against the exact sum: exact and near cancellation, ties at 24 bits broken only by a product far below, each product far below the other, subnormal operands and products with the case of the design review record, section 19, the range ends 2^-298 and near 2^257, signed zeros, infinities and NaN), ``signed_zero_grid`` (every combination of ±0, ±1 and ±2^-149), ``special_grid`` (every combination of eleven special values), ``random_classes`` (400,000 operand sets over every exponent class), ``near_cancellation``, ``far_apart`` (products up to 60 binades apart either way), ``far_ties``, ``subnormals`` and ``full_rate``. ``en_i`` is low in up to 40 % of the cycles, and idle inputs carry noise. Every result must arrive exactly ``FmulStages + FmaStages`` enabled cycles after its input. The test fails if a result class (NaN, infinity, each signed zero, an exact cancellation, a near cancellation, a result below 2^-149, one of 2^-298, one above 2^128, a rounding carry) or a case of products three or more binades apart or of a subnormal operand is never reached
   * - test-vec-attn
     - Attention block step of the vector core (``gn_pu_vec_attn``)
     - 24 directed and 40 random GQA blocks from a fixed seed against the reference model's attention functions, every P code and every Y code: contexts 1, 255, 256, 257, 1,000 and 4,096, 1, 3 and 8 heads, valid lengths of 0, 1 and above CTX, tied maxima, SCALE of 3.0e38 and 3.4e38, alpha and beta of zero and alpha of exactly 1, FP8 saturation codes, every OUT_FMT with clipping, a clear and a reset in mid-pass followed by a rerun, and buffer backpressure
   * - test-attn-desc
     - Attention stream descriptors (``gn_seq_attn_desc``) through ``gn_dma_agen``
     - 400 random GQA and MQA commands, 194 of them with V below K, whose Q, length and K/V bursts are checked against section 9.1.5 of the interface specification and the model's ``attention_kv_bytes``
   * - test-attn-tile
     - Attention tile order (``gn_seq_attn_tile``)
     - 300 random commands: the order QK(0), QK(1), PV(0) and so on, the steps of each tile and the score and PV slot holds
   * - test-cmd-attn
     - ATTENTION body check (``gn_cmd_attn``)
     - 200,000 random bodies against the model's ``attention_legal``, 92,034 of them legal
   * - test-pu
     - PU with sequencer, DMA, buffers, array and epilogue
     - ``int8_m1_one_tile``, ``int8_m8_two_tiles``, ``int8_m16_odd_kn``, ``int8_m32_odd_kn``, ``fp8_m12_bf16_resid``, ``fp8_m32_k1_int8_out``, ``fp8_m5_stream_x_fp8_out_resid``, ``os_by_rule_m8``, ``is_by_rule``, ``is_by_override``, ``os_override_n_heavy``, ``is_k_over_c_two_k_tiles``, ``abuf_limit_unsupported``, ``back_to_back_shapes``, ``read_after_write``, ``slverr_mid_operator``, ``cancel_mid_operator``, ``reset_mid_operator``, ``engine_clear_when_idle``, ``work_offer_withdrawn_by_cancel`` (six GEMMs while both read ports refuse AR, so that the sixth waits at the work port until a cancel from the first or the fourth item withdraws it, then a clean item), ``stop_during_stalled_result_write_os`` and ``_is`` (a stop while a result write is held by the buffer), ``cancel_sweep`` (a cancel at 128 points of one item's life, with a spared item behind it), ``cancel_sweep_short_latency`` (the same at read latencies of 1, 2 and 4 cycles and write response latencies of 1 to 4, with a cancel in every cycle of the item's first 32 and last 20 cycles and in every third cycle between, 349 cancels), ``thermal_cancel_order`` (the critical flag and a cancel of a running OS and IS item in one cycle and one cycle apart in either order, while the operands load and while the array runs, each group followed by a clean item, where only a flag that takes effect before the cancel may fail the item, with code 0x08, as section 14.4 of the interface specification states), ``thermal_flag_at_take`` (a GEMM that leaves the queue under a critical flag of one, two or four cycles must fail with code 0x08 and issue no read and no write), ``cancel_at_descriptor_stall`` (OS GEMMs with a residual of M 1, 5 and 8 and K 32, 72 and 128 at read latency 20, cancelled in the first cycle in which a descriptor waits for room in the DMA queue, and ``cancel_at_start_resid_latency20``, the same cancelled in each of the first 24 cycles, in make regress only), ``random_gemm_bounds`` (24 GEMMs of random M, K, N, DTYPE, OUT_FMT, residual and DATAFLOW from a fixed seed, half of them with K of at most 24, each run alone and checked against its own cycle bound, and ``random_gemm_bounds_500``, 500 such GEMMs from another seed, in make regress only), ``os_short_k_steady_32x32``, ``os_short_k_steady_8x128``, ``os_short_k_steady_resid``, ``is_short_k_steady_32x32`` and ``is_short_k_steady_16x64`` (7 to 64 tiles of K 8 to 16, long enough that every tile waits for the result writes of the next, section 12 of the interface specification), ``vector_softmax_backpressure_seed179`` (``vector_softmax_backpressure`` on another seed, whose unit of 16 SOFTMAX rows computes for about 4,300 cycles without a handshake, in make regress only), ``vector_softmax_edges_seed164`` (``vector_softmax_edges`` on the stimulus of another position, a known failure), the ``ktile_`` cases of section 5.4, the collective items of section 5.1 at the PU's ports, and the VECTOR items below. Every case has a progress watchdog of 3,888 cycles without a handshake, to which a case with a row operator adds the bound of its largest unit run alone (section 12.2 of the interface specification), because only the last pass of a unit writes
   * - test-pu (VECTOR)
     - PU with the VECTOR unit, DMA, buffers and lanes
     - Each VECTOR item is checked byte for byte against ``vector_execute`` of the reference model, its reads against the beats of section 9.2.7 of the interface specification (each read once) and its cycle count against ``vector_bound``. ``vector_add_formats``, ``vector_mul_formats``, ``vector_dequant_formats`` and ``vector_requant_formats`` run every input and output format (a random second input format) on rows of 1 to 4,100 elements with random valid lengths and per-channel scales. ``vector_add_8x4096_fp32`` (16 units), ``vector_add_latency_200`` (the same at 200 cycles of read latency), ``vector_dequant_long_rows`` (rows of 9,000 INT8 elements), ``vector_random_backpressure_0`` and ``_1`` (element-wise items and GEMMs under HBM backpressure), ``vector_read_error`` (SLVERR on an X2 burst of a later unit), ``vector_write_error``, ``vector_thermal_critical`` (the critical flag in mid-item fails it with code 0x08), ``vector_cancel_mid_item`` and ``vector_reset_mid_item`` (each followed by clean items). ``vector_silu_formats``, ``vector_gelu_formats``, ``vector_mul_silu_formats`` and ``vector_mul_gelu_formats`` do the same for the activations, with the first 20 elements of every FP32 row set to the edges of SIGMOID (±0, ±inf, NaNs, ±127 and just past ±128, subnormals, the FP32 limits), and ``vector_silu_8x4096_fp32`` and its GELU and gated copies check the bound of a long item, ``vector_silu_one_group`` and its copies that of one element and of one group, where the latency of the chain is not hidden. ``vector_activation_backpressure`` mixes activations, element-wise items and GEMMs under HBM backpressure, ``vector_activation_read_error`` puts an SLVERR on an X2 burst of a gated GELU product, and ``vector_activation_cancel`` and ``vector_activation_reset`` cut MUL with SiLU, GELU and MUL with GELU (the last under backpressure) at three points while groups are in the activation chain, each followed by clean activations. ``vector_gelu_cancel_in_chain`` and ``vector_silu_cancel_in_chain`` cancel the first activation item after reset (BF16 in, FP8 out, 5 rows of 297 elements with valid lengths, read latency 70) once four of its groups are in the chain and before any ``e`` has entered the exponential store, whose flops still hold their power-up contents, and check through probes of the testbench wrapper that the stop found the groups there and that their RECIPs left the special-function unit after it. An ADD, the same activation and a gated activation behind it are checked against the model. ``vector_activation_x2_edges`` runs SILU, GELU and MUL with ACT 1 and 2 on 19 values of ``x`` (activations below the FP32 range, both sides of -256, ±0, ±inf, a NaN and subnormals), each MUL against 12 values of ``x2`` (±0x7F7FFFFF, ±inf, the smallest subnormal, -2^-126, 2^63, 1, 0 and a NaN among them), chosen to reach every branch of the moved operands ahead of the lanes. ``vector_wide_results`` runs the commands of ``vector_rmsnorm_subnormal_products`` and ``vector_wide_fp8_scale`` (section 5.5) as one case, and ``vector_rotary_wide`` those of ``vector_rotary_beyond_fp32`` and ``vector_rotary_subnormal_products`` at a read latency of 40 cycles. The operators that the PU does not run must complete UNSUPPORTED without a read or a write: ``vector_between_gemms`` and its backpressure copy (every operator between GEMM items whose data are checked), ``vector_back_to_back`` (36 items, MUL under each activation), ``vector_cancel_queued``, ``vector_cancel_sweep`` (a cancel 0 to 7 cycles after the item is queued, which also cancels a running SILU, GELU and ROTARY), ``vector_after_error`` and ``vector_clear_and_reset``. ROTARY is checked by ``vector_rotary_d128_0`` to ``vector_rotary_d510_11``, twelve items of HEAD_DIM 2 to 512 (128 among them, and 96, 48, 24 and 6, which are not multiples of 32) in every input and output format, of one unit and of several, with units that start inside a beat and table rows at any offset, and by ``vector_rotary_backpressure`` (rotary, ADD and GEMM items under HBM backpressure), ``vector_rotary_write_stall`` (rotary items of HEAD_DIM 32 to 128 whose writes are ready in 30 % of cycles, so the lanes stall the pass while its block register holds the lower group of a block), ``vector_rotary_read_error`` (SLVERR on the X burst of a later unit, and on a table row), ``vector_rotary_cancel`` and ``vector_rotary_reset`` (three points each, then clean items) and ``vector_rotary_entries``. Random ROTARY items with HEAD_DIM from 2 to 128 also run in the mixed cases above. The KV cache entries of Y_LAYOUT 1 and 2 are checked by ``vector_column_entry``, ``vector_pieces_entry``, ``vector_entry_writes`` and its backpressure copy (REQUANT entries of eight tokens into one K and one V cache), ``vector_rotary_entries`` (ROTARY entries), ``vector_rotary_column_short_heads`` and ``vector_rotary_column_heads_4_8`` (ROTARY column entries of HEAD_DIM 16 and 2, and 4 and 8 in make regress only, at OUT_SCALE 4.0, whose groups hold fewer than 16 lanes) and ``vector_entry_cancel``. These cases also compare every byte of the cache regions with the model, so a write to a neighbouring token is found even where the write check of the testbench allows it. The table row of a ROTARY unit is expected to be read once for every unit, and a beat that two units of whole heads share is expected to be read by both. The GEMM fields of every VECTOR item describe a GEMM with no writable Y, so an item run as a GEMM shows up as reads and violations ``vector_add_side_ties``, ``vector_rotary_side_ties`` (read latency 40) and ``vector_silu_subnormal_tie`` run the rows of section 9.2.6 next to an overflow threshold, ADD ties with a dropped addend below 2^-126, and the SILU tie on the subnormal grid beside MUL with ACT 1 at ``x2`` of 1.0, 0.5 and 3.0.
   * - test-pu (RMSNORM)
     - PU with the row engine, the shared special-function unit, RSQRT, DMA, buffers and lanes
     - The same checks as for the other VECTOR items (bytes against ``vector_execute``, reads once, cycles against ``vector_bound``). ``vector_rmsnorm_formats`` runs every input and output format on rows of 1 to 16,000 elements, among them rows of exactly 32 KB, so that units of 16, 8, 4, 2 and 1 rows and a last unit with fewer rows occur, with random valid lengths (0 and 0xFFFFFFFF among them) and P holding special values. ``vector_rmsnorm_edges`` sets rows with an infinity, a NaN, elements near the FP32 limit (row sum of squares beyond the range), sixteen squares below the range and signed zeros, and one row of sixteen 2^-76 with EPS 2^-149. Eight ``vector_rmsnorm_bound_*`` cases check the bound alone on 16 rows of 1 and 16 elements, 8 rows of 256 and 4,096, 32 rows of 128 BF16, 3 rows of 8,192, 4 rows of 2,048 INT8 and 17 rows of 100 FP8. ``vector_rmsnorm_backpressure`` mixes RMSNORM with GEMMs and gated products under HBM backpressure, ``vector_rmsnorm_read_error`` puts an SLVERR on the first X burst of the second unit, and ``vector_rmsnorm_cancel`` and ``vector_rmsnorm_reset`` cut an item at four points (the last under backpressure) while rows are in the accumulators, the tree and the scalar step, each followed by a clean RMSNORM and SILU. ``vector_rmsnorm_units_of_eight`` runs four items of 17 to 24 rows of 2,049 to 4,096 bytes (FP32, BF16 and INT8 input), so that each item has three units of eight rows, and ``vector_rmsnorm_after_clear`` runs RMSNORM of one row and of 16 rows, of 1 and of 16 elements each, right after an engine clear, at read latencies of 1, 8 and 20 cycles. ``vector_rmsnorm_wide`` runs the row of section 9.2.6 of the interface specification with ``x_i = i x 2^-149`` and ``P[i] = 2^127``, a row that overflows and a row of subnormal inputs, and rows of 2^60 with subnormal ``P[i]`` of 1 to 12 leading zeros, in every output format with FP8 and INT8 at OUT_SCALE up to 2^127. ``vector_between_gemms``, ``vector_back_to_back``, ``vector_after_error`` and ``vector_cancel_sweep`` now run their RMSNORM items instead of expecting UNSUPPORTED
   * - test-pu (SOFTMAX)
     - PU with the row engine, its softmax datapath, the 16 shared special-function units, DMA, buffers and lanes
     - The same checks as for the other VECTOR items. ``vector_softmax_formats`` runs every input and output format on rows of 1 to 16,000 elements with random valid lengths and SCALE. ``vector_softmax_edges`` sets rows with two +inf logits, a NaN, logits near the FP32 limit, tied and tiny values, a row of -inf and a row with -inf elements, in every output format, and (3e38, 2e38, 0) at SCALE 2. ``vector_softmax_pairs`` places two logits whose products at SCALE 1.6 round to the same ``s`` with different ``e`` in one group, in two groups of one lane and in two lanes, in both orders. Eight ``vector_softmax_bound_*`` cases check the bound on the shapes of the RMSNORM bound cases. ``vector_softmax_backpressure`` mixes SOFTMAX with RMSNORM, SILU and GEMMs under HBM backpressure, ``vector_softmax_read_error`` puts an SLVERR on the first X burst of the second unit, and ``vector_softmax_cancel`` and ``vector_softmax_reset`` cut an item at four points, each followed by a clean SOFTMAX and SILU. ``vector_softmax_wide`` runs rows with 61 logits from -87 to -105 at SCALE 1 beside three near 0, so that their FP32 outputs are rounded once from the wide product, and a row down past the EXPW clamp, in every output format with FP8 and INT8 at OUT_SCALE 2^127
   * - test-pu-layout
     - PU at D = 8
     - Seven directed shapes, three random batches of twelve items (those whose panels are not whole bursts must complete UNSUPPORTED) and a cancel, both dataflows, INT8 and FP8, every output format, within the cycle bound
   * - test-ctl
     - Ring, command processor, distributor, registers, error log, interrupts
     - ``registers``, ``host_port``, ``nop_order``, ``barrier``, ``semaphores``, ``tail_race``, ``cpl_full``, ``illegal_forms``, ``unknown opcode``, ``reserved header bit``, ``illegal_halt``, ``abort_inflight``, ``abort_held_in_dist``, ``error_two_pus``, ``error_two_pus_staggered``, ``error_codes_two_pus`` (the lowest failing PU gives the fields), ``errlog_overflow``, ``watchdog``, ``watchdog_after_error`` (a hung item of a failed command cancelled at the expiry), ``watchdog_own_items`` (the expiry cancels its own items, and a PU error reported afterwards gives the fields), ``watchdog_after_clear`` (CTRL.CLEAR_ERROR before the expiry of a failed command with a hung item: the commands fetched after the clear wait for the expiry, then complete OK, and the expiry neither halts again nor pushes a record), ``fault_in_aborted`` (zero error fields of an ABORTED record), ``failures_in_consecutive_cycles`` (a read error on PU 0 and a critical failure of the next command on PU 1 over a sweep of PU 1's latency, which must somewhere give two cancels in consecutive cycles), ``abort_then_engine_reset`` (CTRL.ENG_RESET written at 41 points around a read error of a command whose item on PU 1 waits for a full queue, where the engine reset's cancel must somewhere follow the abort in the next cycle, the abort leaves the held offer and the engine reset withdraws it, and only the commands retired before it keep records), ``abort_then_late_expiry`` (a read error on PU 0 over a sweep of its latency around WATCHDOG, with a hung item on PU 1 and an item waiting at PU 2, where A's abort and the late expiry of A must somewhere come in consecutive cycles and the expiry withdraws the held offer without a second halt or record, a known failure), ``engine_reset``, ``reset_midtraffic``, ``gemm_random``, ``policy_table`` (each row of the POLICY 0 selection table on both sides of its conditions, ROOT and the rules of a given policy, X_STRIDE against the longest K part and X_GATHER, on masks of 1 to 16 PUs with grids of 1x2, 2x1, 1x3, 2x2, 4x1 and 4x4 and the not-grids 0x9, 0x7, 0x0421, 0x001F, 0x007F and 0x1FFF, each case checked against an outcome worked out by hand, the control model and the partition planner of the reference model, then against the record and the work items), ``policy_batch`` (the cases that are not illegal back to back under PU backpressure), ``moe_legality`` (every MOE rule of section 6.5 on both sides, ranges at 2^32 - 1 and one unit beyond, against the hand outcome and ``moe_check`` of the reference model), and the collective and VECTOR cases below
   * - test-link
     - Link router
     - Sixteen routers joined through repeater flops as rings of two, three and four PUs and as the 4x4 mesh with the ``GnCfgFull`` chain, configured with the roles of the Microarchitecture (section 8.4) as the test computes them. The local sources and sinks have random valid and ready gaps, and a model in the test gives the exact 64-bit lane sums with wrap, the broadcast copies, the shifted blocks (passed on cut-through by the test's member model), their order, mask, ``last``, poison and block count, ``ended_o`` and ``ended_count_o``. Cases ``idle_commits``, ``reduce_all_*``, ``reduce_subsets_*`` (a direction with no flits, one member, forwarding non-members, the two-PU shared channel), ``broadcast_*``, ``shift_chain_*`` (both directions, member subsets), ``shift_mesh_rows_columns``, ``full_rate_mesh4x4`` and ``full_rate_ring2`` (one flit per cycle at the sink and the first flit within ``4 H + 1`` cycles), ``reset_in_traffic_*``, ``engine_reset``, ``ended_count_wrap`` and ``protocol_errors`` (a flit on a port without an input stream, a flit of another epoch and a credit returned to a full counter must each fire a router assertion, under a raised error limit). Credit conservation on every joined channel runs as an assertion. In every cycle the test also sets the local valid and ready inputs to zero before it drives them, and ``src_ready_o`` must not change between the two, because the router has no path from an input to an output. Every collective has a watchdog of 200,000 cycles
   * - formal-link
     - Link credits
     - The proof of section 6.3, with its closing line
   * - test-therm
     - Thermal governor
     - Six runs of 40,000 cycles from a reset with random inputs, with readings that wander around the levels in bursts and pauses, rare threshold and duty changes (SET of 1024 and up, RELEASE above SET among them) and odd codes, against a cycle model written from the specification's latencies: flags, change bit, held code and SEEN, the gate and the next-cycle gate and throttle flag in every cycle
   * - test-swhdr
     - Register header
     - Compile-time checks of every offset and record field against the values of the specification, and run-time checks of every register offset, opcode, code and packed field position against ``gn_pkg``, plus the byte images of a command slot and a completion record
   * - test-model
     - Reference model
     - Self-checks of the reference model on hand-worked cases, among them the collective bounds of section 12.1 of the interface specification (958 and 1,414 cycles for the reduce target), every legality rule of the collectives, REDUCE conversions and wrap, the error mask of a failing member and the SHIFT groups. For IS across K tiles and chunked loads (interface specification, sections 8.8, 8.9 and 12) it checks the chunk widths and counts, the tile groups and the X reads they cost, the first row of the dataflow rule, the step counts, nine bounds worked by hand (among them 35,090 cycles for M = 8, K = 16384, 18,702 for M = 32, K = 4096 on one PU and 36,842 for M = 32, K = 4096, N = 4096 over 16 PUs), the exactness limit (every FP8 product at ``448 x 448`` of one sign and the INT8 extremes at K = 16384 for M = 8 and 32 in both dataflows, against their closed-form values), and random INT8 and FP8 GEMMs at K = 16384 with M = 8 and 32, in two tile groups and with an odd N, whose every result is compared with a sum taken in the order of the schedule, each PE partial within 52 bits, and with a 128-bit direct sum, and the VECTOR command in the engine (its two bound examples of section 12.2, 4,844 and 1,074 cycles, results on each PU's own data, the beats of units and rotary table rows, an illegal body and a read error). The ``dp`` of ROTARY is checked on its signed-zero, infinity and NaN rules, at the ends of its range (2^-298 and ``(2^23 - 1) x 2^234``), on ties to even with and without a term more than 72 bits below the other, on ``a`` = 0x7F000000, ``b`` = 0x00000001, ``c`` = 0x3A800001 and ``d`` = 0x397FFFFF, whose product with a subnormal factor nearly cancels against one with an exponent 24 lower (``-(1 - 2^-23) x 2^-46``), and on more than 500,000 operand sets (random, nearly cancelling, 40 to 110 binades apart, with a subnormal factor of few bits, and subnormal) against a bitwise exact sum over 640 bits. The ROTARY row of section 9.2.6 runs through ``vector_execute`` to FP8 at 2^-126, INT8 at 2^-123, FP32 and BF16, with element 16 as stated and every element from the exact sum, and the worked operands give ``q`` = 0x347EFFFF at OUT_SCALE 0x7F7FFFFF. ``gn_partition_check`` adds the uneven split table, the grid test and the policy selection table of sections 8.5, 8.10 and 8.12, the legality of the new policies and of the MOE body, every legal policy (OS-S, IS-S, OS-ST, IS-ST, given and selected) on PU masks of 3, 5, 7, 13 and 16 PUs and on 2x2, 2x3, 4x2 and 1x3 grids for seven shapes, INT8 and FP8 at all four output formats, at maximum magnitude with K = 16384, each with a check that the shards cover W exactly once and that Y equals the single-PU result in every byte. MOE runs on eleven cases (k of 1, 2, 4 and 8, TOPK_ALL, unpicked experts, every token on one expert, a fully masked token) against a direct evaluation of section 9.6 from the flat tensors, once with every expert on its home and once with a throttled home moved to the replica. It checks the IS-S example bound of section 12.5 (9,600 cycles), that every shape that POLICY 0 sends to IS-S in the review cases runs there and prints the bounds of sections 12.5 and 12.6
   * - test-py
     - Reference model
     - NumPy and ml-dtypes check of the model's FP8 decoding and encoding, of its GEMM results, and of its REDUCE sums and conversions, BROADCAST and SHIFT placement and collective bounds. It also runs the decoder layer of ``decoder_layer`` (section 5.5) through the model and checks every GEMM of it bit for bit against a NumPy epilogue and every VECTOR step against the float64 operator on that step's own inputs, with the accuracy target of section 9.2.8 of the interface specification (1 BF16 ulp on 99.9 % of elements, 2 on all)
   * - test-vec-accuracy
     - Reference model of the vector operators
     - Every VECTOR operator of the model is compared with the operator computed in float64 with NumPy and ml-dtypes, on random rows from fixed seeds and the edge cases of CP41 and CP42, against the accuracy target of the interface specification (section 9.2.8) within its stated input range. FP8 and INT8 outputs are scored on the FP32 value ``q`` that each code encodes (section 9.2.2), taken from a second run of the same case in which the model writes ``q`` in place of the code (``gn_vec_run --values``) and computed directly for REQUANT, and each code must equal the encoding of that value. Rows outside the range are scored against the values that section 9.2.6 gives and reported as their own line. TOPK indices, the SOFTMAX_BLOCK maximum pair and NaN state words, and the 1.0 of a single softmax element or selected expert must match exactly. Chains of SOFTMAX_BLOCK steps over rows of 300 to 4,096 logits, at magnitudes up to 10^30, are rebuilt from the written outputs and states and compared with the softmax of the row. The compute time of one attention block, SOFTMAX_BLOCK on 8 rows of 256 FP32 scores, is checked against the 512-cycle window of section 12.2. EXP, RECIP and RSQRT are swept over their ranges against float64, with the special values of section 9.2.4 checked exactly and the worst FP32 ulp printed, and every swept input of all three functions must equal, to the bit, the check's own NumPy reading of the fixed-point steps of section 9.2.4. Every element of the SILU, GELU, DEQUANT and MUL cases must equal, to the bit, the check's own reading of EXPW, SIGMOIDW, the wide activations, the wide product and its one rounding at the output (sections 9.2.2, 9.2.4 and 9.2.5), on the values ``q`` for FP8 and INT8 outputs. Every ROTARY element must equal, in the same way, the check's ``dp``, whose two products are summed as Python integers and rounded once. ROTARY is drawn on the row of section 9.2.6 (element 16 stated as 0x48 at FP8 2^-126, 33 at INT8 2^-123 and +inf in FP32), on products in the FP32 subnormal range with rows that nearly cancel, to FP8 and INT8 at OUT_SCALE from 2^100 to 0x7F7FFFFF (the worked operands giving ``q`` = 0x347EFFFF), on ``q`` from 0.9 to 0.9999 of the FP32 overflow threshold at OUT_SCALE 1.0 down to 0.75, on products with a subnormal factor of 1 to 8 steps that nearly cancel against a product of normal factors (FP32, FP8 at 2^50 and INT8 at 2^51, the operands above stated as 0xA87FFFFE), and to FP32 and BF16 beyond and below the FP32 range, where results past the overflow threshold are scored outside the range against infinity. Their float64 reference is the logistic form ``x sigma(t)`` of section 9.2.8, with the infinity of the real product for an infinite X2. MUL with ACT 1 and 2, SILU and GELU are drawn where the activation is subnormal or below the FP32 range times X2 up to the FP32 maximum (among them the pairs x = -131.75 and -13 with X2 = 0x7F7FFFFF), where the product is subnormal, at arguments near -128 and -256, near the FP32 maximum and with infinite X2, to FP32 and BF16. Products beyond the FP32 range are scored outside the range against infinity, and SILU at 0xC2CA469B must give -860 x 2^-149. RMSNORM is drawn on the row of section 9.2.6 with ``x_i = i x 2^-149`` and ``P[i] = 2^127``, whose every FP32 output must equal the check's own reading of the two wide products, and on rows of 63 subnormal ``x_i`` (half of them with at most 12 significant bits) after one normal ``x_0`` that sets ``g``, with ``P[i]`` from 2^100 to 2^127, to FP32 and BF16. RMSNORM, MUL with every ACT, DEQUANT with and without CHAN_EN, SILU, GELU and SOFTMAX are drawn with FP8 and INT8 output at OUT_SCALE from 2^100 to 1.75 x 2^127 where the result lies in the FP32 subnormal range or below it. ``POLY`` is evaluated for every segment and every ``t`` and must lie in the range that section 9.2.4 states. The fixed-to-FP32 converter is checked against exact rounding on 64-bit lane values around ±2^51 and the ends of the lane. The model's legality decision is checked on 21 illegal bodies and two legal edges, its cycle bound against a separate Python reading of section 12.2 on every legal case, and the committed special-function tables against their generator

4.1 Collective control tests
----------------------------

The control test checks the control side of REDUCE, BROADCAST and SHIFT with
PU and router stand-ins in C++. It runs in three builds of ``gn_ctl``: four
PUs on a 2x2 mesh, sixteen PUs on the 4x4 mesh of ``GnCfgFull`` and two PUs
in one row. The 2x2 mesh is a testbench configuration, whose chain 0-1-3-2
follows the construction of the 4x4 chain. The PU stand-in raises its active
signal a few cycles after a collective item reaches the head of its queue,
finishes a forward-only item once its router has ended the item's commit
number, and can hang, fail or report link poison. Its ready can be withheld
at random, but once raised it stays high until an item is pushed, as the
ready decoded from a queue count does. The router stand-in drops
``ended_o`` in the cycle after the commit and raises it once every PU has
reached its item and a random delay has passed, and a test can hold it. The
expected streams are computed in the test by walking each path of the stream
table of the Microarchitecture (section 8.4) on the chain, and the worked
examples of that table are typed in role by role.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Checks
   * - ``coll_config``
     - Streams, member, root and shared fields on every PU for REDUCE to every ROOT, subsets with forwarding non-members, two-member and one-member REDUCE, REDUCE with one direction empty, BROADCAST from every PU and from a chain end, and SHIFT for TOPO 0, 1 and 2 in both directions
   * - ``coll_rules``
     - Every legality rule of the interface specification (section 6.5) alone, and the legal forms at each limit, with the model's verdict checked against the case
   * - ``coll_commit``
     - The commit within 64 cycles of CMD_TAIL on an idle block, a held router and a full queue holding the commit for every PU, commit numbers modulo 8, and no commit in the cycle after a commit
   * - ``coll_abort_before_commit``
     - A collective held by a full queue is dropped whole by an earlier failure and retires ABORTED with zero error fields
   * - ``coll_abort_after_commit``
     - A committed collective cancelled by an earlier failure runs its items, reports link poison, and retires ABORTED with zero error fields and no record of its own
   * - ``coll_error_merge``
     - HBM errors and link poison on several PUs in different orders: ERR_CODE, ERR_ADDR and the record PU by the merge rule, every reporting PU in ERR_PU_MASK, the cancel at the first report and the record at the retire
   * - ``coll_watchdog``
     - No expiry for time queued behind a GEMM, expiry counted from the last member's start with its own items cancelled and only the PU that met link poison before the cancel in ERR_PU_MASK, a queued non-member that does not delay the start, and an expiry after an HBM error that keeps the HBM code
   * - ``coll_eng_reset``
     - The engine reset waits for a router that has not ended, drops a collective held before its commit, and restarts the commit count
   * - ``coll_rst``
     - ``rst_ni`` with a committed collective and one behind it, quiet ports after the reset, and the commit number back at 1
   * - ``coll_random``
     - Random collectives among GEMMs and barriers with queue backpressure and random router delays, every record OK in ring order and every commit in ring order with the model's streams

4.2 VECTOR control tests
------------------------

The control test checks the decode, legality and dispatch of VECTOR with the
same PU stand-in, which finishes, fails, hangs or reports unsupported for a
VECTOR item as for a GEMM item. The expected legality of every body comes
from ``vector_legal`` of the reference model, and each directed case also
states the verdict that the interface specification (section 6.5) gives it,
which the model must match. The expected work-item fields come from
``vector_decode`` of the model, and the test writes the slot words from the
body table (section 9.2.1). ``vec_legality`` and ``vec_dispatch`` run in all
three builds, the other cases in the four-PU build.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Checks
   * - ``vec_decode``
     - Four legal bodies of every operator with random fields and PU masks. Every field of the work item on every PU of the mask, one item per PU and none elsewhere
   * - ``vec_legality``
     - Every VECTOR rule of section 6.5 alone on a legal body of its operator, with the legal forms at each limit: the header fields, unknown operators, the reserved bits, every unused field, ROWS, COLS and ACT, the address bits above 31, every alignment, the last byte of X, X2, Y, P, B, LEN, the states and the positions at and past 2^32 (the rotary table excepted), the strides against one row, the unit slot and the state slot, the 65,536 bytes of preloaded parameters, the scalar values (zeros, infinities, NaN, subnormals, negative EPS), the REQUANT and TOPK formats, COLS and TOPK_K of TOPK, HEAD_DIM and its multiples, and the KV cache entries of ROTARY and REQUANT (Y_LAYOUT 1 and 2 at and past each rule, Y_LAYOUT 3, the operators, shapes and formats that may not take an entry, and the last entry byte at and past 2^32). The record of an illegal body is FAILED with code 0x06 and an error record of PU 0xFF
   * - ``vec_legality_random``
     - 240 random bodies of every operator, with single flipped bits, strides, widths and addresses near their limits and random scalar words, about half of them illegal
   * - ``vec_dispatch``
     - PU masks of one PU, of every PU, of three PUs in the four- and sixteen-PU builds and of four PUs in the sixteen-PU build, with different PU latencies and queue backpressure. Each command retires after its last item has finished
   * - ``vec_ordering``
     - VECTOR commands before and after GEMMs, a REDUCE, a BROADCAST, a BARRIER and a SEMAPHORE ADD: ring order of the pushes on every PU, and the commands behind the BARRIER and the ADD pushed only after the VECTOR items on their PUs have finished
   * - ``vec_abort``
     - A GEMM failure with two VECTOR commands behind it in flight: both retire ABORTED and their items are cancelled
   * - ``vec_error_merge``
     - A VECTOR item fails on two PUs, the higher first: ERR_PU_MASK holds both, the error record names the lower PU, and the next command is aborted
   * - ``vec_watchdog_unsupported``
     - An item reported unsupported makes its command UNSUPPORTED without an error record, and a hung item fails its command with code 0x07
   * - ``vec_engine_reset``
     - An engine reset with VECTOR items queued and running drops them without records, and a VECTOR after it starts at sequence number 0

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
for any PU count and run in both builds under ``make regress``, and on
``GnCfgDual`` in CI (section 2.1). Every GEMM result is compared bit for bit, and every command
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
   * - ``watchdog_after_error``
     - 150 / 60
     - WATCHDOG of 2,000 cycles and an OS-S GEMM on both PUs whose PU 0 gets a read SLVERR on X while both read ports of PU 1 are held for 5,000 cycles. FAILED with PU 0's code, address and ERR_PU_MASK, the NOP behind it ABORTED, one error record and one MSI, no AR raised by PU 1 after the hold, and the record within ``2 Lr + 600`` cycles of the end of the hold, then a clean GEMM
   * - ``error_codes_two_pus``
     - 150 / 60
     - An OS-S GEMM on both PUs with a read DECERR on PU 1's first X read and a read SLVERR on a weight burst of PU 0 more than ``2 Lr`` later. Code 0x01, PU 0's burst address and PU 0 in the record, both PUs in ERR_PU_MASK, one error record, then a clean GEMM
   * - ``errors_later_first``
     - 150 / 60
     - A long GEMM on PU 0 with a read SLVERR deep in its weight stream and a later GEMM on PU 1 with a read DECERR on its first X read. Both FAILED with their own fields, the NOP behind them ABORTED, the two error records in the order of the failures and one MSI, then a clean GEMM
   * - ``watchdog_item_start``, ``watchdog_item_start_sweep``
     - 20 / 60
     - WATCHDOG 4 and one OS GEMM (DATAFLOW 1, N = 32) with an FP32 or BF16 residual on PU 0 or PU 1, so the expiry falls as the item starts. FAILED with code 0x07, ERR_PU_MASK 0 and ERR_ADDR 0, the NOP behind it ABORTED, one error record of PU 0xFF and one MSI, ports drained, no fetch while halted, then the same GEMM with the watchdog off, bit-exact and within its bound. M = 1, K = 32 and M = 8, K = 128 in CI, every M from 1 to 8 with K of 32, 64, 96 and 128 in the sweep
   * - ``eng_reset_withdrawn_offer``, ``eng_reset_withdrawn_offer_sweep``
     - 30 / 60
     - Both read ports of PU 0 take no AR while six OS GEMMs on PU 0 (M 1 to 8, K 32 to 128, N 32 to 96) are fetched behind one CMD_TAIL write, so one item waits for its reads, four fill the work queue and the sixth is offered to PU 0. CTRL.ENG_RESET is written ``t`` cycles after the doorbell and the ports accept again a few cycles later. The reset waits for the held AR, then leaves no record and no error record, CMD_HEAD at the tail, no error halt and quiet ports, and a GEMM on each PU follows, bit-exact, within its bound and with the bytes read and written (ports and counters ``3 + 4p`` and ``4 + 4p``) that the model gives. ``t`` is 150, 275 and 400 in CI and every tenth cycle from 150 to 400 in the sweep
   * - ``eng_reset_withdrawn_offer_mix``
     - 30 / 60
     - The same with 8 to 11 commands of a fixed draw, GEMMs on PU 0, PU 1 and both and one BROADCAST over both PUs, at least six with an item on PU 0, reset at 180 and 330 cycles, and a clean BROADCAST after the two GEMMs
   * - ``read_error_beside_critical``, ``read_error_beside_critical_sweep``
     - 30 / 60
     - A GEMM on PU 0 (M 7, K 96, N 96, INT8, FP32 output, DATAFLOW 1) whose first X read gets SLVERR and a GEMM on PU 1 (M 4, K 256, N 64) behind one CMD_TAIL write, with a reading of 600 on PU 1 ``d`` cycles after it and of 400 40 cycles later. The first FAILED with its own fields, the second ABORTED or FAILED with code 0x08, the model following the status read ahead from the second record, the error log holding exactly the FAILED records in the order of the failures, no AR of PU 1 while critical, one MSI, then CTRL.CLEAR_ERROR and the pair again with ``d`` one larger. Both outcomes must occur over the offsets, and the FAILED and ABORTED counters and a GEMM on PU 1 end the test. ``d`` runs from 36 to 64 with the operands of the second GEMM 64 bytes past a 4 KB boundary in CI, and from 20 to 90 on the boundary and 64 bytes past it in the sweep

5.1 Collective tests
--------------------

The collective tests are written for any PU count and run in ``make
test-top`` on ``GnCfgDual`` and in ``make test-top-full`` on ``GnCfgFull``,
except ``reduce_two_pu_interleave`` and the three ``reduce_root_*`` cases,
which run on ``GnCfgDual`` only, and the three ``reduce_sparse_*`` cases,
which run on ``GnCfgFull`` only. CI runs them on ``GnCfgDual`` and
``perf_reduce`` on ``GnCfgFull`` (section 2.1). The tests
that still miss a cycle bound are listed in ``dv/known_failures.txt``. Each
test compares every byte of HBM on every PU with the reference model, so a
write outside a destination row, a write by a non-member or a wrong guard
byte fails it. It checks every read beat against the reads of section 9 of
the interface specification (each source beat exactly once, none on a
non-member) and every command against its bound of section 12.1, as computed
by the model, except where the test injects an error or a reset or sets a
read latency that the bound does not assume. Sums are random 64-bit partials
whose magnitudes spread over every power of two up to 2^51, on members and
non-members alike. A test is run alone with ``gn_tb --test <name>`` from
``build/top/dual/tb`` or ``build/top/full/tb``, with the arguments of
``TB_RUN_ARGS`` in ``dv/top.mk``.

The PU's own part of the collectives is tested in ``test-pu`` and
``test-pu-layout`` against a router stand-in in the testbench. The stand-in
checks every flit of each local source against the PU's memory, returns for
an AddSink stream the PU's flit plus partials drawn by the test, and delivers
Copy, Sink and SHIFT blocks. The collective reads are served by the PU's own
DMA from the testbench's HBM model. Every HBM byte of ROOT, of a BROADCAST member and of a SHIFT
member is compared with the testbench's REDUCE reference (steps 1, 2 and
4 of the GEMM epilogue, reusing its output conversion) or with the source
bytes, and any other write is an error. The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Stimulus and check
   * - ``reduce_loop_fp32``, ``reduce_root_bf16``, ``reduce_root_fp8_odd_stride``, ``reduce_root_int8_narrow``, ``reduce_root_int8_narrow_even``, ``reduce_root_int64``, ``reduce_root_one_direction``, ``reduce_member_add``
     - Loop, AddSink, Add and Source roles, every OUT_FMT, both DTYPEs, SRC_STRIDE an odd and even multiple of 256, COLS up to 32 with rows of one direction only, each at full rate against the PU's part of the bound and again under backpressure
   * - ``reduce_root_target_block``
     - ROOT's part of the reduce target's block (ROWS 8, COLS 1,024, SRC_STRIDE 8,192, FP32 output), both directions AddSink at one flit per cycle, against the PU's part of the bound
   * - ``reduce_root_short_rows``
     - ROOT's part of the first REDUCE of ``collective_short_rows`` (ROWS 2,048, COLS 8 and 16, SRC_STRIDE 256, DST_STRIDE 64, FP32 output), where the 64 outstanding reads per port set the bound and every piece of COLS 8 has a beat of its own, against the PU's part of the bound
   * - ``reduce_root_skewed_streams``
     - The reduce target's block at ROOT with one direction's flits 48 cycles behind the other's, as over the 15-hop and 3-hop paths of a REDUCE over PUs 0 to 3, against the PU's part of the bound plus the 48 cycles
   * - ``coll_critical_member``, ``coll_critical_in_queue``, ``coll_critical_exempt``
     - The critical flag in mid-stream at an Add and Source member, at ROOT, at a BROADCAST SRC_PU and at a SHIFT member, and on items that leave the queue under it (also with the flag in the take cycle only): code 0x08 with address 0, every flit after the stop poisoned, no read or write for an item that leaves the queue under the flag, and a clean item after the release. No failure for a cancel in the same cycle or earlier, for a forward-only item, after a member's last flit, or after ROOT's last W beat
   * - ``reduce_poisoned_partial``, ``bcast_copy_member/poisoned``, ``shift_poisoned_block``
     - A poisoned flit from the router: link poison (0x09), no byte of that flit written, SHIFT passes on the rest of the block poisoned
   * - ``reduce_write_error``, ``bcast_src_write_error``
     - Write SLVERR: code 0x03 with the failing burst's address, poisoned flits from the abort on, every stream run to its length
   * - ``reduce_cancel_running``, ``reduce_cancelled_in_queue``, ``shift_cancel_running``
     - A cancel at five points of a REDUCE, before one starts and during a SHIFT: cancelled event, no read for an item cancelled in the queue, every flit after the abort poisoned with the walker's mask and ``last``
   * - ``forward_only``
     - A non-member item ends only when the router's ended count passes its commit number, also when two later collectives have ended
   * - ``bcast_src_pu``, ``bcast_copy_member``
     - SRC_PU with its own copy, in place, and as the only member, and Copy and Sink members
   * - ``shift_member``, ``shift_member_long``, ``shift_member_one_step``
     - STEPS of 1, 3 and 4 with partial last flits, each received block written at its step and passed on from the slots
   * - ``collective_reset_mid_item``, ``collectives_back_to_back``
     - ``rst_ni`` at three points of a REDUCE and during a SHIFT, each followed at once by a clean item, and SHIFT and REDUCE items of different shapes one after the other
   * - ``gemm_reduce_gemm_order``
     - A REDUCE queued between two GEMMs: events in queue order and every result exact
   * - ``coll_next_flits_held``
     - The next collective's flits follow the last sum of ROOT, the last flit of a BROADCAST Copy and a SHIFT Sink at once, also behind a REDUCE cancelled at three points and a BROADCAST cancelled once, at a read latency of 24: each item takes exactly its own blocks, leaves the rest at the router and retires with its own result
   * - ``reduce_root_stop_then_gemm``
     - A REDUCE ROOT alone with SLVERR on its one port-0 burst, at port latencies of 31 and 20, 35 and 20, 47 and 20 and 24 and 24, then a GEMM with SLVERR on its first weight burst and a clean GEMM: codes 0x01, 0x01 and OK, every result exact
   * - ``reduce_forward_stream_then_narrow``
     - A forward-only REDUCE of COLS 63, then a REDUCE of COLS 32, a BROADCAST SRC_PU with both streams Source and a REDUCE of COLS 20: no walker is left valid into the next item

The PU's part of the bound is the bound of the interface specification
(section 12.1) without the first 64 cycles and with ``H`` of 0, measured from
the item's entry into the queue to its event. It is checked for the clean
REDUCE and BROADCAST cases at full rate. The SHIFT cases are not checked
against it, because the stand-in delivers the predecessor's blocks on its own
schedule.


.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Test
     - Config
     - Lr / Lb
     - Checks
   * - ``perf_reduce``
     - Both
     - 150 / 60
     - The reduce target: 8x1024 partials over every PU, SRC_STRIDE 8192, FP32. On ``GnCfgFull`` within 1,200 cycles and the bound of 958, on ``GnCfgDual`` within the bound of 1,414. Prints the cycle count, the bound terms and the write bursts taken from ROOT (``make perf-reduce``, ``make perf-reduce-dual``)
   * - ``reduce_every_root``
     - Both
     - 150 / 60
     - The same block to every ROOT in turn, each within its bound. On ``GnCfgDual`` this is the two-PU case with ``Fd = F0 + F1``
   * - ``reduce_subsets``
     - Both
     - 150 / 60
     - Member sets {0, 1, 2, 3} to ROOT 0, {0, 1} to ROOT 1, {0, 5, 10, 15} to ROOT 10, {3} alone, every PU but 5 and 7 (the chain neighbours of ROOT 6), {0, 4, 8} to ROOT 4 at chain position 15 and {0, 10} to ROOT 10. On ``GnCfgDual`` {0}, {1} and both
   * - ``reduce_formats``
     - Both
     - 150 / 60
     - Every OUT_FMT with both DTYPE LSBs, 3 rows of 100 columns, OUT_SCALE chosen to spread FP8 and INT8 results over their range with some saturation
   * - ``collective_ragged``
     - Both
     - 150 / 60
     - REDUCE with COLS of 1, 7, 33 and 1000 and ROWS of 1 and 3, SRC_STRIDE an odd multiple of 256 so that rows start on alternate pseudo-channels, OUT_FMT cycling through all five. BROADCAST and all-gather with ROW_BYTES of 8, 72 and 200
   * - ``reduce_exact_extremes``
     - Both
     - 150 / 60
     - Columns of 2^51 - 1, -2^51, both signs mixed, 2^59 - 1, -2^59, 2^59 and two columns that wrap past plus and minus 2^63, with SCALE 1 and FP32, then every OUT_FMT with both DTYPEs on the same partials. On ``GnCfgFull`` the FP32 words 0x5F000000, 0xDF000000 and 0xDF000000 (sixteen of 2^59 wrap to -2^63) are also checked directly
   * - ``reduce_one_direction``
     - Both
     - 150 / 60
     - ROWS = 1 with COLS of 1, 8 and 32 at a SRC_ADDR with bit 8 equal to 0 and to 1, and ROWS = 8, COLS = 32, SRC_STRIDE = 512, each followed by a clean REDUCE
   * - ``subset_reduce_then_gemm``
     - Both
     - 150 / 60
     - REDUCE on {0, 1, 2, 3} (on {1} for two PUs) followed at once by an OS-S GEMM over every PU, then the subset REDUCE, an all-gather over every PU and the GEMM again, all submitted together
   * - ``collective_short_rows``
     - Both
     - 150 / 60
     - REDUCE with ROWS = 2048, COLS of 8 and 16, SRC_STRIDE = 256, DST_STRIDE = 64, FP32, and BROADCAST with ROWS = 4096, ROW_BYTES = 64, SRC_STRIDE = 256, each within its bound with the ``Tr`` term
   * - ``reduce_two_pu_interleave``
     - Dual
     - 150 / 60
     - REDUCE with COLS of 40, 33 and 1000 to ROOT 0 and ROOT 1, with read latencies of 100 and 200 on the two read ports of the source PU. Sums exact, bound not checked
   * - ``reduce_skewed_start``
     - Both
     - 150 / 60
     - A GEMM on PU 5 (PU 1) ahead of a REDUCE over every PU, with read latency 200 on PU 9 (PU 0). No hang, exact sums, then a clean REDUCE within its bound
   * - ``collective_behind_forward_item``
     - Both
     - 150 / 60
     - A GEMM of about 4,300 cycles on PU 5 (PU 1), a REDUCE on {0, 1, 2, 3} (on {0}) and a REDUCE on every PU, submitted together and within the sum of their bounds. Then the same three with an engine reset 2,000 cycles after the doorbell, no records for the cancelled commands, quiet ports, and a clean REDUCE
   * - ``broadcast_placement``
     - Both
     - 150 / 60
     - BROADCAST of 5 rows of 200 bytes (a partial last flit) from chain positions 0, ``P - 1`` and ``P / 2``, an in-place BROADCAST whose SRC_PU writes nothing, the subsets {0, 4, 9} from PU 9 and {3, 12} from PU 12 on ``GnCfgFull``, and a one-member BROADCAST
   * - ``allgather_cut_through``
     - Both
     - 150 / 60
     - SHIFT with TOPO 0 and STEPS ``P - 1``, ROWS = 8, ROW_BYTES = 512, within its bound. TOPO 1 and 2 with three steps on ``GnCfgFull``, TOPO 1 with one step on ``GnCfgDual``
   * - ``shift_forms``
     - Both
     - 150 / 60
     - Chain SHIFT with STEPS 1, 5, 9 and 13 (1 on two PUs) in both directions, on ``GnCfgFull`` also the subsets {0, 5, 10, 15} with DIR 1 and {2, 13}, TOPO 1 with DIR 1 and TOPO 2
   * - ``back_to_back_collectives``
     - Both
     - 150 / 60
     - REDUCE to ROOT 3, BROADCAST from PU 9, SHIFT along mesh rows, REDUCE on {12, 13} to ROOT 12 and a reverse chain all-gather, submitted together, within the sum of their bounds
   * - ``collectives_with_gemms``
     - Both
     - 150 / 60
     - One ring of a GEMM on the last PU, an in-place BROADCAST of X from PU 0, an OS-S GEMM over every PU whose other PUs hold only random bytes at X before the BROADCAST, a REDUCE and a GEMM on PU 0, within the sum of their bounds
   * - ``collective_backpressure``
     - Both
     - 150 / 60
     - A GEMM, a REDUCE, a BROADCAST and an all-gather under HBM backpressure, with every kind of stall seen
   * - ``reduce_slverr_mid``
     - Both
     - 150 / 60
     - Read SLVERR on row 4 of the partials of PU 9 (PU 1) in the reduce target to ROOT 3 (ROOT 0). FAILED with the read SLVERR code and the failing burst address, PU 9 and ROOT in ERR_PU_MASK, the GEMM behind it ABORTED, one error record and one MSI, no fetch while halted, then a clean REDUCE
   * - ``allgather_slverr_mid``
     - Both
     - 150 / 60
     - Read SLVERR on row 4 of the block of PU 6 (PU 1) in an all-gather over every PU. Every PU in ERR_PU_MASK, the REDUCE behind it ABORTED, then the same recovery
   * - ``collective_two_errors``
     - Both
     - 150 / 60
     - Read SLVERR on PU 9 and read DECERR on PU 3 in one REDUCE (on two PUs, SLVERR on PU 1 and DECERR on PU 0). ERR_CODE 0x02 with the record PU and ERR_ADDR of the lower PU, both PUs and ROOT in ERR_PU_MASK, one error record, and an ABORTED BROADCAST behind it with zero error fields
   * - ``abort_after_commit``
     - Both
     - 150 / 60
     - A GEMM on the last PU fails on a late weight burst while the REDUCE behind it has been committed and runs on the other PUs. The REDUCE retires ABORTED with zero error fields, and the next REDUCE is exact
   * - ``abort_before_commit``
     - Both
     - 150 / 60
     - Six GEMMs fill the queue of PU 0, so the REDUCE behind them cannot commit when the first GEMM fails. The REDUCE retires ABORTED, and no PU reads a beat of its partials
   * - ``engine_reset_mid_collective``
     - Both
     - 150 / 60
     - Engine reset 500 cycles into a REDUCE over every PU, with a GEMM on PU 0 and an all-gather queued behind it. STATUS.ENG_RESET clears, no records for the cancelled commands, a NOP right after, quiet ports, and a clean REDUCE within its bound
   * - ``rst_in_collective``
     - Both
     - 150 / 60
     - ``rst_ni`` 450 cycles into a REDUCE with an all-gather behind it, quiet ports in reset, an APB read in the first cycle after, then a clean REDUCE and all-gather
   * - ``collective_illegal``
     - Both
     - 150 / 60
     - Every rule of section 6.5 of the interface specification for REDUCE, BROADCAST and SHIFT, one command at a time, each FAILED with ILLEGAL_CMD and its error record, then one legal command of each kind
   * - ``collective_watchdog``
     - Both
     - 150 / 60
     - WATCHDOG of 1,500 cycles and a REDUCE of 2 rows of 300 columns over every PU, whose member PU 6 (PU 1) has ARREADY held low on both read ports for 2,600 cycles. No halt before the expiry, STATUS.ERR_HALT after it with no record while the held AR waits, then FAILED with code 0x07, error record PU 0xFF, address 0 and ERR_PU_MASK 0, because the expiry cancels every member at once and a cancelled member reports no link poison, the NOP and REDUCE behind it ABORTED, one MSI, no new AR from the cancelled member, and a clean REDUCE with the watchdog still armed. The record must not come before the expiry, and no upper bound is checked, because the specification gives none for a command failed by the watchdog
   * - ``allgather_poison_mid_block``
     - Both
     - 150 / 60
     - Read SLVERR on the second half of row 2 of one member's block, answered 200 cycles late, in a chain all-gather over {1, 4, 6, 11, 14} with PU 6 failing and in a mesh-row all-gather with PU 9 failing (on ``GnCfgDual`` a chain all-gather with PU 0 failing and a row all-gather with PU 1 failing). FAILED with the read SLVERR code and the burst address, ERR_PU_MASK of the failing member and of every member of its group that receives its block and no other PU, the SHIFT behind it ABORTED, then a clean all-gather of the same form
   * - ``collective_ended_timing``
     - Both
     - 150 / 60
     - Nine collectives submitted together, so that each one commits as the one before it ends and the commit numbers and ended counts wrap past 8: REDUCEs over every PU and over subsets, a one-member REDUCE, a BROADCAST whose copy is the partials of the REDUCE behind it and a subset all-gather. Every result exact, records in ring order, within the sum of their bounds
   * - ``engine_reset_at_collective_end``
     - Both
     - 150 / 60
     - A REDUCE of 2 rows of 300 columns to ROOT 8 (ROOT 1) is timed from the doorbell to ROOT's last W beat, with the HBM model answering in issue order. The same REDUCE is then run six times with CTRL.ENG_RESET written 24 and 8 cycles before that point, at it, and 8, 40 and 80 cycles after, so that some resets fall before the record and some after it. A record written before the reset is checked against the model, the others are cancelled without a record, CMD_HEAD at the tail, quiet ports, and a clean REDUCE within its bound after each reset
   * - ``allgather_full_buffers``
     - Both
     - 150 / 60
     - Chain all-gather over every PU (4 rows of 512 bytes) with the write port of PU 5 (PU 1) taking nothing for 800 cycles and then only half of the cycles, then the same with every write port stalled on 60 % of the cycles, then at full rate. Exact results and the held port seen waiting. Section 12.1 has no allowance for write backpressure, so only the full-rate run is checked against its bound
   * - ``thermal_counters_collective``
     - Both
     - 150 / 60
     - A REDUCE of 2 rows of 300 columns over {0, 1, 2, 3} (over {0} on ``GnCfgDual``) to ROOT 0, so every other PU holds a forward-only item. Per PU, one item done, no MAC, no weight or result stall, read bytes of exactly the partial beats of the plan, written bytes of the strobed output at ROOT and none elsewhere, and busy cycles above zero and within the in-flight cycles
   * - ``thermal_critical_reduce_member``
     - Both
     - 150 / 60
     - The reduce target's block to ROOT 3 (ROOT 0), with member PU 9 (PU 1) reading 590 from 400 cycles after the doorbell. FAILED with code 0x08, ERR_PU_MASK of PU 9 and ROOT, address 0, the error record of PU 9, the NOP and GEMM behind it ABORTED, the ring halted within the retire limit of section 12.3, no AR from the member once critical, THERMAL raised, then recovery by cooling, popping the log and CLEAR_ERROR, and a clean REDUCE within its bound
   * - ``reduce_then_broadcast_at_root``
     - Both
     - 24 / 60
     - A REDUCE of 1 row of 96 columns over every PU to the last PU (SCALE 1, FP32, SRC_STRIDE 768, DST_STRIDE 448, a 4 KB aligned SRC_ADDR) and a BROADCAST from PU 0 of 2 rows of 1,008 bytes (both strides 1,088), made visible by one CMD_TAIL write with no BARRIER between them. The BROADCAST is committed while ROOT still converts its sums, and ROOT must take its flits into its own BROADCAST item. Both records, every byte and every read, within the sum of the bounds
   * - ``reduce_then_allgather_at_root``
     - Both
     - 24 / 60
     - The same REDUCE followed by a chain all-gather over every PU of the same block shape
   * - ``reduce_then_gathered_gemm``
     - Both
     - 24 / 60
     - The same REDUCE followed by an OS-S GEMM with X_GATHER over every PU (M 8, K ``128 P``, 64 columns per PU), whose members take their slices from the links. Both records, Y bytes, reads, the own-slice reads and the sum of the bounds
   * - ``collective_write_error_then_next``
     - Both
     - 24 / 8
     - The REDUCE and BROADCAST pair with SLVERR on ROOT's first output burst, answered 4, 16, 28 and 40 cycles late in four rounds, so that ROOT's item stops and drains while the BROADCAST reaches it. The REDUCE FAILED with code 0x03 and the burst address, the BROADCAST ABORTED, the error halt within the sum of the bounds plus 1,000 cycles, recovery, and a clean BROADCAST after each round and a clean REDUCE at the end
   * - ``collective_reset_then_next``
     - Both
     - 24 / 60
     - The same pair with CTRL.ENG_RESET written 60, 75, 90 and 120 cycles after the doorbell. The reset ends within 2,000 cycles, records written before it match the model, no record for the cancelled commands, quiet ports, then a clean BROADCAST and REDUCE after each reset
   * - ``reduce_root_stop_then_gemm``
     - Dual
     - 150 / 60
     - A REDUCE on PU 0 alone (ROOT 0, 1 row of 93 columns, FP32, SCALE 1, SRC_ADDR at 256 modulo 512, SRC_STRIDE 1,024) with read port 0 of PU 0 at 31 cycles and port 1 at 20, and SLVERR on the one burst of port 0. FAILED with code 0x01, recovery, then an OS GEMM on PU 0 (M 4, K 256, N 64, INT8, FP32) with SLVERR on its first weight burst, which must halt the ring FAILED with code 0x01 within the bound of the same GEMM run clean, and then the clean GEMM, bit-exact within its bound
   * - ``reduce_root_stop_three_rows``
     - Dual
     - 150 / 60
     - The same with 3 rows and SLVERR on the port-0 burst of row 0, at port-0 latencies of 35 and 47 cycles
   * - ``reduce_root_reset_then_clean``
     - Dual
     - 150 / 60
     - A REDUCE of 2 rows of 57 columns to ROOT 0 (SRC_ADDR and port latencies as above) with CTRL.ENG_RESET written 71 cycles after the doorbell on PU 0 alone and 74 cycles after it on PUs 0 and 1. The reset ends, then a clean GEMM on PU 0 and a clean REDUCE of the same shape, each within its bound
   * - ``reduce_sparse_then_reduce``
     - Full
     - 20 / 60
     - A REDUCE of 1 row of 63 columns over PU_MASK 0xFFFE to ROOT 15, then a REDUCE of 1 row of 32 columns over every PU to ROOT 0 at a 4 KB aligned SRC_ADDR, whose upstream direction holds no chunk. Each exact and within its bound
   * - ``reduce_sparse_then_broadcast``, ``reduce_sparse_then_allgather``
     - Full
     - 20 / 60
     - The same first REDUCE, then a BROADCAST from PU 0 or a chain all-gather over every PU of 1 row of 256 bytes at a 4 KB aligned SRC_ADDR, so that no source reads pseudo-channel 1

The model's results are checked independently by ``make test-py``: the
REDUCE sums modulo 2^64 and their conversion to every OUT_FMT from partials
near plus and minus 2^51, at 2^59 and across the wrap, the placement of
BROADCAST and SHIFT blocks (chain, subsets, both directions, mesh rows and
columns, the in-place rule) and the bound of section 12.1 for 240 shapes
on both configurations, all recomputed in NumPy from the specification.

The planned case below is not written yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``gemm_k_split_reduce``
     - No command writes 64-bit partials (see the known issues)

The harness holds single ports for the tests above, apart from the
backpressure mode: ARREADY of one read port until a given cycle, and
AWREADY and WREADY of one write port until a given cycle and then on a share
of the cycles, drawn from a generator of their own. Several points of these
tests cannot be seen at the ports of the 16-PU testbench. The cycle of ROOT's
last flit is estimated from its last W beat, the router's ended counts and
commit numbers are exercised but observed only through results and record
order, and a poisoned flit shows only through the PUs that report link
poison, because the destination of a failed collective is not specified.

5.2 Thermal and counter tests
-----------------------------

The tests below check the thermal governor and the performance counters of
the interface specification (sections 5.2, 12.3 and 14) on ``GnCfgDual``.
The harness drives ``temp_i`` from a script per PU, which the thermal model
of ``dv/model`` reads as well, and logs every AR with the cycle in which its
ARVALID rose and its beat count. A read port
is checked against its allowance in every interval of 16, 64, 256 and 1,024
cycles that lies inside a throttled interval, four cycles in from each end.
``thermal_critical_reduce_member`` runs on both configurations and is listed
with the collective tests (section 5.1).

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
   * - ``thermal_critical_mid_gemm_backpressure``
     - 150 / 60
     - ``thermal_critical_mid_gemm`` under HBM backpressure, with ARREADY of PU 1 also held from 100 cycles before the flag takes effect to 27 cycles after, so that an AR raised before the flag is accepted after it. Every stall kind seen, an AR waiting across the flag, no AR raised after it, and no retire limit, because the cycle model assumes full rate
   * - ``thermal_critical_during_abort``
     - 150 / 60
     - A read SLVERR on PU 0's GEMM cancels the later GEMM on PU 1, and PU 1's critical flag takes effect while that item still has reads outstanding. The first GEMM FAILED with the SLVERR code and ERR_PU_MASK of PU 0, the cancelled GEMM ABORTED with code 0 and an empty ERR_PU_MASK, one error record and one MSI, no AR from PU 1 once critical, then recovery and a clean GEMM on PU 1
   * - ``thermal_critical_engine_reset``
     - 150 / 60
     - An engine reset cancels a GEMM on PU 1, whose critical flag takes effect while the item drains in the reset. No record, no error record, no ERROR cause and no halt, the flag kept through the reset, quiet ports, then a clean GEMM once PU 1 has cooled
   * - ``thermal_critical_with_slverr``
     - 150 / 60
     - An OS-S GEMM on both PUs with a read SLVERR on PU 0 and a critical flag on PU 1 while the other item still runs, first with the flag 50 cycles after the SLVERR has halted the ring, then with the flag 400 cycles after the doorbell and the SLVERR on a weight burst read well after it. Both items fail, ERR_PU_MASK holds both PUs, and the code, the address and the error record's PU come from PU 0, the lowest failing PU, in both orders, then recovery and a clean GEMM
   * - ``thermal_critical_at_finish``
     - 150 / 60
     - A GEMM on PU 1 timed once with the HBM model answering in issue order, then run with PU 1's critical flag taking effect 8 cycles after the item's last W beat, while a B response is outstanding, which completes OK and exact, then with the flag 97 cycles before the item's last AR, which fails the GEMM with code 0x08 and no AR after the flag, then recovery. The cycle in which the epilogue hands over its last result is not visible, so the flag is not placed between it and the last W beat
   * - ``perf_stall_weight``
     - 150 / 60
     - An OS GEMM on PU 1 (M = 8, K = 2,048, N = 256) run clean and then with both read ports of PU 1 holding ARREADY low for 500 cycles from 800 cycles after the doorbell. The weight stalls of PU 1 grow by at least 250 over the clean run, the result stalls by at most 50, and stalls stay within busy cycles
   * - ``perf_stall_result``
     - 150 / 60
     - An OS GEMM on PU 1 (M = 32, K = 256, N = 1,024) run clean and then with PU 1's write port taking nothing for 4,000 cycles from 400 cycles after the doorbell. The result stalls grow by at least 1,000 over the clean run, the weight stalls by at most 400, and stalls stay within busy cycles
   * - ``thermal_duty_write_timing``
     - 150 / 60
     - PU 1 throttled at duty 1 during an OS GEMM, and THERM_DUTY written to 16 after 1,500 cycles. The duty-1 allowance before the write, the duty-16 allowance from ``a + 3``, and more than the duty-1 allowance of beats in the 16 cycles from 7 cycles after the write. The cycle ``a + 3`` is not resolved at the ports, and a design that waited for the next window could pass when the write falls late in a window
   * - ``thermal_critical_idle``
     - 150 / 60
     - Critical on an idle PU fails nothing, the next item on it fails at its start with no read or write, then recovery
   * - ``thermal_reduce_throttled``
     - 150 / 60
     - REDUCE of 8x1024 INT64 partials with the last PU throttled at duty 4: exact sums computed in the test, the throttled bound of section 12.3, no faster than the member's allowance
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
   * - ``thermal_is_k_tiles``, ``thermal_is_k_tiles_sweep``
     - 150 / 60
     - PU 1 reads 560 (throttle flag set, critical not) while IS GEMMs across K tiles run on it (M = 2 in the 8x128 shape, N = 64, DATAFLOW 2) at THERM_DUTY 8 and then 1. Each is bit-exact, within the throttled bound of section 12.3, no faster than ``16 / N`` cycles per step less one window, and within the read allowance. K = 2C in CI, K of 2C to 6C in steps of C in the sweep

5.3 Attention tests
-------------------

The ATTENTION tests live in ``dv/tests/gn_attention_tests.h`` and run on
``GnCfgDual``. The command engine of the reference model completes ATTENTION
UNSUPPORTED, as the release does, so each test sets the scoreboard's
``attention_built`` flag. The scoreboard then takes every legal ATTENTION
through the model's attention reference (``attention_execute``,
``attention_legal`` and ``attention_bound``), with the HBM faults and
critical PUs of the test applied as for a GEMM (sections 9.1.6 and 10 of the
interface specification). Every Y byte of every PU is compared with the
model, every other HBM byte must keep its value, the reads must cover the Q
rows, the valid lengths and the K and V bursts of section 9.1.5 exactly once,
and every record and error record must match. A command that the test does
not mark as irregular must retire within its bound of section 12.4, or of
section 12.3 while a PU is throttled. Each test fails while ATTENTION
completes UNSUPPORTED, because it holds at least one ATTENTION that must
retire OK, and the testbench names every UNSUPPORTED record of such a command.

The operands are FP8 codes with exponents from -3 to 2 unless a test gives
them, drawn separately for every PU of the mask, with the bytes of the tokens
from CTX to the end of the last burst drawn as well. Q rows lie at a stride of
192 bytes and Y rows at one spare beat apart, so a read or write of a gap
shows. FP8 and INT8 outputs get an OUT_SCALE that spreads the model's results
over the format.

The tests are listed in the table. The three cases at the maximum context
run in ``make regress`` only (section 2.1), because their bounds add up to
66,384 cycles for GQA and 2.98 million for the five MQA groups, and the
others run in CI. On this release every case fails within 12 s when the
``GnCfgDual`` testbench of ``make test-top`` runs it alone with that target's
arguments, because each ATTENTION completes UNSUPPORTED.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Test
     - Lr / Lb
     - Checks
   * - ``attention_gqa_contexts``
     - 150 / 60
     - GQA groups of 8 heads at contexts 1, 255, 256, 257 and 4,096 (one command each, every output format, PU 0, PU 1 and both PUs), and groups of 1 and 5 heads
   * - ``attention_gqa_context_max``
     - 150 / 60
     - A GQA group of 8 heads at 32,768 tokens on both PUs (``make regress``)
   * - ``attention_mqa_contexts``
     - 150 / 60
     - MQA groups of 9, 32, 33, 64 and 80 heads at context 1, 33 heads at 130 tokens on both PUs and 80 heads at 71 tokens with FP8 output, so that the panels of a block are replayed for the second and third head groups
   * - ``attention_mqa_context_max``, ``attention_mqa_context_max_wide``
     - 150 / 60
     - MQA groups of 9 and 32 heads, and of 33, 64 and 80 heads, at 32,768 tokens (``make regress``)
   * - ``attention_masked_rows``
     - 150 / 60
     - Valid lengths 0, 1, 255, 256, 257, CTX, CTX + 1 and 2^32 - 1 in a GQA command on both PUs, 0, 1, 63, 64, 65, 255, 256, 257, CTX, CTX + 1 and 2^32 - 1 in an MQA command, a command whose every row is masked and LEN_EN with every length at CTX
   * - ``attention_extremes``
     - 150 / 60
     - SCALE 3e38 with every K row one of three, so the maximum is tied within and across blocks (GQA and MQA), Q, K and V codes 0x7E, 0xFE, 0x7F, 0xFF and 0x80 (GQA and MQA), V_SCALE 3e38 with V of ±448 to FP32 and BF16, FP8 and INT8 outputs at an OUT_SCALE of 1e6, and one valid token with V_SCALE 2^-118
   * - ``attention_slverr_mid``
     - 150 / 60
     - The target shape with SLVERR on the V burst of token 1,892 (block 7 of 16), which must be a weight-class burst while the weight FIFO is full, then a second command with SLVERR on a K burst. Each fails with the burst's address and one error record, the NOP and the GEMM on PU 1 behind it retire ABORTED, one MSI each, no byte outside Y is written, and a clean ATTENTION follows
   * - ``attention_abort_replay``
     - 150 / 60
     - An MQA command of 64 heads and 1,024 tokens on PU 0 is aborted by a weight-burst SLVERR of an earlier GEMM on PU 1 while it streams (it must have taken some but not all of its beats, and some of its bursts must have waited at RREADY low). It retires ABORTED, its reads drain, and a clean MQA command follows
   * - ``attention_interlocks``
     - 150 / 60
     - The target shape, then MQA groups of 32 heads on PU 0 and 64 heads on PU 1 at 512 tokens, with read latencies of 150, 40, 200 and 90 cycles on the four read ports and an AR hold of 10 to 300 cycles on a random port every 400 cycles. Bit-exact, the bound not checked
   * - ``attention_head_groups``
     - 150 / 60
     - The same 300 tokens and Q rows as a GQA command of 8 heads, an MQA command of 9 and one of 16, and two GQA commands of 8, each against the model of its own command. The model must give the 8-head and 9-head commands different bits for some element
   * - ``attention_q_one_port``
     - 150 / 60
     - 64 heads with Q rows at a stride of 512 bytes, so that every Q beat uses one port (``Tq`` = 128), at context 1 within the bound, then at a stride of 320 bytes
   * - ``attention_throttled``
     - 150 / 60
     - The target shape with PU 0 throttled before the command and in the middle of it (cycles 3,000 to 6,000), within the throttled bound, then the critical flag in QK(0) and in PV(0) by the cycle model's schedule, and at the first Y write burst, each failing with code 0x08 within ``max(T, c + Lr + Lb + 400)``, with recovery and a clean command
   * - ``attention_engine_reset_mid``
     - 150 / 60
     - Engine reset in the tenth block of the target shape on PU 0 with an MQA command queued behind it, and in a second run at its first Y write burst. No record for either, CMD_HEAD at the tail, quiet ports, then a NOP and a clean ATTENTION within their bounds
   * - ``attention_then_gemm``
     - 150 / 60
     - Under one doorbell on PU 0: ATTENTION of 8 heads, a 32-row FP8 OS GEMM, a 16-row INT8 IS GEMM, ATTENTION of 12 heads with FP8 output and an INT8 GEMM, each bit-exact and within the sum of the bounds
   * - ``attention_after_kv_write``
     - 100 / 250
     - The decode step of a GQA layer (REQUANT writes the K row of token 300 and a GEMM with FP8 output its V row, then ATTENTION at CTX = 301) and of an MQA layer (REQUANT with Y_LAYOUT 1 and 2 writes the entries of token 70, then ATTENTION at CTX = 71), with the write response slower than the read. Then a write SLVERR on the tenth beat of the next column entry, which aborts the ATTENTION behind it, and an engine reset at the first write burst of the next pieces entry. Every other byte of the panels must keep its value, and the entries are written again for a clean ATTENTION
   * - ``attention_backpressure``
     - 200 / 60
     - The target shape and 33 heads at 300 tokens on both PUs with FP8 output, under the HBM backpressure mode, bit-exact, with every kind of stall applied. The bound is not checked
   * - ``perf_attention``
     - 150 / 60
     - The target of section 13, one GQA group of 8 heads and 4,096 tokens on one PU with FP32 output, within its bound (the model's 9,072 cycles, checked against section 12.4) and within 9,400 cycles

The planned checks that need internal signals cannot be made from the ports
of ``gn_top`` and are not part of ``attention_interlocks``. They are the
round-robin grants of the activation and accumulator buffers withheld at
random, single-bit ECC errors in score rows, and the assertions that no P
word is read and no slot is written before it is released. They belong to a
PU-level test once the attention sequencing exists. The points at which
``attention_throttled`` places the critical flag in a QK and a PV tile come
from the cycle model, not from the design, so the test cannot show that the
flag met the tile it names.

The reference model of ATTENTION is checked now. ``make test-model`` runs
hand-worked cases (the target bound of 9,072 cycles, the waits of short
contexts, three head groups, Q rows on one port, a fully masked row, one
valid token, blocks below the running maximum against float64, tied maxima
at a SCALE of 3e38, saturated codes, NaN codes, both MQA layouts, 19 illegal
forms and the KV cache entries of VECTOR with 7 illegal forms of Y_LAYOUT).
``make test-py`` recomputes the result of 44 legal commands bit for bit in
NumPy from section 9.1 of the interface specification, among them the
contexts and cases of CP47 and CP48, checks the legality of 22 illegal forms
and the bound of every legal command, and measures the error against a
float64 softmax of the same operands. The worst error is 0.0074 of the range
of V against the limit of section 9.1.3, and 32.0 % of the elements are
within 1 BF16 ulp, which misses the vector accuracy target (Known Issues).

5.4 K tiles, chunked loads and the POLICY 0 table
-------------------------------------------------

IS across K tiles is built and chunked activation loads are not. The PU
cases below run IS across K tiles in ``make test-pu``. Each compares every
output byte with the testbench's own GEMM reference, which sums the exact
products in column order, checks that every weight, X, scale and residual
beat is read exactly once, and checks the cycle count against the bound of
section 12 with its K-tile terms (read latency 150, write latency 60). Cases
named ``single`` run once at full rate and once more under HBM backpressure,
where the bound is not checked.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Checks
   * - ``ktile_m4_c_plus_1``, ``ktile_m12_c_plus_1``, ``ktile_m32_c_plus_1``
     - K = C + 1 in 8x128, 16x64 and 32x32, a last K tile of one column
   * - ``ktile_m8_two_c``, ``ktile_m16_two_c``, ``ktile_m32_two_c_fp8_out``, ``is_k_over_c_two_k_tiles``
     - K = 2C in each shape, with residual, FP8 input and every output format between them
   * - ``ktile_m32_ragged_k_and_n``, ``ktile_m16_ragged_fp8_resid``, ``ktile_m3_ragged_int8_out``
     - Several K tiles with a last K tile of fewer panels and a narrow last output tile (M = 32, K = 100, N = 203 among them)
   * - ``ktile_m8_many_tiles``, ``ktile_m1_gemv``
     - Five output tiles of five K tiles each, and a GEMV of eight K tiles
   * - ``ktile_rule_auto_is``, ``ktile_rule_k_over_4d_os``
     - DATAFLOW 0 giving IS at M = 32, K = 100, N = 400 and OS by the first row of the rule at M = 8, K = 200, N = 600
   * - ``ktile_k16384_fp8_max``, ``ktile_k16384_int8``
     - K = 16384 at M = 4 with every FP8 product at ``448 x 448`` of one sign, then of the other sign with a residual, random INT8 and every INT8 product at ``-128 x -128``
   * - ``ktile_random_bounds``
     - Twelve IS GEMMs with K > C of random M, K up to 700, N up to 300, DTYPE, OUT_FMT and residual from a fixed seed, each alone against its bound
   * - ``ktile_slverr_later_pass``
     - SLVERR on a weight burst of K tile 2, under backpressure, with a queued item behind it and a clean item after it
   * - ``ktile_cancel_later_pass``
     - A cancel during the fourth pass of M = 32, K = 256, N = 256 with a queued item, both reported cancelled, then a clean K-tiled item within its bound
   * - ``ktile_between_items``
     - K-tiled items between short IS and OS items and shape changes, under backpressure
   * - ``ktile_cancel_at_stationary_stall``, ``ktile_cancel_sweep_latency20``
     - M = 2, K = 152, N = 64 in FP8 at read latency 20, cancelled 0, 5, 20 and 40 cycles after the array begins to hold the stationary load of K tile 1, and (make regress only) in every cycle from 40 to 139 and every seventh cycle to 519, each with a spared item behind it, then a clean K-tiled item
   * - ``ktile_throttled``, ``ktile_throttled_long``
     - M = 2 with K = 2C at THERM_DUTY 8 and 1 with the throttle flag set, and (make regress only) K from 2C to 6C, each also under backpressure, against the reference and not the bound

The tests below run IS across K tiles and chunked activation loads
(interface specification, sections 8.8, 8.9 and 12), the POLICY 0 selection
table with ROOT (sections 6.5 and 8.5) and the MOE body rules of section 6.5.
The RTL of this release builds IS across K tiles, the selection table
with ROOT and the MOE body rules, but not chunked loads, whose tests fail
and are listed in Known Issues, section 4.

The reference model follows each of these features behind a flag of its
configuration: ``k_tiles`` (IS with K > C, and the first row of the dataflow
rule of section 8.6), ``chunked_loads``, ``policy_table`` (the selection
table, ROOT in word 12 and the legality of the partitioned policies) and
``moe_legality``. Every flag is off by default, which is the behaviour of
the release. Each test below turns on the flags of the feature it runs,
whatever the build has. The testbench option ``--features`` turns flags on
for every test, and ``make test-top`` passes ``TB_FEATURES`` to it, so that
once a feature is merged the older tests (``unsupported`` among them) expect
its behaviour.

Every GEMM is compared bit for bit with the model, every X, scale, residual
and weight beat is checked to be read as section 8.7 requires (X once per
tile group), and every command is checked against its bound at full rate.
Each long command prints its measured cycles and its bound. The table lists
the tests, all on ``GnCfgDual`` except ``policy_table_full``.

.. list-table::
   :header-rows: 1
   :widths: 26 10 8 56

   * - Test
     - Lr / Lb
     - Set
     - Checks
   * - ``is_k_tiles_m8``
     - 150 / 60
     - CI
     - DATAFLOW 2, M = 8: K = 129 (C + 1, a last K tile of one column in one panel), N = 100, and K = 256, N = 512 with the bound of 1,768 cycles. MACs of ``Kt x Ns`` steps
   * - ``is_k_tiles_shapes``
     - 150 / 60
     - CI
     - 16x64 with K = 80 (a last K tile of one panel) and N = 203 (a last output tile of 16 columns), FP8 with a BF16 residual; 32x32 with K = 33 and with K = 200, N = 200; the automatic rule giving IS at M = 32, K = 100, N = 203. MACs of both PUs
   * - ``is_k_tiles_k4096``
     - 150 / 60
     - regress
     - DATAFLOW 2 without chunks at K = 4,096, M = 8, N = 128 (32 K tiles), and K = 4,000, M = 5, N = 150. MACs
   * - ``dataflow_rule_k_over_4d``
     - 150 / 60
     - CI
     - DATAFLOW 0 giving OS by the first row of the rule for M = 8, K = 136, N = 4096 and for M = 32, K = 160, N = 256, both of which the other rows give IS
   * - ``dataflow_rule_example``
     - 150 / 60
     - regress
     - DATAFLOW 0 giving OS for M = 32, K = 256, N = 4096, the bound of 33,672
   * - ``chunked_os_short``
     - 150 / 60
     - CI
     - OS with a last chunk of one column at M = 8 (K = 8,193) and M = 32 (K = 2,049, FP32 residual)
   * - ``chunked_os_s_dual``
     - 150 / 60
     - regress
     - A chunked OS-S GEMM over both PUs, M = 8, K = 8,256, N = 256
   * - ``chunked_groups_short``
     - 150 / 60
     - CI
     - OS, M = 32, K = 2,112, N = 160: five output tiles in two groups, X read twice and every other beat once
   * - ``chunked_is_short``
     - 150 / 60
     - CI
     - IS, M = 16, K = 4,097, N = 64: three chunks and 65 K tiles. MACs
   * - ``chunked_os_m8_k16384``
     - 150 / 60
     - regress
     - OS, M = 8, K = 16,384, Ns = 256, INT8 and FP8, the first with the bound of 35,090
   * - ``chunked_os_m32_k4096``
     - 150 / 60
     - regress
     - OS, M = 32, K = 4,096, Ns = 128, the bound of 18,702
   * - ``chunked_os_m5``
     - 150 / 60
     - regress
     - OS, M = 5, K = 13,057 (chunks of 6,528, 6,528 and 1), FP8 output with a residual
   * - ``chunked_groups``
     - 150 / 60
     - regress
     - OS, M = 8, K = 16,384, Ns = 520: two groups, the bound of 86,003, X read twice
   * - ``is_long_k``
     - 150 / 60
     - regress
     - DATAFLOW 2 with chunks: M = 8, K = 16,384, N = 128; M = 32, K = 4,096, N = 64; M = 32, K = 16,384, N = 128 in FP8 with the bound of 269,686
   * - ``exactness_limit``
     - 150 / 60
     - regress
     - K = 16,384 with every FP8 product at 448 x 448 and the INT8 products -128 x -128 and -128 x 127, OS and IS, M = 8 and 32, FP32 output with unit scales. Besides the model, every output is compared with the exact sums 3,288,334,336, -3,288,334,336, 268,435,456 and -266,338,304
   * - ``is_k_tiles_errors``
     - 150 / 60
     - CI
     - SLVERR on a weight burst of the second K tile of an IS item (M = 8, K = 256) with a NOP behind it that retires ABORTED, and an engine reset after 2,000 R beats of an IS item with 32 K tiles, each followed by GEMMs that must pass
   * - ``is_k_tiles_cancel``, ``is_k_tiles_cancel_sweep``
     - 20 / 60
     - CI, regress (sweep)
     - An IS GEMM over two K tiles (M = 2, K = 152, N = 64, FP8, DATAFLOW 2), run clean once (422 cycles), then stopped by a WATCHDOG of ``p`` cycles and by CTRL.ENG_RESET written ``p`` cycles after the doorbell. The expiry gives the watchdog record of ``watchdog_item_start`` and the reset leaves no record, CMD_HEAD at the tail and quiet ports, and each stop is followed by the same GEMM, bit-exact and within its bound. ``p`` is 92 and 114 in CI and every second cycle from 70 to 114 in the sweep
   * - ``is_k_tiles_backpressure``
     - 150 / 60
     - CI
     - IS with K tiles at M = 8 (K = 129) and M = 16 (K = 80) under backpressure, every stall kind applied
   * - ``chunked_errors``
     - 150 / 60
     - CI
     - DECERR on the chunk 2 read of X and SLVERR on a weight burst in the segment of chunk 1 (M = 32, K = 2,049), each with a NOP behind it that retires ABORTED, and an engine reset after 1,000 R beats of a chunked item, each followed by GEMMs that must pass
   * - ``chunked_backpressure``
     - 150 / 60
     - CI
     - Chunked OS and chunked IS at M = 32, K = 2,049 under backpressure, every stall kind applied
   * - ``chunked_latency_200``
     - 200 / 60
     - regress
     - Chunked OS with RREADY held on weight beats, and chunked IS, at a read latency of 200 with reordering
   * - ``policy_table_dual``
     - 150 / 60
     - CI
     - Rows 1, 3, 4, 5 and 6 with ROOT 0 and 1 (row 1 with ROOT outside PU_MASK), rows 5 and 6 with an X_STRIDE of half of K, which only IS-ST accepts, the mask that meets no row (N = 1, K = 1), ROOT at ``num_pu``, ROOT with POLICY 2, POLICY 3 with ROOT 1 and on one PU, then a clean OS-S GEMM. Single and OS-S run bit-exact, IS-S, OS-ST and IS-ST complete UNSUPPORTED, the rest FAILED illegal
   * - ``policy_table_full``
     - 150 / 60
     - regress
     - (``GnCfgFull``) masks of 3, 5, 7, 13 and 16 PUs, the grids 1x3, 2x2 and 4x4 and the mask 0x0421, through rows 3 to 7, and two masks that meet no row
   * - ``moe_legality``
     - 150 / 60
     - CI
     - A legal MOE on two PUs and on one completes UNSUPPORTED. MOE with no tokens, DST_PU outside PU_MASK, OUT_SCALE with FP32 output, TOPK_K above 8, E_STRIDE below an expert block or a nonzero POLICY completes FAILED illegal

Row 7 of the selection table cannot be reached on two PUs, because every
mask of ``GnCfgDual`` is a grid of 1 x 2 and rows 5 and 6 take every shape
with N or K of 2 or more. It is run only by ``policy_table_full`` and by the
four-PU and sixteen-PU runs of ``policy_table`` (test-ctl).

The CI set keeps at least one short case of each feature:
``is_k_tiles_m8``, ``is_k_tiles_shapes``, ``dataflow_rule_k_over_4d``,
``chunked_os_short``, ``chunked_groups_short``, ``chunked_is_short``,
``is_k_tiles_errors``, ``is_k_tiles_backpressure``, ``chunked_errors``,
``chunked_backpressure``, ``policy_table_dual`` and ``moe_legality``. By
their bounds these take about 115,000 cycles together.
The cases of 14,000 to 325,000 cycles, the chunked OS-S case, the second
latency variant and the 16-PU case run in ``make regress`` only. A
``GnCfgDual`` cycle costs a few milliseconds of CPU time, so the CI cases
add several hundred CPU seconds to ``make test`` once the features pass.

The following checks of the earlier plan are not made. The spacing of IS
steps (no two steps closer than ``S_K`` cycles), the weight-stall and
result-stall counters and the hold of a chunk load for its half are not
visible at the ports of ``gn_top`` and are left to the planned unit cases.
``is_swap_cost``, ``chunked_y_over_x``, ``chunked_os_s_all_pus``,
``chunked_os_s_m32`` and ``chunked_throttled`` are not written. No error is
placed during an accumulating drain.

The unit cases planned with them are ``is_k_tiles_spaced`` (steps no closer
than ``S_K`` cycles, which no PU case checks), ``chunked_os``, ``chunked_is``, ``chunk_cancel_sweep`` and
``stop_while_half_held`` in test-pu, ``chunk_hold_rule`` (reserved bursts
ahead of weight bursts, the weight limit of a segment whose chunk is out,
with the FIFO full), ``chunk_landing_halves`` and ``chunk_abort_held`` in
test-dma, and in test-mem the accumulator buffer with accumulating IS drains
in each shape and an accumulating OS drain, with the round-robin wait against
9 + 2D cycles, single-bit errors in every row of one bank (ECC_CORRECTED
against the model, ``a_scrub_room`` holding), a scrub queued in every bank at
every block boundary of an 8x128 IS accumulation (no partial lost or
stalled), and an uncorrectable error in a lane that an accumulation reads.
None of them is written.

5.5 VECTOR and decoder-layer tests
----------------------------------

The tests below run VECTOR commands on ``gn_top`` against the reference
model with its vector operators turned on (``Model::vector_built``), so they
expect the operators of section 9.2 of the interface specification, its
legality rules of section 6.5 and its bounds of section 12.2. This release
runs ADD, DEQUANT, REQUANT, MUL with every activation, SILU and GELU, so
``vector_add``, ``vector_mul``, ``vector_dequant``, ``vector_requant`` and
``reduce_converter_extremes`` pass, and so do ``vector_units_elementwise``,
``vector_edge_masked_elementwise``, ``vector_edge_nan_elementwise``,
``vector_edge_subnormal``, ``vector_mul_act_underflow``, ``vector_silu``,
``vector_gelu``, ``vector_mul_silu``, ``vector_mul_gelu``, ``vector_ordering``,
``vector_edge_fp8_input``,
``vector_edge_fp8_output``, ``vector_edge_int8_output``,
``vector_edge_bf16_overflow`` and ``vector_reset_offsets`` of the second
table, as do ``vector_rmsnorm_subnormal_products``, ``vector_wide_fp8_scale``
and ``vector_add_beyond_fp32``, which check the wide results of section
9.2.2, and ``vector_rotary_beyond_fp32`` and
``vector_rotary_subnormal_products``, which check the wide ROTARY result of
section 9.2.5. ``vector_backpressure``, ``vector_slverr_read`` and
``vector_slverr_write`` run the built operators and pass, and their cases
with LAYERNORM, TOPK and SOFTMAX_BLOCK are listed. Every other test uses an operator that completes UNSUPPORTED or, for
the KV entries, a Y_LAYOUT that the design rejects, fails and is listed in
``dv/known_failures.txt``. The test ``unsupported`` stages a legal SOFTMAX
as its unbuilt VECTOR operator. SOFTMAX now runs, and the model expects it
to, so the case no longer checks the UNSUPPORTED record of VECTOR. It has
not been run on this design.

Each test compares every HBM byte of every PU with the model, so a Y byte,
a SOFTMAX_BLOCK state or a write outside them that differs fails it. It
compares every completion record, checks every read beat against the beats
of section 9.2.7 (each X, X2, P, B, LEN, position and state beat once per
PU, a rotary table row once per unit and a ROTARY X beat once per unit that touches it) and checks every command from its
CMD_TAIL write to its record against ``vector_bound``, except where the
test injects an error or a reset or runs under backpressure. Operands are
drawn separately for every PU of the mask from fixed seeds. FP8 and INT8
outputs get an OUT_SCALE that spreads the FP32 results over the format's
range with some saturation. With LEN_EN, the valid lengths are drawn from 0,
1, COLS, above COLS, 0xFFFFFFFF and values below COLS.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Test
     - Lr / Lb
     - Checks
   * - ``vector_softmax``, ``vector_softmax_block``, ``vector_rmsnorm``, ``vector_layernorm``, ``vector_silu``, ``vector_gelu``, ``vector_rotary``, ``vector_dequant``, ``vector_requant``, ``vector_add``, ``vector_mul``, ``vector_mul_silu``, ``vector_mul_gelu``, ``vector_topk``
     - 150 / 60
     - One operator (MUL once per ACT) with every IN_FMT and every OUT_FMT it allows, and every IN2_FMT for ADD and MUL, in batches of one to three commands per doorbell. Random shapes of 1 to 4 rows, row operators up to 298 columns and units of 17 to 20 short rows, element-wise operators up to 397 columns and rows of 2,049 to 2,544 columns over two units, rotary head dimensions from 2 to 128 and rows of 22 heads of 96 over two units, TOPK of 1 to 64 experts with TOPK_K up to 8 and TOPK_ALL, CHAN_EN, rows packed or spaced by one or two spare beats
   * - ``vector_edge_inputs``
     - 150 / 60
     - The LayerNorm row of 5,118 ones with one ``1 + 2^-7`` and one ``1 - 2^-8`` (FP32 and BF16 output), rotary products that nearly or exactly cancel, logits near the FP32 limit at SCALE 1 and 2 in SOFTMAX, TOPK and SOFTMAX_BLOCK, rows with every element masked and all but one, LEN 0 and 1 with finite, -inf and NaN states, subnormal inputs and results in element-wise operators, RMSNORM of 2^-76 with EPS 2^-149, FP8 at and past 448 and INT8 past its ends in REQUANT and in scaled outputs, FP8 input codes 0x7E, 0xFE, 0x7F, 0xFF and 0x80, NaN and infinity in every operator, BF16 overflow
   * - ``vector_pu_masks``
     - 150 / 60
     - RMSNORM and MUL with SiLU on the lowest PU, the highest PU, every PU and, on ``GnCfgFull``, 0x0F0F: every PU of the mask reads and writes its own operands, no other PU reads or writes (test-top and test-top-full)
   * - ``vector_ordering``
     - 100 / 250
     - Section 7.3 with write responses slower than reads: GEMM output as the X of RMSNORM and its FP8 output as the X of the next GEMM on one PU, an in-place GELU (Y over X) after a SiLU that read the same X and before a DEQUANT that reads the result, two commands writing one Y, a VECTOR output carried by BROADCAST to the last PU and read there by SOFTMAX, REDUCE sums read by SiLU on ROOT before a GEMM, and a VECTOR on one PU released by the semaphore signal of a VECTOR on the other, closed by a BARRIER
   * - ``vector_backpressure``, ``vector_backpressure_layernorm_topk_block``
     - 150 / 60
     - Three rounds of eight operators on masks of one and both PUs, under backpressure, with every stall kind seen. Both cases draw every command of a round. The first stages SOFTMAX, ROTARY, ADD, MUL and REQUANT with a GEMM behind them under one doorbell, and the second LAYERNORM, TOPK and SOFTMAX_BLOCK
   * - ``vector_slverr_read``, ``vector_slverr_write``
     - 150 / 60
     - SLVERR on an X2 read burst, or on a Y write burst, in the middle of a 16-unit ADD on the last PU: FAILED with code 0x01 or 0x03 and the burst address, the next VECTOR (SILU) ABORTED, one error record, one MSI, ports drained, no fetch while halted, then a clean GEMM on the same PU
   * - ``vector_slverr_read_layernorm``, ``vector_slverr_write_layernorm``
     - 150 / 60
     - The same error and recovery, then a clean LAYERNORM and GEMM on the same PU
   * - ``vector_engine_reset``
     - 150 / 60
     - Engine reset while both PUs run a 16-unit ADD with write bursts open: every open burst completes before the reset ends, CMD_HEAD at the tail, no records, then a clean VECTOR on each PU
   * - ``vector_abort``
     - 150 / 60
     - A GEMM on PU 0 fails on a delayed SLVERR while a later 16-unit ADD on the last PU is writing: the ADD is cancelled and retires ABORTED, then a clean VECTOR on that PU
   * - ``vector_illegal``
     - 150 / 60
     - 82 bodies, each a legal command with one rule of section 6.5 broken (PU_MASK, DATAFLOW and POLICY, unknown OP, every reserved field, every field that the operator does not use, ROWS, COLS and ACT 3, addresses above bit 31 and ranges past 2^32, every address and stride alignment, strides below a row, the slot limits of row operators and SOFTMAX_BLOCK, the 64 KB parameter limit, SCALE, OUT_SCALE and EPS values, OUT_FMT of REQUANT and TOPK, TOPK limits, HEAD_DIM rules and the Y_LAYOUT rules), each checked illegal by ``vector_legal`` and expected to retire FAILED with ILLEGAL_CMD, log its record and halt the ring, after the thirteen legal bases, one of them a column entry, have run
   * - ``decoder_layer``
     - 150 / 60
     - Two small decoder layers, on PU 0 and on the last PU, their commands interleaved in one ring: RMSNORM to FP8, Q, K and V projections (FP8 GEMMs, K = 128, to FP32 and BF16), ROTARY of Q and K (head dimension 32), the rotated Q requantized to FP8 in place of attention, output projection, residual ADD, RMSNORM, gate and up projections (N = 256), MUL with SiLU to FP8, down projection (K = 256) and residual ADD, for four tokens at width 128. Each step reads what the step before it wrote on its PU. The first layer's last step signals a semaphore that a SEMAPHORE WAIT then takes, before a BARRIER. The same layer is checked against NumPy in test-py
   * - ``reduce_converter_extremes``
     - 150 / 60
     - REDUCE over every PU whose column sums lie on each side of the FP32 rounding boundaries at 2^50, 2^51, 2^52 and 2^62 (ties to even and to odd, one above a tie), at 2^24, at -2^63, -2^63 + 1 and 2^63 - 1, and their negatives, each sum split into random 64-bit parts. FP32 output at SCALE 1 for INT8 and FP8 partials, compared with the model and with exact rounding computed by integer arithmetic in the test (test-top and test-top-full)

The tests in the table below add the unit shapes, chains, rankings, KV
entries and edge cases of sections 9.1.7 and 9.2.5 to 9.2.7 of the interface
specification, one test per row of its edge-case table. Each command runs
alone on an idle block and is checked against its own bound, except in the
chain, the backpressure test and the error and reset tests. Where the
specification states a result outright (a probability of exactly 1 or 0.5,
a state word, a TOPK index, an FP8 or INT8 code), the test also checks the
model's result against that value. Where it states an accuracy, the test
checks the model against float64 computed in the test, so a model that
drifts from the definitions fails there too.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Test
     - Lr / Lb
     - Checks
   * - ``vector_units_softmax``, ``vector_units_rmsnorm``, ``vector_units_layernorm``, ``vector_units_softmax_block``, ``vector_units_topk``
     - 150 / 60
     - Row widths that give units of 16, 8, 4, 2 and 1 rows and the widths on either side of each limit, each with a partial last unit, LEN_EN on, every command against its bound. SOFTMAX_BLOCK stops at units of 4 rows, because smaller units share state beats (Known Issues, section 3)
   * - ``vector_units_elementwise``, ``vector_units_rotary``
     - 150 / 60
     - Rows of 4,129 elements over three element-wise units with valid lengths inside the second unit, and ROTARY with head dimensions 24, 250, 6 and 512 over two or three units of whole heads
   * - ``vector_softmax_block_chain``
     - 150 / 60
     - Five SOFTMAX_BLOCK steps over 8 rows of 256 scores under one doorbell, each reading the state the previous step wrote, with a maximum that grows on three steps, one that does not and a fully masked block. The model's chain, rescaled by its alphas and divided by the final ``l``, is held to 2^-12 of a float64 softmax of the whole row
   * - ``vector_topk_ranks``
     - 150 / 60
     - 64 experts with ties, +0 and -0, equal product words told apart by their residual and placed against index order, masked experts, fewer ranked experts than TOPK_K, LEN below the ranked count and above COLS, +inf experts and a NaN, for TOPK_K 8, 3 and 1, with and without TOPK_ALL. Indices against a ranking of the exact products made in the test, weights against float64 to 2^-14
   * - ``vector_layernorm_mean``
     - 150 / 60
     - The row of section 9.2.5 (5,118 ones, one ``1 + 2^-7``, one ``1 - 2^-8``) to FP32 and BF16. The ones' outputs of the model within 1 BF16 ulp of float64, after the test has shown that a plain FP32 mean misses by more than 8
   * - ``vector_rotary_cancel``
     - 150 / 60
     - Head dimensions 6, 24, 40 and 250 with products that cancel exactly, nearly and not at all. The model within two FP32 ulp of float64
   * - ``vector_reduction_order``
     - 150 / 60
     - RMSNORM and SOFTMAX rows of 1,000 elements whose sums depend on the order, one large element among many small ones. The model against the order of section 9.2.3 as written in the test, with the model's EXP, RECIP and RSQRT, bit for bit
   * - ``vector_kv_entry_column``, ``vector_kv_entry_pieces``
     - 150 / 60
     - ROTARY on PU 0 and REQUANT on every PU (LEN 90 on odd tokens) into MQA panels filled with random bytes, Y_LAYOUT 1 and 2, tokens 0, 5, 31, 33 and 63. Only the entry's bytes change and at most 128 bytes are strobed, the entry equals the plain row of the same command, and the column entry's bound is 64 cycles above the plain row's
   * - ``vector_kv_column_short_heads``
     - 150 / 60
     - ROTARY column entries (Y_LAYOUT 1, FP8, OUT_SCALE 4.0) with HEAD_DIM 16, 8, 4 and 2 on PU 0 and PU 1, tokens 0, 7, 33 and 62 of panels filled with random bytes. Every entry byte of the design against the plain row of the same command on the model, exactly 128 bytes strobed, every other byte of the panels against the fill, and each command within its bound, 64 cycles above the plain row's
   * - ``vector_edge_masked_row``, ``vector_edge_masked_elementwise``, ``vector_edge_all_minus_inf``, ``vector_edge_masked_expert``, ``vector_edge_one_valid``, ``vector_edge_large_logits``, ``vector_edge_scaled_overflow``, ``vector_edge_logit_inf``, ``vector_edge_nan_rows``, ``vector_edge_nan_elementwise``, ``vector_edge_norm_inf``, ``vector_edge_squares_above``, ``vector_edge_squares_below``, ``vector_edge_subnormal``, ``vector_edge_fp8_input``, ``vector_edge_fp8_output``, ``vector_edge_int8_output``, ``vector_edge_bf16_overflow``
     - 150 / 60
     - One row of the edge-case table each, the masked row and the NaN row split into row and element-wise operators, with the stated results checked on the model
   * - ``vector_mul_act_underflow``
     - 150 / 60
     - MUL with ACT 1 and 2, SILU and GELU, each to FP32 and BF16, on 32 pairs: x = -131.75 and -13 with X2 = 0x7F7FFFFF, SiLU arguments from -90 to -256 and GELU arguments from -9 to -14.8 (activations subnormal, below the FP32 range and at the clamp of EXP) times X2 up to the FP32 maximum, products in the FP32 subnormal range, infinite X2 with finite nonzero, zero and infinite x, an overflowing product, a result near 2^127 and a NaN. Every model result within 2 BF16 ulp of the float64 logistic form computed in the test (infinities and canonical NaN exactly), SILU of 0xC2CA469B exactly -860 x 2^-149, every Y byte against the model and every command against its bound
   * - ``vector_rmsnorm_subnormal_products``
     - 150 / 60
     - RMSNORM to FP32 and BF16 of the row of section 9.2.6 (``x_0 = 1.5``, ``x_i = i x 2^-149``, ``P[i] = 2^127``, EPS 2^-20) beside three rows of subnormal ``x_i`` (half of them with at most 12 significant bits) after a normal ``x_0`` of 0.75, 20 or -3, and three rows of 64 with ``P[i]`` from 2^100 to 2^127 and ``x_0`` of 0.05, 200 and -1.5, so that ``g`` differs from row to row. Every model result within 2 BF16 ulp of float64, the table row exactly ``(i g rounded to 24 bits) x 2^-22`` with the model's RECIP and RSQRT, every Y byte against the model and every command against its bound
   * - ``vector_wide_fp8_scale``
     - 150 / 60
     - RMSNORM, MUL with ACT 0 and 1, DEQUANT with CHAN_EN, SILU and SOFTMAX on rows of 32 whose results lie in the FP32 subnormal range, each to FP8 E4M3 and INT8 at an OUT_SCALE between 2^118 and 2^128 chosen so that at least one code would change if ``y_w`` were rounded to FP32 before the scale. Every Y byte against the model and every command against its bound. The accuracy of the model on such inputs is checked by test-vec-accuracy
   * - ``vector_add_beyond_fp32``
     - 150 / 60
     - ADD of terms near the FP32 maximum whose FP32 sum overflows, to FP8 E4M3 at OUT_SCALE 2^-121 and 0.5 and to INT8 at 2^-122 and -2^-123, with an exact zero sum among them. Every code equals the encoding of the float64 sum times OUT_SCALE, and at the small OUT_SCALE values most codes are not saturated
   * - ``vector_wide_overflow_ties``
     - 150 / 60
     - The rows of section 9.2.6 next to an overflow threshold on one PU, one command each: ADD of 0x7F7F8000 and 0xF13CD620 and ROTARY with ``a`` = 0x7F7F8000, ``b = s_j`` = 0x53800000 to BF16, ROTARY with ``a`` = 0x5D118E00, ``b`` = 0x49118E00 at OUT_SCALE 0x61E12000 and ADD of 0x7A634F73 and 0xEDA25BEE at OUT_SCALE 0x449027C4 to FP8 E4M3 and INT8, MUL with ACT 1 at ``x`` = 31 and ``x2`` = 0x7D042108 to FP32, and SILU at 0xC2CA469B to FP32. Every Y byte against the model, whose stated codes are checked, and every command against its bound. Before the output rounding took the side of the exact value the design wrote 0x7F80 for the ADD row. Listed, because the three ROTARY commands miss their bound
   * - ``vector_rotary_beyond_fp32``
     - 40 / 60
     - ROTARY of the row of section 9.2.6 on PU 0 (HEAD_DIM 32, heads 0 and 1 of ``2.5e38 + j x 3e36`` in both halves, table row 0 of 0x3F3504F3, heads 2 and 3 of ordinary values) to FP8 E4M3 at OUT_SCALE 2^-126, INT8 at 2^-123 and FP32, one command each. Element 16 is 0x48, 33 and 0x7F7FFFFF, no upper element of heads 0 and 1 saturates, every FP32 result and every ``q`` of the model (from a second run that writes ``q``) is within 2 BF16 ulp of the float64 rotation with the largest finite value past the overflow threshold, every code is the encoding of its ``q``, every Y byte is checked against the model and every command against its bound
   * - ``vector_rotary_subnormal_products``
     - 150 / 60
     - ROTARY of rows of two heads of 32 whose products lie in the FP32 subnormal range (subnormal and small normal inputs, a row that nearly cancels, and the worked operands ``a`` = 0x00000001, ``c_j`` = 0x3EFF0000, ``b`` = +0), to FP8 E4M3 and INT8 at OUT_SCALE 0x7F7FFFFF and at three OUT_SCALE values of 2^100 or more, each chosen so that a code of one row would change if ``y_w`` were rounded to FP32 before the scale, products with a subnormal factor of 1 to 8 steps that nearly cancel against a product of normal factors whose exponent is up to 24 lower (FP32, FP8 at 2^50 and INT8 at 2^51, with 0x7F000000 x 0x00000001 - 0x3A800001 x 0x397FFFFF stated as 0xA87FFFFE), and rows beyond the FP32 range and in its subnormal range to FP32 and BF16. The accuracy and encoding checks of ``vector_rotary_beyond_fp32``, ``q`` = 0x347EFFFF for the worked operands, every Y byte against the model and every command against its bound
   * - ``vector_rows_backpressure``
     - 150 / 60
     - Multi-unit SOFTMAX, SOFTMAX_BLOCK, RMSNORM, LAYERNORM, TOPK and ROTARY under one doorbell on masks of one and both PUs, under backpressure, with every stall kind seen
   * - ``vector_row_slverr_read``, ``vector_state_slverr_write``
     - 150 / 60
     - SLVERR on an X read of the third unit of an RMSNORM, or on a state write of the second unit of a SOFTMAX_BLOCK, on the last PU: FAILED with the code and burst address, the next VECTOR ABORTED, one record and one MSI, then a clean command of the same operator
   * - ``vector_row_engine_reset``
     - 150 / 60
     - Engine reset while both PUs run an RMSNORM of three units with write bursts open, then a clean RMSNORM on each PU
   * - ``vector_reset_offsets``
     - 150 / 60
     - Engine reset at every second cycle from 50 to 130 after the doorbell of a GELU with LEN_EN on PU 0, across its fetch, dispatch, LEN load and first unit, each followed by a GEMM and a GELU on the same PU. Which of these points meets the LEN descriptor in the DMA was not observed

``decoder_layer`` holds its interleaved steps only to the sum of their
bounds, so it then runs a third layer on PU 0 one step per doorbell, each
step against its own bound. Attention is not built, and the layer uses the
rotated queries requantized to FP8 in its place.

The existing ``reduce_exact_extremes`` converts the sums of eight fixed
partial patterns (``2^51 - 1`` and ``-2^51`` on every member, the two
alternating, ``2^59 - 1``, ``-2^59``, ``2^59``, and ``2^63 - 1`` or ``-2^63``
plus ones that wrap), so it reaches the lane ends and ``P x (2^51 - 1)`` but
no sum that lies on or next to a rounding tie. ``reduce_converter_extremes``
adds those. No single GEMM of this release reaches 2^51, because an FP8 sum of
16,384 products stays below 2^50, so the 64-bit converter input of the design
review is reached only through REDUCE.

5.6 GEMM all-gather tests
-------------------------

The tests of the OS-S GEMM with X_GATHER (interface specification, section
8.14) are written for any PU count and run in ``make test-top`` and ``make
test-top-full``, in CI on ``GnCfgDual`` only (section 2.1). The testbench stores each member's slice of X at X_ADDR
and its weights in the gathered OS layout, both from the reference model's
plan, and compares every HBM byte with the model. ``check_slice_reads``
checks that a member read no beat of X outside its own slice rows. Every
command is checked against its bound of section 12, except where the test
injects an error or a reset or applies backpressure. The projection itself
is ``perf`` (section 5).

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - Test
     - Build
     - ``Lr`` / ``Lb``
     - Case
   * - ``gather_perf_dual``
     - Dual
     - 150 / 60
     - The per-PU share of the projection on two PUs: M = 8, K = 4096, N = 512, BF16 output, within its bound, slice reads checked
   * - ``gather_shapes``
     - Both
     - 150 / 60
     - M = 1 and M = 3 (FP8) with ``Ks`` = 64, whose slot 0 ends inside a buffer word, M = 32 FP8 with FP32 output and residual, M = 17 with INT8 output over two slices per member, and on ``GnCfgFull`` the subsets {0, 2, 11} and {4, 5, 6, 7}, whose chain order differs from their index order
   * - ``gather_chain``
     - Both
     - 150 / 60
     - An OS-S GEMM with INT8 output whose Y is the X of a gathering GEMM at the same local address, over every PU and over {4, 5, 6, 7} ({0, 1} on two PUs), submitted together
   * - ``gather_slverr_slice``
     - Both
     - 150 / 60
     - Read SLVERR on row 5 of the own slice of PU 6 (PU 1), whose item waits behind a GEMM while the other members gather. FAILED with only the failing member in ERR_PU_MASK, although the others take its slice poisoned, the gathering GEMM behind it ABORTED, one record and one MSI, then a clean gathering GEMM
   * - ``gather_weight_err``
     - Both
     - 150 / 60
     - Read SLVERR on burst 80 of the weight stream of PU 5 (PU 1), issued after its slice has landed, and, in a second command, on the burst at row ``3K/4`` of its first panel. Only that PU in ERR_PU_MASK in both, then a clean gathering GEMM
   * - ``gather_weight_err_early``
     - Dual
     - 150 / 60
     - Read SLVERR on each of the first four bursts of the weight stream of PU 1 (offsets 0, 16, 32 and 48 KB), issued with its slice read, in four gathering GEMMs. Only PU 1 in ERR_PU_MASK in every one, whether its slice went out poisoned or clean (the test prints the W bursts of PU 0), then a clean gathering GEMM
   * - ``gather_abort_in_flight``
     - Both
     - 150 / 60
     - A long GEMM on the last PU fails on a late weight burst while the gathering GEMM behind it is committed and the other members send their slices. It retires ABORTED, and the next gathering GEMM is exact
   * - ``gather_engine_reset``
     - Both
     - 150 / 60
     - Engine reset 450 cycles into a gathering GEMM with a second one queued. No records for the cancelled commands, a clean gathering GEMM in the first cycle after the reset, quiet ports and a clean REDUCE
   * - ``gather_after_subset_reduce``
     - Both
     - 150 / 60
     - REDUCE on {0, 1, 2, 3} ({1} on two PUs), a gathering GEMM over every PU and a plain OS-S GEMM, submitted together within the sum of their bounds
   * - ``gather_backpressure``
     - Both
     - 150 / 60
     - A gathering GEMM, a plain OS-S GEMM, an all-gather SHIFT and an FP8 gathering GEMM with M = 3 under HBM backpressure, then the same four at full rate within the sum of their bounds
   * - ``gather_legality``
     - Both
     - 150 / 60
     - POLICY 1 and 3 and a single PU with X_GATHER (ILLEGAL_CMD), mode bit 11 (ILLEGAL_CMD), then DATAFLOW 2, K not a multiple of ``64 P`` and slices beyond the activation buffer (UNSUPPORTED without a halt), and DATAFLOW 0, which the first rule resolves to OS

5.7 HBM timing profile 2 and host port stalls
---------------------------------------------

The HBM model of the other tests answers every read burst after a fixed
latency (150 cycles unless the test gives another). The second timing profile
varies the latency per burst and adds refresh, with the parameters below.
Every AXI rule of the port models still holds. A presented beat or B is held
until it is taken, bursts of one ID return in issue order (every weight-class
read uses ARID 0), every burst is answered exactly once and the RREADY rule of
the interface specification (section 3.4) is checked as in every test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Parameter
     - Profile 2
   * - Read latency
     - Drawn per burst, uniformly from 100 to 200 cycles from the AR handshake to the first R beat, by a generator seeded from the test seed
   * - Return order
     - A burst whose latency has passed can overtake an older burst of another ID. A burst waits for the older bursts of its own ID
   * - Refresh
     - A gap of 80 cycles every 1,000 cycles on every pseudo-channel (8 % of the cycles). Channel 1 of a PU refreshes half a period after channel 0, and PU ``p`` ``p / (2 num_pu)`` of a period after PU 0. The first gap of channel 0 of PU 0 begins 250 cycles after the test body starts, so that a short test meets one
   * - In a gap
     - The read port of the channel holds ARREADY low and presents no new R beat. The write port of the PU holds AWREADY low while either of its channels refreshes and presents no new B for a burst on a refreshing channel. WREADY is not affected
   * - Write response latency
     - 60 cycles from the last W beat, plus any wait for a refresh gap

The cycle bounds of section 12 of the interface specification assume a read
latency of 150, full rate and no refresh, and the specification gives no
bound for this profile. The profile 2 tests therefore check every result,
record, register and read beat exactly against the reference model, as the
tests they reuse do, but check no cycle bound. They print the cycles of their
commands from doorbell to record, summed, beside the sum of their bounds at
``Lr`` = 150, and for the measured single commands below the cycles and the
read rate of every PU from its first AR to its last R beat. Each test also
checks that every drawn latency lies in the range, that a refresh gap held
back an R beat or an AR, and that a burst overtook an older burst of another
ID whenever at least 16 bursts were issued behind an unstarted burst of
another ID (the REDUCE and SHIFT tests issued none). The
profile 2 tests and the bodies they reuse are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Body
   * - ``gemv_int8_os_profile2``, ``gemv_fp8_profile2``
     - ``gemv_int8_os`` and ``gemv_fp8``
   * - ``gemm_int8_formats_profile2``, ``gemm_fp8_formats_profile2``
     - Every output and residual format of INT8 and FP8
   * - ``dataflow_is_override_profile2``, ``dataflow_os_override_profile2``
     - Forced IS and OS
   * - ``os_split_two_pus_profile2``
     - OS-S over both PUs with a residual
   * - ``random_profile2``
     - The constrained-random GEMMs of ``random_full_rate_a`` with short K allowed, seed 0xF66, at least 24 commands with the whole mix
   * - ``perf_dual_profile2``
     - The per-PU share of the projection (``perf_dual``), measured
   * - ``gather_perf_dual_profile2``
     - The same with X_GATHER (``gather_perf_dual``), measured, slice reads checked
   * - ``gather_shapes_profile2``
     - ``gather_shapes``
   * - ``perf_reduce_profile2``
     - The reduce target block on two PUs (``perf_reduce``), measured
   * - ``reduce_subsets_profile2``, ``reduce_one_direction_profile2``, ``reduce_formats_profile2``
     - REDUCE over subsets, with rows of one direction only and in every format
   * - ``allgather_cut_through_profile2``
     - All-gather SHIFT over the chain and the rows of the mesh
   * - ``vector_add_profile2``
     - VECTOR ADD of 8 rows of 4,096 FP32 values on PU 0, measured, then ``vector_add``
   * - ``vector_mul_profile2``, ``vector_dequant_profile2``, ``vector_requant_profile2``
     - ``vector_mul``, ``vector_dequant`` and ``vector_requant``
   * - ``errors_two_commands_profile2``, ``engine_reset_in_traffic_profile2``, ``rst_in_traffic_profile2``
     - DECERR and a delayed SLVERR in two commands, an engine reset and ``rst_ni`` during two GEMMs, each with its recovery

The measured commands gave the figures below on ``GnCfgDual`` (``make
test-top``). The rate is the bytes read by one PU over both of its ports,
divided by the cycles from its first AR to its last R beat. Refresh leaves at
most 92 % of the 128 bytes per cycle of two ports.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Command
     - Profile 2
     - Profile 1 (``Lr`` = 150)
     - Bound and target at ``Lr`` = 150
   * - ``perf_dual_profile2``, M = 8, K = 4096, N = 512, OS-S over 2 PUs
     - 9,834 cycles, 114.0 and 113.9 B per cycle
     - 8,954 cycles (``perf_dual``)
     - Bound 9,136, 16-PU target 9,000
   * - ``gather_perf_dual_profile2``, the same with X_GATHER
     - 9,650 cycles, 113.8 and 114.5 B per cycle
     - 8,804 cycles (``gather_perf_dual``)
     - Bound 9,044
   * - ``perf_reduce_profile2``, 8x1024 partials of 2 PUs, FP32
     - 1,506 cycles, 59.3 and 58.9 B per cycle
     - 1,304 cycles (``perf_reduce``)
     - Bound 1,414, 16-PU target 1,200
   * - VECTOR ADD, 8 x 4,096 FP32 on one PU
     - 4,460 cycles, 63.4 B per cycle
     - 3,922 cycles for the PU's work item alone (``make test-pu``, case ``vector_add_8x4096_fp32``)
     - Bound 4,844

The host model and the MSI sink of the other tests answer at once. In the
host stall mode the host spaces its own transfers and delays its ready
signals, and the MSI sink delays its ready signals and responses, as listed
below. Each delay is drawn uniformly per transfer from the test seed. The
mode starts after the ring setup of the bench, so the command slots,
completion records and MSI writes of the test body meet it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Host stall mode
   * - Host AWVALID, each WVALID beat, ARVALID
     - Raised 1 to 8 cycles after the transaction starts or the previous W beat is taken
   * - Host BREADY, RREADY
     - Low until the valid is seen, then raised 1 to 6 cycles later, on every B and R beat
   * - MSI AWREADY, WREADY
     - Low until the valid is seen, then raised 1 to 8 cycles later
   * - MSI B
     - Presented 5 to 84 cycles after the write is taken (4 cycles otherwise)

The host stall tests run the ring, interrupt and error tests below under the
mode. Each is checked against the model exactly as the test it reuses,
cycle bounds included, because the cycle model does not depend on the host
port. Each also checks that the mode delayed its AW, W and AR and held BREADY
and RREADY low whenever the test made host writes and reads, and held the MSI
AWREADY and WREADY low and delayed the B whenever it sent an MSI.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Test
     - Body
   * - ``registers_host_stall``, ``nop_barrier_semaphore_host_stall``, ``cpl_ring_full_host_stall``
     - Registers, NOP, BARRIER and SEMAPHORE ordering, and the full completion ring
   * - ``illegal_command_host_stall``, ``unsupported_host_stall``, ``collective_illegal_host_stall``
     - Illegal and unsupported commands with their error records and MSI
   * - ``errors_two_commands_host_stall``, ``slverr_weight_fifo_full_host_stall``, ``decerr_reserved_host_stall``
     - HBM error responses, halt, error log, MSI, clear and recovery
   * - ``engine_reset_in_traffic_host_stall``, ``disjoint_out_of_order_host_stall``
     - Engine reset during two GEMMs, and records in ring order
   * - ``thermal_levels_host_stall``
     - Thermal flags and their MSI writes (no host traffic)
   * - ``irq_coalescing``, ``irq_coalescing_host_stall``
     - IRQ_COAL_COUNT of 3: no COMPLETION for two records, COMPLETION and one MSI at the third, again for three records after a W1C, and at once for a command with the IRQ bit. Exact MSI counts, each taken 300 cycles after the expected MSI


6 Formal proofs and model checking
==================================

6.1 DMA read tracker
--------------------

``make formal-dma`` proves with SymbiYosys (``abc pdr``, unbounded) that the
read tracker of the DMA loses and duplicates no burst. The same properties run
as assertions in simulation in test-dma.

6.2 Link credit model
---------------------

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
timing. test-link runs the 16-router ring, the shared channel with its
``stream`` bit, the mesh shifts, ``rst_ni`` in mid-traffic and the commit
numbers modulo 8 on the router RTL, with local sources and sinks driven by
the test. The PU queue is cut down to one forward-only item of an ended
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

6.3 Link credits
----------------

``make formal-link`` proves with SymbiYosys (smtbmc with yices, k-induction
of depth 12, unbounded) on two routers joined by one channel each way
through repeater flops that credits are conserved on both channels, that no
flit enters a full input buffer and that ``ended_o`` implies that every
credit of the joined port is home. On each channel the sender's counter, the
flits in its stage and output registers and on the repeater flop, the
receiver's buffered flits and the credits in its credit register and on the
repeater flop add up to the depth in every cycle. The configurations are
free, so a stream can take any role and any port, and a commit or an engine
reset is taken only while both routers have ended. The flits carry one bit
per adder lane (``LaneWidth`` of 1), because the data never steers flow
control. The proof took 8 to 15 seconds on a shared machine, so it also runs in
``make test``.
``abc pdr`` proved the same properties in 258 seconds. The conservation
property also runs in test-link as a concurrent assertion on every joined
channel. A copy whose credit counter drops a returned credit that meets a
spent one failed the base case at step 9.

7 RTL mutants
=============

The RTL mutants are deliberate test bugs. ``scripts/mutants.py`` draws lines
with ``shuf`` from a fixed seed, gives each the first fault from a fixed list
of operators that applies, and adds a row to the table in ``dv/mutants``. The
table is committed before any run, and later draws only add rows. A mutant is
killed when the test named in its row reports a failing case that is not a
known failure, or its cycle watchdog fires. A build error or a wall-clock
time-out is not a kill.

7.1 Schema copy
---------------

CI (``make test MUTANTS=ci``), ``make mutants`` and ``make regress`` run every
row of the table that is not marked ``waived`` or ``proved``. Rows marked
``proved`` are left to their equivalence proof (section 7.3), which ``make
test`` runs. The runner extracts the committed tree once into
``build/mutants/schema`` and writes every row into that copy at once, each
behind a selection made at run time, so each unit testbench is built once for
all of its rows. The ``test-top`` rows are written into a second copy,
``build/mutants/schema-top``, that holds their faults only, so that its
``GnCfgDual`` build takes the objects of every unchanged block from the
product's build through ccache.

A fault replaces the smallest expression that holds the changed text in the
original line and in the faulty line. The span starts at that expression and
grows outward until both parses agree on its start and its end. It is
replaced by ``((gn_mutant_sel == 32'dN) ? (faulty) : (original))``, where N
is the row number. Each module that holds a fault declares ``gn_mutant_sel``
after its port list and sets it at time 0 from the environment variable
``GN_MUTANT`` through Verilator's ``$c32``, so a hierarchical block such as
``gn_pu_tile`` reads it as well. Without the variable the selection is 0 and
no row is chosen. The text is kept on its line, so every line number of the
file stays as it was. Two rows on the same expression (M623 and M884) nest in
one conditional.

The placement is checked with pyslang, which the make targets install into
``build/mutants/venv`` from ``dv/mutants/requirements.txt``. Each module that
holds a fault is elaborated as a top with its default parameters. The faulty
and the original operand of every conditional must have the same width and
signedness (an unsized fill literal such as ``'0`` matches any width), so the
conditional gives the original value when no row is chosen and the faulty
line's value when its row is. A conditional of another width, one that does
not elaborate and one read where a constant is needed is moved to the
enclosing expression and checked again. The rows below are run as before, in
a copy of their own under ``build/mutants/<id>``, and the runner prints their
number and reason.

==================================== ==============================================
Reason                               Rows
==================================== ==============================================
Fault in a package function          M48, M404, M405, M815, M827
Fault in a constant expression       M16 (a parameter's function), M504 (a
                                     parameter), M710 (a name declared further
                                     down, which slang refuses)
Expression overlaps another row's    M614, M835, M836, M839
==================================== ==============================================

The ``test`` column of a row gives its make target, any make settings of the
target and the case that kills the row. That case is the first failing case
of a whole run of the target with the row selected. It is written
``part:name``, where the part is one testbench binary of the target, and a
part that has no cases is given alone and runs whole. ``test-pu`` cases keep
the form ``PU_RUN_ARGS=+test=NAME``. The table below gives the parts and the
argument that runs one case. ``+list`` (``list`` for ``test-dma``,
``--list`` for ``test-top``) prints the cases of a binary.

==================== ================================== ====================
Target               Parts                              Case argument
==================== ================================== ====================
``test-ctl``         ``pu4``, ``pu2``, ``pu16``         ``+test=NAME``
``test-dma``         ``tb``, ``track`` (no cases)       ``NAME``, last
``test-array``       ``d8``                             ``+test=NAME``
``test-vec-topk``    ``topk``                           ``+test=NAME``
``test-pu``          ``pu``                             ``+test=NAME``
``test-top``         ``dual``                           ``--test NAME``
``test-mem``         ``secded``, ``fifo``, ``wfifo``,   none
                     ``abuf``, ``accbuf``
``test-vec``,        ``vec``, ``sfu``, ``dot2``,        none
``test-vec-sfu``,    ``link``, ``therm``
``test-vec-dot2``,
``test-link``,
``test-therm``
==================== ================================== ====================

Each row is run as follows.

1. The binaries of every target are built once, and every case that a row
   names is run once without a selection. A case that fails there confirms
   no kill.
2. The row's case runs with its selection. A failing case that is not a
   known failure, the cycle watchdog or a concurrent assertion that stops
   the simulation kills the row, and the kill counts if the same case passed
   without a selection. A build error or a wall-clock time-out is not a
   kill.
3. Where the case does not give a kill that counts, the row runs its whole
   target with its selection, and the runner prints that it did and why. A
   kill of the whole target counts once the whole target passes without a
   selection (for ``test-pu`` and ``test-top``, once the killing case passes
   alone). A stale case name therefore cannot hide a survivor. A survivor
   listed in ``dv/known_failures.txt`` that names a case runs its whole
   target only in ``make regress`` (``SUITE=regress``), because its whole
   run is known to survive and costs up to 640 CPU seconds in ``test-pu``.
   In CI it runs its case alone and is reported as the listed survivor it
   is.
4. A survivor, a kill that cannot be confirmed and a row that could not run
   each fail the target. A survivor listed in ``dv/known_failures.txt``
   (``mutants-run`` and the row) is reported as a known failure.

A row in a copy of its own builds the part of its case in that copy, and its
kill counts if the same case passes in the schema copy without a selection.
Otherwise it runs its whole target in the copy.

The builds start first, then the cases without a selection, then the rows,
the longest of the last run first (``build/mutants/seconds.json``), each in a
slot of the shared jobserver. The ``test-top`` build and rows come last, so
that the product's ``GnCfgDual`` build has filled the ccache. Each row keeps
its run folders apart (the ``*_LOGS`` variables of the unit make files), so
rows of one target run side by side. A row stops at its first kill. The
runner prints one line per row, a line for each row that ran its whole
target, the seconds of each build and case without a selection, a count line
such as ``mutants: 263 rows, 254 killed, 3 proved, 2 waived, 4 survived (4
listed), 0 ran their whole target`` and the ``N passed, N failed`` line that
the test runner totals. ``scripts/mutants.py run --ids`` runs the named rows
in a schema copy of their own, ``--copy`` applies each to a copy of the
repository and runs its whole target, ``--status FILE`` rewrites a table of
the outcomes as each row ends, and ``--reuse`` keeps a schema copy that was
made from the same committed RTL, test files, make file, placement script and
rows, with its builds.

The C++ of the schema builds keeps the optimization level of each unit make
file. On ``test-dma`` the build at its own level (``-O1``) took 82 CPU seconds
and the whole run 4.2. At ``-O0`` the build took 64 seconds of user time and
the run 17.9 CPU seconds, so a lower level saves about a tenth of a build and
costs four times the run, and it does not lower the total.

The figures below were measured on a machine shared with other builds at a
load average of 15 to 30, with ``JOBS=3``, ``PU_SHARDS=1`` and
``TOP_SHARDS=1``. CPU seconds are the user plus system time of every command
the runner waited for, which it prints per part and writes into the
``--status`` file. A whole target stopped at its first failure is stopped
with the processes make started, whose time is then not counted, so the
figures of stopped whole runs are low. The unit testbench builds were measured apart with ``make
-j1`` in a copy of the schema tree without ccache, as a new CI machine meets
them, and the ``GnCfgDual`` build of ``build/mutants/schema-top`` with ``make
-j2`` and a ccache that held the product's objects.

The table below gives the parts.

==================================================== ====== ====================
Part                                                  CPU s Wall
==================================================== ====== ====================
Unit testbench builds: ``test-ctl`` 125,                877 measured apart
``test-dma`` 63, ``test-mem`` 151, ``test-vec`` 53,
``test-vec-sfu`` 14, ``test-vec-topk`` 15,
``test-link`` 95, ``test-therm`` 10, ``test-array``
24, ``test-pu`` 327
``GnCfgDual`` build of the ``test-top`` rows            323 284 s at ``-j2``
Cases without a selection                               178 11 min together
221 rows by their named case in the schema copy         740
(``test-pu`` 493, ``test-dma`` 150, ``test-ctl`` 67)
14 rows in copies of their own, each building the       593
part of its case (``test-pu`` 522 for six rows)
Whole runs of three rows and one baseline                 7
==================================================== ====== ====================

The whole table has not yet been run to the end in this flow. Of the 260
rows that run, 221 had finished when the run above was stopped: 219 were
killed and M33 and M52 survived, as listed. M203 ran its whole target,
because its case does not fail when run alone, and was killed there. The
rows still open were the six ``test-top`` rows, the 23 ``test-pu`` rows that
named no case when it started (M60, M62, M63, M200 to M202, M701, M761,
M764 and M870 to M883, of which M60 and M62 now name theirs) and the ten ``test-pu`` survivors (M11 and the nine listed VECTOR
rows). Each of these runs the whole of ``test-pu`` until its first failure,
and a surviving row runs all of it, which had taken 640 CPU seconds for M762
when an earlier run was stopped before its end. The ten survivors alone
therefore take more than 6,400 CPU seconds, so the mutant rows do not fit
the 9,000 CPU seconds of a CI run while they survive.

7.2 Rows and outcomes
---------------------

The first draw holds 30 rows, five for each unit: ``gn_pe`` and the array, the
buffers and common library, the DMA, the vector epilogue, the sequencer and
PU, and the control block. Rows M04 and M10 were dropped because their faults
do not build (an out-of-range loop bound and a truncated literal under
``-Wall``), and M31 and M32 were drawn in their place. Rows M01 and M28 left
the table because their lines are gone (the array's result register and the
buffers' corrected-error output were rewritten), and M33 (array) and M34
(buffers) were drawn in their place. Rows whose text moved keep their text
with the new line number. Rows M44 to M51 were drawn with ``shuf`` from the
lines that the collective control side added to the control block. One drawn
row left the table because its line was rewritten before any run, and M51 was
drawn in its place. M46 moved with its line into ``gn_cmd_coll``, where its
signals were renamed.

CI first ran 30 rows, marked ``yes``: the rows of the first draw that the
unit tests kill (M02 to M34, without M21 and M23, waived then and proved since, and the open M11
and M33), with M53 and M55 of the link router and M64 and M65 of the thermal
governor. Every other row ran in ``make regress`` only and was marked ``no``.
CI now runs every row that is not marked ``waived`` or ``proved`` (section
7.1), and each such row is marked ``yes``. The records below give the column
as it stood when each group of rows was added.

Rows M64 to M75 were written by hand for the thermal governor and its gate
terms, not drawn. M64 to M69 change ``gn_thermal`` and run against ``test-therm``. M70 to M75 change the read allowance, the step gate, the
cancel rule of the critical failure, the any-throttled counter and the duty
clamp, which only the top-level tests reach. The test runner reports a
survivor listed in ``dv/known_failures.txt`` as a known failure. The outcome
of the last run of each row, in CI before the rows were split or in a run of
its own, is given below.

=========== ========================================================================
Outcome     Rows
=========== ========================================================================
Killed      M03, M05 to M09, M12 to M16, M18 to M20, M22, M24, M25, M27, M29 to M32, M34
Killed      M02 and M26, after the control test gained the exact coalescing-timer
after new   check (``irq_timer``) and the reserved GEMM words 12 to 15 in
tests       ``illegal_forms``
Proved      M21 and M23 equivalent to the design (section 7.3)
Killed      M17, by the PU test's progress watchdog
Open        M11, M33 and M52, listed in the known issues
Killed      M44 to M51 (M46 after ``coll_watchdog`` ran its hanging collective
            as the third commit), M53 to M57, M58 to M63 (M62 after
            ``shift_slots_refilled`` was added) and M64 to M69
=========== ========================================================================

Rows M35 to M43 were placed by hand on lines of the collective block reads
(``gn_dma_coll``, ``gn_dma_coll_walk``, the packing of ``gn_dma_rd_port``, the
weight FIFO stage of ``gn_dma`` and the row check of ``gn_wfifo``), each with
the first operator of the fixed list that applies. They were not drawn with
``shuf``. Every one was killed by ``test-dma`` (``scripts/mutants.py run
--ids M35 ... M43``).

Rows M52 to M57 were drawn later for the link router (``--units link``, seed
1) and run against test-link with ``scripts/mutants.py run --ids``, outside a
full CI run. M53 to M57 were killed. M52 survives and is open. It sets the
sink ready of stream 2, which has no local sink, to 1. Stream 2 never takes a
sink role in a legal configuration (the assertion
``a_forward_only_stream_two``), so by reading the fault changes nothing, but
its tool check of section 7.3 is undecided, so it stays open.

When the router got its local skid buffers, the collective unit its stream
queues and the buffer its round-robin scrub rule, the rows on moved lines
kept their text with new line numbers. M31, M32, M34, M52 and M55 to M57 were
run again with ``scripts/mutants.py run --ids``. M31, M32 and M34 were killed
by ``test-mem`` and M55 to M57 by ``test-link``, and M52 survives as before.
Of the collective unit rows on moved lines, M63 was run again and killed by
``bcast_src_pu`` (``test-pu``). M58, M61, M62 and M200 to M202 were moved
as well. All six were later run again at their new lines, one row at a
time, and killed by ``test-pu``, M58 through the assertion
``a_src_matches_walk`` in ``reduce_loop_fp32``, M61 by the progress
watchdog of ``ktile_m4_c_plus_1``, M62 by the watchdog of
``shift_slots_refilled``, M200 by a wrong record and HBM traffic after the
flag in ``coll_critical_member``, M201 through ``a_thermal_taken_fails`` in
``coll_critical_in_queue`` and M202 by a failure for temperature after the
last write in ``coll_critical_exempt``. Rows M700 to M702 were written by hand for the new lines, not
drawn. M700 gives the router's local ready without the skid buffer's room and
was killed by ``test-link`` through the skid buffer's hold assertion. M701
gives the collective unit's sink ready without its queue's room, is marked
``no`` and was killed by ``test-pu`` through the queue's hold assertion. M702 lets priority reads queue scrubs and was killed
by ``scrub_queue_limit`` (``test-mem``).

The thermal rows were run one by one with ``scripts/mutants.py run --ids``.
M64 to M69 were killed by ``test-therm``, and M70 (read allowance) and M72
(step gate) by ``test-top``, M70 through the allowance assertion of the read
port. M74 (any-throttled counter) and M75 (duty clamp) were killed by
``test-top``, M75 in ``thermal_registers``. M71 (the allowance held full
while throttled) and M73 were run later, one at a time, and both were killed
by ``test-top``, M71 in ``thermal_throttle_mid_gemm`` and M73 in
``thermal_critical_idle``. M73 turns the rule of a cancel in the same cycle
as the critical flag around, so it also lets an item that meets the flag
without a cancel run on, which is what ``thermal_critical_idle`` sees. The
order of the flag and a cancel itself is checked at the PU's ports by
``thermal_cancel_order`` (``test-pu``).

Rows M300 to M313 were written by hand for the special-function units, the
adder, the ``ldexp`` stage and the delay line, not drawn. When the units were
rebuilt as fixed-point datapaths, the lines of M302 to M305 and M307 went
with the FP32 steps they named, so those rows left the table. M306, M308,
M309 and M310 follow their lines to the new places. Rows M622 to M625 were
written by hand for the fixed-point datapath: the tie to even of ``fix``, the
arithmetic shift that gives the EXP exponent ``n``, the choice between the
EXP and RECIP tables, and the scaling of ``a`` in the quadratic. Six rows
(M300, M312 and M622 to M625) were marked ``yes`` until CI was cut to the 30
rows above, and are now marked ``no``. The thirteen rows M300,
M301, M306, M308 to M313 and M622 to M625 were all killed by
``test-vec-sfu`` on the rebuilt units (``scripts/mutants.py run --ids``).
The first faults of M302 and M306 survived, a logical shift whose extra bits
the cast to ``gn_exp_t`` dropped and a zero flag that the infinite flag
overrides. Before the rebuild both rows were rewritten with other faults on
neighbouring lines (the EXP table index and the infinite flag), on the
argument that the first faults were equivalent, which no tool had checked.
That rewrite dropped two survivors from the table. The first faults are back
as M884 and M885 (below), and the rewritten M306 keeps its row.

Rows M600 to M621 were written by hand for the streaming top-k unit
(``gn_vec_topk``), not drawn, and run against ``test-vec-topk`` with
``scripts/mutants.py run --ids``. They change the unsigned image of a pair
word, the place of a NaN ``s``, the order of the two words, the tie to the
lower index, the drop of masked and -inf candidates, the input hold, the
row start, the shift of the file, the count ``K'``, and the take, hold and
refill of the result queue. M600, M603, M608, M614 and M620 ran in CI until
it was cut to the 30 rows above, and every top-k row is now marked ``no``.
M605 and M616 were dropped because they do not build under ``-Wall`` (an
input bit and a signal left unread), and M614 and M620 were placed in their
stead. M604 and M611 to M613 were killed on an earlier version with one
result register, and their lines were rewritten when it became a two-entry
queue with a ready taken from flops, so they left the table and M615, M617
and M619 were placed on the new lines. M618 survived, because no row end is taken while
both queue entries are held, so the refill of the second entry on its line
could never happen. That line was then written as the constant it is, and
the row left the table. Every remaining row, M600 to M603, M606 to M610,
M614, M615, M617 and M619 to M621, was killed.

Rows M710 to M713 were written by hand for the array's capture registers and
per-row enables, not drawn, and are marked ``no``. They take the capture
before its load (M710), load the drain registers on the wrong cycle (M711),
capture the sum without its last product (M712) and shift the shadow
registers on a refused load (M713). When the capture registers were added,
the lines of M25 and M72 were rewritten, and both rows moved to the lines
that now hold the same terms (the capture condition and the step port's
ready). ``scripts/mutants.py run --ids`` killed M13, M19, M25 and M710 to
M713 with ``test-array`` at D = 8, and M33 survived as before. M72 needs
``test-top``, and a later run killed it at its new line through the
assertion ``a_step_in_open_cycle`` of ``gn_pu`` in
``thermal_throttle_mid_gemm``. The first version of M712 did not build
under ``-Wall`` (it left the capture register unread), so it was replaced by
the present row.

Rows M760 to M767 were written by hand for the activation unit
(``gn_pu_vec_act``) and the weight-FIFO clear after a VECTOR stop in
``gn_pu``: the slot check of the special-function unit, the pop of a result
without its SIGMOID, the drop of the chain after a flush, the weight-FIFO
clear (control), and the -0 of ``x = -inf``, the argument ``-|z|`` of EXP,
the unit weight scale of SILU and GELU and the ``1`` of ``1 (+) e`` (data).
M761 and M764 were run with ``scripts/mutants.py run --ids`` and killed by
``test-pu``, M761 by the assertion ``a_sig_behind_context`` and M764 by
``vector_between_gemms``, and both are marked for CI. The other six rows
named the whole of ``test-pu`` and now name one case each, the case that
reaches the fault: ``vector_activation_backpressure`` (M760),
``vector_activation_cancel`` (M762), ``vector_cancel_sweep`` (M763) and
``vector_silu_formats`` (M765 to M767). M760 first survived
``vector_silu_8x4096_fp32``, in which no two groups are taken exactly 15
cycles apart, the delay of a RECIP behind the EXP of its group, so an EXP
never meets a RECIP in the special-function unit. Under backpressure the gaps
between groups vary, and M760 was killed by the assertion
``a_sfu_one_argument``. M762 survived and is open (Known Issues).
Killed: M763 by the testbench watchdog in ``vector_cancel_sweep`` (cancels 4 to 6 cycles after the item is queued) and M765, M766 and M767 by ``vector_silu_formats`` (wrong Y bytes).

Rows M830 to M849 were written by hand for ROTARY and the KV cache entries.
M830 to M839 fault the Y_LAYOUT rules of ``gn_cmd_vec`` and run
``test-ctl``. M840 to M849 fault the block walk, the block register, the
stall and the residual products of ``gn_pu_vec_rot``, the column pieces of
``gn_pu_vec_out`` and the position and table row address of ``gn_pu_vec``,
and each runs the ``test-pu`` case that reaches it. Half of each group are
control faults and half data faults. Their outcomes with ``scripts/mutants.py
run --ids`` are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rows
     - Outcome
   * - M830 to M838
     - Killed by ``test-ctl``
   * - M839
     - Survived its first run, because the only two-row entry case also broke the stride rule. The case ``pieces entry of two rows with strides`` was added, and the row was then killed
   * - M841, M844
     - Killed by their ``test-pu`` cases
   * - M840
     - Survived ``vector_rotary_d96_3``, whose table rows start on a beat and whose sine offset is a multiple of 16, so no table word spills. The row names ``vector_rotary_d48_4``, whose sines spill, and was killed there
   * - M842
     - Survived ``vector_rotary_d128_1``. At full rate a block's join completes in the cycle of the upper group, never in that of the lower one, so the early reload is not reached. The row now names ``vector_rotary_backpressure``, where buffered reads complete a block while its register still holds the lower group of the last one, and was killed there. Once the output stage gained its input queue and piece register, the row survived the whole of ``test-pu``, because no case stalled the lanes while the register held a lower group. It now names ``vector_rotary_write_stall``, where writes ready in 30 % of cycles hold the pass with a lower group in the register while the next block joins, and was killed there on its Y bytes
   * - M843, M845 to M849
     - Killed in the partial regression of 46f68bb (section 2.2). M843 was run again on the same lines and killed by the assertion ``a_output_held`` in ``vector_rotary_backpressure``

Rows M870 to M883 were written by hand for IS across K tiles. The control
rows break the pass start of a step (M870), the release of the shadow
registers at a swap (M871), the stationary load of every pass after the
first (M872), the last-pass flag of a finished tile (M873), the wait for
the old lanes (M874), the lane read at a block's first column (M875) and the
first row of the dataflow rule (M876). The data rows break the K-tile offset
of the stationary load (M877), the add flag of the second K tile (M878), the
64-bit lane sum (M879), the bank word of a lane read (M880), the panel count
of a last K tile (M881), the weight address of the next output tile (M882)
and the block number of a later tile (M883). All fourteen were run with
``scripts/mutants.py run --ids`` (``PU_SHARDS=1``) and killed by
``test-pu``. M874 was killed by the assertion ``a_old_lanes_free``, M875 by
``a_is_block_free``, M870 and M872 by the cycle watchdog of
``ktile_m4_c_plus_1``, M876 by ``ktile_rule_k_over_4d_os``, M877 by
``ktile_m12_c_plus_1`` and the others by wrong Y bytes or a watchdog in
``ktile_m4_c_plus_1``. They are marked ``no`` for CI, because each rebuilds
the PU testbench. The lines of M873, M874, M879 and M880 moved by a few lines after the
run, with their text unchanged. All four were run again at their new lines,
one row at a time, and killed, M873, M879 and M880 by wrong Y bytes in
``ktile_m4_c_plus_1`` and M874 by the assertion ``a_old_lanes_free``.

The open rows M11 and M33 were read again, and the reasons why no test kills
them are given in the known issues. M33 was run again with
``scripts/mutants.py run --copy --ids M33`` and survived ``test-array`` at
D = 8. For M11 the PU testbench was built once with the fault in a copy of
the repository, and seven stop cases passed on it, among them the new
``cancel_sweep_short_latency``. The whole of ``test-pu`` was not run with the
fault.

Rows M500 to M512 were written by hand for the VECTOR decode, legality and
dispatch in the control block (``gn_cmd_vec``, ``gn_cmd_fetch`` and
``gn_cmd``), each on a line that one rule or one field of the work item
depends on. Each was run with ``scripts/mutants.py run --ids`` and killed
by ``test-ctl``. M500 (a length field), M502 (the HEAD_DIM multiple), M509
(the illegal kind) and M510 (the decoded body) ran in CI until it was cut to
the 30 rows above. All are now marked ``no`` and run in ``make mutants`` and
``make regress`` only, because
every control row rebuilds the four-PU testbench (and a survivor the other
two) and the CI run is over its CPU budget. Rows M14, M44,
M48, M50, M51 and M512, whose lines moved, were run again at their new lines
and killed.

Rows M850 to M869 were written by hand for the POLICY 0 selection table,
ROOT and the MOE body check (``gn_cmd_policy``, ``gn_cmd_moe`` and
``gn_cmd_fetch``), ten on control lines (a row condition, a rule of a given
policy, the kind of the command) and ten on data lines (a product, a shift, a
bound). Each was run with ``scripts/mutants.py run --ids`` and killed by
``test-ctl``. M852 (row 5 without its length compare) and M860 (``8M`` taken
as ``4M`` in row 4) survived the first run, because IS-S, OS-ST and IS-ST all
complete UNSUPPORTED and only the X_STRIDE rule tells them apart at the
ports. Three ``policy_table`` cases whose X_STRIDE covers the longest K part
of one policy and not of the other were added, and both rows were then
killed. The rows are marked ``no``. Rows M26 and M511, whose lines were
rewritten, now name the reserved-word bound and the OS-S split of the new
decode. They and rows M14, M48, M50, M51, M509 and M510, whose lines moved,
were run again at their new lines and killed.

Rows M400 to M410 were written by hand for the VECTOR unit of the PU, its
routing and the FP32 bypass of the lane, not drawn. Each names in its test
column the one ``test-pu`` case (``PU_RUN_ARGS=+test=``) that must kill it,
or ``test-vec`` for the bypass, and they are marked ``no``. They were run with
``scripts/mutants.py run --ids M400 ... M410`` on the first commit of the
unit, and every one was killed by its named case, M410 through the
sequencer's assertion ``a_res_done_expected``. M402 to M408 have since moved
with their text to new lines. Run again there and killed: M403 by ``vector_add_formats`` (wrong Y bytes), M406 by ``vector_add_8x4096_fp32`` (wrong Y bytes), M407 by ``vector_read_error`` (wrong error address in the record) and M408 by ``vector_dequant_long_rows`` (wrong Y bytes). M402, M404 and M405 were run later with ``scripts/mutants.py run --copy --ids`` and killed by ``vector_add_formats``, ``vector_mul_formats`` and ``vector_dequant_formats``. M409 keeps its line, which has not changed since the run. M401 left the
table, because its line (MUL runnable only without an activation) is gone
now that MUL runs with every activation.

M21 raises a loop bound in the DMA write engine from ``lane < HbmStrbBits``
to ``lane <= HbmStrbBits``, so the extra iteration addresses strobe bit 64 of
a 64-bit vector. It is no longer waived. It is marked ``proved`` and is
checked by the equivalence proof of section 7.3 in every ``make test``. M23
replaces ``head_q + 1'b1`` by ``head_q + 2'b1`` in the PU work queue. The
literal ``2'b1`` has the value 1, and both sides elaborate to the same
netlist (section 7.3), so M23 is no longer waived and is marked ``proved``.

Rows M800 to M829 were written by hand for the row engine of RMSNORM, not
drawn. The 15 control rows remove the staging and gain gates of the issue,
the drop window of a stop, the row heads of pass 0 and the clearing of a
used gain, release a slot at a row end, join a row head without its length,
start a tree level over a full result, stop a level after one step, move the
last group of an accumulator, size the units of 4,096-byte rows as 16 rows,
step the loads by one row, end the loads after a unit of one row and take
the shared special-function unit off the row engine. The 15 data rows
change the FP32 row count, the length clamp, the lane mask of the sums, the
weight, X and output scales, EPS, the reciprocal of the row, the start of an
accumulator, the unused accumulators, the second operand and the result
place of a tree adder, the BF16 widening, the RECIP argument and the landing
stride. Each names one ``test-pu`` case and is marked ``no``. They were run
one at a time with ``scripts/mutants.py run --ids``, and M800, M801, M803,
M804, M805, M807, M809, M813 and M815 were killed. In the partial regression
of 46f68bb (section 2.2), on the lines they hold today, M810, M812, M814, M816
to M824 and M827 were killed, M806 and M808 survived, and M825, M826, M828
and M829 were stopped before they ended. M810 and M823 were run again and
killed by ``vector_rmsnorm_formats``. M811 survived
``vector_rmsnorm_formats``, which never has more than eight rows of 2,049 to
4,096 bytes. It now names ``vector_rmsnorm_units_of_eight``, where every item
has three units of eight such rows, and was killed there by wrong Y bytes.
M802 now names ``vector_rmsnorm_after_clear``, the only case in which a unit
can arrive inside the drop window (right after an engine clear), and survived
it. With the fault the items after the clear finish about 60 cycles sooner
but with the same bytes, because the first RSQRT result of the unit comes
back after the window. M806 and M808 were not run again. M806 is invisible at
the ports of the PU by reading, and M808 only lets row sums leave the tree
one cycle per row sooner. M806 and M808 are open (Known Issues). M802 was
killed later by a SOFTMAX case, as described at the end of this section.
Run again and killed: M825, M826, M828 and M829 by ``vector_rmsnorm_formats``.

Rows M884 and M885 bring back two faults of the special-function unit that
were once dropped as equivalent. M884 repeats the fault of M623, a logical
shift in place of the arithmetic one that gives the EXP exponent ``n``, and
M885 sets the EXP zero flag without its sign term. ``gn_exp_t`` holds 11
bits and the shift keeps 10, so under M884 a negative ``n`` turns into a
large positive one, and ``test-vec-sfu`` killed
it at its first EXP case (EXP(-1) gave 0). M885 survived all 931,447 checks
of ``test-vec-sfu``. Of the arguments above 128 in magnitude, a positive one
also sets the infinite flag, which the special result takes ahead of zero, so
by reading the fault is invisible at the unit's ports. Its proof of section
7.3 shows that the ``ldexp`` stage receives the same value, scale and valid
in every cycle, so M885 was marked ``proved``. The wide EXP output that the
activations of section 9.2.4 of the interface specification added carries
the class flags themselves, and there the fault sets the zero flag beside
the infinite one for an argument above 128. The proof then found the
difference, and ``test-vec-sfu`` now checks that the flags of every wide
result are exclusive, which kills M885 at its first EXPW argument above 128.

The rows of the control, DMA, buffer, link, thermal and vector units were
then run on the present RTL with ``scripts/mutants.py run --ids``, two at a
time. Every row of ``test-vec``, ``test-vec-sfu``, ``test-vec-topk``,
``test-therm``, ``test-link``, ``test-mem`` and ``test-dma`` was run, except
the waived M21, the open M52 and M409, which belongs to the rows of the
PU's VECTOR unit. Of the control rows, those whose lines moved
after their last recorded run (M500 to M503, M505 to M508, M850, M854, M855
and M862), the three that had never been run (M740 to M742) and those whose
files changed around them after their last recorded run (M44, M45, M47, M49,
M504, M512, M851 to M853, M860, M861 and M863) were run. The control rows
marked ``yes`` were not run again, because the CI run of the same RTL
(section 2.1) records them killed, and the other control rows keep the
outcomes recorded above. The runner stops a
test at its first failing case, and that case is given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Rows
     - Test
     - Outcome
   * - M884, M623, M624, M625
     - ``test-vec-sfu``
     - Killed, EXP(-1) wrong
   * - M300, M301, M306, M308 to M313, M622
     - ``test-vec-sfu``
     - Killed, by a wrong adder, EXP or RSQRT result (M313 by the assertion
       ``sub_aligned_a``)
   * - M885
     - ``test-vec-sfu``
     - Killed by the exclusive class flags of the wide EXP output, after its proof found the difference (section 7.3)
   * - M06, M12, M18, M24, M30
     - ``test-vec``
     - Killed, wrong lane results
   * - M600 to M603, M606, M614
     - ``test-vec-topk``
     - Killed in ``back_to_back``
   * - M607, M617
     - ``test-vec-topk``
     - Killed in ``long_stalls`` (M607) and ``random_gaps`` (M617)
   * - M608 to M610, M615, M619
     - ``test-vec-topk``
     - Killed by the assertions ``live_sorted_a`` (M608 to M610),
       ``ready_held_a`` (M615) and ``ranked_in_k_a`` (M619)
   * - M620, M621
     - ``test-vec-topk``
     - Killed by the cycle watchdog of ``back_to_back`` (M620) and
       ``random_gaps`` (M621)
   * - M64 to M69
     - ``test-therm``
     - Killed, wrong flags, change bit or gate
   * - M53, M54, M57
     - ``test-link``
     - Killed by the assertions ``a_no_load_while_busy`` (M53) and
       ``a_credits_conserved`` (M54, M57)
   * - M55, M56
     - ``test-link``
     - Killed by the cycle watchdog of ``reduce_all_ring3`` (M55) and in
       ``reduce_all_ring2`` (M56)
   * - M700
     - ``test-link``
     - Killed by the skid buffer's assertion ``a_in_payload_stable``
   * - M16, M22, M31, M32, M34
     - ``test-mem``
     - Killed by the SECDED, FIFO and buffer checks against their models
   * - M702
     - ``test-mem``
     - Killed by the buffer check of corrected lanes
   * - M03, M09, M15
     - ``test-dma``
     - Killed by the cycle watchdog of ``reserved_landing``
   * - M36, M37, M42
     - ``test-dma``
     - Killed in ``reserved_landing``, M36 and M37 by an RTL assertion
   * - M35, M38 to M41, M43
     - ``test-dma``
     - Killed in ``coll_random``, M35 and M41 by an RTL assertion and M43 by
       the cycle watchdog
   * - M203, M204
     - ``test-dma``
     - Killed by the cycle watchdog of ``reset_mid_traffic`` (M203) and
       ``write_sparse_pieces`` (M204)
   * - M27
     - ``test-dma``
     - Killed in ``write_coalesce`` by an RTL assertion
   * - M500 to M508, M512
     - ``test-ctl``
     - Killed in ``vec_legality``
   * - M44
     - ``test-ctl``
     - Killed in ``ring_ecc`` by RTL assertions
   * - M45, M49
     - ``test-ctl``
     - Killed in ``coll_config``
   * - M47
     - ``test-ctl``
     - Killed in ``gemm_random``
   * - M740, M741, M742
     - ``test-ctl``
     - Killed in ``fault_in_aborted`` (M740), by the cycle watchdog of
       ``watchdog_after_error`` (M741) and in ``abort_inflight`` (M742)
   * - M850 to M853, M860 to M863
     - ``test-ctl``
     - Killed in ``policy_table``
   * - M854, M855
     - ``test-ctl``
     - Killed in ``gemm_random``, M854 by its cycle watchdog

No test case was added, because no row of these units survived apart from
M885, which was then proved equivalent (it is now killed, see above).

Rows M886 and M887 were written by hand for the rule that fails a GEMM
taken while the critical flag is in effect: the flag at the take (M886) and
in the cost cycle (M887). Both name ``thermal_flag_at_take`` and were killed
by it (``scripts/mutants.py run --copy --ids``). M887 survived the first
version of the case, whose flag always covered the take cycle, and was
killed once the case also put the flag in the cycle after the take alone.

7.3 Equivalence proofs
----------------------

A row can be marked ``proved`` in the ci column instead of being killed by a
test. ``make mutants-prove`` runs ``scripts/mutprove.py``, which proves every
such row equivalent to the design with Yosys and SymbiYosys. It is part of
``make test``. ``MUTPROVE_IDS`` names other rows to check, whatever their ci
column, which is how the rows below that are not marked were tried.

For each row the RTL as checked out and a copy with the row's fault are read by
``read_slang`` into two netlists of the module named in
``formal/mutants/proofs.tsv``. Every submodule is flattened into it except
the boxes listed there. A box is removed from both sides. Its outputs become
inputs that both sides share, and its inputs are compared like outputs, so a
box must not hold the faulty line and its own logic is not checked. The
steps named for the row are tried in the order below until one decides. An
undecided step, a time-out or a build error fails the row.

1. ``same``: the two netlists, every module with its cells, nets and
   ports, are compared. If they are identical apart from the ``src``
   attributes, which name the faulty copy, the fault elaborates to the
   design itself and the row is proved.
2. ``induct``: ``equiv_make``, ``equiv_struct``, ``equiv_simple`` and
   ``equiv_induct`` match every net that both sides name, registers among
   them, and ``equiv_status -assert`` passes only when all of them are
   proved equal. This step proves equivalence for any equal starting state,
   without reset.
3. ``state``: a miter is built in which both sides share every input.
   ``rst_ni`` is assumed low in the first cycle, and every register without
   reset is assumed equal to its namesake on the other side there. The
   outputs and every pair of registers, with or without reset, are asserted
   equal in every cycle, and ``abc pdr`` proves the miter.
4. ``kind``: the miter of step ``state``, proved by k-induction with
   ``smtbmc`` to the depth of the settings (2 if none is given).
5. ``pdr``: the same miter with the outputs alone asserted equal. A bounded
   check with ``smtbmc`` runs first, for the depth of the settings or 30
   cycles, and prints the first differing output with the inputs of each
   cycle. If it passes, ``abc pdr`` proves the miter for all cycles.

Before ``abc pdr`` or ``smtbmc`` runs, the miter is split into single-bit
cells and every cell that both sides hold with the same inputs is merged,
flops among them, so only the logic that the fault reaches stays doubled.

Undefined values are set to 0 on both sides (``setundef -zero
-undriven``), so a difference that only an X would show is not seen. A row
with a module of input assumptions proves equivalence only for the inputs
that the module allows.

The table below gives the rows tried and their results.

.. list-table::
   :header-rows: 1
   :widths: 9 25 36 30

   * - Row
     - Module and boxes
     - Result
     - Make target, CPU time
   * - M21
     - ``gn_dma_wr``, the ``gn_fifo`` queues boxed
     - Proved in step ``induct``. Marked ``proved``
     - ``make mutants-prove``, 105 s (218 s wall) in the last run, 142 s before
   * - M23
     - ``gn_pu`` at ``GnCfgLayout`` (queue depth 4 in every configuration), simulation view, every submodule boxed
     - Proved in step ``same``: both sides give the same netlist, because the literal is extended to the 2-bit width of the sum in either form. Marked ``proved``. Before that, step ``induct`` did not finish within 2,400 s (4,963 of 44,458 matched nets open), and the k-induction of step ``kind`` had passed its base case and not finished its induction step when it was stopped after about nine minutes
     - ``make mutants-prove MUTPROVE_IDS=M23``, 59 s (106 s wall)
   * - M884
     - ``gn_vec_sfu``, the subtractor ``gn_vec_fadd`` boxed
     - Differs (bounded check of step ``pdr``). After reset an EXP with ``a - b`` = 0xC00CCDFD (-2.2) issued in cycle 1 gives ``y_o`` = 0x3DE2E88E (0.1108) in cycle 13, and +0 with the fault. Still open, for a test to kill
     - ``make mutants-prove MUTPROVE_IDS=M884``, 13 s
   * - M885
     - ``gn_vec_sfu``, the subtractor boxed
     - Proved before the wide EXP output existed. On the present RTL the bounded check finds a difference on ``wide_o`` after an EXPW of +inf, so the row is no longer marked ``proved`` and runs by its case in ``test-vec-sfu``
     - ``make mutants-prove MUTPROVE_IDS=M885``, 11 s (27 s wall)
   * - M33
     - ``gn_pe``, nothing boxed
     - Differs at the PE's ports. With ``rst_ni`` low in cycles 0 and 1, ``acc_o`` differs in cycle 1, because the faulty PE loads its accumulator from the unreset product during reset. The row was then checked with ``gn_array`` at ``GnCfgLayout`` (D = 8) as its top, nothing boxed, and ``formal/mutants/gn_array_legal.sv``, which admits an OS step without its first flag only while an OS tile is open. Its bounded check of step ``pdr`` reached cycle 5 within 600 s without a difference, so it is undecided. Still open
     - ``make mutants-prove MUTPROVE_IDS=M33``, 1 s for the PE, 616 s wall for the array
   * - M52
     - ``gn_link``, the input buffers, credit counters and skid FIFOs boxed, with ``formal/mutants/gn_link_legal.sv``
     - Undecided. Step ``state`` did not finish within 600 s (``abc pdr`` had proved 17 of its 52 properties), and the bounded check of step ``pdr`` had 30 s left and did not finish. With the merged miter, step ``state`` did not finish within 600 s again, and with a limit of 900 s and the registers with reset also asserted equal, ``abc pdr`` proved 17 of its 20 outputs and timed out on the other 3. The merge joins none of the 3,689 register bits without reset, because their enables come from counters and flags that sit in feedback loops, which a merge of cells with the same inputs cannot join. Still open
     - ``make mutants-prove MUTPROVE_IDS=M52``, 229 s for the first run, 187 s (638 s wall) for the second, and 353 s (903 s wall) for the same step with a limit of 900 s, run through the script's functions on the netlists of the second run

The assumption of M33 holds for every step that the sequencer issues, because
an OS tile starts with its first step and ends with its last. The assumption of M52 is that no configuration loaded with ``cfg_valid_i``
gives stream 2 a sink role (Copy, Sink, AddSink or Loop), the condition of
the assertion ``a_forward_only_stream_two``. Stream 2 only forwards in every
legal configuration (Microarchitecture, section 8.2).

In ``make test`` the target checks M21 and M23, which took 105 and 65 CPU
seconds in the last measured run (``make mutants-prove``), most of it to
read ``gn_pu``.
Every proof covers its module at the parameters of its settings, which are
the defaults (``GnCfgFull``) unless the table names others, and treats all
registers as clocked by ``clk_i``. The proof of M21 does not check the five
``gn_fifo`` queues, which the fault does not reach. ``make mutants`` and
``make regress`` still run the rows marked ``proved`` against their tests,
where they survive.

Rows M800 to M829 name their lines by text. M821 and M822 moved with the
variance step of RMSNORM to ``gn_pu_vec_row_norm.sv``, and the other rows
of these files moved with their text to new lines.

Rows M900 to M929 were written by hand for SOFTMAX on the row engine, not
drawn. The 15 control rows drop the maximum gate or the accumulator gate of
the sum pass, skip the sum pass, ignore the room of the result FIFO, take a
RECIP in a cycle of an EXP, store the maximum after every group, keep the
ready flag of a used maximum, carry the lane maxima across rows, push the
sums into the result FIFO, release a slot after the sum pass, read P in
softmax passes, send softmax groups the RMSNORM way, give SOFTMAX to the
element-wise engine, leave the Y row after the sum pass and copy the
staging file while the tree still reads the held file. The 15 data rows
change the sign of ``-s`` and ``-m``, take ``s`` in place of ``m``, the
argument for an infinite maximum, the residual of the maximum, the lane mask
of the sums, the RECIP of the sum, the order key of negative values, the
residual word of the pair order, the lanes of a masked row, the weight
scale, the multiplier of the sums, the EXP argument, the pair value, the
softmax arguments of the shared units and SCALE of the residual. Each names
one ``test-pu`` case and is marked ``no``.
All 30 were run with ``scripts/mutants.py run --copy --ids`` after the
release's CI run, eight job slots on an otherwise idle machine. 25 were killed
by their named cases (``vector_softmax_pairs``, ``vector_softmax_formats``,
``vector_softmax_edges`` and the ``vector_softmax_bound_`` cases), by wrong
bytes, an assertion or the case's watchdog. M900 (the sum pass without the
maximum gate), M903 (the result FIFO's room ignored), M905 (the lane maxima
carried across rows), M914 (the staging file copied while the tree still reads the held file) and M918 (the residual of the maximum dropped)
survived. They are listed in the Known Issues and in
``dv/known_failures.txt`` until the cases below were written.

Six ``test-pu`` cases were then written for the rows of the row engine that
survived, M762, M802, M806, M808, M900, M903, M905, M914 and M918. Each
checks every Y byte against the model. The rows were run on a copy that held
the nine faults behind a selection, as the schema copy of section 7.1 does,
and every killing case also passed without a selection. They were then run
again with ``scripts/mutants.py run --ids`` in the schema copy with two job
slots, which gave the same outcomes (six killed, three survived). The
outcomes are given in the table below.

====== =================================== ===================================================
Row    Case                                Outcome
====== =================================== ===================================================
M918   ``vector_softmax_large_residuals``  Killed by wrong Y bytes. Logits scale to 890 to
                                           900, where the residual of the row maximum moves
                                           the EXP argument by many of its units.
M900   ``vector_softmax_one_row_units``    Killed by the assertion ``a_maximum_before_exp``.
                                           The sum pass of a unit of one short row comes
                                           right behind its maximum pass.
M905   ``vector_softmax_shrinking_units``  Killed by the case's watchdog. Units of 8, 8 and 4
                                           rows of 63 groups, then one row, so a maximum
                                           carried from an earlier unit keeps a ready flag
                                           that no later row clears.
M903   ``vector_softmax_write_stall``      Killed by the assertion ``a_out_credit``. SOFTMAX
                                           under backpressure with write responses 84 to 107
                                           cycles late, so the result FIFO of the softmax
                                           unit fills.
M802   ``vector_softmax_after_clear``      Killed by the case's watchdog. SOFTMAX right after
                                           an engine clear at read latencies of 1, 4 and 12
                                           cycles, so a result of the new unit falls inside
                                           the drop window and is lost.
M914   ``vector_rows_behind_the_tree``     Killed by the assertion ``a_input_held_while_read``
                                           alone. Rows of three and four groups wait for the
                                           sum tree, and the staging file is copied into the
                                           held file while the first tree level still reads
                                           it.
M762   none                                Survives (Known Issues).
M806   none                                Survives (Known Issues).
M808   none                                Survives (Known Issues).
====== =================================== ===================================================

``a_input_held_while_read`` was added to ``gn_pu_vec_row_level``. It requires
the input of every tree level, the held file for the first level and the
results of the level above for the others, to stay unchanged while the level
is still reading it. Under M914 the Y bytes matched the model in every case
tried, including a sweep of RMSNORM and SOFTMAX rows of 16 to 176 columns in
three input formats, with and without LEN and backpressure. By reading, the
limit of two rows between issue and the tree lets the next row reach the
staging file inside the four read cycles only when the rows are short, and
the partials that the remaining steps read are then +0 in both rows. The kill
therefore rests on the assertion.

The nine faults were also run with a temporary monitor in that copy, which
printed every cycle in which a faulty line differs from its original. In the
new cases M806 never differed, and in ``vector_rmsnorm_cancel`` it differed
once, during a stop. M762 differed only in the cycle after a stop or an
engine clear, with the activation chain empty. M808 differed in every case with rows
that wait for the tree, and every Y byte still matched the model. A proof of
M762 on the activation unit with two lanes and the stop rule as an
assumption did not decide within its 300 s (Known Issues).

8 Code coverage
===============

8.1 Method
----------

``make coverage`` verilates the ``GnCfgDual`` testbench with
``--coverage-line`` and ``--coverage-user`` into ``build/cov`` and runs the
default test list of ``make test-top`` on it through the same shard script,
with ``JOBS`` shards (2 by default). The model's counters live in the model,
which every test builds anew, so the harness writes each test's counts to its
own data file before the model is destroyed and then drops the points.
``scripts/gn_cov_summary.py`` then checks that every
shard printed its closing line, that there is one data file per test that
printed a result, and that every failing test is listed in
``dv/known_failures.txt``. It merges the files with ``verilator_coverage
--write`` and writes an annotated copy of the sources with ``--annotate``.
Any missing file, unparsed record, point outside ``rtl/`` without an
exclusion, exclusion that matches no point, or shard without its closing line
fails the target.

The figures count Verilator's coverage points, not source lines. A line
point is a block of statements, a case item or an arm of an if in its
line-coverage form, and a branch point is each arm of an if or of a
conditional operator. Each parameterization of a module has its own points,
and a point of the source is counted as hit when any parameterization hit it.
The unit test benches of ``dv/unit`` are not built with coverage, and their
hits are not included.

The target is 90 % of the RTL's lines and branches, with every exclusion
given a reason.

8.2 Exclusions
--------------

The exclusions are listed in ``dv/cov_exclude.txt`` with their reasons. The
table gives them with the number of points each removed in the run of
section 8.3.

.. list-table::
   :header-rows: 1
   :widths: 22 22 12 44

   * - Files
     - Rule
     - Points
     - Reason
   * - ``dv/harness/*.sv``
     - every point
     - 3
     - The testbench wrapper and the cover module are not part of the design
   * - ``rtl/*.sv``
     - from each ```ifndef SYNTHESIS`` to its ```endif``
     - 58
     - Assertion and checker code, which synthesis leaves out
   * - ``rtl/gn_top.sv``
     - function ``mesh_neighbour``
     - 13
     - A constant function, evaluated at elaboration to wire the mesh and never at run time
   * - ``rtl/gn_secded_enc.sv``
     - functions ``hsiao_columns`` and ``columns_usable``
     - 12
     - Constant functions, evaluated at elaboration to build and test the check columns
   * - ``rtl/gn_secded_dec.sv``
     - function ``parity_columns``
     - 5
     - A constant function, evaluated at elaboration for the check columns
   * - ``rtl/gn_cmd_fetch.sv``
     - function ``chain_positions``
     - 2
     - A constant function, evaluated at elaboration for the chain table
   * - ``rtl/gn_cmd_vec.sv``
     - functions ``inverse_table`` and ``bound_table``
     - 5
     - Constant functions, evaluated at elaboration for the two tables

No ``default`` arm of a case statement has been excluded yet, because the
unreachable ones have not been worked out one by one. Every missed
``default`` arm therefore still counts against the figures.

8.3 Results
-----------

One run of ``make coverage`` on commit 274b27d, on 21 December 2026, ran
the 131 tests of the ``GnCfgDual`` list in two shards in 2,527 s. 107 passed
and 24 failed, every failure listed in ``dv/known_failures.txt``, and each
wrote its data file. The points that the failing tests hit are counted like
those of the passing ones. The figures below were printed by ``make
coverage-report`` on the data of that run, after the constant functions of
the SECDED encoder and decoder, ``gn_cmd_fetch`` and ``gn_cmd_vec`` had been
added to the exclusions. Before that, the run's own summary gave 93.8 % of
line points and 93.1 % of branch points. The coverage library took 17 minutes to verilate and
compile at two jobs on a shared host, with a peak of 2.2 GB in one process.
The files are grouped into units by the name prefixes of
``scripts/gn_cov_summary.py``, and the table gives the points hit per unit
after the exclusions.

========= ======================== ========================
Unit      Line points hit          Branch points hit
========= ======================== ========================
array       71 of   72,  98.6 %      91 of  104,  87.5 %
ctl        279 of  305,  91.5 %     349 of  380,  91.8 %
dma        165 of  168,  98.2 %     202 of  206,  98.1 %
link        71 of   73,  97.3 %      43 of   46,  93.5 %
mem         64 of   65,  98.5 %      77 of   80,  96.2 %
pu         367 of  390,  94.1 %     502 of  542,  92.6 %
therm        8 of    8, 100.0 %      12 of   12, 100.0 %
top          1 of    1, 100.0 %       2 of    2, 100.0 %
vec         71 of   71, 100.0 %     108 of  108, 100.0 %
Total     1097 of 1153,  95.1 %    1386 of 1480,  93.6 %
========= ======================== ========================

Counted with each parameterization of a module apart, the totals are 1,272 of
1,343 line points (94.7 %) and 1,690 of 1,810 branch points (93.4 %). The
summary in ``build/cov/summary.txt`` gives every file, and the annotated
sources in ``build/cov/annotated`` mark each missed point. The files with the
lowest figures are listed below.

================================ ================== ====================
File                             Line points        Branch points
================================ ================== ====================
``gn_pu_coll_slot.sv``           12 of 14           9 of 22
``gn_array_grid.sv``             7 of 7             8 of 16
``gn_irq.sv``                    13 of 14           15 of 22
``gn_dist_link.sv``              24 of 27           32 of 44
``gn_pu_coll_walk.sv``           8 of 9             22 of 30
``gn_cmd_fetch.sv``              48 of 64           113 of 116
``gn_cmd_vec.sv``                10 of 13           10 of 10
``gn_pu_vec_pass.sv``            33 of 40           38 of 42
``gn_pu_vec.sv``                 33 of 39           61 of 68
================================ ================== ====================

The figures cover only the RTL that the ``GnCfgDual`` build elaborates and
that carries points. Six files of ``rtl/gn_top.f`` are not instantiated by
``gn_top`` in this release (``gn_vec_fadd``, ``gn_vec_delay``,
``gn_vec_ldexp``, ``gn_vec_sfu``, ``gn_vec_rsqrt`` and ``gn_vec_topk``), so
their code is not measured at all. Verilator gives the functions of the five
packages no points, and ``gn_abuf``, ``gn_accbuf`` and ``gn_pu_tile`` have no
procedural code. Code that only ``GnCfgFull`` elaborates is not measured. The
requirement asks for the figure once every unit runs at the top level, so the
90 % target is not claimed as met.

8.4 Cover points
----------------

The cover properties of ``dv/harness/gn_tb_cover.sv`` are bound into
``gn_top`` in the coverage build only. They watch the ports of ``gn_top``
and its PU event and thermal state signals, so no RTL file carries a cover
property. A hit is a clock cycle in which the property held, summed over the
ports or PUs of the property. The table gives the counts of the run of
section 8.3.

.. list-table::
   :header-rows: 1
   :widths: 10 30 48 12

   * - Point
     - Property
     - Condition
     - Hits
   * - CP06
     - ``c_cp06_r_held``
     - An R beat held with RREADY low on any read port, of either class and for any cause
     - 105,483
   * - CP07
     - ``c_cp07_outstanding_64``
     - 64 bursts outstanding on one read port, the classes and return order not told apart
     - 117,415
   * - CP09
     - ``c_cp09_read_decerr``
     - A DECERR read beat taken on any port, of either class
     - 18
   * - CP09
     - ``c_cp09_write_error``
     - A write response with SLVERR or DECERR taken
     - 1
   * - CP11
     - ``c_cp11_unsupported``
     - A PU event with the UNSUPPORTED flag, the opcode and form not told apart
     - 255
   * - CP17
     - ``c_cp17_cancelled``
     - A PU event with the cancelled flag
     - 55
   * - CP18
     - ``c_cp18_reset_with_reads``
     - ``rst_ni`` falls with a read burst outstanding
     - 4
   * - CP25
     - ``c_cp25_apb_pslverr``
     - An APB access answered with PSLVERR
     - 9
   * - CP25
     - ``c_cp25_host_decerr``
     - A host read or write answered with DECERR
     - 0
   * - CP25
     - ``c_cp25_host_slverr``
     - A host read or write answered with SLVERR
     - 2
   * - CP43
     - ``c_cp43_warn_set``, ``c_cp43_warn_release``
     - The warn flag of a PU rises, falls
     - 26, 22
   * - CP43
     - ``c_cp43_throttle_set``, ``c_cp43_throttle_release``
     - The throttle flag of a PU rises, falls
     - 23, 22
   * - CP43
     - ``c_cp43_critical_set``, ``c_cp43_critical_release``
     - The critical flag of a PU rises, falls
     - 13, 13
   * - CP45
     - ``c_cp45_critical_busy``
     - The critical flag rises on a PU that is not idle
     - 9
   * - CP45
     - ``c_cp45_critical_idle``
     - The critical flag rises on an idle PU
     - 4

CP09, CP25, CP43 and CP45 are counted as the test plan states them, except
that the reading held between RELEASE and SET of CP43 has no property.
CP25 is reached only in part in this run, because no top-level test draws a
host DECERR and the cases of ``test-ctl`` are not in it. CP06, CP07, CP11,
CP17 and CP18 are counted in part, by the condition in the table.

Some tests check that their own corner was reached and fail otherwise. Those
read for such a check are listed below, and a pass of the test counts the
point.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Point
     - Test
     - Check
   * - CP06
     - ``latency_200_reorder``, ``slverr_weight_fifo_full``
     - A weight-class R beat was held with RREADY low on PU 0 (the harness counts such beats)
   * - CP08
     - ``slverr_weight_fifo_full``
     - The SLVERR hit a weight-class burst after weight beats had been held. The clean command after it is not checked as a corner
   * - CP09
     - ``decerr_reserved``
     - The DECERR hit a reserved-class burst
   * - CP14
     - ``cpl_ring_full``
     - CPL_FULL was raised while retirement waited with commands in flight, and every command retired after the records were read
   * - CP18
     - ``rst_in_traffic``
     - The host and APB accesses in the first cycle after the reset were sampled and answered
   * - CP19
     - ``engine_reset_in_traffic``
     - STATUS.ENG_RESET was seen, and the host write of a command slot right after it was accepted
   * - CP21
     - ``disjoint_out_of_order``
     - PU 1's last write response came before PU 0's

The other cover points of section 3 are not counted by ``make coverage``.
CP13, CP15, CP16, CP23, CP24 and CP26 are assigned to unit tests, whose
benches are not built with coverage. CP27 and CP35 are measured on
``GnCfgFull``, and CP28 on the link model. CP41, CP42 and CP47 to CP57 are
checked on the reference model, by tests not yet written or by tests that
fail on this release (section 5.4), and
``vector_edge_inputs`` is a known failure. CP01 to CP05, CP10, CP12, CP20,
CP22, CP29 to CP34, CP36 to CP40, CP44 and CP46 are assigned to top-level
tests in the run, but no cover property or test check counts their
condition. Tests not named in the table above were not read for such a check.
