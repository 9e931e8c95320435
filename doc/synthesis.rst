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
section names another target (``make synth-reduced``, ``make pnr``,
``make pnr-UNIT``, ``make gls``, ``make equivalence``). They move with every RTL change, so the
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
   u_cmd                            cpr_cmd         1           6,186.5         989.0    3.18 %
   u_csr                            cpr_csr         1           1,014.7           0.0    0.52 %
   u_dma                            cpr_dma         1           7,577.7           0.0    3.89 %
   u_gbuf                           cpr_gbuf        1           7,554.5     176,120.5    3.88 %
   g_core[*].u_core                 cpr_core        2         158,708.1      10,219.2   81.47 %
   g_core[*].u_core.u_mpa           cpr_mpa         2          81,966.2           0.0   42.07 %
   g_core[*].u_core.u_mpa.u_array   cpr_mpa_array   2          51,858.7           0.0   26.62 %
   g_core[*].u_core.u_mpa.u_stat    cpr_mpa_stat    2          16,408.9           0.0    8.42 %
   g_core[*].u_core.u_mpa.u_seq     cpr_mpa_seq     2             866.0           0.0    0.44 %
   g_core[*].u_core.u_mpa.u_fetch   cpr_mpa_fetch   2           4,574.6           0.0    2.35 %
   g_core[*].u_core.u_mpa.u_stream  cpr_mpa_stream  2           4,733.7           0.0    2.43 %
   g_core[*].u_core.u_mpa.u_issue   cpr_mpa_issue   2           1,124.1           0.0    0.58 %
   g_core[*].u_core.u_acc           cpr_acc         2          18,391.2       7,582.0    9.44 %
   g_core[*].u_core.u_ppa           cpr_ppa         2          57,972.8       2,637.2   29.76 %
   u_red                            cpr_red         1           2,453.9          82.4    1.26 %
   u_lut                            cpr_lut         1           7,170.8           0.0    3.68 %
   u_tmu                            cpr_tmu         1           3,755.5           0.0    1.93 %
   Top-level logic                  cpr_npu         1             390.8           0.0    0.20 %
   Total                                                      194,813.3     187,411.1  100.00 %
   ===============================  ==============  ======  ===========  ============  ========

The design has 1,334,011 cells, of which 264,482 are flip-flops, and 201
macros. The post-processing array is 28,986.4 um2 of standard cells and
1,318.6 um2 of macros per core, the shared reduction unit 2,453.9 um2 and
the table engine of eight lanes 7,170.8 um2. The run before the area work
of sections 3.4 to 3.8 gave 214,516.5 um2 in 1,470,010 cells, of which
296,815 flip-flops, with 65,939.0 um2 in ``cpr_ppa``, 13,143.2 um2 in the
table engine of 16 lanes and 6,114.4 um2 in the two reduction channels
inside the cores.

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
   cpr_mpa_array, cpr_mpa_stat and cpr_acc       86,658.9      44.48 %  missed
   cpr_mpa_array and cpr_acc (narrow)            70,249.9      36.06 %  missed
   ============================================  ============  =======  ======

Both figures miss the target, against 40.46 % and 32.79 % before the area
work. The post-processing array is still 29.76 % of the standard-cell area.
At the present area of the counted units the rest of the design would have
to come to about 70,900 um2 for the 55 % share, against 108,154.4 um2 now.
The specification also limits ``cpr_lut`` with ``cpr_red`` to at most 6 %.
``make synth`` prints that share too, and it is met: 9,624.7 um2, 4.94 %
(7,170.8 um2 for the table engine and 2,453.9 um2 for the reduction unit),
against 8.98 % before.

3.3 Reduced Build
-----------------

``make synth-reduced`` on the RTL before the area work of sections 3.4 to
3.8 gave 48,788.6 um2 of standard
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

The table engine has one group of eight lanes, each with its own rounding
unit, the table flops, one view of the tables for the function in the table
stage, and the grant of the two request ports. The figures of this section
come from a synthesis of ``cpr_lut`` alone, from the sources of
``dv/unit/lut/lut.f`` without the testbench, with the settings of
``make synth``. The command is ``$(SYNTH_TOOL) tools/synth.tcl OUTDIR
FILELIST cpr_lut`` with two threads instead of eight and
``syn/cpr_npu.sdc`` copied as the unit's constraints, which gives its ports
the NPU's input and output delays. The script stops after its reports, at
the unit table, which needs the units of ``cpr_npu``. No make target runs
it. The area per module before and after the change to eight lanes, both
from this command on the same day, is given below.

.. table:: Area of the table engine (synthesis of cpr_lut alone)

   ==================================  =========  ==========  ============  =========  ==========  ============
   Module                              16 lanes   Each (um2)  Cells (um2)   8 lanes    Each (um2)  Cells (um2)
   ==================================  =========  ==========  ============  =========  ==========  ============
   cpr_lut_lane, without rounding      16              635.0      10,160.5  8               633.7       5,069.9
   cpr_lut_round                       16               99.2       1,587.7  8                98.8         790.4
   cpr_lut_table                       1               851.1         851.1  1               849.2         849.2
   cpr_lut (grant, view, routing)      1               472.0         472.0  1               231.0         231.0
   Total                                                          13,071.3                              6,940.4
   ==================================  =========  ==========  ============  =========  ==========  ============

The columns 16 lanes and 8 lanes give the places of each module.

The unit of eight lanes has 50,285 cells, of which 7,104 are flip-flops:
521 in each lane, 104 in each rounding unit, 2,067 in the tables and 37 in
the stage control of the grant. Its path report meets the clock with
192.2 ps to spare, on the slope product, and the layout estimate with
215 ps. The unit of 16 lanes had 95,805 cells and 12,283 flip-flops, and met
the clock by 106.8 ps and 83 ps. The grant keeps one view of the tables
instead of one per group and no select of the results, since every port
reads the lanes' results and the valid of its group marks them.

A second attempt at the area took the radix-4 digits of the table value for
the output product (nine rows instead of 16). The lane fell to 624.9 um2,
the unit to 6,873.3 um2, but the lower sum of the product missed the clock
by 161.2 ps in the path report, so it was not kept. Storing the table flops
inverted, to save the inverters at their outputs, moved the inverters to
the flop inputs and added 12.6 um2. The figure of the unit therefore stays
at 6,940.4 um2, against about 6,500 um2 that would leave room for
``cpr_red`` within the specification's 6 %.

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

In ``make synth`` before the change the table engine was 13,143.2 um2 with
12,213 flip-flops, 6.13 % of the standard-cell area (section 3.1), above the
specification's limit of 6 % for it and ``cpr_red`` together. The
eight-lane engine has not yet been through a ``make synth`` run, so the
tables of sections 3.1, 3.2 and 4.5 still give the engine of 16 lanes.

3.5 Control and Memory Units
----------------------------

The units outside the counted MAC cells were searched for queues deeper than
the loop they cover and for registers that hold data past its last use. Each
changed unit was synthesized alone with ``make synth-unit-MODULE``, which
runs the unit synthesis script with the settings of ``make synth`` on
``rtl/cpr_npu.f``, before and after its change. A unit alone is not
optimized across its ports, so its figures are above those of section 3.1.
The standard-cell areas are given below, macros excluded.

.. table:: Unit areas before and after the review (make synth-unit-MODULE)

   ========  ============  ===========  ======  ============================================
   Module    Before (um2)  After (um2)  Change  Change to the RTL
   ========  ============  ===========  ======  ============================================
   cpr_tmu        4,440.1      3,877.2  -562.9  Data and output queues of six places
   cpr_gbuf       7,148.1      6,804.1  -344.0  Write data read from the granted queue place
   cpr_dma        8,199.1      7,891.9  -307.2  Store return buffer of six places
   cpr_csr          990.7      1,000.6    +9.9  APB address registered in every cycle
   cpr_cmd        7,922.3      7,929.6    +7.3  Decoder split into two files and a package
   ========  ============  ===========  ======  ============================================

A gbuf read holds its place for six cycles from acceptance: the cycle in the
gbuf queue, three cycles of read latency, the cycle in the receiving queue
and the cycle of its count. Six places therefore keep one read a cycle,
which is the rate that the specification gives for the tensor unit without
bank competition. The output queue of the tensor unit has the same loop
through its four-stage requantizer. The store return buffer of the DMA
covers the same read loop. The unit rate checks of the tensor unit and the
cycle counts of every reduced top-level case are unchanged.

The write queues of the gbuf are two places deep. An entry that is granted
stays in its place for the next cycle, because a full queue takes no push in
the grant cycle, so the bank reads the write data there. The four hold
registers of 256 bits are gone.

The streamed exponent queue of ``cpr_mpa`` holds two words instead of four.
It holds the word of the tile in the array and that of the next tile. The
word of the tile after that follows the stationary tile of its step, which
waits for the next swap, so the queue never fills while an exponent word
waits (assertion ``a_exp_room``). Every core case keeps its row rate. The
area of ``cpr_mpa`` after this change was not measured, because the unit run
did not finish in the time available. Its stream buffer held 2,591.8 um2
per core before it.

The APB address of ``cpr_csr`` is registered in every cycle. PADDR is the
same in the setup and access phases, so the register holds the access's
address throughout its access phase, and the decode starts from a flop
instead of the input delay. In the unit run the worst slack went from
+145.3 ps to +372.1 ps. ``make synth`` was not run again after the change.

Two attempts on ``cpr_cmd`` gave no usable saving. Forming the repeated span
products of the decoder once gave the same area, because synthesis already
merges them. Forming the spans in stage P from the registered command saved
258 um2 but missed the clock by 32.3 ps in the unit run, and keeping the
spans that several command classes share in stage A still missed by
16.9 ps. Neither was kept.

The budgets of the review are not met: ``cpr_mpa`` control, ``cpr_gbuf``,
``cpr_dma``, ``cpr_cmd``, ``cpr_tmu`` and ``cpr_csr`` remain above them. The
operand return buffer and the row queue of ``cpr_mpa`` are sized by the
fetch rate that the MAC utilization needs (14 of the 16 return places cover
the seven-cycle loop at two words a cycle, and the 16 rows cover the
stationary fetch of the next step) and were left as they are.
=======
3.6 Reduction Unit
------------------

One reduction unit (``cpr_red``) serves both cores at one gbuf word a
cycle. Its 32 row contexts are held in one ``fakeregfile_32x46`` macro
behind ``cpr_ram_1r1w``, and each vector word is staged as its rows become
final. The totals and the slack below come from the unit synthesis that
``make equivalence-unit-red`` runs first, which synthesizes ``cpr_red``
alone from ``rtl/cpr_npu.f`` with the settings of ``make synth`` into
``build/equivalence/red/in``. The area per module comes from the script of
``make synth`` run on ``cpr_red`` alone up to its reports, as in section
3.4, which gave the same total and slack and is not a make target. The
earlier channel was measured in the same two ways on the tree before the
change. ``make synth`` has not been run since, so sections 3.1 to 3.3 still
give the two channels inside the cores.

.. table:: Area of the reduction unit (unit synthesis of cpr_red)

   ================================================  =======  ===========
   Module                                            Channel  Shared unit
                                                     (um2)    (um2)
   ================================================  =======  ===========
   cpr_red_word (word stages)                        1,330.4      1,377.1
   cpr_red_ctx (contexts, candidate stage, vectors)    978.6        448.1
   cpr_ppa_fi32_add with cpr_ppa_fi32_round            262.8        260.8
   cpr_fifo (candidate queue)                          325.6        242.3
   cpr_red (command, walk, credits, core turn)         139.5        132.9
   cpr_ram_1r1w (standard cells)                           -          0.1
   Standard cells                                    3,036.7      2,461.3
   Places in the design                                    2            1
   Standard cells in the design                      6,073.4      2,461.3
   Macro fakeregfile_32x46                                 -         82.4
   ================================================  =======  ===========

The channel had 22,561 cells, of which 3,931 flip-flops, and the unit has
18,023 cells, of which 3,147 flip-flops. Moving the contexts removed
1,024 flip-flops with their write decoding and the read multiplexers of the
candidate and the vector words, and the staged vector word added 256. The
candidate queue went from 16 to 12 entries, the depth at which the rate case
of ``make test-unit-red`` still reads one word a cycle (11 entries gave
1,473 cycles for 1,320 words instead of 1,356). The design-rule
elaboration (``make elab``) warns that the read of a queue of 12 entries
could pass its end, but its pointers wrap after entry 11. The word stages
grew by 46.7 um2 with the FI32 shift amounts registered in S0.

Before the change two forms were weighed, each with the contexts still in
flip-flops. For a channel per core at half a word a cycle (16 elements,
16 squarers, four FI32 lanes), the channel was synthesized with a copy of
``cpr_red_word`` narrowed to half a word, not kept in the tree. It gave
2,499.1 um2 per channel (795.9 um2 of word stages), 4,998 um2 for the two.
The shared unit was estimated as one channel of that time (3,036.7 um2)
with a core turn and a selection of the owner's read data (256 bits),
handshakes and events, put at under 100 um2 (about 300 two-input
multiplexers of 0.13 um2). The
shared unit was built. As built, ``cpr_red`` with its core turn and port
selection is 6.6 um2 smaller than the channel's own logic, because its
credit counter is narrower.

The unit synthesis meets the clock with 75.1 ps to spare and has no failing
endpoint, and its layout estimate meets it with 146 ps. Its worst paths start
at the ready of a core's write port (666 ps of input delay) and run through
the wait of a vector word to the staged word. The worst path between
registers has 272.2 ps to spare, from the bypass flag through a maximum to
the vector word register. The channel met it
by 18.6 ps, on the FI32 normalization of S1, and its layout estimate by
1 ps. In ``make synth`` the channel missed by 128.6 ps from ``data0_r`` to
``part1_r`` and by 124.4 ps from the candidate queue pointer to the row
contexts (section 4.5). The normalizing shift of each FI32 lane is now found
in S0, and the candidate queue feeds a candidate stage whose context read
is issued a cycle ahead, so neither path exists in this form. Whether
``make synth`` meets the clock in the unit has not been checked.

Taking the totals of ``make synth`` in section 3.1 with the two channels
replaced by the unit gives 2,461.3 um2 for ``cpr_red`` and 15,604.5 um2 with
the table engine, 7.40 % of 210,863.4 um2 of standard cells, above the
specification's limit of 6 %. That estimate is not a run. At that total the
limit leaves about 10,200 um2 for the table engine.

3.7 Post-Processing Input, Fetch and Write Queue
------------------------------------------------

The figures of this section come from ``make synth-unit-cpr_ppa``,
which synthesizes one ``cpr_ppa`` of the full build alone with the
libraries, settings and constraints of ``make synth`` on two threads, and
writes the cells of every module to ``build/synth-unit/cpr_ppa/cells.rpt``.
The areas below are those of one core, each with the modules below it.

.. table:: PPA input, fetch and write queue, one core (make synth-unit-cpr_ppa)

   ==========================================  ============  ===========
   Module                                      Before (um2)  After (um2)
   ==========================================  ============  ===========
   cpr_ppa_in                                       2,770.0      1,691.9
   cpr_ppa_fetch, with the walker and streams       4,970.0      4,916.2
   cpr_ppa_walk (part of the row above)                   -        387.1
   cpr_ppa_requant                                  1,721.3      1,721.6
   cpr_ppa_wrq, standard cells                        432.9        433.1
   cpr_ppa_wrq, macros                                989.0        989.0
   cpr_ppa, standard cells                         32,892.3     32,016.6
   ==========================================  ============  ===========

The input stage lost its largest part, a 40-way selection of a bias and a
rescale value for each of the 16 lanes. The fetch now stores a tile's 32
values of each vector from the slice's first value on, turning each word by
the slice offset as it arrives. A lane then takes the value of its column
(two candidates) and a row vector one value for the whole beat. The stored
values take 4,096 flops instead of the 5,120 of the five words they were
read from, which pays for the turn of the response word. The walker was
split from the fetch as a module of its own, which costs some 70 um2 of
logic that the two halves shared before.

The write queue keeps 64 words. Its credit loop needs 40 words
(``CTL_LAT`` + 5 cycles at one word a cycle), but FI32 output at K = 4 with
the preload waited for the drain at 40 words (``core_preload_fi32_k4``
measured 0.9865 streamed rows a cycle against the bound of 0.99), and a
bank of 32 rows or fewer takes one macro row in any case.

The layout estimate of the run meets the clock with 75 ps to spare (4 ps
before), with its latest path from the record slot select of the fetch to
the drain ready output. The path report of the unit run misses by 130.3 ps
(100.3 ps before). The unit run writes no path report of its own, so the
endpoints of that miss were not read, and ``make synth`` was not run on
these changes.

3.8 Post-Processing Lanes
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

3.9 Post-Processing Array in make synth
---------------------------------------

The area of one PPA by module in ``make synth`` after the changes of
sections 3.4, 3.7 and 3.8 is given below, summed from ``cells.rpt``. The
before column gives the same modules in the ``make synth`` run of section
3.1 before the changes where that run reported them, and otherwise the
unit runs of sections 3.7 and 3.8, which are marked.

.. table:: One PPA by module (make synth)

   ==============================  ======  ================  ===========
   Module                          Places  Before (um2)      After (um2)
   ==============================  ======  ================  ===========
   cpr_ppa_fi32_round              49      6,426             5,219.1
   cpr_ppa_fi32_add                33      5,989             5,610.3
   cpr_ppa_fi32_mul                16      3,865             3,868.3
   cpr_ppa_lane, own cells         16      3,824.0 (unit)    3,858.5
   cpr_ppa_pipe                    1       in cpr_ppa        511.2
   cpr_ppa_func                    1       180.4             189.8
   cpr_ppa_in                      1       2,886             1,829.8
   cpr_ppa_fetch with walk and     4       4,970.0 (unit)    4,714.7
   streams
   cpr_ppa_requant                 1       1,721.3 (unit)    1,725.3
   cpr_ppa_wrq                     1       432.9 (unit)      369.2
   cpr_ppa, own cells and other    1       2,386.4 (unit)    1,090.2
   modules
   Total                                   32,969.5          28,986.4
   ==============================  ======  ================  ===========

The lanes' arithmetic (rounding units, adders and multipliers) is 14,697.7
of the 28,986.4 um2. The budget of about 15,000 um2 per core would leave
little beyond it, so the target needs fewer rounding units or narrower
operators as well as the flop review.

4 Timing
========

4.1 Worst Slack
---------------

Two figures are reported, because the synthesis times the netlist in two
ways. The layout estimate counts the buffers and sizing that layout repair
will add. The path report times the netlist as written, with wires by
fan-out, so it is the more pessimistic of the two. Neither is a sign-off
figure. Place and route has been run on the full-size units alone and on
the reduced top level (section 7), not on the full-size design.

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

4.6 Run After the Area Work
---------------------------

``make synth`` on the RTL with the area work of sections 3.4 to 3.8 gives
the figures below, beside those of section 4.5.

.. table:: Setup timing at the slow corner (make synth)

   ==================================  ==============  ==============
   Figure                              Section 4.5     After the area
                                                       work
   ==================================  ==============  ==============
   Worst slack, layout estimate        -25 ps          +11 ps
   Worst slack, path report            -128.6 ps       -127.8 ps
   Total negative slack, path report   -30,020.5 ps    -11,432.7 ps
   Failing endpoints, path report      526             183
   ==================================  ==============  ==============

The groups of section 4.5 no longer fail. The failing groups of this run
are listed below. The table-engine group runs through the residual sum
that replaced the subtraction of the old ``left3_r`` to ``curve4_r`` stage,
and the walker groups come from the split of the PPA fetch. The groups of
``u_acc`` and ``u_cmd`` come from RTL that did not change.

.. table:: Failing path groups (make synth, after the area work)

   =============================  ==========  =========  ==================================================
   Unit                           Slack       Endpoints  Worst group
   =============================  ==========  =========  ==================================================
   u_lut                          -127.8 ps   22         ``func3_r`` to ``residual4_r`` of a lane
   g_core[*].u_core/u_ppa         -124.8 ps   126        ``u_walk/seg_r`` to ``in_row_r``, ``hdr_mask_r``
                                                         and ``slot_issued_r``; ``u_fetch/row_r`` to
                                                         ``req_addr_r`` (-101.9 ps)
   g_core[*].u_core/u_acc         -77.5 ps    32         ``u_load/wr_slot_r`` to the lanes' ``norm_max_r``
   u_cmd                          -20.9 ps    3          ``u_fetch/ptr_r`` to ``ring_burst_r``
   =============================  ==========  =========  ==================================================

Two repairs were then made on this tree and each synthesized with
``make synth``, and neither was taken. The first selected the residual
weight of a table-engine lane a stage ahead of its products, in a register
of each lane, because synthesis had merged the lanes' copies of the
function select into one flop that fanned out to every lane. The lane
group then met the clock (+23.5 ps), but the run missed by 259.6 ps at 249
endpoints, on ``u_csr`` from the registered APB address to the error log
(+393.4 ps in the run above) and on the command buffer of ``u_cmd``, whose
RTL had not changed. The second held a copy of the current segment's
geometry beside ``seg_r`` in the tile walker and read the input and
combine rows from running pointers in the fetch. The walker groups no
longer failed in any of three runs, the fetch group stayed at -125.0 ps,
and the worst path moved to the table-engine group at -178.2 ps with 287
failing endpoints. Groups whose RTL had not changed moved by up to 140 ps
between these runs, more than either repair gained, so the tree above is
the one kept and its figures are the ones recorded.

4.7 Run After the Equivalence Changes
-------------------------------------

The equivalence changes of section 8.2 remove flops that only hold
constants or copies of other flops, in the command fetch, the decoder, the
DMA, the tensor unit, the accumulator and its loader, the MPA sequencer and
the PPA input stage and fetch. ``make synth`` on that tree gives the figures
below (196 s of wall time).

.. table:: Setup timing and area at the slow corner (make synth)

   ==================================  ==============  ==============
   Figure                              Section 4.6     After the
                                                       equivalence
                                                       changes
   ==================================  ==============  ==============
   Worst slack, layout estimate        +11 ps          +13 ps
   Worst slack, path report            -127.8 ps       -114.1 ps
   Total negative slack, path report   -11,432.7 ps    -5,570.1 ps
   Failing endpoints, path report      183             136
   Standard-cell area                  194,813.3 um2   194,781.5 um2
   Flip-flops                          -               264,443
   MAC arrays and accumulators         44.48 %         44.54 %
   Table engine and reduction unit     4.94 %          4.93 %
   ==================================  ==============  ==============

The failing groups are the same as in section 4.6, less the command fetch,
with two lane groups of the PPA a few picoseconds short.

.. table:: Failing path groups (make synth, after the equivalence changes)

   =============================  ==========  ==================================================
   Unit                           Slack       Worst group
   =============================  ==========  ==================================================
   u_lut                          -114.1 ps   ``func3_r`` to ``residual4_r`` of a lane
   g_core[*].u_core/u_acc         -108.7 ps   ``u_load/wr_slot_r`` to the lanes' ``gap_r``
   g_core[*].u_core/u_ppa         -102.0 ps   ``u_fetch/row_r`` to ``req_addr_r``; ``u_walk/seg_r``
                                              to ``in_row_r`` (-72.1 ps); lane ``op_b_r`` to
                                              ``high1_r`` and ``low1_r`` (-11.6 ps)
   =============================  ==========  ==================================================

One run on the same tree with one change of ``cpr_acc`` undone (the drain
pointer holding its own buffer flop again) reported -192.7 ps at 420
endpoints, from the PPA fetch's read slot to the read address of an
accumulator buffer, and +9 ps in the layout estimate. The path report thus
moves by about 80 ps between runs that differ by one flop, and the run above
is the one recorded.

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
  and layout are not covered here, but in the layouts of section 7.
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

``make pnr`` lays out the reduced top level (``rtl/cpr_npu_reduced.f``,
``CPR_REDUCED``: one 8x8 core and two banks) whole. The full design is far
above the size that the flow takes whole, so its units are laid out alone:
``make pnr-UNIT`` runs one unit by its module name, and ``make pnr-units``
runs the units of section 7.3 one after the other. Each run takes these
steps:

#. The design is synthesized alone at the slow corner and flattened, with
   the memory macros as black boxes. The reduced top level is synthesized
   into ``build/pnr/reduced/synth`` and kept there while the RTL, its file
   list and the constraints are unchanged. A unit is synthesized from
   ``rtl/cpr_npu.f`` into ``build/pnr/UNIT/synth`` on every call.
#. The stock OpenROAD flow scripts take the netlist (``SYNTH_NETLIST_FILES``)
   with the ASAP7 platform through floorplan, placement, clock tree, global
   and detailed routing, fill and extraction. The flow's own synthesis is
   skipped.
#. ``syn/pnr/signoff.tcl`` reads the routed design with the extracted
   parasitics and writes ``summary.rpt``. It gives the die size, the cell
   and macro area, the utilization of the core, and the worst slack and
   total negative slack of setup and hold at each corner. It fails the run
   on a missing report, metric or parasitics file, an unrouted net, a
   router DRC violation (the report and the router's count must agree), a
   reset input with no timed path, or a negative setup or hold slack at
   either corner.

All runs share one flow configuration, ``syn/pnr/config.mk``, keyed by the
make variable ``UNIT``. The top level takes the constraints of synthesis,
``syn/cpr_npu.sdc`` (section 2). The units take ``syn/pnr/cpr_unit.sdc``,
which puts the same clock and port delays on every port of the unit.
Neither file holds a timing exception.

The reset input ``i_rst_n`` drives every register and is buffered only by
the design repair after global placement. Before placement only the data
inputs are timed, so that floorplan repair and timing-driven placement do
not work on the unbuffered reset net. ``syn/pnr/data_pins.tcl`` takes the
input delay off ``i_rst_n`` before the floorplan, and
``syn/pnr/all_pins.tcl`` reads the constraints of synthesis again before the
clock tree. From the clock tree to sign-off the reset is timed like any
other input, and the sign-off checks that a timed path starts at it.

The flow settings are listed in the table below.

.. table:: Layout settings (syn/pnr/config.mk)

   ==================  ==========  ===========================================
   Setting             Value       Note
   ==================  ==========  ===========================================
   CORE_UTILIZATION    50 %        30 % for ``cpr_gbuf``, whose 64 macros
                                   with their halos fill most of a smaller
                                   core
   PLACE_DENSITY       0.60
   CORE_ASPECT_RATIO   1
   CORE_MARGIN         2 um
   MACRO_PLACE_HALO    2 um, 2 um  designs with macros
   CORNER              WC          libraries of the single-corner steps
   CORNERS             WC BC       timing and repair
   NUM_CORES           3           ``PNR_CORES``
   ==================  ==========  ===========================================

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

7.2 Reduced Top Level
---------------------

The table below gives the layout of the reduced top level by ``make pnr``.
The first run was made on the RTL before the area work of section 3, with
the settings of section 7.1 but no setup margin. Its layout was stopped
once by the machine running out of memory during the clock tree and was
taken up again from the placed design, so its wall time includes about ten
lost minutes. The second run was made on the current RTL, with the setup
repair aimed at a margin of 80 ps (``SETUP_SLACK_MARGIN`` in
``syn/pnr/config.mk``) and the clock and constraints unchanged, at two
threads.

.. table:: Reduced top level in layout (make pnr)

   ============================  =================  =================  =================
   Figure                        First run          After the area     After the
                                                    work               equivalence
                                                                       changes
   ============================  =================  =================  =================
   Die                           384.9 x 384.9 um   382.5 x 382.5 um   382.5 x 382.5 um
   Logic cells                   363,945            355,022            357,047
   Macros                        20                 21                 21
   Cell area                     51,264 um2         50,227 um2         50,431 um2
   Macro area                    23,570 um2         23,672 um2         23,672 um2
   Utilization of the core       51.6 %             51.6 %             51.8 %
   Hold buffers                  10,012 in netlist  7,875 inserted     9,150 inserted
   Signal nets                   385,775            377,154            379,163
   Unrouted nets                 0                  0                  0
   Router DRC violations         0                  0                  0
   WC setup, worst / total       -34.2 / -180.4 ps  145.3 / 0.0 ps     164.4 / 0.0 ps
   WC hold, worst / total        39.0 / 0.0 ps      41.2 / 0.0 ps      28.0 / 0.0 ps
   BC setup, worst / total       485.8 / 0.0 ps     573.7 / 0.0 ps     585.0 / 0.0 ps
   BC hold, worst / total        13.3 / 0.0 ps      13.7 / 0.0 ps      14.3 / 0.0 ps
   Wall time                     46 min 12 s        20 min 46 s        21 min 37 s
   Result                        fail               pass               pass
   ============================  =================  =================  =================

The third run was made on the final RTL, with the equivalence changes of
section 8.2, with the same settings as the second, while the CI steps ran
on the same machine. Its hold buffers are the sum of the two repair steps
that insert them (6,835 and 2,315).

The cell and macro areas are those of the LEF outlines of the placed
instances, without fill, tap and end cells. The macro area is larger than
the Liberty area of the macros that synthesis counts.

The second and third runs have every net routed, no router DRC violation
and no negative setup or hold slack at either corner, so the reduced top
level passes the sign-off checks of ``make pnr``. In the first run every
failing path started at an input port with 666 ps of input delay and
passed a chain of hold buffers that hold repair put in for the fast
corner, where the minimum input delay is zero. The worst ran from
``i_apb_pwdata[22]`` through 18 hold buffers (about 700 ps at the slow
corner) to ``u_csr.ring_base_r[1][27]``. Repair after global routing had
left 41.7 ps there, and detailed routing took 76 ps of it, which is why
the setup repair now aims at 80 ps. The sign-off writes the failing
endpoints and paths of a failing corner to ``build/pnr/reduced/paths.rpt``.

7.3 Units
---------

The unit runs were made on an earlier working tree with the settings of
section 7.1 but for three, which were set later for the top level and have
not been run on the units: every input was timed from the floorplan on,
the single-corner steps used the BC libraries (the platform's default
``CORNER``), and macros had the platform's halo of 10 um. They ran two units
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

7.4 Limitations
---------------

- The full-size design is placed and routed unit by unit. Its paths between
  units, its top-level logic and its clock tree are not laid out, and a
  path that crosses two units is checked only against the port budget at
  each end. The reduced top level is laid out whole.
- ``cpr_core`` at full size as a whole (its four units were run alone) and
  the full-size top level were not run.
- The routed netlist of the reduced top level is proved equal to its
  synthesized netlist, but that netlist has not been proved equal to the RTL
  (section 8.2). The routed unit netlists have not been proved.
- The flow's KLayout DRC of the GDS (``drc`` target of the flow scripts)
  was started on ``cpr_csr`` and stopped after 25 minutes without a
  result, so the DRC figures are the router's alone.
- Each figure comes from one run with the flow's one seed.

8 Gate-Level Simulation and Equivalence
=======================================

The netlists of the reduced build, synthesized and routed, are simulated
from unknown register values, and synthesized netlists are proved equal to
their RTL. Neither step times the netlist.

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

``make gls-routed`` (``make gls GLS_FROM=pnr``) runs the same cases with
the same checks on the routed netlist that ``make pnr`` writes
(``build/pnr/reduced/results/asap7/cpr_npu/base/6_final.v``, without fill
and tap cells), and fails if that netlist is missing. Its logs are
``build/logs/gls-routed-CASE.log``. On the netlist of the first layout run
of section 7.2 (363,945 cells with the clock tree and the hold buffers),
every case passed with the cycle counts of the table above, and the checker
found every control output known out of reset. The run took 2 min 30 s at
two jobs. On the netlist of the third layout run, made on the final RTL
(357,047 cells), all 13 cases passed again, with every control output known
out of reset.

8.2 Equivalence
---------------

``make equivalence`` proves the units of the table below module by module.
The module tree of each unit is data, kept in ``syn/equivalence.tbl``: one
row for each module with children, naming the children that its proof keeps
as black boxes. Each module is synthesized alone from the unit's file list,
with the settings of ``make synth`` and its listed children as black boxes,
and proved against its RTL with the same children boxed, compared at their
pins. Every child is then proved alone in the same way, as soon as its
parent's proof has ended, with the parameters that its parent gives it,
which the reference of the parent's proof records. A module that no row lists as a parent is proved whole. A unit
passes when every module of its tree is proved equal. ``make
equivalence-reduced`` does the same for the reduced top level along its
tree, from ``rtl/cpr_npu_reduced.f``.

The claim of a module with a reset input is sequential: its outputs agree
on every input sequence that starts with two cycles of ``i_rst_n`` low, with
the registers matched freely, not one to one. A module without a reset
input (the rounding units and adders of the PPA) is claimed one way: every
power-up state of the netlist acts as some power-up state of the RTL.
Where the reference holds an x (an x constant, or an index or a memory read
that can give x), an undriven net or a full or parallel case, an x of the
RTL may take any value in the netlist. Otherwise the netlist must agree
whatever value the x holds. The macros are compared at their pins, and the
form of the clock and reset logic is not judged. Each proof has a
wall-clock budget (``EQ_BUDGET_S``, 1,800 s by default), and only a
completed proof passes. A spent budget or any other undecided result fails.
The result of each module is written to ``build/equivalence/UNIT/summary.rpt``.

A proof of a parent with boxed children holds for any behaviour of the
children, so together with the proofs of the children it covers the unit.
A child's claim starts from its own reset, so the composition assumes that
each child sees at least two cycles of reset whenever its parent does.

.. table:: Units proved module by module (make equivalence)

   ========  =======  ===========  ============  ========
   Unit      Modules  Cells        Result        Time (s)
   ========  =======  ===========  ============  ========
   cpr_fifo        1          524  equal                4
   cpr_csr         1        7,259  equal               11
   cpr_red         7       18,194  equal               42
   cpr_lut         4       13,071  equal               39
   ========  =======  ===========  ============  ========

The cells are the sum over the module netlists, each module counted once,
and the times are those of the proofs, without synthesis. The runs were
made on the current RTL, with the shared reduction unit and the table
engine of eight lanes. The modules of the two larger units are listed
below.

.. table:: Module proofs of cpr_red and cpr_lut (make equivalence)

   ==================  =========================  =====  ======  ===========  ========
   Module              Parameters                 Boxes  Cells   Claim        Time (s)
   ==================  =========================  =====  ======  ===========  ========
   cpr_red             full size                      3   1,128  after reset         4
   cpr_red_word        full size                      0  10,498  after reset        22
   cpr_red_ctx         full size                      2   2,722  after reset         4
   cpr_fifo            DEPTH 12, WIDTH 44             0   1,964  after reset         4
   cpr_ppa_fi32_add    OP_W 25                        1   1,113  one way             3
   cpr_ppa_fi32_round  NUM_W 30                       0     766  one way             3
   cpr_ram_1r1w        DEPTH 32, WIDTH 32, macro      0       3  one way             2
   cpr_lut             full size                      2   1,227  after reset         3
   cpr_lut_table       full size                      0   6,566  after reset         4
   cpr_lut_lane        full size                      1   4,517  one way            29
   cpr_lut_round       NUM_W 40                       0     761  one way             3
   ==================  =========================  =====  ======  ===========  ========

After the one-core change to ``cpr_red`` of the reduced proofs below,
``make equivalence-unit-red`` proved its seven modules equal again, with the
cells of the table.

The first run of ``cpr_red`` on the current RTL found ``cpr_red_ctx``
different at its write request. The last lane of the staged vector word
was a register that only ever loaded zero, because a capture into that lane
always emits the word, and it had no reset. Synthesis kept it as a
constant, while the RTL let it power up to any value, which showed on the
write data before the first command. The lane is now formed without a
register, which also removes 32 flip-flops, and the module is proved equal.

In a probe on a copy of the ``cpr_red_ctx`` netlist with one AND gate
changed to an OR gate, the checker found the designs different (exit 1) in
100 s.

The tree of ``make equivalence-reduced`` holds 96 module proofs (a module
once for each set of parameters that its parents give it). On the current
RTL one run of ``make equivalence-reduced`` with ``EQ_JOBS=1`` proved all
96 equal in 424 s, synthesis included. The longest module was
``cpr_ppa_tload`` with 202 s.

The proof times depend on the load of the machine. In a later run of the
same tree with two proofs at a time (``EQ_JOBS=2``), made while the
machine ran at a load average of about 30 on its 8 cores, the proof of
``cpr_lut_lane`` (one way, 4,517 cells) spent its budget of 1,800 s
without a result (exit 2), and ``cpr_ppa_tload`` took 1,577 s, so
that run failed. The same lane proof had taken 29 s in ``make
equivalence``.

Before that run the tree went in parts, because the changes below were made
while it ran. The first pass (two jobs) proved the top and the modules of
its upper levels. Every module that was changed afterwards, and the rest of
the tree, were then proved with the same module proof of
``tools/equivalence_tree.py`` from their parents' box files, with the same
settings and budget, at up to four proofs at a time. No result of a module
from before its last change is counted. The three core modules changed last
(``cpr_mpa_seq``, ``cpr_ppa_in`` and ``cpr_ppa_fetch``) were first proved
alone in the same way, with their children boxed. The logs are in
``build/equivalence/``. The proofs that failed or needed a change of the RTL
are listed below, with the time of the proof alone.

.. table:: Module proofs of the reduced top level (make equivalence-reduced)

   ===================  =============  ======  ===========  ========
   Module               Parameters     Cells   Result       Time (s)
   ===================  =============  ======  ===========  ========
   cpr_cmd_fetch        BUF_DEPTH 16    4,996  equal              10
   cpr_cmd_decode       META_W 19      13,043  equal              26
   cpr_cmd_decode_span  reduced        24,929  equal              92
   cpr_dma_rows         reduced         1,543  equal               5
   cpr_red              reduced           733  equal               6
   cpr_acc              reduced         2,425  equal               7
   cpr_acc_load         reduced         4,174  equal               6
   cpr_tmu_seq          NUM_TRACK 8     2,244  equal               6
   cpr_tmu_rmw          reduced         3,424  equal              17
   cpr_mpa_seq          reduced         2,763  equal               2
   cpr_ppa_in           reduced         3,326  equal               3
   cpr_ppa_fetch        reduced         6,932  equal              10
   ===================  =============  ======  ===========  ========

Before their changes ``cpr_red`` was different and ``cpr_tmu_seq`` and
``cpr_tmu_rmw`` were undecided on the current RTL, ``cpr_mpa_seq`` was
different at ``o_step[4]`` after 900 s, ``cpr_ppa_in`` (577 s) and
``cpr_ppa_fetch`` (1,421 s) were undecided, ``cpr_acc_load`` was
stopped after 17 min without a result, and on the RTL before the area work
of section 3 ``cpr_cmd_fetch`` and ``cpr_dma_rows`` had been different and
``cpr_cmd_decode`` and ``cpr_acc`` undecided. Apart from the decoder, each of
them failed on a register that synthesis may remove or join and the RTL may
not. In
the reduced build seven bits of the fetch error entry of ``cpr_cmd_fetch``
(the slot offset of the address and a bit of the cause) and the top bit of
the row beat count of ``cpr_dma_rows`` only ever loaded zero in flops
without reset. Synthesis kept them as constants, while the RTL let them
power up to any value, so ``o_err_entry`` and ``o_row`` differed in the
cycles after reset. The entry now holds only its variable fields in flops,
and the beat count is one bit narrower (``BEATS_W``), which still holds the
longest row. The same kind of flops, upper bits of the row offsets of
``cpr_tmu_seq`` and the two low bits of the word counts of ``cpr_acc_load``,
left those proofs undecided. The offsets now hold only their used bits, and
the preload holds row counts. Bit 0 of the source offset of ``cpr_tmu_seq``
is the inverse of bit 0 of the source row, and the buffer flop of the drain
pointer of ``cpr_acc`` always equals ``out_buf_r`` where it is read. Both
were joined by synthesis but are equal only once loaded, so the proofs did
not close. Both are now formed from the flop that they equal. The top of a
new element in ``cpr_tmu_rmw`` had a top bit that only copied its sign, and
it is now one bit narrower. With one core, ``cpr_red`` had turn and owner
flops that the reset clears and nothing changes. Synthesis removed them,
and the checker found a difference at a box pin in the first cycle, in
which they still held their power-up values. The one-core build now has no
such flops.

``cpr_cmd_decode`` was split instead. Stages P and B of its thirteen spans
(the products, the end words and the limit compare) now form the child
``cpr_cmd_decode_span``, which is proved alone and kept as a black box in the
decoder's proof, and both proofs close. The spans stay in one module,
because synthesis shares the products of equal span fields only inside a
module. A first split into one module for each span proved each span in
about 20 s but added 780 um2 to the decoder.

The difference of ``cpr_mpa_seq`` lay in flops of the same kind and was
seen only before the first K step. The clamped diagonal of a step lies
between -8 and 7 in the reduced build, so bit 4 of ``step_r.desc.diag``
always repeats bit 3 once loaded. Synthesis kept one flop for both, and the
netlist drives ``o_step[5]`` from ``o_step[4]``, while the RTL let the two
flops power up apart. This was read from the netlist and not shown in
simulation. The descriptor's row and lane counts repeat the step's own in
the same way. The step register now holds neither, and its diagonal is one
bit narrower and sign-extended at the port. The diagonal step of a segment
(``diag_stat_step_r``) only loaded plus or minus ``BLOCK`` and is now formed
from ``in0_stat_r``. The group limits held top bits that never left
zero, the low bits of a segment's row count repeated those of its tail, and
the top bits of the command's diagonal repeated its sign. Those bits now
have no flops.

In ``cpr_ppa_in`` the beat counter of a POST row (``post_beat_r``) never
leaves zero when a row is one beat long, as in the reduced build, and
synthesis kept it as a constant. The counter now exists only where a row
has more than one beat. In ``cpr_ppa_fetch`` the last read step of a row
always ends the row, so its flop of ``done_r`` was cleared as soon as it
would have been set and stayed zero. That flop was removed. Both proofs had
ended without a relation between the registers, and without the constant
flops they close in seconds.

The changes were synthesized alone with ``make synth-unit-MODULE`` on
``rtl/cpr_npu.f`` before and after. The standard-cell areas are given below.

.. table:: Unit areas of the changes for the reduced proofs (make synth-unit-MODULE)

   ===============  ============  ============  =======
   Module           Before (um2)  After (um2)   Change
   ===============  ============  ============  =======
   cpr_cmd_fetch           620.2         619.7     -0.5
   cpr_cmd_decode        3,509.3       3,509.3      0.0
   cpr_cmd               8,918.6       8,886.0    -32.6
   cpr_dma_rows            225.2         225.6     +0.3
   cpr_dma_split            62.3          61.5     -0.7
   cpr_dma               7,891.9       7,889.0     -2.9
   cpr_acc_load          2,268.8       2,268.8      0.0
   cpr_acc              13,138.7      13,135.3     -3.4
   cpr_red               2,484.6       2,484.6      0.0
   cpr_tmu_seq             373.1         372.8     -0.3
   cpr_tmu_rmw           1,588.1       1,588.1      0.0
   cpr_tmu               3,877.2       3,877.6     +0.4
   cpr_mpa_seq             450.8         451.1     +0.3
   cpr_ppa_in            1,070.5       1,070.5      0.0
   cpr_ppa_fetch         5,790.5       5,790.9     +0.4
   ===============  ============  ============  =======

The netlists of the decoder, the preload and the reduction unit are the
same before and after. ``cpr_ppa_in`` keeps its beat counter at full size,
where a row has two beats, and has the same cells and area. The area of
``cpr_ppa_fetch`` includes its children. The other changes are within the
spread of the
mapping. The worst slack of ``cpr_cmd`` alone went from -207.0 ps to
-234.3 ps. Both figures are of the unit alone, whose ports are not
registered, and ``make synth`` was not run again. Only ``m_top_new_r`` was
made narrower in ``cpr_tmu_rmw``, because narrowing the exponent steps that
follow it as well added 53.9 um2 to ``cpr_tmu``.

Once every module of a unit is equal, the module netlists are written as
one hierarchy, ``build/equivalence/UNIT/netlist/TOP.v``. It holds the
netlist of the top and one module for each name under which a parent keeps
a child as a black box (the child's module and parameters). Each module
netlist is copied with its module renamed to that box name and nothing
else changed. The file ``parts`` beside it lists every part with the
SHA-256 of the proved netlist file. The check of a copy of the hierarchy
(``tools/equivalence_tree.py --check``) joins it again from the proved
files and compares hashes. It fails unless the summary of the proofs ends
in PASS, the log of every part holds its passed proof, every proved netlist
still has the hash that ``parts`` gives, every child box of a proof has a
part with the same ports, and the copy has the hash of the joined
hierarchy. A netlist that passes the check
is a hierarchy whose every module was proved equal to its RTL with its
children boxed, each box filled by the netlist proved for its module and
parameters.

The hierarchy of ``make equivalence-unit-red`` (seven parts) was flattened
by OpenROAD as the layout flow reads a netlist, and the flat netlist was
proved equal to the hierarchy, register by register, with the proof of
``equivalence-routed-layout``, in 5 s. The check passed on a copy of the
hierarchy, failed on a copy with one AND gate changed to an OR gate, and
failed on a copy of the proof folder with one gate of a proved module
netlist changed.

``make equivalence-routed`` proves the routed netlist of ``make pnr`` in
two steps. ``equivalence-routed-layout`` proves it equal to the netlist
that the layout started from, register by register from the first cycle,
and ``equivalence-routed-synth`` proves that netlist, flat, against the
reduced RTL. On the first layout run of section 7.2 the first step passed
in 152 s, on the second in 21 s and on the third, on the final RTL, in
14 s. In a probe on ``cpr_csr`` with one AND gate of its routed netlist
changed to an OR gate, that step found the designs different (exit 1) in
5 s. The second step has not been run on this netlist, and an earlier flat
proof of the reduced netlist of ``make synth-reduced`` spent 1,186 s
without a result (section 8.3).

8.3 Steps Not Run
-----------------

- The full-size netlist was neither simulated nor proved.
- The netlist of ``make synth-reduced`` (333,872 cells) was proved flat
  against the RTL by an earlier flow, with x as a don't-care. The checker
  spent a budget of 1,200 s (1,186 s in all) without a proof or a
  difference, and reported 9,824 registers of the reference without a
  partner. That flat proof has been replaced by the module trees of section
  8.2, which do not prove the flat netlist of ``make synth-reduced``.
- ``equivalence-routed-synth`` (section 8.2) was not run, so the routed
  netlist of the reduced top level is proved against its synthesized
  netlist but not against the RTL. ``make pnr`` synthesizes that netlist
  flat, and does not lay out the proved hierarchy of ``make
  equivalence-reduced``.
- The routed netlists of the units (section 7.3) were neither simulated nor
  proved.
- No simulation with cell or wire delays (SDF) was run.
