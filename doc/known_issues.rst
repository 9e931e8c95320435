.. ============================================================================
.. known_issues.rst  Open items, failing tests and missed targets
.. ============================================================================

############
Known Issues
############

Every open item of the design is listed here with its reason: features not
built yet, tests that run and fail, targets that are missed or not measured,
and weaknesses found by review. Tests listed here run in ``make test`` and are
reported as XFAIL, so that they do not stop the run while staying visible.

1 Features Not Built
====================

The features below are specified but not built. The decoder rejects every
command that needs them as unsupported (error cause 4), which aborts the job.

.. list-table:: Features not built
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - POST, REDUCE and table load
     - The PPA stages between input and requantization are pass-through
       placeholders. cpr_lut and cpr_red do not exist.
   * - SYNC commands and sync ports
     - The sync ports stay idle: o_sync_out_req and o_sync_in_ack are low,
       so inbound signals are never acknowledged. The counters are readable
       and writable over APB. The outbound-queue-empty status bit is not
       defined yet.
   * - Region scoreboard
     - Not built. Programs separate every gbuf hazard with a FENCE. The
       decoder computes the region sets, and its unit test checks them.
   * - TMATMUL segments 2 and 3, causal-mask and partial-sum init, bias,
       rescale, rotary, function and combine stages
     - Decoded and rejected as unsupported.
   * - Decoder-layer run, MAC-utilization and decode-step performance runs
     - Not written. They need POST, REDUCE and the scoreboard.

2 Failing Tests
===============

The tests below run in ``make test`` and fail.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - sb_chain, sb_war, sb_waw, sb_tmu, sb_decode (test-top, also with
       backpressure, and test-top-sim2)
     - Their second job has no FENCE and needs the region scoreboard, which
       is not built. Every one of them gives wrong data without it, and the
       same programs with a FENCE at each hazard pass.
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
     - Not shown. make synth meets 2,220 ps by its layout estimate (+67 ps)
       but misses by 364 ps in its path report before repair: DMA read
       issue paths from the AR ready and quiesce inputs, the MPA operand
       fan-out (-161 ps) and the DMA row address add (-54 ps). Two rounds of
       RTL fixes closed the accumulator, requantizer, register-block and
       command-processor paths. Place and route has not been run, so no
       sign-off figure exists (doc/synthesis.rst).
   * - MAC utilization of at least 85 % (128x1024 by 1024x1024, both cores)
     - Not measured. The run is not written.
   * - Read-bus occupancy of at least 90 % (1x2048 by 2048x2048)
     - Not measured. The DMA unit test measures 1.000 R-channel occupancy
       on a long load with 180 cycles of latency (test-unit-dma).
   * - Table functions below 0.1 % mean absolute percentage error
     - Not measured. The table engine is not built.
   * - MAC arrays and accumulators at least 55 % of cell area, table engine
       and reduction unit at most 6 %
     - 56.12 % for the MAC arrays and accumulators in one synthesis snapshot
       (make synth, doc/synthesis.rst). The second figure cannot be measured
       until cpr_lut and cpr_red exist, and they will lower the first.
   * - 90 % line and branch coverage
     - Measured on the unit testbenches by make coverage (doc/coverage.rst).
       Not part of CI yet. The test plan's cover points are not written.
   * - Formal proofs, place and route, equivalence, gate-level simulation
     - Not run.
   * - CI time aim of ten minutes
     - Met: .ci/run took 6 min 8 s on a clean clone with 8 cores, mutants
       included. On a machine with two cores it will take about four times
       as long.

4 Weaknesses
============

The weaknesses below were found by review, by the protocol models or by the
helpers' probes, and are open.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - FI32 output at K = 2
     - The PPA writes 128 words a tile on one port against 64 cycles of
       compute, so the array runs at 0.59 rows a cycle. The specification
       allows FI32 output at eight values a cycle.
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
       designated-ring rule as jobs with WAIT. Found by reasoning, not
       model-checked.
   * - DMA mutant rows
     - The eight DMA rows (M25 to M32) are not in CI. Six are killed by
       test-unit-dma. M25 (default of the completion slot) and M29 (in the
       row walker) survive, and the two waivers that the specification
       allows are taken by M07 and M12. M25 changes the tag on a cycle
       without a completion and is probably equivalent at the ports; no
       proof has been run. M29 needs analysis and a test.
   * - Command-processor line coverage
     - 87.8 % of lines in an early measurement (make coverage), below the
       specification's 90 %. doc/coverage.rst lists the holes and the tests
       that would reach them.
   * - Protocol-model run time
     - The abort configuration of the issue model ran for up to 221 s of
       its 300 s limit on a loaded machine (make model).
   * - V append of blocks near exponent -128
     - Section 3.3 gives a block whose non-zero values all round to zero
       the exponent Emax + 16, not -128, so an append into such a block can
       write an all-zero row with the exponent -112. Section 3.1
       says an all-zero block produced by the NPU carries -128. The tensor
       unit and its testbench's reference follow section 3.3. The two
       sections should be reconciled.
   * - Tensor unit moves that meet earlier moves
     - A move waits until no earlier move that is still writing has a
       destination tile that meets its source or destination tile. Moves
       that share a tile (a stride below the tile size) therefore run one
       at a time. This costs rate only, and the rate check covers
       disjoint tiles alone (test-unit-tmu).
