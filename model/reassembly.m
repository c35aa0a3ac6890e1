-- ============================================================================
-- reassembly.m : TCP reassembly hold and release pipeline
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  SEGMENTS         : 3;
  DUPLICATES       : 1;
  HOLD_WINDOW      : 2;
  WITHHOLD         : 2;
  HOLE_ENTRIES     : 1;
  LARGEST_LINES    : 2;
  RESERVE_SEGMENTS : 1;
  TOGGLES          : 2;
  STALL_LIMIT      : 12;

  -- Design switches, each false in the design as built
  NO_JOINS         : false;  -- a segment of a releasing flow is scanned
  NO_REFUSE_JOIN   : false;  -- a refused segment of a holding flow is scanned
  BACKWARD_CONTEXT : false;  -- a segment behind restarts the context
  READER_NOT_QUIET : false;  -- the reader starts without waiting for quiet
  NO_DECISION_WAIT : false;  -- the input takes a segment during a decision

  HOLD_ADMIT_LINES       : LARGEST_LINES * (1 + RESERVE_SEGMENTS);
  HOLD_ADMIT_DESCRIPTORS : 1 + RESERVE_SEGMENTS;
  HELD_LINES             : HOLD_ADMIT_LINES + 1;
  HELD_DESCRIPTORS       : HOLD_ADMIT_DESCRIPTORS + 1;
  ARRIVALS               : SEGMENTS + DUPLICATES;

type
  flow_t      : scalarset(2);
  segment_t   : 0..SEGMENTS-1;
  seq_t       : 0..SEGMENTS;
  arrival_t   : 0..ARRIVALS-1;
  arrivals_t  : 0..ARRIVALS;
  entry_t     : 0..HOLE_ENTRIES-1;
  slot_t      : 0..HELD_DESCRIPTORS-1;
  slots_t     : 0..HELD_DESCRIPTORS;
  lines_t     : 0..HELD_LINES;
  beats_t     : 1..2;
  beat_t      : 0..1;
  sends_t     : 0..2;
  withhold_t  : 0..WITHHOLD;
  stall_t     : 0..STALL_LIMIT;
  stage_t     : 1..4;
  timeout_t   : 0..HOLE_ENTRIES;

  source_t : enum { PORT, RELEASE };

  -- A segment k of a flow carries the bytes [k, k + 1) of its sequence space
  pipe_beat_t : record
    valid       : boolean;
    source      : source_t;
    flow        : flow_t;
    segment     : segment_t;
    arrival     : arrival_t;
    beats       : beats_t;
    first       : boolean;
    last        : boolean;
    fill        : boolean;
    in_sequence : boolean;
    found       : boolean;
    entry       : entry_t;
    waits       : boolean;
    diverted    : boolean;
  end;

  held_t : record
    arrival : arrival_t;
    segment : segment_t;
    beats   : beats_t;
    joined  : boolean;
  end;

  hole_t : record
    valid     : boolean;
    flow      : flow_t;
    start     : seq_t;
    tcp_end   : seq_t;
    releasing : boolean;
    fill      : boolean;
    reading   : boolean;
    count     : slots_t;
    list      : array[slot_t] of held_t;
  end;

  flow_state_t : record
    expected : seq_t;
    sends    : array[segment_t] of sends_t;
    accepted : arrivals_t;
    scanned  : array[arrival_t] of boolean;
  end;

  port_t : record
    busy    : boolean;
    flow    : flow_t;
    segment : segment_t;
    arrival : arrival_t;
    beats   : beats_t;
  end;

  offer_t : record
    valid   : boolean;
    flow    : flow_t;
    segment : segment_t;
    beats   : beats_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  enabled          : boolean;
  toggles          : 0..TOGGLES;
  duplicates       : 0..DUPLICATES;
  flows            : array[flow_t] of flow_state_t;
  stage            : array[stage_t] of pipe_beat_t;
  port             : port_t;
  withhold         : withhold_t;
  holes            : array[entry_t] of hole_t;
  lines_used       : lines_t;
  descriptors_used : slots_t;
  reader_active    : boolean;
  reader_entry     : entry_t;
  read_beat        : beat_t;
  stalled          : stall_t;
  offer            : offer_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function release_pending() : boolean;
begin
  for e : entry_t do
    if holes[e].valid & holes[e].releasing then
      return true;
    endif;
  endfor;
  return false;
end;

function ingress_quiet() : boolean;
begin
  if port.busy then
    return false;
  endif;
  for i : stage_t do
    if stage[i].valid & stage[i].source = PORT then
      return false;
    endif;
  endfor;
  return true;
end;

-- A segment whose entry is holding at S2 stops the input until its last S4
function decision_wait() : boolean;
begin
  if NO_DECISION_WAIT then
    return false;
  endif;
  for i : stage_t do
    if i >= 3 & stage[i].valid & stage[i].source = PORT & stage[i].waits then
      return true;
    endif;
  endfor;
  return false;
end;

function port_ready() : boolean;
begin
  return !port.busy & read_beat = 0 & withhold = 0 & !release_pending()
         & !decision_wait();
end;

-- Entry t - 1 can be flushed by the age scan
function may_time_out(t : timeout_t) : boolean;
begin
  return t = 0 | (holes[t - 1].valid & !holes[t - 1].releasing);
end;

function free_entry() : boolean;
begin
  for e : entry_t do
    if !holes[e].valid then
      return true;
    endif;
  endfor;
  return false;
end;

function held_by_rule1(f : flow_t; a : arrival_t) : boolean;
begin
  for e : entry_t do
    if holes[e].valid & holes[e].flow = f then
      for i : slot_t do
        if i < holes[e].count & holes[e].list[i].arrival = a
           & !holes[e].list[i].joined then
          return true;
        endif;
      endfor;
    endif;
  endfor;
  return false;
end;

procedure clear_beat(var b : pipe_beat_t);
begin
  undefine b;
  b.valid := false;
end;

procedure clear_hole(var h : hole_t);
begin
  undefine h;
  h.valid := false;
end;

-- Descriptor and a largest segment of lines, trimmed at the last beat
procedure divert(b : pipe_beat_t; e : entry_t; joined : boolean);
var n : slots_t;
begin
  if holes[e].reading then
    error "a segment joins a list that the reader has started";
  endif;
  if descriptors_used = HELD_DESCRIPTORS
     | lines_used + LARGEST_LINES > HELD_LINES then
    error "a diverted segment finds no room in the buffer";
  endif;
  n := holes[e].count;
  holes[e].list[n].arrival := b.arrival;
  holes[e].list[n].segment := b.segment;
  holes[e].list[n].beats := b.beats;
  holes[e].list[n].joined := joined;
  holes[e].count := n + 1;
  descriptors_used := descriptors_used + 1;
  lines_used := lines_used + LARGEST_LINES;
end;

procedure start_release(e : entry_t; fill : boolean);
begin
  holes[e].releasing := true;
  holes[e].fill := fill;
end;

-- ============================================================================
-- Scanner entry
-- ============================================================================

procedure scan(b : pipe_beat_t);
var f : flow_t;
var s : seq_t;
var x : seq_t;
var next : seq_t;
begin
  f := b.flow;
  s := b.segment;
  x := flows[f].expected;

  if flows[f].scanned[b.arrival] then
    error "a segment reaches the scanner twice";
  endif;

  -- Order against the earlier segments of the flow
  for a : arrival_t do
    if a < b.arrival & !flows[f].scanned[a] then
      if b.source = RELEASE then
        error "a released segment overtakes an earlier segment of its flow";
      elsif !held_by_rule1(f, a) then
        error "a segment overtakes an earlier segment of its flow";
      elsif s > x then
        error "a segment ahead is scanned before the held segments of its flow";
      endif;
    endif;
  endfor;

  if b.source = RELEASE & b.in_sequence & s != x then
    error "a filled hole is scanned out of sequence";
  endif;
  if b.source = RELEASE & b.fill & !b.in_sequence & s > x then
    error "a segment that joins a fill is scanned out of sequence";
  endif;

  -- Context after the segment
  if !enabled | s >= x then
    next := s + 1;
  elsif x - s > HOLD_WINDOW | BACKWARD_CONTEXT then
    next := s + 1;
  else
    next := x;
  endif;
  if enabled & next < x & x - s <= HOLD_WINDOW then
    error "the expected sequence moves backward";
  endif;
  flows[f].expected := next;
  flows[f].scanned[b.arrival] := true;
end;

-- ============================================================================
-- Clock
-- ============================================================================

procedure clock(timeout : timeout_t; toggle : boolean);
var table : array[entry_t] of hole_t;
var b : pipe_beat_t;
var taken : pipe_beat_t;
var e : entry_t;
var f : flow_t;
var s : seq_t;
var x : seq_t;
var pending : boolean;
var quiet : boolean;
var holding : boolean;
var room : boolean;
var available : boolean;
var found : boolean;
var released : boolean;
var head : held_t;
begin
  -- Lookups and decisions see the table as updated by earlier cycles
  table := holes;
  pending := release_pending();
  quiet := ingress_quiet();
  available := free_entry();
  room := descriptors_used + HOLD_ADMIT_DESCRIPTORS <= HELD_DESCRIPTORS
          & lines_used + HOLD_ADMIT_LINES <= HELD_LINES;

  -- --------------------------------------------------------------------------
  -- S4: release decision after a scanned last beat
  -- --------------------------------------------------------------------------

  b := stage[4];
  if b.valid & b.source = PORT & b.last & !b.diverted & b.found then
    e := b.entry;
    if !table[e].valid | table[e].flow != b.flow then
      error "the release names an entry of another flow";
    endif;
    if !table[e].releasing then
      x := flows[b.flow].expected;
      if x = table[e].start then
        start_release(e, true);
      elsif x > table[e].start then
        start_release(e, false);
      endif;
    endif;
  endif;

  -- --------------------------------------------------------------------------
  -- S3: class, hold decision, divert, scanner entry
  -- --------------------------------------------------------------------------

  b := stage[3];
  if b.valid & !b.first then
    b.diverted := stage[4].diverted;
    if b.diverted then
      b.entry := stage[4].entry;
    endif;
  elsif b.valid & b.source = RELEASE then
    b.diverted := false;
    scan(b);
  elsif b.valid then
    f := b.flow;
    s := b.segment;
    x := flows[f].expected;
    e := 0;
    holding := false;
    if b.found then
      e := b.entry;
      if !table[e].valid | table[e].flow != f then
        error "the hold decision names an entry of another flow";
      endif;
      holding := !table[e].releasing;
    else
      found := false;
      for i : entry_t do
        if !found & !table[i].valid then
          found := true;
          e := i;
        endif;
      endfor;
    endif;

    if b.found & !holding then
      b.diverted := !NO_JOINS;
      if b.diverted then
        divert(b, e, true);
      endif;
    elsif enabled & s > x & s - x <= HOLD_WINDOW
          & (!b.found | s = table[e].tcp_end)
          & (b.found | available) & room then
      b.diverted := true;
      if !b.found then
        for i : entry_t do
          if holes[i].valid & holes[i].flow = f then
            error "a second hole entry is created for a flow";
          endif;
        endfor;
        holes[e].valid := true;
        holes[e].flow := f;
        holes[e].start := s;
        holes[e].tcp_end := s;
        holes[e].releasing := false;
        holes[e].reading := false;
        holes[e].count := 0;
      endif;
      divert(b, e, false);
    elsif holding & s > x & !NO_REFUSE_JOIN then
      b.diverted := true;
      start_release(e, false);
      divert(b, e, true);
    else
      b.diverted := false;
    endif;
    if b.diverted | b.found then
      b.entry := e;
    else
      undefine b.entry;
    endif;
    if !b.diverted then
      scan(b);
    endif;
  endif;

  -- Held beat written; the last one returns the unused lines
  if b.valid & b.diverted & b.last then
    lines_used := lines_used - (LARGEST_LINES - b.beats);
    e := b.entry;
    if holes[e].list[holes[e].count - 1].arrival = b.arrival
       & !holes[e].list[holes[e].count - 1].joined then
      holes[e].tcp_end := b.segment + 1;
    endif;
  endif;
  stage[4] := b;
  if !b.valid then
    clear_beat(stage[4]);
  endif;

  -- --------------------------------------------------------------------------
  -- S2: decision wait for a flow that holds segments
  -- --------------------------------------------------------------------------

  b := stage[2];
  if b.valid & b.source = PORT & b.first & b.found then
    e := b.entry;
    stage[2].waits := table[e].valid & table[e].flow = b.flow
                      & !table[e].releasing;
  endif;

  -- --------------------------------------------------------------------------
  -- S1: hole lookup for a port first beat
  -- --------------------------------------------------------------------------

  b := stage[1];
  if b.valid & b.source = PORT & b.first then
    b.found := false;
    for i : entry_t do
      if table[i].valid & table[i].flow = b.flow then
        b.found := true;
        b.entry := i;
      endif;
    endfor;
  elsif b.valid & b.source = PORT then
    b.found := stage[2].found;
    b.waits := stage[2].waits;
    if b.found then
      b.entry := stage[2].entry;
    endif;
  endif;
  stage[3] := stage[2];
  stage[2] := b;

  -- --------------------------------------------------------------------------
  -- S0: arbiter, released beats first at a packet boundary
  -- --------------------------------------------------------------------------

  clear_beat(taken);
  released := false;
  if port.busy then
    taken.valid := true;
    taken.source := PORT;
    taken.flow := port.flow;
    taken.segment := port.segment;
    taken.arrival := port.arrival;
    taken.beats := port.beats;
    taken.first := false;
    taken.last := true;
    taken.fill := false;
    taken.in_sequence := false;
    undefine port;
    port.busy := false;
  elsif reader_active & (read_beat = 1 | withhold = 0) then
    e := reader_entry;
    head := holes[e].list[0];
    taken.valid := true;
    taken.source := RELEASE;
    taken.flow := holes[e].flow;
    taken.segment := head.segment;
    taken.arrival := head.arrival;
    taken.beats := head.beats;
    taken.first := read_beat = 0;
    taken.last := read_beat + 1 = head.beats;
    taken.fill := holes[e].fill;
    taken.in_sequence := holes[e].fill & !head.joined;
    released := true;
    if taken.last then
      read_beat := 0;
      lines_used := lines_used - head.beats;
      descriptors_used := descriptors_used - 1;
      for i : slot_t do
        if i + 1 < holes[e].count then
          holes[e].list[i] := holes[e].list[i + 1];
        endif;
      endfor;
      holes[e].count := holes[e].count - 1;
      undefine holes[e].list[holes[e].count];
      if holes[e].count = 0 then
        clear_hole(holes[e]);
        reader_active := false;
        undefine reader_entry;
      endif;
    else
      read_beat := 1;
    endif;
  elsif offer.valid then
    f := offer.flow;
    taken.valid := true;
    taken.source := PORT;
    taken.flow := f;
    taken.segment := offer.segment;
    taken.arrival := flows[f].accepted;
    taken.beats := offer.beats;
    taken.first := true;
    taken.last := offer.beats = 1;
    taken.fill := false;
    taken.in_sequence := false;
    flows[f].accepted := flows[f].accepted + 1;
    flows[f].sends[offer.segment] := flows[f].sends[offer.segment] + 1;
    if flows[f].sends[offer.segment] = 2 then
      duplicates := duplicates + 1;
    endif;
    if !taken.last then
      port.busy := true;
      port.flow := f;
      port.segment := taken.segment;
      port.arrival := taken.arrival;
      port.beats := taken.beats;
    endif;
  endif;
  if !taken.valid then
    clear_beat(taken);
  else
    taken.found := false;
    taken.waits := false;
  endif;
  stage[1] := taken;

  if taken.valid & taken.last then
    withhold := WITHHOLD;
  elsif withhold > 0 then
    withhold := withhold - 1;
  endif;

  -- --------------------------------------------------------------------------
  -- Release reader, age scan, CTRL
  -- --------------------------------------------------------------------------

  -- The reader starts only once nothing can still join the list
  if !reader_active & pending & (quiet | READER_NOT_QUIET) then
    found := false;
    for i : entry_t do
      if !found & table[i].valid & table[i].releasing & holes[i].valid then
        found := true;
        holes[i].reading := true;
        reader_active := true;
        reader_entry := i;
      endif;
    endfor;
  endif;

  if timeout > 0 & !holes[timeout - 1].releasing then
    start_release(timeout - 1, false);
  endif;

  -- Level-sensitive flush while reassembly is off
  if !enabled then
    for i : entry_t do
      if holes[i].valid & !holes[i].releasing then
        start_release(i, false);
      endif;
    endfor;
  endif;

  if toggle then
    enabled := !enabled;
    toggles := toggles + 1;
  endif;

  -- Progress bound on a pending release
  if pending & !released then
    if stalled = STALL_LIMIT then
      error "a pending release makes no progress";
    endif;
    stalled := stalled + 1;
  else
    stalled := 0;
  endif;
end;

-- ============================================================================
-- Reset
-- ============================================================================

procedure reset();
begin
  enabled := true;
  toggles := 0;
  duplicates := 0;
  for f : flow_t do
    flows[f].expected := 0;
    flows[f].accepted := 0;
    for k : segment_t do
      flows[f].sends[k] := 0;
    endfor;
    for a : arrival_t do
      flows[f].scanned[a] := false;
    endfor;
  endfor;
  for i : stage_t do
    clear_beat(stage[i]);
  endfor;
  undefine port;
  port.busy := false;
  withhold := 0;
  for e : entry_t do
    clear_hole(holes[e]);
  endfor;
  lines_used := 0;
  descriptors_used := 0;
  reader_active := false;
  undefine reader_entry;
  read_beat := 0;
  stalled := 0;
  undefine offer;
  offer.valid := false;
end;

startstate
begin
  reset();
end;

-- ============================================================================
-- Cycles
-- ============================================================================

ruleset f : flow_t; k : segment_t; n : beats_t;
        timeout : timeout_t; toggle : boolean do
  rule "cycle with a port segment"
    port_ready()
    & (flows[f].sends[k] = 0 | (flows[f].sends[k] = 1 & duplicates < DUPLICATES))
    & may_time_out(timeout)
    & (!toggle | toggles < TOGGLES)
  ==>
  begin
    offer.valid := true;
    offer.flow := f;
    offer.segment := k;
    offer.beats := n;
    clock(timeout, toggle);
    undefine offer;
    offer.valid := false;
  end;
end;

ruleset timeout : timeout_t; toggle : boolean do
  rule "cycle without a port segment"
    may_time_out(timeout)
    & (!toggle | toggles < TOGGLES)
  ==>
  begin
    clock(timeout, toggle);
  end;
end;

-- Ends the stuttering of a finished run
rule "reset after the traffic"
  !port.busy & !reader_active & withhold = 0
  & forall i : stage_t do !stage[i].valid endforall
  & forall e : entry_t do !holes[e].valid endforall
  & forall f : flow_t do forall k : segment_t do flows[f].sends[k] > 0
    endforall endforall
==>
begin
  reset();
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "at most one hole entry per flow"
  forall e : entry_t do forall d : entry_t do
    (e != d & holes[e].valid & holes[d].valid) -> holes[e].flow != holes[d].flow
  endforall endforall;

invariant "the input waits only for a flow that holds segments"
  release_pending()
  -> exists e : entry_t do holes[e].valid & holes[e].releasing & holes[e].count > 0
     endexists;

invariant "buffer counts stay within the buffer"
  lines_used <= HELD_LINES & descriptors_used <= HELD_DESCRIPTORS;

liveness "every accepted segment reaches the scanner"
  !port.busy
  & forall i : stage_t do !stage[i].valid endforall
  & forall e : entry_t do !holes[e].valid endforall
  & forall f : flow_t do forall a : arrival_t do
      a < flows[f].accepted -> flows[f].scanned[a]
    endforall endforall;
