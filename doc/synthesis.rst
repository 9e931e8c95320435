.. ============================================================================
.. synthesis.rst  Synthesis results of the NPU at the slow corner
.. ============================================================================

#####################
Cupar-NPU Synthesis
#####################

The full-size design (two 32x32 cores, 16 gbuf banks) is synthesized to the
ASAP7 RVT standard cells at the slow corner (SS NLDM) for one 450 MHz clock
(2220 ps). The memory macros ``fakeram7_256x256`` and ``fakeregfile_32x46``
are black boxes with their own Liberty timing. All figures below were
measured by ``make synth`` on the RTL of the same working tree, unless a
section names ``make synth-reduced``. They move with every RTL change, so the
reports in the build folder are the reference, not this page.

.. contents::
   :depth: 2

1 Running Synthesis
===================

``make synth`` synthesizes ``cpr_npu`` from ``rtl/cpr_npu.f`` with the
constraints ``syn/cpr_npu.sdc`` and writes the netlist, the reports and the
log into ``build/synth``. ``make synth-reduced`` does the same for
``rtl/cpr_npu_reduced.f`` (``CPR_REDUCED``: one 8x8 core, two banks) into
``build/synth-reduced``. The tool, its version and its script are described
in ``tools/README.rst``. The run needs ``FLOW_HOME`` to point at
OpenROAD-flow-scripts, whose ASAP7 platform holds the libraries, the LEF
files and the wire resistance and capacitance.

Logic is optimized across module borders, and the cells are grouped back
into their modules afterwards, so that area can be reported per unit without
changing the result. The run fails on a latch in the netlist, a combinational
loop, a net with several drivers, an undriven net or an open input. Two flop
arrays are larger than the default limit on arrays built from registers and
are accepted explicitly: the shadow operand tile of ``cpr_mpa_stat``
(8,192 bits, read whole every cycle) and the write queue of ``cpr_dma_gbwr``
(4,368 bits, two write ports).

The files below are written by every run.

.. table:: Synthesis outputs

   ==================  ==========================================================
   File                Contents
   ==================  ==========================================================
   cpr_npu.v           Gate netlist, hierarchical
   synth.log           Log of the run
   summary.rpt         Cells, areas, area shares, worst slack, latches, run time
   results.rpt         The tool's own totals of cells, area and slack
   units.rpt           Standard-cell and macro area per unit
   paths.rpt           Failing endpoints per unit, failing path groups, and the
                       worst path of the ten worst groups in full
   endpoints.rpt       Every timed endpoint with its slack and start point
   timing.rpt          The 20 worst endpoints in full
   estimate.rpt        Latest paths and largest operators by the layout estimate
   cells.rpt           Cells and area per module
   design_rules.rpt    Nets over the slew and capacitance limits before repair
   memories.rpt        Arrays built from registers
   latches.rpt         Latches in the netlist (must be none)
   self_check.rpt      Checks of the synthesis steps
   ==================  ==========================================================

The full-size run takes 3.6 minutes on 8 threads and 1.4 GB of memory. The
reduced run takes under one minute.

2 Constraints
=============

The constraints in ``syn/cpr_npu.sdc`` are the same for synthesis and layout.
Every input except the clock and every output is timed against the clock
with the delays below. The synchronous reset ``i_rst_n`` is timed as a data
input with the same delays. The file holds no timing exception.

.. table:: Timing constraints

   ======================  ====================  ==============================
   Item                    Value                 Applies to
   ======================  ====================  ==============================
   Clock                   2220 ps (450 MHz)     ``i_clk`` (clock core_clk)
   Input delay, maximum    666 ps (30 %)         all inputs but ``i_clk``
   Input delay, minimum    0 ps                  all inputs but ``i_clk``
   Output delay, maximum   666 ps (30 %)         all outputs
   Output delay, minimum   0 ps                  all outputs
   Driving cell            BUFx2_ASAP7_75t_R     all inputs but ``i_clk``
   Output load             4 fF                  all outputs
   ======================  ====================  ==============================

Hold is not timed before layout, so the minimum delays take effect in layout
only.

3 Area
======

3.1 Area per Unit
-----------------

The table below gives the area of each unit with everything below it. Places
counts the instances of the unit in the design, and the areas are the sum
over all of them. The share is of the total standard-cell area, which
excludes the macros. ``u_mpa.u_array`` (``cpr_mpa_array``, the multipliers
and their adder trees) is part of ``u_mpa``, and ``u_mpa``, ``u_acc`` and
``u_ppa`` are part of ``u_core``.

.. table:: Area per unit (make synth)

   ==============================  =============  ======  ===========  ============  ========
   Instance                        Module         Places  Cells (um2)  Macros (um2)  Share
   ==============================  =============  ======  ===========  ============  ========
   u_cmd                           cpr_cmd        1           3,218.5         989.0    2.67 %
   u_csr                           cpr_csr        1             515.1           0.0    0.43 %
   u_dma                           cpr_dma        1           7,650.9           0.0    6.36 %
   u_gbuf                          cpr_gbuf       1           5,520.0     176,120.5    4.59 %
   g_core[*].u_core                cpr_core       2         103,255.9       7,582.0   85.80 %
   g_core[*].u_core.u_mpa          cpr_mpa        2          85,796.0           0.0   71.29 %
   g_core[*].u_core.u_mpa.u_array  cpr_mpa_array  2          56,224.6           0.0   46.72 %
   g_core[*].u_core.u_acc          cpr_acc        2          11,316.2       7,582.0    9.40 %
   g_core[*].u_core.u_ppa          cpr_ppa        2           5,879.9           0.0    4.89 %
   Top-level logic                 cpr_npu        1             180.9           0.0    0.15 %
   Total                                                    120,341.3     184,691.5  100.00 %
   ==============================  =============  ======  ===========  ============  ========

The design has 845,593 cells, of which 148,814 are flip-flops, and 168
macros. The specification's units ``cpr_lut``, ``cpr_red`` and ``cpr_tmu``
are not yet in the RTL, so their area is missing from the table.

Outside the array, most of ``cpr_mpa`` (29,571 um2 for both cores) is the
operand staging, chiefly the multiplexers that read the shadow tile of
``cpr_mpa_stat``. The synthesis log estimates that these reads make 31 % of
all gates before optimization.

3.2 Share of the MAC Arrays and Accumulators
--------------------------------------------

The specification requires the MAC arrays and accumulators to be at least
55 % of the standard-cell area. Both readings of "MAC array" are given below.

.. table:: Area share against the specification's 55 % (make synth)

   ======================================  ============  =======  ======
   Counted units                           Cells (um2)   Share    Target
   ======================================  ============  =======  ======
   cpr_mpa_array and cpr_acc               67,540.8      56.12 %  met
   cpr_mpa and cpr_acc                     97,112.2      80.70 %  met
   ======================================  ============  =======  ======

The narrow reading has 1.12 points of margin. It will fall as ``cpr_lut``,
``cpr_red`` and ``cpr_tmu`` are added, so the target is not yet shown to
hold for the complete design. The specification's limit of 6 % for
``cpr_lut`` with ``cpr_red`` cannot be measured until those units exist.

3.3 Reduced Build
-----------------

``make synth-reduced`` gives 17,042.0 um2 of standard cells and 23,004.0 um2
of macros (114,442 cells). The array and accumulator share is 32.63 % there,
because the control units do not shrink with the array. The reduced build
serves layout only, and the area target applies to the full size.

4 Timing
========

4.1 Worst Slack
---------------

The full-size design misses the clock. Two figures are reported because the
synthesis times the netlist in two ways. The layout estimate counts the
buffers and sizing that layout repair will add. The path report times the
netlist as written, with wires by fan-out and no repair, so it is the more
pessimistic of the two.

.. table:: Setup timing at the slow corner (make synth)

   ==========================================  ==============
   Figure                                      Value
   ==========================================  ==============
   Worst slack, layout estimate                -82 ps (3.7 %)
   Worst slack, path report before repair      -305.2 ps
   Total negative slack, path report           -433.4 ns
   Failing endpoints, path report              5,019
   ==========================================  ==============

The failing endpoints lie in the units below.

.. table:: Failing endpoints per unit (make synth)

   ======================  ============  =========
   Unit                    Worst slack   Endpoints
   ======================  ============  =========
   g_core[*].u_core.u_acc  -305.2 ps     2,488
   u_csr                   -280.8 ps     248
   u_dma                   -279.4 ps     1,395
   u_cmd                   -270.3 ps     464
   g_core[*].u_core.u_ppa  -170.1 ps     40
   g_core[*].u_core.u_mpa  -160.8 ps     384
   ======================  ============  =========

Synthesis sizes every path only as fast as the clock needs, so many paths end
close to zero slack and the order of the failing ones can change with any
edit of the RTL. The reduced build meets the clock by the layout estimate
with 4 ps to spare and fails by 290.9 ps in the path report (402 endpoints),
mostly in ``cpr_cmd_decode`` and ``cpr_cmd_fetch`` (make synth-reduced).

4.2 Critical Paths
------------------

The failing endpoints were grouped by start and end register, and the ten
groups with the worst slack are listed below with the stage that is too long
and the change that would shorten it. Slacks are from the path report before
repair.

.. list-table:: Ten worst path groups (make synth)
   :header-rows: 1
   :widths: 4 9 22 30 35

   * - Rank
     - Slack
     - Start and end
     - Logic on the path
     - Proposed change
   * - 1
     - -305.2 ps
     - ``u_acc.g_lane[*].u_lane.y_align_r`` to ``norm_shift_r``
       (``cpr_acc_lane``, stage S3)
     - 28-bit add of the aligned operands, count of leading sign bits over
       the 29-bit sum, then the minimum with ``norm_max_r``.
     - Register the sum and count the sign bits in the next stage, or count
       them in parallel with the add by leading-zero anticipation. The
       accumulator pipeline gains one stage, so the read-to-write distance
       of the running-value buffer must be rechecked.
   * - 2
     - -280.8 ps
     - ``i_rst_n`` to the stall counters ``stall_cnt_r`` of ``cpr_csr``
     - The reset arrives at 666 ps and is used in combinational terms of
       the engines (for example ``can_load`` in ``cpr_dma_rd``), from which
       it reaches the stall signals and the 48-bit counter increment.
     - Keep a registered reset state in each unit and use it in such terms,
       so that these paths start at a flip-flop.
   * - 3
     - -279.4 ps
     - ``i_rst_n`` to ``u_dma.u_rd.order_r`` (``cpr_dma_rd``)
     - The reset term of ``can_load`` drives the load decision and the
       write of the read-order table (fan-out over 100 before repair).
     - As rank 2.
   * - 4
     - -274.6 ps
     - ``x_frac_r`` to ``norm_shift_r`` (``cpr_acc_lane``, stage S3)
     - As rank 1, started from the larger operand.
     - As rank 1.
   * - 5
     - -270.3 ps
     - Command buffer macro read in ``u_cmd.u_buf`` to
       ``u_decode.a_span_r`` (``cpr_cmd_decode``, stage A)
     - Read of the register-file macro (218 ps), opcode decode and selection
       of the span fields of each command type, then the 16x16 products
       ``count_a_m1 * pitch_a`` and ``count_b_m1 * pitch_b``.
     - Register the selected span fields in stage A and form the two
       products in a new stage before stage B, or register the macro read
       data before the decode.
   * - 6
     - -264.1 ps
     - ``y_align_r`` to ``lowered_r`` (``cpr_acc_lane``, stage S3)
     - Add, sign-bit count and compare with ``norm_max_r``.
     - As rank 1.
   * - 7
     - -243.5 ps
     - ``norm_shift_r`` to ``res_exp_r`` (``cpr_acc_lane``, stage S4)
     - 29-bit left shift by ``norm_shift_r``, round to nearest even with a
       25-bit increment, compare of the rounded value with the carry and
       half patterns, and the exponent fix-up.
     - Register the shifted fraction with its guard and rest bits, and round
       and fix the exponent in the next stage. The exponent
       ``x_exp3_r + 1 - norm_shift_r`` can be computed in S3 beside the
       count.
   * - 8
     - -232.2 ps
     - ``u_fetch.desc_rd_r`` to ``u_fetch.ptr_r`` (``cpr_cmd_fetch``,
       receive)
     - Read of ``desc_r[desc_rd_r]``, ``rx_index`` add, compare with
       ``rx_end_r`` for the drop decision, ``hdr_end`` add, compare with the
       ring pointer, then the pointer update.
     - Keep the descriptor of the burst being received in a register that is
       loaded when ``desc_rd_r`` advances, count ``rx_index`` in a register,
       and register ``hdr_valid`` and ``hdr_end`` so that the pointer jump
       happens one cycle later.
   * - 9
     - -224.0 ps
     - ``u_csr`` ring configuration (``ring_size_r``) to ``u_fetch.desc_r``
       (``cpr_cmd_fetch``, request decision)
     - Ring mask, slot, distance to the ring end and to the page, four
       minimum operations, the burst test and the descriptor write enable,
       all in one cycle.
     - Compute the burst length of each ring into a register. A new request
       waits for ``req_r`` to empty, so the registered value is never stale
       when it is used.
   * - 10
     - -210.3 ps
     - ``u_fetch.ptr_r`` to ``u_fetch.ptr_r`` (``cpr_cmd_fetch``, request
       decision)
     - The same burst computation as rank 9, from the ring pointer, and the
       pointer add ``ptr_r + ring_burst``.
     - As rank 9.

Further failing groups come from the same stages and from these:

- ``i_rst_n`` to the read enables of the accumulator buffer macros
  (``cpr_acc`` with ``cpr_ram_1r1w``, -202.7 ps). The last gate drives the
  read enables of the 23 register-file macros of one buffer unbuffered
  (856 ps before repair). Drive ``ren_in`` from a register, one copy per
  group of macros, and keep the raw reset out of the macro enables
  (``buf_we`` also gates with ``i_rst_n`` directly).
- ``u_dma.u_st.push_ptr_r`` to the busy counters of ``cpr_csr``
  (-201.8 ps): the busy term of the DMA passes into the 48-bit counter
  increment. Register the busy and stall inputs of the counters.
- ``u_ppa.u_requant.b_valid_r`` to ``part_r`` (``cpr_ppa_requant``,
  stage S, -170.1 ps): ``b_valid_r`` selects the beat values of 16 lanes
  (fan-out 384), then gap, clamp, 32-bit shift, guard and sticky. Register
  the selected values and each lane's clamped shift in a stage of their own.
- ``fan_elem_r`` to ``prod_r`` in ``cpr_mpa_array`` (-160.8 ps): an 8x8
  product whose operand bits each drive eight lanes. This is fan-out before
  repair. More operand copies (``FANOUT_LANES`` of 4) would remove it if
  layout does not.
- The accumulator alignment, stage S2 of ``cpr_acc_lane`` (``stage_r`` to
  ``y_align_r`` and ``sticky_r``, down to -157.9 ps): exponent compare, swap,
  saturation and the alignment shift. The exponent compare and swap can move
  into a stage before the shift.
- ``cpr_dma_rows`` address sums (``row_sys_r``, ``base_sys_r``): two 40-bit
  stride adds and a multiplexer chosen by the inner count, close to the
  clock in the reduced build. ``next_base_sys`` can be kept in a register,
  because the base changes only at the end of an inner loop.

5 Checks
========

The netlist of ``make synth`` holds no latch, and the run found no
combinational loop, no net with several drivers, no undriven net and no open
input. The synthesis checked each of its steps from the RTL as read to the
netlist (this is no equivalence proof). It warned that four reads by a
signal index can pass the end of their array, where simulation gives x and
the netlist any value:

- ``has_work``, ``i_ring_cfg`` and ``stopped_r`` in ``cpr_cmd_fetch``,
  indexed by the ring number of the round-robin loop;
- ``mem_r`` (six entries) in ``cpr_ppa_wrq``, indexed by ``rd_ptr_r``.

785 register bits were found constant and removed. Before repair 27,709 nets
are over the slew limit and 595 over the capacitance limit, the worst of
them operand nets in ``cpr_mpa_array``. Layout repair is expected to buffer
them.

6 Limitations
=============

- Timing rests on estimated wires and an ideal clock. Hold, the fast corner
  and layout are not covered here.
- Synthesis ran at its default effort. A higher effort may close part of
  the 82 ps, but failing paths are to be fixed in the RTL.
- The area target is measured without ``cpr_lut``, ``cpr_red`` and
  ``cpr_tmu``.
