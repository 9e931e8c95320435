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
they hold for any implementation of the specification. ``make coverage-check``
counts them together with the line and branch points of the RTL (Code Coverage,
section 1.2), and every point must be reached.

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
     - ``test-unit-<unit>``, ``test-unit-reduced-<unit>``,
       ``test-unit-cmd-ferr-twice``, ``test-unit-cmd-ferr-move-after``,
       ``test-unit-cmd-ferr-other-ring``, ``test-unit-cmd-ferr-reenable``,
       ``test-unit-cmd-ferr-reenable-again``,
       ``test-unit-cmd-ferr-reenable-first``, ``test-unit-cmd-ferr-log-meet``,
       ``test-unit-reduced-cmd-ferr-log-meet``
     - The hardest units on their own, against the model or vectors from
       it. The ``test-unit-cmd-ferr-*`` targets run one directed fetch-error
       test of the command testbench alone, and the full run of the
       testbench runs them too.
   * - Core
     - ``test-unit-core``, ``test-unit-func``, ``test-unit-ppacore``
     - One or two cores with their PPA and the table engine, and a core
       testbench that takes POST (``tb_ppa_core``), with the cases
       ``dv/tests/cases/core_*``, ``func_*`` and ``ppa_core_*``
   * - Top level
     - ``test-top``, ``test-reduced``, ``test-top-sim2``
     - Whole NPU with the memory, APB and sync peer models, cases in
       ``dv/tests/cases``

A top-level test is a case run in a mode. The case holds the rings, the
memory image, the expected memory and the expected errors, and is written by
a case writer of the model (``dv/model/gen_*cases.py``). The case lists are
``TOP_CASES``, ``TOP_MODES``, ``RED_CASES`` and ``RED_MODES`` in the
Makefile and in the includes ``dv/tests/mk/*.mk``. A test is named
``top-<case>`` in normal mode and ``top-<case>--<mode>`` otherwise, and
``reduced-<case>`` or ``reduced-<case>--<mode>`` on the reduced build
(make targets ``red-case-<case>`` and ``red-mode-<case>--<mode>``). Every
test of ``make test`` is named in section 1.3.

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
   * - ``interleave``
     - interleave
     - One run from reset. It fails if the memory model and the port
       monitor count different numbers of interleaved R beats, or if they
       count none and the case does not declare ``interleave_none``. A case
       with ``interleave_error`` also needs an error beat while a burst of
       another ID is open.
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
   * - ``reset_short``
     - random, with AR, AW and W ready 30 %
     - A run, then runs from the start that are each cut by a reset of the
       NPU, the memory and the sync peer with ``i_rst_n`` low at exactly one
       rising edge (``tb_reset.svh``), in a cycle where AR, W or AW waits
       for its ready, where bursts are open with no request, or in a sync
       case where the NPU's signal waits for the peer's acknowledge. The
       handshake outputs of section 9 must be low in the cycle with
       ``i_rst_n`` low and in the cycle after the edge, an ID read or a
       doorbell starts in that cycle, the registers read back at their
       reset values, and the last run ends and is checked as in normal mode
   * - ``regs``
     - simple
     - The directed register test of ``tb_regs.svh``, with partial strobes
       on every read-write register (8)

The memory timings are given below.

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
   * - interleave
     - AR ready 80 %, AW ready 70 %, W ready 80 %, a gap before 10 % of the
       later R beats, read latency 1 to 30 cycles and 200 cycles for 5 % of
       the bursts, write response after 0 to 40 cycles. At each R beat the
       model moves to a burst of another ID with a 50 % chance, so the beats
       of up to four open bursts interleave. A read burst answered with an
       error gives OKAY on its beats before a random first error beat.
   * - fixed
     - Every ready high, read latency 180 cycles from the AR handshake to
       the first R beat, write response after 180 cycles, responses in
       request order

In normal mode a case can name its own timing with its ``memory`` field and
its read latency with ``read_latency``. The cases of ``make perf-mac`` and
``make perf-bus`` take the ``fixed`` timing this way. No case of ``make
test`` names a timing of its own.

1.3 Test List
-------------

The tests of ``make test`` are listed below, each named once by its make
target and its name in the log. The table is generated from the make lists
and the case folders by ``dv/tests/case_list.py``. Its ``--write`` option
replaces the table, and ``--check``, which ``make test`` runs as
``test-plan-list``, fails if the table differs from the lists.

.. case list start, written by dv/tests/case_list.py

.. list-table:: Tests of make test
   :header-rows: 1
   :widths: 25 75

   * - Make target
     - Tests
   * - ``test-model``
     - ``model``, the pytest tests of ``dv/model/tests``
   * - ``test-unit-<unit>``
     - ``unit-<unit>`` for csr, gbuf, ram, fifo, dma, cmd, cmddec, acc, tmu,
       ppaarith, requant, lut, red
   * - ``test-unit-reduced-<unit>``
     - ``unit-reduced-<unit>`` for gbuf, dma, cmd, cmddec, acc, tmu, requant,
       lut, red
   * - ``test-unit-core``
     - ``core_<name>`` for abort, abort_k1, abort_k8, abort_m1, abort_seg,
       back2back, causal_diag, causal_first, causal_masked_rows, fmt_f4,
       fmt_f8, fmt_i4, fmt_i8, fmt_pad4, fp8_comb_add, fp8_comb_mul, fp8_edge,
       fp8_rate_k2_comb, fp8_spec_pair, fp8out_causal, fp8out_in0s,
       fp8out_in1s, fp8out_limits, fp8out_mix, fp8out_r8, fp8out_rate_k2,
       in0s_4x8_fi32, in0s_8x4_fi32, in0s_8x8_mx8, in1s_8x4_fi32, in1s_8x8_mx8,
       k1, m1, m1_in0s, pp_mix, preload, preload_fi32_k4, preload_k3,
       preload_k4, preload_k4_ppa98, preload_pp_k4, preload_pp_k5,
       preload_pp_k6, preload_rate, preload_rmw, r8_causal_seg, r8_fmt,
       r8_fmt_pad4, r8_fp8_comb, r8_in0s_8x8, r8_in1s_8x4, r8_pp, rand_fp_s231,
       rand_fp_s232, rand_init_s111, rand_init_s112, rand_init_s113,
       rand_init_s114, rand_s101, rand_s102, rand_s103, rand_s104, rand_s105,
       rand_s106, rand_s107, rand_s108, rate, rate_fp4, rate_fp8, rate_k2
       (XFAIL), rate_k2_fi32, rate_k2_fp4, rate_k2_fp8 (XFAIL), rate_k2_i8,
       rate_k2_pp, rate_k2_pp_combine, rate_k2_rotary, rate_k4_fi32,
       rate_k4_rotary, rmw, rotary_mix, seg2, seg3
   * - ``test-unit-func``
     - ``func_<name>`` for load_wait, post, r8, r8_long, rate_fi32, rate_mx8,
       rate_one, rate_two, rotary, shared_mix, tmatmul
   * - ``test-unit-ppacore``
     - ``ppa_core_<name>`` for fp8_comb, fp8_in, fp8_in_masked, fp8_rate,
       r8_fp8
   * - ``test-top``, normal mode
     - ``top-<case>`` for mm_i8i8_in1stat, mm_i8i8_in0stat, mm_i8i4_in1stat,
       mm_i8i4_in0stat, mm_fi32_out, mm_partial, mm_m1, mm_k1, mm_k32,
       mm_unaligned, mm_corner, rand_s1, rand_s2, rand_s3, rand_s4,
       err_malformed, err_axi_then_clean, store_order, sync_pair, sync_apb,
       sync_peer_reset, sync_abort, sync_ring_rule, tmu_heads, tmu_concat,
       tmu_zero_fill, tmu_k_append, tmu_v_append, tmu_decode, tmu_malformed,
       tmu_append_repeat, tmu_abort, tmu_edges, tmu_rand_s1, tmu_rand_s2,
       tmu_rand_s3, tmu_rand_s4, tmu_copy_all_codes, sb_chain, sb_war, sb_waw,
       sb_tmu, sb_decode, abort_dma_slverr, abort_dma_decerr,
       abort_store_bresp, abort_host_dma, abort_host_store, abort_host_core0,
       abort_host_core1, abort_host_tmu, abort_fetch_ring1, abort_malf_reduce,
       abort_malf_post, abort_malf_tmatmul, abort_malf_busy,
       abort_log_overflow, cnt_cores, cnt_tmu, abort_fetch_started,
       abort_fetch_queued, sync_peer_reset_mid, ileave_rows, ileave_err_slverr,
       ileave_err_decerr, pp_causal_first, pp_causal_masked_row,
       pp_causal_diagonal, init_preload, init_extreme, seg_qkv, seg_two,
       pp_rotary, pp_bias, pp_scale, pp_combine, pp_fi32_out, post_mx8,
       post_fi32, post_large, post_inplace, post_extreme, pp_rand_s1,
       pp_rand_s2, pp_rand_s3, pp_rand_s4, pp_err_malformed, pp_err_function,
       init_rand_s1, seg_rand_s1, pp_two_cores, pp_causal_large,
       ferr_twice_ahead, ferr_reenable_abort, fp_mm_pairs_a, fp_mm_pairs_b,
       fp_mm_fp8_out, fp_mm_corners, fp_post_corners, fp_reduce_corners,
       fp_softmax_causal, fp_v_append, fp_store_all_codes, fp_rand_s1,
       fp_rand_s2, fp_rand_s3, fp_err_axi_then_clean, fp_pad4, fp_mm_partial,
       fn_knot_extremes, sync_overflow, ring_wrap, pp_tile_vectors_fi32,
       pp_tile_mixed_fi32, pp_tile_modes_mx8, pp_tile_rotary, pp_tile_combine,
       pp_tile_segments, pp_tile_b2b, pp_tile_post, pp_tile_rand_s1,
       pp_tile_rand_s2, reduce_max_fi32, reduce_max_mx8, reduce_sum,
       reduce_sumsq, reduce_masked, reduce_long, reduce_groups,
       reduce_malformed, reduce_rand_s1, reduce_rand_s2, fn_exp, fn_recip,
       fn_rsqrt, fn_silu, fn_malformed, fn_table_order, fn_two_cores,
       softmax_causal, rmsnorm_512, rmsnorm_row, operand_raw, fn_both_cores,
       reduce_both_cores, ring_disable_ahead, ring_refetch_skip,
       ring_move_drop_load, ring_move_two_loads, ring_move_base_load,
       ring_move_byte_load, ring_move_base_only, ring_move_size_only
   * - ``test-top``, other modes
     - ``top-<case>--<mode>``, by mode. ``reset_mid``: mm_i8i8_in1stat,
       tmu_heads, sync_pair, fp_mm_corners. ``quiesce_reset``: mm_i8i4_in0stat,
       sync_pair. ``random_init``: mm_partial. ``backpressure``: rand_s1,
       rand_s2, rand_s3, store_order, err_axi_then_clean, tmu_decode,
       tmu_rand_s3, tmu_abort, sb_chain, sb_war, sb_waw, sb_tmu, sb_decode,
       sync_abort, sync_ring_rule, abort_dma_slverr, abort_dma_decerr,
       abort_store_bresp, abort_host_dma, abort_host_store, abort_host_core0,
       abort_host_core1, abort_host_tmu, abort_fetch_ring1, abort_malf_reduce,
       abort_malf_post, abort_malf_tmatmul, abort_malf_busy,
       abort_log_overflow, cnt_cores, cnt_tmu, abort_fetch_started,
       abort_fetch_queued, pp_causal_diagonal, seg_qkv, init_preload,
       post_large, post_fi32, pp_rotary, pp_combine, pp_rand_s1, pp_rand_s3,
       init_rand_s1, seg_rand_s1, pp_two_cores, fp_rand_s1, fp_rand_s2,
       fp_rand_s3, ring_wrap, pp_tile_b2b, pp_tile_rand_s2, reduce_rand_s1,
       reduce_long, reduce_malformed, fn_table_order, softmax_causal,
       fn_both_cores, reduce_both_cores, ring_disable_ahead, ring_refetch_skip.
       ``regs``: mm_i8i8_in1stat. ``quiesce``: tmu_rand_s4. ``reset_idle``:
       mm_i8i8_in1stat. ``reset_mid_doorbell``: mm_i8i8_in1stat.
       ``quiesce_idle``: mm_i8i8_in1stat. ``quiesce_reset_doorbell``:
       mm_i8i4_in0stat. ``interleave``: mm_unaligned, rand_s2, store_order,
       err_axi_then_clean, abort_dma_slverr, ileave_rows, ileave_err_slverr,
       ileave_err_decerr. ``reset_short``: rand_s1, sync_pair
   * - ``test-reduced``
     - ``reduced-<case>`` for reduced_mm, reduced_mm_in0stat,
       tmu_reduced_heads, tmu_reduced_concat, tmu_reduced_zero_fill,
       tmu_reduced_k_append, tmu_reduced_v_append, tmu_reduced_decode,
       tmu_reduced_rand, tmu_reduced_copy_all_codes, pp_reduced, init_reduced,
       ferr_reduced_twice_ahead, ferr_reduced_reenable_abort, fp_reduced_pairs,
       fp_reduced_misc, reduced_reduce, reduced_fn, ring_reduced_disable_ahead,
       ring_reduced_refetch_skip, ring_reduced_move_drop_load,
       ring_reduced_move_two_loads, ring_reduced_move_base_load,
       ring_reduced_move_byte_load, ring_reduced_move_base_only,
       ring_reduced_move_size_only. ``reduced-<case>--<mode>``, by mode.
       ``regs``: reduced_mm. ``reset_short``: reduced_mm
   * - ``test-top-sim2``
     - ``sim2-<case>`` for every case of ``test-top`` in normal mode and
       ``sim2-reduced-<case>`` for every case of ``test-reduced``.
       ``sim2-<case>--<mode>``, by mode. ``reset_mid``: mm_i8i8_in1stat,
       sync_pair, fp_mm_corners. ``quiesce_reset``: mm_i8i4_in0stat, sync_pair.
       ``backpressure``: rand_s1, store_order, tmu_rand_s3, abort_dma_decerr,
       abort_store_bresp, cnt_cores, cnt_tmu, pp_causal_diagonal, seg_qkv,
       init_preload, post_large, post_fi32, pp_rotary, pp_combine, pp_rand_s1,
       pp_rand_s3, init_rand_s1, seg_rand_s1, pp_two_cores, fn_both_cores,
       reduce_both_cores, fp_rand_s2, fp_err_axi_then_clean. ``regs``:
       mm_i8i8_in1stat. ``reset_idle``: mm_i8i8_in1stat.
       ``reset_mid_doorbell``: mm_i8i8_in1stat. ``quiesce_idle``:
       mm_i8i8_in1stat. ``quiesce_reset_doorbell``: mm_i8i4_in0stat.
       ``interleave``: mm_unaligned, rand_s2, store_order, err_axi_then_clean,
       abort_dma_slverr, ileave_rows, ileave_err_slverr, ileave_err_decerr.
       ``reset_short``: rand_s1, sync_pair. ``sim2-reduced-<case>--<mode>``, by
       mode. ``regs``: reduced_mm. ``reset_short``: reduced_mm.
       ``sim2-random-<case>`` from random flop values for mm_partial,
       tmu_rand_s3

.. case list end

1.4 Runs Outside CI
-------------------

The verification targets below run outside CI. The top-level runs among
them take the optimized build of the top-level testbench, without coverage
counters. A time names the commit of the document text that gives it, and no
run time is recorded for the rows without one.

.. list-table:: Verification runs outside CI
   :header-rows: 1
   :widths: 22 56 22

   * - Make target
     - Contents
     - Time
   * - ``perf-mac``, ``perf-bus``
     - MAC utilization of a 128x1024 by 1024x1024 projection and read-bus
       occupancy of a 1x2048 by 2048x2048 decode step, both with 4-bit
       weights, against the specification's section 10. The cases are
       written into the build folder when the target runs.
     -
   * - ``perf-rows``
     - Streamed rows per busy cycle of core 0's array on the top level, one
       TMATMUL of M = 256 per case at K = 2, 4 and 5, N of 32 to 256, with
       and without the partial-sum init (``dv/model/gen_row_cases.py``).
       Every case must match the model bit for bit.
     - About a minute (commit ada5954)
   * - ``layer-top``, ``layer-top-fp``
     - The decoder-layer cases of ``dv/model/gen_layer.py`` in the
       integer and the floating-point configuration, bit-exact against the
       model
     - Minutes to tens of minutes each (commit 773c8dc)
   * - ``lut-mape-rtl``
     - POST sweep of 32,768 points of each function through the top level,
       bit-exact to the model, and its error against float64
     - About four minutes (commit 746a155)
   * - ``interleave-sweep``
     - The ``ileave_*`` cases in interleave mode in the second simulator,
       over seeds 11 to 14 and a chance of 50 % and 90 % of a switch between
       IDs at each R beat. Its outcome is given in Known Issues, section 5.
     -
   * - ``formal-faults``
     - Planted faults of the stale-command proof on copies in the build
       folder (Cupar-NPU Formal Proofs, section 3)
     - 27 s (commit cc2da17)

2 Cover Points
==============

Each table below gives the cover point, the feature with its section of the
specification, and up to four tests that reach it, full-build tests first.
These tests are examples seen in earlier runs of the coverage counters, and
were not drawn from the run of Code Coverage, section 4, which gives the
points reached. A name without a prefix is a test of the full build,
``top-<name>``.

2.1 Commands
------------

A command point is reached when the command is fetched, which means that its 64
bytes are taken from the R beats of a read burst into a ring and decoded by the
fields of section 5. A command point counts a field value, so a malformed
command with that value counts too. The test that fetches a well-formed command
also checks the memory that it writes.

.. list-table:: Command points
   :header-rows: 1
   :widths: 22 43 35

   * - Cover point
     - Feature
     - Tests
   * - ``c_dma_store``
     - DMA store with strobes (5.5)
     - ``mm_k1``, ``mm_m1``, ``fn_exp`` and ``mm_k32``
   * - ``c_dma_unaligned``
     - DMA with a system address inside a beat (5.5)
     - ``fn_exp``, ``sb_tmu``, ``sb_war`` and ``sb_waw``
   * - ``c_mm_int4``
     - TMATMUL with an MXINT4 operand (5.6)
     - ``rand_s1``, ``rand_s2``, ``rand_s3`` and ``rand_s4``
   * - ``c_mm_fi32_out``
     - TMATMUL with FI32 output (5.6)
     - ``mm_k1``, ``fn_exp``, ``fn_silu`` and ``pp_bias``
   * - ``c_mm_in0_stat``
     - IN0 stationary (5.6)
     - ``fn_exp``, ``fn_silu``, ``pp_bias`` and ``rand_s1``
   * - ``c_mm_causal``
     - Causal init (5.6)
     - ``fn_exp``, ``fn_silu``, ``fn_recip`` and ``fn_rsqrt``
   * - ``c_mm_partial``
     - Partial-sum init (5.6)
     - ``pp_rand_s2``, ``pp_rand_s3``, ``pp_rand_s4`` and ``init_extreme``
   * - ``c_mm_segments``
     - Batched TMATMUL of two or three segments (5.6)
     - ``seg_qkv``, ``seg_two``, ``pp_rand_s1`` and ``pp_rand_s2``
   * - ``c_mm_function``
     - TMATMUL with a non-zero function field (5.6.1)
     - ``fn_exp``, ``fn_silu``, ``fn_recip`` and ``fn_rsqrt``
   * - ``c_mm_bias_scale``
     - Bias and rescale in one command (5.6.1)
     - ``fn_exp``, ``fn_silu``, ``seg_qkv`` and ``fn_recip``
   * - ``c_mm_rotary``
     - Rotary (5.6.1)
     - ``seg_qkv``, ``pp_rotary``, ``pp_rand_s1`` and ``pp_rand_s2``
   * - ``c_mm_combine``
     - Combine (5.6.1)
     - ``pp_combine``, ``pp_rand_s1``, ``pp_rand_s3`` and ``pp_rand_s4``
   * - ``c_mm_fp8``
     - TMATMUL with an MXFP8 operand (3.6, 5.6)
     - ``fp_mm_pairs_a``, ``fp_mm_pairs_b``, ``fp_mm_fp8_out`` and
       ``fp_mm_corners``
   * - ``c_mm_fp4``
     - TMATMUL with an MXFP4 operand (3.6, 5.6)
     - ``fp_mm_pairs_a``, ``fp_mm_pairs_b``, ``fp_mm_fp8_out`` and
       ``fp_mm_corners``
   * - ``c_mm_fp8_out``
     - TMATMUL with MXFP8 output (3.5, 5.6)
     - ``fp_mm_fp8_out``, ``fp_mm_corners``, ``fp_softmax_causal`` and
       ``fp_rand_s2``
   * - ``c_mm_combine_fp8``
     - TMATMUL combine with an MXFP8 tensor (5.6.1)
     - ``fp_mm_fp8_out``, ``fp_rand_s2``, ``fp_rand_s2--backpressure``
   * - ``c_post``
     - POST without a table load (5.7)
     - ``fn_exp``, ``fn_silu``, ``fn_recip`` and ``fn_rsqrt``
   * - ``c_post_fi32_in``
     - POST with FI32 input (5.7)
     - ``fn_exp``, ``fn_silu``, ``fn_recip`` and ``fn_rsqrt``
   * - ``c_post_fp8_in``
     - POST with MXFP8 input (5.7)
     - ``fp_post_corners``, ``fp_softmax_causal``, ``fp_rand_s1`` and
       ``fp_rand_s2``
   * - ``c_table_load``
     - Function table load (5.7, 5.10.5)
     - ``fn_exp``, ``fn_silu``, ``fn_recip`` and ``fn_rsqrt``
   * - ``c_reduce_max``
     - REDUCE of kind maximum (5.8)
     - ``reduce_long``, ``reduce_groups``, ``reduce_masked`` and
       ``reduce_max_mx8``
   * - ``c_reduce_sum``
     - REDUCE of kind sum (5.8)
     - ``reduce_sum``, ``reduce_long``, ``reduce_groups`` and ``reduce_masked``
   * - ``c_reduce_sumsq``
     - REDUCE of kind sum of squares (5.8)
     - ``rmsnorm_512``, ``rmsnorm_row``, ``reduce_sumsq`` and ``reduce_groups``
   * - ``c_reduce_fp8_in``
     - REDUCE of MXFP8 input (5.8)
     - ``fp_reduce_corners``, ``fp_softmax_causal``,
       ``reduced-fp_reduced_misc``
   * - ``c_tmu_copy``
     - TMU copy (5.9)
     - ``sb_tmu``, ``cnt_tmu``, ``sb_decode`` and ``tmu_abort``
   * - ``c_tmu_zero``
     - TMU zero fill (5.9)
     - ``tmu_edges``, ``tmu_heads``, ``tmu_concat`` and ``tmu_rand_s1``
   * - ``c_tmu_append``
     - TMU V append (5.9)
     - ``sb_tmu``, ``sb_decode``, ``tmu_decode`` and ``tmu_rand_s1``
   * - ``c_tmu_append_fp8``
     - V append with an MXFP8 source or destination (5.9)
     - ``fp_v_append``, ``reduced-fp_reduced_misc``
   * - ``c_sync_wait``
     - WAIT (5.4)
     - ``sync_apb``, ``sync_pair``, ``sync_abort`` and ``sync_overflow``

2.2 Rings, Jobs and Hazards
---------------------------

The hazard points are taken from the DMA commands of one job, between two
FENCE, SIGNAL or JOB commands, whose gbuf words meet in a region of 512 words
(6.3). Such a pair is a hazard that the scoreboard must hold. In the cases
``sb_war`` and ``sb_waw`` the two commands touch the same words, so their
expected memory is right only if it did. Elsewhere, such as two operand loads
into one region, the point shows that the hazard was presented.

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
     - ``rand_s3``, ``rand_s4``, ``sync_ring_rule`` and ``abort_fetch_ring1``
   * - ``c_job_chain``
     - RING_r_JOBS read back as two or more (6.1)
     - ``sb_tmu``, ``sb_war``, ``sb_waw`` and ``rand_s1``
   * - ``c_sb_raw``
     - Store of a region that a load of the job writes (6.3)
     - ``sb_tmu``, ``sb_war``, ``sb_waw`` and ``sb_decode``
   * - ``c_sb_war``
     - Load into a region that a store of the job reads (6.3)
     - ``sb_war``, ``sb_war--backpressure``
   * - ``c_sb_waw``
     - Two loads into one region (6.3)
     - ``mm_k1``, ``mm_m1``, ``fn_exp`` and ``mm_k32``
   * - ``c_cores_parallel``
     - Commands for both cores in one job with no FENCE between them (6.2)
     - ``cnt_cores``, ``operand_raw``, ``fn_two_cores`` and ``pp_two_cores``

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
     - ``tmu_abort``, ``abort_dma_decerr``, ``abort_dma_slverr`` and
       ``abort_store_bresp``
   * - ``c_err_fetch``
     - Cause 2, AXI error on a command fetch (7)
     - ``abort_fetch_ring1``, ``abort_fetch_ring1--backpressure``
   * - ``c_err_malformed``
     - Cause 3, malformed command (5.1)
     - ``fn_malformed``, ``err_malformed``, ``tmu_malformed`` and
       ``abort_malf_busy``
   * - ``c_err_framing``
     - Cause 5, framing error (6.1)
     - ``mm_i8i8_in1stat--regs``
   * - ``c_err_host_abort``
     - Cause 6, host abort (7)
     - ``sync_abort``, ``abort_host_dma``, ``abort_host_tmu`` and
       ``abort_host_core0``
   * - ``c_err_sync_overflow``
     - Cause 7, sync counter overflow without an abort (5.4)
     - ``sync_overflow``
   * - ``c_err_log_overflow``
     - ERR_STATUS overflow flag (8)
     - ``fn_malformed``, ``tmu_malformed``, ``reduce_malformed`` and
       ``abort_log_overflow``
   * - ``c_err_bresp``
     - Write response with an error (7)
     - ``abort_store_bresp``, ``abort_store_bresp--backpressure``
   * - ``c_irq_error``
     - Error interrupt (8)
     - ``tmu_abort``, ``sync_abort``, ``fn_malformed`` and ``err_malformed``
   * - ``c_irq_fence``
     - Fence interrupt (5.3)
     - ``mm_i8i8_in1stat--regs``
   * - ``c_irq_job``
     - Job-done interrupt (6.1)
     - ``mm_i8i8_in1stat--regs``
   * - ``c_abort_traffic``
     - Host abort while read or write bursts are open (7)
     - ``abort_host_dma``, ``abort_host_store``,
       ``abort_host_dma--backpressure``,
       ``abort_host_store--backpressure``
   * - ``c_abort_idle``
     - Host abort with no job running (6.4)
     - ``mm_i8i8_in1stat--regs``
   * - ``c_apb_slverr``
     - APB access ended with PSLVERR (8)
     - ``mm_i8i8_in1stat--regs``

Cause 4 (unsupported command) has no top-level point. Every command class is
built, so no command of a top-level test can be unsupported (Known Issues,
section 1). The decoder's path for it is kept for builds that leave a class
out, and no test reaches it.

2.4 Reset and Quiesce
---------------------

The reset and quiesce points are listed below. Section 9 of the
specification gives the reset and quiesce rules.

.. list-table:: Reset and quiesce points
   :header-rows: 1
   :widths: 22 43 35

   * - Cover point
     - Feature
     - Tests
   * - ``c_reset_with_bus``
     - Reset of the NPU and the memory with bursts open (9)
     - ``sync_pair--reset_mid``, ``tmu_heads--reset_mid``,
       ``mm_i8i8_in1stat--reset_mid``,
       ``mm_i8i8_in1stat--reset_mid_doorbell``
   * - ``c_reset_npu_alone``
     - Reset of the NPU alone, memory running, while a run is in progress
       (9)
     - ``sync_pair--quiesce_reset``
   * - ``c_reset_peer``
     - Peer in reset while the NPU requests a signal (6.3)
     - ``sync_peer_reset``
   * - ``c_reset_first_access``
     - APB setup phase in the first cycle after a reset (9). Every run
       starts its register writes in that cycle.
     - ``mm_k1``, ``mm_m1``, ``fn_exp`` and ``mm_k32``
   * - ``c_reset_first_doorbell``
     - Doorbell in the first cycle after a reset (9)
     - ``mm_i8i8_in1stat--reset_idle``,
       ``mm_i8i8_in1stat--reset_mid_doorbell``,
       ``mm_i8i4_in0stat--quiesce_reset_doorbell``
   * - ``c_reset_sync_held``
     - Inbound sync request held across a reset (9)
     - ``sync_pair--reset_mid``, ``sync_pair--quiesce_reset``
   * - ``c_stop_open``
     - Stop request with bursts open (9)
     - ``tmu_rand_s4--quiesce``, ``sync_pair--quiesce_reset``
   * - ``c_stop_drain``
     - Idle acknowledge after those bursts retired (9)
     - ``tmu_rand_s4--quiesce``, ``sync_pair--quiesce_reset``
   * - ``c_stop_resume``
     - First AR or AW after the stop request falls, in the same run (9)
     - ``tmu_rand_s4--quiesce``

2.5 AXI Master
--------------

The points of the AXI master port are listed below. They are counted at the
port, by the memory model and the port monitor.

.. list-table:: AXI points
   :header-rows: 1
   :widths: 22 43 35

   * - Cover point
     - Feature
     - Tests
   * - ``c_ar_stall``
     - ARVALID held while ARREADY is low (2)
     - ``sb_tmu--backpressure``, ``sb_war--backpressure``,
       ``sb_waw--backpressure`` and ``sync_pair--reset_mid``
   * - ``c_aw_stall``
     - AWVALID held while AWREADY is low (2)
     - ``sb_tmu--backpressure``, ``sb_war--backpressure``,
       ``sb_waw--backpressure`` and ``sync_pair--reset_mid``
   * - ``c_w_stall``
     - WVALID held while WREADY is low (2)
     - ``sb_tmu--backpressure``, ``sb_war--backpressure``,
       ``sb_waw--backpressure`` and ``sync_pair--reset_mid``
   * - ``c_r_gap``
     - Gap between two R beats of one burst (2)
     - ``sb_tmu--backpressure``, ``sb_war--backpressure``,
       ``sb_waw--backpressure`` and ``sync_pair--reset_mid``
   * - ``c_rd_latency_short``
     - First R beat at most 4 cycles after the AR handshake (2)
     - ``sync_pair--reset_mid``, ``tmu_heads--reset_mid``,
       ``tmu_rand_s4--quiesce`` and ``rand_s2--backpressure``
   * - ``c_rd_latency_long``
     - First R beat 200 or more cycles after the AR handshake (2)
     - ``mm_m1``, ``fn_exp``, ``mm_k32`` and ``sb_tmu``
   * - ``c_r_reorder``
     - Read burst returned ahead of an older burst of another ID (2)
     - ``sb_tmu--backpressure``, ``sb_war--backpressure``,
       ``sb_waw--backpressure`` and ``sync_pair--reset_mid``
   * - ``c_b_reorder``
     - Write response returned ahead of an older burst of another ID (2)
     - ``sb_tmu--backpressure``, ``sb_war--backpressure``,
       ``tmu_heads--reset_mid`` and ``tmu_rand_s4--quiesce``
   * - ``c_rd_all_ids``
     - Reads open on all four IDs at once (5.5)
     - ``cnt_tmu``, ``rand_s2``, ``rand_s3`` and ``store_order``
   * - ``c_r_interleave``
     - R beat of one ID while a burst of another ID is open with beats
       still to come (2)
     - ``ileave_rows--interleave``, ``ileave_err_slverr--interleave``,
       ``ileave_err_decerr--interleave`` and ``rand_s2--interleave``, counted
       by the memory model and the port monitor (section 4.1).

2.6 Sync Ports
--------------

The points of the sync ports to a peer NPU are listed below.

.. list-table:: Sync points
   :header-rows: 1
   :widths: 22 43 35

   * - Cover point
     - Feature
     - Tests
   * - ``c_sync_out``
     - Outbound signal taken by the peer (5.4)
     - ``sync_apb``, ``sync_pair``, ``sync_abort`` and ``sync_ring_rule``
   * - ``c_sync_out_held``
     - Outbound request held while the peer is slow (5.4)
     - ``sync_apb``, ``sync_pair``, ``sync_abort`` and ``sync_ring_rule``
   * - ``c_sync_in``
     - Inbound signal counted (5.4)
     - ``sync_apb``, ``sync_pair``, ``sync_abort`` and ``sync_overflow``

3 Features Without a Cover Point
================================

The features below are checked, or left open, without a cover point of their
own. Run times are wall times of one run on the build machine of 8 cores
shared with other runs, where the same run was seen to vary by a factor of
two. Each row names the commit of its figures.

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
   * - Fetch error in a started job (7)
     - ``abort_fetch_started`` (the ring's first job) and
       ``abort_fetch_queued`` (behind a long job) fail a fetch burst late
       in a job. The test reads from the fetch pointer whether the job was
       aborted or dropped, and checks the error entry, the disabled ring,
       the job count, that no command from the failed slot on moved data,
       and for a dropped job that none of its commands did. The host then
       posts a copy of the job, and both outcomes end with the same memory.
   * - Jobs fetched ahead of their start (6.1, 6.4, 7)
     - ``test-unit-cmd`` and ``test-unit-reduced-cmd`` check the fetch pointer
       of each ring in every cycle. It may move back only in the cycle after a
       host load, and it may not pass the end of the last job of its ring known
       to have started. The testbench knows a job to have started from its
       commands offered at the engine ports, from the completed-job count and
       from the error entry of an abort. In five directed tests a job is held
       on the DMA while the next job of its ring is fetched ahead, as seen at
       the fetch port. The ring is then disabled, with or without a job of the
       other ring running, or its fetch pointer is written past the job while
       disabled, or a command that is not a JOB follows the job, or a fetch
       burst of the job fails. The job must not reach an engine or the job
       count, and the pointer must stay at its start. Once the ring is enabled
       again, the jobs from the fetch pointer on run in ring order and the
       pointer reaches the tail. After the enable, ``test_ahead_disable`` and
       ``test_ahead_two_rings`` also require bursts in the fetch port log
       that read each dropped job again from its start, and in
       ``test_ahead_disable``, ``test_ahead_loads`` and ``test_ring_moves``
       the dropped jobs ask for the job interrupt, so the interrupt count
       must equal that of the jobs that ran. The framing test ends with the
       ring disabled. In two more tests the job fetched ahead (B, 24 commands) is only partly
       fetched when its ring is disabled, as read from the fetch port log. In
       ``test_ahead_mid_fetch`` the held job A is of the same ring. A runs to
       its end, the fetch pointer is loaded with the start of a third job C and
       the ring is enabled. B must never reach an engine, C must run and the
       pointer must reach the tail. In ``test_ahead_same_ptr`` A is of the
       other ring. The pointer is loaded with its own value, B's slots are
       written again with new commands and the ring is enabled before A ends. B
       must be fetched again from its start and run once, and none of its
       commands fetched before the load may issue. Each of the seven tests runs
       in 300 to 650 cycles (commit 110cf11).
   * - Ring moves over commands fetched ahead (6.1)
     - A ring moves when a job of it is dropped at issue or its fetch pointer
       is loaded. The register block passes a write of RING_r_BASE_LO,
       RING_r_BASE_HI or RING_r_SIZE to the command processor as a load of the
       fetch pointer with its current value, and a FETCH write with one byte
       strobed as a load of the merged value, so ``test-unit-cmd`` and
       ``test-unit-reduced-cmd`` make these moves at the unit's ports. In
       ``test_ahead_drop_load`` job J1 of ring 1 holds the DMA while jobs B and
       C of ring 0 and J2 of ring 1 are fetched ahead, in the order B, J2, C as
       read from the fetch port log. Ring 0 is disabled, J1 ends and B is
       dropped at issue, which the testbench reads from the issue stage's drop
       output. While J2 runs, the pointer is loaded once with the value read
       and ring 0 is enabled. B and C must then run once each, in that order
       and from a new fetch, and the job count of ring 0 must be two.
       ``test_ahead_loads`` holds job J of ring 1 on the DMA while job B of
       ring 0 (slots 0 to 2) is fetched ahead. It disables ring 0, loads its
       pointer with 3 one to four times, or with the value read and then 3 as a
       base rewrite and a FETCH write do, and enables the ring before J ends. A
       FETCH write of 3 one byte at a time is the run with two loads. B must
       never reach an engine or the job count. Each of these six runs takes 120
       to 430 cycles. ``test_ring_moves`` posts random jobs of one to six
       commands on both rings (64 and 32 slots) for 90 steps, with the engines
       held and released at random. About a third of the steps move a ring. The
       ring is disabled until its running job has ended and a job fetched ahead
       may have been dropped. Its pointer is then loaded zero to four times, up
       to four cycles apart and while bursts of the ring may still be under
       way, with the start of its first job not started or of a later one. In
       three moves out of ten its base is changed with a load of the pointer
       read, and the ring is enabled again. An engine command that arrived at
       the fetch port before a move of its ring, or that belongs to a burst
       formed before it, and had not issued by then must never issue. Such a
       command is given a new id in its slot, so that the copy fetched again is
       told apart. The new ids are given once every burst of the ring formed
       before its last move has been answered. A burst formed in the cycle of a
       drop can be answered after the ring is enabled again, so the test waits
       for it there. Jobs skipped by a load must never run, and their slots are
       sometimes refilled with other commands, which must never be fetched. No
       job of a disabled ring may start, and at the end every job left in the
       rings must have run once, in ring order. The test counts the moves with
       two or more loads, and with a drop and a load, made while commands of
       the ring were between the fetcher and issue (20 and 9 at full size, 10
       and 5 reduced), and fails if the first count is zero. It runs in about
       7,200 cycles at full size and 9,200 reduced. A size write with a new
       value is not tried. The tests of this row add about 0.8 s to
       ``test-unit-cmd`` and 1.0 s to ``test-unit-reduced-cmd``, as the best of
       five runs of each test binary. ``make sweep-cmd-moves`` runs the random
       test for seeds 1 to 100 in both build sizes, outside CI, each followed
       by 20 rounds of ``test_drop_and_load`` and of ``test_reset_stale`` (next
       row). All 200 runs pass in 8 min. Every one of the 4,000 rounds of the
       first moved both rings in one cycle, and 1,731 of the 4,000 resets met a
       stale flag. The cycle counts are of commit 05126b5, and the times and
       the sweep of commit c2f59ba.
   * - Fetch errors and ring moves over commands fetched ahead (6.1, 7)
     - In every test of ``test-unit-cmd`` and ``test-unit-reduced-cmd`` a
       reference of the commands between the fetcher and issue numbers each
       push, and a move of a ring, read from the pointer load port and the
       issue stage's drop output, records the number of the next push. Each
       cycle the stale flag of every ring must match the reference for the
       oldest command in flight, the unit's count in flight and the buffer's
       count plus the decoder's stage valids must both equal the reference's
       count, and the decoder output must be the oldest command pushed. At
       issue a JOB pushed before a move of its ring must not start, a JOB of an
       enabled ring pushed after the last move must not be dropped, and a body
       command pushed before a move may leave only with a dropped or aborted
       job. The full run fails if no stale JOB reaches issue (50 at full size,
       36 reduced). In ``test_error_behind_stale_copy`` job A of ring 1 holds
       the DMA while job S of ring 0 (slots 0 to 2) is fetched ahead. Ring 0 is
       disabled and its fetch pointer loaded with 0, so S is stale. Job F is
       written at slots 0 to 3 and the ring enabled, and the read of slot 3
       fails once. Once S and F's JOB and slots 1 and 2 are in flight, the ring
       is disabled, F is written again under new ids (F2) and the ring enabled,
       and A is released. No error may be logged while A runs. Then F's error
       entry (cause, ring, command index, address and response) must be logged
       once, no command of S or F may issue, F2 must be the only job of ring 0
       to start and must run once, the pointer must reach the tail and the unit
       must go idle with nothing in flight. In ``test_two_errors`` job F of
       ring 0 is fetched ahead of A and its slot 3 fails twice. After the first
       error the host disables ring 0, loads its pointer with the value read
       and enables it, so F is fetched again and fails again. When A ends both
       entries must be logged and no command of F may issue, and once the ring
       is enabled F runs once from a third fetch. In ``test_error_waits_move``
       job Y of ring 1 fails at slot 3 behind A, and job B of ring 0 is posted
       and fails at slot 3 only after Y's error is held, so that B's JOB
       follows Y's and B's error waits at the fetcher while ring 0's pointer is
       loaded. When A ends Y's entry and then B's must be logged, no command of
       Y or B may issue and B, written again under new ids, must run once. It
       takes 251 cycles at full size and 350 reduced, about 0.05 s of each
       build's test as the best of five runs alone less the start of the
       binary. ``test_drop_and_load`` holds A while two jobs of each ring are
       fetched ahead, disables both rings, and when A ends loads ring 1's
       pointer with its own value in the cycle that the first JOB of ring 0 is
       dropped. None of the four jobs may run, and new jobs at both pointers
       must run once. A round fails if ring 0's first JOB was not fetched
       before the disable, if no JOB of ring 0 is dropped within 3,000 cycles
       of A's release, or if the dropped JOB is not at that job's start, and
       the pointers before the drop must equal the starts of the first jobs
       posted after A. In ``test_reset_stale`` both rings run random jobs with
       slow engines, ring 0 is disabled and its pointer loaded with its own
       value, and the unit is reset one to twelve cycles later. Nothing may be
       in flight or stale after the reset, and new jobs on both rings must run
       once. The last two run three rounds each (``test_reset_stale`` adds
       rounds, up to twelve, until a reset meets a stale flag) and fail if no cycle moved both
       rings, or if no reset met a stale flag. ``test_error_behind_stale_copy``
       and ``test_two_errors`` take 228 and 247 cycles at full size and 304 and
       325 reduced, and the three rounds of the last two take 995 and 1,180
       cycles at full size and 1,297 and 1,471 reduced. With the reference they
       add about 0.3 s to each build's test, so that ``test-unit-cmd`` takes
       2.5 s and ``test-unit-reduced-cmd`` 3.3 s, as the best of five runs of
       each test binary. The figures are of commit c2f59ba, and those of
       ``test_error_waits_move`` of commit a6757de.
   * - Second fetch error of a job whose first error is held (7)
     - ``test_two_errors`` without a load of the pointer
       (``+only=ferr_twice``, also run alone by
       ``test-unit-cmd-ferr-twice``): job A of ring 1 holds the DMA while job
       F of ring 0 is fetched ahead and the read of F's slot 3 fails. The
       host clears and sets ring 0's enable with no write of base, size or
       fetch pointer, and F is fetched again and fails again. When A ends
       both errors must be logged, no command of F may issue and the
       pointer must stay at F's start, and once the ring is enabled with
       good memory F must run once.
   * - Fetch errors logged at their own JOB behind a held error (6.1, 7)
     - Each command pushed by the fetcher is numbered by the stale reference
       of the row above, and the testbench records every JOB that leaves
       issue. An error entry is tied to the last JOB that left issue up to
       four cycles before it, and must be tied to the JOB of the failing
       copy of its job. ``test_ferr_move_after`` (``+only=ferr_move_after``,
       also ``test-unit-cmd-ferr-move-after``) runs the stimulus of
       ``test_two_errors`` and, after the second error, disables ring 0 and
       loads its fetch pointer with F's start before A ends. Before the load
       both JOBs of F must be in flight with no entry logged and both errors
       sent, and after it both must be stale. When A ends each entry must
       follow the JOB of its own copy, no command of F may issue and the
       pointer must stay at F's start, and once enabled F must run once.
       ``test_ferr_other_ring`` (``+only=ferr_other_ring``, also
       ``test-unit-cmd-ferr-other-ring``) holds job X of ring 0 on the DMA
       while job G of ring 1 and then job F of ring 0 are fetched ahead, as
       seen in the push order, and fails the read of F's slot 3. Ring 1's
       pointer is loaded with G's start, G is fetched again and the read of
       its slot 2 fails, and the pointer is loaded once more. The test
       requires G's second error to be sent while F's is unlogged, with F's
       JOB in flight ahead of the JOB of G's second copy, and that copy to
       be in flight and stale after the second load. When X ends, G's stale
       first copy must leave issue before F's JOB with no entry, F's entry
       must follow F's JOB and G's the JOB of G's second copy, and nothing
       of F or G may issue. With both rings enabled F and G must run once
       each.
   * - Ring enabled again during a fetch error abort (7)
     - ``test_ferr_reenable`` (``+only=ferr_reenable``, also
       ``test-unit-cmd-ferr-reenable``): job J of ring 0 (slots 0 to 14, DMA
       loads and stores) starts while the DMA holds every command it has
       started, and the read of slot 10 fails with SLVERR, so J is aborted.
       As soon as the ring's reads stop, the host clears and sets its enable
       with job K posted behind J, and the abort is held for 400 more
       cycles. J must not run again or reach the job count, and its abort
       must be the only one. Exactly one entry of cause 2 with the index and
       address of slot 10 must be logged. Eight cycles after the abort the
       fetch pointer must lie between J's end and K's end, and K must run
       once. ``+only=ferr_reenable_again`` (also
       ``test-unit-cmd-ferr-reenable-again``) makes a second read of slot 10
       fail as well, enables the ring again whenever it stops, and requires
       one entry for every fetch error sent. ``test_ferr_reenable_first``
       (``+only=ferr_reenable_first``, also
       ``test-unit-cmd-ferr-reenable-first``) reads J from slot 1, so that
       its first burst holds the JOB and slot 5, and the fetch port holds
       the beat of slot 5 until J's first command is offered at the DMA.
       That read fails with DECERR, and K is posted on ring 1. The test
       fails if J's first burst does not begin at slot 1 and reach slot 5.
       It requires the expectations of ``test_ferr_reenable``, with the
       fetch pointer exactly at J's end eight cycles after the abort and
       after K.
   * - Random fetch errors (6.1, 7)
     - ``test_ferr_random`` runs in the full run of ``test-unit-cmd`` and
       ``test-unit-reduced-cmd`` (seed 5, three rounds of 25 steps, and
       more up to twelve until an entry at an abort end and one without an
       abort have been logged). In the CI run of commit 794175d it took 3
       rounds and 4,309 cycles at full size and 4 rounds and 6,796 cycles
       reduced, well under 1 s each, and ``sweep-cmd-ferr`` runs
       it alone over seeds 1 to 20 with twelve rounds in both builds, about
       3 s a run, outside CI. Jobs of 1 to 12 commands (ring 0) and 1 to 7
       (ring 1) are posted with engines held at random, and a third of them
       carry a read that fails with SLVERR or DECERR on a random slot and
       beat, a quarter of those twice. The host disables a stopped ring and
       enables it again after a random time, toggles the enables, and writes
       the fetch pointer of a disabled, idle ring with its value or past a
       failed job, which it then gives up. Base and size are not written,
       and no host abort or DMA error is raised.

       The testbench decides from the fetch port, the pointer loads and the
       issue events which reads reach the fetcher. A read is discarded when
       an earlier read fails (every burst of either ring requested up to the
       last beat of the failing command), when its ring is loaded or a JOB
       of it is dropped at issue (in the cycle of its last beat included),
       or when its job is skipped at the end of an abort, and a command past
       the end of the job that its burst begins in is dropped. Every command
       that reaches the fetcher must be pushed, in order, and no other, and
       an error on a discarded read must not be logged, as section 7
       requires. The skip
       at the end of an abort is modelled but never changes the outcome
       here, because the failing read has already discarded every read of
       the job.

       Each counted error is classed from the JOB of its copy: started if
       that JOB left issue more than six cycles before the error, not
       started if later or never. Every counted error must give exactly one
       entry of cause 2 with its index, address and response. A started job
       must be aborted with the entry at the end of the abort and the
       pointer at the job's end within eight cycles of it. A job not started
       must be dropped without an abort and its JOB must not start. Its
       entry is logged at the JOB of its copy, in fetch order among such
       entries, or within four cycles of the error if the JOB itself
       failed, and the pointer must then stand within eight cycles at the
       end of the ring's last started job or its last load. No command of an
       aborted or given-up job may issue, the pointer never moves back
       without a write, every other job runs once in ring order, each round
       must end idle within 20,000 cycles, and each run must log at least
       one entry at an abort end and one of a job not started. All 40
       sweep runs pass (commit c05c302).
   * - Failed JOB met by a held error (7)
     - ``test_ferr_log_meet`` (``+only=ferr_log_meet``, also
       ``test-unit-cmd-ferr-log-meet`` and
       ``test-unit-reduced-cmd-ferr-log-meet``): job X of ring 0 runs with the DMA held,
       job A behind it fails on a body read so that its error is held, and
       job B of ring 1 fails on its JOB. Over 100 rounds the release of X is
       placed from 12 cycles before the post of B to 7 cycles after it, so
       that A's JOB reaches issue in the cycle that B's error falls due in
       some rounds. Every round must log each error exactly once, issue no
       command of A or B, count X alone and leave both pointers at the
       failed jobs' starts, and at least one round must bring A's JOB within
       two cycles of the last beat of B's JOB. It runs 10,912 cycles at
       full size and 15,376 reduced, in about 1 s (commit c05c302).

       The directed tests of this and the three rows above run after the
       other tests in the full run of ``test-unit-cmd`` and
       ``test-unit-reduced-cmd``. Each of the others takes 248 to 544 cycles
       at full size and 340 to 643 reduced, well under 0.1 s (commit
       c05c302).
   * - Fetch errors met by a ring enabled again, at the top level (6.1, 7)
     - The cases of ``dv/model/gen_ferr_cases.py`` run the stimulus of the two
       rows above through the whole NPU, in both builds and in normal mode in
       both simulators. In ``ferr_twice_ahead`` job X of ring 1 (a load of
       4,096 words, 1,536 in the reduced build, and a store of 8 words) runs
       while job F of ring 0 (a JOB and three pairs of a load of up to 8 words
       and a store of them) is fetched ahead, and the memory answers the first
       beat of F's command 3 with SLVERR in the first two bursts that hold it.
       The host waits until ring 0 reads disabled, checks that X still runs,
       clears and sets the enable, and waits for the second error in the same
       way. Once X is counted the NPU must go idle within 3,000 cycles with two
       log entries, ring 0 disabled, its fetch pointer at F's start and no job
       of it counted. The host then enables ring 0 and F must run once. In
       ``ferr_reenable_abort`` ring 0 starts at pointer 32 with job J (slots 32
       to 53: a JOB, a load of 1,024 words read 1,000 cycles after each AR, and
       ten pairs). The burst that holds slot 42 comes 300 cycles late with
       SLVERR on that slot's first beat. The host waits until the ring reads
       disabled, posts job K at slots 54 to 56, and clears and sets the enable,
       checking before and after that a job still runs. J's slots and its load
       may be read once only, the pairs ahead of slot 42 may move each beat
       once, those from slot 42 on none, and K's transfers exactly once. The
       fetch pointer is read at every host poll and must stay from 32 to 57 and
       never move back. One entry of cause 2 with index 42 and the address of
       slot 42 must be logged, K counted and the pointer left at 57. Every log
       entry of both cases is checked against the exact address of the failed
       slot, and the memory must have failed as many bursts as the case asks. A
       wait that is never met ends the case at its watchdog of 15,692 cycles
       (10,572 reduced) for ``ferr_*twice_ahead`` and 8,100 for
       ``ferr_*reenable_abort``. ``ferr_twice_ahead`` passes in 4,425 cycles
       (2,004 reduced) and ``ferr_reenable_abort`` in 1,356 (1,344 reduced).
       Verilator takes 26 and 10 s at full size and 4 and 3 s reduced, and
       the second simulator 13, 6, 2 and 2 s (make test). ``test_ferr_cases``
       of ``make test-model`` checks that the committed cases are the
       writer's, and reads from their files alone that F's and K's
       destinations hold their sources, that the pairs of J from slot 42 on
       keep their bytes and that the fault, the log entries and the beat
       counts name the slots and transfers of the jobs.
   * - Commands fetched before a ring move (6.1)
     - ``make formal-cmd_stale`` proves the stale flags of
       ``cpr_cmd_stale`` unbounded (Cupar-NPU Formal Proofs, section 2.5).
       The issue stage's drop is left to the tests above.
   * - Ring position writes (6.1, 6.4, 8)
     - ``test-unit-csr`` writes RING_r_BASE_LO, RING_r_BASE_HI, RING_r_SIZE
       and RING_r_FETCH of each ring, with full and partial strobes, in five
       states: disabled and idle, enabled, disabled with a job of the ring
       running, enabled and running, and disabled while a job of the other
       ring runs. Writes must end with PSLVERR and change nothing in the
       second to fourth states, and be taken in the first and last. The
       testbench stands in for the command processor by loading its fetch
       pointer from ``o_ring_ptr_load`` and ``o_ring_ptr_value``. A taken
       FETCH write must load the strobed bytes over the current pointer in
       one cycle, a refused write must load nothing, and every read of
       FETCH must return the expected pointer. Every taken write of
       BASE_LO, BASE_HI or SIZE that strobes a byte of the field (any byte
       for BASE_LO, byte 0 for BASE_HI and SIZE) must load the ring's own
       fetch pointer, unchanged, in exactly one cycle, and no other ring
       may load. The pointer is set to a random value before each position
       write, so a load of PWDATA or of an old pointer is seen. A taken
       write that strobes no byte of the field may load the unchanged
       pointer or not, because the specification does not settle it. 400
       random position writes from random ring states follow the directed
       ones, and the test fails if a register was not written both taken
       and refused, with and without its field strobed. 18,082 cycles,
       0.2 s of simulation (commit c01e23e).
   * - Ring disabled while a job runs, with the next job fetched ahead
       (6.1, 6.4)
     - The cases of ``dv/model/gen_ring_cases.py`` post a job A of about 4,500
       cycles (a load of 4,096 words, 1,536 in the reduced build, and short
       loads and stores) and a job B (a load of 96 words, a FENCE with its
       interrupt and a store to an area of other bytes) with one tail write on
       a ring of 64 slots. Once a job runs and the last R beat of B's slots has
       been taken at the port, the host clears the ring's enable. After A is
       counted and 300 more cycles, the test checks that the job count is still
       A's, that no job runs, that the fetch pointer reads B's first slot, that
       IRQ_STATUS holds only what A asked for (nothing), and that no burst read
       B's source or wrote B's destination, whose bytes are unchanged.
       ``ring_disable_ahead`` and ``ring_reduced_disable_ahead`` then enable
       the ring and B runs. ``ring_refetch_skip`` and
       ``ring_reduced_refetch_skip`` place a third job C behind B, write the
       fetch pointer to C while the ring is disabled and then enable it: B
       never runs and C does, the count is two and the expected memory is the
       model's of A and C. Each runs in normal mode in both simulators, the
       full-size ones with backpressure too. About 25 s (30 s with
       backpressure) in Verilator at full size, 3 to 5 s reduced, and 1 to 6 s
       in the second simulator once it has compiled. ``test_ring_cases`` of
       ``make test-model`` checks that the committed cases are the writer's and
       reads from their files alone that B's destination holds B's rows or its
       own bytes. The times are of commit 1d6470a.
   * - Ring moved twice with jobs fetched ahead (6.1, 6.4)
     - The ring-move cases of ``dv/model/gen_ring_cases.py`` use rings 0 and 1
       of 64 slots. A job of ring 1 (a load of 4,096 words, 1,536 in the
       reduced build, and a store of 8 words) runs while jobs of ring 0 are
       fetched, and ring 0 moves twice before they can start. In
       ``ring_move_drop_load`` the host posts jobs B and C (copies of 32 words)
       on ring 0 and a second job J2 of 2,048 words (768 in the reduced build)
       on ring 1, and waits until each has been fetched by a burst of its own.
       It then disables ring 0, so B is dropped at issue when the first job
       ends, and checks that J2 has started and that the fetch pointer reads
       B's start. While J2 runs the host writes that value to the fetch pointer
       and enables the ring. B and C must run once each and in that order. The
       count of ring 0 is two, the source and destination of each copy see the
       beats of one transfer, and every write burst of B comes before the first
       of C. ``ring_move_two_loads``, ``ring_move_base_load`` and
       ``ring_move_byte_load`` post B (a copy of 64 words) alone. Once B has
       been fetched the host disables ring 0 and, while the job of ring 1 still
       runs, writes the fetch pointer past B twice, or the base with its own
       value and then the fetch pointer, or the fetch pointer one byte at a
       time (PWDATA 0xFFFFFF03 with PSTRB 0b0001, then 0xFFFF00FF with
       0b0010, so that a register block that ignored PSTRB would read
       0x00FF). It reads the pointer back and enables
       the ring. B must never start. No beat reads its source or writes its
       destination, whose bytes are unchanged, the count of ring 0 stays zero
       and ring 0 raises no job-done interrupt. Each case checks after the
       disable and after the enable that the job of ring 1 still runs, and
       waits 500 cycles after the end before its final checks. The
       ``ring_reduced_move_*`` cases are the same on the reduced build. They
       run in normal mode only, in both simulators. In Verilator
       ``top-case-ring_move_drop_load`` takes 26 s and the other three 18 to 19
       s, and the reduced ones (``red-case-NAME``) 2 to 4 s. In the second
       simulator (``sim2-case-NAME``, ``sim2-red-NAME``) the full-size ones
       take 1 to 3 s and the reduced ones about 1 s. ``test_ring_cases`` of
       ``make test-model`` checks that the committed cases are the writer's,
       and reads from their files alone that each job's destination and beat
       counts are those of a job that runs or of one that is skipped. The times
       are of commit dcf176c.
   * - Ring moved by a write of its base or size alone with a job fetched
       ahead (6.1, 8)
     - ``ring_move_base_only`` and ``ring_move_size_only`` of
       ``dv/model/gen_ring_cases.py`` use rings 0 and 1 of 64 slots. The job
       of ring 1 (a load of 4,096 words, 1,536 in the reduced build, and a
       store of 8 words) runs while job B of ring 0 (a copy of 64 words) is
       fetched. Once B's slots have been read, the host disables ring 0 and
       writes one register with full strobes. In ``ring_move_base_only`` it
       writes RING_0_BASE_LO = 0x5A40, a second area whose slots 0 to 2 hold
       a job B2 of the same shape with other addresses. In
       ``ring_move_size_only`` the ring starts at fetch pointer 40 with B at
       slots 40 to 42, and the host writes RING_0_SIZE = 5, so that pointer
       40 addresses slot 8, which holds B2. The host reads the register and
       the fetch pointer back and enables the ring while the job of ring 1
       still runs. B must never start and B2 must run once. No beat touches
       B's source or destination, B2's see the beats of one transfer and
       its destination holds its source, RING_0_JOBS is 1 and the fetch
       pointer reads B's end. The ``ring_reduced_move_*`` twins are the same
       on the reduced build, and all run in normal mode in both simulators.
       ``top-case-NAME`` takes 24 to 26 s, ``red-case-NAME`` 3 s, and
       ``sim2-case-NAME`` and ``sim2-red-NAME`` 1 to 3 s (commit 92bed56).
       ``test_ring_cases`` of ``make test-model`` reads from the case files
       that the host writes one base or size and no fetch pointer, that B
       and B2 lie in distinct slots, and that only B2's destination holds
       its source.
   * - Error response inside an interleaved read burst (2, 7)
     - ``ileave_err_slverr`` and ``ileave_err_decerr`` in interleave mode
       fail one beat of a row in the middle of a multi-row load. The memory
       model answers OKAY up to a random beat of that burst and the error
       from there on, and the run fails unless an error beat comes while a
       burst of another ID is open. The test checks the log entry (cause,
       ring, command index, response, and an address and ID of a burst
       answered with an error), the ring's fetch pointer and enable, the ID
       rotation after the abort, and the memory after a clean job of the
       same loads.
   * - Peer reset in mid-traffic (5.4)
     - ``sync_peer_reset_mid`` resets the peer model while the NPU's
       request waits for its acknowledge and the peer holds unsent signals.
       It checks that the request is held, that the counters equal the
       signals taken at the port, that the queue drains into the restarted
       peer, and the host recovery of section 5.4 to a clean second job.
   * - Bias and rescale vectors across small tiles
     - The ten ``pp_tile_*`` cases (``dv/model/gen_tile_cases.py``) run
       TMATMUL and POST with bias and rescale along N and M, immediates,
       rotary, combine and several segments, with M and N that leave
       partial tiles (M of 1, 2, 3 and 33) and K of one or two blocks, so
       that tiles follow each other as fast as the PPA takes them. Every
       vector element has its own value and the exponents of neighbouring
       elements differ, so that a value taken from the wrong tile, row or
       column changes the result. ``pp_tile_b2b`` issues eight commands
       per core back to back with changing vectors. The expected results
       come from the model, in both simulators.
   * - Residual knots at the ends of their range (5.10.1)
     - ``fn_knot_extremes`` loads tables of knots at -128 and 127 and reads
       every cell of each function at w of 0, 1, 2, the middle and 2^W - 1,
       in both simulators.
   * - MXFP8 and MXFP4 elements (3.4 to 3.7)
     - The model tests are ``test_fp_formats`` (every E4M3 and E2M1 code, the
       grid rounding at every binade of the block maximum, requantization),
       ``test_fp_engines`` (every format pair of TMATMUL, MXFP8 output, POST,
       REDUCE, V append, the review cases) and ``test_layer_fp`` (the
       floating-point layer's commands), 73 tests in 11 s of ``make
       test-model`` on commit d250e95. On the design, the units' rows below and
       the top-level cases of section 3.
   * - Floating-point command fields (5.6 to 5.9)
     - ``test-unit-cmddec`` and ``test-unit-reduced-cmddec`` run 53 directed
       commands first, each with the verdict written from the command tables:
       every new field legal, each new check (comb_fp8 without a combine,
       in_fi32 with in_fp8 for POST and REDUCE, the formats of a TMU copy or
       zero fill) alone making a command malformed, the table load's exemption,
       and the pitch and gbuf-reach edges of MXFP4 and MXFP8 operands and MXFP8
       output. The random mix fails unless every new field is seen legal and
       every new check alone decides at least one malformed command. About 2 s
       each on commit 7713454.
   * - Combine tensor pitches (4.2, 5.6)
     - After the directed commands, ``test-unit-cmddec`` and
       ``test-unit-reduced-cmddec`` run 13 TMATMUL commands of each build size
       on the combine tensor, written by ``dv/unit/cmd/gen_cmd_cases.py`` with
       the verdict and region sets of the model's decoder. They hold the
       combine tensor's pitch_k and pitch_g at and below the MXINT8 tile with
       out_fmt none, with IN0 stationary, on a second segment and with
       comb_fp8, pitches that no tensor uses, and MXINT8 and FI32 outputs. Six
       are malformed. The reference checks of the testbench hold the same rule,
       so the random mix checks it too.
   * - Rotary table pitch (4.2, 5.6)
     - The same runs take 9 more TMATMUL commands of each build size from
       ``dv/unit/cmd/gen_cmd_cases.py``, with the model's verdict and region
       sets, on the pitch init_b of the rotary cos and sin tables. Rows init_a
       to init_a + m - 1 that cross a row group, from init_a 0, BLOCK / 2 and 2
       x BLOCK - 1 and on a second segment with IN1 stationary, take init_b at
       the MXINT8 tile or below it. Rows in one group take init_b of 0 and 1,
       which is not used. Four are malformed. The reference checks of the
       testbench hold the same rule.
   * - DMA rows near 64 KiB (5.5)
     - The same runs take 18 more DMA commands of each build size from
       ``dv/unit/cmd/gen_cmd_cases.py``, with the model's verdict and region
       sets, as loads and as stores. Their rows are long enough that row_bytes
       + BLOCK - 1 needs a seventeenth bit, or just short of it. Rows of 65,535
       and 65,534 bytes start at gbuf_addr 0, a row of 65,534 bytes is repeated
       21 times with no stride from gbuf_addr 456, and a row of 65,535 bytes
       starts at the last gbuf word and one word too late to fit (gbuf_addr
       14,337 at BLOCK 32). Rows of 65,536 - BLOCK and 65,537 - BLOCK bytes end
       at the last gbuf word and one word past it. No such row fits the gbuf at
       BLOCK 8, so there all 18 are malformed and the end cases start at words
       0 and 1. At BLOCK 32 eight are malformed. With the cases of the three
       rows the runs take 2 s and 1 s on commit 840c00e.
   * - Decoder checks against the model (4.2, 5, 6.3)
     - ``make probe-cmddec``, outside CI, writes random commands of every
       opcode with ``dv/unit/cmd/probe_cmd_cases.py`` (4,000 of each class,
       12,000 TMATMUL and 8,000 POST, 48,000 for each build size) with the
       verdict and region sets of the model's decoder, and runs them through
       the binaries of ``test-unit-cmddec`` and ``test-unit-reduced-cmddec``.
       Each command starts well formed with its tensors laid out in the gbuf,
       and up to three fields are then moved to the edge of a check: a range to
       the last gbuf word or one past it, a pitch to a tile size or one below,
       counts at their limits, reserved codes and bits, the format fields,
       unused segments, rotary, combine, table loads and TMU ranges that meet.
       The testbench writes the decoder's verdicts, and the script sorts every
       difference by the check that differs and fails on one that Known Issues,
       section 5, does not list. It took 43 s with the rebuild of both
       testbenches on commit c67a97f.
   * - Product exponents of the floating-point formats (3.2, 3.6)
     - ``test-unit-acc`` drives product exponents from -286 to 258, and tiles
       of every exponent of -286, -285, -270, -257, -129, 127, 128, 200, 257
       and 258 with S of 1, -1 and the largest and smallest dot product against
       24 running values (both signs at E = -128, small and large E, zero,
       saturation and the mask code), each as a first and as a later K step,
       against ``acc_step`` of the model. 7 s, and 2 s reduced, on commit
       7713454.
   * - MXFP8 REDUCE (3.5, 3.6, 5.8)
     - ``test-unit-red`` and ``test-unit-reduced-red`` run 19 MXFP8 REDUCE
       commands per build size as a second part with its own gbuf image: each
       kind masked and not, every E4M3 code, X of -128, -120, -119 and 127,
       fully masked rows, grid drops and ties, and a rate case for sum and max.
       The expected values come from the model's REDUCE. 13 s and 2 s on commit
       7713454.
   * - MXFP8 and MXFP4 operands of the array (3.4, 3.6, 5.6)
     - The core testbench drives the matrix core directly. It checks every MAC
       row against its own conversion of the operands (section 3.6) and the
       output tiles against the model. ``core_fmt_i8``, ``core_fmt_i4``,
       ``core_fmt_f8`` and ``core_fmt_f4`` run each IN1 format against one IN0
       format with either operand stationary, and ``core_r8_fmt`` five pairs on
       the reduced build. ``core_fp8_edge`` runs blocks of the edge codes
       (0x7F, 0xFF, 0x80, subnormals, 448), zero blocks and exponents of -128
       and 127 against each other and against the integer formats,
       ``core_fp8_spec_pair`` the block pair of section 3.6 whose product is 0,
       and ``core_rand_fp_s231`` and ``core_rand_fp_s232`` every format with
       the inits and the segments. ``core_rate_fp8``, ``core_rate_fp4`` and
       ``core_rate_k2_fp4`` keep the bounds of ``core_rate`` and
       ``core_rate_k2``, and ``core_rate_k2_fp8`` is a known failure. Each
       takes 3 s or less of ``make test-unit-core`` on commit ae73e15.
   * - Padding of partial four-bit tiles (4.1)
     - ``core_fmt_pad4`` runs MXINT4 and MXFP4 operands of odd row counts
       against each other and against MXINT8 and MXFP8, IN1 stationary at N of
       13 and 31, IN0 stationary at M of 13, the streamed operand of 13, 31 or
       45 rows, and one command of two segments. ``core_r8_fmt_pad4`` does the
       same on the reduced build. The unused high half of the last word of
       every four-bit tile of an odd row count holds random non-zero nibbles,
       the exponent bytes of missing rows are random, and so is every gbuf word
       that no tile uses. Every gbuf word is in the expected file, so a write
       outside the output tiles fails the case as well. The writer stops if the
       model's output changes with the padding. The two cases take 2 s and
       under 1 s in ``dv/unit/core/run_core.sh`` once the testbench is built,
       on commit f66a85a. ``fp_pad4`` holds the same padding in system memory,
       and ``fp_mm_partial`` loads MXFP4 operands of odd row counts whose
       partial tiles hold random bytes wherever they have no row. Both are
       listed in the table of floating-point cases below.
   * - MXFP8 input and combine tensors of the PPA (3.5, 5.6.1, 5.7)
     - ``make test-unit-ppaarith`` converts every E4M3 code at 35 block
       exponents (every X from -128 to -116, 120 to 127, and a spread between)
       and every code of a masked input at four, and runs 3,000 random operands
       through the input conversion, the combine multiply and the combine add,
       19,416 vectors in all against ``fp8_to_fi32`` of the model, in 1 s on
       commit e3b1277. The cases below are written by
       ``dv/model/gen_fp_pp_cases.py``, and every MXFP8 tensor in them holds
       each code at the block exponents -128, -120, -119, 0 and 127.
       ``core_fp8_comb_mul``, ``core_fp8_comb_add`` and ``core_r8_fp8_comb``
       run TMATMUL with an MXFP8 combine tensor and MXINT8 or FI32 output in
       the core testbench, and ``core_fp8_rate_k2_comb`` measures the rate with
       it that the README gives (section 5). The ``ppa_core_*`` cases run POST
       with MXFP8 input, masked and not, and with MXFP8 or MXINT8 combine
       tensors in ``tb_ppa_core``, a core testbench that takes POST, by
       ``dv/unit/ppa/run_ppa_core.sh``. ``ppa_core_fp8_rate`` checks the values
       a cycle through bias and rescale against a bound of 15.84, and its
       measured rate is given in the README, section 5. Each case runs in 2 s
       or less once the testbench is built, on commit e3b1277.
       ``test_fp_pp_cases`` of ``make test-model`` checks that the committed
       cases are those the writer gives, in 2 s on commit 4973b57.
   * - MXFP8 output of the PPA (3.5, 5.6.1)
     - ``test-unit-requant`` and ``test-unit-reduced-requant`` drive 1,844 rows
       of FI32 values into the requantizer of each build, every row once as
       MXFP8 and once as MXINT8 with out_masked at random, and compare each row
       word and exponent word with ``requant_fp8_block`` and ``requant_block``
       of the model (``dv/unit/ppa/gen_requant_vectors.py``). The rows hold
       zeros, mask codes, fractions that are not normalized, every exponent of
       the block maximum, the four maxima of the table in 3.5, values on and
       beside the ties of the grid, subnormal results and blocks whose X is
       limited to -128 or 127. Each run takes 1 s on commit 8d13b53. The seven
       ``core_fp8out_*`` cases of ``test-unit-core``
       (``dv/model/gen_fp_out_cases.py``) run TMATMUL with MXFP8 output through
       a core in both orientations, with the causal mask, bias, rescale,
       combine, the partial-sum init, a change of output format and the reduced
       build, in 0 to 2 s each on commit 8d13b53. ``core_fp8out_rate_k2``
       measures the rate of MXFP8 output, which the README gives (section 5).
   * - Every element code through a copy and the DMA (5.5, 5.9)
     - ``tmu_copy_all_codes`` copies eight rows that hold each byte value
       once, with exponent bytes of -128 and 127, into a tile of random
       words, and ``reduced-tmu_reduced_copy_all_codes`` spreads the codes
       over eight tiles of four rows. Each passes in both simulators in
       2 s or less (``make top-case-tmu_copy_all_codes``,
       ``sim2-case-tmu_copy_all_codes``, ``red-case-`` and ``sim2-red-``
       of the reduced one). The times are of commit 8baddc0.
   * - MXFP8 V append in the tensor unit (3.3, 3.5, 5.9)
     - The unit testbench drives the tensor unit directly. Its reference
       package is
       first checked against 153 single rows appended by the model
       (``dv/tests/cases/tmu_fp8_rows``, written by
       ``dv/unit/tmu/gen_fp8_rows.py``). The unit then runs those rows,
       every E4M3 code among the older elements at X of -128, -120, -119,
       127 and nearer zero, rows of zeros and 0x80, and repeated appends
       into one tile, in all four pairs of formats, and its random appends
       take random formats. ``make test-unit-tmu`` passes in 31 s and
       ``make test-unit-reduced-tmu`` in 1 s on commit b9654ff.
   * - MXFP8 and MXFP4 at the top level (3.4 to 3.6, 5.6 to 5.9)
     - The ``fp_*`` cases of ``dv/model/gen_fp_cases.py``, listed in the
       table of floating-point cases below, run in both simulators and the
       reduced build. ``test_fp_cases`` checks in the model that they hold
       what they are written for: all 32 pairs of operand format and
       stationary operand, the review block pair, the table of block maxima
       of 3.5, every E4M3 code in the stored tile, the rows without a key
       in the softmax chain and a raised exponent in each V append.
       ``test_partial_tile_fill_leaves_the_result`` writes ``fp_mm_partial``
       again with its random fill left zero and checks that every byte the
       NPU writes is the same.
   * - RREADY and BREADY low
     - The specification leaves them to the NPU, so they are not a
       stimulus.
   * - Partial strobes on the read-write registers (8)
     - The register mode (``mm_i8i8_in1stat--regs``,
       ``reduced-reduced_mm--regs``, and ``sim2-`` of both) writes RING_r_FETCH
       of every ring, disabled, with PWDATA 0x691bdf94 over 0x3b33 under PSTRB
       1100, 0001, 0010 and 0000, then each strobe value and eight random ones
       over random values, and IRQ_ENABLE, RING_r_BASE_LO, BASE_HI, SIZE
       (values 1 to 15 only), TAIL and ENABLE and four SYNC_COUNT_i the same
       way, 496 writes. Each read must give the byte merge of the value read
       before the write and PWDATA under PSTRB, under the field's mask, with no
       PSLVERR. ``test-unit-csr`` checks the same FETCH writes at the fetch
       pointer load of the register block. Run times of a whole run on commit
       1ec946c are 30 s and 7 s in Verilator, 5 s and 2 s in the second
       simulator, and under 1 s for the unit.
   * - Reset of one cycle in mid-traffic (9)
     - ``rand_s1--reset_short``, ``sync_pair--reset_short`` and
       ``reduced-reduced_mm--reset_short``, in both simulators (mode
       ``reset_short`` of section 1.2). Six resets in the DMA cases, taking AR,
       W and AW waiting for ready and bursts open with no request in turn, and
       three in ``sync_pair`` while the NPU's SIGNAL waits for the peer. The
       run prints, for each of the handshake outputs, how many resets found it
       high in the cycle before the reset, in the cycle with ``i_rst_n`` low
       and in the first cycle after it, and it fails if no reset found ARVALID,
       AWVALID, WVALID, RREADY and BREADY high before it (the SIGNAL's request
       in ``sync_pair``). For every reset of any length the port monitor checks
       the outputs at the first edge with ``i_rst_n`` high, and three
       assertions check that ARVALID, AWVALID and WVALID stay high until their
       handshake while ``i_rst_n`` is high. Run times of a whole run on commit
       1ec946c are 38 s, 57 s and 8 s in Verilator and 6 s, 7 s and 3 s in the
       second simulator.
   * - Performance figures (10)
     - Measured by ``make perf-mac`` and ``make perf-bus`` outside CI (section
       1.4), with the figures given in the README, section 5.
   * - Function and REDUCE rates with both cores at once (5.6.1, 5.8)
     - ``fn_both_cores`` runs exp on core 0 (TMATMUL) and SiLU on core 1 (POST)
       in the same cycles beside a TMU copy, and ``reduce_both_cores`` runs two
       REDUCE commands on each core in turn, each case also in backpressure
       mode. They check the memory against the model and each engine's values a
       cycle, by its busy counter, against 0.875 to 1.0625 of the
       specification's rate. Both pass in both simulators (3.975 and 4.001
       values a cycle per PPA, 7.965 for the engine, 0.988 words a cycle for
       the reduction unit, on commit 41a7099).

The floating-point cases are listed below with the wall time of one passing run
on commit f43bab1, from ``make top-case-<case>``, ``top-mode-<case>--<mode>``,
``red-case-<case>`` and their ``sim2-`` targets.

.. list-table:: Floating-point cases
   :header-rows: 1
   :widths: 28 48 12 12

   * - Case
     - Contents
     - Time
     - Time, second simulator
   * - ``fp_mm_pairs_a``, ``fp_mm_pairs_b``
     - TMATMUL of the 16 pairs of MXINT8, MXINT4, MXFP8 and MXFP4, eight
       each, at M = 40, N = 13 and K = 2, IN0 stationary for half of the
       pairs, MXINT8 (some masked) or FI32 output, both cores. The odd N
       leaves the high half of the last MXFP4 and MXINT4 word empty.
     - 28 s, 28 s
     - 14 s, 17 s
   * - ``fp_mm_fp8_out``
     - MXFP8 output: plain, at operand exponents 110 to 127, causal
       (masked and not) with six rows without a key, bias and rescale,
       partial sum, rotary on MXFP8 by MXFP4, and combine with an MXFP8
       tensor
     - 37 s
     - 11 s
   * - ``fp_mm_corners``
     - All-zero and zero-filled blocks, blocks of 448 at X = 127 and
       -128 against each other, against MXINT8 blocks of -128 and 127 at
       both exponent limits and against MXFP4, subnormals, the codes 0x7F,
       0xFF and 0x80, and the block pair [448, 0.5, 0, ...] against
       [0, 448, 0, ...] at X = 0
     - 15 s
     - 3 s
   * - ``fp_mm_corners--reset_mid``
     - The same with a reset in mid-traffic
     - 92 s
     - 8 s
   * - ``fp_post_corners``
     - POST of MXFP8 input, masked and not, at X = -128, -125, -120,
       -119, 126 and 127 with the special codes and a fully masked row,
       to MXINT8, FI32 and MXFP8, FI32 input with the block maxima 1.75,
       1.8125, 1.9 and 1.99 times 2^b at eleven binades to MXFP8, MXINT8
       input to MXFP8, and MXFP8 combine tensors
     - 36 s
     - 5 s
   * - ``fp_reduce_corners``
     - REDUCE maximum, sum and sum of squares of MXFP8 input, masked and
       not, with the same rows, a fully masked row, and blocks at X from
       120 to 127 and from -128 to -122
     - 18 s
     - 2 s
   * - ``fp_softmax_causal``
     - Causal TMATMUL of MXFP8 queries and keys to MXFP8 scores, REDUCE
       maximum, POST exp to MXINT8 and REDUCE sum, for a head from the
       first token and a head with three queries before its first key
     - 30 s
     - 3 s
   * - ``fp_v_append``
     - V append with each pair of src_fp8 and dst_fp8, a token that
       raises block exponents, a zero-filled destination tile and old
       elements of 0x7F, 0x80 and 0xFF
     - 14 s
     - 2 s
   * - ``fp_store_all_codes``
     - An MXFP8 tile with each code once, read by a TMATMUL and stored
       whole at an odd address and in 27-byte pieces with strobes
     - 5 s
     - 1 s
   * - ``fp_rand_s1``, ``fp_rand_s2``, ``fp_rand_s3``
     - Six random TMATMUL and POST commands each over every format, with
       inits, bias, rescale and combine
     - 25 s, 23 s, 26 s
     - 2 s, 2 s, 4 s
   * - ``fp_rand_s1--backpressure`` to ``fp_rand_s3--backpressure``
     - The same in backpressure mode, the second simulator running
       ``fp_rand_s2`` alone
     - 41 s, 45 s, 45 s
     - 4 s
   * - ``fp_err_axi_then_clean``
     - SLVERR in the middle of the load of an MXFP4 weight tensor, then a
       clean job of MXFP8 by MXFP4 with MXFP8 and FI32 output. The
       backpressure mode runs in the second simulator only.
     - 13 s
     - 1 s, 2 s
   * - ``fp_pad4``
     - Six TMATMUL commands with MXINT4 or MXFP4 operands of 7 to 45
       rows, IN0 stationary at M = 13 and IN1 stationary at N = 13 and 31,
       on both cores. The high half of the last word of each four-bit
       tile of an odd row count holds random non-zero nibbles, and the
       exponent bytes of missing rows are random.
     - 14 s
     - 4 s
   * - ``fp_mm_partial``
     - Two jobs, MXFP4 by MXFP4 at M = 45, N = 37, K = 2 and MXFP8 by
       MXFP4 at M = 13, N = 45, K = 3, with both stationary operands,
       MXINT8, MXFP8 and FI32 output, on both cores. The operands are loaded
       tile by tile and in groups at odd system addresses, and every partial
       tile holds random bytes in its missing rows, their exponent bytes and
       the high half of the last word of an odd MXFP4 tile.
     - 7 s
     - 2 s
   * - ``reduced-fp_reduced_pairs``
     - The 16 pairs with the other stationary operand, at M = 12, N = 11
       and K = 2
     - 11 s
     - 8 s
   * - ``reduced-fp_reduced_misc``
     - Causal MXFP8 output, POST and REDUCE corners, the block maxima and
       V append in the reduced build
     - 3 s
     - 2 s

4 Results
=========

The cover points of section 2 that ``make coverage-check`` reached are given
in Code Coverage, section 4.

4.1 Interleaved Read Data
-------------------------

In interleave mode the memory model and the port monitor both count the R
beats taken while a burst of another ID is open with beats still to come,
and the run checks that the two counts agree. The counts of the interleave
runs in ``.ci/run`` on commit a818a86 are given below for the first
simulator (``make test-top``, seed 7) and the second (``make
test-top-sim2``, seed 7), with the error beats among them.

.. list-table:: Interleaved R beats per run
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Run
     - Beats
     - Error beats
     - Beats, second simulator
     - Error beats, second simulator
   * - ``ileave_rows--interleave``
     - 812
     - 0
     - 873
     - 0
   * - ``ileave_err_slverr--interleave``
     - 666
     - 4
     - 691
     - 3
   * - ``ileave_err_decerr--interleave``
     - 793
     - 12
     - 872
     - 9
   * - ``mm_unaligned--interleave``
     - 145
     - 0
     - 117
     - 0
   * - ``rand_s2--interleave``
     - 199
     - 0
     - 323
     - 0
   * - ``store_order--interleave``
     - 56
     - 0
     - 76
     - 0
   * - ``abort_dma_slverr--interleave``
     - 7499
     - 0
     - 8472
     - 0
   * - ``err_axi_then_clean--interleave``
     - 0
     - 0
     - 0
     - 0

``err_axi_then_clean`` declares ``interleave_none``, because its two loads
of a job write one gbuf region and the scoreboard keeps their reads apart.
