.. ============================================================================
.. design_review.rst  Review findings against the architecture
.. ============================================================================

####################
Design Review Record
####################

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the clock, throughput, area and simulation
budgets. Each finding below was shown with a failing case, and the
architecture was changed to remove it. The last column names the test or run
that covers the finding, or says that none exists yet.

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
       ring only. Only the running job and the next are prefetched.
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
     - The table engine stays at 16 lanes. The schedule staggers the cores.
     - cpr_lut's unit test checks the 8 and 8 sharing of two ports
       (test-unit-lut). fn_two_cores (make test) runs both cores with a
       fused exp on the engine, 7.879 and 7.858 values a cycle.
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
     - Tables sized by the model (make lut-mape, 2,064 bits). make synth
       gives 8.98 % for the table engine and both reduction channels
       (13,143.2 and 6,114.4 um2), a miss listed in doc/known_issues.rst.
   * - R11
     - With one operand per read port the streamed port needs 103 % of its
       cycles, and loading the whole input first costs about 5,000 cycles.
     - medium
     - The two read ports of a core form one fetch engine for both operands.
       The schedule slices N and starts after the first tiles land.
     - Core case core_rate: one streamed row a cycle with MXINT4 weights
       (test-unit-core). make perf-mac measures 89.42 % MAC utilization.
   * - R12
     - The long target runs may not fit the CI time aim.
     - medium
     - The simulator rate is measured and the suite sized from it. Long runs
       are separate make jobs.
     - README, simulator rate figure.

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
       Passed as built.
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
the cases below. Each was fixed at its cause; the last column names the run
or test that covers it.

.. list-table:: Code review
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - make synth missed 2,220 ps by 364 ps: the AXI AR ready and the stop
       request drove the DMA read-slot selection, the streamed operand
       register of cpr_mpa_array drove 128 multiplier inputs after
       synthesis merged its copies, and the DMA row address add was one
       40-bit stage.
     - high
     - AR channel behind a two-entry register slice, stop request
       registered (one more cycle of quiesce latency, section 9 of the
       interface specification), keep attribute on the operand copies
       (doc/synthesis.rst), row address add split over two stages. Later
       paths of the command processor and the PPA lanes were shortened in
       two rounds each.
     - make synth; test-unit-dma and the quiesce and reset modes of
       test-top. The remaining miss is listed in doc/known_issues.rst.
   * - C2
     - The MAC-array share counted only cpr_mpa_array and cpr_acc, with
       most of the design still to come.
     - medium
     - The cells that count are stated in doc/synthesis.rst (cpr_mpa_array,
       cpr_mpa_stat, cpr_acc); make synth prints that share and the narrow
       one, and fails if its report section is missing.
     - make synth. The 55 % target is missed (doc/known_issues.rst).
   * - C3
     - The waiver of M07 did not stand: the fault lowers the MXINT8 x
       MXINT8 rate at K = 2 from 0.945 to 0.919. M25 and M29 survived
       without analysis, so the DMA rows were not in CI.
     - medium
     - Core case core_rate_k2_i8 checks the rate against the fetch bound
       0.9411 derived in doc/mutants.rst. M25 proven equivalent at the DMA
       ports with the completion tag masked by its valid, M29 by
       k-induction. The other DMA rows run in CI.
     - make mutants; make mutants-equiv.
   * - C4
     - In the reduced build cpr_cmd_issue read the ready of core queue 1 of
       a one-entry array, which gives x in simulation.
     - low
     - The core queue is selected by comparing the core bit with each core
       number.
     - make lint and make elab on the reduced build (no warning);
       test-unit-reduced-cmd.
   * - C5
     - The FI32 output at K = 2 (0.59 rows a cycle) and the MXINT8 x MXINT8
       rate at K = 2 (0.945) were not stated as open.
     - low
     - Both are listed in doc/known_issues.rst with their figures (FI32
       output at K = 2 is now 0.5000, the specification's eight values a
       cycle). Their cost in a decoder layer has not been measured.
     - core_rate_k2 (XFAIL) and core_rate_k2_i8.
