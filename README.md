<!-- =========================================================================
     README.md : gloucester-nmp overview, build and results
     ========================================================================= -->

# gloucester-nmp

gloucester-nmp is a near-memory LLM decode accelerator for the base die of an
HBM stack, written in SystemVerilog. The host writes commands into a ring
through a 512-bit AXI4 port. Sixteen processing units (PUs) each stream
weights from their own two pseudo-channels through a 32x32 INT8/FP8 systolic
array with exact 52-bit accumulation and a 16-lane FP32 epilogue, and write
the results back to HBM. Completion records return to the ring in ring order,
followed by an MSI write. Each PU tile also holds a link router to its mesh
neighbours, on which the REDUCE, BROADCAST and SHIFT collectives run, and a
thermal governor that throttles the PU's issue.

```
 host AXI4 ──► ring memory ◄──► command processor ──► distributor ──► PU 0 .. PU 15
 APB ────────► registers, counters, error log, interrupts ──► MSI AXI4

 PU ┌────────────────────────────────────────────────────────────┐
    │ 2 x AXI4 rd ──► stream DMA ──► weight FIFO ──► sequencer     │
    │ 1 x AXI4 wr ◄──     │    └──► activation buffer ──┐          │
    │                     │                             ▼          │
    │                     │                      32x32 array       │
    │                     │                             │          │
    │                     └◄── epilogue ◄── accumulator buffer     │
    └────────────────────────────────────────────────────────────┘
```

## 1 Features of this release

* GEMM and GEMV with M from 1 to 32 and K up to 16,384 per PU while the
  activations fit the 64 KB activation buffer (M x K), INT8 or FP8 E4M3
  inputs, and FP32, BF16, FP8 E4M3 or INT8 outputs with per-channel FP32
  scales and an optional FP32 or BF16 residual. The cases that still fail
  are listed in [Known Issues](doc/known_issues.rst).
* Logical array shapes 8x128, 16x64 and 32x32 chosen from M, and the
  output-stationary and input-stationary dataflows chosen from K and N or
  forced by the command. An input-stationary GEMM whose K exceeds the C
  columns of one stationary tile runs one pass per K tile and adds the
  partial sums in the accumulator buffer. One stored weight layout serves every batch size. The 8x8 layout
  configuration runs GEMMs whose panels are whole 256-byte bursts.
* Single-PU placement and OS-S partitioning over any set of PUs, simulated
  on the full 16-PU configuration. POLICY 0 takes the policy of the
  selection table, and ROOT is decoded with its legality rules. With X_GATHER an OS-S GEMM reads only each
  PU's own slice of the activations from HBM and gathers the other slices
  over the ring while its weights stream, with the array starting on each
  slice as it lands.
* Ring-ordered completion, BARRIER, SEMAPHORE, per-command semaphore wait and
  signal, error halt and abort, engine reset, error log, coalesced MSI
  interrupts and performance counters. The watchdog also covers the items
  of a command that has already failed, and the error fields of a command
  come from its lowest failing PU.
* SECDED on every operand buffer and on ring memory, with every corrected
  64-bit lane counted and corrected words written back in the banked buffers.
* REDUCE, BROADCAST and SHIFT (with the all-gather as a SHIFT of n - 1
  steps) over any set of PUs, on a link router in every PU tile joined into
  the 4x4 mesh (one row of two on the two-PU builds) by credit-flowed 512-bit
  channels with repeater flops, eight-flit input buffers and one registered
  stage of exact 64-bit lane adders per stream. REDUCE reads its partials
  from HBM, adds them on the ring in both directions at once and converts
  the sums in ROOT's vector lanes to FP32, BF16, FP8 E4M3, INT8 or INT64.
  Collectives run one at a time in ring order, with poisoned flits, abort
  and engine reset as the interface specification describes. The cycle
  bounds that some collectives still miss are listed in
  [Known Issues](doc/known_issues.rst).
* A thermal governor in every PU tile with warn, throttle and critical levels
  and their hysteresis, issue-duty throttling of array steps and HBM reads,
  failure of the running GEMM or collective member item at the critical
  level, the thermal registers (THERM_WARN, THERM_THROTTLE, THERM_CRIT,
  THERM_DUTY, the three state registers and THERM_CODE), IRQ_STATUS.THERMAL
  and the counters of stalls, throttled and critical cycles, finished items,
  failed and aborted records and strobed write bytes.
* The VECTOR command with the element-wise operators ADD, MUL with every
  activation (none, SiLU, GELU), DEQUANT, REQUANT, SILU and GELU, the row
  operators RMSNORM and SOFTMAX, and ROTARY, run by every PU of its mask on its own memory
  in every input and output format the operator allows, with valid lengths,
  the KV cache entry layouts of Y_LAYOUT, its legality rules and its cycle
  bound. ROTARY with short items or heads below 32 elements exceeds the
  bound (see Known Issues). The other operators are dispatched and complete
  UNSUPPORTED. The results of RMSNORM, SOFTMAX, SILU, GELU, ROTARY, DEQUANT, ADD and
  MUL keep 24 significant bits and an unbounded exponent until the output, which
  rounds them once, with OUT_SCALE inside that rounding for FP8 and INT8, so a
  value below or above the FP32 range keeps its precision when a later factor
  brings it back. The EXP and RECIP unit serves the activations, the row
  lengths of RMSNORM and the exponentials and sums of SOFTMAX, and RSQRT the
  scalar step of RMSNORM. The streaming top-k unit is
  built and tested at its own ports, but the PU does not use it yet.
* For ATTENTION, the vector-core block step of a GQA group (block maximum,
  P lanes with their exact sums, the running state with its alpha and beta
  step, the combine and the output pass, and the P word assembler with its
  slot flags), the Q and K/V stream descriptors, the tile order with its
  slot holds and the body legality check are built and tested at their own
  ports (`make test-vec-attn`, `make test-attn-desc`, `make test-attn-tile`,
  `make test-cmd-attn`). They are not connected to the PU or the command
  processor yet.

Attention, the SOFTMAX_BLOCK, LayerNorm and top-k VECTOR operators, MoE, the
IS-S, OS-ST and IS-ST partition policies, GEMMs whose activations exceed the
activation buffer and throttle-aware placement are not built in this
release, and those commands complete UNSUPPORTED. A MOE body is checked by
its legality rules first. The ATTENTION, VECTOR and MOE bodies, the
partition policies and long GEMMs in activation chunks are specified, with
their results and cycle bounds, and implemented in the reference model.
The full list is in
[Known Issues](doc/known_issues.rst).

## 2 Build and test

The targets are run from the repository root. `make test` is the test
command and runs the CI set. CI runs `bash .ci/run`, which calls `make lint`,
`make elab` and `make test MUTANTS=ci`. The setting adds every row of the
mutant table (`make mutants-run`) to the job pool of `make test`, started
once the unit tests have finished, so they run beside the `gn_top` tests. Lint and elaboration need no simulator build, so they run beside the
tests. The run prints the wall and CPU seconds of each stage, and at the end
the user plus system CPU seconds of the whole run, which must stay within
150 CPU-minutes beside the 30-minute limit on 8 cores.

`make regress` runs everything: lint, elaboration, every unit test, both
`gn_top` test lists whole (the cases of `dv/tests/regress_only.txt` among
them), the PU test at the layout size (`make test-pu-layout`),
`make perf-dual` and every mutant row. It fails on any failure not
listed in `dv/known_failures.txt`, like `make test`. The test plan
(section 2) gives the two sets and records each regression run, with what
it did not reach.

| Target | Content | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` on the 16-PU `gn_top` (hierarchical, with `gn_pu_tile` as the block) and the layout top; slang `-Weverything` on both, every warning matched by a line of `rtl/lint/slang_waivers.tsv` with its reason | yes |
| `make test` | Unit tests but `test-pu-layout`, reference model and NumPy checks, the `GnCfgDual` top-level tests less the cases of `dv/tests/regress_only.txt` (one case per feature and configuration), and the projection and reduce targets on the 16-PU `GnCfgFull` | yes |
| `make elab` | Yosys on the 16-PU `gn_top` and on the layout top, with the PU tile (on `gn_top`), the PE and the vector lane each elaborated once for all their instances: no unbound instance, latch, loop, undriven or multiply driven net, and no path through a PE or a lane from an input to an output without a flop | yes |
| `make mutants-run` | Every one-line RTL mutant (deliberate test bug) of `dv/mutants/mutants.tsv` but those marked `waived` or `proved`, each row's named case first and its whole test where that case does not kill it (in CI through `make test MUTANTS=ci`) | yes |
| `make mutants-prove` | Equivalence proofs (Yosys and SymbiYosys) of the mutant rows marked `proved`, at present M21 and M23 (also in `make test`) | yes |
| `make regress` | Lint, elaboration, every unit test with `test-pu-layout`, every top-level test on both configurations, `make perf-dual` and every mutant row | no |
| `make model` | Murphi models of the command ring protocol and the link credit protocol (rumur) | no |
| `make formal` | SymbiYosys proofs of the DMA read tracker and of link credit conservation (the latter also in `make test`) | no |
| `make perf` | Projection target on `GnCfgFull` alone | no |
| `make perf-dual` | The per-PU workload of the projection target on `GnCfgDual` | no |
| `make perf-reduce` | Reduce target on `GnCfgFull` alone (`make perf-reduce-dual` runs the same block on `GnCfgDual`) | no |
| `make synth` | ORFS synthesis and OpenSTA at 2.6 ns, slow corner, of every build of `SYN_BUILDS`: the PE, the vector lane, the exact two-product unit of ROTARY, the FP32 adder, multiplier and fused multiply-add and the wide multiplier, the special-function units, the top-k unit, the array, the shared control, the reset tree of `gn_top`, the link router, the collective unit, the accumulator and activation buffers, the sequencer's feeder, collector and epilogue, the DMA, the VECTOR units (read stream, write pieces, rotary datapath, activation unit, row engine and its parts, `gn_pu_vec`) and the full-size PU tile, each failing on a path from an input port to an output port, on a failed reset check (recovery, removal, reset-gated ready paths, untimed clears, loads of `rst_ni`) or on a step that passes `SYN_TIMEOUT` (3,600 s) | no |
| `make pnr` | Layout of the two-PU 8x8 build unit by unit with the OpenROAD flow on ASAP7 (section 2.1), one summary row per unit, failing if any unit fails. `make pnr-<unit>` lays out one unit, `make pnr-hier` elaborates the layout top, checks that every module belongs to a unit and lists the layouts in `build/pnr/hier/layouts.txt` | no |
| `make test-gate` | The netlist reset check on hand-written ASAP7 netlists whose outcome is known: a reset valid flag passes, and a valid flag that is not reset, a cell without a model, a port of the wrong width, an output that the rule cannot class, PREADY high in reset and a missing netlist each fail | yes |
| `make gate-reset GATE_NETLIST=<file> GATE_TOP=<module>` | One netlist started from X in Icarus with the ASAP7 cell models. Reset is held 8 cycles with the clock running and every other input at zero, then 200 idle cycles follow. It fails on any unknown control output after the release, and on a valid or ready of a block port that is not low in reset. `make gate-reset-units` runs it on the netlists of the last `synth-pe`, `-lane`, `-rsqrt`, `-sfu`, `-vec_out`, `-vec_rsp`, `-topk` and `-top` runs | no |
| `make gate-top` | `gemv_int8_os` (`GATE_TEST` chooses another) on the `GnCfgDual` testbench with the synthesized `gn_ctl` in place of its RTL. The PU tiles stay RTL | no |
| `make coverage` | Line and branch coverage of the RTL and counts of the testbench's cover properties over the `GnCfgDual` top-level test list, merged with `verilator_coverage` and totalled per RTL file and unit after the exclusions of `dv/cov_exclude.txt`. `make coverage-report` prints the summary again from the last run's data | no |

`.ci/run` needs nothing in `HOME`. It installs Verilator, Yosys, rumur,
ccache and the compilers from Debian where they are not already on `PATH`,
and the `test-py` target installs NumPy 2.4.6 and ml-dtypes 0.6.0 from PyPI
into a virtual environment under `build/`. slang and the Yosys slang front
end are not packaged by Debian, and the ASAP7 platform of the OpenROAD flow
scripts is needed for the RAM macro views, so `.ci/run` stops with a message
when either is missing. The same holds for SymbiYosys and Yices, which the
link credit proof in `make test` needs. Builds never use `-march=native`.

All makes of a CI run take their jobs from one GNU make jobserver of `JOBS`
slots, one per core but at most one per 2 GB of available memory. `make test`
alone uses the caller's `make -jN`, or else `JOBS` slots (2 by default).
Verilator's C++ is compiled through ccache in `build/ccache`. The mutant
rows share one copy of the tree, in which each unit testbench is built once
and each row is chosen at run time through `GN_MUTANT` (test plan, section
7.1). A row's test stops at its first failing case or cycle watchdog expiry.

### 2.1 Layout

The two-PU 8x8 build (`gn_top_layout` with `GnCfgLayout`) is far past
40,000 cells, so `make pnr` lays it out unit by unit with the stock OpenROAD
flow on ASAP7, from one configuration (`syn/pnr/config.mk`) and one
constraint file (`syn/pnr/constraint.sdc`). A unit is a module of the layout
top. It holds its own logic and every module below it that is not a unit
itself, and it is laid out once for all its instances, at the parameters it
has in the layout top. The instances of its child units are removed, and
their pins become ports of the unit. `make pnr-hier` elaborates the layout
top once, and it fails if a module belongs to no unit. Each parameterization
of a unit is laid out once, the second and later ones as `<unit>__v<n>`
(`gn_pu_vec_rsp__v2`, the row engine's read streams, is the only one in this
release). The unit list is `PNR_UNITS` in the Makefile.
The vector lane and the special-function unit are laid out whole. Where the
activation unit and the row engine would be too large, their floating-point
adders, multipliers and fused multiply-adds are units of their own.

Every port of a unit, cut pins included, has a maximum delay of 1,300 ps and
a minimum delay of 0 ps against `core_clock` at 2,600 ps. A unit passes when
every net is routed, the detailed router leaves no DRC violation, and the
worst setup and hold slack after extraction are at least zero at both the WC
and the BC corner. Each flow step stops after `PNR_TIMEOUT` (14,400 s), and a
stopped step fails. Of the 57 layouts of this release, 11 were run
(section 3), two of them again on the RTL of this release; the others have
not been laid out.

## 3 Results

Each figure names the make target that measured it.

| Result | Target | Measured | Make target |
|---|---|---|---|
| 4096x4096 INT8 projection, M = 8, OS-S over 16 PUs with the activations gathered over the ring (X_GATHER), read latency 150 | at most 9,000 cycles | 8,704 cycles, bit-exact, within the cycle-model bound of 8,932 | `make test-top-full` (also `make perf`) |
| 16-PU testbench build, Verilator 5.052 hierarchical | none | 280 to 343 s, 1.8 to 2.0 GB peak in one process | `make perf` |
| Same per-PU workload split over two PUs, latency 150 | at most 9,000 cycles | 8,954 cycles, bit-exact | `make perf-dual` |
| The same on two PUs with X_GATHER (K = 4096 in two slices) | none (cycle-model bound 9,044) | 8,804 cycles, bit-exact | `make test-top` (test `gather_perf_dual`) |
| Read port throughput at latency 150 and 200, random return order | 64 B per cycle | 63.75 to 64.00 B per cycle | `make test-dma` |
| Reserved reads of 64 to 192-byte rows over both ports, latency 150 | 128 B per cycle (Tres) | 128.0 B per cycle | `make test-dma` |
| Write port throughput | 64 B per cycle | 64.00 B per cycle | `make test-dma` |
| Collective block reads, split and whole, latency 150 | one flit per cycle per stream, last flit within Lr + max(F, Tr) | 1.00 flit per cycle where Tr does not limit, last flit at most 16 cycles after Lr + max(F, Tr) | `make test-dma` |
| Weight FIFO rate in and out | 128 B per cycle | 128 B per cycle each way | `make test-mem` |
| Longest wait of a round-robin accumulator-buffer client | stated bound 9 cycles, 41 behind a 32-row drain | 9 and 41 cycles | `make test-mem` |
| `gn_pe` at 2.6 ns, ASAP7 slow corner, after synthesis | no negative slack | +1,309 ps, 2,221 cells | `make synth-pe` |
| `gn_vec_lane`, same conditions | no negative slack | +21.6 ps (`xscale_i` into the X-scale product register, 29 levels), no path from an input port to an output port; 24,789 cells | `make synth-lane` |
| `gn_vec_dot2`, the exact two-product unit of one ROTARY lane, same conditions | no negative slack | +652.6 ps worst (the `d_i` port into the operand register under the half-cycle port budget), no path from an input port to an output port; 13,327 cells | `make synth-dot2` |
| `gn_vec_sfu` (EXP, EXPW and RECIP, fixed point), same conditions | no negative slack | +336.4 ps (the `op_i` port into the input adder), no path from an input port to an output port; 15,685 cells | `make synth-sfu` |
| `gn_vec_rsqrt` (fixed point), same conditions | no negative slack | +814 ps (the `a_i` port into the decompose stage); 8,853 cells | `make synth-rsqrt` |
| Special-function units of one PU, 16 `gn_vec_sfu` and one `gn_vec_rsqrt`, before placement | at most 350,000 cells, the area set for these units | 259,813 cells | `make synth-sfu`, `make synth-rsqrt` |
| `gn_array` 32x32 with the PE as a timing model, same conditions | no negative slack | +927 ps worst (`res_ready_i` into the result queue), +1,117 ps at the PE pins, no path from an input port to an output port; 97,052 cells and 1,024 PE models | `make synth` |
| `gn_ctl`, the shared control of 16 PUs, same conditions | no negative slack | +324.0 ps worst (a ring macro output into the ECC counter of the counters), no failing endpoint: command processor +332.4 ps, distributor +490.9 ps, ring +533.3 ps, registers +643.8 ps, error log +2,088 ps, interrupts +1,021 ps, counters +324.0 ps; no path from an input to an output, also through the ports of the units (6,056 before the ready, work, cancel, fetch, record and register outputs were taken from flops); reset checks met (recovery +1,316 ps on 18,609 clears, removal +282 ps, the 5 reset-gated ready outputs +947 ps); 267,864 cells and 4 macros | `make synth-top` |
| `gn_top` reset tree, with `gn_ctl` whole and the tiles as black boxes, same conditions | no negative slack | +105 ps worst (the ring macro into the ECC counter of `gn_ctl`), no path from an input port to an output port; reset checks met: recovery +2,285 ps worst on 18,620 clears (the mesh repeaters +2,401 ps), removal +181 ps (the synchronizer into a repeater), the 5 reset-gated ready outputs of the control +947 ps; the paths into the tiles and from the tile-facing ports of the control are not timed; 293,775 cells, 4 macros; measured before this release's changes to the control and not run again | `make synth-top_reset` |
| `gn_link`, the router of one PU, same conditions | no negative slack | +291 ps worst (`src_valid_i` into a local skid buffer), no path from an input port to an output port; 148,265 cells | `make synth-link` |
| `gn_pu_coll`, the collective unit of one PU, same conditions | no negative slack | +205 ps worst (`vec_out_tag_i` into a writer's piece store, 24 levels), no path from an input port to an output port; walkers +719 ps, writers +205 ps, slot +817 ps, own logic +215 ps (the lane count to `link_src_flit_o`); reset checks met (recovery +1,316 ps and removal +1,272 ps on 1,274 clears); 117,872 cells (-24.7 ps on 7 endpoints before the walks' row length was taken from a register) | `make synth-coll` |
| `gn_pu_vec_rsp`, one VECTOR read stream, same conditions | no negative slack | +872 ps worst (`stop_i` into the response FIFO), no path from an input port to an output port; 34,476 cells | `make synth-vec_rsp` |
| `gn_pu_vec_out`, the VECTOR write pieces, same conditions | no negative slack | +875.0 ps worst (`y_log2_i` into the piece register, 9 levels), no path from an input port to an output port; 7,711 cells (-419 ps and 554 port paths before the input queue and piece register) | `make synth-vec_out` |
| `gn_pu_vec_row_tree`, the sum tree of the row engine, same conditions | no negative slack | +313 ps worst (`in_partial_i` into an adder of the first level, 24 levels), no path from an input port to an output port; 140,947 cells (-138 ps and 8 such paths before each level released the level before from a flop) | `make synth-vec_row_tree` |
| `gn_pu_vec_row`, the row engine with the accumulators, the tree and the softmax step left untimed as black boxes, RSQRT as a model, same conditions | no negative slack | +300 ps worst (`row_q` through the length address adder to `abuf_req_row_o`, 19 levels), scalar step +929 ps, read streams +872 ps, write pieces +876 ps, no path from an input port to an output port; 131,596 cells (-683 ps and 592 such paths before the item settings were taken at unit accept and the output stage took a skid entry) | `make synth-vec_row_top` |
| `gn_pu_vec_row_acc`, the accumulators of the row engine, same conditions | no negative slack | +895 ps worst (the input flops into an FMA product register, 35 levels), no path from an input port to an output port; 193,389 cells (-340 ps on 271 endpoints before the groups were taken into flops ahead of the FMAs) | `make synth-vec_row_acc` |
| `gn_pu_vec_row_soft`, the softmax step of the row engine, same conditions | no negative slack | +616.7 ps worst (the result FIFO's read pointer to `vec_dexp_o`, 16 levels), no path from an input port to an output port, reset checks met; 403,509 cells (-108 ps on 120 endpoints before the groups and SCALE were taken into flops ahead of the scale multipliers) | `make synth-vec_row_soft` |
| `gn_pu_vec_row`, the whole row engine with the accumulators, the tree, the softmax step and RSQRT as timing models, same conditions | no negative slack | +300 ps worst (`row_q` through the length address adder to `abuf_req_row_o`, 19 levels), accumulator pins +728 ps, tree pins +370 ps, softmax step pins +411 ps, scalar step +793 ps, no path from an input port to an output port, also through the ports of the five units; 131,593 cells and 4 models | `make synth-vec_row` |
| `gn_pu_vec_act` with the 16 `gn_vec_sfu` and its FP32 and wide arithmetic units as timing models, same conditions | no negative slack | +52.8 ps (the `share_valid_i` port into the `op_i` pins of the special-function units), no path from an input port to an output port, reset checks met; 194,141 cells and 112 models | `make synth-vec_act` |
| `gn_vec_fmul`, `gn_vec_fma`, `gn_vec_fadd` and `gn_vec_wmul`, the arithmetic units of the activation unit, same conditions | no negative slack | `gn_vec_fmul` +118.7 ps, `gn_vec_wmul` +250.6 ps and `gn_vec_fadd` +417.6 ps (its RTL unchanged since that run). `gn_vec_fma` misses by -66.5 ps on 8 endpoints (`b_i` into the product register, 28 levels, under the half-cycle port budget; +92.0 ps before its rounding reported a side, with that stage unchanged). No path from an input port to an output port; 5,475, 5,439, 2,162 and 8,640 cells | `make synth-fmul`, `make synth-fma`, `make synth-fadd`, `make synth-wmul` |
| `gn_pu_vec_rot`, the rotary datapath with its 16 `gn_vec_dot2` as timing models, same conditions | no negative slack | +621.9 ps (`out_ready_i` into a read pointer of a stream), no path from an input port to an output port, reset checks met; 146,225 cells and 16 models | `make synth-vec_rot` |
| `gn_pu_vec`, the VECTOR unit with its rotary datapath, activation unit, row accumulators, tree, softmax step and RSQRT as timing models, same conditions | no negative slack | +143.3 ps worst (`desc_ready_i` into the load row register, 26 levels), row engine +335.1 ps, pass engine +683.9 ps, read streams +692.7 ps, write pieces +876.9 ps; no path from an input port to an output port, also through the ports of its units; reset checks met; 322,615 cells and 6 models | `make synth-pu_vec` |
| `gn_vec_topk`, the streaming top-k unit, same conditions | no negative slack | +920 ps worst, on `cand_i` to the input register under the half-cycle port budget; 16,510 cells | `make synth-topk` |
| `gn_accbuf`, the accumulator buffer of one PU (`gn_bankbuf` with 13 ports, 8 of them priority ports), same conditions | no negative slack | not decided: the timing step reached `wns max 0.00` (no negative slack) but stopped at its limit of one hour before the unit table, the port-path search and the reset checks were written, on a shared machine. Synthesis took 22 min and 0.7 GB, and `gn_bankbuf` holds 172,124 cells (Yosys statistics) and 16 macros | `make synth-bankbuf` |
| Full-size PU tile `gn_pu_tile` with its large units as timing models, same conditions | no negative slack | not run to the end in this release: the sequencer's feeder, collector and epilogue and the DMA now have builds of their own and enter the tile as models. `make synth-seq_feed` failed on the RTL before its last changes (-983.8 ps, 1,613 paths from `job_i` to `stat_o`, 401,362 cells) and `make synth-dma` too (-337.3 ps, 5,973 port paths through its units, 271,179 cells). On this release's RTL `make synth-dma` gives -190.8 ps on 4 endpoints and 4 port paths (`rd_rsp_i` to `rd_req_o`, and `rst_ni` through the reset gates), 270,632 cells, and `make synth-seq_feed` was not run again. The earlier whole-tile synthesis took 2 h 11 min and 4.1 GB, and its timing run was killed at 6.5 GB | `make synth-tile` |
| Layout of the units of the two-PU 8x8 build, after routing and extraction | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | on the RTL before this release's changes, 8 of 9 units run pass with worst WC setup slack +18.9 ps (`gn_vec_sfu`), +197.3 ps (`gn_pe`), +275.0 ps (`gn_vec_rsqrt`), +287.7 ps (`gn_vec_fadd`), +383.3 ps (`gn_vec_dot2`), +581.4 ps (`gn_irq`), +822.3 ps (`gn_thermal`) and +1,009 ps (`gn_link_credit`), hold slack at least +23.5 ps at both corners, 0 DRC, 0 unrouted nets, 51 to 14,935 cells. `gn_vec_lane` stopped in detailed routing (the router was killed at 4.5 GB on a loaded host). `gn_cmd_retire` fails setup by -85.4 ps at WC and -38.3 ps at BC on `cpl_ready_i` to `retire_o` (2,965 cells, no DRC violation, hold met). On the RTL whose wide results take the side of their exact value, `gn_vec_dot2` passes (+354.1 ps WC setup, hold at least +43.1 ps, 14,200 cells) and so does `gn_vec_wmul` (+215.9 ps WC setup, hold at least +24.7 ps, 5,425 cells). 46 layouts were not run, among them `gn_vec_lane`, whose RTL changed | `make pnr-<unit>` |
| Netlists of the synthesis builds started from X | every control output known after reset | `gn_pe`, `gn_vec_lane`, `gn_vec_rsqrt`, `gn_vec_sfu`, `gn_pu_vec_rsp` and `gn_vec_topk` pass. `gn_pu_vec_out` (`wr_piece_o.last`) and `gn_ctl` (`host_rsp_o.r.resp` and `.r.last`) failed on the RTL before this release, which resets the piece register and holds those fields at zero while no beat is offered; the check was not run again on them | `make gate-reset-units` |
| `gemv_int8_os` on `GnCfgDual` with the `gn_ctl` netlist (183,702 cells) in place of its RTL | passes against the reference model | passes, 56 checks, 991 cycles as on the RTL; the testbench build took 1,841 s at 4.5 GB, the run 4.9 s. Measured on the control before this release's changes | `make gate-top` |
| DMA read tracker, 4 trackers, 2-beat bursts | proof | proved (abc pdr, unbounded) | `make formal-dma` |
| Link credits, two routers, one channel each way | proof | proved (smtbmc k-induction, depth 12, 8 to 15 s) | `make formal-link` |
| Link hop, 15 hops of the 16-PU chain | at most 4 cycles per hop | first flit at the sink after 61 cycles (4 per hop plus the sink register) | `make test-link` |
| Link rate in steady state | one flit per cycle per hop | 96 flits in 96 cycles over 15 hops | `make test-link` |
| Command ring protocol model, 3 PUs, 3 commands, 2 semaphores | no error | no error, 944,763 states | `make model-ring` |
| Link credit model, 3 routers, bidirectional ring, credit depth 2, one queued forward-only item | no error | no error, 1,567,327 states, 8 covers, 11 of 11 model mutants caught | `make model-link` |
| CI run, 8 cores, 8 job slots, every row of the mutant table | at most 30 minutes | 1,251 s on commit 9ac73ea, passed (lint 114 s and elaboration 291 s beside `make test MUTANTS=ci`, 1,251 s); mutants: 263 rows, 254 killed, 3 proved, 2 waived, 4 survived (4 listed) | `.ci/run` |
| CI run, CPU time (user plus system) | at most 150 CPU-minutes (9,000 s) | 8,695 s in the same run (lint 222 s, elaboration 474 s, `make test MUTANTS=ci` 7,998 s, of which the mutant table 3,939 s); 8,025 s in the run before it on e3673c3 | `.ci/run` |
| CI run on 2 cores (`taskset -c 0,1`), every row of the mutant table | at most 100 minutes (two-hour CI limit) | 5,832 s (97.2 minutes) and 7,579 CPU s on commit a27e1dc. The kernel's out-of-memory killer stopped the `GnCfgFull` testbench build while a second measurement ran beside it, so `perf` and `perf_reduce` (about 400 CPU s, some 4 minutes on two cores) did not run. With them the run is put at about 101 minutes | `.ci/run` |
| Attention for one GQA group on one PU | at most 9,400 cycles | not built. The specification's cycle bound for the shape is 9,072 cycles | `make test-model` (bound only) |
| Attention accuracy against float64 | 1 BF16 ulp on 99.9 %, 2 on all (the vector target) | not built in RTL. The specified arithmetic in the reference model: 32.0 % within 1 ulp, 45.6 % within 2, worst error 0.0074 of the range of V, because P is E4M3 (missed, see Known Issues) | `make test-py` |
| Reduce of 16 partial 8x1024 blocks to one PU, FP32 output, read latency 150, doorbell to completion record | at most 1,200 cycles | 856 cycles, bit-exact, within the cycle-model bound of 958 | `make test-top-full` (also `make perf-reduce`) |
| Same block on two PUs | none (cycle-model bound 1,414) | 1,306 cycles, bit-exact | `make perf-reduce-dual` (also `make regress`) |
| VECTOR ADD of 8 rows of 4,096 FP32 values on one PU, read latency 150 | none (cycle-model bound 4,844) | 3,922 cycles, bit-exact | `make test-pu` (case `vector_add_8x4096_fp32`) |
| Per-PU projection workload on two PUs under HBM timing profile 2 (read latency drawn from 100 to 200 per burst, a refresh gap of 80 cycles every 1,000 per pseudo-channel) | none under profile 2 (the targets assume latency 150, full rate and no refresh) | 9,834 cycles, bit-exact, 114 B per cycle read by each PU | `make test-top` (test `perf_dual_profile2`) |
| The same with X_GATHER, profile 2 | none | 9,650 cycles, bit-exact, 114 B per cycle read by each PU | `make test-top` (test `gather_perf_dual_profile2`) |
| Reduce block on two PUs, profile 2 | none | 1,506 cycles, bit-exact | `make test-top` (test `perf_reduce_profile2`) |
| VECTOR ADD of 8 rows of 4,096 FP32 values on one PU, profile 2 | none | 4,460 cycles, bit-exact, 63.4 B per cycle read | `make test-top` (test `vector_add_profile2`) |
| VECTOR SILU of 8 rows of 4,096 FP32 values on one PU, read latency 150 | none (cycle-model bound 8,610) | 6,111 cycles, bit-exact | `make test-pu` (case `vector_silu_8x4096_fp32`) |
| VECTOR GELU of the same rows | none (cycle-model bound 14,754) | 7,017 cycles, bit-exact | `make test-pu` (case `vector_gelu_8x4096_fp32`) |
| VECTOR ROTARY of one row of 32 heads of 128 BF16 values to FP8 on one PU, read latency 150 | none (cycle-model bound 1,543) | 857 cycles, bit-exact | `make test-pu` (case `vector_rotary_d128_1`) |
| IS GEMM across 128 K tiles, M = 4, K = 16,384, N = 32, random INT8, on one PU, read latency 150 | none (cycle-model bound 17,510) | 13,160 cycles, bit-exact | `make test-pu` (case `ktile_k16384_int8`) |
| IS GEMM across K tiles, M = 8, K = 4,096, on one PU of `GnCfgDual` | none (cycle-model bound 5,036) | 4,846 cycles, bit-exact | `make test-top` (test `is_k_tiles_k4096`, regress list) |
| VECTOR RMSNORM of 8 rows of 4,096 FP32 values on one PU, read latency 150 | none (cycle-model bound 7,266) | 4,916 cycles, bit-exact | `make test-pu` (case `vector_rmsnorm_bound_8x4096_in0`) |
| VECTOR RMSNORM of 16 rows of 16 FP32 values, one unit of short rows | none (cycle-model bound 588) | 460 cycles, bit-exact | `make test-pu` (case `vector_rmsnorm_bound_16x16_in0`) |
| Vector accuracy | 1 BF16 ulp on 99.9 %, 2 on all | not measured on the RTL itself. The RTL is checked bit for bit against the reference model by the vector cases of `make test-pu` and `make test-top`, the wide results below and above the FP32 range among them. A wide result that rounds onto a tie at an overflow threshold misses the target (see Known Issues), and no test draws such inputs. The specified arithmetic in the reference model: every operator 100 % within 1 ulp, worst 0.502 ulp with BF16 output and 0.132 ulp with FP32 output, over 2,039,146 elements in the stated input range, FP8 and INT8 outputs scored on their FP32 value ``q``. The model's EXP, RECIP and RSQRT equal a NumPy reading of their fixed-point definitions to the bit on 660,025 inputs each, and its SILU, GELU, ROTARY, DEQUANT, ADD and MUL on every element of their cases (61,493, 76,419, 62,784, 72,448, 63,387 and 82,426 results) | `make test-vec-accuracy` |
| Line and branch coverage of the RTL, `GnCfgDual` top-level list (131 tests), after the listed exclusions | at least 90 % of lines and of branches, once every unit runs at the top level | 95.1 % of line points and 93.6 % of branch points of the elaborated RTL. Not claimed, because six VECTOR files are not yet instantiated at the top level and are not measured. 18 cover properties count nine cover points, one property (host DECERR) not hit | `make coverage` (summary reprinted by `make coverage-report`) |

Where a package named in the requirements is not served, the nearest is
used: none was missing.

## 4 Documents

* [Interface Specification](doc/interface.rst)
* [Microarchitecture](doc/architecture.rst)
* [Test Plan](doc/verification.rst)
* [Design Review Record](doc/design_review.rst)
* [Known Issues](doc/known_issues.rst)

The register offsets, command slot and completion record layouts for
software are in `sw/include/gn_regs.h`. The APB registers are grouped as
follows, and section 5 of the interface specification gives every field.

| Offsets | Registers |
|---|---|
| 0x000 to 0x014 | ID, VERSION (0x00010200, versions in section 5.3 of the interface specification), CONFIG, CTRL, STATUS |
| 0x020 to 0x03C | Command and completion ring base, size, head and tail |
| 0x040 to 0x060 | MSI address and data, IRQ_STATUS (COMPLETION, ERROR, THERMAL, MSI_ERROR, CPL_FULL), IRQ_MASK, coalescing, WATCHDOG |
| 0x070 to 0x090 | Error log and ECC_CORRECTED |
| 0x0A0 to 0x0AC | THERM_WARN, THERM_THROTTLE, THERM_CRIT, THERM_DUTY |
| 0x0B0 to 0x0B8 | THERM_STATE_WARN, THERM_STATE_THROT, THERM_STATE_CRIT |
| 0x0C0 + 4p | THERM_CODE of PU p |
| 0x100 + 4i | SEM[0] to SEM[31] |
| 0x400 + 8j | Counter j: 0 to 1 + 4P, 120 to 123, 128 to 127 + 4P |
