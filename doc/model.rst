.. ============================================================================
.. model.rst  Protocol models of the command issue and sync
.. ============================================================================

===============
Protocol Models
===============

1 Design
========

Two Murphi models check the protocols of cpr_cmd ahead of its RTL. The
command issue model (``model/cmd_issue.m``) holds the issue stage, the region
scoreboard, the tag table, the engine queues and the abort drain of
Cupar-NPU Architecture, sections 4.2 to 4.4. The sync model
(``model/sync.m``) holds two NPUs that exchange SIGNAL and WAIT over their
sync ports, as in Cupar-NPU Architecture, section 8. Both are run by
``make -f model/model.mk model`` with rumur outside CI. Each run must end in
under five minutes, and a run that does not is cut down. The decisions of
section 5 are carried into the Cupar-NPU Interface Specification.

Both models are written at the smallest size at which requests collide.
Fields that hold nothing (a free tag, an empty queue slot, an idle decode
register) are undefined, so that idle states are not told apart.

2 Command Issue Model
=====================

2.1 Structure
-------------

Every rule is one clock cycle of one block: the decoder, the issue stage,
one engine or job control. The design has no bypass between these blocks, so
an event seen by the issue stage in the cycle in which it happens is the
interleaving in which the event fires second. The state below is the RTL's,
except where marked as checker state.

.. list-table::
   :header-rows: 1

   * - State
     - Contents
   * - Decode register
     - Next command: class, read set, write set
   * - Tag table
     - Per tag: busy, command, phase (queued, started, read, written,
       released), job parity and FENCE mark (checker), expected and written
       versions (checker)
   * - Scoreboard
     - Per region: writer valid, writer tag, reader bit per tag
   * - Engine queues
     - DMA queue, core queue, TMU queue, each an ordered list of tags
   * - Job control
     - Running or draining, job parity
   * - gbuf and reference (checker)
     - Per region: version last written, version program order expects

The decoder chooses any legal command for the next slot. A load writes one
region, a store reads one, a core command reads any set and writes one
region, a TMU command reads one region and writes one, and FENCE and the end
of the job carry no regions.

The issue stage issues the command in the decode register when a tag is
free, its engine queue has room and the scoreboard finds no hazard. It then
takes the lowest free tag, sets the writer field of every region it writes
and its reader bit in every region it reads, and pushes the tag into the
queue. FENCE and the end of a job take no tag and pass when no tag is in use.

The DMA starts queued commands in order, keeps several started at once, and
holds each in its queue until completion. A core or the TMU pops its oldest
command when idle and runs one at a time. A started command performs its
reads, then its writes, then releases. Load, core and TMU commands complete
with their release, and a store completes later at its last write response.
Release clears the writer field of every region held by the tag and its
reader bit in every region.

In the abort configuration an abort may come in any cycle of a running job.
Issue stops, the decode register is dropped, and every command that has not
started is removed from its queue, its regions are cleared through the
release path and its tag is freed. Started commands may stop with accesses
left undone (a tile boundary), and they release and complete normally. The
job ends when no tag is in use, and the next job starts from whatever the
aborted job wrote.

2.2 Sizes
---------

The sizes of the model are compared with the design's below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Design
     - Model
   * - Tags
     - 16
     - 3 (2 for the liveness runs)
   * - Regions
     - 32 and the table region
     - 2
   * - DMA queue
     - 4
     - 2
   * - Core queues
     - 2 each, two cores
     - 1, one core
   * - TMU queue
     - 2
     - 1
   * - gbuf value per region
     - data
     - version modulo 2

2.3 Checks
----------

The checks below are made in every state or at the event named.

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
     - Fails when
   * - Ownership
     - Invariant
     - Two tags that hold regions conflict on one (a writer with any other
       reader or writer)
   * - Scoreboard matches the tags
     - Invariant
     - A writer field or reader bit differs from the commands holding regions
   * - Queued tag in its queue
     - Invariant
     - A queued command is missing from its engine queue
   * - Data
     - gbuf read
     - A read does not see the version of the latest earlier writer in
       program order
   * - Order
     - End of job
     - A region does not hold its last writer's version
   * - FENCE
     - Issue
     - A command issues while a command ahead of a FENCE is still in use
   * - Job boundary
     - Every access and tag free
     - A command of an earlier job reads, writes or frees its tag
   * - No tag leak
     - Tag free, end of job
     - A freed tag still holds a region, or the scoreboard or a queue is not
       empty at the end of a job
   * - Deadlock
     - Every state
     - No rule can fire (rumur's stuck detection)
   * - Every job ends
     - Liveness (2 tags)
     - Some state cannot reach the start of a next job

3 Sync Model
============

3.1 Structure
-------------

The two NPUs share one clock, and each rule firing is one cycle of both NPUs
with at most one event from a host or an engine: a job posted to a ring, the
end of a WORK command, a host abort, or a reset. A transfer on a sync port is
a message to the receiving NPU, and the receiver rejects one that its state
does not expect.

.. list-table::
   :header-rows: 1

   * - State per NPU
     - Contents
   * - Outbound port
     - Queue of two signals, request high while not empty and out of reset
   * - Inbound port
     - Counter per sync ID, overflow flag, acknowledge high out of reset
   * - Rings
     - Jobs posted and jobs taken per ring, round-robin pointer
   * - Running job
     - Ring, job, command index, WORK in progress, abort pending
   * - Checker state
     - Signals issued, delivered and lost per ID, and per counter the
       sending job and the WORK state of every signal counted

Within a cycle the ports transfer first, then the issue stage runs one
command, then job control ends or starts a job, and the counters take
count + increment - decrement. SIGNAL issues once the job's earlier commands
have completed and the outbound queue has room, and the job may end with its
signal still queued. WAIT issues when the counter of its ID is non-zero and
decrements it. An abort stops issue, and the job ends once its WORK has
completed, leaving the counters and the outbound queue as they are. Reset
empties the queue and the counters, and an NPU in reset drives neither
request nor acknowledge.

3.2 Programs
------------

Both NPUs run the same program, made of job pairs in which each job signals
its partner and then waits for it. Client P uses sync ID 0 and runs WORK,
SIGNAL, WAIT. Client Q uses ID 1 and runs SIGNAL, SIGNAL, WAIT, WAIT, so that
a signal can arrive in the cycle in which a WAIT decrements the same counter.

The signal-only configurations give the two NPUs different programs, made of
jobs that only signal (WORK, SIGNAL) and jobs that only wait (WAIT, WORK).
Pair 0 is a waiting job on NPU 0 and a signalling job on NPU 1, on ID 0, and
pair 1 is the same with the NPUs swapped, on ID 1. NPU 0 posts its pair 0
job and then its pair 1 job on ring 0, and ring 1 holds a job without sync.

The configurations below differ in the programs, the events allowed, and one
design choice.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Ring 0
     - Ring 1
     - Events
   * - sync
     - P, then Q
     - a job of one WORK
     - post, WORK end
   * - sync_bypass
     - as sync, WAIT sees an increment of its own cycle
     - as sync
     - as sync
   * - sync_faults
     - as sync
     - as sync
     - as sync, and host abort on either NPU, NPU 1 held in reset
   * - sync_cross
     - P
     - Q
     - post, WORK end
   * - sync_signal_only
     - signal-only programs, pair 0 then pair 1 on both NPUs
     - a job of one WORK
     - post, WORK end
   * - sync_signal_cross
     - signal-only programs, on NPU 1 its waiting job (pair 1) alone
     - on NPU 1 its signalling job (pair 0)
     - post, WORK end

3.3 Sizes
---------

The sizes of the model are compared with the design's below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Design
     - Model
   * - NPUs
     - any, by peer number
     - 2
   * - Sync IDs
     - 16
     - 2
   * - Counter
     - 8 bits
     - 2 bits
   * - Outbound queue
     - small
     - 2
   * - Rings
     - 2
     - 2

3.4 Checks
----------

The checks below are made in every state or at the event named.

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
     - Fails when
   * - No loss or duplicate
     - Invariant
     - Signals issued differ from those queued, delivered and lost at reset,
       or signals delivered differ from those counted, consumed and cleared
       at reset
   * - Counter
     - Invariant
     - A counter differs from the signals received and not consumed
   * - No overflow
     - Invariant
     - A counter overflows
   * - Matching
     - WAIT
     - A WAIT passes without a signal, on the signal of another job pair, or
       on a signal sent before the WORK ahead of it ended
   * - Unexpected transfer
     - Transfer
     - A signal is accepted by an NPU in reset
   * - Empty counter
     - Counter update
     - A decrement of a zero counter
   * - Every job ends
     - Liveness
     - Some state cannot reach the end of every posted job with the outbound
       queues empty
   * - Collision reached
     - Cover
     - No cycle has an increment and a decrement of one counter

4 Results
=========

The configurations below were run once by ``make model`` on the release
commit, on an 8-core machine that the other release runs shared. A pass means that rumur found no error, and
sync_cross and sync_signal_cross pass only if the cross deadlock is found.

.. table:: Model runs (make model)

   ======================  ==========================  ==========  ============
   Configuration           Result                      States      Run time (s)
   ======================  ==========================  ==========  ============
   cmd_issue               pass                        3,706,528   40.3
   cmd_issue_abort         pass                        3,834,968   47.6
   cmd_issue_live          pass                        262,208     7.4
   cmd_issue_live_abort    pass                        271,784     6.9
   sync                    pass                        2,291       0.2
   sync_bypass             pass                        2,200       0.2
   sync_faults             pass                        50,199      2.3
   sync_cross              deadlock found as expected  462         0.1
   sync_signal_only        pass                        1,755       0.1
   sync_signal_cross       deadlock found as expected  443         0.0
   ======================  ==========================  ==========  ============

``make -f model/model.mk model-mutants`` plants the deliberate bugs below in
copies of the models, and each must be caught. On commit 9da95a1 all
nine were caught, in 56 s.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Planted bug
     - Caught by
   * - mut_fence_at_release
     - FENCE waits for release instead of completion
     - FENCE check
   * - mut_no_war_check
     - A write region is not checked against readers
     - Ownership
   * - mut_check_after_allocation
     - The hazard check sees the command's own reader bits
     - Deadlock
   * - mut_flush_keeps_regions
     - The abort flush frees tags without clearing their regions
     - Tag leak
   * - mut_drain_ends_early
     - The aborted job ends without waiting for its tags
     - Tag leak at end of job
   * - mut_lossy_counter
     - An increment wins over a decrement in the same cycle
     - Counter
   * - mut_signal_before_work
     - SIGNAL does not wait for the job's earlier commands
     - Matching
   * - mut_ack_in_reset
     - The inbound port acknowledges in reset
     - Unexpected transfer
   * - mut_abort_waits_queue
     - An aborted job waits for its outbound queue to drain
     - Every job ends

5 Decisions
===========

Writing the models required the decisions below. Each is a rule for the RTL
and its testbench.

.. list-table::
   :header-rows: 1

   * - No.
     - Decision
     - Reason
   * - D1
     - The hazard check and the allocation are in one issue cycle. The check
       reads the registered scoreboard, and the allocation is written at the
       end of that cycle.
     - The next command is checked against a state that holds the previous
       one's allocation, so back-to-back commands need no bypass.
   * - D2
     - Release, completion and queue pops take effect in the issue stage one
       cycle after they happen. A tag freed in cycle n is allocated in cycle
       n + 1 at the earliest, and a queue slot freed in cycle n is used in
       n + 1.
     - No bypass is needed, and the model checks every relative timing.
   * - D3
     - A command that reads and writes one region (in-place post-process,
       accumulator preload) is checked against the state before its own
       allocation and issues. Its engine reads the region before writing it.
     - Checked against its own allocation, such a command waits for itself
       forever (mut_check_after_allocation).
   * - D4
     - A DMA command keeps its queue slot until completion, since the slot
       holds its burst counts. A core or the TMU frees its slot when it
       starts the command and runs one command at a time.
     - Started DMA commands overlap and release in any order.
   * - D5
     - Release clears, in one cycle, every writer field equal to the tag and
       the tag's reader bit in every region. Several engines may release in
       one cycle.
     - Release by tag needs no record of the regions in the engine.
   * - D6
     - FENCE and the end of a job take no tag and wait until no tag is in
       use.
     - Completion never precedes release, so "every earlier command
       completed" is "no tag in use".
   * - D7
     - In the abort cycle, issue stops, the decode register is dropped, and
       every command not yet started is removed with its regions cleared and
       its tag freed, in that cycle. A command that starts in the same cycle
       counts as started.
     - A removed command never accessed the gbuf, so releasing it is safe,
       and the scoreboard is never cleared by force.
   * - D8
     - The two NPUs' sync ports are in one clock domain. A transfer is a
       cycle with request and acknowledge high, and acknowledge is high
       whenever the NPU is out of reset.
     - A peer on another clock needs a bridge outside the NPU.
   * - D9
     - WAIT reads the registered counter, so a signal that arrives in cycle
       n satisfies a WAIT from cycle n + 1. The counter's next value is
       count + increment - decrement, so a collision leaves it unchanged.
     - Both choices were checked free of loss (sync and sync_bypass). The
       registered one keeps the port input off the issue path for one cycle
       of latency.
   * - D10
     - SIGNAL is pushed into the outbound queue only when the queue has room
       by its registered count, and it waits for the completion of every
       earlier command of its job. The job may end with its signal queued.
     - The queue is outside the job.
   * - D11
     - An abort does not wait for the outbound queue, and it leaves the
       counters and the queue unchanged.
     - A signal to a peer held in reset would keep the abort from ending
       (mut_abort_waits_queue).
   * - D12
     - At reset the outbound queue and the counters are cleared, and an NPU
       in reset drives neither request nor acknowledge.
     - Signals lost at reset are the only loss allowed.
   * - D13
     - Software rule: every job that contains WAIT, and every job that
       signals a WAIT of a peer, is posted on one designated ring of each
       NPU, in the same order on every peer.
     - Without it two clients deadlock across the rings (sync_cross, F1),
       and so do a waiting job and a job that only signals it
       (sync_signal_cross, F11). With it, sync, sync_bypass, sync_faults
       and sync_signal_only end every job.

6 Findings and Test Cases to Add
================================

No configuration of the design failed except the expected cross
deadlock. The counterexamples below, the expected one and those of the
mutants, are each a test to add. Regions and IDs are numbered as in the
models.

.. list-table::
   :header-rows: 1

   * - No.
     - Source
     - Stimulus
     - What went wrong, and what the test checks
   * - F1
     - sync_cross
     - Client P posts its job on ring 0 of NPU A, client Q posts its job on
       ring 1 of NPU B, both before the partner job. Each job runs WORK,
       SIGNAL to its partner, WAIT.
     - A runs P and waits for B's P, while B runs Q and waits for A's Q, and
       round robin never reaches the partner job. Test with two NPUs: the
       same programs under rule D13 end, and without it a host abort ends
       the stuck jobs.
   * - F2
     - mut_fence_at_release
     - A store of region 1, FENCE, then a load of region 0, with the store's
       write response held back.
     - The load issued after the store's last gbuf read but before its write
       response. Test: store, FENCE, load of the same memory with a delayed
       B response, and the load must wait for the response.
   * - F3
     - mut_no_war_check
     - A TMATMUL reading region 1 and writing region 0 waits in the core
       queue, then a load of region 1.
     - The load issued and could overwrite the operand before it was read.
       Test: the load must wait for the TMATMUL's release.
   * - F4
     - mut_check_after_allocation
     - A core command that reads and writes region 0.
     - It never issued. Test: an in-place post-process and an accumulator
       preload each issue at once.
   * - F5
     - mut_flush_keeps_regions
     - A load of region 1 is queued, then the job is aborted.
     - The removed command's tag was freed while the scoreboard still named
       it as writer. Test: abort with queued commands, then a next job that
       uses the same regions must run, and the scoreboard must be empty at
       the end of the aborted job.
   * - F6
     - mut_drain_ends_early
     - A load of region 0 starts, a TMU command reading region 0 waits in
       the decode register, then the job is aborted.
     - The aborted job ended while the load was in flight. Test as in design
       review finding R2: AXI error in the middle of a load, next job writes
       the same region first.
   * - F7
     - mut_lossy_counter
     - Client Q's two signals reach the peer in consecutive cycles while its
       first WAIT is pending.
     - The decrement was lost when the second signal arrived in the same
       cycle. Test: two back-to-back signals on one ID with a WAIT pending,
       then read the counter over APB.
   * - F8
     - mut_signal_before_work
     - Client P's SIGNAL follows a WORK that has not ended.
     - The peer's WAIT passed before the work ahead of the signal had ended.
       Test: SIGNAL behind a long store, and the peer must not see the
       signal before the store's last write response.
   * - F9
     - mut_ack_in_reset
     - NPU B is held in reset while NPU A signals it.
     - The signal was accepted in reset. Test: acknowledge stays low in
       reset, and A's request stays high with the signal queued.
   * - F10
     - mut_abort_waits_queue
     - NPU B is in reset, NPU A's job has queued a signal to B, and the host
       aborts A's job.
     - The abort never ended. Test: design review finding R5, abort of a
       job whose signal waits for a peer in reset.
   * - F11
     - sync_signal_cross
     - NPU 0 posts a job without sync on ring 1, then its waiting job
       (pair 0) and its signalling job (pair 1) on ring 0. NPU 1 posts its
       waiting job (pair 1) on ring 0 and its signalling job (pair 0) on
       ring 1, and starts the waiting job first.
     - NPU 1 waits for NPU 0's pair 1 signal, which NPU 0 sends only after
       its pair 0 WAIT, which waits for the signalling job behind NPU 1's
       running job. Test with two NPUs: a job that only signals, posted off
       the designated ring, never starts while the waiting job runs, and
       the same program under rule D13 ends.

The point below was found by reasoning while writing the models and is not
checked by them. F11, found the same way, is checked by the signal-only
configurations.

.. list-table::
   :header-rows: 1

   * - No.
     - Finding
   * - F12
     - After an abort, a signal of the aborted pair can still arrive, because
       the queue is outside the job and the counters are kept. The host must
       zero the counters of both peers only after both jobs have ended and
       both outbound queues are empty, so an outbound-queue-empty status bit
       is needed in the register map. The fault configuration uses a
       separate ID for each pair, so it never consumes such a signal.

7 What the Models Leave Out
===========================

The command issue model leaves out the items below.

* System memory. Store data and its ordering against later loads are seen
  only through completion and the FENCE check.
* More than two regions, the table region, and command region sets wider
  than those of section 2.1.
* The second core, the fetcher, the rings and the SYNC commands (which are in
  the sync model).
* Accesses spread over time inside one command. A command reads all its
  regions in one step and writes them in one step, which covers every
  timing of each single access.
* Engine-internal overlap, such as a core starting its next command before
  the previous one releases.
* The liveness property at three tags, which would run past five minutes.
  Every rule except decode moves a tag's phase or the job forward, and
  decode fires only into an empty register, so once the end of the job is
  decoded every path reaches the next job or a stuck state. The three-tag
  runs therefore rely on stuck detection, and the property itself is proven
  at two tags.

The sync model leaves out the items below.

* More than two sync IDs and counters wider than two bits. Overflow is not
  reached by the programs, so its logging is not exercised.
* Release from reset. NPU 1 stays in reset once reset, and NPU 0 is not
  reset, the two being symmetric.
* Counter writes over APB and the host's recovery after an abort (F12).
* Two host or engine events in one cycle.
* Sync IDs reused by two job pairs, and jobs that only signal or only wait
  together with host aborts and resets.

8 Running
=========

The models need the rumur package, a C compiler and bc. The command below
runs every configuration and prints the states explored and the run time of
each. It fails on any error, invariant or liveness violation, deadlock, run
past five minutes, or missing tool.

.. code-block:: sh

   make -f model/model.mk model
   make -f model/model.mk model-mutants

The generated C, binaries and logs go to ``$(BUILD_DIR)/model`` (default
``../build/model``). The verifiers are compiled with ``-O2 -mcx16``.
