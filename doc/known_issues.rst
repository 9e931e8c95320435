.. ============================================================================
.. known_issues.rst  Open items, failing tests and missed targets
.. ============================================================================

############
Known Issues
############

Every open item of the design is listed here with its reason: tests that
run and fail, targets that are missed, checks that were not run and
weaknesses found by review, by the models or by probes. Tests listed here
run in their make target and are reported as XFAIL, so that they do not stop
the run while staying visible. Each figure names the make target that
measured it. Figures of synthesis, layout, gate-level simulation and
equivalence are of commit 87ad78f, and the others of the CI run that the
README names, unless another commit is named beside them.

1 Features
==========

Every command class and feature of release 1.0 is built, and the MXFP8 and
MXFP4 elements are built in every engine that reads or writes a block
tensor (sections 3.4 to 3.7 of the interface specification). The other
later features of the requirements are not built: 2:4 structured weight
sparsity, KV compression on append, a paged KV cache and partial-sum
exchange between NPUs.

No well-formed command is rejected as unsupported, so this build never logs
error cause 4 (section 8 of the specification). The decoder's unsupported
path is kept for commands that a build does not carry, and no test can reach
it.

2 Failing Tests
===============

The tests below fail.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - core_rate_k2 (make test-unit-core)
     - Its MXINT8 x MXINT8 command reaches 0.9446 MAC rows a cycle against
       the test's 0.99. A K step needs 33 + 33 operand words and the two
       read ports give 64 words in 32 cycles, so the rate cannot pass 0.97
       with one-word ports (doc/mutants.rst, section 6). Its MXINT8 x
       MXINT4 command reaches 1.0000, which shows that the drain is hidden
       at K = 2.
   * - core_rate_k2_fp8 (make test-unit-core)
     - The MXFP8 counterpart of core_rate_k2, failing for the same reason.
       An MXFP8 tile takes the words of an MXINT8 tile, so its MXFP8 x
       MXFP8 command reaches the same 0.9446 MAC rows a cycle and its
       MXFP8 x MXINT4 command the same 1.0000.

3 Targets Missed
================

The targets of the specification below are missed.

.. list-table:: Targets
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - 450 MHz at the ASAP7 slow corner, unit layouts
     - Nine of the ten full-size units meet 2,220 ps in layout at both
       corners (make pnr-UNIT). cpr_gbuf, whose RTL is unchanged since
       commit 9da95a1, does not route with the minimum input delay of
       32 ps that the unit constraints take. The router leaves 122
       violations over the bank macros, and with wider macro halos global
       routing runs short of tracks. Its layout with a minimum input delay
       of zero passed on commit 9da95a1 (doc/synthesis.rst, section 6.3).
   * - 450 MHz at the ASAP7 slow corner, path report of full-size
       synthesis
     - Missed by 58.8 ps at 8 endpoints (make synth): 3 registers of the
       APB read data (cpr_csr prdata_r) from the reset input, 2 of the
       requantizer (cpr_ppa_requant part_r from shift_base_r) and 3 of the
       fetcher's burst sizes (cpr_cmd ring_burst_r from ptr_r, -5.2 ps).
       The report times the netlist before any repair, and paths near the
       limit move by up to about 100 ps between runs on unrelated RTL
       changes (doc/synthesis.rst, section 4.3). The RTL of commit 98184e6,
       which differs from this one in one gate of the command unit's issue
       stage and in the reduction unit's busy flags, met the report with
       +3.5 ps and no failing endpoint. Adding that gate moved the worst
       path to the reduction unit's owner select into the PPA's fetch
       (-73.1 ps, 53 endpoints), and the busy flags in flops that took that
       path off brought the present figure. The layout estimate of the same
       run meets the clock by 168 ps, and the units on the failing paths
       meet it in their layouts (make pnr-UNIT).
   * - MAC arrays and accumulators at least 55 % of cell area
     - Missed: 44.90 % for cpr_mpa_array, cpr_mpa_stat and cpr_acc
       (92,477.1 um2 of 205,951.0 um2), and 36.85 % for cpr_mpa_array and
       cpr_acc alone (make synth). For 55 % at the present area of the
       counted units the rest of the design would have to come to
       75,663 um2, against 113,474 um2 now. The post-processing arrays of
       the two cores hold 59,530.6 um2 of it, because each of their 32
       lanes keeps a 24 x 24 rescale multiplier, a 24 x 9 multiplier, two
       FI32 adders and three rounding units to round where the
       specification rounds. Rounding fewer times would change the
       specification's arithmetic.
   * - CI time aim of half an hour
     - Missed. .ci/run passed on a clean clone with an empty HOME in
       45 min 38 s on commit 794175d, alone on the machine of 8 cores. It
       holds lint, elab, 618 passing tests of make test with coverage
       counters and the coverage summary (about 30 min together), and make
       mutants (67 rows in 936 s) with make formal (127 s) beside it. Most
       of make test is the top-level cases in the first simulator, about
       236 runs of 5 to 170 s each at full size, and their testbench is
       compiled without optimization, because at -O1 on the fast code its
       largest generated file had not compiled after 15 minutes.

4 Checks Not Run
================

The checks below were not run, or ran only in part.

.. list-table:: Checks not run
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Reason
   * - Layout of the full-size design
     - Too large for the flow in one piece. The units are laid out alone
       (make pnr-UNIT) and the reduced top level whole (make pnr), so the
       paths between full-size units, the top-level logic and the clock
       tree of the full design are not laid out. A path that crosses two
       units is checked against the port budget at each end only.
   * - Full-size netlist in simulation and proof
     - Neither simulated nor proved. The gate-level runs and proofs use the
       reduced build, and make equivalence proves four units of the full
       size module by module.
   * - Routed unit netlists
     - Neither simulated nor proved.
   * - KLayout DRC of the GDS
     - Not run. A run on cpr_csr gave no result in 25 minutes, so the DRC
       figures are the router's alone.
   * - Timing with cell and wire delays in simulation
     - No SDF simulation was run.
   * - Formal proofs
     - make formal proves the FIFO, the region scoreboard, the sync counters,
       the gbuf arbitration and returns and the stale command flags,
       unbounded, the gbuf at the reduced size with its bank data
       abstracted. The stale flags are proved alone, for two rings, with
       the fetcher's and buffer's side assumed and their own assertions
       not proved. The DMA tracker, fetch, decoder and engines have no
       proof (doc/formal.rst, section 4). The planted faults of the FIFO,
       scoreboard, sync and gbuf proofs were applied by hand on commit
       e2e65eb, and no make target repeats them. The fifo--depth3 fault
       ended in an error of the proof tool and is not counted as caught
       (doc/formal.rst, section 3).
   * - Equivalent mutant rows
     - The harness of M25 was never run against a killed row, and the proof
       of M47 covers the write queue at depth 32, not the full build's 64
       or the reduced build's queue of flops (doc/mutants.rst, section 5).
   * - Literal widths
     - In cpr_csr, the command unit, the DMA package, the reduction unit
       and the tensor unit, declarations, ports and casts take named
       widths. Numbers remain there in the widths of enumerated types, in
       the packed command layouts of cpr_cmd_pkg, which follow the command
       encoding, and in bit selects, such as the opcode and job length that
       the command fetch, issue and decoder take from the raw command, the
       register fields of cpr_csr and the four-bit pad of the block check
       in the DMA package. The ACC, the PPA, the MPA issue stage and
       cpr_lut size their buffers, queues and counters by ACC_BUFS,
       AUX_TABLES and local parameters. Literal widths remain in the value
       constants of the PPA package and input stage (the zero exponent, the
       unit scale and the masked element code) and in the two-entry room
       check of the PPA events (ev_room). The drain queue of cpr_acc, the
       free-row checks of the MPA issue stage and the phase counter of
       cpr_ppa_share are written for two buffers or two cores, so changing
       ACC_BUFS or NUM_CORES alone would not rescale them. The fetch and
       stream logic of cpr_mpa is written for two read ports, so changing
       OPA_PORTS alone would not rescale it either.

5 Weaknesses
============

The weaknesses below are open.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Decoder layer schedule
     - The layer's program (dv/model/gen_layer.py) is not tuned. Its matrix
       products come to 452,984,832 MACs for the 128-token layer, which the
       two arrays could take in 221,184 cycles. On each core the
       attention of a head is a chain of six commands, each reading the
       output of the one before, and in the FFN the gate command of each
       chunk reads the up command's output through its combine, so the
       arrays idle while a command waits for its predecessor. The causal
       scores are computed for every key, masked ones included.
   * - Partial-sum preload below K = 6
     - The preload shares the PPA's read port, where the PPA goes first, so
       the preload is hidden from K = 6 on (core_preload_pp_k6, 1.0000
       streamed rows a cycle). Below K = 6 the specification gives no rate.
       The preload command reaches 0.7483 at K = 4 and 0.9195 at K = 5
       where the port would allow 0.7574 and 0.9467, 0.7215 at K = 3
       without PPA operands where it would allow 0.75, and 0.8994 at K = 4
       with the PPA read port ready in 98 % of cycles where it would allow
       0.98 (make test-unit-core). The loader's four slot rows are taken in
       order, and a row that arrives after the lanes have taken the
       buffer's write port waits until it is passed, so the reads stop.
   * - FI32 output and rotary at K = 2
     - The PPA writes 128 words a tile on one port, eight values a cycle as
       specified, against 64 cycles of compute, so the array waits for the
       drain. core_rate_k2_fi32 and core_rate_k2_rotary measure 0.50 to
       0.55 streamed rows a cycle against a bound of 0.495. From K = 4 on
       both keep 1.0000 (make test-unit-core).
   * - Short tiles with a rescale slice
     - The input stage holds its copy of a tile's rescale slice for five
       cycles after the tile's last beat, and the last beat of the next
       tile waits for it unless both tiles pick the same values. Tiles of
       one or two rows with a rescale vector therefore take at least six
       cycles each.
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
   * - Abort of a core with two started commands
     - Each started TMATMUL ends on its tile in progress, or on its first
       tile. Steps fetched past the closing tile are still read from the
       gbuf before the core goes idle.
   * - Shared table engine
     - The eight lanes give eight values a cycle to one core, and four to
       each when both use them. A PPA with a function keeps one route until
       its pipeline is empty.
   * - Table load start
     - A table load waits until core 0's PPA has finished every earlier
       command, and an abort does not stop a load that has started, which
       runs to its last word (at most 24 words).
   * - Table loads and lookups
     - The engine requires that no table word arrives while a taken lookup
       has not yet read the tables (two cycles), and that no lookup is taken
       while a table load is incomplete. Assertions in cpr_lut check both,
       and the table pseudo-region of the scoreboard orders them at the top
       level (fn_table_order). The function-stage testbench orders them
       itself.
   * - Warnings of the design-rule elaboration
     - make elab passes but warns that reads can pass the end of an array
       in cpr_fifo of six and of 12 entries, whose pointers wrap at the
       depth, and in cpr_lut of the reduced build, whose port index is the
       constant zero. No read passes the end, and the FIFO's wrap logic is
       covered by its assertions and its formal proof (depths 2, 3, 4 and
       8).
   * - Flop arrays over 4,096 bits
     - The MPA stationary double buffer (8,192 bits) and the DMA gbuf write
       queue (4,368 bits, two write ports) are held in flops. The synthesis
       script allows 8,192-bit flop arrays for these two.
   * - Sync rule for signal-only jobs
     - A job that only signals a waiting job on a peer must follow the same
       designated-ring rule as jobs with WAIT (specification, section 5.4).
       The rule is the host's and the design cannot enforce it. The sync
       model finds the deadlock without it (make model), and the top-level
       case sync_ring_rule covers jobs with WAIT only.
   * - Position writes that strobe no byte of the field
     - The specification does not say whether a taken write of
       RING_r_BASE_LO with PSTRB 0000, or of RING_r_BASE_HI or RING_r_SIZE
       with PSTRB[0] low, moves the ring. The design makes no load for
       such a write, and test-unit-csr allows a load of the unchanged
       pointer or none.
   * - Range check of a partial SIZE write
     - Section 8 of the specification refuses a SIZE value outside 1 to
       15 and does not say whether the check applies to the strobed bytes
       or to PWDATA. The register block checks the whole of PWDATA, so a
       write with PSTRB 0010 and PWDATA 0 is refused. test-unit-csr keeps
       PWDATA[31:4] at zero on SIZE writes and does not depend on it.
   * - Top-level ring moves by base or size
     - ring_move_base_only and ring_move_size_only write RING_0_BASE_LO and
       RING_0_SIZE with full strobes. No top-level case writes BASE_HI
       alone or BASE_LO with partial strobes while a job is fetched ahead,
       which test-unit-csr covers at the register block alone. The
       top-level testbench's walk of the expected interrupts reads the ring
       with the base and size of the case file and cannot follow a move,
       so the job that runs after a base or size write is found by its
       memory and beat checks, not by that walk.
   * - Sync with a peer reset in mid-traffic
     - sync_peer_reset_mid resets the peer model once, at an edge where the
       NPU's request waits for its acknowledge and the peer holds unsent
       signals. The NPU acknowledges every inbound request in the cycle it
       is presented, so no test holds an inbound request across the peer's
       reset.
   * - Burst formed in the cycle of a ring move
     - The fetcher may form a read burst of a ring in the cycle that the
       ring moves (a job dropped at issue, or a write of its base, size or
       fetch pointer), and it is still sent with the address from before
       the move, even on a disabled ring, where section 6.1 of the
       specification fetches enabled rings alone. Its data is dropped and an
       error response to it is not logged, so no command of it runs, but
       the old ring area is read once after the host has moved the ring.
       The random ring-move test of test-unit-cmd meets such bursts and
       allows them.
   * - High half of the activity counters
     - A carry into bits 47:32 needs 2^32 cycles, which no simulation
       reaches. The cases check that HI reads zero after LO and that LO
       advances by exactly the cycles between reads.
   * - Fetch error in a started job
     - abort_fetch_started and abort_fetch_queued accept either outcome of
       section 7 of the specification and check the state that the fetch
       pointer shows, because the outcome depends on timing. They accept
       any command index of the job in the error entry, although section 7
       gives the index of the command whose read failed, so a wrong index
       is not detected at the top level. The command unit's testbench
       checks the exact index (test_fetch_error in test-unit-cmd).
   * - Interleaved AXI read data
     - ileave_err_slverr and ileave_err_decerr fail unless an error beat
       comes while a burst of another ID is open, which depends on the
       design's timing and the memory model's random choices. In make
       interleave-sweep two of 16 error runs did not reach it, so a timing
       change can make them fail without a fault. err_axi_then_clean
       declares no interleaving, because its reads never overlap.
   * - Fetch skip of a descriptor being written
     - The fetcher must not mark with a skip a descriptor slot that is
       being written with a new job's head. The guard rests on a reading of
       the RTL, and no test reaches the case.
   * - Commands between fetch and issue
     - The stale command count of cpr_cmd holds up to IN_FLIGHT commands,
       set by hand as the buffer depth plus the decoder's four stages, and
       the JOB numbers that match a fetch error to its job are sized from
       it. A decoder stage added without raising it is caught only by the
       capacity assertions of the count and of the JOB numbers
       (a_job_window) in simulation.
   * - Tie of a log entry to its JOB in the command testbench
     - The fetch-error tests of tb_cmd tie an error entry to the last JOB
       that left issue up to four cycles before it. A design that logged
       a held error later than the next JOB leaving issue would fail those
       checks without a fault of section 7.
   * - Fetch pointer watch of the top-level fetch-error cases
     - The host reads RING_r_FETCH at each of its polls, about every 12 to
       15 cycles, so a pointer that moved back and forward again between
       two reads would be missed. The unit testbench checks the pointer in
       every cycle.
   * - Random streams that change with the build
     - A seed of the command testbench's random tests does not give the
       same stream in every build, because the order of events at one edge
       and the draws kept by the compiled code change with the build and
       its coverage counters. The reset test and the random fetch-error test
       add rounds until their cover goals are met, and a seed that found a
       fault in one build may not reach it in another.
   * - Order of fetch responses
     - A fetch error is matched to the JOB that the fetcher pushed last,
       which holds because every fetch read is issued on one AXI ID and
       returns in order. A change that spreads fetch reads over several IDs
       would break the match, and only the assertion a_err_last_job of
       cpr_cmd_fetch, in simulation, would show it.
   * - Tail of the fetcher
     - The fetcher sizes a burst from the ring's tail of the cycle before.
       This is correct because two APB writes are at least two cycles
       apart, and no assertion checks that spacing at the command unit's
       ports.
   * - SiLU below its minimum
     - The table engine's SiLU is not monotonic for x below -1.28. The
       sigmoid is constant over each 2^-12 step of x, so within a step the
       result can rise by up to 1.9 x 10^-4 of its value (specification,
       section 5.10.4).
   * - Function tables beyond the guide sizes
     - The SiLU table holds 128 residual slots (112 used), above the guide
       of 32 residual entries per function, because with 16 segments fewer
       knots missed half the MAPE limit.
   * - Function results outside the ranges
     - SiLU gives zero below x = -8, and exp, the reciprocal and the inverse
       square root are checked outside their ranges only at single points.
       The MAPE limit applies to the ranges alone.
   * - Tensor unit moves that meet earlier moves
     - A move waits until no earlier move that is still writing has a
       destination tile that meets its source or destination tile, so moves
       that share a tile run one at a time. The rate check covers disjoint
       tiles alone (test-unit-tmu).
   * - Port constraints in layout
     - Each unit is laid out with a minimum input delay of 32 ps, the
       fast-corner clock-to-output time of the smallest flip-flop, because
       its inputs come from registers of other units. The inputs from the
       chip's pins reach cpr_csr, cpr_dma and cpr_cmd without a register, so
       their hold is checked at zero only in the layout of the reduced top
       level (doc/synthesis.rst, section 6.1).
   * - Macro pins reached from another unit
     - The read address and enables of the command buffer and the reduction
       unit's contexts, the accumulator buffers' read address and write
       enable, and the PPA write queue's read enable and write data are
       reached in the same cycle from registers of other units. Each meets
       the clock in make synth with at least 352 ps of slack
       (doc/synthesis.rst, section 4.4).
   * - Burst checks of the DMA assertions
     - The sums of beat and AXI length in in_page and in_block of
       cpr_dma_pkg are eight bits wide in the full build (in_block also in
       the reduced build), so a faulty length that brings the sum to 256 or
       more wraps and passes the assertion. The lengths the DMA issues are
       below 16 by design.
   * - Abort bound
     - No test measures the abort time against the bound of section 7 of
       the specification. The abort cases report the cycles from the error
       response or the host abort to the interrupt, and check them only
       against the assertion of the issue stage, 8,192 cycles from the
       abort.
   * - Words outside the expected list of a core case
     - The core testbench compares only the words that a case lists, so a
       write to another word goes unnoticed except in core_fmt_pad4 and
       core_r8_fmt_pad4, which list the whole gbuf.
   * - Floating-point cases not in CI
     - The CI cases run no batched segments with floating-point operands
       and no function other than exp on an MXFP8 input. The decoder layer
       runs both (make layer-top-fp, outside CI).
   * - MXFP8 saturation in V append
     - The tensor unit does not build the saturation of an MXFP8 result to
       448 x 2^X, because no merged block can exceed 448 x 2^127. An
       assertion (cpr_tmu_rmw) checks that no MXFP8 result needs it.
   * - Requantizer latency
     - The requantizer's search keys take a stage of their own, which adds
       one cycle to the PPA's latency for every output format, MXINT8
       included. The rates are not affected (make test-unit-core).
   * - Register bits that repeat another bit
     - The requantizer's shift base (cpr_ppa_requant, shift_base_r) holds a
       top bit that equals the bit below it once loaded, and the V append
       (cpr_tmu_rmw) has one such bit in m_new_place_r and four bits of
       x_new_shift_r and x_old_shift_r that are zero once loaded. None has
       a reset. make synth joins or drops them, so they cost no area, but
       before their first load the RTL can hold them apart, and the
       module proofs of make equivalence-reduced then fail. The synthesis
       of those proofs keeps the registers of these two modules, so the
       proved and laid-out reduced top level carries six more flops than
       it needs (tools/README.rst). Narrowing these registers in the RTL was
       not tried.
   * - Mutant rows M15 and M52
     - Both invert the same line of cpr_acc.sv, so two rows of the mutant
       table are one mutant (doc/mutants.rst).
