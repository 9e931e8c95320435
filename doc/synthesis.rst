.. ============================================================================
.. synthesis.rst  Synthesis, unit layouts, gate-level runs, equivalence
.. ============================================================================

#####################
Cupar-NPU Synthesis
#####################

The full-size design (two 32x32 cores, 16 gbuf banks) is synthesized to the
ASAP7 RVT standard cells at the slow corner (SS NLDM) for one 450 MHz clock
(2220 ps). The memory macros ``fakeram7_256x256`` and ``fakeregfile_32x46``
are black boxes with their own Liberty timing. All figures below were
measured by ``make synth`` on the RTL of the same working tree, unless a
section names another target (``make synth-reduced``, ``make pnr-UNIT``,
``make gls``, ``make equivalence``). They move with every RTL change, so the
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
changing the result. The run fails on a latch in the netlist, a
combinational loop, a net with several drivers, an undriven net or an open
input. Two flop arrays are larger than the default limit on arrays built from
registers and are accepted explicitly: the shadow operand tile of
``cpr_mpa_stat`` (8,192 bits, read whole every cycle) and the write queue of
``cpr_dma_gbwr`` (4,368 bits, two write ports).

The streamed operand register of ``cpr_mpa_array`` (``fan_elem_r`` and
``fan_exp_r``) carries the attribute ``keep`` in the RTL. It holds four equal
copies, one for every eight lanes, and without the attribute synthesis joins
them into one register that drives the multipliers of all 32 lanes. The
part sums of the final add in ``cpr_ppa_fi32_mul`` carry ``keep`` as well,
so that their carry selects stay (section 4.5).

The files below are written by every run.

.. table:: Synthesis outputs

   ==================  ==========================================================
   File                Contents
   ==================  ==========================================================
   cpr_npu.v           Gate netlist, hierarchical
   synth.log           Log of the run
   summary.rpt         Cells, areas, area shares, worst slack, latches, run time
   results.rpt         The tool's own totals of cells, area and slack
   units.rpt           Standard-cell and macro area per unit, area shares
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
   stages/             Inner stages of the run, hints for the equivalence
                       check (section 8.2)
   ==================  ==========================================================

After the run, ``make synth`` prints the three area shares of section 3.2
from the share section of ``units.rpt``. It fails if that section or one of
its three lines is missing or cannot be read. The full-size run takes four to
seven minutes on 8 threads. The reduced run takes one to three minutes.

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
   Maximum transition      320 ps                the design
   ======================  ====================  ==============================

Hold is not timed before layout, so the minimum delays take effect in layout
only. The maximum transition is the default limit of the ASAP7 standard-cell
libraries, which layout repair applies anyway. It is set on the design so
that synthesis buffers high fan-out nets. Without it the netlist drove about
a hundred loads from one small gate in places, and the failing paths of the
path report moved by several hundred picoseconds between runs on RTL changes
in other units.

3 Area
======

3.1 Area per Unit
-----------------

The table below gives the area of each unit with everything below it. Places
counts the instances of the unit in the design, and the areas are the sum
over all of them. The share is of the total standard-cell area, which
excludes the macros. The rows below ``u_mpa`` are its parts: the multiply
array with its adder trees (``u_array``), the stationary operand registers
with their shadow tile (``u_stat``), the sequencer, the fetch engine, the
stream buffers and the issue logic. ``u_mpa``, ``u_acc`` and ``u_ppa`` are
part of ``u_core``.

.. table:: Area per unit (make synth)

   ===============================  ==============  ======  ===========  ============  ========
   Instance                         Module          Places  Cells (um2)  Macros (um2)  Share
   ===============================  ==============  ======  ===========  ============  ========
   u_cmd                            cpr_cmd         1           6,187.6         989.0    2.88 %
   u_csr                            cpr_csr         1           1,003.9           0.0    0.47 %
   u_dma                            cpr_dma         1           7,861.5           0.0    3.66 %
   u_gbuf                           cpr_gbuf        1           7,969.9     176,120.5    3.72 %
   g_core[*].u_core                 cpr_core        2         173,574.4       9,559.9   80.91 %
   g_core[*].u_core.u_mpa           cpr_mpa         2          82,680.7           0.0   38.54 %
   g_core[*].u_core.u_mpa.u_array   cpr_mpa_array   2          51,909.1           0.0   24.20 %
   g_core[*].u_core.u_mpa.u_stat    cpr_mpa_stat    2          16,454.6           0.0    7.67 %
   g_core[*].u_core.u_mpa.u_seq     cpr_mpa_seq     2             869.7           0.0    0.41 %
   g_core[*].u_core.u_mpa.u_fetch   cpr_mpa_fetch   2           4,591.7           0.0    2.14 %
   g_core[*].u_core.u_mpa.u_stream  cpr_mpa_stream  2           5,207.5           0.0    2.43 %
   g_core[*].u_core.u_mpa.u_issue   cpr_mpa_issue   2           1,194.6           0.0    0.56 %
   g_core[*].u_core.u_acc           cpr_acc         2          18,421.9       7,582.0    8.59 %
   g_core[*].u_core.u_ppa           cpr_ppa         2          65,939.0       1,977.9   30.74 %
   g_core[*].u_core.u_red           cpr_red         2           6,114.4           0.0    2.85 %
   u_lut                            cpr_lut         1          13,143.2           0.0    6.13 %
   u_tmu                            cpr_tmu         1           4,311.3           0.0    2.01 %
   Top-level logic                  cpr_npu         1             463.7           0.0    0.22 %
   Total                                                      214,516.5     186,669.4  100.00 %
   ===============================  ==============  ======  ===========  ============  ========

The rows of the top level add up to 1.0 um2 less than the total that the
report gives. The difference has not been traced.

The design has 1,470,010 cells, of which 296,815 are flip-flops, and 192
macros. The post-processing array is 32,969.5 um2 of standard cells per
core, with the function stage and the write queue of 64 words, the
reduction channel 3,057.2 um2 per core and the table engine 13,143.2 um2.
The run was made on the current RTL, which includes the decoder's region
sets for the post-processing operands and the rescale multiplier of
section 4.5. The run before that multiplier change gave 214,386.1 um2 in
1,470,435 cells, of which 65,792.2 um2 in ``cpr_ppa``.

3.2 Share of the MAC Arrays and Accumulators
--------------------------------------------

The specification requires the MAC arrays and accumulators to be at least
55 % of the standard-cell area. The units counted for it are
``cpr_mpa_array`` and ``cpr_mpa_stat`` (the multiply arrays with their adder
trees, and the stationary operand registers that feed them) and ``cpr_acc``.
The sequencer, the fetch engine, the stream buffers and the issue logic of
``cpr_mpa`` count against the target, as every other unit does. A narrow
figure without ``cpr_mpa_stat`` is given beside it. ``make synth`` prints
both.

.. table:: Area share against the specification's 55 % (make synth)

   ============================================  ============  =======  ======
   Counted units                                 Cells (um2)   Share    Target
   ============================================  ============  =======  ======
   cpr_mpa_array, cpr_mpa_stat and cpr_acc       86,785.6      40.46 %  missed
   cpr_mpa_array and cpr_acc (narrow)            70,331.0      32.79 %  missed
   ============================================  ============  =======  ======

Both figures miss the target. The post-processing array alone is almost a
third of the standard-cell area. The specification also limits ``cpr_lut``
with ``cpr_red`` to at most 6 %. ``make synth`` prints that share too, and
it is missed: 19,257.6 um2, 8.98 % (13,143.2 um2 for the table engine and
6,114.4 um2 for the two reduction channels). The run before the multiplier
change gave 40.48 %, 32.80 % and 8.99 %.

3.3 Reduced Build
-----------------

``make synth-reduced`` on the current RTL gives 48,788.6 um2 of standard
cells and 23,004.0 um2 of macros, in 335,583 cells, of which 74,444 are
flip-flops. The reduced build serves gate-level simulation and
equivalence (section 8), and the area targets
apply to the full size, so its shares (14.62 %, 13.47 % and 17.20 % for the
table engine with the reduction channel) are not compared with them. Its
path report misses by 70.9 ps at 276 endpoints: on the route of ``cpr_ppa``
to the lane multiplier inputs (``route_r`` to ``low1_r`` and ``high1_r``,
-70.9 ps), in a table-engine lane stage (``left3_r`` to ``curve4_r``,
-60.8 ps) and in the reduction channel (-46.0 ps, of which 248 endpoints
from the candidate queue pointer to the row contexts). Its layout estimate
meets the clock with 6 ps to spare, on the same route.

3.4 Table Engine
----------------

The figures of this section come from a synthesis of ``cpr_lut`` alone,
made before the unit was instantiated in ``cpr_npu``, from the sources of
``dv/unit/lut/lut.f`` without the testbench, with the settings of
``make synth`` and the constraints ``syn/cpr_npu.sdc``, which give its ports
the NPU's input and output delays. The run used the synthesis script up to
its reports, because the script's unit table needs the units of
``cpr_npu``, and two threads instead of eight. No make target runs it.
The area per module is given below.

.. table:: Area of the table engine (synthesis of cpr_lut alone)

   ==================================  ======  ================  ===========
   Module                              Places  Each (um2)        Cells (um2)
   ==================================  ======  ================  ===========
   cpr_lut_lane, without rounding      16                 635.9     10,175.0
   cpr_lut_round                       16                  98.8      1,581.2
   cpr_lut_table                       1                  851.1        851.1
   cpr_lut (grant, view, routing)      1                  472.0        472.0
   Total                                                            13,079.2
   ==================================  ======  ================  ===========

The unit has 95,788 cells, of which 12,283 are flip-flops: 530 in each lane,
104 in each rounding unit and 2,067 in the tables. The path report meets the
clock with 154.6 ps to spare, on the lower sum of the exp product in the
lanes, and the layout estimate with 83 ps. A synthesis of copies of the
lane without one part each gives the cost of the largest parts per lane:
the SiLU output product about 152 um2, the table selection 88 um2 (and
217 um2 for both group views), the slope and residual products 75 um2 and
the exp product 70 um2.

The steps that brought the unit to these figures are listed below, each
measured by the same synthesis on the tree after it.

.. list-table:: Table engine steps (synthesis of cpr_lut alone)
   :header-rows: 1
   :widths: 50 15 15 20

   * - Step
     - Cells (um2)
     - Worst slack
     - Latency
   * - Before the changes: 11 stages, FI32 rounding unit of the PPA
     - 13,969.0
     - -165.9 ps
     - 11 cycles
   * - The exp product and the SiLU output product in carry-save rows, each
       final sum split over two stages, and the reduction shift moved into
       the table stage
     - 15,026.8
     - +152.4 ps
     - 11 cycles
   * - x no longer carried past the input stage, w taken from t, log2 e in
       signed digits (ten rows instead of thirteen)
     - 14,775.2
     - +94.2 ps
     - 11 cycles
   * - Rounding unit of three stages (``cpr_lut_round``)
     - 14,393.5
     - +108.3 ps
     - 10 cycles
   * - Table view per group of eight lanes
     - 13,976.4
     - +123.6 ps
     - 10 cycles
   * - Output exponent in 9 bits, lower sums of 26 and 24 bits
     - 13,719.0
     - +91.9 ps
     - 10 cycles
   * - Each function's table from place 0 of the view
     - 13,547.5
     - +118.1 ps
     - 10 cycles
   * - Binary amount for the reduction shifter
     - 13,340.6
     - +82.1 ps
     - 10 cycles
   * - Result select only for the two crossed halves
     - 13,294.7
     - +103.6 ps
     - 10 cycles
   * - Shift selects of the sum registered one-hot
     - 13,294.6
     - +126.0 ps
     - 10 cycles
   * - Rounding unit of two stages, the shift amount formed beside the
       leading sign count
     - 13,079.2
     - +154.6 ps
     - 9 cycles

Before the changes the path report missed by 165.9 ps at 64 endpoints from
the function of the stage control to the SiLU output product, by 97.2 ps at
96 endpoints from the input register through the exp product to the shift
operand, and by 45.8 ps at 28 endpoints on the sum. An earlier tree, before
the knots of a group were selected ahead of the cell, had given 14,069 um2
and a miss of 148 ps. The synthesis builds each sum as a ripple-carry adder
where its timing estimate allows, so a product and its full final sum do not
fit one stage in the path report. The split products keep the final sums
within one stage each.

In ``make synth`` the table engine is 13,143.2 um2 with 12,213 flip-flops,
6.13 % of the standard-cell area (section 3.1), above the specification's
limit of 6 % for it and ``cpr_red`` together. A unit of about 9,000 um2 would
leave room for ``cpr_red``. The parts named above make up most of a lane, and
each serves all 16 values of a cycle.

3.5 Post-Processing Lanes
-------------------------

The figures of this section come from ``make synth-unit-cpr_ppa``, which
synthesizes one ``cpr_ppa`` alone from ``rtl/cpr_npu.f`` with the settings
and constraints of ``make synth`` and two threads. The ports of the unit
take the NPU's input and output delays (section 2), so a path from
``i_lut_rsp_value``, which leaves a register of the table engine through one
multiplexer, is timed more strictly than in ``make synth``. The table gives
the standard-cell area per module for one core before and after the changes
listed below it. The macros are not included.

.. table:: Area of one cpr_ppa (make synth-unit-cpr_ppa)

   ==============================  ======  ==============  ==============
   Module                          Places  Before (um2)    After (um2)
   ==============================  ======  ==============  ==============
   cpr_ppa_fi32_round              48      6,249.6         5,115.0
   cpr_ppa_fi32_add                32      5,839.3         5,477.7
   cpr_ppa_fi32_mul                16      3,856.0         3,856.9
   cpr_ppa_lane, own cells         16      3,824.0         3,852.1
   cpr_ppa_pipe                    1       (in cpr_ppa)    519.7
   cpr_ppa, own cells              1       2,386.4         654.2
   Lane datapath                           22,155.3        19,475.6
   Input, fetch, output, queues            10,737.0        10,764.4
   Total standard cells                    32,892.3        30,240.0
   Register-file macros            12, 16  989.0           1,318.6
   ==============================  ======  ==============  ==============

The lane datapath is the rows above it, with the cells of the operand RAM
in ``cpr_ppa_pipe``. The worst slack of the path report rose from
-100.3 ps (``i_lut_rsp_value`` to ``low1_r`` of a lane) to +45.9 ps
(``high1_r`` of a lane from its operand register). A lane is 21 stages
deep instead of 25, and a value with a function ahead of combine waits one
cycle more. The changes are listed below.

#. The rounding unit takes three stages instead of four. The first forms the
   shift to the result window as the larger of the normalizing shift and the
   shift to the exponent floor, side by side, so that the value is held once
   instead of twice.
#. The second and third adder stages are one. The aligned operands are
   added in three parts of carry-select form, whose part sums carry
   ``keep``, because a ripple sum behind the shift does not fit one stage.
   ``ADD_LAT`` is 6 and ``MUL_LAT`` 5, so the rescale operand waits six
   stages instead of eight.
#. The rounding unit flags the mask code with its result, so that the
   rotary pass of a pair no longer compares two 32-bit values in front of
   the lane multiplier.
#. Each lane keeps its own copy of the combine mode and of the one-hot
   selects of the multiplier operand, and the operands are registered
   before the product, which does not fit behind the selects in one stage.
   A function result ahead of combine is held in the register of the second
   rotary operand, which that route never uses.
#. The combine and rotary operands wait in a RAM of 32 words
   (``cpr_ram_1r1w``, four register-file macros at full size) instead of
   21 stages of flops. The read address trails the write address by the
   delay of the route, so the route selects no data on the way to the
   lanes. In the reduced build the wrapper holds the RAM in flops, which
   are more than the delay stages were.

Two changes were not made. The rescale operand still passes the bias adder's
six stages in every lane (192 flops a lane), because the input stage
presents it with the value. A rounding of fewer times per lane, with the
biased sum carried unrounded into the rescale, would change the
specification's arithmetic and every expected value of the reference model.

4 Timing
========

4.1 Worst Slack
---------------

Two figures are reported, because the synthesis times the netlist in two
ways. The layout estimate counts the buffers and sizing that layout repair
will add. The path report times the netlist as written, with wires by
fan-out, so it is the more pessimistic of the two. Neither is a sign-off
figure. Place and route has been run on units alone (section 7), not on the
whole design.

The figures of the current RTL are given in section 4.5. The table below
compares two earlier runs of ``make synth`` on one tree without the table
engine and the reduction unit, before and after the post-processing changes
of section 4.3.

.. table:: Setup timing at the slow corner (make synth)

   ==================================  ==============  ==============
   Figure                              Before the      After the
                                       changes         changes
   ==================================  ==============  ==============
   Worst slack, layout estimate        -35.0 ps        -24.5 ps
   Worst slack, path report            -317.2 ps       -234.6 ps
   Total negative slack, path report   -265,373 ps     -74,246 ps
   Failing endpoints, path report      2,923           458
   ==================================  ==============  ==============

Before the changes the layout estimate missed on two inputs of ``cpr_core``
that come straight from flops of other units: the write-queue ready of
``u_gbuf`` to ``i_ppa_wr_ready`` (-35.0 ps) and ``abort_r`` of
``u_cmd/u_issue`` to ``i_abort`` (-18.4 ps). In the run after the changes the
first of them is no longer listed, and the estimate misses on the read-queue
ready of ``u_gbuf`` to ``i_opa_rd_ready`` (-24.5 ps) and on ``i_abort``
(-15.8 ps). Neither was changed. The path report's worst path now runs from
``u_ppa/u_fetch/rd_slot_r`` to the read enables of the accumulator buffer
macros, a path that had +76.3 ps before the changes and +47.5 ps in a first
run after part of them. Its last gate drives 23 macro pins at 864 ps, so it
is a buffering result of this run more than a logic depth.

4.2 Changes to the Critical Paths
---------------------------------

The failing path groups of an earlier path report, on a tree before the
post-processing lanes, and the changes made to them are listed below. The DMA beat decode path failed at -164.4 ps in a
run after the first changes, and was fixed as well.

.. list-table:: Fixed path groups (make synth)
   :header-rows: 1
   :widths: 10 40 50

   * - Slack
     - Path
     - Change
   * - -364.4 ps
     - ``i_axi_arready`` to the read slot registers of ``u_dma/u_rd``
       (descriptor, order, free)
     - The AR channel has a two-entry register slice. A burst is taken
       while its second entry is empty, so the AR ready input only moves the
       slice.
   * - -205.6 ps
     - ``i_stop_req`` to the same registers
     - The stop request is registered in ``cpr_dma``. The quiesce takes
       effect one cycle later (Cupar-NPU Interface Specification, section 9).
   * - -160.8 ps
     - ``u_mpa/u_array/fan_elem_r`` to ``prod_r``
     - The four copies of the streamed operand carry ``keep`` (section 1),
       so each drives eight lanes.
   * - -53.7 ps
     - ``u_dma/u_rows/row_sys_r`` to itself
     - The 40-bit row address is held as two 20-bit halves. The carry of the
       low add reaches the high half one row later.
   * - -164.4 ps
     - ``u_dma/u_rd/a_id_r`` to ``gnext_r`` and ``b_extra_addr_r``
     - The descriptor of a read beat is registered in a stage of its own
       ahead of the beat decode. Loaded words and fetch responses arrive one
       cycle later, and the read bandwidth is unchanged.

The command-processor paths were changed as listed below. Before gives
the slack in the run before the changes on the same tree, with that of an
earlier run in parentheses, and After gives the run after them, also on a
tree before the post-processing lanes. The last row
failed in a first run with the other changes and was fixed before the
current one.

.. list-table:: Fixed command-processor paths (make synth)
   :header-rows: 1
   :widths: 12 28 48 12

   * - Before
     - Path
     - Change
     - After
   * - -21.3 ps (-117.7 ps)
     - ``u_cmd/u_fetch/rx_index_r`` to ``u_cmd/u_fetch/ptr_r``
     - Only the head burst of a job can hold commands past its end, so the
       drop of those commands compares the job length with the position in
       the burst. The compare is made one cycle early into ``past_end_r``.
       The ring of a request no longer waits for the request decision, and
       the burst is added to the pointer of each ring, so the decision only
       enables the write.
     - +321.1 ps
   * - +36.2 ps (-17.9 ps)
     - ``u_cmd/u_decode/a_span_r`` to ``p_span_r``
     - Each 16x16 span product is formed as four 16x4 pieces instead of two
       16x8 halves, and stage B adds the eight pieces (+367.6 ps there).
     - +275.9 ps
   * - (-7.9 ps)
     - ``u_cmd/u_issue/job_ring_r`` to ``u_cmd/u_fetch/ptr_r``
     - The skip after an abort compares its end with the pointers of every
       ring and then selects, instead of selecting the pointer by the skip
       ring first.
     - +321.1 ps
   * - -64.8 ps
     - ``u_cmd/u_issue/job_ring_r`` to ``past_end_r``, ``rx_end_r`` and
       ``hdr_end_r`` of ``u_cmd/u_fetch`` (33 endpoints)
     - The job end registers follow every head command, dropped or not. The
       free descriptor slot and the idle request register take the request
       being formed in every cycle, so the request decision drives only
       valid bits, counters and enables.
     - +765.6 ps

4.3 Post-Processing Lanes
-------------------------

The lanes of ``cpr_ppa`` were shortened stage by stage, with the latency of
every unit and the rates of the array unchanged and the results bit-exact.
The table below gives the worst endpoint slack of each changed stage before
the changes and in the run after them.

.. list-table:: Changed post-processing and counter paths (make synth)
   :header-rows: 1
   :widths: 12 30 46 12

   * - Before
     - Path
     - Change
     - After
   * - -317.2 ps
     - ``prod3_r`` to ``u_comb/a1_exp_r`` and ``a1_r``, ``mode_r`` to
       ``u_comb/b1_exp_r`` and ``b1_r``
     - The adder takes the leading sign counts of its operands as inputs.
       The lane counts the product while it waits in ``prod2_r`` and
       ``prod3_r``, so the first adder stage only selects and shifts.
     - +471.3 ps
   * - -172.4 ps
     - ``u_comb/small3_r`` to ``sum4_r``
     - The aligned operands are added in two halves. The low half is added
       in stage A3 after the alignment, the high half with its carry in A4.
     - +725.4 ps
   * - -256.8 ps
     - ``u_in/o_bias`` to ``u_bias/b1_exp_r`` and ``b1_r``
     - The bias adder negates b in stage A2, after its shift. The count of
       -b is that of b, one more when b is a power of two and one less when
       -b is. The counts are formed as trees instead of priority chains.
     - -53.1 ps
   * - -284.6 ps
     - ``scale_r`` and ``u_bias/u_round/o_result`` to ``u_scale/part1_r``
     - The partial products are 12 x 8 bits, over the two halves of a and
       the three bytes of b.
     - +73.6 ps
   * - -183.7 ps
     - ``u_scale/part1_r`` to ``prod2_r``
     - The six partial products are reduced to two vectors, whose high half
       is summed for both carries out of the low half.
     - -125.1 ps
   * - -118.8 ps
     - ``u_round/trunc3_r`` to ``o_result``
     - The carry out, the zero, the minimum fraction and the saturation are
       decoded from the truncated fraction and the round bit, beside the
       increment instead of after it.
     - +1,100.5 ps
   * - -113.7 ps
     - ``u_scale/u_round/o_result`` to ``prod1_r``
     - The rotary and combine product is formed as two 12 x 9 halves
       (``low1_r``, ``high1_r``) and summed with a split carry in the next
       stage, before its leading sign count.
     - -175.4 ps
   * - -8.9 ps
     - ``u_csr/busy_cnt_r`` to itself
     - The high half of each 48-bit activity counter counts on the all-ones
       term of the low half.
     - +807.9 ps

4.4 Remaining Misses
--------------------

The path groups below failed in the path report of the run after the
changes of section 4.3 and were left open. Section 4.5 gives the current
run.

.. list-table:: Failing path groups (make synth)
   :header-rows: 1
   :widths: 10 10 40 40

   * - Slack
     - Endpoints
     - Path
     - Note
   * - -234.6 ps
     - 276
     - ``u_ppa/u_fetch/rd_slot_r`` to the read enables of the ``u_acc``
       buffer macros
     - Section 4.1. Unchanged RTL, which passed in the two runs before.
   * - -175.4 ps
     - 78
     - ``comb_mode_r`` and ``rot_valid_r`` of ``cpr_ppa`` to ``low1_r`` and
       ``high1_r`` of every lane
     - The mode and the second-beat flag are broadcast to 16 lanes and
       select the multiplier operands. A copy in each lane, taken one stage
       earlier from the same delay line, would leave each copy its own
       lane's loads.
   * - -125.1 ps
     - 30
     - ``u_scale/part1_r`` to ``prod2_r``
     - The six partial products are reduced in a chain of carry-save
       stages. A tree of three levels, or a third carry-select block, would
       shorten it.
   * - -81.8 ps
     - 52
     - ``i_apb_paddr`` to ``ring_base_r`` of ``u_csr``
     - The address decode of the APB write (-84.5 ps before the changes).
       It can be taken from the setup phase, where the address is already
       valid.
   * - -63.2 ps
     - 12
     - ``u_ppa/u_fetch/seg_r`` to ``slot_issued_r`` and ``in_row_r``
     - Unchanged RTL, which had +180.4 ps before the changes.
   * - -53.1 ps
     - 10
     - ``u_in/o_bias`` to ``u_bias/b1_exp_r``
     - The count of -b and the exponent subtract remain in one stage.

4.5 Current Run
---------------

The table below compares two runs of ``make synth``, both with the function
stage, the write queue of 64 words, the table engine, the reduction unit
and the decoder's region sets. The first was made before the change to the
rescale multiplier described below, and the second on the current RTL.

.. table:: Setup timing at the slow corner (make synth, current tree)

   ==================================  ==============  ==============
   Figure                              Before the      Current RTL
                                       multiplier
                                       change
   ==================================  ==============  ==============
   Worst slack, layout estimate        -35 ps          -25 ps
   Worst slack, path report            -191.4 ps       -128.6 ps
   Total negative slack, path report   -223,189.6 ps   -30,020.5 ps
   Failing endpoints, path report      2,448           526
   ==================================  ==============  ==============

The layout estimate in the table is the figure of the synthesis log for the
whole design, which times each path from end to end. Before the change its
latest path ran from ``part1_r`` to ``prod2_r`` in the rescale multiplier
(``u_scale``) of a PPA lane, a group that also failed in the path report by
122.0 ps at 40 endpoints. In the current run it runs from ``route_r`` of
``cpr_ppa`` to the lane multiplier input ``high1_r``.

The estimate report (``estimate.rpt``) also lists, for each kept module,
paths that end at a port of another module, each against the time that
synthesis set for that port. These are parts of longer paths. The issue
valid of the core queues of ``u_cmd`` into ``cpr_core`` is the latest of
them before the change (-43.3 ps, and -40.5 ps in an earlier run),
followed by ``i_abort`` (-26.6 ps) and the read-queue ready of ``u_gbuf``
(-23.8 ps). In the current run it shows -22.1 ps without a change to
either side. The whole paths from ``pop_valid_r`` of that queue were timed
on the netlist of the run before the change, by a one-off script with the
path report's timing (not a make target). The worst has +949.9 ps, to the
reader flags of the scoreboard of ``u_cmd``, and the worst into
``cpr_core`` has +1,077.2 ps. The issue valid was therefore left as it is.

In stage M2 of ``cpr_ppa_fi32_mul`` the sum and carry vectors were added as
a low half and a high half for either carry out of it, but synthesis joined
the select into one carry chain over all 48 bits. The sum is now formed in
three parts of 16 bits, the upper two for either carry into them, and the
part sums carry ``keep`` so that the selects stay. The latency is unchanged.
The old and the new module, each synthesized alone for the 24-bit and the
9-bit multiplier, were proven equal register by register by the
equivalence checker (a one-off run, not a make target). The group no longer
fails in the path report, and ``cpr_ppa`` grows by 146.8 um2 over the two
cores.

The failing groups of the current run are listed by unit below.

.. table:: Worst slack by unit (make synth, current run)

   =============================  ==========  =========  ==================================================
   Unit                           Slack       Endpoints  Worst group
   =============================  ==========  =========  ==================================================
   g_core[*].u_core/u_red         -128.6 ps   340        ``u_word/data0_r`` to ``part1_r``; candidate queue
                                                         pointer to the row contexts (-124.4 ps)
   g_core[*].u_core/u_ppa         -115.0 ps   102        ``route_r`` to the lane multiplier inputs; the bias
                                                         operand to ``u_bias/b1_exp_r`` (-98.4 ps) and the
                                                         lane's function select (-94.3 ps)
   u_lut                          -99.8 ps    32         ``left3_r`` to ``curve4_r``
   u_csr                          -19.0 ps    52         APB address to ``ring_base_r``
   =============================  ==========  =========  ==================================================

The reduction channel (-191.4 ps before the change) and ``u_csr``
(-149.1 ps before) moved between the two runs without a change to their
RTL, as did three endpoints of ``u_cmd`` (``job_ring_r`` to the command
buffer's output register, -82.4 ps before), which pass in the current run.
Section 6 describes this movement.

On an earlier tree, a round on the route, the reduction word pipeline, the
PPA fetch and the table-engine lane stage (per-lane copies of the route's
combine mode and second-beat flag, one more stage in the reduction word
pipeline, fetch row counters, kept table-lane selects) closed those groups
in its own ``make synth`` run, but moved the worst path to the lane
multiplier inputs from the per-lane flag at -322.3 ps with 2,373 failing
endpoints, so it was not taken.

5 Checks
========

The netlist of ``make synth`` holds no latch, and the run found no
combinational loop, no net with several drivers, no undriven net and no open
input. The synthesis checked each of its steps from the RTL as read to the
netlist (this is no equivalence proof). The current run gave no warning.

2,020 register bits were found constant and removed. 10,625 nets are over
the slew limit and 67 over the capacitance limit of the pins they drive,
the worst of them in the wrapper of an accumulator buffer macro
(``u_acc/g_buf[*].u_ram``). Layout repair is expected to buffer them.

6 Limitations
=============

- Timing rests on estimated wires and an ideal clock. Hold, the fast corner
  and layout are not covered here, but in the unit layouts of section 7.
- Synthesis ran at its default effort. Failing paths are to be fixed in the
  RTL, not by effort or by relaxing the clock.
- Paths near the limit move by up to a few hundred picoseconds between runs
  on unrelated RTL changes, so a single run shows no margin below that.
- Sections 3.1, 3.2 and 4.5 give single runs. Paths near the limit move
  between runs, as noted above.

7 Place and Route
=================

7.1 Running Place and Route
---------------------------

The full design is far above the size that the layout flow takes whole, so
it is placed and routed unit by unit. ``make pnr`` runs the units listed in
``PNR_UNITS``, which are the units of section 7.2, and
``make pnr-UNIT`` runs one unit by its module name. Each run starts from an
empty folder ``build/pnr/UNIT`` and takes these steps:

#. The unit is synthesized alone from ``rtl/cpr_npu.f`` at the slow corner
   and flattened, with the memory macros as black boxes.
#. The stock OpenROAD flow scripts take the netlist (``SYNTH_NETLIST_FILES``)
   with the ASAP7 platform through floorplan, placement, clock tree, global
   and detailed routing, fill and extraction.
#. ``syn/pnr/signoff.tcl`` reads the routed unit with the extracted
   parasitics and writes ``summary.rpt``. It fails the run on an unrouted
   net, a router DRC violation, a negative setup or hold slack at either
   corner, or a missing report or parasitics file.

All units share one flow configuration, ``syn/pnr/config.mk``, keyed by the
make variable ``UNIT``, and one constraints file, ``syn/pnr/cpr_unit.sdc``.
The constraints put the clock and port delays of ``syn/cpr_npu.sdc``
(section 2) on every port of the unit, with separate minimum and maximum
delays. The floorplan is sized for 50 % utilization (30 % for ``cpr_gbuf``,
whose 64 macros with their halos fill most of a smaller core), and global
placement aims at a density of 0.60. The flow runs on two threads
(``PNR_CORES``).

Timing is signed off at the two corners below, and the flow repairs setup
and hold at both of them.

.. table:: Layout corners

   ======  ===========================  =======  ===========
   Corner  Standard-cell libraries      Supply   Temperature
   ======  ===========================  =======  ===========
   WC      ASAP7 RVT SS, NLDM           0.63 V   100 C
   BC      ASAP7 RVT FF, NLDM           0.77 V   25 C
   ======  ===========================  =======  ===========

The memory macros ``fakeregfile_32x46`` and ``fakeram7_256x256`` have a
single Liberty view, which both corners use. The fast-corner library gives
the XOR and XNOR cells a non-unate arc beside their two unate arcs, which
the slow-corner library lacks. The timer passes that arc by and times those
cells by their unate arcs at both corners.

7.2 Results
-----------

The runs were made on this working tree with the settings above, two units
at a time on a machine shared with other runs. The table below gives the
layout of each unit. Cells are the logic cells of the routed unit, clock
and repair buffers included. Hold buffers are those that hold repair
added, and the wall time covers synthesis, the flow and the checks.

.. table:: Layout per unit

   ========  ===============  =======  ======  ===========  ============  ========  ===  ===========
   Unit      Target           Cells    Macros  Die (um)     Hold buffers  Unrouted  DRC  Wall time
   ========  ===============  =======  ======  ===========  ============  ========  ===  ===========
   cpr_csr   pnr-cpr_csr        8,550       0  48.5x48.5             752         0    0  1 min 19 s
   cpr_red   pnr-cpr_red       27,483       0  82.0x82.0           3,478         0    0  3 min 43 s
   cpr_tmu   pnr-cpr_tmu       36,194       0  98.2x98.2           3,303         0    0  3 min 34 s
   cpr_dma   pnr-cpr_dma       66,229       0  132.0x132.0         7,334         0    0  7 min 7 s
   cpr_cmd   pnr-cpr_cmd       69,303      12  139.2x139.2         8,734         0    0  7 min 17 s
   cpr_acc   pnr-cpr_acc       92,788      46  172.2x172.2        20,257         0    0  10 min 12 s
   cpr_lut   pnr-cpr_lut      113,238       0  166.1x166.1         8,546         0    0  11 min 31 s
   cpr_ppa   pnr-cpr_ppa      308,792      12  264.8x264.8        65,930         0    0  37 min 30 s
   cpr_gbuf  pnr-cpr_gbuf     185,750      64  792.0x792.0        55,512         0    0  33 min 56 s
   cpr_mpa   pnr-cpr_mpa      328,945       0  299.2x299.2        14,355         0    0  24 min 55 s
   ========  ===============  =======  ======  ===========  ============  ========  ===  ===========

The table below gives the worst setup and hold slack of each unit at each
corner, after extraction of the routed wires. The total negative slack is
zero in every column but the WC setup of ``cpr_ppa`` (-633.2 ps),
``cpr_gbuf`` (-197.8 ps) and ``cpr_mpa`` (-28.8 ps). The routed units have no capacitance violation,
and no slew violation but for eight nets of ``cpr_gbuf``.

.. table:: Worst slack per corner in ps (make pnr-UNIT)

   ========  ========  =======  ========  =======
   Unit      WC setup  WC hold  BC setup  BC hold
   ========  ========  =======  ========  =======
   cpr_csr      729.0     70.4    1179.0     14.7
   cpr_red      561.5     47.0     841.6     19.4
   cpr_tmu      591.2     48.1     752.8     19.4
   cpr_dma      355.0     50.6     629.9     20.4
   cpr_cmd      147.2     10.5     579.5      6.5
   cpr_acc       60.5     32.0     863.5     11.1
   cpr_lut      419.8     47.4     684.6     17.7
   cpr_ppa      -69.0     24.5     488.2      5.7
   cpr_gbuf     -14.6     61.7     842.9     27.7
   cpr_mpa      -28.8     43.2     582.9     17.3
   ========  ========  =======  ========  =======

Every unit in the tables has every net routed and no router DRC violation.
Seven of the ten have no negative slack at either corner. At the slow
corner ``cpr_ppa`` misses setup by 69.0 ps at 14 endpoints, ``cpr_gbuf`` by
14.6 ps at 29 endpoints and ``cpr_mpa`` by 28.8 ps at one endpoint. In all
three the worst path starts at an input (``i_lut_rsp_value``, ``i_wr_req``
and ``i_issue``, 666 ps input delay) and runs through a chain of hold buffers that hold repair put in for
the fast corner, where the minimum input delay is zero. A minimum input
delay that counts the clock latency and clock-to-output time of the driving
register would need fewer of them. It has not been tried.

The global router of ``cpr_gbuf`` ended its extra iterations with
10,966 gcell edges over their adjusted capacity (by 12,702 tracks, each
edge with free tracks left), and the detailed router then routed every net
without a violation. A first run of that unit was stopped by the machine
running out of memory in global routing, while a KLayout DRC run was still
going beside it, and the figures are those of the second run.

The reduction channel and the table engine meet the clock here, although
``make synth`` reports failing groups in both (section 4.5). The unit runs
are synthesized flat with their own constraints and are repaired after
placement, and the cause of the difference has not been traced.

7.3 Limitations
---------------

- The units are placed and routed alone. The paths between units, the
  top-level logic and the clock tree of the whole chip are not laid out,
  and a path that crosses two units is checked only against the port budget
  at each end.
- ``cpr_core`` as a whole (its four units were run alone) and the top
  level were not run.
- The routed netlists have not been proved equal to the RTL.
- The flow's KLayout DRC of the GDS (``drc`` target of the flow scripts)
  was started on ``cpr_csr`` and stopped after 25 minutes without a
  result, so the DRC figures are the router's alone.
- Each figure comes from one run with the flow's one seed.

8 Gate-Level Simulation and Equivalence
=======================================

The netlist of the reduced build is simulated from unknown register values,
and synthesized netlists are proved equal to their RTL. Neither step times
the netlist.

8.1 Gate-Level Simulation
-------------------------

``make gls`` runs the netlist of ``make synth-reduced``
(``build/synth-reduced/cpr_npu.v``) in the second simulator under the
top-level testbench ``dv/tb/tb_top.sv``. The file list ``dv/gls/gls.f`` takes
the place of the RTL. The standard cells are simulated with the functional
models of the ASAP7 RVT cells in the OpenROAD-flow-scripts platform, with
their specify blocks off, so every gate has zero delay. The two memory macros
use the project's models in ``dv/macro``. The simulation is four-state, and
every flip-flop and memory word starts unknown.

The checker ``dv/gls/gls_ctrl_check.sv`` is bound into the testbench. On
every clock edge with ``i_rst_n`` high, from the first release to the end of
the case, it fails the run if one of the control outputs below is unknown.

.. table:: Control outputs checked out of reset (make gls)

   ==================  =======================================================
   Interface           Outputs
   ==================  =======================================================
   APB                 ``o_apb_pready``, ``o_apb_pslverr``
   AXI                 ``o_axi_awvalid``, ``o_axi_wvalid``, ``o_axi_bready``,
                       ``o_axi_arvalid``, ``o_axi_rready``
   Interrupt           ``o_irq``
   Sync                ``o_sync_out_req``, ``o_sync_in_ack``
   Quiesce             ``o_idle_ack``
   ==================  =======================================================

A case passes when the testbench prints its PASS line, the simulator exits 0
and the checker reports every cycle out of reset as known. ``make gls`` runs
every case of the reduced list (``RED_CASES``), or those given in
``GLS_CASES``. The table below gives the run on the current tree, at two
jobs, after the synthesis of 162 s.

.. table:: Reduced netlist from unknown values (make gls)

   ======================  ======  ======  ========
   Case                    Cycles  Result  Time (s)
   ======================  ======  ======  ========
   reduced_mm                 738  pass          13
   reduced_mm_in0stat         702  pass          10
   reduced_reduce           1,176  pass           9
   reduced_fn               2,604  pass          16
   pp_reduced               3,228  pass          23
   init_reduced             1,932  pass          15
   tmu_reduced_heads        2,016  pass          10
   tmu_reduced_concat         552  pass           4
   tmu_reduced_zero_fill      462  pass           4
   tmu_reduced_k_append       408  pass           1
   tmu_reduced_v_append       528  pass           6
   tmu_reduced_decode         822  pass          10
   tmu_reduced_rand         1,374  pass          13
   ======================  ======  ======  ========

The netlist has 333,872 cells, of which 74,444 are flip-flops, and 20
macros. reduced_mm takes 738 cycles, as the RTL does in the second
simulator. The outputs that section 9 of the specification holds low in
reset are gated by ``i_rst_n`` and are known during reset by construction.
The check that counts is the one after the release, when they come from the
flip-flops. ``o_idle_ack``, which is not gated, was unknown before the first
clock edge in every run, which shows that the netlist started from unknown
values. In a probe on a copy of the netlist, with the gate that drives
``o_irq`` disconnected, reduced_mm failed with 778 errors of the checker.

8.2 Equivalence
---------------

``make equivalence`` synthesizes each unit of the table below on its own,
from ``rtl/cpr_npu.f`` with the settings of ``make synth``, and proves the
netlist equal to its RTL with the equivalence checker.
``make equivalence-reduced`` does the same for the netlist of
``make synth-reduced``, the one that ``make gls`` runs. Synthesis writes its
inner stages beside each netlist, and the checker takes them as hints.

The claim is sequential: the outputs of both designs agree on every input
sequence that starts with two cycles of ``i_rst_n`` low. The registers are
matched freely, not one to one, and the macros are compared at their pins.
Where the reference holds an x (an x constant, or an index or a memory read
that can give x), an undriven net or a full or parallel case, an x of the
RTL may take any value in the netlist. Otherwise the netlist must agree
whatever value the x holds. The form of the clock and reset logic is not
judged, and there is no clock-domain crossing to check. Each proof has a
wall-clock budget (``EQ_BUDGET_S``, 1,800 s by default), and only a
completed proof passes. A spent budget or any other undecided result fails.

.. table:: Netlists against their RTL (make equivalence)

   ========  ==================  ======  ==========  ===========  ========
   Unit      Parameters          Cells   x of RTL    Result       Time (s)
   ========  ==================  ======  ==========  ===========  ========
   cpr_fifo  WIDTH 32, DEPTH 4      524  must agree  equal               3
   cpr_csr   NUM_ENGINES 9        7,060  any value   equal               5
   cpr_red   full size           22,561  any value   undecided       1,247
   cpr_lut   full size           95,805  must agree  undecided       1,797
   ========  ==================  ======  ==========  ===========  ========

``cpr_red`` and ``cpr_lut`` fail. The checker ended undecided, for
``cpr_red`` before its budget was spent, without finding a relation between the registers of the two designs, and found no
input sequence on which they differ. ``cpr_red`` was run three times: with
x values that must agree (budget 1,800 s), the same with the start values of
the registers without reset coupled between the designs (1,200 s), and as in
the table (1,500 s). Each time it reported 272 registers of the reference
that were still unknown after the reset, and the last two runs left 3,209
and 3,366 compare points open. ``cpr_lut`` was run once, with the coupled
start values, and left 5,346 compare points open, among them the response
values ``o_rsp_value``. Among the reasons, the checker named registers of
the reference that synthesis had merged or found constant, which have no
partner in the netlist. Both units are listed in the known issues and run as
expected failures. A run of ``cpr_cmd`` (54,464 cells, 12 macros) with a
budget of 600 s was undecided in the same way, and the unit is not in the
list of the target.

In a probe on a copy of the ``cpr_csr`` netlist with one AND gate changed to
an OR gate, the checker found the designs different (exit 1) in 26 s.

8.3 Steps Not Run
-----------------

- The full-size netlist was neither simulated nor proved.
- ``make equivalence-reduced`` fails. On the netlist of
  ``make synth-reduced`` (333,872 cells), with x as a don't-care, the checker
  spent a budget of 1,200 s (1,186 s in all) without a proof or a
  difference, and reported 9,824 registers of the reference without a
  partner. It is listed in the known issues.
- Netlists after place and route (section 7) were not simulated or
  proved.
- No simulation with cell or wire delays (SDF) was run.
