.. ============================================================================
.. mutants.rst  Planted test bugs and the tests that catch them
.. ============================================================================

#####################
Cupar-NPU Mutants
#####################

A mutant is a deliberate test bug: one line of RTL changed on purpose to check
that a unit test notices the change. Mutants are applied to a copy of the
source tree in the build folder, never to the source itself, and the product
has no switch, define or parameter that turns one on. A mutant is killed when
its test fails on the copy, through a checker, an assertion or the
testbench's own cycle watchdog. A copy that does not build, or a run that
reaches the wall-clock limit, is not a kill.

.. contents::
   :depth: 2

1 Flow
======

The mutant table ``dv/mutants/mutants.tsv`` holds one row per mutant: the
unit, the file, the line number, the old and the new line exactly as written
(a tab is written ``\t`` and a backslash ``\\``), the class, the operator,
the make target that catches the mutant, a status and a note. The table is
committed before any run. A row is removed only when its mutant does not
build or its line is gone from the file, and later draws only add rows.

``make mutants`` runs ``dv/mutants/run_mutants.py`` on every row whose status
is ``ci``. Waived rows run only when asked for (``--status ci,waived`` or
``--ids``). The script copies ``Makefile``, ``rtl``, ``dv``,
``include``, ``syn``, ``tools`` and ``model`` into ``$(BUILD)/mutants/src``,
and gives each row its own copy in ``$(BUILD)/mutants/<id>``. There it checks
that the old text is still at the row's line, replaces the line, and runs
``make BUILD=build <target>`` in the copy. Rows run in parallel, half as many
at a time as the machine has cores by default (``MUTANT_JOBS``). The make of
each copy gets the ``NPROC`` given to ``make mutants``, or else the cores
divided by ``MUTANT_JOBS``. Every target in use also runs once on an
unmodified copy, and the run fails if one of them fails there. The results
are written to ``$(BUILD)/mutants/results.tsv`` and the logs to
``$(BUILD)/mutants/logs``.

The outcomes are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Outcome
     - Meaning
   * - killed
     - The target failed on the copy
   * - survived
     - The target passed on the copy
   * - no-build
     - The copy did not build, and the row must leave the table
   * - timeout
     - The run reached the wall-clock limit (900 s by default)
   * - line-gone
     - The old text is no longer at the row's line, and the row must leave
       the table

The run prints a ``PASS`` line and exits with zero when every ``ci`` row is
killed, a ``waived`` row that was asked for ran, and at most two rows are
waived. Other statuses are not run by ``make mutants``.

``make mutants-equiv`` proves the rows whose status is ``equivalent``, or
those listed in ``EQUIV_IDS``, with ``dv/mutants/equiv/run_equiv.py``. Each
such row has a proof description ``dv/mutants/equiv/<id>.eqy`` (an
equivalence check by eqy of the source against a copy with the row applied)
or ``<id>.sby`` (a property proof by SymbiYosys). The RTL files are those of
the unit testbench's file list (``dv/unit/dma/dma.f`` for the DMA rows,
``dv/unit/acc/acc.f`` for the PPA rows, ``dv/unit/cmd/cmd.f`` for the
command-unit rows). The copy is made in
``$(BUILD)/mutants/equiv/<id>`` as ``run_mutants.py`` makes it, so a row whose
line is gone fails. The run passes only when every proof reports ``PASS``. A
failed, undecided or timed-out proof fails it. The proofs are not part of
``make mutants``, because the eqy check of the DMA alone took between 14 and
19 minutes on two jobs, and that of the PPA write queue about 8 minutes.

A proof harness is trusted only once it has been seen to fail. With
``EQUIV_CONTROL`` set to one or more ``ci`` rows of the same unit, the proofs
of the selected rows run on copies with each control row applied instead, in
``$(BUILD)/mutants/equiv/<id>-control-<control>``. That run passes only when
every proof reports ``FAIL``, and a pass, an undecided or a timed-out proof
fails it.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Status
     - Meaning
   * - pending
     - Drawn, for a unit whose own tests have not yet passed in a commit
   * - ci
     - Run by ``make mutants`` and must be killed
   * - waived
     - Run by ``make mutants`` and may survive, for the reason in the note
   * - equivalent
     - Proven equivalent to the design, with the proof command in the note

A unit's rows change from ``pending`` to ``ci`` in the commit in which the
unit's own tests first pass. A surviving row is not waived by default. It
gets a new or stronger test, or an equivalence proof by eqy or mcy.

2 Drawing Rows
==============

``dv/mutants/draw_mutants.py`` draws the rows. It reads the unit's RTL files
as committed (``--rev``, ``HEAD`` by default), lists their candidate lines,
and shuffles the whole list once with ``shuf``, whose random source is a
byte stream made from the seed, so that a draw can be repeated. Lines are
taken in that order until every unit has its share and half of the new rows
are control lines. A second seeded ``shuf`` picks one operator among those
that change the line's text. The script prints the new rows, or appends them
with ``--append``, and skips the lines whose numbers are written in the
table. A line whose row still names its old number can therefore be drawn
again (section 4).

The first draw was made with the command below, on the work tree of the
time and with an earlier version of the script that had no ``--rev`` and
also offered a nonblocking ``<=`` to swap-lt-le. It cannot be repeated with
the present script, and its rows stand as drawn. The later draws can be
repeated with ``--rev`` set to the commit they were drawn at (3867326 for
seeds 2 and 3, 01ec16a for seed 4, c4cb6e2 for seed 6).

.. code-block:: sh

   dv/mutants/draw_mutants.py --seed 1 --count 10 --append \
     --unit csr test-unit-csr rtl/ctrl/cpr_csr.sv \
     --unit gbuf test-unit-gbuf rtl/mem/cpr_gbuf.sv rtl/mem/cpr_gbuf_age.sv \
            rtl/mem/cpr_gbuf_arb.sv rtl/mem/cpr_gbuf_bank.sv \
     --unit common test-unit-fifo rtl/common/cpr_fifo.sv \
            rtl/common/cpr_ram_sp.sv=test-unit-ram \
            rtl/common/cpr_ram_1r1w.sv=test-unit-ram \
     --unit core test-unit-core rtl/core/cpr_mpa*.sv rtl/core/cpr_core.sv

The second draw added the rows of the command processor and of the
accumulator with its post-processing array, once their unit tests had passed
in a commit.

.. code-block:: sh

   dv/mutants/draw_mutants.py --seed 2 --count 12 --append \
     --unit cmd test-unit-cmd rtl/ctrl/cpr_cmd.sv rtl/ctrl/cpr_cmd_buf.sv \
            rtl/ctrl/cpr_cmd_decode.sv=test-unit-cmddec rtl/ctrl/cpr_cmd_fetch.sv \
            rtl/ctrl/cpr_cmd_issue.sv rtl/ctrl/cpr_cmd_queues.sv \
            rtl/ctrl/cpr_cmd_sync.sv \
     --unit acc test-unit-acc rtl/core/cpr_acc.sv rtl/core/cpr_acc_lane.sv \
            rtl/core/cpr_ppa.sv rtl/core/cpr_ppa_requant.sv rtl/core/cpr_ppa_wrq.sv

The command decoder was later split into ``cpr_cmd_decode.sv``,
``cpr_cmd_decode_mm.sv`` (TMATMUL), ``cpr_cmd_decode_span.sv`` (span ends
and regions) and the package ``cpr_cmd_decode_pkg``. Rows M14 and M18 keep
their text, and their lines were updated to the split file.

The DMA engine's rows were drawn once its unit test had passed in a commit.

.. code-block:: sh

   dv/mutants/draw_mutants.py --seed 4 --count 8 --append \
     --unit dma test-unit-dma rtl/mem/cpr_dma*.sv

Row M19 (``cpr_acc_lane.sv``, ``assign sum_lz = sign_bits_sum(sum);``) left
the table when the accumulator lane was pipelined into six stages and that
line was gone. Row M33 replaced it with a draw of one accumulator row:

.. code-block:: sh

   dv/mutants/draw_mutants.py --seed 5 --count 1 --status ci --append \
     --unit acc test-unit-acc rtl/core/cpr_acc_lane.sv

Rows whose line has moved are applied at the one place where their old text
now stands.

The units that landed later were drawn once their unit tests had passed in a
commit: the tensor unit, the region scoreboard, the sync counters, the PPA
stages and the accumulator with its init and preload. Each unit got four
rows, half of them control lines, from a command of its own, run in the
order below. The new rows were given status ``ci`` at once. The script draws
whole files, so the scoreboard unit holds ``cpr_cmd_sb.sv`` alone, and the
scoreboard and sync lines of ``cpr_cmd_issue.sv`` remain candidates of the
command processor. The floating-point files of the PPA name the arithmetic
testbench.

.. code-block:: sh

   D="dv/mutants/draw_mutants.py --rev c4cb6e2 --seed 6 --count 4 --status ci --append"
   $D --unit tmu test-unit-tmu rtl/tmu/cpr_tmu*.sv
   $D --unit sb test-unit-cmd rtl/ctrl/cpr_cmd_sb.sv
   $D --unit sync test-unit-cmd rtl/ctrl/cpr_cmd_sync.sv
   $D --unit ppa test-unit-acc rtl/core/cpr_ppa.sv rtl/core/cpr_ppa_fetch.sv \
      rtl/core/cpr_ppa_fi32_add.sv=test-unit-ppaarith \
      rtl/core/cpr_ppa_fi32_mul.sv=test-unit-ppaarith \
      rtl/core/cpr_ppa_fi32_round.sv=test-unit-ppaarith rtl/core/cpr_ppa_in.sv \
      rtl/core/cpr_ppa_lane.sv rtl/core/cpr_ppa_pkg.sv rtl/core/cpr_ppa_requant.sv \
      rtl/core/cpr_ppa_stream.sv rtl/core/cpr_ppa_wrq.sv
   $D --unit accinit test-unit-acc rtl/core/cpr_acc.sv rtl/core/cpr_acc_lane.sv \
      rtl/core/cpr_acc_load.sv rtl/core/cpr_acc_port.sv

The reduction channel got three rows once its unit test had passed, drawn
at commit c32725d with the command below.

.. code-block:: sh

   dv/mutants/draw_mutants.py --rev c32725d --seed 7 --count 3 --status ci --append \
     --unit red test-unit-red rtl/red/cpr_red.sv rtl/red/cpr_red_ctx.sv \
     rtl/red/cpr_red_word.sv

The three rows were run alone with ``run_mutants.py --ids M54,M55,M56`` and
are all killed by ``test-unit-red``: M54 (the count of vector writes not yet
performed never leaves reset) by the assertion ``a_done_owed``, M55 (every
word classified as row 0 of block 0) by the rate check of the testbench, and
M56 (a word stage valid out of reset) by the credit assertion
``a_credit_bound``. M55 and M56 moved down one line after the draw, when the
FI32 key comparison of the word stages was spread over three stages.

When the two reduction channels became one unit shared by the cores, with
its row contexts in a register file, the lines of M54 to M56 were kept and
moved (to ``cpr_red.sv:361``, ``cpr_red_word.sv:107`` and
``cpr_red_word.sv:278``), and three rows were drawn on the new RTL with the
command below.

.. code-block:: sh

   dv/mutants/draw_mutants.py --seed 9 --count 3 --status ci --append \
     --unit red test-unit-red rtl/red/cpr_red.sv rtl/red/cpr_red_ctx.sv \
     rtl/red/cpr_red_word.sv

The third row of that draw changed nothing that the tests could see: it
dropped the last-block term of the flag that marks the group's last word,
and the unit read that flag only together with the last-block flag. The term
was then taken out of the RTL (the flag now marks the last word of every
tile), so the row's line was gone and the row left the table. Its number,
M67, went to one row drawn with ``--seed 10 --count 1`` and the same unit
arguments. The six rows M54 to M56 and M65 to M67 were run with
``run_mutants.py --ids M54,M55,M56,M65,M66,M67`` and are all killed by
``test-unit-red``: M54, M55 and M56 as before, M65 (the last word stage
valid out of reset) by the queue assertion ``a_cand_room``, M66 (completion
events given to both cores) by the testbench's check of completions, and M67
(every MXINT8 element read as zero) by the vector-word check.

The turn and owner flops of ``cpr_red`` were later kept out of the one-core
build, which changed the line of M66, so that row left the table. Its number
went to one row drawn with ``--seed 11 --count 1`` and the same unit
arguments, a stuck-at on the second sum stage of ``cpr_red_ctx``. The same
change moved the line of M54 to ``cpr_red.sv:382``. Both rows were run with
``run_mutants.py --ids M54,M66`` and are killed by ``test-unit-red``, M66
through the vector-word check.

The table engine and the function stage of the PPA got four rows each once
their unit tests had passed, drawn at commit 9adc31c with the commands
below. The engine's rows name ``test-unit-lut``, and those of the function
stage name ``test-unit-func``, which runs the function-stage cases on two
cores sharing one engine.

.. code-block:: sh

   D="dv/mutants/draw_mutants.py --rev 9adc31c --seed 8 --count 4 --status ci --append"
   $D --unit lut test-unit-lut rtl/lut/cpr_lut.sv rtl/lut/cpr_lut_lane.sv \
      rtl/lut/cpr_lut_pkg.sv rtl/lut/cpr_lut_round.sv rtl/lut/cpr_lut_table.sv
   $D --unit func test-unit-func rtl/core/cpr_ppa_func.sv rtl/core/cpr_ppa_share.sv \
      rtl/core/cpr_ppa_tload.sv

Three rows of the function stage left the table because their copies did
not build. The function-stage testbench is built with every lint warning
fatal, and the simulator refuses a plain zero assigned to an enumerated type.
The first was ``cpr_ppa_tload.sv:65`` (M63, drop-term, a table load taken
without waiting for the earlier commands of its PPA), which leaves the input
``i_idle`` unused. It was replaced by the command below with ``--seed 9``,
which gave ``cpr_ppa_tload.sv:111`` (stuck-at, the table words written to the
engine held at zero) and left the read data unused. The same command with
``--seed 10``, run on the table without these two rows, gave
``cpr_ppa_func.sv:57`` (stuck-at, ``upper_func_r <= '0``), which assigns a
plain zero to the function type. Both replacements had been given the id
M65 in turn.

.. code-block:: sh

   dv/mutants/draw_mutants.py --rev 9adc31c --seed 9 --count 1 --status ci --append \
     --unit func test-unit-func rtl/core/cpr_ppa_func.sv rtl/core/cpr_ppa_share.sv \
     rtl/core/cpr_ppa_tload.sv

No further row was drawn, for lack of time, so these draws add the seven
rows listed below with their changes.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Id
     - Line
     - Change
   * - M57
     - ``cpr_lut_round.sv:84``
     - The rounding unit takes the exponent of the input's top bit as the
       input exponent minus the bit's position instead of plus
   * - M58
     - ``cpr_lut_lane.sv:352``
     - The table entry registered for the interpolation is always zero
   * - M59
     - ``cpr_lut_lane.sv:261``
     - The table argument, result exponent and special cases are decoded
       with the function of the request one stage behind
   * - M60
     - ``cpr_lut_lane.sv:309``
     - The entry, knot group and cell are chosen with the function of the
       request one stage behind
   * - M61
     - ``cpr_ppa_share.sv:48``
     - Both PPAs hold the engine alone out of reset
   * - M62
     - ``cpr_ppa_tload.sv:88``
     - A table load reads from gbuf address zero instead of its in_base
   * - M64
     - ``cpr_ppa_tload.sv:72``
     - The table load is active out of reset

When the table engine was narrowed to eight lanes, the share lost its alone
register, and M61 left the table because its line is gone. The rows of the
engine (M57 to M60) keep their lines. One row of the function stage replaces
M61, drawn on the new RTL with the command below, which gave
``cpr_ppa_share.sv:47`` (M68, stuck-at, the turn of both PPAs held at zero,
so that two PPAs that want the engine never take a function beat). The ids
M65 to M67 had been given to the rows of the reduction unit.

.. code-block:: sh

   dv/mutants/draw_mutants.py --seed 11 --count 1 --status ci --append \
     --unit func test-unit-func rtl/core/cpr_ppa_func.sv rtl/core/cpr_ppa_share.sv \
     rtl/core/cpr_ppa_tload.sv

In the run of ``make mutants`` on the eight-lane RTL, M57 to M60 were
killed and the copy with M68 did not build (its change leaves the parameter
POST_SHIFT of the share unused, which the function-stage testbench's build
with all warnings refuses),
so M68 left the table as a row that does not build. No row replaces it.

The 30 rows of the earlier draws are shared out by the candidate lines
counted in the table below. The seed 6 rows are four for each unit, and
their counts are those of commit c4cb6e2 without the lines already in the
table. The seed 8 rows are also four for each unit, counted at commit
9adc31c, and three of the function stage's remain.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 15 15

   * - Unit
     - Candidate lines
     - Control lines
     - Share
     - Drawn
   * - csr
     - 185
     - 121
     - 2
     - 2
   * - gbuf
     - 46
     - 29
     - 1
     - 1
   * - common (FIFO, RAM wrappers)
     - 70
     - 36
     - 1
     - 1
   * - core (MPA, core wrapper)
     - 424
     - 204
     - 6
     - 6
   * - cmd
     - 595
     - 322
     - 8
     - 8
   * - acc (ACC, PPA)
     - 356
     - 155
     - 4
     - 4
   * - dma
     - 593
     - 337
     - 8
     - 8
   * - tmu (tensor unit)
     - 282
     - 110
     - 4
     - 4
   * - sb (region scoreboard)
     - 24
     - 9
     - 4
     - 4
   * - sync (sync counters)
     - 27
     - 22
     - 4
     - 4
   * - ppa (PPA stages)
     - 755
     - 287
     - 4
     - 4
   * - accinit (ACC with init and preload)
     - 266
     - 116
     - 4
     - 4
   * - lut (table engine)
     - 274
     - 51
     - 4
     - 4
   * - func (PPA function stage, engine share, table load)
     - 57
     - 27
     - 4
     - 4

2.1 Candidate Lines
-------------------

A candidate line lies in a module body ahead of its assertion section and is
one of the following: an assignment, an ``if`` or ``case`` condition, a case
item, a ``return``, a port connection holding an operator, or the
continuation of a statement holding an operator. Declarations, ``for``
headers, generate conditions, comments and checker code are never drawn. The
number of candidate lines of a unit is its size when the 30 rows are shared
out, by largest remainder.

A line is a control line when it is a condition or a case item, or when the
name it assigns or the port it drives (selects removed) names a handshake
(valid, ready, req, ack, grant), or, unless it names data (data, sum, prod,
result, value, word, addr, mem), a state, counter, pointer, enable, reset,
select, flag or similar control signal. Every other line is a datapath line.

2.2 Operators
-------------

Each operator changes the first place in the line's expression where it
applies.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operator
     - Change
   * - invert-condition
     - ``if (c)`` becomes ``if (!(c))``
   * - swap-and-or
     - ``&&`` and ``||`` are swapped
   * - swap-eq-ne
     - ``==`` and ``!=`` are swapped
   * - swap-lt-le
     - ``<`` and ``<=``, or ``>`` and ``>=``, are swapped
   * - swap-add-sub
     - A binary ``+`` and ``-`` outside a select are swapped
   * - off-by-one
     - A constant outside a select grows by one (or shrinks by one where
       its width is full)
   * - drop-term
     - The operand after the first ``&&`` or ``||`` is removed
   * - drop-not
     - The first ``!`` or ``~`` is removed
   * - bit-index
     - A constant select ``[n]`` becomes ``[n-1]``, or ``[1]`` for ``[0]``
   * - stuck-at
     - The right side of an assignment becomes ``'0``, or ``'1`` where it
       was zero

3 Targets
=========

The unit targets of the Makefile are used as they are. The core testbench
runs one case at a time through ``test-unit-core-<case>`` (for example
``test-unit-core-k1`` runs ``dv/tests/cases/core_k1``), defined in
``dv/mutants/mutants.mk``. It builds the core testbench with the Verilator
options of ``dv/unit/core/run_core.sh`` and the C++ compiled at ``-O0``, only
for the build the case's ``tb.args`` names. At the default level the largest
generated file of the full-size build takes over ten minutes to compile, and
at ``-O0`` about one, while a case simulates in about a second either way.
``test-unit-core-cases`` runs every case, or those in ``CORE_CASES``, and goes
on after a failure, which serves to choose a row's case. Each row names the
fastest target that was seen to kill it.

4 Results
=========

The table below was printed by ``run_mutants.py --rst`` from the outcomes of
``make mutants NPROC=2 MUTANT_JOBS=2`` on commit 65a2484 and of ``make
mutants-equiv`` on the same RTL. Each outcome was measured by the target in
the same row. ``make mutants`` killed every ``ci`` row, 57 of 57, in 3,545 s
at two jobs of two threads each, on an eight-core machine whose load average
from other runs lay between 15 and 36. No row's line was gone and every copy
built. M12 was then still waived and was not run. The rows of the PPA, its
function stage and the accumulator are all killed: M11, M15, M24, M33, M46,
M49 to M53 by ``test-unit-acc``, M48 by ``test-unit-core-abort_m1``, and M62
and M64 by ``test-unit-func``. ``make mutants-equiv`` proved the four
``equivalent`` rows in 1,347 s: M25 in 908 s, M47 in 400 s, M12 in 36 s and
M29 in 3 s.

M15 and M52 are one mutant. Both invert ``if (queue_valid_r[0]) begin`` of
``cpr_acc.sv``, which occurs once in the file. M52 was drawn with seed 6
when the line of M15 had moved from the number in its row, and the script
skips only the numbers written in the table. Both rows fail the assertion
``a_queue_order`` at cycle 151, and neither leaves the table, because the
line is still there.

In an earlier run of ``make mutants`` (45 of 45 killed, 946 s with
``MUTANT_JOBS=4``), M11 took 609 s, because the accumulator testbench went on
after its first error until its watchdog of 2,000,000 cycles. The testbench
now ends 10,000 cycles after its first error: M11 is killed in 39 s by
``run_mutants.py --ids M11``, and the whole ``make mutants`` took 764 s in
the last run of ``.ci/run`` on a clean clone (45 of 45 killed).

The rows from M54 on were first run alone with ``run_mutants.py --ids``. A
later ``make mutants`` in ``.ci/run`` on a clean clone ran every ``ci`` row,
M54 to M64 included, and killed 55 of 55 in 1,367 s at four jobs on a machine
shared with other runs. M54 to M56 are killed by ``test-unit-red`` as
described in section 2. The table engine's rows are killed by the result checks of
``test-unit-lut`` (M57 to M60). The function stage's rows are killed by
``test-unit-func``: M61 (both PPAs hold the engine alone out of reset) by
the assertion ``a_one_alone`` of the share, M62 (a table load read from
address zero) by the output words of ``func_post``, and M64 (the table load
active out of reset) by the testbench assertion ``a_quiet_before_issue``.
In the run of 3,545 s the first case is ``func_load_wait``, and M62 fails
its output words. Each function-stage row took between five and seven
minutes there, almost all of it in the two builds of the testbench.

The function-stage testbench was changed for these rows. Its file list and
its instances of ``cpr_core`` now include the reduction channel, without
which the testbench did not build, and an assertion checks that the
reduction channels stay idle, as no case holds a REDUCE. In the first run of
M64 no command completed, and the first case ran
on toward the time-out of 100,000 cycles, about five minutes at full size,
so that the row would have reached the wall-clock limit. That run was
stopped. The assertion
``a_quiet_before_issue`` now requires a core that has not yet been offered a
command to be idle and to make no gbuf reads and no table writes, and M64
fails it in the first cycle after reset. The case ``func_load_wait`` was
added for the rule that a table load waits until every earlier command of
core 0 has finished (Cupar-NPU Interface Specification, section 5.7). It
issues a POST without a function of 128 rows by 4 blocks on core 0 just
ahead of the table loads, with expected words from the model. It was
written for the removed row at ``cpr_ppa_tload.sv:65``, whose copy did not
build, so no mutant run shows that it catches that slip.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Line
     - Class
     - Operator
     - Target
     - Status
     - Outcome
   * - M01
     - csr
     - ``cpr_csr.sv:233``
     - datapath
     - stuck-at
     - ``test-unit-csr``
     - ci
     - killed
   * - M02
     - core
     - ``cpr_mpa_stream.sv:105``
     - control
     - drop-not
     - ``test-unit-core-r8_in0s_8x8``
     - ci
     - killed
   * - M03
     - core
     - ``cpr_mpa_fetch.sv:126``
     - control
     - stuck-at
     - ``test-unit-core-r8_in0s_8x8``
     - ci
     - killed
   * - M04
     - core
     - ``cpr_mpa_stat.sv:62``
     - control
     - invert-condition
     - ``test-unit-core-r8_in0s_8x8``
     - ci
     - killed
   * - M06
     - csr
     - ``cpr_csr.sv:184``
     - datapath
     - stuck-at
     - ``test-unit-csr``
     - ci
     - killed
   * - M07
     - core
     - ``cpr_mpa.sv:154``
     - datapath
     - bit-index
     - ``test-unit-core-rate_k2_i8``
     - ci
     - killed
   * - M08
     - gbuf
     - ``cpr_gbuf.sv:254``
     - control
     - invert-condition
     - ``test-unit-gbuf``
     - ci
     - killed
   * - M09
     - core
     - ``cpr_mpa_fetch.sv:258``
     - datapath
     - stuck-at
     - ``test-unit-core-r8_in0s_8x8``
     - ci
     - killed
   * - M10
     - common
     - ``cpr_ram_sp.sv:105``
     - datapath
     - stuck-at
     - ``test-unit-ram``
     - ci
     - killed
   * - M11
     - acc
     - ``cpr_ppa.sv:487``
     - datapath
     - stuck-at
     - ``test-unit-acc``
     - ci
     - killed
   * - M12
     - cmd
     - ``cpr_cmd_issue.sv:310``
     - datapath
     - off-by-one
     - ``mutants-equiv``
     - equivalent
     - proven
   * - M13
     - cmd
     - ``cpr_cmd_issue.sv:91``
     - datapath
     - stuck-at
     - ``test-unit-cmd``
     - ci
     - killed
   * - M14
     - cmd
     - ``cpr_cmd_decode.sv:73``
     - control
     - invert-condition
     - ``test-unit-cmddec``
     - ci
     - killed
   * - M15
     - acc
     - ``cpr_acc.sv:185``
     - control
     - invert-condition
     - ``test-unit-acc``
     - ci
     - killed
   * - M17
     - cmd
     - ``cpr_cmd_issue.sv:377``
     - control
     - invert-condition
     - ``test-unit-cmd``
     - ci
     - killed
   * - M18
     - cmd
     - ``cpr_cmd_decode.sv:256``
     - datapath
     - swap-eq-ne
     - ``test-unit-cmddec``
     - ci
     - killed
   * - M21
     - cmd
     - ``cpr_cmd_buf.sv:64``
     - control
     - stuck-at
     - ``test-unit-cmd``
     - ci
     - killed
   * - M22
     - cmd
     - ``cpr_cmd_fetch.sv:271``
     - control
     - stuck-at
     - ``test-unit-cmd``
     - ci
     - killed
   * - M23
     - cmd
     - ``cpr_cmd_queues.sv:65``
     - control
     - stuck-at
     - ``test-unit-cmd``
     - ci
     - killed
   * - M24
     - acc
     - ``cpr_acc_lane.sv:96``
     - datapath
     - stuck-at
     - ``test-unit-acc``
     - ci
     - killed
   * - M25
     - dma
     - ``cpr_dma_track.sv:81``
     - datapath
     - stuck-at
     - ``mutants-equiv``
     - equivalent
     - proven
   * - M26
     - dma
     - ``cpr_dma_split.sv:86``
     - datapath
     - swap-add-sub
     - ``test-unit-dma``
     - ci
     - killed
   * - M27
     - dma
     - ``cpr_dma_rd.sv:474``
     - datapath
     - stuck-at
     - ``test-unit-dma``
     - ci
     - killed
   * - M28
     - dma
     - ``cpr_dma_rd.sv:458``
     - datapath
     - stuck-at
     - ``test-unit-dma``
     - ci
     - killed
   * - M29
     - dma
     - ``cpr_dma_rows.sv:86``
     - control
     - stuck-at
     - ``mutants-equiv``
     - equivalent
     - proven
   * - M30
     - dma
     - ``cpr_dma.sv:441``
     - control
     - drop-not
     - ``test-unit-dma``
     - ci
     - killed
   * - M31
     - dma
     - ``cpr_dma_st.sv:83``
     - control
     - drop-term
     - ``test-unit-dma``
     - ci
     - killed
   * - M32
     - dma
     - ``cpr_dma.sv:400``
     - control
     - stuck-at
     - ``test-unit-dma``
     - ci
     - killed
   * - M33
     - acc
     - ``cpr_acc_lane.sv:148``
     - datapath
     - stuck-at
     - ``test-unit-acc``
     - ci
     - killed
   * - M34
     - tmu
     - ``cpr_tmu_rmw.sv:232``
     - control
     - stuck-at
     - ``test-unit-tmu``
     - ci
     - killed
   * - M35
     - tmu
     - ``cpr_tmu_rmw.sv:258``
     - datapath
     - stuck-at
     - ``test-unit-tmu``
     - ci
     - killed
   * - M36
     - tmu
     - ``cpr_tmu_rmw.sv:350``
     - control
     - stuck-at
     - ``test-unit-tmu``
     - ci
     - killed
   * - M37
     - tmu
     - ``cpr_tmu_rmw.sv:287``
     - datapath
     - stuck-at
     - ``test-unit-tmu``
     - ci
     - killed
   * - M38
     - sb
     - ``cpr_cmd_sb.sv:68``
     - datapath
     - drop-not
     - ``test-unit-cmd``
     - ci
     - killed
   * - M39
     - sb
     - ``cpr_cmd_sb.sv:101``
     - datapath
     - stuck-at
     - ``test-unit-cmd``
     - ci
     - killed
   * - M40
     - sb
     - ``cpr_cmd_sb.sv:112``
     - control
     - invert-condition
     - ``test-unit-cmd``
     - ci
     - killed
   * - M41
     - sb
     - ``cpr_cmd_sb.sv:85``
     - control
     - stuck-at
     - ``test-unit-cmd``
     - ci
     - killed
   * - M42
     - sync
     - ``cpr_cmd_sync.sv:123``
     - control
     - swap-eq-ne
     - ``test-unit-cmd``
     - ci
     - killed
   * - M43
     - sync
     - ``cpr_cmd_sync.sv:91``
     - control
     - drop-term
     - ``test-unit-cmd``
     - ci
     - killed
   * - M44
     - sync
     - ``cpr_cmd_sync.sv:119``
     - datapath
     - stuck-at
     - ``test-unit-cmd``
     - ci
     - killed
   * - M45
     - sync
     - ``cpr_cmd_sync.sv:104``
     - datapath
     - stuck-at
     - ``test-unit-cmd``
     - ci
     - killed
   * - M46
     - ppa
     - ``cpr_ppa_in.sv:181``
     - control
     - off-by-one
     - ``test-unit-acc``
     - ci
     - killed
   * - M47
     - ppa
     - ``cpr_ppa_wrq.sv:91``
     - datapath
     - drop-term
     - ``mutants-equiv``
     - equivalent
     - proven
   * - M48
     - ppa
     - ``cpr_ppa_in.sv:184``
     - control
     - stuck-at
     - ``test-unit-core-abort_m1``
     - ci
     - killed
   * - M49
     - ppa
     - ``cpr_ppa_requant.sv:313``
     - datapath
     - stuck-at
     - ``test-unit-acc``
     - ci
     - killed
   * - M50
     - accinit
     - ``cpr_acc_lane.sv:277``
     - datapath
     - swap-add-sub
     - ``test-unit-acc``
     - ci
     - killed
   * - M51
     - accinit
     - ``cpr_acc.sv:337``
     - control
     - bit-index
     - ``test-unit-acc``
     - ci
     - killed
   * - M52
     - accinit
     - ``cpr_acc.sv:279``
     - control
     - invert-condition
     - ``test-unit-acc``
     - ci
     - killed
   * - M53
     - accinit
     - ``cpr_acc.sv:131``
     - datapath
     - stuck-at
     - ``test-unit-acc``
     - ci
     - killed
   * - M54
     - red
     - ``cpr_red.sv:382``
     - control
     - invert-condition
     - ``test-unit-red``
     - ci
     - killed
   * - M55
     - red
     - ``cpr_red_word.sv:107``
     - datapath
     - stuck-at
     - ``test-unit-red``
     - ci
     - killed
   * - M56
     - red
     - ``cpr_red_word.sv:278``
     - datapath
     - off-by-one
     - ``test-unit-red``
     - ci
     - killed
   * - M57
     - lut
     - ``cpr_lut_round.sv:84``
     - datapath
     - swap-add-sub
     - ``test-unit-lut``
     - ci
     - killed
   * - M58
     - lut
     - ``cpr_lut_lane.sv:352``
     - datapath
     - stuck-at
     - ``test-unit-lut``
     - ci
     - killed
   * - M59
     - lut
     - ``cpr_lut_lane.sv:261``
     - control
     - bit-index
     - ``test-unit-lut``
     - ci
     - killed
   * - M60
     - lut
     - ``cpr_lut_lane.sv:309``
     - control
     - bit-index
     - ``test-unit-lut``
     - ci
     - killed
   * - M62
     - func
     - ``cpr_ppa_tload.sv:88``
     - datapath
     - stuck-at
     - ``test-unit-func``
     - ci
     - killed
   * - M64
     - func
     - ``cpr_ppa_tload.sv:72``
     - control
     - off-by-one
     - ``test-unit-func``
     - ci
     - killed
   * - M65
     - red
     - ``cpr_red_word.sv:337``
     - datapath
     - stuck-at
     - ``test-unit-red``
     - ci
     - killed
   * - M66
     - red
     - ``cpr_red_ctx.sv:139``
     - datapath
     - stuck-at
     - ``test-unit-red``
     - ci
     - killed
   * - M67
     - red
     - ``cpr_red_word.sv:158``
     - datapath
     - stuck-at
     - ``test-unit-red``
     - ci
     - killed

The DMA rows M26 to M28 and M30 to M32 are killed by ``test-unit-dma`` and
run in ``make mutants``. M25 and M29 survive that test and are proven
equivalent at the DMA ports (section 4.3), so ``make mutants`` does not run
them. No row is waived.

Of the 20 rows drawn with seed 6, 17 were killed by the target of their
unit as drawn. M42 survived ``test-unit-cmd`` because no case wrote a sync
counter in the cycle a signal arrived on it. The test
``test_sync_write_signal`` of ``tb_cmd.sv`` now writes counter 5 in six
cycles in a row while signals for it arrive, one write of 255 among them,
and the testbench's reference
counters, checked every cycle, add the signal to the written value and log
an overflow for 255 (Cupar-NPU Interface Specification, section 5.4). With
M42 the counter reads one less than the reference. M48 (``cpr_ppa_in.sv:184``,
the record skip after an aborted TMATMUL never ends) survived
``test-unit-acc``, whose testbench sends no abort. It is killed by the core
case ``core_abort_m1``, in which the PPA fetch assertion ``a_rec_pop`` fails.
Later changes above them moved the lines of M46 and M48, last when the beat
counter of ``cpr_ppa_in`` went into a block of its own, to
``cpr_ppa_in.sv:181`` and ``184``. Both rows were run there with
``run_mutants.py --ids M46,M48`` and are killed by their targets as before.
M47 survived ``test-unit-acc`` and the core cases with aborts and PPA
stages, and is proven equivalent (section 4.3).

Row M33 (``cpr_acc_lane.sv:148``, ``big_exp`` held at zero) replaced M19 and
is killed by ``test-unit-acc`` (make mutants).

Row M05 (``cpr_mpa_seq.sv:56``, ``in0_last_group`` held at zero) was removed
because its line is gone. The sequencer now chooses the operand roles in the
setup of each segment.

Two rows of the second draw were removed because their copies did not build:
``cpr_ppa.sv:106`` (``mode_r <= '0``) and ``cpr_cmd_issue.sv:282``
(``abort_entry.cause = '0``) assign a plain zero to an enumerated type, which
the simulator refuses. They were replaced by the command of the second draw
with ``--seed 3 --count 2``, which gave M23 and M24.

4.1 Rate Mutant
---------------

M07 (``cpr_mpa.sv:154``, ``is_stat[1]`` read as ``is_stat[0]``) changes
only timing. A stationary word that follows a streamed word in the return
buffer waits one cycle, and data is unchanged. It is caught by the rate of an
MXINT8 x MXINT8 command at K = 2 (case ``core_rate_k2_i8``), checked against
the bound of the fetch schedule derived in section 4.2. The case reaches 0.9446
rows a cycle without the mutant and 0.919 with it, against the bound of
0.9411.

4.2 Fetch Schedule Bound
------------------------

A K step of a core multiplies one stationary tile by one streamed tile and
gives one MAC row for each streamed row. The fetch of the core reads the step
as two runs of words through its two read ports, which return one word each
a cycle: first every word of the stationary tile, then every word of the
streamed tile. The ports serve one run at a time, so a run of w words takes
ceil(w / 2) cycles and a run of odd length leaves one port idle in its last
cycle. The array issues at most one row a cycle. With ports that are always
ready, a step therefore takes

   max(R, ceil(Ws / 2) + ceil(Wt / 2)) cycles

where R is the number of streamed rows, Ws the words of the stationary tile
and Wt those of the streamed tile. A command of S steps issues its rows
within (S - 1) such periods plus R cycles, so its rate from the first row to
the last is at least R divided by the period.

At BLOCK = 32 an MXINT8 tile of 32 rows has 33 words (the exponent word and
one word per row) and an MXINT4 tile has 17. The table below gives the
periods and the rates that follow.

.. list-table::
   :header-rows: 1

   * - Stationary x streamed
     - Words
     - Fetch cycles a step
     - Period
     - Rate, rows a cycle
   * - MXINT8 x MXINT8
     - 33 + 33
     - 17 + 17 = 34
     - 34
     - 32 / 34 = 0.9411
   * - MXINT4 x MXINT8
     - 17 + 33
     - 9 + 17 = 26
     - 32
     - 1

``gen_core_vectors.py`` computes the figure from these formulas and writes it,
rounded down to four places, as ``+min_rate=0.9411`` into the case ``core_rate_k2_i8`` (M = 32, N = 256,
K = 2, both operands MXINT8, IN1 stationary, ports always ready). The
testbench fails the case when the command's rows over its row window fall
below it. Even without the loss of the odd run, 66 words on two ports take
33 cycles a step, so an MXINT8 x MXINT8 command cannot pass 32 / 33 = 0.970,
and the 0.99 of ``core_rate_k2`` is out of reach of this fetch (see the known
issues).

4.3 Waived and Equivalent Rows
------------------------------

M12 (``cpr_cmd_issue.sv:310``, reset value of ``job_ending_r`` set to one) is
proven equivalent. ``job_ending_r`` is read only in ``job_end`` together
with ``job_active_r``, which is cleared by reset and set only at the start of
a job, in the same cycle that writes ``job_ending_r``. eqy with partitions at
the registers proves 179 of 180 partitions equal and fails only on
``job_ending_r`` itself, whose reset value differs. ``M12.sby`` proves the
ports of ``cpr_cmd_issue`` equal by k-induction instead. It joins the two
designs in a miter whose ports are those of the unit, every flop but
``job_ending_r``, and ``job_ending_r`` AND ``job_active_r`` (bound in by
``dv/mutants/equiv/m12_probe.sv``), with every flop starting at zero and
every input, reset included, free. The proof passes at depth 2 with
bitwuzla, in 36 to 46 s over three runs (``make mutants-equiv
EQUIV_IDS=M12``). With yices the induction step gave no answer in 15
minutes.

The harness was checked against two killed rows of the same file, applied
in place of M12 (``make mutants-equiv EQUIV_IDS=M12 EQUIV_CONTROL=M13,M17``).
Both proofs fail with a counterexample in the base case, each in 40 to 44 s:
M13 (``tags_idle`` held low) in the first state, and M17 (the end of an
abort drain inverted) after the first clock. The proof was first written at
depth 1, where it also passed for M12, but where the base case checks only
the first state. M17 then failed the induction step alone and gave
``UNKNOWN``, so the depth was raised to 2, at which both controls give a
counterexample.

M25 (``cpr_dma_track.sv:81``, default of ``cmp_slot`` set to all ones) changes
the slot whose tag is registered into ``o_complete.tag`` in a cycle in which
no slot completes. ``cmp_slot`` is read elsewhere only under ``cmp_any``. The
tag of a cycle without a completion carries no meaning, so the proof compares
the DMA through the wrapper ``dv/mutants/equiv/dma_ports.sv``, which passes
every port through and drives ``o_complete.tag`` as the tag AND its valid.
eqy (``M25.eqy``) matches the two designs at their registers and ports, but
leaves ``cmp_slot``, ``cmp_any`` and the completion register unmatched and
keeps the bits of ``o_complete`` in one partition, so that the masked tag is
proven against the registered valid by induction. Every partition is
proven equal (``make mutants-equiv EQUIV_IDS=M25``).

M29 (``cpr_dma_rows.sv:72``, ``o_active`` of the row walker held low) changes
only ``o_busy`` of the DMA, the single reader of ``o_active``, where it is
ORed with ``live`` (a command slot is held). The walker's registers do not
depend on ``o_active``, so both designs hold the same state in every cycle,
and their ports are equal whenever the walker is active only with a live
slot. ``M29.sby`` proves this for the source by k-induction of depth 3, with
every DMA input free after one reset cycle (``dv/mutants/equiv/
dma_rows_live.sv``). The lemmas that make the step inductive are that the
walker's own slot is live and not yet fully issued, that every row in the
geometry stage, the row queue and the burst generator belongs to such a slot,
and that no row follows a last row of its own slot. The proof reports
``PASS`` (``make mutants-equiv EQUIV_IDS=M29``). As a check of the harness,
the same proof on a copy whose burst generator reports a command issued on
any row, instead of on its last row, fails the induction step.

M47 (``cpr_ppa_wrq.sv:91``, the read enable of every bank of the PPA write
queue raised on each read) loads the read register of banks that are not
read. The output buffer takes only the data of the bank read in the cycle
before, whose enable and address are the same in both designs, and both
designs write their banks alike. ``M47.eqy`` checks the write queue at its
default parameters (depth 32, two banks of register-file macros), which the
full build used until its queue was deepened to 64 words, with the read
enables and the read data of the banks left unmatched, so that
the output buffer is proven by induction over them. With the read enables
matched, eqy reports their partitions not equivalent, as it must. Every
partition is proven equal (``make mutants-equiv EQUIV_IDS=M47``, 489 s). The
queue at depth 64, and that of the reduced build in four banks of flops,
were not checked. The queue's pointers have since been split into a bank
and a row that wraps at the bank depth, with the line of M47 kept, and the
proof passes on that version too (400 s, section 4).
