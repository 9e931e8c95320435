.. ============================================================================
.. coverage.rst  Line and branch coverage of the RTL
.. ============================================================================

#############
Code Coverage
#############

1 Design
========

Line and branch coverage of the RTL is measured with Verilator, because the
second simulator counts no coverage. Every testbench of ``make test`` that
Verilator runs is built with ``--coverage-line --coverage-user``, so a single
run of ``make test`` gives both the verdict of each test and its counts. The
counts of the tests that pass are merged with ``verilator_coverage`` and
reduced to the files under ``rtl/``. The testbenches, the bus models and the
macro models are not counted. The tests of the second simulator
(``test-top-sim2``) count nothing.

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
any test of the full or the reduced top-level build reached it. The summary
also reads the names of the cover points from the tables of the test plan's
section 2, and fails on a name that is missing from the counts or was not
reached.

2 Running
=========

2.1 Counts of make test
-----------------------

The unit testbenches, the core and function-stage testbenches and the full
and reduced top-level testbenches are built with the coverage counters in
``make test``, with the same sources, top modules and C++ optimization as
without them (``-O0``). Each test passes
``+verilator+coverage+file+`` to the simulator, so that it writes its counts
to a file of its own. The test runner (``dv/bin/run_test``) judges the test
as before and then keeps or sets aside its counts, as given below. Tests run
in parallel write to different files.

.. list-table::
   :header-rows: 1

   * - Result of the test
     - Files left in ``$(BUILD)/coverage/dat``
   * - Pass, or pass of a known issue
     - ``<test>.dat`` with the counts, ``<test>.deps`` with the sources of
       its build
   * - Pass without counts
     - ``<test>.missing`` with the reason
   * - Fail, or fail of a known issue
     - ``<test>.missing`` with the reason, and its counts, if any, as
       ``<test>.failed``

A test is named as in its log line (``unit-<unit>``, ``unit-reduced-<unit>``,
``unit-cmd-ferr-twice``, ``core_*``, ``func_*``, ``ppa_core_*``,
``top-<case>``, ``top-<case>--<mode>``, ``reduced-<case>`` and
``reduced-<case>--<mode>``). A failed test fails ``make test`` exactly as
without the counters, and a known issue (``KNOWN_FAIL``) does not. The files of
a test are removed when it starts again.

The long top-level runs outside CI (``lut-mape-rtl``, ``perf-mac``,
``perf-bus``, ``perf-rows`` and ``layer-top``) run an optimized build of the
top-level testbench without counters, so they leave no counts and are not part
of the summary.

2.2 Summary
-----------

``make coverage-check`` runs after ``make test`` and simulates nothing. It
takes the names of every Verilator test of the case lists (``UNITS``,
``UNITS_RED``, ``unit-cmd-ferr-twice``, the ``core_*``, ``func_*`` and
``ppa_core_*`` cases, ``TOP_CASES``, ``TOP_MODES``, ``RED_CASES`` and
``RED_MODES``, those of the includes in ``dv/tests/mk`` among them), merges the
counts of those that passed into ``merged.dat``, and writes the reports. It
fails on any of the following.

* A test of the lists that left neither counts nor a reason, or one whose
  reason is not a known issue
* A counts file, exclusion or line of the tool's report that cannot be read,
  or a missing exclusion file or test plan
* A merge that holds no point of ``rtl/``
* An RTL file of ``rtl/cpr_npu.f`` or ``rtl/cpr_npu_reduced.f`` that no
  passing test measured
* A design or testbench source newer than the counts of a test built from it
* An exclusion whose text is gone, that matches a different number of lines
  than it states, or whose point a test reached
* A cover point of the testbenches or of the test plan that was not reached
* Line or branch points of ``rtl/`` below the target (``COV_TARGET``, 90 %)

``make coverage`` empties the counts folder, runs ``test-units``,
``test-top`` and ``test-reduced`` with ``-k``, then the summary. The commands
below give the whole measurement, in CI and outside it.

.. code-block:: sh

   make -j"$(nproc)" test && make coverage-check
   make coverage COV_JOBS=2 NPROC=2

The variables that control the run are given below.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``COVERAGE``
     - 1
     - Coverage counters in the Verilator testbenches. With 0 the tests
       write no counts, and ``make coverage-check`` fails. The mutant
       copies of ``make mutants`` are built with 0.
   * - ``COV_TARGET``
     - 90
     - Target in percent, the specification's
   * - ``COV_JOBS``
     - ``NPROC``
     - Parallel builds and tests of ``make coverage``

The outputs are written to ``$(BUILD)/coverage`` as listed below.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dat/<test>.dat``, ``.deps``, ``.missing``, ``.failed``
     - Counts of one test and the files of section 2.1
   * - ``merged.dat``
     - All passing tests, testbench included
   * - ``rtl.dat``
     - RTL points folded over instances, exclusions removed
   * - ``summary.txt``
     - Per-unit and per-file tables, uncovered regions, exclusions, cover
       points, tests not merged and the verdict
   * - ``uncovered.txt``
     - Every uncovered point, grouped into regions
   * - ``annotated/``
     - Each RTL file with the count of every line, ``%`` marking a line
       with an uncovered point

``dv/coverage/summarize.py`` writes the tables. It stops on any line of a
counts file, of the exclusions or of the tool's report that it cannot parse.
It checks its totals against ``verilator_coverage --report summary`` of
``rtl.dat`` and stops if they differ.

2.3 Cost of the Counters
------------------------

The counters make the Verilator builds and runs slower, by about 1.2 times
for the full-size top-level build and 1.2 to 1.4 times for its runs
(``make top-case-mm_k1``, ``top-case-mm_k32`` and
``top-mode-rand_s1--backpressure``). These ratios were measured on commit
1fb12b8, on one build with and without ``--coverage-line --coverage-user``.
The time of the whole CI run, counters included, is given in the README,
section 5.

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
     - Saturation of the wait counter
     - Checker state of ``a_wait_bound``, reached only when the assertion
       fails.

The saturation of the stall counter, the checker state of
``a_no_lost_return``, and the age-violation flag of ``cpr_gbuf`` are not
excluded, although they are checker state. The top-level modes that start
from random flop values (``+verilator+rand+reset+2``) can reach them in their
first cycles, before the registered reset has reached them and while the
assertions are still off. Whether they do depends on those random values.
The stall counter's saturation (``end else if (stall_r[k] != '1) begin``) is
reached in some runs and not in others, and it counts as uncovered in a run
that misses it. The other default arms of the register decoder in
``cpr_csr`` are not excluded either, because an APB access to an unused
offset inside the error-log or ring block reaches them.

4 Results
=========

The figures below were measured by ``make test`` and ``make
coverage-check`` in ``.ci/run`` on commit 794175d. Each cell of the table
below gives the percentage and, in parentheses, covered points over points
after the exclusions, with every test merged and with the unit's own
testbench alone.

.. table:: Coverage by unit (make coverage-check)

   =====  =====  ================  ================  ===================  =====================  ======================================================
   Unit   Files  Line              Branch            Line, own testbench  Branch, own testbench  Own testbench
   =====  =====  ================  ================  ===================  =====================  ======================================================
   csr    1      98.3 (57/58)      100.0 (50/50)     96.6 (56/58)         100.0 (50/50)          test-unit-csr
   cmd    12     100.0 (152/152)   99.3 (290/292)    98.7 (150/152)       96.6 (282/292)         test-unit-cmd
   dma    10     100.0 (102/102)   99.5 (213/214)    100.0 (102/102)      99.5 (213/214)         test-unit-dma
   gbuf   4      100.0 (40/40)     96.0 (24/25)      100.0 (40/40)        92.0 (23/25)           test-unit-gbuf
   fp8    2      100.0 (5/5)       100.0 (10/10)     100.0 (5/5)          100.0 (10/10)          test-unit-core
   ram    2      100.0 (9/9)       100.0 (16/16)     100.0 (9/9)          100.0 (16/16)          test-unit-ram
   fifo   1      100.0 (12/12)     100.0 (14/14)     100.0 (12/12)        100.0 (14/14)          test-unit-fifo
   mpa    10     100.0 (108/108)   99.6 (231/232)    100.0 (108/108)      97.8 (227/232)         test-unit-core
   acc    4      100.0 (77/77)     98.0 (147/150)    94.8 (73/77)         94.0 (141/150)         test-unit-acc
   ppa    16     97.4 (299/307)    98.3 (401/408)    87.3 (268/307)       86.3 (352/408)         test-unit-acc, test-unit-requant, test-unit-ppacore
   red    4      100.0 (107/107)   98.5 (128/130)    100.0 (107/107)      96.2 (125/130)         test-unit-red
   tmu    4      97.6 (83/85)      100.0 (146/146)   97.6 (83/85)         99.3 (145/146)         test-unit-tmu
   lut    5      96.2 (100/104)    100.0 (70/70)     96.2 (100/104)       98.6 (69/70)           test-unit-lut
   top    1      100.0 (1/1)       -                 100.0 (1/1)          -                      test-top, test-reduced
   Total  79     98.7 (1152/1167)  99.0 (1740/1757)
   =====  =====  ================  ================  ===================  =====================  ======================================================

Both totals meet the specification's 90 %. The summary named 391 tests and
merged 389. ``core_rate_k2`` and ``core_rate_k2_fp8``, known issues, failed
as expected and their counts are not merged. All 72 cover points of the testbenches and all 72 of the
test plan were reached. ``cpr_cmd_queues`` holds only instances and
continuous assignments without conditions, so it has no points, and the
packages have none either. The gbuf branch that was not reached is the
stall counter's saturation of section 3.

5 Uncovered Regions
===================

The largest uncovered regions of each unit after merging every test are
listed below, with the test that would reach them where it is known. They
were taken from ``summary.txt`` of the coverage run of commit a818a86 and
are named here by their source text, which stands in the files now. A
region whose code has left the files since is not listed.
``$(BUILD)/coverage/uncovered.txt`` of a run lists every point. The regions
marked not analysed were found by the summary only.

.. list-table:: Uncovered regions (make coverage-check, commit a818a86)
   :header-rows: 1
   :widths: 8 42 50

   * - Unit
     - Code
     - Test that would reach it
   * - csr
     - ``default: read_hit = 1'b0;`` of a register-block decoder, and
       ``i_pstrb[0]`` clear in ``ring_base_r[r][AXI_ADDR_W-1:32] <=
       i_pstrb[0] ? ...`` (``cpr_csr.sv``)
     - An APB access to an unused offset inside the block, and a write of
       ``R_BASE_HI`` with byte 0 disabled that must keep the register.
   * - cmd
     - ``ERR_UNSUPPORTED`` arm of ``abort_entry.cause = i_malformed ?
       ERR_MALFORMED : ERR_UNSUPPORTED;``, twice (``cpr_cmd_issue.sv``)
     - Believed unreachable, because this build carries every command
       class and no well-formed command is unsupported. Not excluded, since
       this was found by reading only.
   * - dma
     - ``if (rd_err_valid && wr_err_valid)`` (``cpr_dma.sv``)
     - An AXI read error and a write error response in one cycle. Expect
       both to be reported, in turn.
   * - acc
     - ``if (queue_valid_r[0])`` of the drain queue's push and
       ``queue_buf_r[0] <= queue_valid_r[1] ? ...`` of push and pop in one
       cycle (``cpr_acc.sv``)
     - Back-to-back commands whose second result arrives while the first
       drains with the output stalled. Expect results in order.
   * - ppa
     - ``FUNC_EXP:`` to ``default:`` arms of ``words_of`` in
       ``cpr_ppa_tload.sv``
     - The function runs in every table load, yet each ``return`` arm
       counts zero. The cause in the simulator's counting has not been
       analysed.
   * - ppa
     - ``if (skip_busy_r && skip_left_r != '0)`` and ``end else if
       (skip_busy_r)`` (skip of input words) and ``VEC_OFF: return off;``
       in ``cpr_ppa_in.sv``, and the sign of the bias in the lead count
       (``bias_b_lead = bias_b[OP_W-1] ? ...``) in ``cpr_ppa_lane.sv``
     - Not analysed.
   * - mpa
     - ``if (!setup_wait)`` in ``cpr_mpa_seq.sv``
     - Not analysed.
   * - red
     - Lane-limit branch ``if (2 * g + q < int'(FI32_PER_WORD))`` in
       ``cpr_red_word.sv``
     - Not analysed. It may belong to a build size that no testbench
       uses.
   * - tmu
     - ``end else if (sum > 9'sd127)`` in ``cpr_tmu_rmw.sv``
     - A V append whose requantized block exponent would pass 127.
   * - lut
     - Rounding carry, ``if (carry_out)`` and ``end else if (carry_out)``
       in ``cpr_lut_round.sv``
     - A table value whose rounding carries out of the fraction. Not
       analysed further.

6 Limitations
=============

Only code that a build elaborates is counted. A generate branch for a
parameter value that no testbench uses has no counter, and a structural
module has no point. Verilator counts no toggle or expression coverage here,
and the second simulator counts no coverage at all.
