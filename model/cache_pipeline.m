-- ============================================================================
-- cache_pipeline.m : record cache lookup, fill, invalidate and scrub pipeline
-- ============================================================================

-- One rule is one clock cycle. Stage s0 arbitrates between the replay
-- engine, the invalidations, a retried lookup, a wait-list re-entry, a new
-- lookup pair and the scrub, and stage s1 carries out exactly one of them
-- on the tags, the fill tables and the waiting lists. A hit on a good word
-- is answered in s1. A read of a failing word reaches s2, where its parity
-- check acts.

-- ============================================================================
-- Sizes
-- ============================================================================

const
  RECORDS  : 2;
  WAYS     : 1;
  CHANNELS : 1;
  FILLS    : 1;
  CHANNEL_WAITS : 2;
  WAITS    : 3;
  REQUESTS : 3;
  VERSIONS : 1;
  UPDATED  : 2;
  FAULTS   : 0;
  LANES    : 2;
  REPAIRS  : 3;
  FAULTY_COPIES : 2;
  TAG_FAULTS    : true;
  STALL         : false;

  -- Record r lives in channel r mod CHANNELS, and a fill entry keeps only
  -- the record's index within its channel
  LOCALS     : (RECORDS + CHANNELS - 1) / CHANNELS;
  COMPLETIONS : CHANNELS * FILLS;

  -- Failure choices of the cycle rule, none without failures
  FLIP_CHOICES  : FAULTS > 0 ? 3 : 0;
  FLIP_WAYS     : FAULTS > 0 ? WAYS : 1;

  -- Design switches, each false in the design as built
  NO_MERGE_FORWARD     : false;  -- a merge at install start is left off the walk
  SKIP_PRESENT         : false;  -- install without checking the set first
  STALE_AT_S0          : false;  -- replay reads the stale bit a cycle early
  NO_STALE_AT_START    : false;  -- an invalidation at install start leaves the fill unmarked
  FREE_AT_INSTALL      : false;  -- a fill entry is released when its replay is taken
  ALLOCATE_PAST_PARKED : false;  -- a new lookup allocates while lookups are parked
  SHARED_COMPARE       : false;  -- a lane compares against every channel's fills
  RETRY_EARLY          : false;  -- a retry goes ahead of its invalidation
  RETRY_UNCOUNTED      : false;  -- a retry enters without waiting for a free fill entry
  TAG_UNCHECKED        : false;  -- a lookup hits a way whose tag fails parity
  SCRUB_BUSY           : false;  -- the scrub also reads in lookup cycles
  NO_STALE_MARK        : false;  -- a parity invalidation leaves fills unmarked

  -- Without failures a scrub read changes nothing, so the pointer is held
  -- to keep it out of the state
  SCRUB_MOVES : FAULTS > 0 | SCRUB_BUSY;

type
  record_t  : 0..RECORDS-1;
  local_t   : 0..LOCALS-1;
  way_t     : 0..WAYS-1;
  channel_t : 0..CHANNELS-1;
  fill_t    : 0..FILLS-1;
  id_t      : 0..REQUESTS-1;
  lane_t    : 0..1;
  version_t : 0..VERSIONS;
  pool_t    : 0..WAITS;
  queue_t   : 0..WAITS-1;
  park_count_t   : 0..CHANNEL_WAITS;
  park_slot_t    : 0..CHANNEL_WAITS-1;
  fill_count_t   : 0..FILLS;
  done_count_t   : 0..COMPLETIONS;
  done_slot_t    : 0..COMPLETIONS-1;
  repair_t       : 0..REPAIRS-1;
  repair_count_t : 0..REPAIRS;

  op_t   : enum { OP_NONE, OP_LOOKUP, OP_INVALIDATE, OP_REPLAY, OP_SCRUB };
  flip_t : enum { FLIP_NONE, FLIP_TAG, FLIP_COPY0, FLIP_COPY1 };

  -- The tag field is what the tag flops read, and rec is the record whose
  -- data the line holds. They differ only after a tag bit flip.
  line_t : record
    valid    : boolean;
    tag      : record_t;
    rec      : record_t;
    version  : version_t;
    tag_bad  : boolean;
    data_bad : array[lane_t] of boolean;
    detected : boolean;
  end;

  lane_state_t : record
    valid   : boolean;
    id      : id_t;
    rec     : record_t;
    retried : boolean;
    reentry : boolean;
  end;

  fill_state_t : record
    valid     : boolean;
    local     : local_t;
    stale     : boolean;
    returned  : boolean;
    started   : boolean;
    failed    : boolean;
    alloc_version : version_t;
    version   : version_t;
    count     : pool_t;
    waiting   : array[queue_t] of id_t;
  end;

  wait_list_t : record
    count : park_count_t;
    entry : array[park_slot_t] of id_t;
  end;

  completion_t : record
    channel : channel_t;
    fill    : fill_t;
  end;

  s1_t : record
    op      : op_t;
    lane    : array[lane_t] of lane_state_t;
    rec     : record_t;
    parity  : boolean;
    channel : channel_t;
    fill    : fill_t;
    id      : id_t;
    first   : boolean;
    last    : boolean;
    stale   : boolean;
    way     : way_t;
  end;

  read_t : record
    valid   : boolean;
    id      : id_t;
    rec     : record_t;
    version : version_t;
    way     : way_t;
    retried : boolean;
  end;

  s2_t : record
    op      : op_t;
    lane    : array[lane_t] of read_t;
    way     : way_t;
    rec     : record_t;
    tag_bad : boolean;
    bad     : boolean;
  end;

  request_state_t : record
    valid       : boolean;
    rec         : record_t;
    min_version : version_t;
  end;

  -- One entry per failure: the invalidation, then the retry if any
  repair_entry_t : record
    rec   : record_t;
    retry : boolean;
    id    : id_t;
  end;

  -- The owned flags are ghost state: a fill ID is owned from its
  -- allocation until the last replay step of its fill
  cache_t : record
    line         : array[way_t] of line_t;
    lru          : way_t;
    fill         : array[channel_t] of array[fill_t] of fill_state_t;
    owned        : array[channel_t] of array[fill_t] of boolean;
    park         : array[channel_t] of wait_list_t;
    turn         : channel_t;
    done         : array[done_slot_t] of completion_t;
    done_count   : done_count_t;
    pool_used    : pool_t;
    walking      : boolean;
    current      : completion_t;
    scrub        : way_t;
    repair       : array[repair_t] of repair_entry_t;
    repair_count : repair_count_t;
    invalidated  : boolean;
    s1           : s1_t;
    s2           : s2_t;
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
  stalled            : boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function channel_of(r : record_t) : channel_t;
begin
  return r % CHANNELS;
end;

function local_of(r : record_t) : local_t;
begin
  return r / CHANNELS;
end;

function record_of(ch : channel_t; l : local_t) : record_t;
begin
  return l * CHANNELS + ch;
end;

procedure respond(id : id_t; r : record_t; failed : boolean; v : version_t;
                  bad : boolean);
begin
  if !requests[id].valid then
    error "response for a request that is not outstanding";
  endif;
  if requests[id].rec != r then
    error "response carries another record";
  endif;
  if !failed & bad then
    error "result from a failed word delivered";
  endif;
  if !failed & v < requests[id].min_version then
    error "lookup after an invalidation served with old data";
  endif;
  undefine requests[id];
  requests[id].valid := false;
end;

function free_fills(ch : channel_t) : fill_count_t;
var n : fill_count_t;
begin
  n := 0;
  for f : fill_t do
    if !c.fill[ch][f].valid then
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

-- Lanes in s1 on a channel, and the re-entries and retries among them,
-- which may allocate past the wait list
function s1_lanes_on(ch : channel_t; claims_only : boolean) : 0..2;
var n : 0..2;
begin
  n := 0;
  if c.s1.op = OP_LOOKUP then
    for l : lane_t do
      if c.s1.lane[l].valid & channel_of(c.s1.lane[l].rec) = ch
         & (c.s1.lane[l].reentry | c.s1.lane[l].retried | !claims_only) then
        n := n + 1;
      endif;
    endfor;
  endif;
  return n;
end;

function wait_room(ch : channel_t; lanes : 0..2) : boolean;
begin
  return c.park[ch].count + s1_lanes_on(ch, false) + lanes <= CHANNEL_WAITS;
end;

function returnable(ch : 0..1; f : 0..FILLS) : boolean;
begin
  if f = 0 then
    return true;
  endif;
  if ch >= CHANNELS then
    return false;
  endif;
  return c.fill[ch][f - 1].valid & !c.fill[ch][f - 1].returned;
end;

-- Data read at the R beat may differ from the data held at allocation only
-- when the record was written in between
function early_differs(ch : 0..1; f : 0..FILLS) : boolean;
begin
  if f = 0 | ch >= CHANNELS then
    return false;
  endif;
  return c.fill[ch][f - 1].alloc_version
         != dram[record_of(ch, c.fill[ch][f - 1].local)];
end;

function failing_words() : 0..3 * WAYS;
var n : 0..3 * WAYS;
begin
  n := 0;
  for w : way_t do
    if c.line[w].valid then
      if c.line[w].tag_bad then n := n + 1; endif;
      for p : lane_t do
        if c.line[w].data_bad[p] then n := n + 1; endif;
      endfor;
    endif;
  endfor;
  return n;
end;

-- Places that hold an outstanding lookup: lanes of s1 and s2, a replay step
-- in s1, the fill lists, the wait lists and the repair retries
function places(id : id_t) : 0..7;
var n : 0..7;
begin
  n := 0;
  if c.s1.op = OP_LOOKUP then
    for l : lane_t do
      if c.s1.lane[l].valid & c.s1.lane[l].id = id & n < 7 then n := n + 1; endif;
    endfor;
  endif;
  if c.s1.op = OP_REPLAY & c.s1.id = id & n < 7 then n := n + 1; endif;
  if c.s2.op = OP_LOOKUP then
    for l : lane_t do
      if c.s2.lane[l].valid & c.s2.lane[l].id = id & n < 7 then n := n + 1; endif;
    endfor;
  endif;
  for ch : channel_t do
    for f : fill_t do
      if c.owned[ch][f] then
        for i : queue_t do
          if i < c.fill[ch][f].count & c.fill[ch][f].waiting[i] = id & n < 7 then
            n := n + 1;
          endif;
        endfor;
      endif;
    endfor;
    for i : park_slot_t do
      if i < c.park[ch].count & c.park[ch].entry[i] = id & n < 7 then n := n + 1; endif;
    endfor;
  endfor;
  for i : repair_t do
    if i < c.repair_count & c.repair[i].retry & c.repair[i].id = id & n < 7 then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure push_repair(var n : cache_t; r : record_t; retry : boolean; id : id_t);
begin
  if n.repair_count = REPAIRS then
    error "repair queue overflow";
  endif;
  n.repair[n.repair_count].rec := r;
  n.repair[n.repair_count].retry := retry;
  if retry then
    n.repair[n.repair_count].id := id;
  endif;
  n.repair_count := n.repair_count + 1;
end;

procedure pop_repair(var n : cache_t);
begin
  for i : repair_t do
    if i + 1 < n.repair_count then
      n.repair[i] := n.repair[i + 1];
    endif;
  endfor;
  n.repair_count := n.repair_count - 1;
  undefine n.repair[n.repair_count];
  n.invalidated := false;
end;

function flip_of(choice : 0..3) : flip_t;
begin
  switch choice
    case 0: return FLIP_NONE;
    case 1: return FLIP_TAG;
    case 2: return FLIP_COPY0;
  else
    return FLIP_COPY1;
  endswitch;
end;

-- A failure is drawn only where a read meets it in this cycle: a probe or
-- hit in s1, or a scrub read chosen in an idle cycle
function flip_applies(flip : flip_t; w : way_t; no_lanes : boolean) : boolean;
var probe : boolean;
var lane : lane_t;
begin
  if !c.line[w].valid | failing_words() >= FAULTS | c.repair_count > 0
     | c.s2.op != OP_NONE then
    return false;
  endif;
  if flip = FLIP_TAG & !TAG_FAULTS | flip = FLIP_COPY1 & FAULTY_COPIES < 2 then
    return false;
  endif;
  if no_lanes & w = c.scrub then
    return true;
  endif;
  if flip = FLIP_TAG then
    return c.s1.op = OP_LOOKUP | c.s1.op = OP_INVALIDATE | c.s1.op = OP_REPLAY;
  endif;
  if flip = FLIP_COPY0 then lane := 0; else lane := 1; endif;
  return c.s1.op = OP_LOOKUP & c.s1.lane[lane].valid & !c.line[w].tag_bad
         & c.line[w].tag = c.s1.lane[lane].rec;
end;

procedure clear_fill(var f : fill_state_t);
begin
  undefine f;
  f.valid := false;
end;

procedure clear_line(var l : line_t);
begin
  undefine l;
  l.valid := false;
end;

procedure clear_s1(var s : s1_t);
begin
  undefine s;
  s.op := OP_NONE;
end;

procedure clear_s2(var s : s2_t);
begin
  undefine s;
  s.op := OP_NONE;
end;

-- A failing read marks the line it read, if the line is still there
procedure mark_detected(var l : line_t; r : record_t);
begin
  if l.valid & l.rec = r & (l.data_bad[0] | l.data_bad[1]) then
    l.detected := true;
  endif;
end;

-- ============================================================================
-- Clock
-- ============================================================================

-- Inputs for the cycle: lanes (0 none, 1 + record), the last R beat of a
-- fill on each channel (0 none, 1 + fill), the channel whose beat carries
-- an error (0 none, 1 + channel), whether DRAM returned the data it held
-- at the allocation or at the R beat, and a failure met by a read in this
-- cycle (0 none, else tag, copy 0 or copy 1, and its way).
ruleset lane0 : 0..RECORDS; lane1 : 0..RECORDS;
        r_fill0 : 0..FILLS; r_fill1 : 0..FILLS; r_error : 0..2; r_early : boolean;
        flip_choice : 0..FLIP_CHOICES; flip_way : 0..FLIP_WAYS-1 do
rule "cycle"
  (lane0 != 0 | lane1 = 0)
  & (lane1 = 0 | LANES = 2)
  & returnable(0, r_fill0) & returnable(1, r_fill1) & (r_fill0 = 0 | !stalled)
  & (r_error = 0 | r_error = 1 & r_fill0 != 0 | r_error = 2 & r_fill1 != 0)
  & (!r_early | early_differs(0, r_fill0) | early_differs(1, r_fill1))
  & (flip_choice = 0 | flip_applies(flip_of(flip_choice), flip_way, lane0 = 0))
==>
var n : cache_t;
var flip : flip_t;
var ids : array[lane_t] of id_t;
var want : array[lane_t] of boolean;
var hit : boolean;
var found : boolean;
var present : boolean;
var victim : way_t;
var new_fill : array[lane_t] of boolean;
var fill_channel : array[lane_t] of channel_t;
var fill_of : array[lane_t] of fill_t;
var lane_channel : channel_t;
var lane_local : local_t;
var lanes_new : 0..2;
var lanes_new_on : array[channel_t] of 0..2;
var replay_wants : boolean;
var take : completion_t;
var take_first : boolean;
var released : boolean;
var stale : boolean;
var id_ok : boolean;
var assigned : boolean;
var read_way : way_t;
var room : boolean;
var cap_ok : boolean;
var repair_wants : boolean;
var retry_ready : boolean;
var reentry_wants : array[channel_t] of boolean;
var reentry_channel : channel_t;
var reentry_found : boolean;
var parked : id_t;
var any_hit : boolean;
var flipped : boolean;
var r_fill : 0..FILLS;
var rec : record_t;
var remaining : pool_t;
begin
  -- A failure is drawn when a read first meets it, in the cycle of that
  -- read, so that lines with an unread failure do not multiply the states
  flip := flip_of(flip_choice);
  flipped := false;
  if flip = FLIP_TAG
     & (c.s1.op = OP_LOOKUP | c.s1.op = OP_INVALIDATE | c.s1.op = OP_REPLAY) then
    flipped := true;
    c.line[flip_way].tag_bad := true;
    if c.s1.op = OP_LOOKUP then
      c.line[flip_way].tag := c.s1.lane[0].rec;
    endif;
  elsif (flip = FLIP_COPY0 | flip = FLIP_COPY1) & c.s1.op = OP_LOOKUP then
    for l : lane_t do
      if !flipped & c.s1.lane[l].valid & (l = 0) = (flip = FLIP_COPY0)
         & !c.line[flip_way].tag_bad & c.line[flip_way].tag = c.s1.lane[l].rec then
        flipped := true;
        c.line[flip_way].data_bad[l] := true;
      endif;
    endfor;
  endif;

  n := c;

  -- The replay engine's pick is needed by s1 in the same cycle: the walk
  -- in progress, else the head of the completion queue
  replay_wants := c.walking | c.done_count > 0;
  take_first := !c.walking & c.done_count > 0;
  if c.walking then
    take := c.current;
  elsif c.done_count > 0 then
    take := c.done[0];
  else
    undefine take;
  endif;

  -- --------------------------------------------------------------------------
  -- s2: data parity of hits and scrub reads
  -- --------------------------------------------------------------------------

  clear_s2(n.s2);

  if c.s2.op = OP_LOOKUP then
    for l : lane_t do
      if c.s2.lane[l].valid then
        if c.s2.lane[l].retried then
          respond(c.s2.lane[l].id, c.s2.lane[l].rec, true, c.s2.lane[l].version, true);
          push_repair(n, c.s2.lane[l].rec, false, c.s2.lane[l].id);
        else
          -- Discard the result and retry after the line's invalidation
          push_repair(n, c.s2.lane[l].rec, true, c.s2.lane[l].id);
        endif;
        mark_detected(n.line[c.s2.lane[l].way], c.s2.lane[l].rec);
      endif;
    endfor;

  elsif c.s2.op = OP_SCRUB then
    if c.s2.tag_bad then
      clear_line(n.line[c.s2.way]);
    elsif c.s2.bad then
      push_repair(n, c.s2.rec, false, 0);
      mark_detected(n.line[c.s2.way], c.s2.rec);
    endif;
  endif;

  -- --------------------------------------------------------------------------
  -- s1
  -- --------------------------------------------------------------------------

  -- Tag parity of every way of a probed set. A failing way does not hit and
  -- is cleared.
  if (c.s1.op = OP_LOOKUP | c.s1.op = OP_INVALIDATE | c.s1.op = OP_REPLAY)
     & !TAG_UNCHECKED then
    for w : way_t do
      if c.line[w].valid & c.line[w].tag_bad then
        clear_line(n.line[w]);
      endif;
    endfor;
  endif;

  if c.s1.op = OP_LOOKUP then
    n.s2.op := OP_LOOKUP;
    any_hit := false;

    for l : lane_t do
      new_fill[l] := false;
      undefine n.s2.lane[l];
      n.s2.lane[l].valid := false;
      if c.s1.lane[l].valid then
        hit := false;
        for w : way_t do
          if !hit & c.line[w].valid & c.line[w].tag = c.s1.lane[l].rec
             & (!c.line[w].tag_bad | TAG_UNCHECKED) then
            hit := true;

            -- A scrub read in this cycle takes the data RAM port address
            read_way := w;
            if SCRUB_BUSY & c.line[c.scrub].valid then
              read_way := c.scrub;
            endif;

            if c.s1.lane[l].retried & c.line[read_way].detected then
              error "retried lookup read the line that failed";
            endif;
            if c.s1.lane[l].retried then
              error "retried lookup hits";
            endif;
            if c.line[read_way].data_bad[l] then
              any_hit := true;
              n.s2.lane[l].valid := true;
              n.s2.lane[l].id := c.s1.lane[l].id;
              n.s2.lane[l].rec := c.line[read_way].rec;
              n.s2.lane[l].version := c.line[read_way].version;
              n.s2.lane[l].way := read_way;
              n.s2.lane[l].retried := c.s1.lane[l].retried;
            else
              respond(c.s1.lane[l].id, c.line[read_way].rec, false,
                      c.line[read_way].version, false);
            endif;
            n.lru := w;
            if w = c.scrub & SCRUB_MOVES then
              if c.scrub = WAYS - 1 then n.scrub := 0; else n.scrub := c.scrub + 1; endif;
            endif;
          endif;
        endfor;

        if !hit then
          lane_channel := channel_of(c.s1.lane[l].rec);
          lane_local := local_of(c.s1.lane[l].rec);
          found := false;

          -- Lane 1 joins the fill that lane 0 opened in this cycle
          if l = 1 & c.s1.lane[0].valid & new_fill[0]
             & c.s1.lane[0].rec = c.s1.lane[1].rec then
            found := true;
            fill_channel[1] := fill_channel[0];
            fill_of[1] := fill_of[0];
          endif;

          -- Merge: valid, not stale, no error and replay not yet taken. A
          -- fill whose replay is taken at s0 in this cycle still merges
          -- (forwarding).
          for ch : channel_t do
            for f : fill_t do
              released := FREE_AT_INSTALL & take_first
                          & take.channel = ch & take.fill = f;
              if !found & (ch = lane_channel | SHARED_COMPARE)
                 & c.fill[ch][f].valid & !released
                 & c.fill[ch][f].local = lane_local
                 & !c.fill[ch][f].stale & !c.fill[ch][f].started
                 & !c.fill[ch][f].failed then
                found := true;
                fill_channel[l] := ch;
                fill_of[l] := f;
              endif;
            endfor;
          endfor;
          if found & fill_channel[l] != lane_channel then
            error "lookup joined a fill of the other channel";
          endif;

          -- Allocate: a free entry of the lane's channel, while nothing is
          -- parked on it or when the lookup re-enters or is a retry
          if !found & (n.park[lane_channel].count = 0 | c.s1.lane[l].reentry
                       | c.s1.lane[l].retried | ALLOCATE_PAST_PARKED) then
            for f : fill_t do
              released := FREE_AT_INSTALL & take_first
                          & take.channel = lane_channel & take.fill = f;
              if !found & (!c.fill[lane_channel][f].valid | released)
                 & !(l = 1 & new_fill[0] & fill_channel[0] = lane_channel
                     & fill_of[0] = f) then
                if c.owned[lane_channel][f] then
                  error "fill ID taken while its fill is still replayed";
                endif;
                found := true;
                fill_channel[l] := lane_channel;
                fill_of[l] := f;
                new_fill[l] := true;
                n.owned[lane_channel][f] := true;
                clear_fill(n.fill[lane_channel][f]);
                n.fill[lane_channel][f].valid := true;
                n.fill[lane_channel][f].local := lane_local;
                n.fill[lane_channel][f].stale := false;
                n.fill[lane_channel][f].returned := false;
                n.fill[lane_channel][f].started := false;
                n.fill[lane_channel][f].failed := false;
                n.fill[lane_channel][f].alloc_version := dram[c.s1.lane[l].rec];
                n.fill[lane_channel][f].count := 0;
              endif;
            endfor;
          endif;

          if found then
            if n.pool_used = WAITS
               | n.fill[fill_channel[l]][fill_of[l]].count = WAITS then
              error "miss with no free waiting entry";
            endif;
            n.fill[fill_channel[l]][fill_of[l]].waiting[n.fill[fill_channel[l]][fill_of[l]].count]
              := c.s1.lane[l].id;
            n.fill[fill_channel[l]][fill_of[l]].count
              := n.fill[fill_channel[l]][fill_of[l]].count + 1;
            n.pool_used := n.pool_used + 1;
          elsif c.s1.lane[l].reentry then
            error "re-entered lookup finds no free fill entry";
          elsif c.s1.lane[l].retried then
            error "retried lookup finds no free fill entry";
          else
            -- Park at the tail of the channel's wait list
            if n.park[lane_channel].count = CHANNEL_WAITS then
              error "wait list overflow";
            endif;
            n.park[lane_channel].entry[n.park[lane_channel].count] := c.s1.lane[l].id;
            n.park[lane_channel].count := n.park[lane_channel].count + 1;
          endif;
        endif;
      endif;
    endfor;
    if !any_hit then
      clear_s2(n.s2);
    endif;

  elsif c.s1.op = OP_INVALIDATE then
    for w : way_t do
      if c.line[w].valid & !c.line[w].tag_bad & c.line[w].tag = c.s1.rec then
        clear_line(n.line[w]);
      endif;
    endfor;
    if !c.s1.parity | !NO_STALE_MARK then
      for ch : channel_t do
        for f : fill_t do
          released := (FREE_AT_INSTALL | NO_STALE_AT_START) & take_first
                      & take.channel = ch & take.fill = f;
          if c.fill[ch][f].valid & !released
             & record_of(ch, c.fill[ch][f].local) = c.s1.rec then
            n.fill[ch][f].stale := true;
          endif;
        endfor;
      endfor;
    endif;
    if !c.s1.parity then
      -- Done pulse: every lookup accepted from now on sees the new data
      done_version[c.s1.rec] := dram[c.s1.rec];
      invalidate_valid := false;
      undefine invalidate_record;
    endif;

  elsif c.s1.op = OP_REPLAY then
    rec := record_of(c.s1.channel, c.fill[c.s1.channel][c.s1.fill].local);
    if STALE_AT_S0 then
      stale := c.s1.stale;
    else
      stale := c.fill[c.s1.channel][c.s1.fill].stale;
    endif;
    if c.s1.first & !stale & !c.fill[c.s1.channel][c.s1.fill].failed then
      present := false;
      for w : way_t do
        if c.line[w].valid & !c.line[w].tag_bad & c.line[w].tag = rec then
          present := true;
        endif;
      endfor;
      if !present | SKIP_PRESENT then
        victim := c.lru;
        for w : way_t do
          if !c.line[w].valid | c.line[w].tag_bad then
            victim := w;
          endif;
        endfor;
        clear_line(n.line[victim]);
        n.line[victim].valid := true;
        n.line[victim].tag := rec;
        n.line[victim].rec := rec;
        n.line[victim].version := c.fill[c.s1.channel][c.s1.fill].version;
        n.line[victim].tag_bad := false;
        n.line[victim].data_bad[0] := false;
        n.line[victim].data_bad[1] := false;
        n.line[victim].detected := false;
        n.lru := victim;
      endif;
    endif;
    respond(c.s1.id, rec, c.fill[c.s1.channel][c.s1.fill].failed,
            c.fill[c.s1.channel][c.s1.fill].version, false);
    if c.s1.last then
      if c.fill[c.s1.channel][c.s1.fill].count != 0 then
        error "fill entry freed with lookups on its list";
      endif;
      clear_fill(n.fill[c.s1.channel][c.s1.fill]);
      n.owned[c.s1.channel][c.s1.fill] := false;
    endif;

  elsif c.s1.op = OP_SCRUB then
    if c.line[c.s1.way].valid then
      n.s2.op := OP_SCRUB;
      n.s2.way := c.s1.way;
      n.s2.rec := c.line[c.s1.way].tag;
      n.s2.tag_bad := c.line[c.s1.way].tag_bad;
      n.s2.bad := c.line[c.s1.way].data_bad[0] | c.line[c.s1.way].data_bad[1];
    endif;
  endif;

  -- --------------------------------------------------------------------------
  -- s0
  -- --------------------------------------------------------------------------

  lanes_new := 0;
  for ch : channel_t do
    lanes_new_on[ch] := 0;
  endfor;
  if lane0 != 0 then
    lanes_new := lanes_new + 1;
    lanes_new_on[channel_of(lane0 - 1)] := lanes_new_on[channel_of(lane0 - 1)] + 1;
  endif;
  if lane1 != 0 then
    lanes_new := lanes_new + 1;
    lanes_new_on[channel_of(lane1 - 1)] := lanes_new_on[channel_of(lane1 - 1)] + 1;
  endif;

  -- A queued repair holds back re-entries and new lookups, so that its
  -- retry enters ahead of them. The retry never parks, so it waits until
  -- its channel has a free fill entry beyond those of its lanes in s1.
  repair_wants := c.repair_count > 0 & (!c.invalidated | RETRY_EARLY);
  retry_ready := c.repair_count > 0 & c.repair[0].retry & (c.invalidated | RETRY_EARLY);
  room := WAITS - c.pool_used >= s1_lanes() + 1;
  if c.repair_count > 0 then
    room := room & free_fills(channel_of(c.repair[0].rec))
                   > s1_lanes_on(channel_of(c.repair[0].rec), false);
  endif;

  -- A channel re-enters its head while it has a free entry that no
  -- re-entry or retry in s1 has claimed, and the two channels alternate
  reentry_found := false;
  for ch : channel_t do
    reentry_wants[ch] := c.park[ch].count > 0 & c.repair_count = 0
                         & free_fills(ch) > s1_lanes_on(ch, true)
                         & WAITS - c.pool_used >= s1_lanes() + 1;
  endfor;
  if reentry_wants[c.turn] then
    reentry_found := true;
    reentry_channel := c.turn;
  else
    for ch : channel_t do
      if !reentry_found & reentry_wants[ch] then
        reentry_found := true;
        reentry_channel := ch;
      endif;
    endfor;
  endif;

  cap_ok := true;
  for ch : channel_t do
    if !wait_room(ch, lanes_new_on[ch]) then
      cap_ok := false;
    endif;
  endfor;

  clear_s1(n.s1);
  if replay_wants then
    -- The list is read after s1's merge, so a lookup that merged onto the
    -- fill in this cycle is served by the walk
    if take_first then
      for i : done_slot_t do
        if i + 1 < c.done_count then
          n.done[i] := c.done[i + 1];
        endif;
      endfor;
      n.done_count := c.done_count - 1;
      undefine n.done[n.done_count];
      if FREE_AT_INSTALL then
        n.fill[take.channel][take.fill].valid := false;
      endif;
    endif;
    n.fill[take.channel][take.fill].started := true;
    remaining := n.fill[take.channel][take.fill].count;
    n.s1.op := OP_REPLAY;
    n.s1.channel := take.channel;
    n.s1.fill := take.fill;
    n.s1.id := n.fill[take.channel][take.fill].waiting[0];
    n.s1.first := take_first;
    if NO_MERGE_FORWARD then
      n.s1.last := c.fill[take.channel][take.fill].count = 1;
    else
      n.s1.last := remaining = 1;
    endif;
    n.s1.stale := c.fill[take.channel][take.fill].stale;
    for i : queue_t do
      if i + 1 < remaining then
        n.fill[take.channel][take.fill].waiting[i]
          := n.fill[take.channel][take.fill].waiting[i + 1];
      endif;
    endfor;
    n.fill[take.channel][take.fill].count := remaining - 1;
    undefine n.fill[take.channel][take.fill].waiting[remaining - 1];
    n.pool_used := n.pool_used - 1;
    n.walking := !n.s1.last;
    if n.walking then
      n.current := take;
    else
      undefine n.current;
    endif;

  elsif RETRY_EARLY & retry_ready & room then
    n.s1.op := OP_LOOKUP;
    n.s1.lane[0].valid := true;
    n.s1.lane[0].id := c.repair[0].id;
    n.s1.lane[0].rec := c.repair[0].rec;
    n.s1.lane[0].retried := true;
    n.s1.lane[0].reentry := false;
    n.s1.lane[1].valid := false;
    pop_repair(n);

  elsif repair_wants then
    n.s1.op := OP_INVALIDATE;
    n.s1.rec := c.repair[0].rec;
    n.s1.parity := true;
    if c.repair[0].retry then
      n.invalidated := true;
    else
      pop_repair(n);
    endif;

  elsif invalidate_valid then
    n.s1.op := OP_INVALIDATE;
    n.s1.rec := invalidate_record;
    n.s1.parity := false;

  elsif retry_ready & (room | RETRY_UNCOUNTED & WAITS - c.pool_used >= s1_lanes() + 1) then
    -- Retries enter on lane 0
    n.s1.op := OP_LOOKUP;
    n.s1.lane[0].valid := true;
    n.s1.lane[0].id := c.repair[0].id;
    n.s1.lane[0].rec := c.repair[0].rec;
    n.s1.lane[0].retried := true;
    n.s1.lane[0].reentry := false;
    n.s1.lane[1].valid := false;
    pop_repair(n);

  elsif reentry_found then
    -- Re-entries enter on lane 0
    -- The list is read after s1's pushes of this cycle
    parked := n.park[reentry_channel].entry[0];
    for i : park_slot_t do
      if i + 1 < n.park[reentry_channel].count then
        n.park[reentry_channel].entry[i] := n.park[reentry_channel].entry[i + 1];
      endif;
    endfor;
    n.park[reentry_channel].count := n.park[reentry_channel].count - 1;
    undefine n.park[reentry_channel].entry[n.park[reentry_channel].count];
    n.turn := (reentry_channel + 1) % CHANNELS;
    n.s1.op := OP_LOOKUP;
    n.s1.lane[0].valid := true;
    n.s1.lane[0].id := parked;
    n.s1.lane[0].rec := requests[parked].rec;
    n.s1.lane[0].retried := false;
    n.s1.lane[0].reentry := true;
    n.s1.lane[1].valid := false;

  elsif lanes_new > 0 & c.repair_count = 0 & cap_ok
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
          n.s1.lane[l].retried := false;
          n.s1.lane[l].reentry := false;
          requests[ids[l]].valid := true;
          requests[ids[l]].rec := n.s1.lane[l].rec;
          requests[ids[l]].min_version := done_version[n.s1.lane[l].rec];
        endif;
      endfor;
    endif;
  endif;

  -- Scrub: idle tag-stage cycles only, invalid lines skipped. A read that
  -- finds no failure changes nothing and is left out.
  if n.s1.op = OP_NONE then
    if flip != FLIP_NONE & !flipped & flip_way = c.scrub & n.line[c.scrub].valid
       & !(n.line[c.scrub].tag_bad | n.line[c.scrub].data_bad[0]
           | n.line[c.scrub].data_bad[1]) then
      flipped := true;
      if flip = FLIP_TAG then
        n.line[c.scrub].tag_bad := true;
      elsif flip = FLIP_COPY0 then
        n.line[c.scrub].data_bad[0] := true;
      else
        n.line[c.scrub].data_bad[1] := true;
      endif;
    endif;
    if n.line[c.scrub].valid
       & (n.line[c.scrub].tag_bad | n.line[c.scrub].data_bad[0] | n.line[c.scrub].data_bad[1]) then
      n.s1.op := OP_SCRUB;
      n.s1.way := c.scrub;
    endif;
    if SCRUB_MOVES then
      if c.scrub = WAYS - 1 then n.scrub := 0; else n.scrub := c.scrub + 1; endif;
    endif;
  endif;

  -- --------------------------------------------------------------------------
  -- R: last beats join the completion queue, channel 0 first
  -- --------------------------------------------------------------------------

  for ch : channel_t do
    if ch = 0 then r_fill := r_fill0; else r_fill := r_fill1; endif;
    if r_fill != 0 then
      rec := record_of(ch, c.fill[ch][r_fill - 1].local);
      n.fill[ch][r_fill - 1].returned := true;
      n.fill[ch][r_fill - 1].failed := r_error = ch + 1;
      if r_early then
        n.fill[ch][r_fill - 1].version := c.fill[ch][r_fill - 1].alloc_version;
      else
        n.fill[ch][r_fill - 1].version := dram[rec];
      endif;
      undefine n.fill[ch][r_fill - 1].alloc_version;
      if n.done_count = COMPLETIONS then
        error "completion queue overflow";
      endif;
      n.done[n.done_count].channel := ch;
      n.done[n.done_count].fill := r_fill - 1;
      n.done_count := n.done_count + 1;
    endif;
  endfor;

  c := n;
end;
end;

-- ============================================================================
-- Command engine: DRAM write, then invalidation
-- ============================================================================

-- The host writes records 0 to UPDATED - 1 only
ruleset r : record_t do
  rule "host updates a record and the engine invalidates it"
    !invalidate_valid & r < UPDATED & dram[r] < VERSIONS
  ==>
  begin
    dram[r] := dram[r] + 1;
    invalidate_valid := true;
    invalidate_record := r;
  end;
end;

-- A stalled channel 0 never returns another beat
rule "channel 0 stops answering"
  STALL & !stalled
==>
begin
  stalled := true;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "no line older than its last invalidation"
  forall w : way_t do
    (c.line[w].valid & !c.line[w].tag_bad)
    -> c.line[w].version >= done_version[c.line[w].rec]
  endforall;

invariant "a record is held in one way at most"
  forall v : way_t do forall w : way_t do
    (v != w & c.line[v].valid & c.line[w].valid & !c.line[v].tag_bad & !c.line[w].tag_bad)
    -> c.line[v].rec != c.line[w].rec
  endforall endforall;

invariant "a passing tag names the line's record"
  forall w : way_t do
    (c.line[w].valid & !c.line[w].tag_bad) -> c.line[w].tag = c.line[w].rec
  endforall;

invariant "every open fill has a waiting lookup"
  forall ch : channel_t do forall f : fill_t do
    (c.fill[ch][f].valid
     & !(c.walking & c.current.channel = ch & c.current.fill = f)
     & !(c.s1.op = OP_REPLAY & c.s1.channel = ch & c.s1.fill = f & c.s1.last))
    -> c.fill[ch][f].count > 0
  endforall endforall;

invariant "every outstanding lookup is held in exactly one place"
  forall i : id_t do
    places(i) = (requests[i].valid ? 1 : 0)
  endforall;

liveness "every lookup and invalidation completes"
  !invalidate_valid & c.repair_count = 0
  & forall i : id_t do !requests[i].valid endforall;

liveness "the last channel's lookups complete while channel 0 is stalled"
  !stalled
  | forall i : id_t do
      !(requests[i].valid & channel_of(requests[i].rec) = CHANNELS - 1)
    endforall;

-- ============================================================================
-- Reset
-- ============================================================================

startstate
begin
  undefine c;
  for w : way_t do
    clear_line(c.line[w]);
  endfor;
  c.lru := 0;
  for ch : channel_t do
    for f : fill_t do
      clear_fill(c.fill[ch][f]);
      c.owned[ch][f] := false;
    endfor;
    c.park[ch].count := 0;
  endfor;
  c.turn := 0;
  c.done_count := 0;
  c.pool_used := 0;
  c.walking := false;
  c.scrub := 0;
  c.repair_count := 0;
  c.invalidated := false;
  clear_s1(c.s1);
  clear_s2(c.s2);
  for r : record_t do
    dram[r] := 0;
    done_version[r] := 0;
  endfor;
  invalidate_valid := false;
  undefine invalidate_record;
  for i : id_t do
    undefine requests[i];
    requests[i].valid := false;
  endfor;
  stalled := false;
end;
