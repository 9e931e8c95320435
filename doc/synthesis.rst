.. ============================================================================
.. synthesis.rst  Synthesis, layout, gate-level runs, equivalence
.. ============================================================================

###################
Cupar-NPU Synthesis
###################

The full-size design (two 32x32 cores, 16 gbuf banks) is synthesized to the
ASAP7 RVT standard cells at the slow corner (SS NLDM) for one 450 MHz clock
(2,220 ps). The memory macros ``fakeram7_256x256`` and ``fakeregfile_32x46``
are black boxes with their own Liberty timing. The reduced build
(``CPR_REDUCED``: one 8x8 core, two banks) is laid out whole, and the
full-size units are laid out one by one. The figures of sections 3.1,
3.2, 4.1 and 5, the layout of the reduced top level (section 6.2), the
gate-level runs (section 7.1) and the equivalence runs of the reduced build
(section 7.2) were measured on commit 87ad78f by the make target that each
table names. Section 4.4 was measured on commit a7cff89. Section 6.3 names
the commit of each unit layout. Section 3.4 is of commit 71edf1a, the first
with the floating-point formats, and was not measured again. The remaining
figures are those of commit a818a86 or of the commit named beside them.

1 Running Synthesis
===================

``make synth`` synthesizes ``cpr_npu`` from ``rtl/cpr_npu.f`` with the
constraints ``syn/cpr_npu.sdc`` and writes the netlist, the reports and the
log into ``build/synth``. ``make synth-reduced`` does the same for
``rtl/cpr_npu_reduced.f`` into ``build/synth-reduced``, and ``make
synth-unit-MODULE`` synthesizes one module alone with the same settings into
``build/synth-unit/MODULE``. The tool, its version and its script are
described in ``tools/README.rst``. The run needs ``FLOW_HOME`` to point at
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

Some registers carry the attribute ``keep`` in the RTL, because they are
copies that drive a share of a wide fan-out and synthesis would otherwise
join them: the streamed operand of ``cpr_mpa_array`` (one copy for every
eight lanes), the slot select and pass flag of ``cpr_acc_load`` and the
buffer select of ``cpr_acc`` (one copy for every eight lanes), the b operand
of each half of the lane product of ``cpr_ppa_lane``, the part sums of
the final add in ``cpr_ppa_fi32_mul``, and the curve select of each lane of
``cpr_lut_lane``, which all lanes would otherwise share.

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
                       check (section 7.2)
   ==================  ==========================================================

After the run, ``make synth`` prints the three area shares of section 3.2
from the share section of ``units.rpt``. It fails if that section or one of
its three lines is missing or cannot be read.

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
that synthesis buffers high fan-out nets, which would otherwise be driven by
one small gate and move the failing paths between runs.

3 Area
======

3.1 Area per Unit
-----------------

The table below gives the area of each unit with everything below it, from
``make synth``. Places counts the instances of the unit in the design, and
the areas are the sum over all of them. The share is of the total
standard-cell area, which excludes the macros. The rows below ``u_mpa`` are
its parts: the multiply array with its adder trees (``u_array``), the
stationary operand registers with their shadow tile (``u_stat``), the
sequencer, the fetch engine, the stream buffers and the issue logic.
``u_mpa``, ``u_acc`` and ``u_ppa`` are part of ``u_core``.

.. table:: Area per unit (make synth)

   ===============================  ==============  ======  ===========  ============  ========
   Instance                         Module          Places  Cells (um2)  Macros (um2)  Share
   ===============================  ==============  ======  ===========  ============  ========
   u_cmd                            cpr_cmd         1           6,257.5         989.0    3.04 %
   u_csr                            cpr_csr         1           1,024.3           0.0    0.50 %
   u_dma                            cpr_dma         1           7,593.8           0.0    3.69 %
   u_gbuf                           cpr_gbuf        1           7,550.0     176,120.5    3.67 %
   g_core[*].u_core                 cpr_core        2         168,697.3      10,219.2   81.93 %
   g_core[*].u_core.u_mpa           cpr_mpa         2          89,459.6           0.0   43.45 %
   g_core[*].u_core.u_mpa.u_array   cpr_mpa_array   2          56,908.5           0.0   27.64 %
   g_core[*].u_core.u_mpa.u_stat    cpr_mpa_stat    2          16,520.2           0.0    8.02 %
   g_core[*].u_core.u_mpa.u_seq     cpr_mpa_seq     2             879.8           0.0    0.43 %
   g_core[*].u_core.u_mpa.u_fetch   cpr_mpa_fetch   2           6,832.3           0.0    3.32 %
   g_core[*].u_core.u_mpa.u_stream  cpr_mpa_stream  2           4,772.7           0.0    2.32 %
   g_core[*].u_core.u_mpa.u_issue   cpr_mpa_issue   2           1,226.1           0.0    0.60 %
   g_core[*].u_core.u_acc           cpr_acc         2          18,992.5       7,582.0    9.22 %
   g_core[*].u_core.u_ppa           cpr_ppa         2          59,530.2       2,637.2   28.91 %
   u_red                            cpr_red         1           2,758.8          82.4    1.34 %
   u_lut                            cpr_lut         1           7,098.5           0.0    3.45 %
   u_tmu                            cpr_tmu         1           4,494.2           0.0    2.18 %
   Top-level logic                  cpr_npu         1             435.3           0.0    0.21 %
   Total                                                      205,910.6     187,411.1  100.00 %
   ===============================  ==============  ======  ===========  ============  ========

The design has 1,466,821 cells, of which 266,208 are flip-flops, and 201
macros. On commit 71edf1a the floating-point formats had added 11,216.2 um2
(5.8 %) to the 194,646.1 um2 of commit a818a86. Section 3.4 gives where.

3.2 Area Shares
---------------

The specification requires the MAC arrays and accumulators to be at least
55 % of the standard-cell area, and the table engine with the reduction unit
to be at most 6 %. The units counted for the first share are
``cpr_mpa_array`` and ``cpr_mpa_stat`` (the multiply arrays with their adder
trees, and the stationary operand registers that feed them) and ``cpr_acc``.
The sequencer, the fetch engine, the stream buffers and the issue logic of
``cpr_mpa`` count against it, as every other unit does. A narrow figure
without ``cpr_mpa_stat`` is given beside it. The shares that ``make synth``
prints are given below.

.. table:: Area shares against the specification (make synth)

   ===========================================  ============  =======  ==============  ======
   Counted units                                Cells (um2)   Share    Specification   Result
   ===========================================  ============  =======  ==============  ======
   cpr_mpa_array, cpr_mpa_stat and cpr_acc      92,421.2      44.88 %  at least 55 %   missed
   cpr_mpa_array and cpr_acc (narrow)           75,901.0      36.86 %  at least 55 %   missed
   cpr_lut and cpr_red                          9,857.4       4.79 %   at most 6 %     met
   ===========================================  ============  =======  ==============  ======

For the 55 % share at the present area of the counted units, the rest of
the design would have to come to 75,617 um2, against 113,489 um2 now. The
post-processing arrays of the two cores (59,530.2 um2) are the largest part
of the rest.

3.3 Composition of the Larger Units
-----------------------------------

Each core's post-processing array has 16 lanes. A lane holds a 24 x 24
rescale multiplier, a 24 x 9 multiplier that rotary and combine share, two
FI32 adders, three rounding units and 21 pipeline stages. The input stage
picks the rescale operand in the cycle before the multipliers take it, from
its own copy of the tile's rescale slice, so that no lane carries the
operand through the stages ahead of the multiplier. The write queue holds 64
words in twelve 32 x 46 register-file macros, and the combine and rotary
operands wait in four more.

Each core's accumulator holds two tile buffers of 32 rows of 32 FI32 values
in 46 register-file macros, 32 lanes of six stages and the partial-sum
loader. Its drain has a skid register of one beat (16 FI32 values with
their row, beat and buffer), so that the read of the next beat is formed
from the accumulator's own registers (section 4.2). The skid takes
291 um2 of each accumulator (make synth-unit-cpr_acc).

The table engine has one group of eight lanes, shared in turns by the two
cores. Each lane has the exp product of x and log2 e, a 49-bit shifter, the
entry and knot multiplexers, the slope product as two products of the slope
by seven bits of t each, the residual as two
8 x 12 products in one sum, the 24 x 16 output product and an FI32 rounding
unit, with nine stages of flops. The reduction unit serves both cores at one
gbuf word a cycle, with its 32 row contexts in one 32 x 46 register-file
macro.

3.4 Floating-Point Formats
--------------------------

The MXFP8 and MXFP4 elements add converters to five units. An MXFP8 block
enters the array and the REDUCE sums through two stages, the search for the
largest binade of the word (``cpr_fp8_top``) and the rounding of each element
onto the grid of that binade (``cpr_fp8_round``), with a register between
them. Each core's operand fetch has one pair on each of its two read ports,
shared by the stationary and streamed operands, and the reduction unit has
one pair. An MXFP4 element is widened by a table beside the MXINT4 sign
extension. The table below gives the converters alone and the growth of the
units that hold them, against commit a818a86.

.. table:: Floating-point converters and unit growth

   ==============================  ==============================  ===========
   Module or unit                  Content                         Area (um2)
   ==============================  ==============================  ===========
   ``cpr_fp8_top``                 Largest binade of 32 elements         101.0
   ``cpr_fp8_round``               32 elements onto the grid             281.5
   Converter pairs, all            Four in the cores, one in the       1,912.5
                                   reduction unit
   ``cpr_mpa_fetch``, each         Converters, response register,     +1,098.7
                                   return buffer adjustments
   ``cpr_ppa_in``, each            MXFP8 input conversion               +280.2
   ``cpr_ppa_requant``, each       MXFP8 requantizer, key stage         +637.1
   ``cpr_red_word``                Converter pair, MXFP8 maximum        +336.1
   ``cpr_tmu_rmw``                 MXFP8 V append                       +590.4
   ==============================  ==============================  ===========

The converter rows come from ``make synth-unit-cpr_fp8_top`` and ``make
synth-unit-cpr_fp8_round``, and the unit rows from the module areas in
``cells.rpt`` of ``make synth`` on both commits. The rest of the growth is
spread over the stationary tile and streamed rows (the adjustment of each
row), the PPA lanes (the MXFP8 combine element), the multiply arrays (the
9-bit operand exponents) and the decoder.

4 Timing
========

4.1 Worst Slack
---------------

Two figures are reported, because the synthesis times the netlist in two
ways. The layout estimate counts the buffers and sizing that layout repair
will add. The path report times the netlist as written, with ideal clocks
and wires by fan-out before any repair, so it is the more pessimistic of the
two. Neither is a sign-off figure. The figures of ``make synth`` are given
below.

.. table:: Setup timing at the slow corner (make synth)

   ==================================  ==============  =========
   Figure                              Value           Result
   ==================================  ==============  =========
   Worst slack, layout estimate        +168 ps         met
   Worst port path, layout estimate    -54.2 ps        see below
   Worst slack, path report            -58.8 ps        missed
   Total negative slack, path report   -199.2 ps
   Failing endpoints, path report      8
   ==================================  ==============  =========

The first row is the slack that the run's summary gives for the layout
estimate, from a timing of the whole design with the estimate's wires. Its
latest path runs from the fetch pointers of the command unit to its burst
sizes (``ptr_r`` to ``ring_burst_r`` of ``cpr_cmd_fetch``). The second row is
the latest path in the estimate's report, where each module is built alone
against port budgets: the gbuf's read data registers (``rsp_data_r``) reach
the PPA read port of a core (``i_ppa_rd_rsp``) about 54 ps after the time
that the core's estimate leaves them. The timing of the whole meets the
clock across that border.

The path report misses the clock at 8 endpoints: 3 registers of the APB
read data (``prdata_r`` of ``cpr_csr``) from the reset input, by up to
58.8 ps, 2 registers of the requantizer in the PPA of each core
(``part_r`` of ``cpr_ppa_requant``, from ``shift_base_r``), by up to
43.7 ps, and 3 burst size registers of the command fetcher
(``ring_burst_r``, from ``ptr_r``), by up to 5.2 ps. Each of these paths
spends several hundred picoseconds on nets of high fan-out that the netlist
as written drives from small cells, which layout repair sizes. The table
below gives the worst endpoint of each unit in ``endpoints.rpt``, with the
names relative to the unit. The two cores give the same figures.

.. table:: Worst endpoint per unit, path report (make synth)

   ===========================  =======================  =======================  ==========
   Unit                         Endpoint                 Start point              Slack (ps)
   ===========================  =======================  =======================  ==========
   ``cpr_csr``                  prdata_r                 i_rst_n                       -58.8
   ``cpr_ppa``                  u_requant/part_r         u_requant/shift_base_r        -43.7
   ``cpr_cmd``                  u_fetch/ring_burst_r     u_fetch/ptr_r                  -5.2
   ``cpr_lut``                  num_low6_r of a lane     value5_r of a lane            +46.7
   ``cpr_acc``                  norm_max_r of a lane     u_load/slot_pick_r            +87.0
   ``cpr_dma``                  u_rd/order_r             u_rd/skid_valid_r            +127.9
   ``cpr_tmu``                  u_rmw/e_d_old_r          u_rmw/m_old_thermo_r         +133.3
   ``cpr_mpa``, issue logic     u_issue/jobs_rows_r      u_comp_fifo/rd_ptr_r         +161.0
   ``cpr_red``                  u_word/part2_r           masked_r                     +182.0
   ``cpr_mpa``, stream buffers  u_stream/exp_cnt_r       u_comp_fifo/rd_ptr_r         +329.6
   ``cpr_mpa``, fetch engine    u_fetch/data_r           u_fetch/rsp_top_r            +393.6
   ``cpr_gbuf``                 pop_valid_r of a queue   rd_ptr_r of a queue          +510.6
   ===========================  =======================  =======================  ==========

The decoder's stage registers (``a_span_r`` of ``cpr_cmd_decode``) have
+154.7 ps, on paths from the command buffer's macros. The issue stage
matches a fetch error to its JOB by a JOB number, so no fetch-error compare
lies on the paths into the decoder's stage enables. In the V append of the
tensor unit, stage M registers only the new element's top offset from its
place (``m_top_offset_r``, 5 bits) and stage E adds the place, so the path
from the token register (``x_tok_r``) has +345.7 ps. The reduction unit
keeps its busy flag per core in a flop, so the select of a core's PPA gbuf
ports starts at a register. The failing units meet the clock in their
layouts (section 6.3), and the reduced top level with +174.1 ps of setup
slack at WC (section 6.2).

4.2 Register Boundaries
-----------------------

The decisions below are taken one register ahead of the logic that uses
them, because a path that formed them in the same cycle did not meet the
clock.

.. table:: Decisions taken a register ahead (make synth)

   ======================  ===================================================
   Unit                    Decision
   ======================  ===================================================
   ``cpr_acc``             The drain read is formed from the accumulator's own
                           registers, the next beat or the beat on the read
                           port again while the skid is full. The PPA's ready
                           sets only the skid's valid flag and the row and
                           buffer release, so no signal of the PPA reaches an
                           accumulator macro pin.
   ``cpr_acc_lane``        Both exponent differences of the add are formed
                           for the read exponent and for the floor, beside the
                           zero check of the running value.
   ``cpr_ppa_fetch``       The input, combine and rotary pointers are formed a
                           cycle late from flags of the job pop, the reads and
                           the group end. The step pick starts from row flags
                           (first row, first row of a rotary group, last row
                           of the job) formed a cycle ahead.
   ``cpr_cmd_buf``         The buffer macros are read whenever the buffer holds
                           a command, so the read enable follows the count and
                           not the decoder's ready.
   ``cpr_lut_lane``        The shift is decoded a stage ahead of the shifter,
                           the slope product is formed as two halves of t, and
                           four bits of the first sum are added a stage later.
   ``cpr_red_word``        A word maximum is a single element, so only its low
                           byte is normalized. The largest binade of an MXFP8
                           word is found ahead of the word register and the
                           elements are rounded behind it.
   ``cpr_mpa_fetch``       The largest binade of an MXFP8 row is found ahead
                           of the response register and the elements are
                           rounded behind it.
   ``cpr_mpa_fetch``       The valid bits and tags of the two head words of
                           the return buffer are looked up at the next read
                           pointer a cycle ahead and held in flops
                           (``head_valid_r``, ``head_tag_r``), so the pops and
                           the write enables of the stream buffer's row and
                           exponent FIFOs start from flops and not from the
                           read pointer's decode.
   ``cpr_ppa_requant``     The MXFP8 search key tests the significand against
                           1.8125 at every bit position beside the leading-one
                           search, instead of after a normalizing shift.
   ``cpr_ppa_fi32_add``    In the combine adder of a PPA lane, the alignment
                           gap is registered decoded, as a multiple of eight
                           and a remainder, one hot each.
   ======================  ===================================================

4.3 Run-to-Run Spread
---------------------

Paths near the limit move by up to a few hundred picoseconds between runs on
unrelated RTL changes, because the structure that synthesis picks for a sum
or a high fan-out net changes. The path report therefore shows no margin
below that spread, and a group that passes in one run can fail in the next.
On commit 98184e6 the path report met the clock with 3.5 ps to spare and no
failing endpoint. One gate added to the command unit's issue stage moved the
worst path to the reduction unit's owner select into the PPA's fetch
(-73.1 ps at 53 endpoints), and the busy flags in flops that took that path
off gave the figures of section 4.1, on paths that neither change touched.

4.4 Macro Inputs
----------------

Every memory macro pin is driven from registers of its own unit through
logic of that unit, except for the pins below, which a register of another
unit reaches in the same cycle through the logic named. Each is kept
because registering it would add a cycle to a handshake or a read loop. The
slack is the worst of the pin group in ``build/synth/endpoints.rpt`` of
``make synth``, which bounds the path from the other unit. The gbuf banks
take every pin from their own registers (worst slack 1,294.0 ps, on the
write data).

.. table:: Macro pins reached from another unit (make synth)

   ========================  ===========  ===================================  ==========
   Macros                    Pins         Reached from                         Slack (ps)
   ========================  ===========  ===================================  ==========
   ``cpr_acc`` buffers       read         the MPA's row (``i_row``), through          553.9
                             address,     the select of the read-modify-write
                             enable       row, and the chip's reset
   ``cpr_acc`` buffers       write        the MPA's free-row count and row,           521.4
                             enable       through the loader's pass decision
   ``cpr_ppa`` write queue   read         the gbuf write port's ready and the        1,156.9
                             enable       reduction unit's busy flag
   ``cpr_ppa`` write queue   write data   the table engine's result                     619.0
   ``cpr_ppa`` operands      enables      the chip's reset                           1,610.6
   ``cpr_cmd`` buffer        read         the DMA's error report, the host           352.4
                             address      abort and the sync counter write,
                                          through the abort decision
   ``cpr_cmd`` buffer        write        the DMA's fetch response, wired             435.5
                             enable,      through
                             data
   ``cpr_red`` contexts      read         the abort and the gbuf write port's         813.5
                             address,     ready, through the take select
                             enables
   ========================  ===========  ===================================  ==========

5 Checks
========

The netlist of ``make synth`` holds no latch, and the run found no
combinational loop, no net with several drivers, no undriven net and no open
input. The synthesis checked each of its steps from the RTL as read to the
netlist (this is no equivalence proof). 1,935 register bits were found
constant and removed. 9,882 nets are over the slew limit and 69 over the
capacitance limit of the pins they drive, the worst inside the RAM wrapper
of an accumulator buffer (``u_acc/g_buf[*].u_ram``), where one net drives
the macros of a buffer. Layout repair buffers them.

6 Place and Route
=================

6.1 Running Place and Route
---------------------------

``make pnr`` lays out the reduced top level (``rtl/cpr_npu_reduced.f``)
whole. The full design is far above the size that the flow takes whole, so
its units are laid out alone: ``make pnr-UNIT`` runs one unit by its module
name, and ``make pnr-units`` runs the ten units of section 6.3 one after the
other. Each run takes these steps:

#. The reduced top level takes the hierarchy of module netlists that
   ``make equivalence-reduced`` proved equal to its RTL (section 7.2). The
   hierarchy is checked against its proofs and copied into
   ``build/pnr/reduced/synth``. It is proved again only when the RTL, its
   file list, the module table or the constraints change. A unit is
   synthesized alone at the slow corner and flattened, with the memory
   macros as black boxes, from ``rtl/cpr_npu.f`` into
   ``build/pnr/UNIT/synth`` on every call.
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
which puts the same clock and maximum port delays on every port of the
unit, and a minimum input delay of 32 ps (below). Neither file holds a
timing exception.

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
   SETUP_SLACK_MARGIN  80 ps       reduced top level, to cover the setup
                                   slack that detailed routing takes back
   SETUP_SLACK_MARGIN  30 ps       cpr_cmd, for the same reason
   HOLD_SLACK_MARGIN   10 ps       cpr_ppa only, to cover the hold slack
                                   that detailed routing takes back at BC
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

Every port is laid out with the chip's port budget as its maximum delay.
Every input of a unit is driven from a register of a neighbouring unit, so
a unit takes as its minimum input delay the clock-to-output time of the
smallest flip-flop at the fast corner, 32 ps (``DFFHQNx1_ASAP7_75t_R``, CLK
to QN, in ``asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib``, at its smallest clock
slew and load). The inputs that come from the chip's pins (APB, AXI, sync,
quiesce and reset) reach ``cpr_csr``, ``cpr_dma`` and ``cpr_cmd`` without a
register, so their hold is checked at zero only in the layout of the
reduced top level, which takes ``syn/cpr_npu.sdc``. The minimum output delay
is zero. A path that crosses two units is checked against the budget at
each end only.

6.2 Reduced Top Level
---------------------

The table below gives the layout of the reduced top level by ``make pnr``,
which starts from the proved module hierarchy (section 7.2). The cell and
macro areas are those of the LEF outlines of the placed
instances, without fill, tap and end cells.

.. table:: Reduced top level in layout (make pnr)

   ============================  =================
   Figure                        Value
   ============================  =================
   Die                           391.1 x 391.1 um
   Logic cells                   393,032
   Macros                        21
   Cell area                     53,627 um2
   Macro area                    23,672 um2
   Utilization of the core       51.7 %
   Hold buffers inserted         7,754
   Signal nets                   418,225
   Unrouted nets                 0
   Router DRC violations         0
   WC setup, worst / total       +174.1 / 0.0 ps
   WC hold, worst / total        +44.5 / 0.0 ps
   BC setup, worst / total       +586.7 / 0.0 ps
   BC hold, worst / total        +15.0 / 0.0 ps
   Wall time                     5 min 39 s
   Result                        pass
   ============================  =================

The run has every net routed, no router DRC violation and no negative setup
or hold slack at either corner, so the reduced top level passes the
sign-off checks of ``make pnr``. It ran at three threads. The worst setup
path at WC runs from ``i_apb_pwdata``, through the hold buffers that repair
placed on the input for its minimum input delay of zero, into the sync
write data register of the register block (``sync_wr_data_r``). The hold
buffers are those of the repairs after the clock tree and after global
routing.

6.3 Units
---------

The table below gives the layout of each full-size unit by ``make
pnr-UNIT``. Cells are the logic cells of the routed unit, clock and repair
buffers included, and hold buffers are those that hold repair added.

.. table:: Layout per unit (make pnr-UNIT)

   ========  ===============  =======  ======  ===========  ============  ========  ===  ===========  ======
   Unit      Target           Cells    Macros  Die (um)     Hold buffers  Unrouted  DRC  Wall time    Result
   ========  ===============  =======  ======  ===========  ============  ========  ===  ===========  ======
   cpr_csr   pnr-cpr_csr        7,830       0  48.5x48.5             396         0    0  35 s         pass
   cpr_red   pnr-cpr_red       25,801       1  80.6x80.6           2,315         0    0  51 s         pass
   cpr_tmu   pnr-cpr_tmu       38,591       0  99.6x99.6           2,815         0    0  2 min 58 s   pass
   cpr_dma   pnr-cpr_dma       63,669       0  129.6x129.6         6,737         0    0  1 min 34 s   pass
   cpr_cmd   pnr-cpr_cmd       70,078      12  139.6x139.6         8,166         0    0  1 min 21 s   pass
   cpr_acc   pnr-cpr_acc       95,111      46  174.0x174.0        19,357         0    0  2 min 47 s   pass
   cpr_lut   pnr-cpr_lut       59,003       0  123.2x123.2         3,697         0    0  2 min 11 s   pass
   cpr_ppa   pnr-cpr_ppa      284,723      16  254.8x254.8        56,235         0    0  12 min 1 s   pass
   cpr_gbuf  pnr-cpr_gbuf           -      64  -                       -         -  122  -            fail
   cpr_mpa   pnr-cpr_mpa      337,243       0  302.6x302.6        12,761         0    0  10 min 1 s   pass
   ========  ===============  =======  ======  ===========  ============  ========  ===  ===========  ======

The worst setup and hold slack of each unit that finished, after extraction
of the routed wires, is given in ps in the table below.

.. table:: Worst slack per corner in ps (make pnr-UNIT)

   ========  ========  =======  ========  =======
   Unit      WC setup  WC hold  BC setup  BC hold
   ========  ========  =======  ========  =======
   cpr_csr      782.3     31.9    1194.5     18.0
   cpr_red      539.3     47.3     757.9     18.8
   cpr_tmu      484.5     49.4     743.0     18.7
   cpr_dma      396.5     50.5     649.2     18.2
   cpr_cmd       75.7     21.6     531.6     21.6
   cpr_acc       74.0     32.4     881.9      9.7
   cpr_lut      496.5     45.8     736.0     18.5
   cpr_ppa       90.1     29.3     535.6      9.9
   cpr_gbuf         -        -         -        -
   cpr_mpa       56.0     46.2     536.4     19.1
   ========  ========  =======  ========  =======

Nine units have every net routed, no router DRC violation and no negative
slack at either corner. The layouts of cpr_cmd and cpr_red were made on
commit 87ad78f, those of cpr_tmu and cpr_mpa on commit 98184e6, and that of
cpr_csr on commit 337b998, whose RTL of each of those units is that of
87ad78f. The other units were laid out on the last commit that changed
their RTL: cpr_ppa on commit 71edf1a, cpr_acc on commit e033cd3, whose RTL
of the unit is that of 71edf1a, cpr_lut on commit 781b35a, and cpr_dma on
commit a818a86. Every layout is a new run of its
make target from the synthesized netlist, with no ECO or metal change, so
the tree holds no ECO script.

The tightest unit is cpr_mpa, with 56.0 ps of setup slack at WC on a path
from the issue input (``i_issue``) into a diagonal base register of the
sequencer (``diag_base_r`` of ``cpr_mpa_seq``). cpr_cmd is laid out with a
setup repair margin of 30 ps (``SETUP_MARGIN_cpr_cmd`` in
``syn/pnr/config.mk``) and meets the clock with 75.7 ps at WC. cpr_ppa is laid out with a hold repair
margin of 10 ps (``HOLD_MARGIN_cpr_ppa`` in ``syn/pnr/config.mk``).

cpr_gbuf, whose RTL is that of release 1.0, does not route with the minimum
input delay of 32 ps. The router leaves 122 violations, most of them over
the bank macros, and extraction finds 92 nets touching another net's metal.
With halos of 4 um round the macros, global routing runs 432 gcell edges
short of tracks. Its last layout that passed (every net routed, no DRC
violation, +28.5 ps of setup slack at WC) had the minimum input delay of
zero and was made on commit 9da95a1.

The units ran one to three at a time at two or three threads each, beside
the other runs, which sets their wall times. cpr_cmd, cpr_tmu and cpr_mpa
ran one at a time at three threads.

7 Gate-Level Simulation and Equivalence
=======================================

The netlists of the reduced build, synthesized and routed, are simulated
from unknown register values, and synthesized netlists are proved equal to
their RTL. Neither step times the netlist.

7.1 Gate-Level Simulation
-------------------------

``make gls`` runs the netlist of ``make synth-reduced``
(``build/synth-reduced/cpr_npu.v``) in the second simulator under the
top-level testbench ``dv/tb/tb_top.sv``. The file list ``dv/gls/gls.f`` takes
the place of the RTL. The standard cells are simulated with the functional
models of the ASAP7 RVT cells in the OpenROAD-flow-scripts platform, with
their specify blocks off, so every gate has zero delay. The two memory macros
use the project's models in ``dv/macro``. The simulation is four-state, and
every flip-flop and memory word starts unknown. ``make gls-routed`` runs the
same cases with the same checks on the routed netlist of ``make pnr``
(``build/pnr/reduced/results/asap7/cpr_npu/base/6_final.v``, without fill
and tap cells).

The checker ``dv/gls/gls_ctrl_check.sv`` is bound into the testbench. On
every clock edge with ``i_rst_n`` high, from the first release to the end of
the case, it fails the run if one of the control outputs below is unknown.

.. table:: Control outputs checked out of reset (make gls, make gls-routed)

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
and the checker reports every cycle out of reset as known. Both targets run
every case of the reduced list (``RED_CASES``). The outputs that the
specification holds low in reset are gated by ``i_rst_n`` and are known
during reset by construction, so the check that counts is the one after the
release, when they come from the flip-flops. The results are given below.

.. table:: Reduced netlists from unknown values (make gls, make gls-routed)

   ===========================  ======  =========  ============
   Case                         Cycles  Synthesis  Routed
   ===========================  ======  =========  ============
   reduced_mm                      732  pass       pass
   reduced_mm_in0stat              696  pass       pass
   reduced_reduce                1,218  pass       pass
   reduced_fn                    2,586  pass       pass
   pp_reduced                    3,210  pass       pass
   init_reduced                  1,926  pass       pass
   ferr_reduced_twice_ahead      2,004  pass       pass
   ferr_reduced_reenable_abort   1,344  pass       pass
   tmu_reduced_heads             2,016  pass       pass
   tmu_reduced_concat              552  pass       pass
   tmu_reduced_copy_all_codes      432  pass       pass
   tmu_reduced_zero_fill           462  pass       pass
   tmu_reduced_k_append            408  pass       pass
   tmu_reduced_v_append            528  pass       pass
   tmu_reduced_decode              816  pass       pass
   tmu_reduced_rand              1,374  pass       pass
   fp_reduced_pairs              7,650  pass       pass
   fp_reduced_misc               2,724  pass       pass
   ring_reduced_disable_ahead    2,706  pass       pass
   ring_reduced_refetch_skip     2,691  pass       pass
   ring_reduced_move_drop_load   2,863  pass       pass
   ring_reduced_move_two_loads   1,666  pass       pass
   ring_reduced_move_base_load   1,666  pass       pass
   ring_reduced_move_byte_load   1,666  pass       pass
   ring_reduced_move_base_only   1,873  pass       pass
   ring_reduced_move_size_only   1,873  pass       pass
   ===========================  ======  =========  ============

The synthesized netlist has 345,460 cells, of which 72,123 are flip-flops,
and 21 macros (make synth-reduced), and the routed netlist 393,032 logic
cells (section 6.2). All 26 cases passed on both netlists, and every control
output was known on every cycle out of reset in all 52 runs.
``o_apb_pslverr`` and ``o_idle_ack`` were unknown before the first clock
edge in every run, which shows that the netlists started from unknown
values. The runs were made on commit 87ad78f, with the netlists of its own
``make synth-reduced`` and ``make pnr``. ``make gls`` took 114 s, of which
40 s were the synthesis of the reduced build, and ``make gls-routed`` took
71 s.

7.2 Equivalence
---------------

``make equivalence`` proves the units ``cpr_fifo``, ``cpr_csr``, ``cpr_red``
and ``cpr_lut`` module by module, and ``make equivalence-reduced`` does the
same for the reduced top level from ``rtl/cpr_npu_reduced.f``. The module
tree of each unit is data, kept in ``syn/equivalence.tbl``: one row for each
module with children, naming the children that its proof keeps as black
boxes. Each module is synthesized alone from the unit's file list, with the
settings of ``make synth`` and its listed children as black boxes, and
proved against its RTL with the same children boxed, compared at their
pins. Every child is then proved alone in the same way, with the parameters
that its parent gives it. A module that no row lists as a parent is proved
whole. A unit passes when every module of its tree is proved equal.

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
The result of each module is written to
``build/equivalence/UNIT/summary.rpt``.

A proof of a parent with boxed children holds for any behaviour of the
children, so together with the proofs of the children it covers the unit.
A child's claim starts from its own reset, so the composition assumes that
each child sees at least two cycles of reset whenever its parent does.

Once every module of a unit is equal, the module netlists are written as
one hierarchy, ``build/equivalence/UNIT/netlist/TOP.v``, each module renamed
to the box name under which its parent keeps it and nothing else changed.
The file ``parts`` beside it lists every part with the SHA-256 of the proved
netlist file. ``tools/equivalence_tree.py --check`` joins a copy of the
hierarchy again from the proved files and fails unless every part's proof
passed, every proved netlist still has its listed hash, every child box has
a part with the same ports and the copy has the hash of the joined
hierarchy. A proof whose log is older than its netlist, or a missing or
unreadable file, fails the check.

``make pnr`` lays out the hierarchy of the reduced top level, so the
routed netlist is tied to the RTL by one chain. ``make equivalence-routed``
checks it in two steps. ``equivalence-routed-layout`` proves the routed
netlist equal to the netlist that the layout read (``1_2_yosys.v``),
register by register from the first cycle. ``equivalence-routed-synth``
runs the check above on that netlist and on its copy in
``build/pnr/reduced/synth``, so it passes only if the layout read the
proved hierarchy. The results are given below.

.. table:: Equivalence runs (make equivalence, make equivalence-reduced, make equivalence-routed)

   ===================================  =======  ========  =========  ===============
   Proof                                Modules  Cells     Result     Proof time (s)
   ===================================  =======  ========  =========  ===============
   cpr_fifo                                   1       524  equal                    1
   cpr_csr                                    1     6,863  equal                    3
   cpr_red                                    9    22,375  equal                  359
   cpr_lut                                    4    13,161  equal                   17
   Reduced top level                         99   236,216  equal                  277
   Routed against synthesized (layout)        1   393,032  equal                    9
   Layout input against hierarchy            99   236,216  same hash                 -
   ===================================  =======  ========  =========  ===============

The last two rows are the two steps of ``make equivalence-routed``
(``equivalence-routed-layout`` and ``equivalence-routed-synth``). The cells
are the sum over the module netlists, each module counted once for each set
of parameters, and the times are the sums of the proof times in each
summary. ``make equivalence-reduced`` took 268 s of wall time with
synthesis, and its longest proof was that of ``cpr_ppa_tload`` (119 s of the
1,800 s budget). The rows of the reduced top level and of ``make
equivalence-routed`` were measured on commit 87ad78f. The four units of
``make equivalence`` were proved on commit 69ce197, whose RTL of
``cpr_fifo``, ``cpr_csr`` and ``cpr_lut`` is that of commit 87ad78f, and
``cpr_red``, which has since gained a busy flag per core in a flop, was
proved again on commit 87ad78f (``make equivalence-unit-red``, 364 s).

``cpr_ppa_requant`` and ``cpr_tmu_rmw`` hold register bits without a reset
that copy a neighbouring bit or are zero once loaded (the requantizer's
shift base, the V append's place and shift registers). Synthesis joins such
a bit to its neighbour or takes it for a constant, but before its first
load the RTL may hold it apart and shows that at its outputs, so the claim
from reset does not hold for such a netlist. The
synthesis of these two modules for their proofs therefore keeps every
register (tools/README.rst), which adds one flop to the requantizer and
five to the V append in the proved and laid-out hierarchy. ``make synth``
still joins them, since its netlist is not proved.
