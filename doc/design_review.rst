.. ============================================================================
.. design_review.rst  Review findings against the architecture
.. ============================================================================

####################
Design Review Record
####################

The architecture was reviewed before design work, and the built RTL, its
synthesis record and its tests were reviewed later. Each review worked
concrete cases through the design, such as operations that meet on the same
state, full queues, errors and resets in mid-operation, and the clock,
throughput, area and simulation budgets. Each finding below gives its failing
case, the fix in force or the reason that none was made, and the test or run
that covers it.

1 Findings of the First Review
==============================

The findings of the first review are listed below.

.. list-table:: First review
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Reset is applied with reads and half a write burst outstanding while
       the interconnect keeps running. Stale read beats are taken as the
       first command fetch after reset and the first new store finishes the
       orphaned burst.
     - high
     - Quiesce handshake (stop request, idle acknowledge). Reset with the
       AXI port busy is legal only with the interconnect reset as well.
     - Top-level modes reset_mid and quiesce_reset in both simulators, each
       with an APB access and a doorbell in the first cycle after reset.
   * - R2
     - After SLVERR the scoreboard is cleared when the last R beat arrives,
       while the aborted load's last word still waits for its gbuf write.
       The next job's zero fill of the same region is then overwritten.
     - high
     - Nothing is cleared by force. Tags are freed by their own release and
       completion events, and the job ends only when no tag is in use. The
       DMA realignment state and ID rotation are reset at that point.
     - DMA unit test of abort with error injection. Top-level case
       err_axi_then_clean (SLVERR in the middle of a weight load, then a
       clean job on the same gbuf words). The issue stage asserts that the
       scoreboard is empty when an aborted job ends (tb_cmd abort tests and
       every top-level run with assertions on).
   * - R3
     - A fetch error on a prefetched command of another ring aborted the
       running job, and a host abort of a job whose last command was not
       posted could not find the end of the job.
     - medium
     - Jobs start with a JOB command that carries their length. A fetch
       error belongs to the job whose command was fetched and stops that
       ring only.
     - Command processor unit tests (test-unit-cmd) of fetch errors on a
       running and on a waiting job, and of aborting a partly posted job.
       The fetch error on a second ring while a job runs is the top-level
       case abort_fetch_ring1.
   * - R4
     - The mask value times a rescale became an ordinary number, and a block
       of -128 at exponent 127 saturated onto the mask code.
     - medium
     - Symmetric saturation. The mask code is reserved, passes every stage
       unchanged, is left out of the block maximum and requantizes to -128.
     - Reference-model tests of saturation next to the mask code. ACC unit
       test corner cases (test-unit-acc). Top-level case mm_corner with -128
       blocks at exponent 127. Causal-mask and rescale cases in the model
       tests, the ACC unit test and the top-level cases pp_causal_*,
       pp_scale and init_extreme.
   * - R5
     - A late peer signal after a host abort let a retried WAIT pass on
       stale data. A SIGNAL to a peer in reset kept the abort from ending.
     - medium
     - Outbound signals sit in a queue outside the job. Abort leaves the
       counters unchanged. Counters are readable and writable over APB.
     - Murphi model of the sync exchange. Top-level cases sync_pair,
       sync_ring_rule, sync_abort and sync_peer_reset with a peer-NPU model,
       in both simulators.
   * - R6
     - A V append into an empty block kept exponent 0 and rounded small new
       elements to zero.
     - high
     - V append is the requantization of the exact merged values. A block
       whose older elements are all zero takes the new exponent. Zero fill
       writes exponent -128.
     - test-unit-tmu, case "append into empty blocks", and the top-level
       tmu_v_append case.
   * - R7
     - A load released its tag when its last-issued burst returned first on
       another ID. A store released at its last gbuf read let the next job
       read stale memory.
     - high
     - Per-command burst counters in the DMA. Two events per tag, release
       and completion. FENCE and job end wait for completion.
     - DMA unit test with reordering across IDs (test-unit-dma). Top-level
       random cases in backpressure mode, with reordering across IDs.
   * - R8
     - Both cores running a fused exponential share a 16-lane table engine,
       so each drains at eight values a cycle.
     - medium
     - The table engine has eight lanes, shared at four values a cycle
       each when both PPAs use it (A8).
     - cpr_lut's unit test runs both lookup ports at once (test-unit-lut).
       fn_two_cores (make test) runs both cores with a fused exp on the
       engine, at the rates given in the README, section 5.
   * - R9
     - A K cache tile with four valid rows took five words, so an append
       overwrote the next tile's exponent word.
     - medium
     - Every tensor operand carries its own tile pitches. A pitch below its
       tile size is a malformed command.
     - Decoder unit test of short pitches (test-unit-cmddec). Top-level
       partial-tile cases mm_partial and mm_m1.
   * - R10
     - Sixteen-lane lookups with large tables put the table engine and
       reduction unit near 11 % of the area against a 6 % limit.
     - high
     - Table sizes are set with the reference model before RTL.
     - Tables sized by the model (make lut-mape) to 2,064 bits (Cupar-NPU
       Interface Specification, section 5.10.1). The table engine and the
       reduction unit meet the 6 % limit in make synth (README, section 5).
   * - R11
     - With one operand per read port the streamed port needs 103 % of its
       cycles, and loading the whole input first costs about 5,000 cycles.
     - medium
     - The two read ports of a core form one fetch engine for both operands.
       The schedule slices N and starts after the first tiles land.
     - Core case core_rate, one streamed row a cycle with MXINT4 weights
       (test-unit-core). make perf-mac measures the MAC utilization
       (README, section 5).
   * - R12
     - The long target runs may not fit the CI time aim.
     - medium
     - The simulator rate is measured and the suite sized from it. Long runs
       are separate make jobs.
     - make rate measures the simulator rate (README, section 3). The CI
       time aim of half an hour is missed (Known Issues, section 3).

2 Findings of the Second Review
===============================

A second review of the architecture and requirements found the cases below.
Each was settled in the specification, and the last column gives its state.

.. list-table:: Second review
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A job of length 20 is posted up to slot 8 and aborted. Skipping to
       the end of the job moves the fetch pointer past the tail, so the
       ring seems to hold 52 commands and stale commands of the previous
       lap run.
     - high
     - Ring pointers run freely modulo 2^16 and the ring is empty while
       tail minus fetch, as a signed number, is not positive. After the skip
       the ring stays empty until the host posts past the end of the job.
     - Command processor unit test of a partly posted job with an error,
       ring of 64 slots, job of 20 posted to slot 8 (test-unit-cmd).
   * - S2
     - A masked score requantized to MXINT8 is stored as -128, which reads
       back as a real -2.0 in a later softmax.
     - medium
     - A masked-tensor flag on requantization limits real values to -127 and
       keeps -128 for the mask. The same flag on an MXINT8 input decodes
       -128 as the mask. Without it, -128 is a number.
     - Reference-model tests of masked requantization, core cases with a
       masked MXINT8 output, and the random top-level cases. POST with a
       masked MXINT8 input in the model tests and the top-level post_*
       cases.
   * - S3
     - Two clients that exchange sync signals over two NPUs deadlock when
       round robin starts different clients' jobs on the two NPUs.
     - medium
     - Every job that contains a WAIT runs on one designated ring of each
       NPU, posted in the same order on every peer.
     - Murphi model of the sync exchange. Top-level cases sync_pair,
       sync_ring_rule, sync_abort and sync_peer_reset with a peer-NPU model,
       in both simulators.
   * - S4
     - A batched Q/K/V projection applies V's channel bias along tokens,
       because the bias source is shared by segments of opposite
       stationary choice.
     - medium
     - Bias and rescale vectors are defined along the output's N or M axis
       and indexed per segment. The hardware derives lane or row from each
       segment's stationary choice.
     - Top-level case seg_qkv (Q and K with IN1 stationary and rotary, V with
       IN0 stationary, biases and rescale in one command) and seg_rand_s1,
       in both simulators.
   * - S5
     - Two overlapping stores are committed out of order on different AXI
       IDs, so older data lands last.
     - medium
     - Any two overlapping system-memory transfers of which one is a store
       are separated by a FENCE. The memory model commits writes out of
       order across IDs.
     - Top-level case store_order in backpressure mode, whose memory model
       commits writes out of order across IDs.

3 Findings of the Code Review
=============================

A review of the landed RTL, the synthesis record and the mutant table found
the cases below. Each was fixed at its cause, and the last column names the
run or test that covers it. The release named there is commit 9da95a1
(README, section 5).

.. list-table:: Code review
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - make synth missed 2,220 ps by 364 ps. The AXI AR ready and the stop
       request drove the DMA read-slot selection, the streamed operand
       register of cpr_mpa_array drove 128 multiplier inputs after
       synthesis merged its copies, and the DMA row address add was one
       40-bit stage.
     - high
     - AR channel behind a two-entry register slice, stop request
       registered (one more cycle of quiesce latency, section 9 of the
       interface specification), keep attribute on the operand copies
       (Cupar-NPU Synthesis, section 1), row address add split over two
       stages.
     - make synth of the release, and test-unit-dma and the quiesce and
       reset modes of test-top in .ci/run of the release. The remaining
       miss is listed in Known Issues, section 3.
   * - C2
     - The MAC-array share counted only cpr_mpa_array and cpr_acc, with
       most of the design still to come.
     - medium
     - The cells that count are stated in Cupar-NPU Synthesis, section 3.2
       (cpr_mpa_array, cpr_mpa_stat, cpr_acc). make synth prints that share
       and the narrow one, and fails if its report section is missing.
     - make synth (README, section 5). The 55 % target is missed (Known
       Issues, section 3).
   * - C3
     - M07 was waived, yet it lowers the MXINT8 x MXINT8 rate at K = 2
       from 0.945 to 0.919. M25 and M29 survived without analysis, so the
       DMA rows were not in CI.
     - medium
     - Core case core_rate_k2_i8 checks the rate against the fetch bound
       0.9411 derived in Cupar-NPU Mutants, section 6. M25 is proven
       equivalent at the DMA ports with the completion tag masked by its
       valid, and M29 by k-induction. M25's harness has not been seen to
       fail (Cupar-NPU Mutants, section 5). The other DMA rows run in CI.
     - make mutants and make mutants-equiv.
   * - C4
     - In the reduced build cpr_cmd_issue read the ready of core queue 1 of
       a one-entry array, which gives x in simulation.
     - low
     - The core queue is selected by comparing the core bit with each core
       number.
     - make lint and make elab on the reduced build (no warning), and
       test-unit-reduced-cmd.
   * - C5
     - The FI32 output at K = 2 (0.59 rows a cycle) and the MXINT8 x MXINT8
       rate at K = 2 (0.945) were not stated as open.
     - low
     - Both are listed with their figures in Known Issues, sections 2 and
       5. Their cost in a decoder layer has not been measured.
     - core_rate_k2 (XFAIL) and core_rate_k2_i8.

4 Findings of the Area and Closure Review
=========================================

A second review of the landed RTL, the synthesis record, the layout and
equivalence runs and the test plan found the cases below. The table engine
and the reduction unit changed in their architecture, and their rates are
given in sections 5.6 and 5.8 of the interface specification.

.. list-table:: Area and closure review
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - The PPA input stage picked each bias and rescale value with a
       modulo of a signal index by 40, in 32 copies per core, and the
       decoder formed a vector span with a divide of a signal.
     - medium
     - The fetch stores each tile's 32 vector values aligned to the
       tile's first value, so a lane selects by its column. Every divide
       and modulo of a signal in rtl/ is a shift, a bit select or a
       wrapping pointer.
     - test-unit-func, test-unit-core, test-reduced and make test, and
       make synth.
   * - A2
     - A PPA lane was 25 stages deep, with three rounding units of four
       stages each, and carried the combine operands (about 2,900 flops a
       core) through the function stages.
     - medium
     - 21 stages, with rounding in three stages and align and add in one.
       The combine and rotary operands wait in a register-file RAM
       (cpr_ppa_pipe) instead of flops.
     - test-unit-ppaarith, test-unit-acc, test-unit-core, test-unit-func
       and make test, and make synth.
   * - A3
     - The PPA route and the lanes' function select reached the lane
       multiplier inputs at -115.0 ps and -94.3 ps.
     - high
     - Per-lane copies of the combine mode and operand selects, operands
       registered before the product, function result held one cycle.
     - make synth, in which the groups no longer fail.
   * - A4
     - The PPA write queue of 64 words was sized for the function loop.
     - low
     - The depth stays 64, because a queue sized to its credit loop (40
       words) holds FI32 output at K = 4 with the preload below one row a
       cycle. An elaboration check holds the depth against the loop.
     - core_preload_fi32_k4 (test-unit-core).
   * - A5
     - Queues deeper than their loop and registers held past their use
       outside the PPA: tensor-unit data and output queues and the DMA
       store buffer of eight places for a six-cycle loop, four 256-bit
       write-data holds in the gbuf, an MPA exponent queue of four where
       two is the bound.
     - low
     - Six places, write data read from the granted queue place, two
       exponent words with assertion a_exp_room.
     - test-unit-tmu (rate cycles unchanged), test-unit-dma,
       test-unit-gbuf, make formal (gbuf), test-unit-core, make test.
   * - A6
     - The APB address decode of the CSR block missed by 19.0 ps.
     - low
     - The APB address is registered in every cycle, so the decode starts
       from a flop.
     - test-unit-csr and make test, and make synth, in which the group no
       longer fails.
   * - A7
     - cpr_ppa.sv, cpr_ppa_fetch.sv and cpr_cmd_decode.sv had more than
       600 lines of logic.
     - low
     - Split into cpr_ppa_pipe, cpr_ppa_walk, cpr_cmd_decode_mm and
       cpr_cmd_decode_pkg.
     - make lint, make test.
   * - A8
     - The table engine and the reduction channels took 8.98 % of the
       standard cells against the limit of 6 %, and lane narrowing could
       not close the gap.
     - high
     - Table engine of eight lanes, shared round robin at four each when
       both PPAs use it. One reduction unit shared by the two cores at one
       word a cycle, chosen as the smaller of the two forms (Cupar-NPU
       Synthesis, section 3.3).
     - make synth (README, section 5), test-unit-lut, test-unit-func,
       test-unit-red, fn_two_cores, fn_both_cores and reduce_both_cores.
   * - A9
     - With eight lanes, two PPAs collided at the engine when the turn
       ignored that a beat after rotary reaches the engine later.
     - high
     - The share shifts the turn of a PPA on the later route, signalled
       by the PPA (o_lut_post).
     - test-unit-func (func_rotary, func_shared_mix and the engine's
       assertions), fn_two_cores.
   * - A10
     - The reduction word pipeline (-128.6 ps) and the path from the
       candidate queue to the row contexts (-124.4 ps) missed the clock.
     - high
     - FI32 shift amounts found in the first word stage. The contexts are
       in a register file, read a cycle ahead by a candidate stage with a
       bypass for back-to-back updates of one row.
     - make synth, in which the groups no longer fail, and test-unit-red.
   * - A11
     - The reduced top level had never been laid out, and the equivalence
       proofs of cpr_red, cpr_lut and the reduced top level ended
       undecided.
     - medium
     - make pnr lays out the reduced top level from one configuration and
       checks the flow's reports. The equivalence proofs go module by
       module along syn/equivalence.tbl, with proven children as black
       boxes. make gls-routed runs the reduced cases on the routed netlist.
     - make pnr, make equivalence (cpr_red and cpr_lut proved), make
       equivalence-reduced and make gls-routed (README, section 5).
   * - A12
     - The memory model returned every read burst whole, so the DMA had
       never seen interleaved R beats of different IDs.
     - medium
     - Interleave mode of the memory model, with error responses started
       mid-burst, and cover point c_r_interleave.
     - test-unit-dma, the interleave modes of make test in both
       simulators.
   * - A13
     - A fetch error inside a started job and a peer reset in mid-traffic
       had no test, and the second had no specified outcome.
     - medium
     - Cases that accept exactly the two outcomes of section 7 and check
       the state of each. The peer reset rule and the host's recovery are
       given in section 5.4 of the interface specification.
     - abort_fetch_started, abort_fetch_queued, sync_peer_reset_mid, in
       both simulators.
   * - A14
     - The sync rule for jobs that only signal was found by reasoning
       alone.
     - medium
     - The rule is in the Murphi sync model, with the configuration that
       deadlocks without it.
     - make model (sync_signal_only, sync_signal_cross).
   * - A15
     - The PPA's row walker left the read port idle for a cycle between
       tiles, and a long POST with MXINT8 output in the reduced build ran
       below the rate of its ports.
     - low
     - The walker takes its next job in the cycle of the last read, and
       the write queue holds 64 words (A4).
     - func_r8_long (test-unit-func), whose printed rate is at the bound of
       the read and write ports.
   * - A16
     - Coverage had never run from start to end.
     - low
     - The Verilator tests of make test carry the counters, and make
       coverage-check fails on a test of the lists without counts (B3).
       The gbuf's age-violation flag is not excluded, because the modes
       that start from random flop values can reach it (Code Coverage,
       section 3).
     - make coverage-check in .ci/run (Code Coverage, section 4).
   * - A17
     - With the partial-sum preload at K = 3, 4 and 5 the PPA read port
       idled 6, 2.5 and 5 cycles a tile. The loader's slot rows are taken
       in order, so the late rows of a tile wait until they are passed and
       the rows of the next tile queue behind them.
     - low
     - None in the RTL, since the specification gives no rate below K = 6.
       The cause is measured and listed. A fifth slot row recovers the
       rate at 487 um2 a core.
     - core_preload_pp_k4, core_preload_pp_k5, core_preload_k3,
       core_preload_k4_ppa98 in .ci/run of the release (breakdown printed
       with +port_probe).
   * - A18
     - Flops without reset that only load constants, or that equal another
       flop once loaded (the fetch error entry, the DMA beat count, tensor
       unit offsets and exponents, accumulator loader word counts, the
       accumulator drain buffer), made the reduced module proofs differ or
       end undecided.
     - medium
     - The bits are formed without flops or read from the flop that they
       equal, with the unit areas unchanged within 0.5 um2.
     - make equivalence-reduced (these modules equal), the unit tests of
       the command, DMA, tensor unit and accumulator, make test-reduced.
   * - A19
     - The proof of cpr_cmd_decode ended undecided, and in the one-core
       build cpr_red kept turn and owner flops that reset holds at zero.
     - medium
     - The span stages form a child module, cpr_cmd_decode_span, with the
       same netlist. The one-core build keeps no turn or owner flops.
     - make equivalence-reduced, make equivalence-unit-red,
       test-unit-cmddec, test-unit-red.
   * - A20
     - The proof script could stop with a broken pipe under load.
     - low
     - The claim line is printed without a pipe.
     - make equivalence-reduced.
   * - A21
     - The interleave mode passed with no interleaved beat, and an error
       response inside a read burst while another ID interleaves was not
       tested.
     - medium
     - A run fails when no beat was interleaved unless its case declares
       none, and the port monitor must agree with the memory model. New
       cases keep reads of several IDs open and place the error beside an
       open burst of another ID.
     - ileave_rows, ileave_err_slverr, ileave_err_decerr and the other
       interleave modes in both simulators. make interleave-sweep runs
       them over more seeds outside CI.
   * - A22
     - A waiver of M12 rested on a port proof whose harness was not seen
       to fail, and at depth 1 a change that shows a clock later gives no
       counterexample.
     - low
     - M12 is proven equivalent at depth 2, and its proof fails on the
       control rows M13 and M17 (EQUIV_CONTROL). A harness must be seen to
       fail before its proof is trusted (Cupar-NPU Mutants, section 1.3).
     - make mutants-equiv EQUIV_IDS=M12 EQUIV_CONTROL=M13,M17.
   * - A23
     - M15 and M52 mutate the same line, so two rows of the mutant table
       are one mutant.
     - low
     - None. The case is given in Cupar-NPU Mutants, section 2.3.
     - make mutants in .ci/run of the release (both killed).
   * - A24
     - The reduced proof of cpr_mpa_seq found the designs different at
       o_step[4]. Bit 4 of the clamped diagonal, the step descriptor's row
       and lane counts, the segment's diagonal step and bits of the group
       limits, the row counts and the diagonal base were flops that copy
       other flops or hold constants, which synthesis joins or drops while
       the RTL lets them power up to any value. The difference shows only
       before the first step.
     - low
     - Those bits are formed from the flops that they equal.
     - make equivalence-reduced (cpr_mpa_seq equal), test-unit-core.
   * - A25
     - The reduced proofs of cpr_ppa_in and cpr_ppa_fetch ended undecided.
       The beat counter of cpr_ppa_in stays at zero when a row has one
       beat, and the done flag of the fetch's last row step is never set.
     - low
     - The counter is kept only when a row has more than one beat, and the
       flag is removed.
     - make equivalence-reduced (both equal), test-unit-acc,
       test-unit-core, test-unit-func.

5 Findings of the Release Review
================================

A review of the tree that closed the area and closure review found the
cases below before the release. The last column names the runs of the
release commit (README, section 5) that cover each row.

.. list-table:: Release review
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - make synth missed 2,220 ps in its path report by 114.1 ps at 136
       endpoints in five groups: the table-engine lane's weight select
       ahead of its residual products, the accumulator loader's write
       slot selecting a passed row for all 32 lanes, the PPA fetch's
       request address added after the step decode, the tile walker's
       segment decode, and the PPA lane's b operand feeding both halves
       of its product.
     - high
     - Each decision moved one register earlier. The weight alignment is
       registered one-hot, the loader keeps a one-hot slot select and pass
       flag with a copy for every eight lanes (and the accumulator its
       buffer select), the fetch keeps the next input and combine
       addresses in registers, the walker decodes the next segment's last
       row, lane group and counts a cycle ahead, and each half of the
       lane product has its own copy of the b operand.
     - make synth, in which the five groups pass. The table-engine
       residual is formed at the width of a knot times 2^12, and the
       fetch's record valid is a register. The path report's remaining
       miss is given in Known Issues, section 3, and the paths into the
       accumulator buffer macros are taken up in D1.
   * - B2
     - The rescale operand waited six stages in each of the 16 lanes of a
       core, 6,144 flops in the design, because the input stage presented
       it with the value.
     - medium
     - The input stage keeps a copy of the tile's rescale slice, held while
       the tile's beats pass, and picks the operand from it in the cycle
       before the multipliers take it. The last beat of the next tile
       waits for the copy unless both tiles pick the same values.
     - test-unit-acc, test-unit-core, the pp_tile cases of small tiles
       with distinct vector values (make test, both simulators), make
       layer-top-layer_prefill and make synth.
   * - B3
     - Coverage ran outside CI, in a second build of every testbench.
     - medium
     - The Verilator testbenches of make test carry the counters, each test
       keeps its own counts, and make coverage-check in .ci/run fails
       below 90 % of lines or branches, on an unreached cover point and on
       a test without counts.
     - .ci/run (make test and make coverage-check).
   * - B4
     - The routed netlist of make pnr was proved against its synthesized
       netlist only, because make pnr synthesizes its own flat netlist and
       the module proofs cover another one.
     - medium
     - make pnr lays out the hierarchy of module netlists that make
       equivalence-reduced proved, after a check of every part against its
       proof and hash. equivalence-routed-synth checks that the netlist the
       layout read has the hash of that hierarchy, and
       equivalence-routed-layout proves the routed netlist equal to it.
     - make equivalence-reduced, make pnr, make equivalence-routed.
   * - B5
     - Literal widths stood where names were required in the table-engine
       lane and table view, cpr_npu, cpr_mpa, cpr_dma and the PPA walker.
     - low
     - Named from the packages or local parameters, also in the MPA and DMA
       submodules, cpr_core, the register block, the command unit, the
       reduction and tensor units, the accumulator and the PPA. The
       netlists of every module that changed are the same before and
       after, byte for byte (make synth-unit-MODULE).
     - make lint, make elab, make test. The widths left are listed in
       Known Issues, section 4.

6 Findings of the Clock-Boundary Review
=======================================

A review of the release found that the miss of the path report at
450 MHz was structural, and the items below were taken up as one design
change. The last column names the runs that cover each row, whose figures
are in the README, section 5.

.. list-table:: Clock-boundary review
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - 552 endpoints of the path report were the read-address pins of the
       accumulator buffer macros. The path started at the PPA fetch's read
       slot, formed the PPA input stage's ready, entered the accumulator
       as the drain ready and decided the drain hold, which re-read a row
       while its beat was not taken, because the beat came straight from
       the RAM read port. It crossed two units and ended on a gate driving
       23 macro pins.
     - high
     - The drain has a skid register of one beat. The read is formed from
       the accumulator's own registers: the next beat, or the beat on the
       read port again while the skid is full. The ready only sets the
       skid's valid flag and the row and buffer release. A tile still
       drains in 64 cycles.
     - test-unit-acc (rate tiles fail on any bubble), test-unit-core (every
       rate case at its release figure), the top-level TMATMUL and POST
       cases in both simulators, make synth (no path from the PPA to an
       accumulator macro pin), make pnr-cpr_acc.
   * - D2
     - The PPA fetch's done flags reached its next input address through
       the step decode (10 endpoints). Once that was registered, the same
       decode limited the combine and rotary pointers, the request address
       and the job registers, by up to 165 ps.
     - medium
     - The input, combine and rotary pointers are formed a cycle late from
       registered flags of the job pop, the reads and the group end. The
       step pick starts from registered row flags (first row, first row of
       a rotary group, last row of the job) formed a cycle ahead.
     - test-unit-core (every log equal before and after), test-unit-func,
       the top-level POST, combine and rotary cases, make synth.
   * - D3
     - make pnr-cpr_ppa and make pnr-cpr_acc missed setup at WC by 40.7
       and 5.0 ps on paths from input ports through chains of hold
       buffers, which hold repair had added for a minimum input delay of
       zero.
     - medium
     - The unit constraints take a minimum input delay of 32 ps, the
       fast-corner clock-to-output time of the smallest flip-flop, because
       every unit input comes from a register of a neighbouring unit. The
       inputs from the chip's pins are checked at zero in the layout of the
       reduced top level. No edge register was added. One on the PPA's
       read response cost three mixed-tile core cases 2 to 6 % of their
       rate, and the accumulator's row input comes from the MPA's registers
       and feeds the read-modify-write loop, which a register would
       lengthen by a cycle.
     - make pnr-cpr_ppa, make pnr-cpr_acc and the other unit layouts.
       cpr_gbuf does not route with the new constraints (Known Issues,
       section 3).
   * - D4
     - The other macros of the design were checked for signals that reach
       their pins from another unit in the same cycle. The command buffer's
       read enable came from the decoder's ready and the abort decision,
       and the read addresses of the command buffer and the reduction
       unit's contexts, the PPA write queue's read enable and the
       accumulator loader's write enable are still reached from input
       ports.
     - low
     - The command buffer reads whenever it holds a command, so its read
       enable comes from its own count. The rest are kept and listed with
       their slack in Cupar-NPU Synthesis, section 4.4. The gbuf banks take
       every pin from their own registers.
     - make synth (slack of every macro pin group).
   * - D5
     - With the skid register of D1 in place, the path report failed on
       the command unit's job ring into the buffer's valid, the
       accumulator lane's zero check ahead of its exponent difference, the
       table-engine lane's shift, slope product and first sum, and the
       reduction unit's word maximum.
     - medium
     - Each stage is shortened without a change of latency: the buffer
       read enable above, both exponent differences formed beside the zero
       check, the shift decoded a stage earlier, the slope product split
       into two halves, four bits of the first sum moved a stage later, and
       only the low byte of a word maximum normalized.
     - test-unit-acc, test-unit-lut, test-unit-red, test-unit-func,
       test-unit-cmd and make synth. The path report's remaining miss is
       given in Known Issues, section 3.

7 Findings of the Floating-Point Review
=======================================

The MXFP8 and MXFP4 elements change the architecture, so the plan for them
was reviewed before the specification was written, by working cases through
it. The findings are below, with the model tests and the runs on the
design that cover each. The formats are specified in sections 3.4 to 3.7
of the interface specification and built in every engine that reads or
writes a block tensor.

.. list-table:: Floating-point review
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - Q = [448, 0.5, 0, ...] and K = [0, 448, 0, ...], both MXFP8 at block
       exponent 0. On the MXINT8 grid of 448 (step 4) the 0.5 rounds to 0,
       so the array gives 0 where the exact block product is 224. An MXFP8
       block reaches the array no finer than MXINT8 would.
     - high
     - No change. An exact MXFP8 product needs an alignment per product and
       a product tree about 75 % wider in every MAC, about 15 % of the cell
       area for one MXFP8 operand, and splitting rows into exact integer
       slices halves the rate. The array stays exact for the integer blocks
       it receives, and the rounding of an MXFP8 block onto its grid is
       specified bit for bit with its bound (section 3.6). MXINT8 stays the
       recommended activation format.
     - Model tests test_fp_formats (grid rounding of every E4M3 code at
       each binade of the block maximum, with the bound) and test_fp_engines
       (this block pair gives 0). On the design, the core case
       core_fp8_spec_pair (make test-unit-core) and the top-level case
       fp_mm_corners in both simulators (make test) run the pair and give
       0.
   * - F2
     - IN0 MXFP8 at X = 127 holding -448 against IN1 MXINT8 at 127. Read as
       an MXINT8 requantization the converted exponent 129 does not fit,
       and as an 8-bit adjustment 127 + 2 + 127 wraps. An MXFP4 block at
       X = -128 needs -129.
     - medium
     - X is kept as stored and the converter gives an adjustment (kmax - 6,
       or -1 for MXFP4). Operand exponents are 9 bits and product
       exponents and the doubled exponent of a sum of squares 10 bits, and
       the accumulator and the reduction unit round to FI32 with
       saturation.
     - Model tests test_tmatmul_exponent_extremes and
       test_reduce_sum_of_squares_at_the_exponent_limits (blocks at
       X = 127 and X = -128 in the new formats, against each other and
       against MXINT8). On the design, core_fp8_edge (make
       test-unit-core), the accumulator vectors at product exponents from
       -286 to 258 (make test-unit-acc), the MXFP8 REDUCE commands at
       X = -128 and 127 (make test-unit-red) and the top-level cases
       fp_mm_corners and fp_reduce_corners in both simulators.
   * - F3
     - A PPA block whose maximum is 1.9 x 2^b, written with X = b - 8,
       saturates to 448 (7.9 % low), and so does every maximum whose
       significand is above 1.8125, about one block in seven.
     - medium
     - X is the smallest exponent at which the unmasked maximum rounds to
       at most 448, in the PPA and the TMU alike (section 3.5). The
       floating-point decoder layer was run in the model before the RTL,
       and its residual stream stays MXINT8 because an MXFP8 one misses
       the cosine target (section 3.7).
     - Model tests test_fp_formats (maxima of 1.75, 1.8125, 1.9 and 1.99
       times a power of two). make layer-cosine on both configurations.
       On the design, the requantizer testbench (make test-unit-requant,
       the four maxima at every binade), the V append rows of make
       test-unit-tmu, and the top-level case fp_post_corners (the four
       maxima at 11 binades through POST) in both simulators.
   * - F4
     - A TMATMUL with the causal init and MXFP8 output, or an FI32 POST
       input holding mask codes, wrote each masked score as -448 x 2^X, and
       after the exponential 100 masked keys took about 29 % of a row's
       probability.
     - medium
     - MXFP8 has a mask code, 0xFF. A mask code is always written as 0xFF
       and reads as the mask where the input is marked as masked.
     - Model tests test_fp_engines (causal scores written as 0xFF, a
       masked MXFP8 POST input). On the design, core_fp8out_causal (make
       test-unit-core), the masked POST cases of make test-unit-ppacore
       and the top-level case fp_softmax_causal (the first causal token and
       queries that see no key, through REDUCE max, exp and REDUCE sum) in
       both simulators.
   * - F5
     - A host MXFP8 tensor holding 0x7F or negative zero, moved by a TMU
       copy and stored by the DMA, makes the NPU write a code that no
       conversion writes, so a check taken from the conversion rule fails
       on correct hardware.
     - low
     - No conversion writes 0x7F or negative zero, and copies, zero fill
       and stores carry every code unchanged (section 3.4).
     - Top-level cases tmu_copy_all_codes and tmu_reduced_copy_all_codes
       (every byte code through a DMA load, a TMU copy and a DMA store,
       compared word for word) and fp_store_all_codes (the codes read by a
       TMATMUL and stored unaligned with strobes), in both simulators
       (make test).

8 Findings at the Ports of the Release
======================================

The faults below were shown at the top-level ports of the release, each with
its input and the outcome that the specification gives. Each fix is
specified in the interface specification (sections 6.1, 6.4, 7, 8 and 9).

.. list-table:: Port faults
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A write to RING_r_FETCH with PSTRB 0b1100, 0b0001, 0b0010 or 0b0000
       loaded all of PWDATA[15:0] into the pointer.
     - low
     - The strobed bytes are merged into the pointer that the register
       reads, and a write that strobes neither byte loads nothing.
     - Register mode of the top-level testbench on both builds in both
       simulators (partial strobes on every RW register), and
       test-unit-csr.
   * - P2
     - The host disables a ring while its job A runs and job B of the ring
       has been fetched ahead. B started once A had completed and wrote
       memory that the host had taken back. The rewind of the fetch
       pointer after a fetch error of a job not started moved the pointer
       back over slots it had reported.
     - high
     - A job has started once its JOB reaches issue, and the fetch pointer
       counts only the commands of started jobs. A JOB of a disabled ring
       is dropped with the later commands of its ring, and the ring is
       fetched again from the fetch pointer once it is enabled.
     - Top-level cases ring_disable_ahead and ring_refetch_skip with their
       reduced counterparts in both simulators, and the directed tests and
       the fetch pointer monitor of test-unit-cmd.
   * - P3
     - With i_rst_n low at one edge only, RREADY, BREADY, the sync request
       and the AXI valids of before the reset were offered in the cycle
       after it, because the outputs were gated with the input alone while
       the units leave reset after it.
     - high
     - Each output is gated with the input and with the reset of the block
       that drives it, and the units are held in reset for at least two
       cycles, so that their assertions see a clean state at release.
     - Mode reset_short on rand_s1, sync_pair and reduced_mm in both
       simulators, with the port monitor's checks of the first cycles
       after every reset.
   * - P4
     - With the ring disabled, the host writes its base, size or fetch
       pointer while a job of the ring is still being fetched ahead, or
       while a job of it runs. The fetch went on from the new position as
       part of the old job.
     - medium
     - Those writes are refused while a job of the ring runs. An accepted
       write drops what was fetched of the ring and its fetch in progress,
       as a dropped job does.
     - test-unit-csr (writes in every enable and running state) and the
       mid-fetch tests of test-unit-cmd.
   * - P5
     - Jobs of a ring are fetched ahead while a job of the other ring runs,
       and the ring moves twice before they reach issue (a drop at issue
       and one fetch pointer write, or two writes of its base, size or
       fetch pointer). The commands fetched before the moves ran. A job
       fetched behind the dropped one ran ahead of it and again after it,
       and a job ran although the host had moved the fetch pointer past
       it, because a moved ring was marked by one bit that two moves
       returned to its old value.
     - high
     - The command processor counts the commands between the fetcher and
       issue. A move of a ring sets the ring's count to the commands then
       in flight, each command leaving issue takes one off, and a JOB of
       the ring is dropped while its count is not zero.
     - Top-level cases ring_move_drop_load, ring_move_two_loads,
       ring_move_base_load, ring_move_byte_load, ring_move_base_only and
       ring_move_size_only with their reduced counterparts in both
       simulators, the position-write checks of test-unit-csr, test_ahead_drop_load,
       test_ahead_loads and the random test_ring_moves of test-unit-cmd,
       and the proof cmd_stale of make formal.
   * - P6
     - After a ring move, the host writes a new job at the slots of a job
       fetched before the move, and a body read of the new job fails. The
       older stale JOB reached issue first and took the new job's fetch
       error, so the new job started without the commands that failed and
       issue waited for them.
     - high
     - The fetcher numbers the JOBs it pushes, and a fetch error carries
       the number of its job's JOB. Issue counts the JOBs it takes, so an
       error is held for, waited on by, or taken as the abort of exactly
       the JOB of its own number (finding P7). An older stale copy is
       dropped and leaves the error to its job.
     - test_error_behind_stale_copy and test_two_errors of test-unit-cmd
       and test-unit-reduced-cmd, and the stale reference monitor of
       tb_cmd, which runs in every test.
   * - P7
     - Job F of a ring is fetched ahead while a job of the other ring runs,
       and a body read of F fails. The host clears and sets the ring's
       enable, F is fetched again and the read fails again. Issue held one
       error of a job not started and matched errors to JOBs by ring and
       job start, so F's first JOB waited for the second error, which
       waited for the held one to be logged, and issue stopped. The same
       stop followed with the ring moved after the second error, and with
       an error of the other ring whose JOB was fetched ahead of F's.
     - high
     - Errors are matched to JOBs by number (finding P6). A body error
       belongs to the JOB that the fetcher pushed last, because fetch
       reads return in order on one ID and an error discards every later
       read, so a held error is always older than a waiting one and its
       JOB reaches issue first. The matching compares flops only, which
       also took it off the paths from the issue stage into the decoder's
       stage enables.
     - test-unit-cmd-ferr-twice, -ferr-move-after and -ferr-other-ring in
       both builds, and the top-level cases ferr_twice_ahead and
       ferr_reduced_twice_ahead in both simulators.
   * - P8
     - Job J runs and a body read of J fails while J's DMA reads are
       outstanding, so the abort waits. The host sees the ring disabled
       and clears and sets its enable before the abort ends. The fetcher
       had rewound the ring's pointer to J's start and cleared the stopped
       state at the enable, so it read J again, RING_r_FETCH moved back
       without a host write, and the copy of J ran or issue stopped.
     - high
     - A fetch error that issue takes as the abort of the running job
       holds its ring out of fetch selection until the end of that abort,
       when the skip moves the ring's pointer past the job. The host's
       enable still clears the stopped state, so fetching resumes at the
       job's end (specification, section 7).
     - test-unit-cmd-ferr-reenable, -ferr-reenable-again and
       -ferr-reenable-first in both builds, and the top-level cases
       ferr_reenable_abort and ferr_reduced_reenable_abort in both
       simulators.
