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
     - The body, result, legality, ordering rules and cycle bound are specified (interface specification, sections 6.5, 7.3, 9.1 and 12.4). The vector-core block step of a GQA group (``gn_pu_vec_attn`` and its units), the stream descriptors (``gn_seq_attn_desc``), the tile order with its slot holds (``gn_seq_attn_tile``) and the body check (``gn_cmd_attn``) are built and tested at their own ports, but the feed and collect modes of the sequencer for the QK and PV tiles, the buffer slots, the wiring in the PU and the decode and dispatch are not, so ATTENTION completes UNSUPPORTED. MQA groups are not built in any unit. The block step units carry 16 lanes of their own (about one million cells before placement, ``make synth-attn_p``, ``synth-attn_comb`` and ``synth-attn_out``), which are to be shared with the vector core's lanes when the units are connected.
   * - SOFTMAX_BLOCK, LayerNorm and top-k vector operators
     - The PU runs the element-wise operators ADD, MUL with every ACT, DEQUANT, REQUANT, SILU and GELU in one pass over the lanes, ROTARY on the rotary datapath beside them (``gn_pu_vec_rot``), and RMSNORM and SOFTMAX on the row engine (``gn_pu_vec_row``). SOFTMAX_BLOCK still needs the state reads and writes and the rescale, LAYERNORM the compensated sum and the mean pair, and TOPK the streaming top-k unit behind the lanes. None of these is built, so the PU completes them UNSUPPORTED. The streaming top-k unit is built and tested at its own ports (``make test-vec-topk``), but it is not connected yet.
   * - Vector slots split by bank
     - The Microarchitecture (section 7.2) places VECTOR slot ``s`` in banks ``4s`` to ``4s + 3`` of the accumulator buffer, so that landing writes and lane reads never meet. The DMA lands each beat at consecutive buffer addresses, so a 256-byte burst spans all eight banks. The VECTOR unit therefore places slot ``s`` in rows ``128s`` to ``128s + 127``, reads X through port 10 and X2 through port 11, and a lane read can wait for a landing write in the same bank. The element-wise cases of ``make test-pu`` meet their bounds of section 12.2 with this layout at read latencies 150 and 200 without ECC errors, which is all that was run. The change was reviewed only after its RTL (design review record, section 10), and the review's findings are open. At read latencies below about 64 cycles the landing of the next unit and the lane reads compete for every bank, which section 12.2 does not charge (up to 199 cycles per unit against 192 in the review's sketch of the arbiter). One corrected ECC error can cost far more than the two cycles allowed. Sources of different widths read one bank twice in a quarter of the groups, and section 7.2 of the Microarchitecture still describes the planned slots. None of these has a test.
   * - IS-S, OS-ST and IS-ST partitioning
     - Specified (interface specification, sections 8.5 and 8.10 to 8.13, bounds in section 12.5) and implemented in the reference model (``dv/model/gn_partition.cpp``), but no RTL exists. The command processor decodes ROOT, applies the legality rules of section 6.5 and evaluates the selection table for POLICY 0 (``gn_cmd_policy``), so a GEMM that is given or selected IS-S, OS-ST or IS-ST over two or more PUs completes UNSUPPORTED, and one that gets single or OS-S runs.
   * - Input-stationary across several K tiles in the 8x8 layout configuration
     - IS with K > C is built for every shape at D = 32, with the first row of the dataflow rule (interface specification, sections 8.6 and 8.8). At D = 8 the shapes with C of 8 and 16 have output tiles shorter than one weight burst in the IS layout, so an IS GEMM with K > C in those shapes still completes UNSUPPORTED there.
   * - Chunked activation loads
     - Specified (interface specification, sections 8.9 and 12) and followed by the reference model when its ``chunked_loads`` flag is set, but the per-chunk hold rule and the second descriptor slot of the DMA and the group and chunk loops of the sequencer are not built. GEMMs beyond the activation buffer limit complete UNSUPPORTED.
   * - MoE gating and expert dispatch
     - Specified (interface specification, section 9.6, bound in section 12.6) and implemented in the reference model (``dv/model/gn_moe.cpp``), but no RTL exists. The command processor checks the MOE body by the rules of section 6.5 (``gn_cmd_moe``), so an illegal MOE completes FAILED with ILLEGAL_CMD and a legal one UNSUPPORTED.
   * - Throttle-aware placement
     - No work of this release is placement-free (interface specification, section 14.5), so the distributor never moves work away from a throttled PU. A throttled PU runs its own items at the reduced duty, and no test can show a skip.
   * - Per-PU count of corrected ECC lanes
     - ECC_CORRECTED is one saturating count for the block (interface specification, section 5.2), so a PU with a weak macro cannot be located from the counters.
   * - Uneven all-gather slices and IS with X_GATHER
     - X_GATHER takes only K a multiple of ``64 x P`` and the OS dataflow (interface specification, section 8.14). Other shapes, for example K = 11,008 over 16 PUs, complete UNSUPPORTED and run without X_GATHER, reading the whole of X from HBM.
   * - Plain weight layout with X_GATHER
     - A gathering GEMM needs its weights in the gathered OS layout, whose row order depends on PU_MASK and the chain table (interface specification, sections 8.4 and 8.14), so one stored tensor serves one PU_MASK and cannot also run without X_GATHER. Weight descriptors per slice in arrival order would keep the plain layout, but the sequencer issues all its descriptors before the array starts and the DMA queues two, so they need a descriptor issuer that runs alongside the array.
   * - Weight bursts shorter than 256 bytes
     - The DMA reads weights only as full 256-byte bursts. With D < 32 (the layout configuration) a GEMM whose panel length is not a whole number of bursts completes UNSUPPORTED (interface specification, section 8.6). D = 16 is accepted by the sequencer but has not been built or run.
   * - Attention and vector accuracy targets
     - The features they measure are not built, so the 9,400-cycle attention target and the vector accuracy target are not measured on the design. The vector accuracy of the specified arithmetic is measured on the reference model (``make test-vec-accuracy``).
   * - Layout target
     - ``make pnr`` lays out the two-PU 8x8 build unit by unit (README, section 2.1) and fails on this release. Of its 57 layouts, 11 were run. Of the 9 run on the RTL before the timing changes of the previous release, 8 pass, ``gn_cmd_retire`` fails (below), and ``gn_vec_dot2`` and ``gn_vec_wmul`` pass on this release's RTL (README, section 3). The detailed router of ``gn_vec_lane`` was killed at 4.5 GB on a loaded host and was not run again on its changed RTL, and the other 46 layouts were not run for lack of time. By a count of the cut netlists, not laid out, the parents that join their child units by plain wires have ports joined by a wire or a buffer with no flop between them: ``gn_pu_array`` 512 (64 of them from ``rst_ni``), ``gn_pu_vec_act`` 192 (112 from ``rst_ni``), ``gn_pu_tile`` 149, ``gn_pu_vec_row_soft`` 97, ``gn_ctl`` 95, ``gn_pu_vec_row_tree`` 53 and ``gn_top_layout`` 28. Each such path has a maximum delay of 1,300 ps on each end and no time left, so these units will fail setup by their wire and buffer delay, although the synthesis builds do not count a wire as a unit's path. A unit whose own logic joins an input to an output fails the same way. ``make pnr-gn_cmd_retire`` on this release routes 2,965 cells with no DRC violation and hold met, and fails setup by -85.4 ps at WC and -38.3 ps at BC on ``cpl_ready_i`` to ``retire_o``. The synthesis builds do not count such a path, because they search the ports of the command processor, not of its parts. A cut child's clock pin is not made a port of its parent, so the clock tree from the parent to a child is not built in any layout. The 0 ps minimum delays make the hold repair insert 4 to 5 buffers on every path from an input to a flop (653 on the PE), so the repair's limit on added buffers is raised to the instance count. The instances of a unit are grouped into parameterizations by their elaborated text with the numbers dropped, which is not an equivalence proof. ``make pnr`` writes no GDS and does not run the netlist checks, which run separately on the synthesis netlists (``make gate-reset-units``). The size of the own logic of the buffers, the activation unit, the row engine, the tile, the link router, the collective unit and the units of the control at the layout configuration was not measured, and several are likely over 40,000 cells (``make synth-bankbuf`` gives 172,124 cells for the accumulator buffer at full size).

2 Points not yet specified
==========================

The interface specification does not yet fix the points below. A test must
not depend on them until it does.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Reason
   * - 64-bit GEMM output for REDUCE partials
     - No command writes the exact 64-bit partials that REDUCE reads. A GEMM output format INT64 would widen the OUT_FMT field and change the epilogue, the write path and the output term of the GEMM bound, so it is left open.
   * - Whether the half-block reduce split can deadlock
     - Not settled. The specification splits the block by pseudo-channel instead.
   * - Abort followed by an engine reset of the same committed collective
     - The text handles it, but no model checks it.
   * - ECC-flagged flit leaving a link member unpoisoned
     - Not analysed.
   * - Vector cycle bound constants
     - The issue cycles ``S`` of section 12.2 follow from the operation counts of the definitions, but the latencies ``Lg``, ``Lt`` and ``Lrow`` are estimates made without RTL or a cycle-level model. A hand count of the single-row latencies gave about 150 cycles for SOFTMAX_BLOCK against ``Lg + Lt`` = 176, so the 480-cycle attention block leaves 32 cycles of the 512-cycle window. The bound charges no wait for the lane read, which rests on the bank placement of Microarchitecture section 7.2 and on no corrected error being found. These are to be confirmed when the vector core is built.
   * - Size of the special-function unit
     - Each lane gets one EXP or RECIP argument per cycle and RSQRT is built on lane 0 only (Microarchitecture, section 7.5). The functions are fixed-point segment quadratics (interface specification, section 9.2.4), and only the input subtraction of ``gn_vec_sfu`` is an FP32 adder. Before placement ``gn_vec_sfu`` closes at 2.6 ns on the slow corner with 16,084 cells (``make synth-sfu``) and ``gn_vec_rsqrt`` with 8,853 cells (``make synth-rsqrt``), so the 16 lane units and the RSQRT unit of a PU come to 266,197 cells, within the 350,000 set for them. Placement, wires and the PU-level area have not been checked, and the units are not yet instantiated in the PU.
   * - Scaled logits beyond the FP32 range
     - SOFTMAX, SOFTMAX_BLOCK and TOPK round ``x_i x SCALE`` to FP32, so a product above the FP32 range becomes infinite and the result departs from the real softmax, which still orders such logits. Such rows are outside the range of the accuracy target, and the check compares one of them, (3e38, 2e38, 0) at SCALE 2, with the (0.5, 0.5, 0) that the definition gives.
   * - Norm rows outside the FP32 range
     - RMSNORM and LAYERNORM give ±0 (LAYERNORM ``B[i]``) at every element of a row whose FP32 sum of squares overflows (elements near 2^64 and above), where the real operator is finite, and lose squares below 2^-149, so sixteen RMSNORM elements of 2^-76 with EPS 2^-149 give 0.354 where the real operator gives 0.333. Such rows are outside the range of the accuracy target, and so is every LAYERNORM row above about 2^78 that holds two different values, because the square of one FP32 step there overflows. Scaling each row by a power of two before squaring, which the review proposed as the other fix, would remove both at the cost of a pass and was not adopted.
   * - Element-wise operators are bound by the read latency
     - Element-wise units are loaded one ahead in two 32 KB slots, so each unit after the first takes at least ``Lr`` plus its load. ADD of 8 rows of 4,096 FP32 values to FP32 values has a bound of 4,844 cycles against 2,048 cycles of port time. Loading further ahead needs more or smaller slots, which conflicts with the bank placement that gives the lane read its 128 bytes per cycle, and was not attempted.
   * - Masked experts in MOE
     - TOPK writes index 0xFFFFFFFF for a rank without an expert, and MOE dispatches nothing for it (interface specification, section 9.6.2). The reference model follows the rule, and no RTL test can run it until MOE is built.
   * - LayerNorm outputs that nearly cancel against the bias
     - ``y_w`` rounds the product ``d_i x g`` to 24 significant bits first (interface specification, section 9.2.5), so an output smaller than about 2^-16 of ``d_i x g x P[i]`` can miss the 2-ulp bound. No random case came within 1 ulp of it (worst 0.13 ulp with FP32 output).
   * - Short element-wise rows are bound by the read latency
     - An element-wise unit never spans two rows, so each short row pays about ``Lr``. SILU on 64 rows of 16 elements has a bound of 9,999 cycles at ``Lr`` = 150, against 706 for the same 1,024 elements in one row. Row operators put up to 16 short rows in one unit and do not have this cost.
   * - LayerNorm and softmax throughput
     - The compensated sum costs 7 issue cycles per 16 elements, so LAYERNORM takes 14 issue cycles per 16 elements in all, and a row of 5,120 elements has a bound of 5,762 cycles on one PU. SOFTMAX of 8 rows of 4,096 has a bound of 11,362 cycles. Rows spread over PUs (every PU of PU_MASK runs its own rows at the same addresses) divide these times, but no measurement against a decode-step budget has been made.
   * - Attention accuracy against the vector accuracy target
     - Missed requirement. The requirements give the vector path, which handles attention, a target of 1 BF16 ulp on 99.9 % of elements and 2 ulp on all. ATTENTION quantizes P to E4M3 before the PV products (interface specification, section 9.1.3), as the architecture's dataflow needs, so its output is within ``1/15 + B x 2^-18`` of the range of V of a float64 softmax but not within the ulp target. On the model's random cases 32.0 % of 89,344 elements are within 1 BF16 ulp and 45.6 % within 2, and the worst error is 0.0074 of the range of V (``make test-py``). A P path in two E4M3 terms would double the PV time and miss the 9,400-cycle target, so the two requirements conflict under this architecture, and the choice is for the customer.
   * - Attention result depends on HEADS
     - A GQA command (up to 8 heads) uses blocks of 256 tokens and an MQA command blocks of 64, and the block size enters the roundings of the result (interface specification, section 9.1.3). The same head therefore gives different bits in a group of 8 and a group of 9, which departs from the invariant that results do not depend on the partition. One block size for both kinds does not fit the buffers with the GQA tile schedule, so the departure is for the customer to accept.
   * - MQA group size
     - An MQA group holds at most 80 query heads, because the FP32 running output (40 KB), Q and the lengths (10 KB) and two P slots for each of three head groups (12 KB) then fill the activation buffer. A model with more heads on one KV head must split them over two commands, which reads its KV cache twice and changes the bits as described for HEADS.
   * - Attention cycles from 8 to 9 heads
     - A GQA command of 8 heads at 32,768 tokens takes about 65,536 array cycles, and an MQA command of 9 heads about 329,728, as many as 32 heads, because every MQA block of 64 tokens and one head group takes 644 cycles in the 32x32 shape. The bound gives both.
   * - MQA PV tiles and the drain rule
     - An MQA PV tile has 64 steps, but the attention bounds (interface specification, section 12.4) charge 97 steps for an OS tile after an OS tile, the drain rule of the array before it had capture registers, so an MQA block of one head group takes 644 array cycles where its steps are 512. The array now takes an OS tile every R + D - 1 cycles (63 in the 32x32 shape), but the attention bounds and schedule were not revised, because ATTENTION is not built. Longer blocks would not fit the score buffers.
   * - Attention latency constants and buffer rates
     - ``Dsm`` (192 and 288 cycles) and the 96 cycles of the attention tail (interface specification, section 12.4) are estimates made without RTL or a cycle-level model. They matter only for one-block contexts and a short last block, and for the target they leave 328 cycles of margin. The bound also charges no stall for the round-robin attention clients of the accumulator buffer. In an MQA PV slice of 97 cycles they need on average 20 KB against 24.8 KB (Microarchitecture, section 7.6), but a slice in which the next block's pass reads at full rate needs more, and the interlocks then hold the array.
   * - KV cache write of an MQA model
     - VECTOR writes an MQA K or V entry only from ROTARY or REQUANT (Y_LAYOUT, section 9.1.7). A V entry therefore needs the V projection in FP32 and a REQUANT, one more command than a GQA entry, which a GEMM writes directly.
   * - ERR_PU_MASK after a collective watchdog expiry
     - Section 9 cancels every unfinished item and puts its sources and sinks into poison mode, but does not say whether a PU that then takes a poisoned flit reports link poison and joins ERR_PU_MASK. ``collective_watchdog`` therefore accepts any set of members in ERR_PU_MASK and fails a non-member in it. The design reported 0x0000 on both configurations.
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
   * - Row engine timing and throughput
     - The row engine's five builds pass: the sum tree +313 ps (each level releases the level before from a flop), the accumulators +895 ps and the softmax step +617 ps (groups and SCALE taken into flops ahead of their multipliers), the row engine's own logic +300 ps (item settings taken at unit accept, a two-entry output stage), and the whole row engine with its parts as models +300 ps, each with no path from an input port to an output port (``make synth-vec_row_tree``, ``-vec_row_acc``, ``-vec_row_soft``, ``-vec_row_top``, ``-vec_row``). The synthesis steps of those runs were given a limit of 7,200 s on a loaded host, and the longest took 57 min 42 s, within the limit of one hour that ``make synth`` sets. The added flops cost cycles: SOFTMAX of 16 rows of 16 takes 723 cycles against its bound of 732 (687 before), and the other row cases grew by up to 90 cycles, all within their bounds. In the first cycle of a stop or a clear the row engine can still issue one buffer read and pass one group to the lanes, which are drained and dropped, and ``read_done_o`` can pulse in that cycle. The row engine's ECC error reaches the item one cycle later than before. The accumulators hold one row in their staging file and the tree takes a row every eight cycles, so a unit of many short rows is slower than ``S x G`` cycles per row, and shapes between the tested ones were not swept. The row cases of ``make test-pu-layout`` were not run on these changes.
   * - RSQRT is reached by one operator
     - ``make test-vec-sfu`` checks RSQRT against the reference model at its own ports, and RMSNORM uses it in its scalar step (``make test-pu`` and ``make test-top``). LAYERNORM, its other user, is not built.
   * - The activation unit works beside the lanes, not through them
     - ``gn_pu_vec_act`` gives every lane its own two multipliers, fused multiply-add, adder and special-function unit for the activations, instead of running the intermediate steps through the epilogue lane's fused multiply-add as the issue cycles of section 12.2 of the interface specification assume. Because that unit cannot stall, it keeps the ``x``, ``x2``, mask and tag of up to 14 groups, their SIGMOIDW and the wide ``e`` of up to 8 in flops, with the GELU delay of ``x`` and the input and output stages about 37,100 bits for 16 lanes by count of the RTL (besides the pipeline registers of the arithmetic units), which a scheme that re-reads X from its slot would not need. The ``e`` queue holds exactly the exponentials that wait for their RECIP, because a group enters at most every second cycle and its RECIP follows 15 cycles later. The group depth of 14 sets the issue rate and was left as it is. ``make synth-vec_act`` times the unit with its 16 special-function units as models at +50 ps with 702,819 cells before placement.
   * - Chunked loads have no passing test on the design
     - The top-level tests of section 5.4 of the Test Plan for chunked loads (cover points CP53, CP54 and CP57) are written and fail on this release, where chunked GEMMs complete UNSUPPORTED. That shows that their checks can fail, but not that every expectation is right. In particular the chunked error cases place their faults by the layouts of sections 8.4 and 8.9 and expect the failing burst in a given chunk or weight segment, which no design has confirmed. The K-tile cases pass on this release (``is_k_tiles_m8``, ``is_k_tiles_shapes``, ``is_k_tiles_errors``, ``is_k_tiles_backpressure``, ``dataflow_rule_k_over_4d`` in ``make test-top``, and ``is_k_tiles_k4096`` and ``dataflow_rule_example`` of ``make regress``, run alone on ``GnCfgDual``).
   * - The random GEMMs draw no long GEMM
     - ``random_full_rate_a`` and the other constrained-random tests draw only shapes that this release runs, so IS with K > C, chunked activations and POLICY 0 over rows 4 to 7 are reached only by the directed cases of section 5.4 of the Test Plan. The spacing of IS steps, the weight-stall and result-stall counters of K-tiled and chunked items and the hold of a chunk load for its half are not observed at the top level.
   * - Weight stalls counted during K-tile step spacing
     - By reading, the PU's count of cycles stalled on weights (interface specification, section 5.2) also counts the cycles in which an IS item with K > C waits out its step spacing of ``S_K`` cycles while the weight FIFO is empty, which section 5.2 does not count as a weight stall. No test reads the counter during a K-tiled item, so no test fails on it.
   * - ROTARY and element-wise pass timing
     - The rotary datapath meets 2.6 ns with its 16 exact two-product units as models, +639.0 ps and no path from an input port to an output port (``make synth-vec_rot``), and one unit alone +653 ps with 13,067 cells (``make synth-dot2``). The settings of the pass engine and of the rotary datapath are copied into flops, each buffer request waits in a register until it is granted, and the lane input has a register after the operand stage. On a stop or a clear the element-wise pass, the rotary datapath and the activation unit can still hand the lanes the one group offered in that cycle, whose result the write pieces drop (Microarchitecture, section 6).
   * - Accumulating IS drain not synthesized
     - The collector adds the old lanes in 32 adders of 64 bits on the path from its block and old-lane registers to the accumulator buffer's write data, and keeps two blocks of old lanes (16 Kbit of flops at D = 32). ``make synth`` was not run on the changed PU, so neither the timing of that path nor the area is measured.
   * - Slow IS across K tiles in the taller shapes
     - IS with K > C runs its steps at one half (16x64) or one quarter (32x32) of the 8x128 rate, so the accumulator buffer keeps half its rate for the epilogue. The dataflow rule does not depend on M, so automatic IS with K from C + 1 to 4D at M above D/4 pays that cost. It is stated, not removed (interface specification, section 8.8).
   * - X read more than once in wide chunked items
     - A chunked item with more than four output tiles reads X once per group of four tiles (interface specification, section 8.7). Weights stay fetch-once.
   * - Chunk-boundary allowances are argued, not measured
     - ``Twait`` rests on a timing argument (interface specification, sections 8.9 and 12), and the round-robin wait of 9 + 2D cycles next to an accumulating OS drain is derived. Neither can be measured before the chunked RTL exists. The 4D minimum of a pass is met by every ``ktile_`` case of ``make test-pu``, which is all that measures it.
   * - The row, rotary and KV entry tests have not passed on a design
     - The VECTOR tests of row operators, ROTARY and Y_LAYOUT were run against the design of this release, where those operators complete UNSUPPORTED and a KV entry completes FAILED as illegal, and every one of them failed on its record, its Y bytes or its reads (Test Plan, section 5.5). That shows that their checks can fail, but not that every expectation is right, and an error in a test can still show when the vector core lands. The element-wise tests pass.
   * - Edge values that the definitions and the edge-case table give differently
     - The edge-case table of section 9.2.6 of the interface specification gives ``B[0]`` for LAYERNORM with one valid element and ``l_prev`` in the state of a fully masked SOFTMAX_BLOCK row. The definitions give ``fma(+0, P[0], B[0])`` and ``fma(l_prev, 1, +0)``, which are +0 where ``B[0]`` or ``l_prev`` is -0. The model follows the definitions. The tests use no -0 there, so they do not depend on the difference.
   * - Five surviving mutants and two waived ones
     - CI runs every row of the mutant table but the waived and proved ones, each by its named case in the schema copy (test plan, section 7.1), and prints the counts of the whole table. Five rows survive their tests and are listed below (M33, M52, M762, M802, M806). In CI each of them runs its named case only, and its whole target runs in ``make regress``. M11 and M808 are waived, because each fault only makes an event earlier (the stop event by up to four cycles, a row of the sum tree by one cycle), which the specification bounds from above only, so no test against the specification can fail them and no equivalence proof can pass. M21 and M23 are proved equivalent by ``make mutants-prove``, and M885, whose proof found a difference on the wide EXP output, is killed by ``test-vec-sfu``. Many kills rest on a concurrent assertion alone, not on an output check, for example those of M05, M17, M29, M70, M72, M201, M701, M875 and M914.
   * - Size of the row engine's file
     - ``gn_pu_vec_row.sv`` holds 816 lines, about 680 of them logic, above the 600 lines of the coding rules. The response streams now use ``gn_pu_vec_rsp``, the write pieces ``gn_pu_vec_out`` and the variance step its own module, but the issue counters, the join and the softmax instance still share one file.
   * - SOFTMAX_BLOCK state reads of units of fewer than four rows
     - Section 9.2.7 of the interface specification reads every state byte once per PU and also reads the states of a unit's rows in the beats they touch. For units of one or two rows (rows of more than 8,176 bytes, 2,044 FP32 elements) a state beat holds the states of several units and is read once per unit. The model (``vector_regions``) and ``vector_bound`` follow the per-unit rule, so a design that reads such a beat once fails the fetch-once check. The random tests do not reach such rows, and ``vector_units_softmax_block`` stops at units of four rows for this reason, so the point is open.
   * - The decoder layer has no attention
     - ``decoder_layer`` and its NumPy check requantize the rotated queries to FP8 in place of the attention output, and the K, V and rotated K tensors are written but not read. The per-step accuracy is within the target (worst 0.50 BF16 ulp, ``make test-py``). The layer output against a float64 layer without FP8 activations differs by 7.6 % relative RMS, which the FP8 quantization of the four GEMM inputs explains and which is reported, not checked.
   * - VECTOR tests on ``GnCfgFull``
     - Only ``vector_pu_masks`` and ``reduce_converter_extremes`` are in the 16-PU list, because the 16-PU testbench runs at about 30 cycles per second. Multi-PU VECTOR error, reset and abort cases run on two PUs only.
   * - ``vector_abort`` depends on timing
     - The GEMM's failing read is answered 900 cycles late so that the ADD on the other PU is writing when the error arrives, and the test checks that it was. A design much slower to start the ADD makes the check fail without a fault in the abort.
   * - Partitioned GEMM and MOE are checked on the model only
     - ``make test-model`` (``gn_partition_check``) runs every legal policy on masks of 3, 5, 7, 13 and 16 PUs and compares each Y with the single-PU result, and runs MOE against a direct evaluation with placement on homes and replicas. No RTL runs them. The direct MOE evaluation uses the model's own FP32 primitives, so it checks gating, dispatch, layout and the order of the sum, not the arithmetic, and the NumPy check does not cover either feature. The cycle bounds of sections 12.5 and 12.6 are computed and printed but nothing is measured against them.
   * - Partitioned GEMM bound is loose
     - The bound of the interface specification, section 12.5, charges the reduction after the steps instead of overlapping them, so it holds for any overlap but does not show whether the RTL overlaps. For the 8 x 16384 x 1024 IS-S example it is 9,600 cycles, of which 512 are the reduction and 108 the coupling term ``Tcpl``, which is argued but not proved.
   * - MOE expert widths
     - An expert item keeps the gathered tokens and the hidden activation in the activation buffer and all its scales in the accumulator buffer (interface specification, section 9.6.4). With ``M x (H + F)`` above 64 KB or ``8F + 4H`` above 32 KB the command completes UNSUPPORTED, which excludes experts of H = 4096 and F = 14336 at M = 8. Chunked loads and a spill of the hidden activation to the staging area would lift it.
   * - MOE combine cost
     - The combine sends the staging rows one segment after another along the chain ring (interface specification, section 9.6.5), and the bound of section 12.6 charges up to 60 cycles of hops per segment, so at M = 32 and k = 8 its 256 segments can add about 15,000 cycles beyond the row flits.
   * - Link model lacks the MOE merge role
     - The combine schedule merges own and forwarded segments on one output (Microarchitecture, section 8.10). The Murphi link model does not contain that role, and it must be extended before the RTL of the combine is written.
   * - Partitioned GEMMs never run side by side
     - A GEMM with IS-S, OS-ST or IS-ST is a collective that holds every PU and link until it ends (interface specification, section 8.13), so partitioned GEMMs on disjoint PU sets, and later commands on PUs outside PU_MASK, wait for it.
   * - MOE gating holds dispatch
     - No command after a MOE is dispatched before its gating item has finished (interface specification, section 9.6.2), so a long item queued ahead of it on GATE_PU stalls the dispatch to every PU.
   * - MOE queue behaviour is not modelled
     - The reference model computes the MOE bound from the per-PU sums of section 12.6 but does not simulate the four-deep queues or the dispatch order, so the claim that a full queue never delays another PU is checked by no run.
   * - The ring protocol model is cut down
     - To finish within five minutes it leaves out the engine reset, interrupts, the watchdog and NOP, and uses two-deep queues and a one-record completion ring. Its header lists every cut.
   * - The link model is cut down
     - It leaves out payload values, the 16-router ring, the two-PU shared channel and stream bit, mesh shapes, the read side that feeds a router, more than one queued forward-only item and more than one failure per collective, commit numbers modulo 8, and ``rst_ni``. It runs in about three minutes (1,567,327 states, ``make model-link``).
   * - The RREADY rule is not checked during collective reads
     - The DMA testbench excuses RREADY low on weight beats while a collective read runs. That a full FIFO half holds back only its own port is checked only through progress (``coll_own_half``: stream 0 completes while stream 1 is held).
   * - The collective pipeline allowance has no margin
     - The 8 x 8,192-byte split block delivers its last flit 16 cycles after ``Lr + max(F, Tr)``, exactly the allowance that ``coll_rate`` checks (``make test-dma``).
   * - The top-k unit is tested alone
     - ``gn_vec_topk`` is not connected to the lanes or the scalar step, so only its own ports are tested (``make test-vec-topk``). The random rows of that test hold zeros of one sign per row, and only ``signed_zero`` and ``signed_zero_spec`` mix the two signs. An ``s`` of -inf with a nonzero ``e`` and a NaN ``e`` beside a number ``s``, which section 9.2.3 of the interface specification does not produce, are not driven.
   * - Part-filled FIFO rows under AR stalls
     - A port that has nothing outstanding closes its part-filled row. With the AR channel stalled this can happen in mid-stream and costs FIFO rows and read cycles. The rate under such stalls is not measured, only the data and order.
   * - The collective read path has no formal proof
     - The tracker proof (``make formal-dma``) is unchanged. The packing into halves, the row counts and the flit walk are checked by simulation and assertions only.
   * - The specification's issue rate for collectives is out of date
     - Section 12.1 of the interface specification says that the DMA issues at most one burst per cycle over both ports. With ``split`` the two walkers issue one burst per port per cycle. More issue can only shorten a read, so the bound is unaffected, but the text needs a change.
   * - ROOT's FIFO headroom and outstanding writes are not observed
     - The 16-PU testbench sees only the ports of the PU tiles, so ``collective_short_rows`` and ``perf_reduce`` check the bounds but not the FIFO peak of 32 chunks or the number of writes outstanding at ROOT.
   * - The 16-PU collective and gather tests run in ``make regress`` only
     - CI runs the tests written for any PU count on ``GnCfgDual`` and only ``perf`` and ``perf_reduce`` on ``GnCfgFull`` (test plan, section 2.1), because a 16-PU cycle costs about eight times the CPU time of a two-PU cycle (``os_s_all_pus``, 1,578 cycles in both builds). Routes over the 4x4 mesh, subsets whose chain order differs from their index order and errors on PUs 3 and 12 are therefore checked only by ``make regress`` beyond what the two targets reach. ``reduce_every_root`` alone took about 420 s on 16 PUs in an earlier CI run.
   * - Collective errors are injected by address only
     - A fault hits the first burst that covers its address. The tests place it in the middle of a block, but cannot tie it to a cycle or to a member's progress through a received block.
   * - Gathering GEMM checks not written
     - ``gather_watchdog`` (one member's slice read held until the watchdog expires), ``gather_two_critical`` (two critical members, whose record follows the rule of section 10) and a counter check of weight stalls while a slot is partly written are not written. No ``make test-mem`` case runs port 3 of the activation buffer together with the feed, so the wait bound of 7 cycles for four round-robin ports is carried only by ``a_round_robin_wait`` in the top-level runs.
   * - The link model was not run for the gather
     - The Microarchitecture (section 8.8) argues why the Murphi model of the link protocol covers the GEMM all-gather, but no model of the gather item (slot 0 filled by the DMA, the GEMM part that outlives the streams, the per-slot poison index) was written or run.
   * - The gather decode is not timed
     - ``gn_cmd_fetch`` checks the UNSUPPORTED shapes of X_GATHER in its last decode stage, which chains a 6 by 8-bit and a 5 by 9-bit product and a 6 by 34-bit product into compares. ``make synth`` was not run on it, nor on ``gn_pu_gather`` and the changed sequencer. ``gn_pu.sv`` holds about 900 lines and was not split.
   * - The command decode has a path from an input to an output
     - ``make synth-cmd`` synthesizes ``gn_cmd_fetch`` alone and fails. Its only failing endpoints are seven paths from ``cmd_base_i`` to ``fetch_row_o`` (the slot address of a fetch, -331 ps against the split port budget), which the unit had before the policy and MOE checks were added. Every register endpoint meets 2.6 ns at the slow corner, ``gn_cmd_policy`` with 981 ps of slack and ``gn_cmd_moe`` with 161 ps, whose worst path is the product of the expert slot count and E_STRIDE in the second decode stage. The synthesis is not part of ``make synth``, and nothing was placed. The policy and MOE rules are checked by ``test-ctl``, and no top-level test of this branch runs them.
   * - The four-PU control test uses a 2x2 mesh
     - The specification gives the chain of ``GnCfgFull`` and of the two-PU configurations only. The distributor builds the chain by one rule for every mesh with one row of two PUs or an even number of rows, which gives both specified chains and 0-1-3-2 on 2x2, and the four-PU build of test-ctl relies on that. An elaboration check stops any other mesh shape.
   * - Collective control and command timing
     - The distributor registers ``work_ready_i`` and the routers' ended flags and commits a collective on the values of the cycle before, which relies on a PU's ready falling only after a push (Microarchitecture, section 8.5), an assumption that only the simulation assertion ``a_commit_ready`` checks. A collective can commit one cycle later than before. The event gathering picks the lowest PU in a tree, with the same ranking. CMD_BASE and CPL_BASE are taken one cycle before the fetch row or record address that uses them, and IRQ_STATUS.CPL_FULL is set in the cycle after retirement starts to wait.
   * - The start of a collective's watchdog depends on the PU active signal
     - The command processor marks a member as started when the PU's active signal is high while the PU's count of finished collective items is one below the item's commit number. An item that is active for a single cycle right after the previous collective item of that PU, before that item's event has passed the distributor's register, is not seen, and its member then counts as started only when its own event arrives. Found by reading, not provoked.
   * - SHIFT cycle counts are not checked
     - The stand-in router delivers the predecessor's blocks on its own schedule, so the SHIFT bound of the interface specification (section 12.1) cannot be applied at the PU.
   * - The collective unit's queues add a cycle each way
     - The DMA flits and the router's sink flits pass two-entry queues, which removed the paths through the unit that failed ``make synth-coll`` by up to 210 ps on 2,110 endpoints (the worst from ``abuf_req_ready_i`` to ``link_sink_ready_o``). The queues add one cycle each way, and the ROOT part of the reduce target block now takes 777 cycles against its bound of 834 (``make test-pu``).
   * - Clean bytes next to a poisoned flit can stay unwritten
     - A write piece that holds a byte of a poisoned flit is dropped whole, so a clean flit that shares the piece is not written either. The destination of a failed collective is unspecified, so the tests accept it.
   * - REDUCE rows above 8,191 columns are tested at two sizes only
     - ``gn_coll_rd_t.row_bytes`` now has 19 bits (8 x 65,535 bytes). ``coll_wide_rows`` (``make test-dma``) reads split rows of 8,192, 12,000 and 65,535 columns, and ``reduce_wide_rows`` (``make test-pu``) reduces two rows of 9,000 columns at ROOT. No top-level test uses COLS above 8,191, and neither test was run against the 16-bit field.
   * - ROOT's writer queues are sized by measurement
     - Each writer queue holds four pieces. ROOT's part of the reduce target block takes 775 cycles against its bound of 834 (``reduce_root_target_block``), and 821 against 882 with one direction 48 cycles ahead (``reduce_root_skewed_streams``, both ``make test-pu``). The depth of four is not derived for other output formats, strides or ROOT positions.
   * - Mutants of the collective critical flag and the write engine
     - Rows M200 to M204 are not marked for CI, because each PU row rebuilds the PU testbench. They were run with ``scripts/mutants.py run --ids``. M203 and M204 (``gn_dma_wr``) are killed by ``test-dma``, M200 by ``coll_critical_member``, M201 by the assertion ``a_thermal_taken_fails`` and M202 by ``coll_critical_exempt`` (all ``test-pu``).
   * - A burst that its first beat fills waits a cycle for its AW
     - The write engine queues one AW per cycle. When a beat that fills its burst at once (the last beat of a 256-byte range) follows a burst that it cannot extend, the older burst's AW goes in that cycle and the new one's in the next, so that burst's W beats wait one cycle. ``write_sparse_pieces`` (``make test-dma``) measures one W beat per cycle for such beats, but the latency of single bursts was not measured.
   * - Verilator lints the 16-PU top hierarchically
     - A flat ``--lint-only`` of ``gn_top`` passed 11 GB after 259 s and was stopped. ``make lint`` therefore runs ``-Wall`` as a hierarchical verilation with ``gn_pu_tile`` as the block and compiles no C++ (96 s, 2.8 GB). Every module is checked, the tile once with ``GnCfgFull``. ``--lint-only`` together with ``--hierarchical`` does not help, because Verilator 5.052 then reads the top flat. Such a run reached 11.3 GB and was ended by signal 9 after 1,090 s.
   * - ``make elab`` reads the PU tile once per top
     - The elaboration script reads each top with ``gn_pu_tile`` as a black box, then elaborates the tile once with the parameters that all its instances share. ``elab-gn_top`` takes about 456 s and 3.6 GB, most of it in the ``check`` pass.
   * - The hierarchical testbench builds rely on two Verilator 5.052 workarounds
     - Both ``gn_top`` testbenches are verilated with ``gn_pu_tile`` as a hierarchical block. The final run ignores a parameterized block's library unless a hierarchical parameter file is given, so the build passes an empty one. Verilation and compilation run as two steps, because a parallel ``--build`` verilates the block twice at once.
   * - The HBM port types of ``gn_top`` are fixed to the package structs
     - ``gn_pu_tile`` has no type parameters, because Verilator 5.052 stops with an internal error on a block that has one. ``gn_top`` keeps its type parameters and stops elaboration if they differ from the package structs.
   * - Signals inside the PUs are not visible in the ``gn_top`` testbenches
     - The tile is a hierarchical block in both configurations, so the testbench sees only its ports. The coverage build of ``GnCfgDual`` (``make coverage``) is still flat.
   * - Units of the PU without a build of their own
     - The sequencer's item control, the weight FIFO and the gather unit have no build of their own and are timed only inside the tile (``make synth-tile``), which takes the PU's other large units as models of their own builds. The special-function units and the top-k unit are not instantiated by the PU of this release, so they are timed alone (``make synth-sfu``, ``make synth-rsqrt``, ``make synth-topk``), and of these three builds only ``make synth-sfu`` was run again with the port-path check (no such path).
   * - Timing is before placement
     - No wire load and no buffering, except that the reset net of the synchronizer and of each block's reset stage is replaced by the budget of a buffer tree without wires (Microarchitecture, section 3). Every port has half the cycle as input and output delay, so a path from an input to an output gets no time. The PE and lane models use scalar setup and delay values.
   * - The reset of the PU tiles is not timed
     - ``make synth-tile`` was not run with the reset stage, so the tile's reset tree budget (five levels, chosen without a count of the tile's clears), the recovery and removal of the tile's clears and the paths from the stage through the DMA's reset gates (RREADY of both read ports and BREADY) to the tile's ports have no slack figures. ``make synth-top_reset`` keeps the tiles as black boxes, so the paths from the synchronizer to the stages of the tiles are not timed either, and only the tile's input budget of half the cycle stands for them. The reset gates of the DMA are paths from the unit's ``rst_ni`` to its outputs, which the search through the ports of the units leaves out, because that pin carries the tile's staged reset.
   * - ``make regress`` did not run whole on the RTL of this release
     - ``make regress`` ran whole on b47884e, the landed head before this release's changes, with no failure outside the list, and was not run on the RTL of this release (test plan, section 2.2). On that RTL the CI run (lint, elaboration, the CI set and every mutant row) passed, and the regress-only cases of ``test-pu`` and of the ``GnCfgFull`` list, ``test-pu-layout`` as a whole, ``perf_dual`` and the whole targets of the five listed mutant survivors did not run.
   * - Builds not run again after the wide-result rounding change
     - The units that now carry or use the side of a wide result were synthesized again where time allowed: ``make synth-fmul``, ``-fma``, ``-wmul``, ``-dot2``, ``-lane``, ``-vec_act``, ``-vec_rot`` and ``-vec_row_soft`` (README, section 3), and ``make pnr-gn_vec_dot2`` and ``make pnr-gn_vec_wmul``. ``make synth-vec_row_acc``, ``-vec_row``, ``-vec_row_top``, ``-pu_vec`` and ``-tile``, the attention builds ``synth-attn_comb``, ``-attn_out``, ``-attn_p`` and ``-attn_state``, the layout of ``gn_vec_lane`` and the netlist reset check of the lane were not run on the changed RTL, so their README figures are of the RTL before it. Those units gained only the side and wide-flag wires beside the exponent offset and tie-offs of the new ports, except the element-wise pass, whose ADD side adds a sign test on a dropped term.
   * - The CI run has little margin
     - CI now runs every row of the mutant table. On 8 cores ``.ci/run`` passed in 1,251 s and 8,695 CPU seconds on commit 9ac73ea (8,025 on e3673c3), within the 30 minutes and, by 3 %, within the 9,000 CPU seconds. On two cores (``taskset -c 0,1``, commit a27e1dc) it took 5,832 s, 97.2 minutes, and 7,579 CPU seconds, but its ``GnCfgFull`` build was stopped by the out-of-memory killer while a second measurement ran beside it, so the two targets measured on ``GnCfgFull`` did not run. With them the run is put at about 101 minutes, just above the 100 minutes aimed at and within the two hours of CI. About a third of the two-core time is not CPU time of the run, because the mutant runner's builds and rows wait on one another while a core is free. The six rows in package functions each rebuild the PU testbench in a copy of their own (about 1,250 CPU seconds together), which a selection read from a package variable would avoid. On this release's RTL a local run from a fresh clone took 1,636 s and 11,227 CPU seconds, above the 9,000, on a host whose other builds had been stopped but whose core count and load differ from the CI machine's, so the CPU budget is not shown to hold.
   * - The backpressure mode covers the HBM ports only
     - Host and MSI stalls are a mode of their own (test plan, section 5.7), never combined with the HBM backpressure mode, and the HBM write model never takes W before its AW.
   * - Units past the split size
     - ``gn_pu.sv`` (1,107 lines), ``gn_pu_coll.sv`` (897), ``gn_pu_vec.sv`` (869), ``gn_seq_feed.sv`` (782), ``gn_pu_vec_row.sv`` (779), ``gn_cmd_fetch.sv`` (689) and ``gn_pu_vec_rot.sv`` (637) are past the split size of about 600 lines of logic, counted with comments and blank lines. Moving the work queue and item dispatch out of ``gn_pu`` was not done. ``gn_pu_vec_row`` repeats about 80 lines of the pass engine's read-response and join logic and its widening functions, and ``gn_pu_vec_rot`` about 14 lines of the pass engine's request logic (``duplicates``). A read-stream module shared by the three engines would remove them.
   * - No uncorrectable ECC error is injected into a VECTOR item
     - A double-bit error in a VECTOR source read fails the item with code 0x05 by the same path as a GEMM read, but the PU testbench has no way to corrupt a buffer word, so the path is not run.
   * - The critical flag on a VECTOR item closes no read port in the PU test
     - ``vector_thermal_critical`` checks that the flag fails a running VECTOR item with code 0x08 and that the next item runs clean. The PU testbench keeps the read ports open, so the gating of section 14.3 of the interface specification is not seen there.
   * - VECTOR cycle bounds are checked at two read latencies
     - The element-wise VECTOR cases check the bound of section 12.2 with the HBM model at 150 cycles of read latency, and ``vector_add_latency_200`` at 200. The other latencies up to 200 that tests may use are not run.
   * - Random shapes are capped
     - K at most 640 and Ns at most 144 (more in ``random_short_k``), to keep ``make test-top`` within minutes.
   * - Result write stalls are injected in the PU test
     - Arbitration never stalls the result collector today, so ``gn_pu_tb.sv`` hides the buffer's grant to provoke a stop during a stalled write.
   * - Requests withdrawn on a stop are checked by reading only
     - When its item stops, the GEMM epilogue withdraws a write piece that waits, and the epilogue withdraws a vector-core input that waits, as do the other senders of the table in section 6 of the architecture document. The VECTOR passes and the row engine can still hand the lanes the group of the first cycle of a stop or clear, whose results the write pieces drop (that section). The write engine and the vector core register nothing from a request they have not taken, so they accept it. That each receiver of the table is stopped or cleared by the same event and keeps nothing of an untaken request was established by reading the RTL. No assertion at those receivers states it, and no test forces a withdrawal at each of them.
   * - The error record waits for the failed command's items
     - STATUS.ERR_HALT is set at the failure, and the error record and IRQ_STATUS.ERROR follow when every item of the command has finished, for a collective when it retires (interface specification, section 10). This holds for a watchdog failure too, so a stopped item that drains slowly delays them. A new failure after CLEAR_ERROR, or an engine reset, pushes a waiting record early with the fields merged so far, which can then differ from the completion record.
   * - A hung item whose transaction is never answered
     - The watchdog cancels a hung item, but the item still drains, so an AR or write burst that is never accepted, or a read that is never answered, keeps its command from retiring and its PU from going idle. Neither the watchdog nor an engine reset then recovers the block, only ``rst_ni`` (interface specification, section 10). ``watchdog_after_error`` releases its held ports 3,000 cycles after the expiry.
   * - ERR_PU_MASK of a gathering GEMM leaves out poisoned members
     - A member whose GEMM part failed only on a slice that another member's error poisoned is not listed when some member has an error of its own (interface specification, section 8.14), so the record does not show which members computed on good data. Every Y block of a failed command is unspecified in any case. The rule is built in the command processor, and the reference model lists the PUs with errors of their own.
   * - OS drains have priority in the accumulator buffer
     - Port 0 carries the input-stationary drain, which cannot stall, and the output-stationary drain, so both have priority, although the architecture puts drains below streams that cannot stall. A round-robin client waits up to 41 cycles behind a 32-row drain.
   * - Tres assumes both pseudo-channels
     - Reserved rows whose stride is a multiple of 512 bytes all fall on one read port and load at no more than 64 bytes per cycle. A port holds at most 63 reserved bursts, so single-beat bursts sustain about 63 beats per ``Lr`` cycles on one port.
   * - Read-port pacing was chosen against the testbench HBM model
     - The DMA issues at most two beats of data per cycle on each port, a value measured with the testbench model only.
   * - The weight FIFO does not write back corrected words
     - Each word is read once per fill, so a stored error is counted once. A replay of the FIFO (MQA groups beyond 32 heads, not built) would count it once per pass.
   * - A priority read counts a stored error at every read
     - A read of a priority port counts the corrected lanes it finds and queues no scrub, which bounds the scrub queue at three entries per bank (Microarchitecture, section 7.2). The stored error stays until the accumulation writes the word back, and a second priority read of the word before that write counts it again. The priority ports of this release only write, so ECC_CORRECTED is not affected yet.
   * - The capture registers rely on every OS tile capturing into every PE
     - Each drain starts from the capture registers, so no value of an earlier drain can leave the array. A PE left out of a capture would still drain an earlier tile's sum. Every shape of this release captures into every PE, and an assertion in ``gn_pe`` (a load only after a capture) checks it in every test that runs the array.
   * - The router's credit round trip leaves one spare buffer entry
     - The stage register adds a cycle to the round trip (seven cycles against a depth of eight), so a receiver stage held for two cycles in a row slows a full-rate stream. test-link measured full rate only with local operands always ready.
   * - test-link passes on SHIFT poison flit by flit
     - The test's member model passes each received flit on with its own poison bit. The rule that a member poisons every later flit of a block after the first poisoned one belongs to the PU's collective unit and is not tested.
   * - Most cover points are not counted
     - ``make coverage`` counts CP09, CP25, CP43 and CP45 through cover properties, and CP06, CP07, CP11, CP17 and CP18 only in part (test plan, section 8.4). Checks in their own tests confirm CP06, CP08, CP09, CP14, CP18, CP19 and CP21. CP01 to CP05, CP10, CP12, CP20, CP22, CP29 to CP34, CP36 to CP40, CP44 and CP46 are assigned to top-level tests, but nothing counts their condition. CP13, CP15, CP16, CP23, CP24 and CP26 belong to unit tests, whose benches are not built with coverage, CP27, CP28 and CP35 are measured by other targets, and CP41, CP42 and CP47 to CP57 rest on the reference model, on tests not yet written or on the failing ``vector_edge_inputs``. The host DECERR of CP25 was not hit.
   * - Coverage figures leave part of the RTL out
     - ``make coverage`` measures only the ``GnCfgDual`` top level. The six special-function and top-k files that ``gn_top`` does not instantiate, the package functions (which Verilator gives no points) and the code that only ``GnCfgFull`` elaborates are not measured. No unreachable ``default`` arm has been excluded, and the figures count Verilator's points, one per block of statements or arm, not source lines.
   * - Thermal tests compare cycles from two edges
     - The harness and the block count cycles from different clock edges. Exact thermal counts are compared as lengths of intervals, whose offsets cancel, and the read allowance and the critical stop are checked with a margin of four and two cycles at the ends of each interval.
   * - Busy and stall counters are checked by relations and two directed cases
     - The model cannot predict stall cycles. ``perf_stall_weight`` and ``perf_stall_result`` check that a held read port raises the weight stalls and a held write port the result stalls, each by a share of the hold against a clean run, and not the other count, but no exact count. ``thermal_counters`` checks that steps and stalls never exceed busy cycles, that busy cycles cover every step and one read latency per item, and that they stay within the in-flight cycles. A count that is off by a share of the hold, or wrong outside the two directed cases, passes.
   * - The throttled bound is not tight
     - Section 12.3 scales the whole of ``Tres`` and ``Tsteps``, including the epilogue and buffer terms that the gate does not slow. A design that throttles less than specified can still meet it, so the tests check the read allowance of each port directly, and a lower limit on the time of a command run at duty 4 throughout.
   * - Stall counters follow signals of the sequencer, not the text word for word
     - A weight stall is counted in an open busy cycle in which the array feed is active, its next weight rows are missing from the FIFO and an activation block (or the IS stationary load) is present. A result stall is counted when a step is offered and the array refuses it in an open cycle, which includes the array's wavefront hold between shapes. These are the nearest signals to the definitions of section 5.2 of the interface specification, and no test has a lower bound on either count.
   * - Register write timings are checked in the unit only, apart from a coarse duty check
     - ``test-therm`` checks the flags ``a + 3`` cycles after thresholds reach ``gn_thermal`` and the gate ``a + 2`` cycles after the duty does, against its own cycle model. The register stage in ``gn_regs`` that makes these ``a + 4`` and ``a + 3`` after the APB access phase is not checked by any top-level test, whose thermal model places every write in the cycle after the test's last APB write and checks the state twenty cycles later. ``thermal_duty_write_timing`` shows only that a duty write acts on the reads within about a window.
   * - Visibility latencies of section 14.1 are not measured
     - The tests read the state registers, THERM_CODE, IRQ_STATUS.THERMAL and the counters well away from a change. The stated latencies (setup phase ``t + 4`` and ``t + 5``) follow from the register stages described in the microarchitecture, section 9.1, and are not checked cycle by cycle.
   * - The throttled REDUCE test needs the collectives
     - ``thermal_reduce_throttled`` checks its sums and bound itself, but the end-of-test memory and read checks of the scoreboard rely on the model's REDUCE, which belongs to the collective work.
   * - Thermal mutants outside CI
     - Rows M70 to M75 need ``test-top`` and are not run in CI, because each rebuilds the ``GnCfgDual`` testbench. Every one of them was killed in a run of its own (test plan, section 7), the last two being M71 (allowance held at 4 only while throttled) in ``thermal_throttle_mid_gemm`` and M73 (the same-cycle rule of a cancel and the critical flag turned around) in ``thermal_critical_idle``. ``thermal_cancel_order`` of ``test-pu`` checks the same-cycle rule itself at the PU's ports, and no top-level test places a cancel in the cycle of the flag.
   * - Review findings without a covering test
     - The rows marked "test not yet written" in the design review record belong to features that are not built. In the vector review, finding 8 is covered only by the synthesis of one special-function unit and the RSQRT unit before placement, not of the vector core, and the top-level parts of findings 2, 7 and 12 (the attention target, MOE with a masked expert and the HBM byte counters) wait for the ATTENTION, MOE and VECTOR RTL.
   * - Bit exactness of the vector model is checked independently only in part
     - ``make test-vec-accuracy`` compares the model with float64 to within the accuracy target, so a departure from the bit-level definitions that stays within the target would pass. Exact checks cover the SOFTMAX_BLOCK state pair, the TOPK indices, the FP8 and INT8 codes against the FP32 values ``q`` that the model encodes, and the NaN state encodings. The check's own NumPy reading of sections 9.2.2, 9.2.4 and 9.2.5 is compared with the model to the bit for EXP, RECIP and RSQRT on about 660,000 inputs each, and for SILU, GELU, ROTARY, DEQUANT and MUL with every ACT on every element of their cases (``make test-vec-accuracy``). The special-function unit RTL agrees with the model's EXP, RECIP and RSQRT (``make test-vec-sfu``), and the exact two-product unit of ROTARY agrees to the bit with a 640-bit fixed-point sum of the testbench's own (``make test-vec-dot2``). No second bit-exact implementation of the row operators, REQUANT and ADD exists, so the wide results of SOFTMAX, SOFTMAX_BLOCK, RMSNORM and LAYERNORM are checked against float64 only.
   * - Vector legality is checked on a sample
     - The check offers the model 21 illegal VECTOR bodies, one per rule or less, and two legal boundaries. Not every rule of section 6.5 has a case.
   * - Attention review tests
     - The top-level tests that rows of the attention review name (``attention_interlocks``, ``attention_head_groups``, ``perf_attention``, ``attention_mqa_contexts``, ``attention_throttled``, ``attention_after_kv_write``, ``attention_q_one_port``) are written and fail while ATTENTION completes UNSUPPORTED (section 4). The attention counter checks and the write engine test of KV entries are not written. Finding 2 (accuracy) and finding 4 (result depends on HEADS) are not fixed and are listed above.
   * - Attention interlocks seen only from the ports
     - ``attention_interlocks`` (Test Plan, section 5.3) varies the read latency of each port and holds ARs at random, and checks the result bit for bit. The round-robin grants of the two buffers, ECC errors in score rows and the assertions that no P word is read and no slot written before its release need the PU's internal signals, which the top-level testbench does not reach, so they are not checked. ``attention_throttled`` places the critical flag in a QK and a PV tile by the cycle model's schedule and in the output pass at the first Y write burst, so it cannot show that the flag met the tile or pass it names, and it expects code 0x08 in each case.
   * - ATTENTION in the model's command engine
     - The model's command engine completes ATTENTION UNSUPPORTED and has no feature flag for it. The top-level scoreboard therefore runs ATTENTION through the model's attention functions when a test sets its ``attention_built`` flag, and applies the error, abort, critical-temperature and semaphore rules of sections 9.1.6 and 10 itself. The early-failure ordering of section 10 (a later command failing before an earlier one) is not applied to ATTENTION there.
   * - Thermal review findings without a covering test
     - The rows of the thermal and counter review that name a test as not written have none: ``thermal_visibility_latency``, ``perf_interleaved_reads`` and ``thermal_allowance_exact``. ``thermal_duty_write_timing`` checks the duty write only to within a window. The cancel rule of a critical PU is exercised with the flag taking effect some cycles after the cancel (``thermal_critical_engine_reset``) and before it (``thermal_critical_during_abort``, where PU 1 reports code 0x08 after the abort, which the ERR_PU_MASK bit seen before the command processor dropped such reports showed), not in the same cycle. Rows of the earlier reviews marked "test not yet written" belong to features that are not built.
   * - The watchdog has no retire bound
     - The specification bounds the retire of a command failed by a critical temperature (section 12.3) but gives no bound for one failed by the watchdog. ``collective_watchdog`` checks that the record does not come before the expiry and that none comes while the held member's AR waits, and otherwise only the drain budget of the test applies. ``watchdog_after_error`` checks that the record follows the end of its hold within ``2 Lr + 600`` cycles, a test limit and not a specified bound.
   * - Write backpressure has no bound
     - Section 12.1 assumes full-rate HBM ports. ``allgather_full_buffers`` checks exact results, that the held write port had a valid waiting and that the all-gather did not end before the hold, but no cycle count under backpressure, and whether the link buffers actually filled cannot be seen at the ports.
   * - The end of a collective is estimated at the ports
     - ``engine_reset_at_collective_end`` places its resets around ROOT's last W beat of a timed clean run, which follows the last flit by a few cycles, and relies on the HBM model answering in issue order for the runs to repeat. ``collective_ended_timing`` commits each collective as the previous one ends, but the commit number and the ended counts are seen only through results and record order, so a second collective whose flits entered early without changing any result would pass.
   * - Port holds are single-port only
     - The harness holds ARREADY of one read port until a cycle, and AWREADY and WREADY of one write port until a cycle and then on a share of the cycles. R data and B responses are not held per port. The host and MSI ports have only the stall mode of the Test Plan (section 5.7), which applies to every transfer.
   * - HBM timing profile 2 is run on a subset
     - The profile 2 tests (Test Plan, section 5.7) run on ``GnCfgDual`` only, never together with the backpressure mode or the host stall mode, with error responses and resets in three tests only, and the refresh gaps never hold WREADY. The REDUCE and SHIFT tests issued no read burst behind an unstarted burst of another ID, so no collective read was overtaken. The specification gives no cycle bound for the profile, so its cycles and rates are reported and not checked.
   * - The host stall mode starts after the ring setup
     - The register writes and the 64 completion-ring writes of the bench's setup run before the mode is switched on. APB transfers, where the testbench is the manager, are never spaced or delayed. IRQ_COAL_TIMER has no test, because the reference model has no coalescing timer, and ``irq_coalescing`` checks only IRQ_COAL_COUNT and the IRQ bit.
   * - ``allgather_poison_mid_block`` sees poison only through the reports
     - The destination of a failed collective is not specified, so the test cannot check that the flits after the first poisoned one were poisoned, only which PUs reported link poison. The failing read is answered 200 cycles late so that the member has taken received flits by then, but the member's progress is not observed.
   * - Short-K bounds with a residual are loose
     - The cycle model (interface specification, section 12) charges every residual read of a short-K tile a cycle of its own, the case in which each meets the lane read of its cycle in a bank. Only some of them do, so ``random_short_k`` (test-top) takes 1,364 cycles against 1,872 for its first GEMM (M = 8, K = 51, N = 867, BF16 residual, ``GnCfgDual``). No tighter rule was derived for the bank pattern of the residual rows. The chunked OS terms of section 12 were not revised for the result writes, because the RTL does not build chunked loads.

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
   * - The projection with an FP32 residual
     - The target of the interface specification (section 13) is measured with BF16 output and no residual, at 8,704 cycles (``make test-top-full``). The cycle model gives 8,996 cycles for the same projection with an FP32 residual and 9,028 with FP32 output and an FP32 residual, so the bound of the second is above the 9,000-cycle target. Neither variant was run.
   * - ``make synth-fma``
     - Missed target. The FMA alone misses 2.6 ns by -66.5 ps on 8 endpoints, ``b_i`` into the product register of its first stage (28 levels) under the half-cycle budget of its input ports, with 8,640 cells. That stage did not change when the rounding stage began to report its side, and the same stage gave +92.0 ps before, so the loss comes from a different mapping of the unchanged multiplier. Inside the lane, where its inputs come from flops, ``make synth-lane`` passes at +21.6 ps. One run was made, and no second attempt.
   * - ``vector_softmax_edges_seed164`` (test-pu-known), ``vector_softmax_reset`` (test-pu-layout)
     - ``vector_softmax_edges`` run with the stimulus of position 163 of the PU case list instead of its own (162), which it took while a new case stood ahead of it. Row 2 of the edge fill has every logit -inf, so it is fully masked, and the item has FP8 E4M3 output with a negative OUT_SCALE. The design writes 0x00 in every element of that row, as section 9.2.5 of the interface specification defines a fully masked row (+0 in OUT_FMT whatever OUT_SCALE). The reference model multiplies the +0 by OUT_SCALE and gives -0, code 0x80, so the model is at fault. The case is kept as a case of its own, and ``vector_softmax_edges`` keeps its own stimulus and passes. The regression run of this release found the same fault in ``vector_softmax_reset`` on the 8x8 layout configuration of the PU testbench, where its item 5 gives +0 in row 2 of the ``after3`` variant where the model gives 0x80, on the RTL before this release's changes (test plan, section 2.2). It passes at D = 32.
   * - ``vector_rotary_d24_6``, ``vector_rotary_d16_8``, ``vector_rotary_entries`` (test-pu-known, test-pu-layout)
     - A short ROTARY item takes longer than its bound, 451 cycles against 442 for three heads of 24 elements, 463 against 453 for eight heads of 16, and 3,039 against 2,926 for six one-row K and V cache entries. The table row address depends on the row's position, which is read from HBM with the other preloads, so the first unit waits for two read latencies, while the bound of the interface specification (section 12.2) charges one (``Lr + Tpre + Tld(0)``). At the testbench's read latency of 150 cycles, the 64 cycles of fetch and the 64 of completion that the PU testbench does not spend hide most of the second one, and longer items meet their bounds (857 cycles against 1,543 for 32 heads of 128). A column entry also takes 128 cycles at the output stage, one piece per byte, where the bound allows 80 (Microarchitecture, section 7.5.2). The bound was not changed. It would need a second ``Lr`` for ROTARY, or the positions would have to reach the PU with the command.
   * - ``vector_rotary_d6_7``, ``vector_rotary_d2_9`` (test-pu-known, test-pu-layout)
     - Heads below 32 elements issue slower than the four cycles per 16 elements of the cycle model, 3,761 cycles against 1,943 for two rows of 400 heads of 6 and 592 against 443 for 40 heads of 2. A block holds the pairs of one head only, and each block takes at least two read cycles and two lane cycles (Microarchitecture, section 7.5.1). Blocks that hold several small heads were not built.
   * - ``vector_softmax_block``, ``vector_layernorm``, ``vector_topk``, ``vector_edge_inputs``, ``vector_backpressure_layernorm_topk_block``, ``vector_slverr_read_layernorm``, ``vector_slverr_write_layernorm``, ``vector_illegal``, ``vector_units_softmax``, ``vector_units_layernorm``, ``vector_units_softmax_block``, ``vector_units_topk``, ``vector_softmax_block_chain``, ``vector_topk_ranks``, ``vector_layernorm_mean``, ``vector_edge_masked_row``, ``vector_edge_all_minus_inf``, ``vector_edge_masked_expert``, ``vector_edge_one_valid``, ``vector_edge_large_logits``, ``vector_edge_scaled_overflow``, ``vector_edge_logit_inf``, ``vector_edge_nan_rows``, ``vector_edge_norm_inf``, ``vector_edge_squares_above``, ``vector_rows_backpressure``, ``vector_state_slverr_write`` (test-top)
     - Each test runs at least one operator that is not built (SOFTMAX_BLOCK, LAYERNORM or TOPK, section 1), so the record, the Y bytes and the reads differ. In the ``GnCfgDual`` run at seed 11 before SOFTMAX was built (``make test-top``), every record that differed from the model was the UNSUPPORTED record of such an operator. Since SOFTMAX runs on the row engine, ``vector_softmax``, ``vector_ordering``, ``vector_reduction_order`` and ``vector_engine_reset`` pass and left the list. In ``vector_edge_large_logits``, ``vector_edge_all_minus_inf``, ``vector_edge_logit_inf``, ``vector_edge_one_valid`` and ``vector_edge_scaled_overflow`` the SOFTMAX record matches the model and the first differing record is the UNSUPPORTED record of the TOPK or SOFTMAX_BLOCK command that follows it. ``vector_units_softmax`` runs in ``make regress`` only and was not run on this release. The RMSNORM, ROTARY and element-wise commands inside these tests cannot be checked apart from them, because the testbench prints only the first differing bytes. The checks of the model's results against the stated values of the interface specification and against float64, which these tests also make, pass.
   * - ``vector_rotary``, ``vector_units_rotary``, ``vector_rotary_cancel``, ``vector_kv_entry_column``, ``vector_kv_entry_pieces``, ``vector_wide_overflow_ties`` (test-top)
     - Every record, every Y byte and every read beat matches the model, but the commands miss their bounds of section 12.2. On ``GnCfgDual`` at seed 11 ``vector_rotary`` took 462 cycles against 429, a column entry 580 against 521, a pieces entry 468 against 459 and ROTARY with HEAD_DIM 6 1,804 against 1,023 (7,758 against 3,007 over three units). In ``vector_wide_overflow_ties`` every Y byte matches, and its three ROTARY commands of one row with HEAD_DIM 64 take 460 to 462 cycles against 439. The causes are those of ``vector_rotary_d24_6`` and ``vector_rotary_d6_7`` above: the table row waits for a second read latency after the position, heads below 32 elements issue one head per block, and a column entry leaves the output stage one byte per piece.
   * - ``vector_kv_column_short_heads`` (test-top)
     - Every record, every entry byte and every other panel byte matches the model, but each entry misses its bound of section 12.2. On ``GnCfgDual`` at seed 11 an entry took 580 cycles against 520 for HEAD_DIM 16, 8 and 4 and 706 against 520 for HEAD_DIM 2, for the causes of ``vector_kv_entry_column`` and ``vector_rotary_d2_9`` above.
   * - ``chunked_os_s_dual``, ``chunked_os_short``, ``chunked_groups_short``, ``chunked_is_short``, ``chunked_errors``, ``chunked_backpressure`` (test-top), and in ``make regress`` ``chunked_os_m8_k16384``, ``chunked_os_m32_k4096``, ``chunked_os_m5``, ``chunked_groups``, ``is_long_k``, ``exactness_limit``, ``chunked_latency_200`` (test-top)
     - Each case runs a GEMM whose activations exceed the 64 KB activation buffer (``M x roundup(K, 64) > 65536``), with the model's ``chunked_loads`` flag on (test plan, section 5.4). Chunked activation loads are not built, so every such GEMM completes UNSUPPORTED where the model expects its result. ``is_long_k`` and ``exactness_limit`` also hold IS GEMMs across K tiles, which pass in ``is_k_tiles_k4096``, but their cases at K = 16,384 with M of 8 and more need chunks. The cases stay listed until chunked loads are built.
   * - ``attention_gqa_contexts``, ``attention_mqa_contexts``, ``attention_masked_rows``, ``attention_extremes``, ``attention_slverr_mid``, ``attention_abort_replay``, ``attention_interlocks``, ``attention_head_groups``, ``attention_q_one_port``, ``attention_throttled``, ``attention_engine_reset_mid``, ``attention_then_gemm``, ``attention_after_kv_write``, ``attention_backpressure``, ``perf_attention`` (test-top), and in ``make regress`` ``attention_gqa_context_max``, ``attention_mqa_context_max``, ``attention_mqa_context_max_wide`` (test-top)
     - ATTENTION is not built (section 1), so every ATTENTION completes UNSUPPORTED where the model expects its result, and each test fails on that record, its Y bytes and its reads. The error, abort and reset cases also wait for a faulty burst or a stream position that never comes. ``attention_after_kv_write`` also writes MQA cache entries with Y_LAYOUT 1 and 2, which miss their bounds on this release (``vector_kv_entry_column`` below). The 9,400-cycle target (``perf_attention``) is not measured.
   * - ``abort_then_late_expiry`` (test-ctl)
     - Command A is a GEMM on PUs 0 to 2 with WATCHDOG at 300. Its item on PU 0 fails with a read error after a latency swept from 280 to 304 cycles, its item on PU 1 hangs and its item on PU 2 waits at the port, and the test expects A's abort (from A + 1) and the late expiry of the failed A (from A) in consecutive cycles at some point of the sweep. Every record, error record, withdrawal and PU event matches the model, but no point gives that pair. The abort comes three cycles after the report and the expiry 302 cycles after the push, except at latency 298, where the abort falls 301 cycles after the push and the expiry slips to 303, so the gap goes from 2 to 2 and then to 0, where the two merge into one cancel from A. The slip is within the watchdog tolerance, so it is not shown to be a fault, but the consecutive pair is not covered. The pair in which a younger command's abort and the older command's expiry meet was not reached at all, because a command fetched after CTRL.CLEAR_ERROR waits at dispatch for the expiry and an illegal command sends no cancel (architecture, section 6).
   * - Mutant M11 (waived)
     - Skipping the four-cycle settle wait of the PU's stop sequence (``gn_seq_ctl``) survives ``test-pu``, including ``cancel_sweep`` with 128 cancel points. By reading, every unit that the stop sequence polls reports busy from the first drain cycle, so the wait only delays the cancelled event by four cycles, which the specification leaves free. The epilogue's queue of read offsets and the feed's load tags are never cleared, so both stay busy until every buffer read of the stopped item has returned, and the weight FIFO data and the collector's lane reads that arrive after the stop are dropped. The fault is therefore not equivalent (the event and the next item come up to four cycles earlier), and an equivalence proof would fail on that cycle. A test could kill it only by checking the design's own event cycle instead of a bound of the specification, no proof was run, so the row is waived, one of the two waivers that the table allows. On this release the PU testbench was built once with the fault in a copy of the repository, and ``cancel_sweep``, ``cancel_sweep_short_latency`` (348 cancels at read latencies of 1, 2 and 4 cycles, where the stopped item's last reads and write responses return inside the first cycles of the stop), ``cancel_mid_operator``, ``slverr_mid_operator``, ``stop_during_stalled_result_write_os`` and ``_is`` and ``thermal_cancel_order`` all passed on it. The whole of ``test-pu`` was not run with the fault.
   * - Mutant M33 (test-array, whole target in make regress)
     - Setting the reset value of ``mul_valid_q`` in ``gn_pe`` to 1 survives ``test-array``, including ``reset_mid_tile``, which resets the array at random points of IS and OS tiles and checks the tiles that follow against the tile model. The flop only lets the accumulator load during reset and in the first cycle after it, while ``mul_last_q`` is still 0, so nothing is captured. An OS tile's first step starts from zero, and an IS step reads its left neighbour's accumulator only after that neighbour's own stage of the same step has written it, so by reading the fault is invisible at the array's ports. A proof needs the array, not the PE, as its top, because the PE's ``acc_o`` does differ. ``scripts/mutprove.py`` found the PE's ``acc_o`` different in the cycle after a two-cycle reset, as expected. Every ``test-array`` case already starts from random register contents (``--x-initial unique`` with ``+verilator+rand+reset+2``) and offers its first step in the first cycle after each reset, so the faulty accumulator is there, but no legal step reads it: only an OS step without its first flag as the first step after a reset would, and neither the sequencer nor the array's step protocol produces one. A check with the array at D = 8 as its top and that protocol as its input assumption (test plan, section 7.3) reached cycle 5 of its bounded check in 600 s without a difference and is undecided. A proof would also need an invariant per PE that ties the differing accumulator to the waves still in flight. The row stays open.
   * - Mutant M806 (test-pu, whole target in make regress)
     - Letting a RSQRT result set a row's gain inside the drop window survives ``vector_rmsnorm_cancel``. By reading the fault is invisible at the ports of the PU. During a stop the flush clears every gain-ready flag, the stop lasts until the window has ended, which is longer than the tree, FMA and RSQRT path, and a clear is taken only when the PU is idle, with the scalar step empty. A check of the row engine alone, with a stop of one cycle, would show a difference that the PU never produces. A temporary monitor of the faulty line saw no difference in the SOFTMAX cases written for the other row-engine survivors, ``vector_softmax_after_clear`` among them. In ``vector_rmsnorm_cancel`` it saw one, a RSQRT result during a stop, which under the fault only writes a gain value that the next unit rewrites before it marks the gain ready. A proof would need the PU's stop sequence around the row engine, whose datapath is far larger than the proofs that finish in minutes, so no tool proof was run and the row stays open.
   * - Mutant M808 (waived)
     - Letting a level of the row engine's sum tree start a row while its previous result is still held survives ``vector_rmsnorm_bound_16x16_in0``. The fault makes the tree faster, not wrong. Every level of one to four steps is then ready again one cycle sooner, so back-to-back rows leave the tree every 7 cycles instead of every 8, and the next level always starts in the cycle that the held result is complete, so it is never overwritten before it is read. The specification bounds RMSNORM from above, so no test checked against the model and the bound can fail the row. ``vector_rows_behind_the_tree`` and the other new SOFTMAX cases start a level early in many cycles, with every Y byte as the model gives it, and the new assertion ``a_input_held_while_read``, which requires every level's input to stay unchanged while the level reads it, holds under the fault. The fault is not equivalent cycle by cycle, so no tool proof can pass, and the row is waived, one of the two waivers that the table allows.
   * - Mutant M762 (test-pu, whole target in make regress)
     - Dropping the activation chain's flush state from its drop condition survives ``vector_activation_cancel``. The fault acts only in cycles after the flush has ended while the chain has not yet emptied. By reading there are none in the PU, because a stop lasts until the activation unit reports idle, with its chain empty, and a clear is taken only when the PU is idle, when every queue of the chain is empty and no group can be taken. A temporary monitor of the faulty line, in the new SOFTMAX cases, ``vector_activation_cancel`` and ``vector_rmsnorm_cancel``, saw a difference only in the cycle after a stop or a clear, each time with the chain and its queues empty. A proof of the activation unit with two lanes, its special-function units as boxes and the stop rule as an assumption on its busy output (``scripts/mutprove.py``, steps ``state`` and ``pdr``, 300 s) did not decide: ``abc pdr`` on the registers and outputs and the 30-cycle bounded check both timed out after 354 s wall and 111 s CPU. The row stays open.
   * - Mutant M802 (test-pu)
     - Letting the row engine take a unit while its drop window runs survives ``vector_softmax_after_clear``. The row engine no longer takes the stop into ``unit_ready_o``, and the VECTOR pass no longer offers a unit during a stop. With the row engine's change alone the case killed the row, and with both it does not. No new test and no proof was made, so the row is open.
   * - Mutant M52 (test-link)
     - Setting the sink ready of the router's stream 2 to 1 survives ``test-link``. Stream 2 only forwards and never takes a sink role in a legal configuration, which an assertion checks, so by reading the fault is invisible. A tool check with that rule as an assumption on the loaded configurations (``scripts/mutprove.py``, ``abc pdr`` on a miter from reset) proved 17 of its 52 properties before its 600 s limit. A later run on the merged miter, with every register asserted equal and a limit of 900 s, proved 17 of its 20 outputs and timed out on the rest, so the check is undecided and the row stays open. No test can kill the row, because a test that gives stream 2 a sink role fails the assertion on the design itself. A proof needs the invariant that stream 2's sink register stays empty, which ``abc pdr`` did not find among the router's doubled registers within the limit.
   * - Coverage target (make coverage)
     - The target is 90 % of the RTL's lines and branches once every unit runs at the top level. The ``GnCfgDual`` list reached 95.1 % of line points and 93.6 % of branch points of the RTL it elaborates (test plan, section 8.3), but six VECTOR files are not yet instantiated at the top level and are not measured, so the target is not claimed. The array's branches are below 90 % (87.5 %), and so are single files, the lowest being the branches of ``gn_pu_coll_slot`` (9 of 22) and ``gn_array_grid`` (8 of 16) and the lines of ``gn_cmd_fetch`` (75.0 %).
   * - The per-unit timing of the PU is not complete
     - Timing of record is per unit, with the half-cycle port budgets and no path from an input port to an output port, which composes only if every module is timed itself or holds only instances and wires. In this release the row engine and its parts, the rotary datapath, the activation unit and its arithmetic units pass. ``make synth-bankbuf`` reached no negative slack but its timing step stopped at the one-hour limit before the port-path and reset sections were written, so the build fails. The activation buffer's build (``make synth-abuf``) was not run. ``gn_pu_vec`` (+143.3 ps, ``make synth-pu_vec``) and the shared control (+324.0 ps, ``make synth-top``) pass with no path from an input port to an output port. The sequencer's units, the DMA and the tile are listed in their own rows. ``gn_pu`` holds a work queue and the muxes in front of the buffers, the DMA and the write coalescer, and it is timed only inside the tile.
   * - The PU tile and its units are not timed on this release (make synth-tile)
     - ``make synth-tile`` now takes the array, the lanes, the VECTOR unit, the buffers, the sequencer's feeder, collector and epilogue, the DMA, the link router and the collective unit as timing models of their own builds, but it was not run to the end on this release, so the tile has no slack or port-path figures. On the RTL before their last changes ``make synth-seq_feed`` failed with -983.8 ps and 1,613 paths from ``job_i`` to ``stat_o`` (401,362 cells) and ``make synth-dma`` with -337.3 ps and 5,973 paths through its units (the worst from ``wf_row_valid_i`` to ``wf_coll_rd_row_o``, 271,179 cells). The DMA's port strobes, readies and weight-row reads and the gather unit's sink ready now come from flops. On this release ``make synth-dma`` still fails, with -190.8 ps on 4 endpoints and 4 paths from an input to an output (``rd_rsp_i`` to ``rd_req_o`` through the read ports, and ``rst_ni`` through the reset gates to ``coll_rd_ready_o`` and ``wr_req_o``), 270,632 cells; ``make synth-seq_feed`` was not run again. The weight FIFO's readies still follow ``clear_i``, the collective mode and ``wr_seq_i`` in the same cycle. The tile's synthesis now finishes in 18 min at 0.9 GB (318,920 cells), but its timing was not run with the models of this release, and the unit labels of ``syn/tile/config.mk`` for its black boxes were found not to match their instances, so the timing step would stop on a unit without cells. ``make synth-seq_collect`` stopped at its one-hour limit in its early passes, and ``make synth-seq_epi`` and ``make synth-abuf`` were not run. The DMA's own build searches the DMA's ports only, as the tile did, and a search through its units' ports found 5,905 paths through the address generator (mostly from ``stop_q`` into the write engine and from ``wf_rd_seq_i`` into the read ports), 60 through the collective reader and 4 through the write engine. The path from RID to RREADY follows from the interface specification (section 3.4), where RREADY depends on the class of the beat presented, and the paths from ``rst_ni`` to RREADY, BREADY and the collective request ready are the reset gates that section 4.2 requires. The DMA's beat strobes to the counters now leave through flops, and ``perf_o.rd_beat`` comes one cycle later.
   * - Paths from an input port to an output port (make synth)
     - ``make synth`` fails a build on such a path (Microarchitecture, section 4). The banked buffers now take every request into an entry of its port, so ``req_ready_o`` comes from flops (``make synth-bankbuf`` reached no negative slack, the port-path search did not finish within the step limit, and a rerun of its timing step alone on an idle host had not written its unit table after 35 minutes when it was stopped). The cost is 172,124 cells in ``gn_bankbuf`` (93,080 before), mostly the stored write data of the 13 ports. A priority port now loses one cycle after a read-modify-write or scrub write-back in any bank, and a priority request can pass a round-robin request that waits in its entry, so a priority read of a row that a round-robin port has just written would see old data, which no client of this release does. The builds that were not run to the end on this release (buffers, sequencer, tile) may still hold such paths, and ``make synth-dma`` finds 4.
