-- ============================================================================
-- cmd_issue.m  cpr_cmd issue, scoreboard and release pipeline
-- ============================================================================
--
-- Every rule is one cycle of one block (issue stage, one engine, job control).
-- There is no bypass between blocks, so an event in the same cycle as an
-- issue is seen by the issue stage one cycle later, which is the interleaving
-- in which the event rule fires second. The gbuf value of a region is the
-- version of its last writer (modulo two, so a read that sees one write too
-- many or too few is caught), and each command records the versions that
-- program order says it must read.

-- ============================================================================
-- Sizes
-- ============================================================================

const
  NUM_TAGS       : 3;
  NUM_REGIONS    : 2;
  DMA_DEPTH      : 2;
  CORE_DEPTH     : 1;
  TMU_DEPTH      : 1;
  MAX_DEPTH      : 2;
  NUM_VERSIONS   : 2;

  -- host abort, AXI error or malformed command in any job
  ABORTS         : false;
  -- the liveness proof is run at a smaller size
  CHECK_LIVENESS : false;

type
  tag_t       : 0..NUM_TAGS-1;
  region_t    : 0..NUM_REGIONS-1;
  version_t   : 0..NUM_VERSIONS-1;
  slot_t      : 0..MAX_DEPTH-1;
  count_t     : 0..MAX_DEPTH;
  set_code_t  : 0..3;

  kind_t      : enum { LOAD, STORE, CORE_OP, TMU_OP, FENCE, JOB_END };
  engine_t    : enum { DMA, CORE, TMU };
  phase_t     : enum { QUEUED, STARTED, READ, WRITTEN, RELEASED };
  job_state_t : enum { RUNNING, DRAINING };

  region_set_t : array [region_t] of boolean;

  command_t : record
    kind : kind_t;
    rd   : region_set_t;
    wr   : region_set_t;
  end;

  -- job, fenced and the versions are checker state, not RTL
  entry_t : record
    busy   : boolean;
    cmd    : command_t;
    phase  : phase_t;
    job    : boolean;
    fenced : boolean;
    expect : array [region_t] of version_t;
    wver   : array [region_t] of version_t;
  end;

  queue_t : record
    slot  : array [slot_t] of tag_t;
    count : count_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- decode register
  dec_valid     : boolean;
  dec           : command_t;

  -- tag table
  entry         : array [tag_t] of entry_t;

  -- scoreboard
  writer_valid  : array [region_t] of boolean;
  writer_tag    : array [region_t] of tag_t;
  reader        : array [region_t] of array [tag_t] of boolean;

  -- engine queues
  queue         : array [engine_t] of queue_t;

  -- job control
  job_state     : job_state_t;
  job           : boolean;
  job_start     : boolean;

  -- gbuf contents and program-order reference
  gbuf          : array [region_t] of version_t;
  ref           : array [region_t] of version_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function engine_of(k : kind_t) : engine_t;
begin
  switch k
    case LOAD, STORE : return DMA;
    case CORE_OP     : return CORE;
    else               return TMU;
  endswitch;
end;

function depth(e : engine_t) : count_t;
begin
  switch e
    case DMA  : return DMA_DEPTH;
    case CORE : return CORE_DEPTH;
    else        return TMU_DEPTH;
  endswitch;
end;

function decode_set(code : set_code_t) : region_set_t;
var s : region_set_t;
    c : set_code_t;
begin
  c := code;
  for r : region_t do
    s[r] := c % 2 = 1;
    c := c / 2;
  end;
  return s;
end;

-- Region sets per class: a load writes one region, a store reads one, a
-- core command reads any set and writes one, a TMU command reads one and
-- writes one.
function legal(k : kind_t; rd : set_code_t; wr : set_code_t) : boolean;
begin
  switch k
    case LOAD    : return rd = 0 & (wr = 1 | wr = 2);
    case STORE   : return (rd = 1 | rd = 2) & wr = 0;
    case CORE_OP : return wr = 1 | wr = 2;
    case TMU_OP  : return (rd = 1 | rd = 2) & (wr = 1 | wr = 2);
    else           return rd = 0 & wr = 0;
  endswitch;
end;

function tags_in_use() : boolean;
begin
  return exists t : tag_t do entry[t].busy endexists;
end;

-- a tag holds its regions from issue to release
function holds(t : tag_t) : boolean;
begin
  return entry[t].busy & entry[t].phase != RELEASED;
end;

function hazard(c : command_t) : boolean;
begin
  return exists r : region_t do
           (c.rd[r] & writer_valid[r])
         | (c.wr[r] & (writer_valid[r]
                       | exists t : tag_t do reader[r][t] endexists))
         endexists;
end;

function first_free() : tag_t;
begin
  for t : tag_t do
    if !entry[t].busy then
      return t;
    endif;
  end;
  error "no free tag";
end;

function started(t : tag_t) : boolean;
begin
  return entry[t].phase = STARTED | entry[t].phase = READ | entry[t].phase = WRITTEN;
end;

function engine_running(e : engine_t) : boolean;
begin
  return exists t : tag_t do
           entry[t].busy & started(t) & engine_of(entry[t].cmd.kind) = e
         endexists;
end;

-- The DMA starts the oldest queued command and keeps started ones in its
-- queue until completion. A core or the TMU runs one command at a time and
-- pops it from the queue when it starts.
function next_to_start(t : tag_t) : boolean;
var e : engine_t;
begin
  e := engine_of(entry[t].cmd.kind);
  if e = DMA then
    for i : slot_t do
      if i < queue[DMA].count then
        if entry[queue[DMA].slot[i]].phase = QUEUED then
          return queue[DMA].slot[i] = t;
        endif;
      endif;
    end;
    return false;
  else
    return queue[e].count > 0 & queue[e].slot[0] = t & !engine_running(e);
  endif;
end;

function scoreboard_empty() : boolean;
begin
  return forall r : region_t do
           !writer_valid[r] & forall t : tag_t do !reader[r][t] endforall
         endforall;
end;

procedure push(e : engine_t; t : tag_t);
begin
  queue[e].slot[queue[e].count] := t;
  queue[e].count := queue[e].count + 1;
end;

procedure remove(e : engine_t; t : tag_t);
var found : boolean;
begin
  found := false;
  for i : slot_t do
    if i < queue[e].count then
      if queue[e].slot[i] = t then
        found := true;
      endif;
      if found & i + 1 < queue[e].count then
        queue[e].slot[i] := queue[e].slot[i + 1];
      endif;
    endif;
  end;
  if found then
    queue[e].count := queue[e].count - 1;
    undefine queue[e].slot[queue[e].count];
  endif;
end;

-- release: clear every scoreboard entry of the tag
procedure release_regions(t : tag_t);
begin
  for r : region_t do
    if writer_valid[r] then
      if writer_tag[r] = t then
        writer_valid[r] := false;
        undefine writer_tag[r];
      endif;
    endif;
    reader[r][t] := false;
  end;
end;

procedure free_tag(t : tag_t);
begin
  assert job = entry[t].job "tag of an earlier job still in use";
  for r : region_t do
    assert !reader[r][t] "freed tag still reads a region";
    if writer_valid[r] then
      assert writer_tag[r] != t "freed tag still writes a region";
    endif;
  end;
  if engine_of(entry[t].cmd.kind) = DMA then
    remove(DMA, t);
  endif;
  undefine entry[t];
  entry[t].busy := false;
end;

procedure next_job();
begin
  assert scoreboard_empty() "scoreboard not empty at job end";
  for e : engine_t do
    assert queue[e].count = 0 "engine queue not empty at job end";
  end;
  job := !job;
  job_state := RUNNING;
  job_start := true;
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate "reset"
begin
  dec_valid := false;
  undefine dec;
  for t : tag_t do
    undefine entry[t];
    entry[t].busy := false;
  end;
  for r : region_t do
    writer_valid[r] := false;
    undefine writer_tag[r];
    for t : tag_t do
      reader[r][t] := false;
    end;
    gbuf[r] := 0;
    ref[r] := 0;
  end;
  for e : engine_t do
    undefine queue[e].slot;
    queue[e].count := 0;
  end;
  job_state := RUNNING;
  job := false;
  job_start := true;
end;

-- ============================================================================
-- Fetch and decode
-- ============================================================================

ruleset k : kind_t; rd : set_code_t; wr : set_code_t do
  rule "decode"
    job_state = RUNNING & !dec_valid & legal(k, rd, wr)
  ==>
  begin
    dec.kind := k;
    dec.rd := decode_set(rd);
    dec.wr := decode_set(wr);
    dec_valid := true;
    job_start := false;
  end;
end;

-- ============================================================================
-- Issue stage
-- ============================================================================

rule "issue"
  job_state = RUNNING & dec_valid
  & dec.kind != FENCE & dec.kind != JOB_END
  & exists t : tag_t do !entry[t].busy endexists
  & queue[engine_of(dec.kind)].count < depth(engine_of(dec.kind))
  & !hazard(dec)
==>
var t : tag_t;
begin
  for u : tag_t do
    if entry[u].busy then
      assert !entry[u].fenced "command issued before a FENCE completed";
    endif;
  end;

  t := first_free();
  entry[t].busy := true;
  entry[t].cmd := dec;
  entry[t].phase := QUEUED;
  entry[t].job := job;
  entry[t].fenced := false;

  -- program-order reference, then scoreboard allocation
  for r : region_t do
    if dec.rd[r] then
      entry[t].expect[r] := ref[r];
      reader[r][t] := true;
    endif;
    if dec.wr[r] then
      ref[r] := (ref[r] + 1) % NUM_VERSIONS;
      entry[t].wver[r] := ref[r];
      writer_valid[r] := true;
      writer_tag[r] := t;
    endif;
  end;

  push(engine_of(dec.kind), t);
  undefine dec;
  dec_valid := false;
end;

-- FENCE takes no tag and passes once every earlier command has completed
rule "fence"
  job_state = RUNNING & dec_valid & dec.kind = FENCE & !tags_in_use()
==>
begin
  for u : tag_t do
    if entry[u].busy then
      entry[u].fenced := true;
    endif;
  end;
  undefine dec;
  dec_valid := false;
end;

rule "job end"
  job_state = RUNNING & dec_valid & dec.kind = JOB_END & !tags_in_use()
==>
begin
  for r : region_t do
    assert gbuf[r] = ref[r] "region does not hold its last writer's value";
  end;
  undefine dec;
  dec_valid := false;
  next_job();
end;

-- ============================================================================
-- Abort drain
-- ============================================================================

-- Issue stops and queued commands are dropped with their tags. The
-- scoreboard entries of a dropped command are cleared by the normal release
-- path, since it never accessed the gbuf.
rule "abort"
  ABORTS & job_state = RUNNING
==>
begin
  job_state := DRAINING;
  undefine dec;
  dec_valid := false;
  for t : tag_t do
    if entry[t].busy then
      if entry[t].phase = QUEUED then
        release_regions(t);
        remove(engine_of(entry[t].cmd.kind), t);
        free_tag(t);
      endif;
    endif;
  end;
end;

-- A region written by an aborted job holds whatever landed before the end
-- of the drain, and the next job starts from that.
rule "drain done"
  job_state = DRAINING & !tags_in_use()
==>
begin
  for r : region_t do
    ref[r] := gbuf[r];
  end;
  next_job();
end;

-- ============================================================================
-- Engines
-- ============================================================================

ruleset t : tag_t do

  rule "start"
    entry[t].busy & entry[t].phase = QUEUED & next_to_start(t)
  ==>
  var e : engine_t;
  begin
    e := engine_of(entry[t].cmd.kind);
    entry[t].phase := STARTED;
    if e != DMA then
      remove(e, t);
    endif;
  end;

  -- Regions are independent, so each command does all its reads in one step
  -- and then all its writes in one step.
  rule "gbuf read"
    entry[t].busy & entry[t].phase = STARTED
  ==>
  begin
    assert entry[t].job = job "read by a command of an earlier job";
    for r : region_t do
      if entry[t].cmd.rd[r] then
        assert gbuf[r] = entry[t].expect[r] "read does not see the latest earlier write";
      endif;
    end;
    entry[t].phase := READ;
  end;

  rule "gbuf write"
    entry[t].busy & entry[t].phase = READ
  ==>
  begin
    assert entry[t].job = job "write by a command of an earlier job";
    for r : region_t do
      if entry[t].cmd.wr[r] then
        gbuf[r] := entry[t].wver[r];
      endif;
    end;
    entry[t].phase := WRITTEN;
  end;

  -- After an abort a started command may stop at a tile boundary with
  -- accesses left undone. A load, core or TMU command completes with its
  -- release, a store completes at its last write response.
  rule "release"
    entry[t].busy
    & (entry[t].phase = WRITTEN | (job_state = DRAINING & started(t)))
  ==>
  begin
    release_regions(t);
    if entry[t].cmd.kind = STORE then
      entry[t].phase := RELEASED;
    else
      free_tag(t);
    endif;
  end;

  rule "complete"
    entry[t].busy & entry[t].phase = RELEASED
  ==>
  begin
    free_tag(t);
  end;

end;

-- ============================================================================
-- Properties
-- ============================================================================

-- no two commands that hold regions conflict on one of them
invariant "ownership"
  forall a : tag_t do forall b : tag_t do forall r : region_t do
    (a != b & holds(a) & holds(b))
    -> !(entry[a].cmd.wr[r] & (entry[b].cmd.rd[r] | entry[b].cmd.wr[r]))
  endforall endforall endforall;

invariant "scoreboard matches the tags"
  forall r : region_t do
    (writer_valid[r] = exists t : tag_t do holds(t) & entry[t].cmd.wr[r] endexists)
    & (writer_valid[r] -> (holds(writer_tag[r]) & entry[writer_tag[r]].cmd.wr[r]))
    & forall t : tag_t do reader[r][t] = (holds(t) & entry[t].cmd.rd[r]) endforall
  endforall;

invariant "every queued tag is in its queue"
  forall t : tag_t do
    (entry[t].busy & entry[t].phase = QUEUED)
    -> exists i : slot_t do
         i < queue[engine_of(entry[t].cmd.kind)].count
         & queue[engine_of(entry[t].cmd.kind)].slot[i] = t
       endexists
  endforall;

liveness "every job ends" job_start | !CHECK_LIVENESS;
