==============
Code Coverage
==============

1 Design
========

Line and branch coverage of the RTL is measured with Verilator, because the
simulator that runs the rest of the regression counts no coverage. Every
testbench of ``make test`` that Verilator runs is built a second time with
``--coverage-line --coverage-user`` and runs the same cases with the same
plusargs and seeds. The counts of the tests that pass are merged with
``verilator_coverage`` and reduced to the files under ``rtl/``. The
testbenches, the bus models and the macro models are not counted.

The requirement is 90 % of the RTL's lines and of its branches, every
exclusion with a reason, and the test plan's cover points. The figures are
taken over the whole of ``rtl/`` after merging every test. The target is
checked on the total, separately for line and for branch points.

1.1 What Is Counted
-------------------

Verilator places one counter, a point, on each piece of code that runs as a
unit. The two kinds of point that are counted are given below.

.. list-table::
   :header-rows: 1

   * - Kind
     - Points
   * - Line
     - Each straight-line block of statements: the body of a process,
       function or generate block up to the next decision, each case item
       including ``default``, and each ``else if`` arm
   * - Branch
     - Both arms of every ``if``, the absent ``else`` included, and both
       arms of every conditional operator ``?:``

A point is covered when it was reached at least once. Points are folded over
instances, so a point of a module counts as covered when any instance of the
module reached it in any passing test. The full and the reduced builds are
merged in the same way. Code in a generate branch that no build elaborates
has no counter and is not in the figures. The same holds for a module that no
testbench instantiates, which the summary lists as not measured.

Concurrent assertions carry no counter, except for a named property
declaration (section 3). Toggle and expression coverage are not measured.

1.2 Cover Points
----------------

Cover properties and covergroup bins in the RTL and the testbenches are
counted through ``--coverage-user``. Each must be reached. The summary fails
while there are none. The cover points of the test plan (Cupar-NPU Test Plan,
section 2) are in ``dv/tb/tb_cover.svh``, which the top-level testbench
includes. A point is counted once for its source line, so it is reached when
any test of the full or the reduced top-level build reached it.

2 Running
=========

``make coverage`` builds the testbenches into ``$(BUILD)/coverage``, runs the
tests, merges the counts and writes the reports. It fails when a test fails,
a passing test leaves no counts, an RTL file of ``rtl/cpr_npu.f`` or
``rtl/cpr_npu_reduced.f`` is not measured, an exclusion is stale or was
reached, a cover point is missed, or the line or branch total is below the
target. A test in the known-issues list may fail without failing the target,
but its counts are left out.

The builds and tests that are run are given below. Each uses the file list,
top module and plusargs of the ``make test`` target named.

.. list-table::
   :header-rows: 1

   * - Build
     - Tests
     - ``make test`` target
   * - One per unit testbench (``UNITS``)
     - ``unit-<unit>``, seed 1
     - ``test-unit-<unit>``
   * - One per unit testbench with ``CPR_REDUCED`` (``UNITS_RED``)
     - ``unit-reduced-<unit>``, seed 2
     - ``test-unit-reduced-<unit>``
   * - ``tb_core``, full and ``CPR_REDUCED``
     - Every ``dv/tests/cases/core_*`` on the build its ``tb.args`` names
     - ``test-unit-core``
   * - ``tb_func``, full and ``CPR_REDUCED``
     - Every ``dv/tests/cases/func_*`` on the build its ``tb.args`` names
     - ``test-unit-func``
   * - ``tb_top``, full
     - ``TOP_CASES`` and ``TOP_MODES``
     - ``test-top``
   * - ``tb_top``, reduced
     - ``RED_CASES``
     - ``test-reduced``

The following variables select a part of the run. The default is all of it.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``COV_UNITS``
     - ``$(UNITS)``
     - Unit testbenches
   * - ``COV_UNITS_RED``
     - ``$(UNITS_RED)``
     - Unit testbenches built with ``CPR_REDUCED``
   * - ``COV_FUNC``
     - every ``func_*`` case
     - Function-stage cases
   * - ``COV_CORE``
     - every ``core_*`` case
     - Core cases
   * - ``COV_TOP``, ``COV_MODES``, ``COV_RED``
     - ``TOP_CASES``, ``TOP_MODES``, ``RED_CASES``
     - Top-level cases
   * - ``COV_TARGET``
     - 90
     - Target in percent, the specification's
   * - ``COV_JOBS``
     - number of cores
     - Parallel builds and tests

A partial run still writes every report, but it fails because the files that
it did not build are not measured. ``make coverage-run`` with some of the
variables above set runs those tests alone and replaces their counts in
``$(BUILD)/coverage/dat``, and ``make coverage-report`` then merges and
summarizes every count held there. ``make coverage`` is the two in turn, on an
emptied folder of counts.

The outputs are written to ``$(BUILD)/coverage`` as listed below.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dat/<test>.dat``
     - Counts of one passing test
   * - ``dat/<test>.missing``
     - Reason a test left no counts
   * - ``merged.dat``
     - All passing tests, testbench included
   * - ``rtl.dat``
     - RTL points folded over instances, exclusions removed
   * - ``summary.txt``
     - Per-unit and per-file tables, uncovered regions, exclusions, cover
       points and the verdict
   * - ``uncovered.txt``
     - Every uncovered point, grouped into regions
   * - ``annotated/``
     - Each RTL file with the count of every line, ``%`` marking a line
       with an uncovered point

``dv/coverage/summarize.py`` writes the tables. It stops on any line of a
counts file, of the exclusions or of the tool's report that it cannot parse.
It checks its totals against ``verilator_coverage --report summary`` of
``rtl.dat`` and stops if they differ. It also stops when an RTL file is newer
than the build that measured it.

3 Exclusions
============

Exclusions are kept in ``dv/coverage/exclusions.txt``, each with its reason.
A point is excluded only if no stimulus can reach it. An exclusion names the
source text of its lines rather than their numbers. It fails the summary when
its text is gone, when it matches a different number of lines than it states,
or when a test reached one of its points. The exclusions in force are given
below.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Reason
   * - ``cpr_csr.sv``
     - ``property p_apb_stable``
     - Verilator puts a line counter on a named property declaration and
       never increments it, whether the property holds or fails. The property
       is checked by ``a_apb_stable``.
   * - ``cpr_csr.sv``
     - ``default`` arm of the counter decoder
     - The counter block is selected only with address bits 1:0 zero, so
       its offset is 0x0, 0x4, 0x8 or 0xC, each with its own arm.
   * - ``cpr_gbuf_age.sv``
     - ``upper_mask()``
     - The function only sets the constant ``UPPER`` during elaboration,
       so no simulated cycle runs it.
   * - ``cpr_gbuf.sv``
     - Saturation of the wait counter, age violation flag
     - Checker state of ``a_wait_bound`` and ``a_oldest_first``. Each is
       reached only when its assertion fails.

The saturation of the stall counter, the checker state of
``a_no_lost_return``, was excluded on the same grounds until the top-level
modes were measured. The tests that start from random flop values
(``+verilator+rand+reset+2``) reach it in their first cycles, before the
registered reset has reached the counter and while assertions are still off,
so it is no longer excluded. The other default arms of the register decoder
in ``cpr_csr`` are not excluded. An APB access to an unused offset inside the error-log or ring
block reaches them.

4 Results
=========

The figures below were measured by ``make coverage`` on the unit and core
testbenches while the top-level testbench was still being brought up, so the
top-level tests (``test-top``, ``test-reduced``) are not in them and
``cpr_npu.sv`` is not measured. They are refreshed from
``$(BUILD)/coverage/summary.txt`` with each change of the RTL. Each cell gives
the percentage and, in parentheses, covered points over points after the
exclusions.

The rows csr, cmd, dma and gbuf were measured again after the
command-processor tests for a malformed JOB, an unsupported TMU command,
fetch errors in a queued job and on a first beat, and a fetch pointer load
were added, by the partial run below. The partial run fails as a whole,
because it leaves the other files unmeasured and no cover point exists, but
its per-unit figures are complete for the testbenches it ran. The other rows
and the total are from the earlier full run of the unit and core
testbenches.

.. code-block:: sh

   make coverage COV_UNITS="cmd cmddec csr gbuf dma" COV_CORE= COV_TOP= \
     COV_MODES= COV_RED=

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Line
     - Branch
     - Measured by
   * - csr
     - ``cpr_csr``
     - 95.7 (45/47)
     - 97.6 (41/42)
     - ``test-unit-csr``
   * - cmd
     - ``cpr_cmd*``
     - 97.2 (103/106)
     - 99.5 (193/194)
     - ``test-unit-cmd``, ``test-unit-cmddec``
   * - cmd, own testbench
     - ``cpr_cmd*``
     - 93.4 (99/106)
     - 95.9 (186/194)
     - ``test-unit-cmd``
   * - dma
     - ``cpr_dma*``
     - 100.0 (99/99)
     - 99.5 (195/196)
     - ``test-unit-dma``
   * - gbuf
     - ``cpr_gbuf*``
     - 100.0 (38/38)
     - 100.0 (19/19)
     - ``test-unit-gbuf``
   * - ram
     - ``cpr_ram_sp``, ``cpr_ram_1r1w``
     - 100.0 (9/9)
     - 100.0 (16/16)
     - ``test-unit-ram``
   * - fifo
     - ``cpr_fifo``
     - 100.0 (8/8)
     - 100.0 (10/10)
     - ``test-unit-fifo``
   * - mpa
     - ``cpr_mpa*``, ``cpr_core``
     - 100.0 (72/72)
     - 100.0 (154/154)
     - ``test-unit-core``
   * - acc
     - ``cpr_acc*``
     - 93.3 (42/45)
     - 94.9 (74/78)
     - ``test-unit-acc``, ``test-unit-core``
   * - ppa
     - ``cpr_ppa*``
     - 98.2 (54/55)
     - 98.6 (71/72)
     - ``test-unit-acc``, ``test-unit-core``
   * - Total
     - 
     - 96.2 (456/474)
     - 97.1 (743/765)
     - 

``cpr_core``, ``cpr_cmd`` and ``cpr_cmd_queues`` hold only instances and
continuous assignments without conditions, so they have no points. The
packages have none either. No cover property or covergroup exists yet, so the
cover-point part of the requirement is not met.

5 Uncovered Regions
===================

The uncovered points of each unit are listed below with the test that would
reach them. ``$(BUILD)/coverage/uncovered.txt`` lists every point.

.. list-table::
   :header-rows: 1

   * - Unit
     - Code
     - Test that would reach it
   * - csr
     - ``default`` arms of the error-log and ring decoders
     - Read and write an unused offset inside each block (error log
       offset 0xC, ring offset 0x1C) and expect ``PSLVERR`` with read data
       zero.
   * - csr
     - ``i_pstrb[0]`` clear on a write of ``R_BASE_HI``
     - Write ``R_BASE_HI`` with byte 0 disabled and expect the register to
       keep its value.
   * - cmd
     - The three arms of ``tile_words`` in ``cpr_cmd_decode``
     - The function is entered over 190,000 times in ``test-unit-cmddec``
       with MXINT8, MXINT4 and FI32 operands, yet each ``return`` arm counts
       zero. The cause in the simulator's counting has not been analysed.
   * - cmd
     - ``ERR_UNSUPPORTED`` arm of the cause of an abort at a job's first
       command (``cpr_cmd_issue.sv``)
     - Believed unreachable, because a job's first command is a JOB and a
       JOB is never unsupported. Not excluded, since this was found by
       reading only.
   * - dma
     - Read and write errors in the same cycle
     - An AXI read error and a write error response in one cycle. Expect
       both to be reported, in turn.
   * - acc
     - Push and pop of the drain queue in one cycle (``queue_op`` 2'b11),
       push with one entry queued
     - Back-to-back commands whose second result arrives while the first
       drains with the output stalled. Expect results in order.
   * - acc
     - Masked result in the lane (``mask4_r``)
     - A masked row in FI32 output. Expect ``FI32_MASK``.
   * - ppa
     - Empty block key in ``key_block_exp``, masked element
     - Requantize a row whose block holds only masked or zero elements.
       Expect the empty block exponent and ``ELEM_MIN`` for masked
       elements.

6 Limitations
=============

Only code that a build elaborates is counted. A generate branch for a
parameter value that no testbench uses has no counter, and a structural
module has no point. Verilator counts no toggle or expression coverage here,
and the second simulator counts no coverage at all.
