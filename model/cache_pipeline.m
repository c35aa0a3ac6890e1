-- ============================================================================
-- cache_pipeline.m : record cache lookup, fill and invalidate pipeline
-- ============================================================================

-- One rule is one clock cycle. Stage s0 arbitrates between the replay
-- engine, an invalidation and a lookup pair, and stage s1 carries out exactly
-- one of them on the tags, the fill table and the waiting lists.

-- ============================================================================
-- Sizes
-- ============================================================================

const
  RECORDS  : 2;
  WAYS     : 1;
  FILLS    : 2;
  WAITS    : 3;
  REQUESTS : 3;
  VERSIONS : 1;

  -- Design switches, each false in the design as built
  MERGE_COMPLETED : false;  -- let a lookup join a fill that has returned
  SKIP_PRESENT    : false;  -- install without checking the set first
  STALE_AT_S0     : false;  -- replay reads the stale bit a cycle early

type
  record_t  : 0..RECORDS-1;
  way_t     : 0..WAYS-1;
  fill_t    : 0..FILLS-1;
  id_t      : 0..REQUESTS-1;
  lane_t    : 0..1;
  version_t : 0..VERSIONS;
  pool_t    : 0..WAITS;
  queue_t   : 0..WAITS-1;
  fill_count_t : 0..FILLS;

  op_t : enum { OP_NONE, OP_LOOKUP, OP_INVALIDATE, OP_REPLAY };

  line_t : record
    valid   : boolean;
    rec     : record_t;
    version : version_t;
  end;

  lane_state_t : record
    valid : boolean;
    id    : id_t;
    rec   : record_t;
  end;

  fill_state_t : record
    valid     : boolean;
    rec       : record_t;
    stale     : boolean;
    issued    : boolean;
    returned  : boolean;
    started   : boolean;
    failed    : boolean;
    issue_version : version_t;
    version   : version_t;
    count     : pool_t;
    waiting   : array[queue_t] of id_t;
  end;

  s1_t : record
    op      : op_t;
    lane    : array[lane_t] of lane_state_t;
    rec     : record_t;
    fill    : fill_t;
    id      : id_t;
    first   : boolean;
    last    : boolean;
    stale   : boolean;
  end;

  request_state_t : record
    valid       : boolean;
    rec         : record_t;
    min_version : version_t;
  end;

  cache_t : record
    line         : array[way_t] of line_t;
    lru          : way_t;
    fill         : array[fill_t] of fill_state_t;
    pool_used    : pool_t;
    walking      : boolean;
    current      : fill_t;
    s1           : s1_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  c                  : cache_t;
  dram               : array[record_t] of version_t;
  invalidate_valid   : boolean;
  invalidate_record  : record_t;
  done_version       : array[record_t] of version_t;
  requests           : array[id_t] of request_state_t;

-- ============================================================================
-- Helpers
-- ============================================================================

procedure respond(id : id_t; r : record_t; failed : boolean; v : version_t);
begin
  if !requests[id].valid then
    error "response for a request that is not outstanding";
  endif;
  if requests[id].rec != r then
    error "response carries another record";
  endif;
  if !failed & v < requests[id].min_version then
    error "lookup after an invalidation served with old data";
  endif;
  requests[id].valid := false;
  undefine requests[id].rec;
  undefine requests[id].min_version;
end;

function free_fills() : fill_count_t;
var n : fill_count_t;
begin
  n := 0;
  for f : fill_t do
    if !c.fill[f].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function s1_lanes() : 0..2;
var n : 0..2;
begin
  n := 0;
  if c.s1.op = OP_LOOKUP then
    for l : lane_t do
      if c.s1.lane[l].valid then
        n := n + 1;
      endif;
    endfor;
  endif;
  return n;
end;

function outstanding(f : fill_t) : boolean;
begin
  return c.fill[f].valid & c.fill[f].issued & !c.fill[f].returned;
end;

procedure clear_fill(var f : fill_state_t);
begin
  undefine f;
  f.valid := false;
end;

procedure clear_s1(var s : s1_t);
begin
  undefine s;
  s.op := OP_NONE;
end;

-- ============================================================================
-- Clock
-- ============================================================================

-- Inputs for the cycle: lanes (0 none, 1 + record), an R completion
-- (0 none, 1 + fill), its error flag and whether DRAM returned the data it
-- held at the AR handshake or at the R beat, and AR ready.
ruleset lane0 : 0..RECORDS; lane1 : 0..RECORDS; r_fill : 0..FILLS;
        r_failed : boolean; r_early : boolean; ar_ready : boolean do
rule "cycle"
  (lane0 != 0 | lane1 = 0)
  & (r_fill != 0 | (!r_failed & !r_early))
  & (r_fill = 0 | outstanding(r_fill - 1))
==>
var n : cache_t;
var ids : array[lane_t] of id_t;
var want : array[lane_t] of boolean;
var hit : boolean;
var found : boolean;
var present : boolean;
var victim : way_t;
var new_fill : array[lane_t] of boolean;
var fill_of : array[lane_t] of fill_t;
var lanes_new : 0..2;
var replay_wants : boolean;
var current : fill_t;
var stale : boolean;
var id_ok : boolean;
var assigned : boolean;
begin
  n := c;

  -- --------------------------------------------------------------------------
  -- s1
  -- --------------------------------------------------------------------------

  if c.s1.op = OP_LOOKUP then
    for l : lane_t do
      new_fill[l] := false;
      if c.s1.lane[l].valid then
        hit := false;
        for w : way_t do
          if !hit & c.line[w].valid & c.line[w].rec = c.s1.lane[l].rec then
            hit := true;
            respond(c.s1.lane[l].id, c.line[w].rec, false, c.line[w].version);
            n.lru := w;
          endif;
        endfor;
        if !hit then
          found := false;
          -- Lane 1 may join the fill that lane 0 opened in this cycle
          if l = 1 & c.s1.lane[0].valid & new_fill[0]
             & c.s1.lane[0].rec = c.s1.lane[1].rec then
            found := true;
            fill_of[1] := fill_of[0];
          endif;
          for f : fill_t do
            if !found & c.fill[f].valid & c.fill[f].rec = c.s1.lane[l].rec
               & !c.fill[f].stale & (!c.fill[f].returned | MERGE_COMPLETED) then
              found := true;
              fill_of[l] := f;
            endif;
          endfor;
          if !found then
            for f : fill_t do
              if !found & !n.fill[f].valid then
                found := true;
                fill_of[l] := f;
                new_fill[l] := true;
                n.fill[f].valid := true;
                n.fill[f].rec := c.s1.lane[l].rec;
                n.fill[f].stale := false;
                n.fill[f].issued := false;
                n.fill[f].returned := false;
                n.fill[f].started := false;
                n.fill[f].failed := false;
                n.fill[f].count := 0;
              endif;
            endfor;
            if !found then
              error "miss with no free fill entry";
            endif;
          endif;
          if n.pool_used = WAITS | n.fill[fill_of[l]].count = WAITS then
            error "miss with no free waiting entry";
          endif;
          n.fill[fill_of[l]].waiting[n.fill[fill_of[l]].count] := c.s1.lane[l].id;
          n.fill[fill_of[l]].count := n.fill[fill_of[l]].count + 1;
          n.pool_used := n.pool_used + 1;
        endif;
      endif;
    endfor;

  elsif c.s1.op = OP_INVALIDATE then
    for w : way_t do
      if c.line[w].valid & c.line[w].rec = c.s1.rec then
        undefine n.line[w];
        n.line[w].valid := false;
      endif;
    endfor;
    for f : fill_t do
      if c.fill[f].valid & c.fill[f].rec = c.s1.rec then
        n.fill[f].stale := true;
      endif;
    endfor;
    -- Done pulse: every lookup accepted from now on sees the new data
    done_version[c.s1.rec] := dram[c.s1.rec];
    invalidate_valid := false;
    undefine invalidate_record;

  elsif c.s1.op = OP_REPLAY then
    if STALE_AT_S0 then
      stale := c.s1.stale;
    else
      stale := c.fill[c.s1.fill].stale;
    endif;
    if c.s1.first & !stale & !c.fill[c.s1.fill].failed then
      present := false;
      for w : way_t do
        if c.line[w].valid & c.line[w].rec = c.fill[c.s1.fill].rec then
          present := true;
        endif;
      endfor;
      if !present | SKIP_PRESENT then
        victim := c.lru;
        for w : way_t do
          if !c.line[w].valid then
            victim := w;
          endif;
        endfor;
        n.line[victim].valid := true;
        n.line[victim].rec := c.fill[c.s1.fill].rec;
        n.line[victim].version := c.fill[c.s1.fill].version;
        n.lru := victim;
      endif;
    endif;
    respond(c.s1.id, c.fill[c.s1.fill].rec, c.fill[c.s1.fill].failed,
            c.fill[c.s1.fill].version);
    if c.s1.last then
      clear_fill(n.fill[c.s1.fill]);
    endif;
  endif;

  -- --------------------------------------------------------------------------
  -- s0
  -- --------------------------------------------------------------------------

  -- Returned fills are replayed lowest index first
  replay_wants := c.walking;
  found := false;
  if c.walking then
    current := c.current;
  else
    for f : fill_t do
      if !found & c.fill[f].valid & c.fill[f].returned & !c.fill[f].started then
        found := true;
        current := f;
      endif;
    endfor;
    replay_wants := found;
  endif;
  lanes_new := 0;
  if lane0 != 0 then lanes_new := lanes_new + 1; endif;
  if lane1 != 0 then lanes_new := lanes_new + 1; endif;

  clear_s1(n.s1);
  if replay_wants then
    n.fill[current].started := true;
    n.s1.op := OP_REPLAY;
    n.s1.fill := current;
    n.s1.id := c.fill[current].waiting[0];
    n.s1.first := !c.walking;
    n.s1.last := c.fill[current].count = 1;
    n.s1.stale := c.fill[current].stale;
    for i : queue_t do
      if i + 1 < c.fill[current].count then
        n.fill[current].waiting[i] := c.fill[current].waiting[i + 1];
      endif;
    endfor;
    n.fill[current].count := c.fill[current].count - 1;
    undefine n.fill[current].waiting[n.fill[current].count];
    n.pool_used := n.pool_used - 1;
    n.walking := !n.s1.last;
    if n.walking then
      n.current := current;
    else
      undefine n.current;
    endif;

  elsif invalidate_valid then
    n.s1.op := OP_INVALIDATE;
    n.s1.rec := invalidate_record;

  elsif lanes_new > 0
        & free_fills() >= s1_lanes() + lanes_new
        & WAITS - c.pool_used >= s1_lanes() + lanes_new then
    -- Pick free request identities for the lanes
    id_ok := true;
    for l : lane_t do
      want[l] := (l = 0 & lane0 != 0) | (l = 1 & lane1 != 0);
      if want[l] then
        assigned := false;
        for i : id_t do
          if !assigned & !requests[i].valid & !(l = 1 & want[0] & ids[0] = i) then
            ids[l] := i;
            assigned := true;
          endif;
        endfor;
        if !assigned then id_ok := false; endif;
      endif;
    endfor;
    if id_ok then
      n.s1.op := OP_LOOKUP;
      for l : lane_t do
        n.s1.lane[l].valid := want[l];
        if want[l] then
          n.s1.lane[l].id := ids[l];
          if l = 0 then
            n.s1.lane[l].rec := lane0 - 1;
          else
            n.s1.lane[l].rec := lane1 - 1;
          endif;
          requests[ids[l]].valid := true;
          requests[ids[l]].rec := n.s1.lane[l].rec;
          requests[ids[l]].min_version := done_version[n.s1.lane[l].rec];
        endif;
      endfor;
    endif;
  endif;

  -- --------------------------------------------------------------------------
  -- AR and R
  -- --------------------------------------------------------------------------

  if ar_ready then
    found := false;
    for f : fill_t do
      if !found & c.fill[f].valid & !c.fill[f].issued then
        found := true;
        n.fill[f].issued := true;
        n.fill[f].issue_version := dram[c.fill[f].rec];
      endif;
    endfor;
  endif;

  if r_fill != 0 then
    n.fill[r_fill - 1].returned := true;
    n.fill[r_fill - 1].failed := r_failed;
    if r_early then
      n.fill[r_fill - 1].version := c.fill[r_fill - 1].issue_version;
    else
      n.fill[r_fill - 1].version := dram[c.fill[r_fill - 1].rec];
    endif;
  endif;

  c := n;
end;
end;

-- ============================================================================
-- Command engine: DRAM write, then invalidation
-- ============================================================================

ruleset r : record_t do
  rule "host updates a record and the engine invalidates it"
    !invalidate_valid & dram[r] < VERSIONS
  ==>
  begin
    dram[r] := dram[r] + 1;
    invalidate_valid := true;
    invalidate_record := r;
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "no line older than its last invalidation"
  forall w : way_t do
    c.line[w].valid -> c.line[w].version >= done_version[c.line[w].rec]
  endforall;

invariant "a record is held in one way at most"
  forall v : way_t do forall w : way_t do
    (v != w & c.line[v].valid & c.line[w].valid) -> c.line[v].rec != c.line[w].rec
  endforall endforall;

invariant "every open fill has a waiting lookup"
  forall f : fill_t do
    (c.fill[f].valid & !(c.walking & c.current = f)
     & !(c.s1.op = OP_REPLAY & c.s1.fill = f & c.s1.last)) -> c.fill[f].count > 0
  endforall;

liveness "every lookup and invalidation completes"
  !invalidate_valid & forall i : id_t do !requests[i].valid endforall;

-- ============================================================================
-- Reset
-- ============================================================================

startstate
begin
  undefine c;
  for w : way_t do
    c.line[w].valid := false;
  endfor;
  c.lru := 0;
  for f : fill_t do
    clear_fill(c.fill[f]);
  endfor;
  c.pool_used := 0;
  c.walking := false;
  clear_s1(c.s1);
  for r : record_t do
    dram[r] := 0;
    done_version[r] := 0;
  endfor;
  invalidate_valid := false;
  undefine invalidate_record;
  for i : id_t do
    requests[i].valid := false;
  endfor;
end;
