.. ============================================================================
.. known_issues.rst  Open items, failing tests and missed targets
.. ============================================================================

############
Known Issues
############

Every open item of the design is listed here with its reason: features not
built yet, tests that run and fail, targets that are missed or not measured,
and weaknesses found by review. Tests listed here run in their make target
and are reported as XFAIL, so that they do not stop the run while staying
visible.

1 Features Not Built
====================

Every command class and feature of the specification is built. No
well-formed command is rejected as unsupported, so this build never logs
error cause 4 (section 7 of the specification). The decoder's unsupported
path is kept for commands that a build does not carry, and no test can reach
it.

2 Failing Tests
===============

The tests below run in ``make test`` and fail, and the equivalence proofs
and the layout below fail outside CI.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - equivalence-routed-synth (make equivalence-routed)
     - Not run. The routed netlist of make pnr is proved equal to its
       synthesized netlist (equivalence-routed-layout), but that netlist
       has not been proved against the reduced RTL, and an earlier flat
       proof of a reduced netlist ended undecided after 1,186 s.
   * - core_rate_k2 (test-unit-core)
     - Its MXINT8 x MXINT8 command reaches 0.9446 MAC rows a cycle against
       the test's 0.99. A K step needs 33 + 33 operand words and the two
       read ports give 64 words in 32 cycles, so the rate cannot pass 0.97
       with one-word ports. Its MXINT8 x MXINT4 command reaches 1.0000,
       which shows that the drain is hidden at K = 2.

3 Targets Missed or Not Measured
================================

The targets of the specification below are missed or have not been measured.

.. list-table:: Targets
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - 450 MHz at the ASAP7 slow corner
     - Not shown. make synth meets 2,220 ps in its layout estimate with
       13 ps to spare, and misses it by 114.1 ps at 136 endpoints in its
       path report (doc/synthesis.rst, section 4.7). The groups named in
       the run before the area work (the reduction word pipeline and
       candidate queue, the PPA route to the lane multiplier inputs, the
       table-engine stage from left3_r to curve4_r and the APB address
       decode) no longer fail. The failing groups are a table-engine lane
       stage from the function select to the residual register
       (-114.1 ps), the accumulator loader's write slot to the lanes
       (-108.7 ps), the PPA fetch row to its request address (-102.0 ps),
       the PPA tile walker's segment register to its row register
       (-72.1 ps) and two PPA lane stages (-11.6 ps). Two repairs of the
       table-engine and walker groups closed their own groups but moved
       the worst path elsewhere (-259.6 ps and -178.2 ps), and were not
       taken (section 4.6 of the synthesis document), and the path report
       moved by about 80 ps between two runs that differ by one flop
       (section 4.7). With the earlier round of section 4.5 that makes
       two rounds on this clock, so the miss is recorded
       with the figures above. Place and route of the
       reduced top level (make pnr) meets setup and hold at both corners,
       with 164.4 ps of setup slack at WC (doc/synthesis.rst, section 7.2),
       but that is the reduced build. Unit by unit (make
       pnr-UNIT), seven of ten full-size units met the clock at both
       corners before the area work and cpr_ppa, cpr_gbuf and cpr_mpa
       missed setup at WC by 69.0, 14.6 and 28.8 ps (section 7.3). The
       paths between full-size units have not been laid out, so no
       sign-off figure exists for the full-size design.
   * - MAC arrays and accumulators at least 55 % of cell area
     - Missed (make synth, doc/synthesis.rst, sections 3.2 and 4.7):
       44.54 % for cpr_mpa_array, cpr_mpa_stat and cpr_acc, the cells that
       the specification counts, and 36.13 % for cpr_mpa_array and cpr_acc
       alone (40.46 % and 32.79 % before the area work). At the present
       area of the counted units the rest of the design must come to about
       70,900 um2, against 108,154.4 um2. The post-processing array holds
       most of the gap (57,972.8 um2 for the two cores, against a budget of
       about 30,000 um2): its lanes keep a 24 x 24 rescale multiplier, a
       24 x 9 multiplier, two FI32 adders and three rounding units each.
       The control and
       memory units outside the arrays stay above their budgets
       (doc/synthesis.rst, section 3.5). Two rounds were made on this
       target in this state of the design, and the best figure is the one
       above. Rounding fewer times per lane would change the
       specification's arithmetic and every expected value, and was not
       done.
   * - 90 % line and branch coverage
     - Met: 98.5 % of lines and 98.9 % of branches of rtl/, with all 65
       cover points of the test plan reached, by one whole run of make
       coverage (four parts, 283 tests merged, 1 h 46 min at a load
       average of 5 to 37, doc/coverage.rst, section 4). The run was made
       on the tree before the equivalence changes of section 8.2 of the
       synthesis document and the interleave cases, which were not
       measured. Coverage is not part of CI, because with the rest of
       .ci/run it would pass the 120-minute limit of a landing run.
   * - Formal proofs, place and route, equivalence, gate-level simulation
     - Formal proofs: make formal, which CI runs, proves the FIFO, the
       region scoreboard, the sync counters and the gbuf arbitration and
       returns, unbounded (doc/formal.rst). The gbuf is proved at the
       reduced size with its bank data abstracted, and the DMA tracker,
       fetch, decoder and engines have no proof. Place and route: the
       reduced top level is laid out whole (make pnr), with every net
       routed, no router DRC violation and no negative setup or hold slack
       at WC and BC. The full-size units are laid out alone (make
       pnr-UNIT). cpr_csr, cpr_red, cpr_tmu, cpr_dma, cpr_cmd, cpr_acc and
       cpr_lut have every net routed, no router DRC violation and no
       negative slack at the WC and BC corners (doc/synthesis.rst, section
       7.3). cpr_ppa, cpr_gbuf and cpr_mpa are routed with no DRC violation
       but miss setup at WC by 69.0 ps, 14.6 ps and 28.8 ps. cpr_core at
       full size as a whole and the full-size top level have not been laid
       out. The synthesized and the routed reduced netlists pass the 13
       reduced cases from unknown registers, with every control output
       known out of reset (make gls, make gls-routed). make equivalence
       proves cpr_fifo, cpr_csr, cpr_red and cpr_lut of the current RTL
       equal to their RTL, module by module, and make equivalence-reduced
       proves the 96 modules of the reduced tree equal. The second step of make equivalence-routed fails (section
       2). The full-size netlist and the routed unit netlists have not
       been proved, and the full-size
       netlist has not been simulated (doc/synthesis.rst, section 8).
   * - CI time aim of half an hour
     - Missed. .ci/run passed on a clean clone of the final tree with an
       empty HOME and 8 cores in 50 min 56 s, while a layout of the reduced
       top level (make pnr, two threads) shared the machine for its first
       22 minutes: lint, elab and test in about 29 minutes (459 tests
       pass, the one known failure core_rate_k2), make formal in 96 s and
       make mutants in 1,236 s (57 of 57 rows killed at four jobs). That is
       within the 120-minute limit of a landing run. Coverage is outside
       CI (see above).

4 Weaknesses
============

The weaknesses below were found by review, by the protocol models or by
probes of the testbenches, and are open.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Decoder layer schedule
     - The layer's program (dv/model/gen_layer.py) has not been tuned. Its
       matrix products come to 452,984,832 MACs for the 128-token layer,
       which the two arrays could take in 221,184 cycles, and
       layer_prefill takes 352,752 cycles (make layer-top-layer_prefill),
       so the arrays run at about 63 % of their peak over the layer by this
       count. It took 342,264 cycles before the table engine was narrowed
       to eight lanes and the two reduction channels became one shared
       unit. The 3.1 % that the layer grew (10,488 cycles, and 10,350 for
       layer_prompt) is the cost of that area: a function runs at eight
       values a cycle for one core and four for each when both use it,
       where it ran at 16 and eight, and a REDUCE of one core waits while
       the other core's REDUCE runs. The decode step went from 116,544 to
       116,076 cycles.
       On each core the attention of a head is a chain of six commands,
       each reading the output of the one before (scores, REDUCE maximum,
       POST with exp, REDUCE sum, POST with the reciprocal, product with
       V), and in the FFN the gate command of each chunk reads the up
       command's output through its combine. While a command waits for its
       predecessor, its array idles. The share of each wait has not been
       measured, and the causal scores are computed for every key,
       masked ones included.
   * - Partial-sum preload on the PPA read port
     - The preload shares the PPA's read port, where the PPA goes first.
       Bias and rescale slices and the combine tile add up to 43 words a
       full tile to the 128 of a preloaded tile (41 with the aligned slices
       of the cases), so the preload is hidden from K = 6 on. There the
       preload command of core_preload_pp_k6 keeps 1.0000 streamed rows a
       cycle against the bound of 0.99. Below K = 6 the specification gives
       no rate and the cases print it only. The preload command reaches
       0.7483 at K = 4 (core_preload_pp_k4) and 0.9195 at K = 5
       (core_preload_pp_k5), where the port would allow 0.7574 and 0.9467.
       The same commands without the preload keep 1.0000 (make test-unit-core
       for all three). The loss comes from the loader's four slot rows,
       which are taken in order. At the port's bound the last rows of a
       tile's preload arrive after the tile's first K step has taken the
       buffer's write port, so they stay in the slots until the lanes reach
       them and take them as passed rows at the end of that step. The rows
       of the next tile queue behind them, and once every slot is taken the
       loader stops its reads. In the same cycles the PPA's combine reads
       wait for room in its auxiliary stream, which the lanes empty by one
       word every other cycle, so the port is idle in every other cycle of
       the stop. The cases print the port's idle cycles by tile and cause
       (+port_probe). Over the 15 tiles of the preload command before its
       last, the port is idle in 37 cycles at K = 4 and in 74 at K = 5,
       about 2.5 and 5 a tile. In each of them every slot is taken, the
       head row waits for the lanes, and the auxiliary stream is full. No
       preload job waits for room in the loader's two-entry job queue. The
       same stop holds the preload command at K = 3 without PPA operands
       (core_preload_k3) for 97 cycles over its 15 tiles before the last,
       so it reaches 0.7215 where the port would allow 0.75. A fifth slot
       row gives 0.7608 at K = 4, 0.9474 at K = 5 and 0.7438 at K = 3 in
       simulation, but adds 487 um2 to the 2,269 um2 of the loader in each
       core (make synth-unit-cpr_acc_load), so it is not built while the
       specification gives no rate below K = 6.
   * - Partial-sum preload at K = 4
     - The reads of a full tile take all 128 cycles of the tile before it,
       so a read that the port does not take at once delays the rest of the
       command. With the PPA read port ready in 98 % of cycles the preload
       command reaches 0.8994 streamed rows a cycle (make test-unit-core,
       case core_preload_k4_ppa98) where the port would allow 0.98. A row
       that arrives after the lanes have taken the buffer's write port
       waits in one of the loader's four slot rows until it is passed, and
       the rows of the next tile queue behind it, so the reads stop until
       the pass. Over the 15 tiles of the preload command before its last,
       the port takes no word in 235 cycles. In 45 of them it refuses a
       request, and in the other 190 every slot is taken and the head row
       waits for the lanes. A fifth slot row gives 0.9246 at the area given
       in the row above, and slots taken out of order would also shorten
       the stop.
   * - FI32 output at K = 2
     - The PPA writes 128 words a tile on one port, the eight values a cycle
       that the specification gives, against 64 cycles of compute, so the
       array waits for the drain. In core_rate_k2_fi32 the first command
       reaches 0.5479 streamed rows a cycle, because its first tiles do not
       wait, and the second, with bias, rescale and combine, 0.5000. The
       bound is 0.495, 0.99 of the 0.5 that eight values a cycle give.
       Rotary at K = 2 measures 0.5384 and 0.5000 in the same way
       (core_rate_k2_rotary). From K = 4 on both keep 1.0000
       (core_rate_k4_fi32, core_rate_k4_rotary), and FI32 output does so
       with the preload too (core_preload_fi32_k4). All were measured by
       make test-unit-core.
   * - FI32 values that are not normalized
     - A disabled stage adds zero, multiplies by one or adds zero again, so
       a POST FI32 input whose fraction is not normalized leaves the PPA
       normalized, with the same value.
   * - POST abort
     - A POST ends on the last tile that the PPA's tile walker has built
       when the abort arrives, which is up to two tiles after the tile in
       progress.
   * - Reads after an early close
     - When the MPA closes an aborted TMATMUL before its last tile, the
       combine or cos and sin rows already planned for the PPA's next tiles
       are still read and then dropped.
   * - PPA area and timing
     - Each of the 16 lanes of a core has a 24 x 24 rescale multiplier and
       a 24 x 9 multiplier that rotary and combine share, two FI32 adders,
       three rounding units and 21 pipeline stages. The input stage picks
       the rescale operand in the cycle before the lane multipliers take it,
       from its own copy of the tile's rescale slice. The copy is held for
       five cycles after the last beat of a tile is taken, and the last beat
       of the next tile waits for it unless both tiles pick the same values,
       so tiles of one or two rows with a rescale slice take at least six
       cycles each. This replaced six stages of the operand in every lane
       and took a PPA from 30,509.3 to 29,857.6 um2 (make
       synth-unit-cpr_ppa). The write queue holds 64 words in
       twelve 32 x 46 register-file macros. Its credit loop (CTL_LAT + 5
       cycles) needs fewer, but at 40 words FI32 output at K = 4 with the
       preload made the array wait for the drain (core_preload_fi32_k4,
       0.9865 streamed rows a cycle against the bound of 0.99, make
       test-unit-core), and a bank of 20 rows takes the same macro row. In
       the reduced build it holds them in 4,800 bits of flops. In make
       synth one PPA is 28,986.4 um2 of standard cells and 1,318.6 um2 of
       macros, of which the lane arithmetic takes 14,697.7 um2
       (doc/synthesis.rst, section 3.9), against 32,969.5 um2 before.
   * - Table engine area
     - The table engine has one group of eight lanes, which two PPAs share
       in turns. Each lane has the exp product of x and log2 e, a 49-bit
       shifter, the entry and knot multiplexers, the 12 x 14 slope product,
       the residual as two 8 x 12 products in one sum, the 24 x 16 output
       product and an FI32 rounding unit, with nine stages of flops. In make
       synth it is 7,170.8 um2 (13,143.2 um2 with 16 lanes), and with the
       reduction unit 4.93 % of the standard cells, within the 6 % limit.
       The output product on radix-4 digits of the table value saved
       67 um2 in the unit synthesis (doc/synthesis.rst, section 3.4) but
       missed the clock by 161.2 ps and was not kept. The lane stage from
       the function select to the residual register misses the clock by
       127.8 ps in make synth (section 3 above).
   * - Reduction unit area and timing
     - One reduction unit serves both cores, so a REDUCE of one core waits
       while the other core's REDUCE runs (interface specification, section
       5.8). Its 32 row contexts are in one 32 x 46 register-file macro. In
       make synth it is 2,453.9 um2 of standard cells and 82.4 um2 of
       macro, against 6,114.4 um2 for the two channels before, and no path
       of it fails.
   * - Warnings of the design-rule elaboration
     - make elab passes but warns that reads can pass the end of an array
       in three places: cpr_fifo of six entries (the tensor unit's queues
       and the DMA store buffer) and of 12 entries (the reduction unit's
       candidate queue), whose pointers wrap at the depth, and cpr_lut in
       the reduced build, whose port index is the constant zero of its one
       port. No read can pass the end in these places, but a FIFO depth
       that is not a power of two relies on the wrap logic, which the FIFO's
       own assertions and its formal proof (depths 2, 3, 4 and 8) cover.
   * - Table loads and lookups
     - The engine requires that no table word arrives while a lookup that
       has been taken has not yet read the tables (two cycles), and that no
       lookup is taken while a table load is incomplete. Assertions in
       cpr_lut check both, and the table pseudo-region of the scoreboard
       orders loads against lookups. The function-stage testbench issues
       its lookups only after the loads complete, in place of the
       scoreboard. At the top level fn_table_order (make test) issues a
       table load behind POST and TMATMUL commands that use the image
       before it, ordered by the scoreboard alone.
   * - Function stage area
     - Each core's PPA carries the beat control through the 11 extra stages
       of a value with a function ahead of combine (10 behind rotary), and
       holds half a beat for one cycle on each side of the engine. With the
       engine of eight lanes the stage also selects the half of a beat that
       it presents. The combine and rotary operands wait in a RAM of four
       register-file macros instead of flops. In make synth cpr_ppa_pipe,
       which holds the beat control, the operand RAM's control and the lane
       selects, is 511.2 um2 and cpr_ppa_func 189.8 um2 per core
       (doc/synthesis.rst, section 3.9). A PPA with a function keeps one
       route until its pipeline is empty, so that the two places of the
       stage (ahead of combine, behind rotary) share the beat control and
       the operand RAM.
   * - Table load start
     - A table load waits until core 0's PPA has finished every earlier
       command, and an abort does not stop a load that has started, which
       runs to its last word (at most 24 words).
   * - Abort of a core with two started commands
     - Each started TMATMUL ends on its tile in progress, or on its first
       tile. Steps fetched past the closing tile are still read from the
       gbuf before the core goes idle.
   * - Flop arrays over 4,096 bits
     - The MPA stationary double buffer (8,192 bits) is held in flops as
       the architecture requires. The DMA gbuf write queue (4,368 bits)
       has two write ports and is held in flops too. The synthesis script
       allows 8,192-bit flop arrays for these two.
   * - Sync rule for signal-only jobs
     - A job that only signals a waiting job on a peer must follow the same
       designated-ring rule as jobs with WAIT (interface specification,
       section 5.4). The rule is the host's and the design cannot enforce
       it. The sync model finds the deadlock without it (sync_signal_cross)
       and ends every job with it (sync_signal_only, make model,
       doc/model.rst). The top-level case sync_ring_rule covers jobs with
       WAIT only.
   * - Mutant rows M15 and M52
     - Both rows invert the same line of cpr_acc.sv (if
       (queue_valid_r[0]) begin), so the table holds 56 distinct ci
       mutants, not 57. M52 was drawn when the line of M15 had moved, and
       draw_mutants.py skips only the line numbers written in the table.
       Neither row leaves the table, because its line is still there
       (doc/mutants.rst, section 4).
   * - Coverage holes
     - The command unit reaches 98.5 % of its lines and 96.2 % of its
       branches with its own testbench alone, and the post-processing array
       79.6 % and 68.9 % with the accumulator testbench, the rest coming
       from the core, function and top-level tests (make coverage,
       doc/coverage.rst, section 4). The arms of the PPA's table-size
       function count zero although the function runs in every table load,
       which has not been analysed. The other uncovered points are listed
       in section 5 of the coverage document.
   * - Protocol-model run time
     - The abort configuration of the issue model ran for up to 221 s of
       its 300 s limit on a loaded machine (make model).
   * - Tensor unit moves that meet earlier moves
     - A move waits until no earlier move that is still writing has a
       destination tile that meets its source or destination tile. Moves
       that share a tile (a stride below the tile size) therefore run one
       at a time. This costs rate only, and the rate check covers
       disjoint tiles alone (test-unit-tmu).
   * - Sync with a peer reset in mid-traffic
     - Specified in section 5.4 of the specification and tested by
       sync_peer_reset_mid, which resets the peer model once, at an edge
       where the NPU's request waits for its acknowledge and the peer holds
       unsent signals. The edge follows from the peer model's random
       latencies, so each simulator reaches one such point. The NPU
       acknowledges every inbound request in the cycle it is presented, so
       no test holds an inbound request across the peer's reset.
   * - Sync counter overflow entry
     - Logged with ring 0 and command index 0, because it belongs to no
       command.
   * - High half of the activity counters
     - A carry into bits 47:32 needs 2^32 cycles, which no simulation
       reaches. The cases check that HI reads zero after LO and that LO
       advances by exactly the cycles between reads while a job runs.
   * - Abort time of section 7
     - Not checked, because the drain of the last tile is given without a
       figure. The abort cases report the cycles from the error response or
       the host abort to the interrupt.
   * - Fetch error in a started job
     - abort_fetch_started and abort_fetch_queued accept either outcome of
       section 7 and check the state of the one that the fetch pointer
       shows. The outcome depends on timing. In the runs so far the first
       case ends aborted and the second dropped, in both simulators, so a
       change of the design's timing can move a case to the other outcome
       without a failure. Section 7 does not give the command index of a
       fetch error, so the cases accept any index of the job.
   * - Interleaved AXI read data
     - The interleave mode fails when no R beat was interleaved, except in
       err_axi_then_clean, which declares interleave_none. Each of its
       loads is one row on one ID and its two loads share a gbuf region, so
       their reads never overlap and the mode tests the mid-burst error
       response alone. The failing load of abort_dma_slverr is one long row,
       and its error beats came with no other burst open in both
       simulators. The error under interleaving is tested by
       ileave_err_slverr and ileave_err_decerr, which fail unless an error
       beat comes while a burst of another ID is open. That depends on the
       design's timing and the memory's random choices. With the seeds of
       make test-top and make test-top-sim2 both cases reach it. In make
       interleave-sweep (second simulator, seeds 11 to 14, 50 % and 90 %
       chance of a switch) two of the 16 error runs did not, while every
       data and log check passed in all 24 runs of the three cases. A timing change can therefore make them fail without a
       fault. The cover point c_r_interleave has not been measured by make
       coverage (Cupar-NPU Test Plan, section 4.1).
   * - Fetch skip of a descriptor being written
     - A skip could mark a descriptor slot that was being written with a
       new job's head while it still held an old descriptor of the skipped
       job, which stalled the fetcher. Fixed by reading the RTL; no test
       reaches the case (a probe counted none in the command unit tests).
   * - SiLU below its minimum
     - The table engine's SiLU is not monotonic for x below -1.28. The
       sigmoid is constant over each 2^-12 step of x, so within a step the
       result can rise by up to 1.9 x 10^-4 of its value (interface
       specification, section 5.10.4, and test_lut.py).
   * - Function tables beyond the guide sizes
     - The SiLU table holds 128 residual slots (112 used), above the guide
       of 32 residual entries per function, because with 16 segments fewer
       knots missed half the MAPE limit. With 32 residual slots the shapes
       tried needed 64 segments (2,240 bits) for the same margin, against
       1,408 bits for the chosen shape.
   * - Function results outside the ranges
     - SiLU gives zero below x = -8, and exp, the reciprocal and the inverse
       square root are checked outside their ranges only at single points
       (test_lut.py). The MAPE limit applies to the ranges alone.
   * - Port constraints in layout
     - The reduced top level and each unit are laid out with the chip's
       port budget on every port and a minimum input delay of zero. Hold
       repair then puts chains of buffers behind the inputs for the fast
       corner, and these set the worst setup paths of the reduced top level
       (i_apb_pwdata to u_csr.ring_base_r, and to u_dma.u_st.aw_count_r),
       cpr_ppa, cpr_gbuf and cpr_mpa at the slow corner. A path that
       crosses two units is checked against the budget at each end only.
