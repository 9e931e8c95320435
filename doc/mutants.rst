.. ============================================================================
.. mutants.rst  Planted test bugs and the tests that catch them
.. ============================================================================

#################
Cupar-NPU Mutants
#################

The mutants of this document are deliberate test bugs. Each changes one line
of RTL on purpose to check that a test notices the change. Mutants are
applied to a copy of the source tree in the build folder, never to the source
itself, and the product has no switch, define or parameter that turns one
on. A mutant is killed when its test fails on the copy, through a checker, an
assertion or the testbench's cycle watchdog. A copy that does not build, or a
run that reaches the wall-clock limit, is not a kill.

1 Flow
======

1.1 Table
---------

The mutant table ``dv/mutants/mutants.tsv`` holds one row per mutant: the
unit, the file, the line number, the old and the new line exactly as written
(a tab is written ``\t`` and a backslash ``\\``), the class, the operator,
the make target that catches the mutant, a status and a note. Rows are added
by the draw script of section 2 and are committed before they run. A row
leaves the table only when its copy does not build or its line is gone from
the file. A row whose line moves keeps its text and gets the new number.

The statuses are listed in the table below.

============  ===============================================================
Status        Meaning
============  ===============================================================
pending       Drawn for a unit whose own tests have not yet passed
ci            Run by ``make mutants`` and must be killed
waived        May survive, for the reason in the note (at most two rows)
equivalent    Proven equivalent to the design by the proof the note names
============  ===============================================================

A unit's rows change from ``pending`` to ``ci`` in the commit in which the
unit's own tests first pass. A surviving row is not waived by default. It
gets a new or stronger test, or an equivalence proof.

1.2 Running the Table
---------------------

``make mutants`` runs ``dv/mutants/run_mutants.py`` on every row whose
status is ``ci``. The script copies ``Makefile``, ``rtl``, ``dv``,
``include``, ``syn``, ``tools`` and ``model`` into ``$(BUILD)/mutants/src``
and gives each row its own copy in ``$(BUILD)/mutants/<id>``. There it
replaces the row's line with the new text and runs ``make BUILD=build
<target>`` in the copy. The old text is looked for at the row's line first.
When the line holds other text, the line is taken where the old text occurs
exactly once in the file, so a row whose line has moved still runs. Every
target in use first runs once on an unmodified copy, and the run fails if one
of them fails there, because a kill means nothing against a test that already
fails.

Rows run in parallel, and a run starts only when it fits within the
following limits:

* at most three copies for every four cores (``MUTANT_JOBS``),
* the ``NPROC`` of the running copies within one and a half times the cores
  (``MUTANT_CORES``), because Verilator and the simulation use one core
  each,
* the peak memory of the running copies within 90 % of the memory available
  when the run starts.

Each copy's make gets ``NPROC=2``, or the ``NPROC`` given to ``make
mutants``. ``MUTANT_COSTS`` gives the time and peak memory of one copy of
the larger targets, and the runs start longest first, so the function stage,
the full-size core cases and the command unit start before the small units.
Results go to
``$(BUILD)/mutants/results.tsv`` and the logs to ``$(BUILD)/mutants/logs``.

The mean time of one copy of each larger target in ``make mutants`` of
the CI run on commit 794175d is listed in the table below, with up to six
copies at once on the machine of 8 cores and 23 GB. ``MUTANT_COSTS`` holds
estimates of time and peak memory rounded up: those of the command unit's
copy from a build of its testbench alone (41 s at ``NPROC=2``, largest
compiler process 1.6 GB), the others from the peaks measured by ``make
mutants`` on commit 4d2ab89 (function stage 2.93 GB, full-size core cases
3.87 GB with a compiler setting that the copies no longer take).

.. table:: Copies of the larger targets (make mutants)

   ==============================  ======  =========
   Target                          Copies  Mean time
   ==============================  ======  =========
   ``test-unit-func``              2       332 s
   ``test-unit-core-fmt_f8``       3       122 s
   ``test-unit-core-r8_in0s_8x8``  4       100 s
   ``test-unit-lut``               4       83 s
   ``test-unit-acc``               10      67 s
   ``test-unit-cmd``               13      55 s
   ==============================  ======  =========

The outcomes of a row are listed in the table below.

==========  =================================================================
Outcome     Meaning
==========  =================================================================
killed      The target failed on the copy
survived    The target passed on the copy
no-build    The copy did not build, and the row must leave the table
timeout     The run reached the wall-clock limit (900 s by default)
line-gone   The old text is neither at the row's line nor exactly once
            elsewhere in the file, and the row must leave the table
==========  =================================================================

The run prints a ``PASS`` line and exits with zero when every ``ci`` row is
killed and at most two rows are waived.

1.3 Equivalence Proofs
----------------------

``make mutants-equiv`` proves the rows whose status is ``equivalent``, or
those listed in ``EQUIV_IDS``, with ``dv/mutants/equiv/run_equiv.py``. Each
such row has a proof description ``dv/mutants/equiv/<id>.eqy`` (an
equivalence check by eqy of the source against a copy with the row applied)
or ``<id>.sby`` (a property proof by SymbiYosys), over the RTL files of its
unit testbench's file list. The copy is made in
``$(BUILD)/mutants/equiv/<id>`` as ``run_mutants.py`` makes it, so a row
whose line is gone fails. The run passes only when every proof reports
``PASS``. A failed, undecided or timed-out proof fails it. The proofs are not
part of ``make mutants`` because the DMA proof (M25) alone took about 15
minutes on commit 9da95a1.

A proof harness must be seen to fail before its proof is trusted. With
``EQUIV_CONTROL`` set to one or more ``ci`` rows of the same unit, the proofs
of the selected rows run on copies with each control row applied instead.
That run passes only when every proof reports ``FAIL``. Section 5 gives the
check made for each row.

2 Drawing Rows
==============

2.1 Method
----------

``dv/mutants/draw_mutants.py`` draws the rows. It reads the unit's RTL files
as committed (``--rev``, ``HEAD`` by default), lists their candidate lines,
and shuffles the whole list once with ``shuf``, whose random source is a
byte stream made from the seed, so that a draw can be repeated. Lines are
taken in that order until every unit has its share and half of the new rows
are control lines. A second seeded ``shuf`` picks one operator among those
that change the line's text. The script prints the new rows, or appends them
with ``--append``, and skips the lines whose numbers stand in the table.

A candidate line lies in a module body ahead of its assertion section and is
one of the following: an assignment, an ``if`` or ``case`` condition, a case
item, a ``return``, a port connection holding an operator, or the
continuation of a statement holding an operator. Declarations, ``for``
headers, generate conditions, comments and checker code are never drawn. The
number of candidate lines of a unit is its size when the rows are shared
out, by largest remainder.

A line is a control line when it is a condition or a case item, or when the
name it assigns or the port it drives (selects removed) names a handshake
(valid, ready, req, ack, grant), or, unless it names data (data, sum, prod,
result, value, word, addr, mem), a state, counter, pointer, enable, reset,
select, flag or similar control signal. Every other line is a datapath line.

2.2 Operators
-------------

Each operator changes the first place in the line's expression where it
applies, as the table below gives.

=================  ============================================================
Operator           Change
=================  ============================================================
invert-condition   ``if (c)`` becomes ``if (!(c))``
swap-and-or        ``&&`` and ``||`` are swapped
swap-eq-ne         ``==`` and ``!=`` are swapped
swap-lt-le         ``<`` and ``<=``, or ``>`` and ``>=``, are swapped
swap-add-sub       A binary ``+`` and ``-`` outside a select are swapped
off-by-one         A constant outside a select grows by one (or shrinks by
                   one where its width is full)
drop-term          The operand after the first ``&&`` or ``||`` is removed
drop-not           The first ``!`` or ``~`` is removed
bit-index          A constant select ``[n]`` becomes ``[n-1]``, or ``[1]`` for
                   ``[0]``
stuck-at           The right side of an assignment becomes ``'0``, or ``'1``
                   where it was zero
=================  ============================================================

2.3 Draws
---------

The table was built by the draws below, each made once a unit's own tests
had passed. The seed of each draw is in the note of its rows. The draw of
seed 1 cannot be repeated with the present script, and its rows stand as
drawn. The later draws repeat with ``--rev`` set to the commit named below.

The rows of each draw that stand in the table now are counted in the table
below.

=======  ==========  ====================================================  ====
Seed     Commit      Units and files                                       Rows
=======  ==========  ====================================================  ====
1        (none)      csr, gbuf, common (FIFO and RAM wrappers), core (MPA  9
                     and core wrapper)
2, 3     3867326     cmd (command processor), acc (accumulator and PPA)    11
4        01ec16a     dma                                                   8
5        (none)      acc (``cpr_acc_lane.sv`` alone)                       1
6        c4cb6e2     tmu, sb (``cpr_cmd_sb.sv``), sync                     19
                     (``cpr_cmd_sync.sv``), ppa (PPA stages), accinit
                     (accumulator with init and preload)
7        c32725d     red (reduction unit)                                  3
8        9adc31c     lut (table engine), func (PPA function stage)         6
9 to 11  (none)      red                                                   2
12       908ec5a     the lines of the floating-point formats: dec           14
                     (decoder), core (MPA and the MXFP8 converters), ppa
                     (the requantizer), red, tmu
=======  ==========  ====================================================  ====

Draws marked (none) were made on the work tree of the time, whose commit
was not recorded, so they cannot be repeated exactly. Draw 12 took only the
lines added or changed since commit 25379be, the last commit before the
floating-point formats (``--since``). Its rows were numbered from M69 on,
after the ids of rows that had left the table, and are otherwise as drawn.

The command of each draw has the form below, with one ``--unit`` argument per
unit: the unit's name, its default target and its files, a file followed by
``=TARGET`` where it has a target of its own.

.. code-block:: sh

   dv/mutants/draw_mutants.py --rev c4cb6e2 --seed 6 --count 4 --status ci --append \
     --unit tmu test-unit-tmu rtl/tmu/cpr_tmu*.sv

Draw 12 was made with the command below.

.. code-block:: sh

   dv/mutants/draw_mutants.py --rev 908ec5a --seed 12 --count 14 --since 25379be \
     --status ci --append \
     --unit dec test-unit-cmddec rtl/ctrl/cpr_cmd_decode.sv rtl/ctrl/cpr_cmd_decode_mm.sv \
       rtl/ctrl/cpr_cmd_decode_pkg.sv \
     --unit core test-unit-core-fmt_f8 rtl/core/cpr_mpa.sv rtl/core/cpr_mpa_array.sv \
       rtl/core/cpr_mpa_fetch.sv rtl/core/cpr_mpa_issue.sv rtl/core/cpr_mpa_lane.sv \
       rtl/core/cpr_mpa_seq.sv rtl/core/cpr_mpa_stat.sv rtl/core/cpr_mpa_stream.sv \
       rtl/common/cpr_fp8_top.sv rtl/common/cpr_fp8_round.sv \
     --unit ppa test-unit-ppacore rtl/core/cpr_ppa_in.sv rtl/core/cpr_ppa_walk.sv \
       rtl/core/cpr_ppa_pipe.sv rtl/core/cpr_ppa_lane.sv rtl/core/cpr_ppa.sv \
       rtl/core/cpr_ppa_requant.sv=test-unit-requant \
     --unit red test-unit-red rtl/red/cpr_red.sv rtl/red/cpr_red_word.sv rtl/red/cpr_red_ctx.sv \
     --unit tmu test-unit-tmu rtl/tmu/cpr_tmu_rmw.sv rtl/tmu/cpr_tmu_seq.sv rtl/tmu/cpr_tmu.sv

The table holds 73 rows, 67 of status ``ci``, four ``equivalent`` and two
``waived``. The ids missing from it belong to rows that left it: M05, M19,
M35, M61 and M67 because their lines are gone (M35 and M67 with the
floating-point formats), and M16, M20, M63 and M68 because their copies did
not build (a plain zero given to an enumerated type, or an input or
parameter left unused under a testbench built with every warning fatal).

M15 and M52 invert the same line of ``cpr_acc.sv``, so these two rows are
one mutant. M52 was drawn while the number in M15's row was out of date, and
the draw skips only the line numbers written in the table.

3 Targets
=========

The unit targets of the Makefile are used as they are. The core testbench
runs one case at a time through ``test-unit-core-<case>`` (for example
``test-unit-core-k1`` runs ``dv/tests/cases/core_k1``), defined in
``dv/mutants/mutants.mk``. It builds the core testbench with the C++
compiled at ``-O0``, only for the build that the case's ``tb.args`` names,
because the largest generated file of the full-size build takes over ten
minutes to compile at the default level and about one at ``-O0``. Each row
names the fastest target that was seen to kill it.

4 Results
=========

The outcomes below are those of ``make mutants`` in ``.ci/run`` on commit
794175d, which killed the 67 ``ci`` rows with the targets shown in 936 s,
with ``make formal`` running beside it. The table has the form that
``run_mutants.py --rst`` prints from a results file.

The two ``waived`` rows, M71 and M74, are not run, and the note of each row
gives the reason it may survive. The ``equivalent`` rows are not run by
``make mutants`` either. Their outcome is that of ``make mutants-equiv``
(section 5), on commit 794175d for M12 and on commit 9da95a1 for M25, M29
and M47, whose modules have not changed since.

.. table:: Mutant rows and outcomes (make mutants)

   ===  =======  ==========================  ========  ================  ==============================  ==========  =======
   Id   Unit     Line                        Class     Operator          Target                          Status      Outcome
   ===  =======  ==========================  ========  ================  ==============================  ==========  =======
   M01  csr      ``cpr_csr.sv:269``          datapath  stuck-at          ``test-unit-csr``               ci          killed
   M02  core     ``cpr_mpa_stream.sv:113``   control   drop-not          ``test-unit-core-r8_in0s_8x8``  ci          killed
   M03  core     ``cpr_mpa_fetch.sv:145``    control   stuck-at          ``test-unit-core-r8_in0s_8x8``  ci          killed
   M04  core     ``cpr_mpa_stat.sv:106``     control   invert-condition  ``test-unit-core-r8_in0s_8x8``  ci          killed
   M06  csr      ``cpr_csr.sv:219``          datapath  stuck-at          ``test-unit-csr``               ci          killed
   M07  core     ``cpr_mpa.sv:190``          datapath  bit-index         ``test-unit-core-rate_k2_i8``   ci          killed
   M08  gbuf     ``cpr_gbuf.sv:254``         control   invert-condition  ``test-unit-gbuf``              ci          killed
   M09  core     ``cpr_mpa_fetch.sv:392``    datapath  stuck-at          ``test-unit-core-r8_in0s_8x8``  ci          killed
   M10  common   ``cpr_ram_sp.sv:105``       datapath  stuck-at          ``test-unit-ram``               ci          killed
   M11  acc      ``cpr_ppa.sv:535``          datapath  stuck-at          ``test-unit-acc``               ci          killed
   M12  cmd      ``cpr_cmd_issue.sv:394``    datapath  off-by-one        ``test-unit-cmd``               equivalent  proven 
   M13  cmd      ``cpr_cmd_issue.sv:110``    datapath  stuck-at          ``test-unit-cmd``               ci          killed
   M14  cmd      ``cpr_cmd_decode.sv:73``    control   invert-condition  ``test-unit-cmddec``            ci          killed
   M15  acc      ``cpr_acc.sv:292``          control   invert-condition  ``test-unit-acc``               ci          killed
   M17  cmd      ``cpr_cmd_issue.sv:465``    control   invert-condition  ``test-unit-cmd``               ci          killed
   M18  cmd      ``cpr_cmd_decode.sv:256``   datapath  swap-eq-ne        ``test-unit-cmddec``            ci          killed
   M21  cmd      ``cpr_cmd_buf.sv:69``       control   stuck-at          ``test-unit-cmd``               ci          killed
   M22  cmd      ``cpr_cmd_fetch.sv:403``    control   stuck-at          ``test-unit-cmd``               ci          killed
   M23  cmd      ``cpr_cmd_queues.sv:65``    control   stuck-at          ``test-unit-cmd``               ci          killed
   M24  acc      ``cpr_acc_lane.sv:99``      datapath  stuck-at          ``test-unit-acc``               ci          killed
   M25  dma      ``cpr_dma_track.sv:81``     datapath  stuck-at          ``test-unit-dma``               equivalent  proven 
   M26  dma      ``cpr_dma_split.sv:86``     datapath  swap-add-sub      ``test-unit-dma``               ci          killed
   M27  dma      ``cpr_dma_rd.sv:476``       datapath  stuck-at          ``test-unit-dma``               ci          killed
   M28  dma      ``cpr_dma_rd.sv:460``       datapath  stuck-at          ``test-unit-dma``               ci          killed
   M29  dma      ``cpr_dma_rows.sv:95``      control   stuck-at          ``test-unit-dma``               equivalent  proven 
   M30  dma      ``cpr_dma.sv:441``          control   drop-not          ``test-unit-dma``               ci          killed
   M31  dma      ``cpr_dma_st.sv:83``        control   drop-term         ``test-unit-dma``               ci          killed
   M32  dma      ``cpr_dma.sv:400``          control   stuck-at          ``test-unit-dma``               ci          killed
   M33  acc      ``cpr_acc_lane.sv:162``     datapath  stuck-at          ``test-unit-acc``               ci          killed
   M34  tmu      ``cpr_tmu_rmw.sv:540``      control   stuck-at          ``test-unit-tmu``               ci          killed
   M36  tmu      ``cpr_tmu_rmw.sv:652``      control   stuck-at          ``test-unit-tmu``               ci          killed
   M37  tmu      ``cpr_tmu_rmw.sv:583``      datapath  stuck-at          ``test-unit-tmu``               ci          killed
   M38  sb       ``cpr_cmd_sb.sv:68``        datapath  drop-not          ``test-unit-cmd``               ci          killed
   M39  sb       ``cpr_cmd_sb.sv:101``       datapath  stuck-at          ``test-unit-cmd``               ci          killed
   M40  sb       ``cpr_cmd_sb.sv:112``       control   invert-condition  ``test-unit-cmd``               ci          killed
   M41  sb       ``cpr_cmd_sb.sv:85``        control   stuck-at          ``test-unit-cmd``               ci          killed
   M42  sync     ``cpr_cmd_sync.sv:123``     control   swap-eq-ne        ``test-unit-cmd``               ci          killed
   M43  sync     ``cpr_cmd_sync.sv:91``      control   drop-term         ``test-unit-cmd``               ci          killed
   M44  sync     ``cpr_cmd_sync.sv:119``     datapath  stuck-at          ``test-unit-cmd``               ci          killed
   M45  sync     ``cpr_cmd_sync.sv:104``     datapath  stuck-at          ``test-unit-cmd``               ci          killed
   M46  ppa      ``cpr_ppa_in.sv:187``       control   off-by-one        ``test-unit-acc``               ci          killed
   M47  ppa      ``cpr_ppa_wrq.sv:113``      datapath  drop-term         ``test-unit-acc``               equivalent  proven 
   M48  ppa      ``cpr_ppa_in.sv:190``       control   stuck-at          ``test-unit-core-abort_m1``     ci          killed
   M49  ppa      ``cpr_ppa_requant.sv:543``  datapath  stuck-at          ``test-unit-acc``               ci          killed
   M50  accinit  ``cpr_acc_lane.sv:291``     datapath  swap-add-sub      ``test-unit-acc``               ci          killed
   M51  accinit  ``cpr_acc.sv:359``          control   bit-index         ``test-unit-acc``               ci          killed
   M52  accinit  ``cpr_acc.sv:292``          control   invert-condition  ``test-unit-acc``               ci          killed
   M53  accinit  ``cpr_acc.sv:142``          datapath  stuck-at          ``test-unit-acc``               ci          killed
   M54  red      ``cpr_red.sv:385``          control   invert-condition  ``test-unit-red``               ci          killed
   M55  red      ``cpr_red_word.sv:127``     datapath  stuck-at          ``test-unit-red``               ci          killed
   M56  red      ``cpr_red_word.sv:332``     datapath  off-by-one        ``test-unit-red``               ci          killed
   M57  lut      ``cpr_lut_round.sv:84``     datapath  swap-add-sub      ``test-unit-lut``               ci          killed
   M58  lut      ``cpr_lut_lane.sv:443``     datapath  stuck-at          ``test-unit-lut``               ci          killed
   M59  lut      ``cpr_lut_lane.sv:338``     control   bit-index         ``test-unit-lut``               ci          killed
   M60  lut      ``cpr_lut_lane.sv:386``     control   bit-index         ``test-unit-lut``               ci          killed
   M62  func     ``cpr_ppa_tload.sv:88``     datapath  stuck-at          ``test-unit-func``              ci          killed
   M64  func     ``cpr_ppa_tload.sv:72``     control   off-by-one        ``test-unit-func``              ci          killed
   M65  red      ``cpr_red_word.sv:399``     datapath  stuck-at          ``test-unit-red``               ci          killed
   M66  red      ``cpr_red_ctx.sv:139``      datapath  stuck-at          ``test-unit-red``               ci          killed
   M69  tmu      ``cpr_tmu_rmw.sv:417``      datapath  swap-add-sub      ``test-unit-tmu``               ci          killed
   M70  ppa      ``cpr_ppa_requant.sv:205``  datapath  off-by-one        ``test-unit-requant``           ci          killed
   M71  ppa      ``cpr_ppa_requant.sv:663``  control   swap-and-or       ``test-unit-requant``           waived      not run
   M72  ppa      ``cpr_ppa_requant.sv:608``  datapath  stuck-at          ``test-unit-requant``           ci          killed
   M73  ppa      ``cpr_ppa_requant.sv:404``  datapath  stuck-at          ``test-unit-requant``           ci          killed
   M74  core     ``cpr_mpa_stat.sv:144``     control   swap-lt-le        ``test-unit-core-fmt_f8``       waived      not run
   M75  red      ``cpr_red_word.sv:79``      datapath  swap-eq-ne        ``test-unit-red``               ci          killed
   M76  tmu      ``cpr_tmu_rmw.sv:269``      datapath  swap-add-sub      ``test-unit-tmu``               ci          killed
   M77  core     ``cpr_mpa_fetch.sv:334``    datapath  stuck-at          ``test-unit-core-fmt_f8``       ci          killed
   M78  core     ``cpr_mpa_fetch.sv:207``    control   off-by-one        ``test-unit-core-fmt_f8``       ci          killed
   M79  core     ``cpr_mpa_stream.sv:72``    control   bit-index         ``test-unit-core-fmt_f8``       ci          killed
   M80  tmu      ``cpr_tmu_rmw.sv:601``      control   invert-condition  ``test-unit-tmu``               ci          killed
   M81  tmu      ``cpr_tmu_rmw.sv:217``      control   swap-lt-le        ``test-unit-tmu``               ci          killed
   M82  tmu      ``cpr_tmu_rmw.sv:169``      control   invert-condition  ``test-unit-tmu``               ci          killed
   ===  =======  ==========================  ========  ================  ==============================  ==========  =======

5 Rows Proven Equivalent
========================

The four rows below change no port of their unit. The harness of M12 fails
on the killed rows M13 and M17 (``make mutants-equiv EQUIV_IDS=M12
EQUIV_CONTROL=M13,M17``). The harness of M29 was run by hand on a copy whose
burst generator reports a command issued on any row, and that of M47 with the
read enables matched, and both proofs failed as they must. M25's harness has
not been run against any fault, so its proof is unchecked.

M12 (``cpr_cmd_issue.sv:394``, reset value of ``job_ending_r`` set to one).
``job_ending_r`` is read only in ``job_end`` together with
``job_active_r``, which reset clears and which is set only at the start of a
job, in the cycle that also writes ``job_ending_r``. ``M12.sby`` joins the
two designs in a miter whose outputs are the ports of ``cpr_cmd_issue``,
every flop but ``job_ending_r``, and ``job_ending_r`` AND ``job_active_r``
(bound in by ``m12_probe.sv``), with every flop starting at zero and every
input, reset included, free. It proves them equal by k-induction at depth 2
with bitwuzla. The control rows M13 and M17 each fail the base case.

M25 (``cpr_dma_track.sv:81``, default of ``cmp_slot`` set to all ones)
changes the slot whose tag is registered into ``o_complete.tag`` in a cycle
in which no slot completes. The tag of such a cycle carries no meaning, so
``M25.eqy`` compares the DMA through the wrapper ``dma_ports.sv``, which
passes every port through and drives ``o_complete.tag`` as the tag AND its
valid. ``cmp_slot``, ``cmp_any`` and the completion register are left
unmatched, so that the masked tag is proven against the registered valid by
induction.

M29 (``cpr_dma_rows.sv:95``, ``o_active`` of the row walker held low)
changes only ``o_busy`` of the DMA, where ``o_active`` is ORed with
``live`` (a command slot is held). ``M29.sby`` proves by k-induction of depth
3, with every DMA input free after one reset cycle (``dma_rows_live.sv``),
that the walker is active only with a live slot. The lemmas that make the
step inductive are that the walker's own slot is live and not yet fully
issued, that every row in the geometry stage, the row queue and the burst
generator belongs to such a slot, and that no row follows a last row of its
own slot.

M47 (``cpr_ppa_wrq.sv:113``, the read enable of every bank of the PPA write
queue raised on each read) loads the read register of banks that are not
read. The output buffer takes only the data of the bank read in the cycle
before, whose enable and address are the same in both designs. ``M47.eqy``
checks the write queue at its default parameters (depth 32, two banks of
register-file macros), with the read enables and the read data of the banks
left unmatched, so that the output buffer is proven by induction over them.
The queue at the full build's depth of 64 words and the reduced build's
queue of flops are not checked.

6 Rate Mutant
=============

M07 (``cpr_mpa.sv:190``, ``is_stat[1]`` read as ``is_stat[0]``) changes
only timing. A stationary word that follows a streamed word in the return
buffer waits one cycle, and data is unchanged. It is caught by the rate of
an MXINT8 x MXINT8 command at K = 2 (case ``core_rate_k2_i8``), checked
against the bound of the fetch schedule below.

A K step of a core multiplies one stationary tile by one streamed tile and
gives one MAC row for each streamed row. The core reads the step as two runs
of words through its two read ports, which return one word each a cycle:
first every word of the stationary tile, then every word of the streamed
tile. The ports serve one run at a time, so a run of w words takes
ceil(w / 2) cycles. The array issues at most one row a cycle. With ports
that are always ready, a step therefore takes

   max(R, ceil(Ws / 2) + ceil(Wt / 2)) cycles

where R is the number of streamed rows, Ws the words of the stationary tile
and Wt those of the streamed tile. At BLOCK = 32 an MXINT8 tile of 32 rows
has 33 words (the exponent word and one word per row) and an MXINT4 tile
has 17. The periods and rates that follow are given in the table below.

===========================  =======  ====================  ======  ================
Stationary x streamed        Words    Fetch cycles a step   Period  Rows a cycle
===========================  =======  ====================  ======  ================
MXINT8 x MXINT8              33 + 33  17 + 17 = 34          34      32 / 34 = 0.9411
MXINT4 x MXINT8              17 + 33  9 + 17 = 26           32      1
===========================  =======  ====================  ======  ================

``gen_core_vectors.py`` computes the bound from these formulas and writes
it, rounded down to four places, as ``+min_rate=0.9411`` into the case
``core_rate_k2_i8`` (M = 32, N = 256, K = 2, both operands MXINT8, IN1
stationary, ports always ready). The testbench fails the case when the
command's rows over its row window fall below it. Even without the loss of
an odd run, 66 words on two ports take 33 cycles a step, so an MXINT8 x
MXINT8 command cannot pass 32 / 33 = 0.970, and the 0.99 of
``core_rate_k2`` is out of reach of this fetch (Known Issues, section 2).
