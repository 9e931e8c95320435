.. ============================================================================
.. testplan.rst  Features to reach and their cover points
.. ============================================================================

###################
Cupar-NPU Test Plan
###################

The tests are written from the Cupar-NPU Interface Specification, and their
expected values come from the reference model (``dv/model``). This plan lists
the features of the specification that the tests must reach, each with its
cover point and the tests that reach it. The cover points are SystemVerilog
``cover property`` statements in the top-level testbench
(``dv/tb/tb_cover.svh``). They watch the ports of ``cpr_npu``, the bus models
and the testbench's own monitors, never a signal inside the design, so that
they hold for any implementation of the specification. ``make coverage``
counts them together with the line and branch points of the RTL
(Code Coverage, section 1.2), and every point must be reached.

.. contents::
   :depth: 2

1 Tests
=======

1.1 Levels
----------

The tests run at the levels below. Each is a make target of ``make test``.

.. list-table:: Test levels
   :header-rows: 1
   :widths: 25 30 45

   * - Level
     - Make target
     - Contents
   * - Reference model
     - ``test-model``
     - Model against the number formats and the case writers' outputs
   * - Unit testbenches
     - ``test-unit-<unit>``, ``test-unit-reduced-<unit>``
     - The hardest units on their own, against the model or vectors from it
   * - Core
     - ``test-unit-core``, ``test-unit-func``
     - One or two cores with their PPA and the table engine,
       ``dv/tests/cases/core_*`` and ``func_*``
   * - Top level
     - ``test-top``, ``test-reduced``, ``test-top-sim2``
     - Whole NPU with the memory, APB and sync peer models, cases in
       ``dv/tests/cases``

A top-level test is a case run in a mode. The case holds the rings, the
memory image, the expected memory and the expected errors, and is written by
a case writer of the model (``dv/model/gen_*cases.py``). The case lists are
``TOP_CASES``, ``TOP_MODES`` and ``RED_CASES`` in the Makefile and in the
includes ``dv/tests/mk/*.mk``. A test is named ``top-<case>`` in normal mode
and ``top-<case>--<mode>`` otherwise, and ``reduced-<case>`` on the reduced
build.

1.2 Modes
---------

The mode sets the memory model's timing and what happens around the run. The
modes are listed below.

.. list-table:: Top-level modes
   :header-rows: 1
   :widths: 25 15 60

   * - Mode
     - Memory
     - Run
   * - ``normal``
     - simple
     - One run from reset
   * - ``backpressure``
     - random
     - One run from reset
   * - ``random_init``
     - simple
     - One run from a reset with random flop values
   * - ``reset_mid``
     - random
     - A run, then a reset of the NPU and the memory with bursts open, an
       APB access held across it and an ID read in the first cycle, then a
       second run
   * - ``reset_mid_doorbell``
     - random
     - As ``reset_mid``, with a doorbell in the first cycle
   * - ``reset_idle``
     - simple
     - A reset of the idle NPU with a doorbell in the first cycle
   * - ``quiesce``
     - random
     - A stop request with bursts open, held after the idle acknowledge, then
       released so that the run ends
   * - ``quiesce_reset``
     - random
     - As ``quiesce``, then a reset of the NPU alone and a second run
   * - ``quiesce_reset_doorbell``
     - random
     - As ``quiesce_reset``, with a doorbell in the first cycle
   * - ``quiesce_idle``
     - simple
     - A stop request to the idle NPU, then a reset of the NPU alone
   * - ``regs``
     - simple
     - The directed register test of ``tb_regs.svh``

The two memory timings are given below.

.. list-table:: Memory model timings
   :header-rows: 1
   :widths: 20 80

   * - Timing
     - Behaviour
   * - simple
     - Every ready high, read latency 8 cycles, write response after 4
       cycles, responses in request order
   * - random
     - AR and AW ready 55 %, W ready 70 %, a gap before 20 % of the later R
       beats, read latency 1 to 40 cycles and 250 cycles for 10 % of the
       bursts, write response after 0 to 60 cycles, responses of different
       IDs in random order

2 Cover Points
==============

Each table below gives the cover point, the feature with its section of the
specification, and the tests that reach it. A test named for a case in
normal mode is ``top-<case>``.

2.1 Commands
------------

A command point is reached when the command is fetched: its two halves are
taken from the R beats of a read burst into a ring. The test that fetches it
also checks the memory that the command writes.

.. list-table:: Command points
   :header-rows: 1
   :widths: 22 43 35

   * - Cover point
     - Feature
     - Tests
   * - ``c_dma_store``
     - DMA store with strobes (5.5)
     - Every case with an output, ``store_order``
   * - ``c_dma_unaligned``
     - DMA with a system address inside a beat (5.5)
     - ``mm_unaligned``, ``rand_s1`` to ``rand_s4``
   * - ``c_mm_int4``
     - TMATMUL with an MXINT4 operand (5.6)
     - ``mm_i8i4_in1stat``, ``mm_i8i4_in0stat``, ``reduced_mm``
   * - ``c_mm_fi32_out``
     - TMATMUL with FI32 output (5.6)
     - ``mm_fi32_out``, ``mm_k1``, ``pp_fi32_out``
   * - ``c_mm_in0_stat``
     - IN0 stationary (5.6)
     - ``mm_i8i8_in0stat``, ``mm_i8i4_in0stat``, ``reduced_mm_in0stat``
   * - ``c_mm_causal``
     - Causal init (5.6)
     - ``pp_causal_first``, ``pp_causal_diagonal``, ``softmax_causal``
   * - ``c_mm_partial``
     - Partial-sum init (5.6)
     - ``init_preload``, ``init_extreme``, ``init_rand_s1``
   * - ``c_mm_segments``
     - Batched TMATMUL of two or three segments (5.6)
     - ``seg_qkv``, ``seg_two``, ``seg_rand_s1``
   * - ``c_mm_function``
     - TMATMUL with a function (5.6.1)
     - ``fn_exp``, ``fn_silu``, ``softmax_causal``
   * - ``c_mm_bias_scale``
     - Bias and rescale in one command (5.6.1)
     - ``pp_bias``, ``pp_scale``, ``pp_rand_s1``
   * - ``c_mm_rotary``
     - Rotary (5.6.1)
     - ``pp_rotary``
   * - ``c_mm_combine``
     - Combine (5.6.1)
     - ``pp_combine``
   * - ``c_post``
     - POST through the PPA (5.7)
     - ``post_mx8``, ``post_inplace``, ``post_large``
   * - ``c_post_fi32_in``
     - POST with FI32 input (5.7)
     - ``post_fi32``
   * - ``c_table_load``
     - Function table load (5.7, 5.10.5)
     - ``fn_exp``, ``fn_table_order``, ``rmsnorm_512``
   * - ``c_reduce_max``
     - REDUCE maximum (5.8)
     - ``reduce_max_mx8``, ``reduce_max_fi32``
   * - ``c_reduce_sum``
     - REDUCE sum (5.8)
     - ``reduce_sum``, ``softmax_causal``
   * - ``c_reduce_sumsq``
     - REDUCE sum of squares (5.8)
     - ``reduce_sumsq``, ``rmsnorm_row``
   * - ``c_tmu_copy``
     - TMU copy (5.9)
     - ``tmu_heads``, ``tmu_concat``, ``tmu_k_append``
   * - ``c_tmu_zero``
     - TMU zero fill (5.9)
     - ``tmu_zero_fill``, ``tmu_rand_s1``
   * - ``c_tmu_append``
     - TMU V append (5.9)
     - ``tmu_v_append``, ``tmu_decode``
   * - ``c_sync_wait``
     - WAIT (5.4)
     - ``sync_pair``, ``sync_ring_rule``, ``sync_overflow``

2.2 Rings, Jobs and Hazards
---------------------------

The hazard points are taken from the DMA commands of one job, between two
FENCE, SIGNAL or JOB commands, whose gbuf words meet in a region of 512 words
(6.3). The test shows that the scoreboard held the later command, because the
expected memory is right only if it did.

.. list-table:: Ring and hazard points
   :header-rows: 1
   :widths: 22 43 35

   * - Cover point
     - Feature
     - Tests
   * - ``c_ring_wrap``
     - Slot 0 of a ring fetched after its last slot, across the 16-bit
       pointer wrap (6.1)
     - ``ring_wrap``, ``ring_wrap--backpressure``
   * - ``c_two_rings``
     - Commands of two rings fetched since the reset (6.1)
     - ``rand_s3``, ``rand_s4``, ``sync_ring_rule``, ``abort_fetch_ring1``
   * - ``c_job_chain``
     - RING_r_JOBS read back as two or more (6.1)
     - ``rand_s1``, ``err_axi_then_clean``, ``sync_pair``
   * - ``c_sb_raw``
     - Store of a region that a load of the job writes (6.3)
     - ``sb_war``, ``sb_waw``
   * - ``c_sb_war``
     - Load into a region that a store of the job reads (6.3)
     - ``sb_war``
   * - ``c_sb_waw``
     - Two loads into one region (6.3)
     - ``sb_waw`` and most cases, whose two operand loads share a region
   * - ``c_cores_parallel``
     - Commands for both cores in one job with no FENCE between them (6.2)
     - ``cnt_cores``, ``abort_malf_busy``, ``pp_two_cores``,
       ``fn_two_cores``

2.3 Errors, Interrupts and Abort
--------------------------------

An error point is reached when the testbench reads the cause from an
ERR_n_CAUSE register (section 8), after the case has checked the entry
against its expected cause, ring and command index.

.. list-table:: Error and interrupt points
   :header-rows: 1
   :widths: 22 43 35

   * - Cover point
     - Feature
     - Tests
   * - ``c_err_axi_data``
     - Cause 1, AXI error on a DMA data burst (7)
     - ``abort_dma_slverr``, ``abort_dma_decerr``, ``abort_store_bresp``
   * - ``c_err_fetch``
     - Cause 2, AXI error on a command fetch (7)
     - ``abort_fetch_ring1``
   * - ``c_err_malformed``
     - Cause 3, malformed command (5.1)
     - ``err_malformed``, ``abort_malf_*``, ``tmu_malformed``,
       ``reduce_malformed``, ``fn_malformed``
   * - ``c_err_framing``
     - Cause 5, framing error (6.1)
     - ``mm_i8i8_in1stat--regs``
   * - ``c_err_host_abort``
     - Cause 6, host abort (7)
     - ``abort_host_*``, ``tmu_abort``, ``sync_abort``
   * - ``c_err_sync_overflow``
     - Cause 7, sync counter overflow without an abort (5.4)
     - ``sync_overflow``
   * - ``c_err_log_overflow``
     - ERR_STATUS overflow flag (8)
     - ``abort_log_overflow``, ``mm_i8i8_in1stat--regs``
   * - ``c_err_bresp``
     - Write response with an error (7)
     - ``abort_store_bresp``
   * - ``c_irq_error``
     - Error interrupt (8)
     - Every case with an error
   * - ``c_irq_fence``
     - Fence interrupt (5.3)
     - ``mm_i8i8_in1stat--regs``
   * - ``c_irq_job``
     - Job-done interrupt (6.1)
     - Every case whose JOB asks for it, ``mm_i8i8_in1stat--regs``
   * - ``c_abort_traffic``
     - Host abort while read or write bursts are open (7)
     - ``abort_host_dma``, ``abort_host_store``
   * - ``c_abort_idle``
     - Host abort with no job running (6.4)
     - ``mm_i8i8_in1stat--regs``
   * - ``c_apb_slverr``
     - APB access ended with PSLVERR (8)
     - ``mm_i8i8_in1stat--regs``

Cause 4 (unsupported command) has no top-level point. Every command class is
built, so no command of a top-level test can be unsupported (Known Issues,
section 1). The decoder's path for it is reached by ``test-unit-cmd`` only.

2.4 Reset and Quiesce
---------------------

.. list-table:: Reset and quiesce points
   :header-rows: 1
   :widths: 22 43 35

   * - Cover point
     - Feature
     - Tests
   * - ``c_reset_with_bus``
     - Reset of the NPU and the memory with bursts open (9)
     - Every ``--reset_mid`` mode
   * - ``c_reset_npu_alone``
     - Reset of the NPU alone, memory running, while a run is in progress
       (9)
     - ``--quiesce_reset`` modes
   * - ``c_reset_peer``
     - Peer in reset while the NPU requests a signal (6.3)
     - ``sync_peer_reset``
   * - ``c_reset_first_access``
     - APB setup phase in the first cycle after a reset (9)
     - ``--reset_mid``, ``--quiesce_reset`` and ``--quiesce_idle`` modes
   * - ``c_reset_first_doorbell``
     - Doorbell in the first cycle after a reset (9)
     - ``--reset_mid_doorbell``, ``--quiesce_reset_doorbell``,
       ``--reset_idle``
   * - ``c_reset_sync_held``
     - Inbound sync request held across a reset (9)
     - ``sync_pair--reset_mid``, ``sync_pair--quiesce_reset``
   * - ``c_stop_open``
     - Stop request with bursts open (9)
     - ``--quiesce`` and ``--quiesce_reset`` modes
   * - ``c_stop_drain``
     - Idle acknowledge after those bursts retired (9)
     - ``--quiesce`` and ``--quiesce_reset`` modes
   * - ``c_stop_resume``
     - First AR or AW after the stop request falls, in the same run (9)
     - ``tmu_rand_s4--quiesce``

2.5 AXI Master
--------------

.. list-table:: AXI points
   :header-rows: 1
   :widths: 22 43 35

   * - Cover point
     - Feature
     - Tests
   * - ``c_ar_stall``
     - ARVALID held while ARREADY is low (2)
     - Every test on random memory
   * - ``c_aw_stall``
     - AWVALID held while AWREADY is low (2)
     - Every test on random memory with a store
   * - ``c_w_stall``
     - WVALID held while WREADY is low (2)
     - Every test on random memory with a store
   * - ``c_r_gap``
     - Gap between two R beats of one burst (2)
     - Every test on random memory
   * - ``c_rd_latency_short``
     - First R beat at most 4 cycles after the AR handshake (2)
     - Tests on random memory
   * - ``c_rd_latency_long``
     - First R beat 200 or more cycles after the AR handshake (2)
     - Tests on random memory
   * - ``c_r_reorder``
     - Read burst returned ahead of an older burst of another ID (2)
     - Tests on random memory
   * - ``c_b_reorder``
     - Write response returned ahead of an older burst of another ID (2)
     - Tests on random memory
   * - ``c_rd_all_ids``
     - Reads open on all four IDs at once (5.5)
     - ``rand_s2``, ``abort_dma_decerr``, ``rand_s3--backpressure``

2.6 Sync Ports
--------------

.. list-table:: Sync points
   :header-rows: 1
   :widths: 22 43 35

   * - Cover point
     - Feature
     - Tests
   * - ``c_sync_out``
     - Outbound signal taken by the peer (5.4)
     - ``sync_*``
   * - ``c_sync_out_held``
     - Outbound request held while the peer is slow (5.4)
     - ``sync_*``
   * - ``c_sync_in``
     - Inbound signal counted (5.4)
     - ``sync_*``

3 Features Without a Cover Point
================================

The features below are checked, or left open, without a cover point of their
own.

.. list-table:: Features without a cover point
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - How it is tested
   * - Number formats, arithmetic and the function tables (3, 5.10)
     - Against the model in the unit and core testbenches, and against
       float64 by ``make lut-mape``. Their reach is the line and branch
       figures of Code Coverage.
   * - Meetings inside the NPU (6.4), such as a tail write in the cycle of
       a fetch decision or two engines on one gbuf bank
     - Not visible at the ports. Reached by the unit testbenches of the
       command processor and the gbuf, and counted by the line and branch
       figures.
   * - Interleaved read data
     - AXI4 allows the R beats of bursts with different IDs to interleave.
       The memory model returns every burst whole, so no test interleaves
       them (Known Issues, section 4).
   * - RREADY and BREADY low
     - The specification leaves them to the NPU, so they are not a
       stimulus.
   * - Performance figures (10)
     - Measured by ``make perf-mac`` and ``make perf-bus``, outside CI.

4 Results
=========

The cover points are counted by ``make coverage`` on the top-level tests of
the full and the reduced build. Code Coverage, section 4, gives the points
reached and the tests that missed none.
