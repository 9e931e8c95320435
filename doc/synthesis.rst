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
   u_cmd                           cpr_cmd        1           3,642.9         989.0    2.95 %
   u_csr                           cpr_csr        1             522.9           0.0    0.42 %
   u_dma                           cpr_dma        1           7,681.9           0.0    6.23 %
   u_gbuf                          cpr_gbuf       1           5,455.0     176,120.5    4.42 %
   g_core[*].u_core                cpr_core       2         105,827.0       7,582.0   85.83 %
   g_core[*].u_core.u_mpa          cpr_mpa        2          85,824.2           0.0   69.60 %
   g_core[*].u_core.u_mpa.u_array  cpr_mpa_array  2          56,225.3           0.0   45.60 %
   g_core[*].u_core.u_acc          cpr_acc        2          13,542.9       7,582.0   10.98 %
   g_core[*].u_core.u_ppa          cpr_ppa        2           6,196.8           0.0    5.03 %
   Top-level logic                 cpr_npu        1             174.9           0.0    0.14 %
   Total                                                    123,304.6     184,691.5  100.00 %
   ==============================  =============  ======  ===========  ============  ========

The design has 859,347 cells, of which 158,254 are flip-flops, and 168
macros. The specification's units ``cpr_lut``, ``cpr_red`` and ``cpr_tmu``
are not yet in the RTL, so their area is missing from the table. Outside the
array, most of ``cpr_mpa`` is operand staging, chiefly the multiplexers that
read the shadow tile of ``cpr_mpa_stat``.

3.2 Share of the MAC Arrays and Accumulators
--------------------------------------------

The specification requires the MAC arrays and accumulators to be at least
55 % of the standard-cell area. Both readings of "MAC array" are given below.

.. table:: Area share against the specification's 55 % (make synth)

   ======================================  ============  =======  ======
   Counted units                           Cells (um2)   Share    Target
   ======================================  ============  =======  ======
   cpr_mpa_array and cpr_acc               69,768.2      56.58 %  met
   cpr_mpa and cpr_acc                     99,367.1      80.59 %  met
   ======================================  ============  =======  ======

The narrow reading has 1.58 points of margin. It will fall as ``cpr_lut``,
``cpr_red`` and ``cpr_tmu`` are added, so the target is not yet shown to
hold for the complete design. The specification's limit of 6 % for
``cpr_lut`` with ``cpr_red`` cannot be measured until those units exist.

3.3 Reduced Build
-----------------

An earlier run of ``make synth-reduced`` gave 17,042.0 um2 of standard cells
and 23,004.0 um2 of macros. It was not repeated after the last changes. The
reduced build serves layout only, and the area target applies to the full
size.

4 Timing
========

4.1 Worst Slack
---------------

Two figures are reported, because the synthesis times the netlist in two
ways. The layout estimate counts the buffers and sizing that layout repair
will add. The path report times the netlist as written, with wires by
fan-out and no repair, so it is the more pessimistic of the two. Neither is
a sign-off figure, because place and route has not been run.

.. table:: Setup timing at the slow corner (make synth)

   ==========================================  ==================
   Figure                                      Value
   ==========================================  ==================
   Worst slack, layout estimate                +67 ps (met)
   Worst slack, path report before repair      -364.4 ps (missed)
   Total negative slack, path report           -305.5 ns
   Failing endpoints, path report              1,799
   ==========================================  ==================

The failing endpoints of the path report lie in the units below.

.. table:: Failing endpoints per unit (make synth)

   ======================  ============  =========
   Unit                    Worst slack   Endpoints
   ======================  ============  =========
   u_dma                   -364.4 ps     1,414
   g_core[*].u_core.u_mpa  -160.8 ps     384
   u_cmd                   -0.7 ps       1
   ======================  ============  =========

4.2 Critical Paths
------------------

The failing endpoints were grouped by start and end register. The groups of
the path report, each with the stage that is too long and the change that
would shorten it, are listed below.

.. list-table:: Failing path groups (make synth)
   :header-rows: 1
   :widths: 8 10 40 42

   * - Rank
     - Slack
     - Path
     - Cause and fix
   * - 1, 3, 7
     - -364.4 ps
     - ``i_axi_arready`` to ``u_dma/u_rd`` descriptor, order and free
       registers
     - The AR ready input, after its 666 ps input delay, selects the next
       read slot through several levels of high fan-out logic. A register
       slice on the AR channel would let the ready only advance one output
       register.
   * - 2, 5, 6, 9
     - -205.6 ps
     - ``i_stop_req`` to the same registers
     - The quiesce input feeds the same issue decision. Registering it costs
       one cycle of quiesce latency and removes the path.
   * - 4
     - -160.8 ps
     - ``u_mpa/u_array/fan_elem_r`` to ``prod_r``
     - Each operand flop drives 128 multiplier inputs. The RTL keeps four
       copies, but synthesis merges equal registers, so the copies must be
       kept by the synthesis script.
   * - 8, 10
     - -53.7 ps
     - ``u_dma/u_rows/row_sys_r`` to itself
     - The 40-bit row address add. Split the add over two cycles.
   * - 11
     - -0.7 ps
     - ``u_cmd/u_decode/a_span_r`` to ``p_span_r``
     - The decoder's partial products. Within the noise of the estimate.

The paths of the earlier snapshot in the accumulator lane, the requantizer,
the register block and the fetcher were removed by pipelining the
accumulator lane into six stages, splitting the requantizer's shift,
registering the reset, the activity inputs and the fetch burst size, and
giving the decoder's products a stage of their own.

5 Checks
========

The netlist of ``make synth`` holds no latch, and the run found no
combinational loop, no net with several drivers, no undriven net and no open
input. The synthesis checked each of its steps from the RTL as read to the
netlist (this is no equivalence proof). It warned that reads by a
signal index can pass the end of their array, where simulation gives x and
the netlist any value:

- ``mem_r`` (six entries) in ``cpr_ppa_wrq``, indexed by ``rd_ptr_r``;
- ``i_core_push_ready`` in ``cpr_cmd_issue`` in the reduced build, indexed
  by the core bit of a command, which the decoder limits to core 0.

785 register bits were found constant and removed. Before repair 27,709 nets
are over the slew limit and 595 over the capacitance limit, the worst of
them operand nets in ``cpr_mpa_array``. Layout repair is expected to buffer
them.

6 Limitations
=============

- Timing rests on estimated wires and an ideal clock. Hold, the fast corner
  and layout are not covered here.
- Synthesis ran at its default effort. Failing paths are to be fixed in the
  RTL, not by effort or by relaxing the clock.
- The area target is measured without ``cpr_lut``, ``cpr_red`` and
  ``cpr_tmu``.
