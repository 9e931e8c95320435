-- ============================================================================
-- sync.m  SIGNAL and WAIT exchange between two NPUs
-- ============================================================================
--
-- Both NPUs share one clock, and each firing of "cycle" is one clock cycle of
-- the whole system with at most one event from the hosts or engines. A
-- transfer on a sync port is a message to the receiving NPU, and receive()
-- rejects one that its state does not expect. Signals carry the number of
-- the job pair that sent them and whether the work before them had ended,
-- which only the checks read.

-- ============================================================================
-- Sizes and configuration
-- ============================================================================

const
  NUM_IDS         : 2;
  NUM_RINGS       : 2;
  OQ_DEPTH        : 2;
  COUNT_MAX       : 3;
  MAX_JOBS        : 2;
  MAX_CMDS        : 4;
  MAX_SIGNALS     : 3;

  -- jobs with WAIT on ring 0 only, in the same order on both NPUs
  DESIGNATED_RING : true;
  -- WAIT sees an increment that arrives in its own cycle
  WAIT_BYPASS     : false;
  -- host abort on either NPU, NPU 1 held in reset
  FAULTS          : false;
  -- programs of jobs that only signal and jobs that only wait
  SIGNAL_ONLY     : false;
  -- jobs that only signal follow the designated ring too
  SIGNAL_RING     : true;

type
  npu_t      : 0..1;
  id_t       : 0..NUM_IDS-1;
  ring_t     : 0..NUM_RINGS-1;
  count_t    : 0..COUNT_MAX;
  oq_slot_t  : 0..OQ_DEPTH-1;
  oq_count_t : 0..OQ_DEPTH;
  jobs_t     : 0..MAX_JOBS;
  job_t      : 0..MAX_JOBS-1;
  pc_t       : 0..MAX_CMDS;
  pair_t     : 0..1;
  signals_t  : 0..MAX_SIGNALS;

  op_t      : enum { WORK, SIGNAL, WAIT };
  kind_t    : enum { JOB_WORK, JOB_P, JOB_Q, JOB_SIGNAL, JOB_WAIT };
  event_t   : enum { EV_NONE, EV_POST_RING0, EV_POST_RING1, EV_WORK_DONE,
                     EV_ABORT, EV_RESET };

  command_t : record
    op : op_t;
    id : id_t;
  end;

  signal_t : record
    id         : id_t;
    pair       : pair_t;
    after_work : boolean;
  end;

  npu_state_t : record
    in_reset  : boolean;

    -- outbound port
    oq        : array [oq_slot_t] of signal_t;
    oq_count  : oq_count_t;

    -- inbound port
    counter   : array [id_t] of count_t;
    overflow  : boolean;

    -- rings and job control
    posted    : array [ring_t] of jobs_t;
    taken     : array [ring_t] of jobs_t;
    rr        : ring_t;
    running   : boolean;
    ring      : ring_t;
    job       : job_t;
    pc        : pc_t;
    work_busy : boolean;
    aborting  : boolean;
  end;

  -- checker state for one NPU's inbound counters
  inbox_t : record
    pair     : array [0..COUNT_MAX] of pair_t;
    after    : array [0..COUNT_MAX] of boolean;
    len      : 0..COUNT_MAX+1;
    consumed : signals_t;
    dropped  : signals_t;
  end;

var
  npu       : array [npu_t] of npu_state_t;

  -- checker state
  issued    : array [npu_t] of array [id_t] of signals_t;
  delivered : array [npu_t] of array [id_t] of signals_t;
  lost      : array [npu_t] of array [id_t] of signals_t;
  inbox     : array [npu_t] of array [id_t] of inbox_t;
  collision : boolean;
  work_done : array [npu_t] of boolean;

-- ============================================================================
-- Programs
-- ============================================================================

-- Each job of a pair signals its partner on the peer and waits for it.
-- Client P uses sync ID 0 and runs WORK, SIGNAL, WAIT. Client Q uses ID 1
-- and runs SIGNAL, SIGNAL, WAIT, WAIT, so that a signal can arrive in the
-- cycle in which a WAIT decrements the same counter. With the designated
-- ring, both NPUs post P then Q on ring 0 and ring 1 holds a job without
-- sync. Without it, P posts on ring 0 and Q on ring 1.
--
-- With SIGNAL_ONLY the two NPUs differ. Pair 0 is a job of NPU 0 that runs
-- WAIT, WORK on ID 0 and a job of NPU 1 that runs WORK, SIGNAL. Pair 1 is
-- the same with the NPUs swapped, on ID 1. NPU 0 posts its pair 0 job, then
-- its pair 1 job, on ring 0. NPU 1 does the same under SIGNAL_RING, and
-- otherwise posts its waiting job on ring 0 and its signalling job on ring 1.
-- Ring 1 holds a job without sync wherever ring 0 holds two jobs.

function job_kind(n : npu_t; r : ring_t; j : job_t) : kind_t;
begin
  if SIGNAL_ONLY then
    if n = 1 & !SIGNAL_RING then
      if r = 0 then return JOB_WAIT; else return JOB_SIGNAL; endif;
    elsif r = 1 then
      return JOB_WORK;
    elsif (j = 0) = (n = 0) then
      return JOB_WAIT;
    else
      return JOB_SIGNAL;
    endif;
  elsif DESIGNATED_RING then
    if r = 1 then
      return JOB_WORK;
    elsif j = 0 then
      return JOB_P;
    else
      return JOB_Q;
    endif;
  elsif r = 0 then
    return JOB_P;
  else
    return JOB_Q;
  endif;
end;

function job_count(n : npu_t; r : ring_t) : jobs_t;
begin
  if (SIGNAL_ONLY & !(n = 1 & !SIGNAL_RING)) | (!SIGNAL_ONLY & DESIGNATED_RING) then
    if r = 0 then return 2; else return 1; endif;
  else
    return 1;
  endif;
end;

function pair_of(n : npu_t; r : ring_t; j : job_t) : pair_t;
var k : kind_t;
begin
  k := job_kind(n, r, j);
  if k = JOB_Q | (k = JOB_WAIT & n = 1) | (k = JOB_SIGNAL & n = 0) then
    return 1;
  else
    return 0;
  endif;
end;

function job_length(n : npu_t; r : ring_t; j : job_t) : pc_t;
begin
  switch job_kind(n, r, j)
    case JOB_WORK : return 1;
    case JOB_P    : return 3;
    case JOB_Q    : return 4;
    else            return 2;
  endswitch;
end;

function command(n : npu_t; r : ring_t; j : job_t; pc : pc_t) : command_t;
var c : command_t;
begin
  switch job_kind(n, r, j)
    case JOB_WORK :
      c.op := WORK;
    case JOB_P :
      switch pc
        case 0 : c.op := WORK;
        case 1 : c.op := SIGNAL;
        else     c.op := WAIT;
      endswitch;
    case JOB_Q :
      if pc < 2 then c.op := SIGNAL; else c.op := WAIT; endif;
    case JOB_SIGNAL :
      if pc = 0 then c.op := WORK; else c.op := SIGNAL; endif;
    case JOB_WAIT :
      if pc = 0 then c.op := WAIT; else c.op := WORK; endif;
  endswitch;
  if c.op = WORK then
    undefine c.id;
  else
    c.id := pair_of(n, r, j);
  endif;
  return c;
end;

-- ============================================================================
-- Helpers
-- ============================================================================

function peer(n : npu_t) : npu_t;
begin
  return 1 - n;
end;

function queued(n : npu_t; id : id_t) : signals_t;
var c : signals_t;
begin
  c := 0;
  for i : oq_slot_t do
    if i < npu[n].oq_count then
      if npu[n].oq[i].id = id then
        c := c + 1;
      endif;
    endif;
  end;
  return c;
end;

function all_done() : boolean;
begin
  return forall n : npu_t do
           npu[n].in_reset
         | (!npu[n].running
            & (npu[n].oq_count = 0 | npu[peer(n)].in_reset)
            & forall r : ring_t do npu[n].taken[r] = job_count(n, r) endforall)
         endforall;
end;

procedure reset_npu(n : npu_t);
begin
  -- signals still queued or counted are lost at reset
  for id : id_t do
    lost[n][id] := lost[n][id] + queued(n, id);
    inbox[n][id].dropped := inbox[n][id].dropped + inbox[n][id].len;
    inbox[n][id].len := 0;
    undefine inbox[n][id].pair;
    undefine inbox[n][id].after;
  end;
  work_done[n] := true;
  undefine npu[n];
  npu[n].in_reset := true;
  npu[n].oq_count := 0;
  npu[n].overflow := false;
  npu[n].running := false;
  npu[n].work_busy := false;
  npu[n].aborting := false;
  npu[n].rr := 0;
  for id : id_t do
    npu[n].counter[id] := 0;
  end;
  for r : ring_t do
    npu[n].posted[r] := 0;
    npu[n].taken[r] := 0;
  end;
end;

-- A transfer into NPU n. A receiver in reset never acknowledges, and a full
-- counter is an overflow, which no correct program causes.
procedure receive(n : npu_t; s : signal_t);
begin
  assert !npu[n].in_reset "signal accepted in reset";
  inbox[n][s.id].pair[inbox[n][s.id].len] := s.pair;
  inbox[n][s.id].after[inbox[n][s.id].len] := s.after_work;
  inbox[n][s.id].len := inbox[n][s.id].len + 1;
end;

-- WAIT passes on the oldest signal counted for its ID
procedure consume(n : npu_t; id : id_t; expected : pair_t);
begin
  assert inbox[n][id].len > 0 "WAIT passed without a signal";
  assert inbox[n][id].pair[0] = expected "WAIT passed on the signal of another job";
  assert inbox[n][id].after[0] "WAIT passed before the work ahead of its signal ended";
  for i : 0..COUNT_MAX-1 do
    if i + 1 < inbox[n][id].len then
      inbox[n][id].pair[i] := inbox[n][id].pair[i + 1];
      inbox[n][id].after[i] := inbox[n][id].after[i + 1];
    endif;
  end;
  inbox[n][id].len := inbox[n][id].len - 1;
  undefine inbox[n][id].pair[inbox[n][id].len];
  undefine inbox[n][id].after[inbox[n][id].len];
  inbox[n][id].consumed := inbox[n][id].consumed + 1;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

procedure cycle(n_event : npu_t; event : event_t);
var nx      : array [npu_t] of npu_state_t;
    inc     : array [npu_t] of array [id_t] of boolean;
    dec     : array [npu_t] of array [id_t] of boolean;
    c       : command_t;
    s       : signal_t;
    seen    : 0..COUNT_MAX+1;
    r       : ring_t;
    found   : boolean;
begin
  nx := npu;
  collision := false;
  for n : npu_t do
    for id : id_t do
      inc[n][id] := false;
      dec[n][id] := false;
    end;
  end;

  -- sync ports: request while the queue is not empty, acknowledge out of reset
  for n : npu_t do
    if !npu[n].in_reset & npu[n].oq_count > 0 & !npu[peer(n)].in_reset then
      s := npu[n].oq[0];
      for i : 0..OQ_DEPTH-2 do
        if i + 1 < npu[n].oq_count then
          nx[n].oq[i] := npu[n].oq[i + 1];
        endif;
      end;
      undefine nx[n].oq[npu[n].oq_count - 1];
      nx[n].oq_count := npu[n].oq_count - 1;
      inc[peer(n)][s.id] := true;
      delivered[n][s.id] := delivered[n][s.id] + 1;
      receive(peer(n), s);
    endif;
  end;

  for n : npu_t do
    if !npu[n].in_reset then

      -- issue
      if npu[n].running & !npu[n].aborting
         & npu[n].pc < job_length(n, npu[n].ring, npu[n].job) then
        c := command(n, npu[n].ring, npu[n].job, npu[n].pc);
        switch c.op
          case WORK :
            nx[n].work_busy := true;
            work_done[n] := false;
            nx[n].pc := npu[n].pc + 1;
          case SIGNAL :
            -- after every earlier command of the job has completed
            if !npu[n].work_busy & npu[n].oq_count < OQ_DEPTH then
              s.id := c.id;
              s.pair := pair_of(n, npu[n].ring, npu[n].job);
              s.after_work := work_done[n];
              nx[n].oq[nx[n].oq_count] := s;
              nx[n].oq_count := nx[n].oq_count + 1;
              issued[n][c.id] := issued[n][c.id] + 1;
              nx[n].pc := npu[n].pc + 1;
            endif;
          case WAIT :
            seen := npu[n].counter[c.id];
            if WAIT_BYPASS & inc[n][c.id] then
              seen := seen + 1;
            endif;
            if seen > 0 then
              dec[n][c.id] := true;
              consume(n, c.id, pair_of(n, npu[n].ring, npu[n].job));
              nx[n].pc := npu[n].pc + 1;
            endif;
        endswitch;
      endif;

      -- job end, after abort once the engine is idle
      if npu[n].running & !npu[n].work_busy
         & (npu[n].aborting
            | npu[n].pc = job_length(n, npu[n].ring, npu[n].job)) then
        nx[n].running := false;
        nx[n].aborting := false;
        undefine nx[n].ring;
        undefine nx[n].job;
        undefine nx[n].pc;
      endif;

      -- job start, round robin among rings with a posted job
      if !npu[n].running then
        found := false;
        for k : ring_t do
          r := (npu[n].rr + k) % NUM_RINGS;
          if !found & npu[n].taken[r] < npu[n].posted[r] then
            found := true;
            nx[n].running := true;
            nx[n].aborting := false;
            nx[n].ring := r;
            nx[n].job := npu[n].taken[r];
            nx[n].pc := 0;
            nx[n].taken[r] := npu[n].taken[r] + 1;
            nx[n].rr := (r + 1) % NUM_RINGS;
          endif;
        end;
      endif;

      -- sync counters
      for id : id_t do
        if inc[n][id] & dec[n][id] then
          collision := true;
        endif;
        if inc[n][id] & !dec[n][id] then
          if npu[n].counter[id] = COUNT_MAX then
            nx[n].overflow := true;
          else
            nx[n].counter[id] := npu[n].counter[id] + 1;
          endif;
        elsif dec[n][id] & !inc[n][id] then
          assert npu[n].counter[id] > 0 "decrement of an empty counter";
          nx[n].counter[id] := npu[n].counter[id] - 1;
        endif;
      end;

    endif;
  end;

  npu := nx;

  -- host and engine inputs of this cycle
  switch event
    case EV_POST_RING0 :
      npu[n_event].posted[0] := npu[n_event].posted[0] + 1;
    case EV_POST_RING1 :
      npu[n_event].posted[1] := npu[n_event].posted[1] + 1;
    case EV_WORK_DONE :
      npu[n_event].work_busy := false;
      work_done[n_event] := true;
    case EV_ABORT :
      if npu[n_event].running then
        npu[n_event].aborting := true;
      endif;
    case EV_RESET :
      reset_npu(n_event);
    else
  endswitch;
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate "reset"
begin
  collision := false;
  for n : npu_t do
    for id : id_t do
      issued[n][id] := 0;
      delivered[n][id] := 0;
      lost[n][id] := 0;
      undefine inbox[n][id].pair;
      undefine inbox[n][id].after;
      inbox[n][id].len := 0;
      inbox[n][id].consumed := 0;
      inbox[n][id].dropped := 0;
    end;
    npu[n].oq_count := 0;
    reset_npu(n);
    npu[n].in_reset := false;
  end;
end;

-- ============================================================================
-- Cycles
-- ============================================================================

ruleset n : npu_t; event : event_t do
  rule "cycle"
    !npu[n].in_reset
    & (event = EV_NONE -> n = 0)
    & (event = EV_POST_RING0 -> npu[n].posted[0] < job_count(n, 0))
    & (event = EV_POST_RING1 -> npu[n].posted[1] < job_count(n, 1))
    & (event = EV_WORK_DONE -> npu[n].work_busy)
    & (event = EV_ABORT -> (FAULTS & npu[n].running & !npu[n].aborting))
    & (event = EV_RESET -> (FAULTS & n = 1))
  ==>
  begin
    cycle(n, event);
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "no signal lost or duplicated outside reset"
  forall n : npu_t do forall id : id_t do
    issued[n][id] = queued(n, id) + delivered[n][id] + lost[n][id]
    & delivered[n][id] = inbox[peer(n)][id].len + inbox[peer(n)][id].consumed
                         + inbox[peer(n)][id].dropped
  endforall endforall;

invariant "counter equals signals received and not consumed"
  forall n : npu_t do forall id : id_t do
    npu[n].counter[id] = inbox[n][id].len
  endforall endforall;

invariant "no counter overflow"
  forall n : npu_t do !npu[n].overflow endforall;

-- The programs of SIGNAL_ONLY send one signal a pair, so no WAIT can see a
-- second signal arrive and the cover is left to the other configurations.
cover "signal arrives as a WAIT decrements" SIGNAL_ONLY | collision;

liveness "every job ends" all_done();
