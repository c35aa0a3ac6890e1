-- ============================================================================
-- update_protocol.m : record update protocol as messages
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  RECORDS  : 2;
  WALKERS  : 2;
  FILLS    : 2;
  RING     : 2;
  GEN_MAX  : 6;
  VERSIONS : 2;

  -- Set to false to drop the invalidation from ADD and DELETE
  INVALIDATE    : true;
  -- Set to true to let a stale fill install its line
  INSTALL_STALE : false;

type
  record_t  : 0..RECORDS-1;
  walker_t  : 0..WALKERS-1;
  fill_t    : 0..FILLS-1;
  ring_t    : 0..RING-1;
  count_t   : 0..RING;
  gen_t     : 0..GEN_MAX+1;
  version_t : 0..VERSIONS;

  data_t : record
    add_gen    : gen_t;
    delete_gen : gen_t;
    version    : version_t;
  end;

  host_state_t : enum { H_FREE, H_ADDING, H_LIVE, H_DELETING, H_UNLINKING };
  op_t         : enum { OP_ADD, OP_DELETE, OP_UNLINK };
  engine_t     : enum { E_IDLE, E_WAIT_INVALIDATE };
  walker_state_t : enum { W_IDLE, W_STARTED, W_WALKING };
  request_t    : enum { R_NONE, R_SEND, R_WAIT, R_GOT };

  descriptor_t : record
    op         : op_t;
    rec        : record_t;
    generation : gen_t;
  end;

  host_t : record
    state      : host_state_t;
    generation : gen_t;
  end;

  walker_t_state : record
    state      : walker_state_t;
    generation : gen_t;
    expected   : array[record_t] of boolean;
    linked_version : array[record_t] of version_t;
    request    : array[record_t] of request_t;
  end;

  fill_state_t : record
    busy    : boolean;
    rec     : record_t;
    stale   : boolean;
    sampled : boolean;
    data    : data_t;
    waiting : array[walker_t] of boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  dram           : array[record_t] of data_t;
  host           : array[record_t] of host_t;
  next_gen       : gen_t;
  ring           : array[ring_t] of descriptor_t;
  ring_count     : count_t;
  engine         : engine_t;
  current_gen    : gen_t;
  bucket         : array[record_t] of boolean;
  bucket_version : array[record_t] of version_t;
  invalidate_valid  : boolean;
  invalidate_record : record_t;
  done_valid     : boolean;
  line_valid     : boolean;
  line_record    : record_t;
  line_data      : data_t;
  fills          : array[fill_t] of fill_state_t;
  walkers        : array[walker_t] of walker_t_state;

-- ============================================================================
-- Helpers
-- ============================================================================

function oldest_gen() : gen_t;
var oldest : gen_t;
begin
  oldest := current_gen;
  for w : walker_t do
    if walkers[w].state != W_IDLE & walkers[w].generation < oldest then
      oldest := walkers[w].generation;
    endif;
  endfor;
  return oldest;
end;

function live_at(d : data_t; g : gen_t) : boolean;
begin
  return d.version != 0 & d.add_gen <= g & g < d.delete_gen;
end;

function pending_for(r : record_t) : boolean;
begin
  for i : ring_t do
    if i < ring_count & ring[i].rec = r then
      return true;
    endif;
  endfor;
  return false;
end;

procedure post(op : op_t; r : record_t);
begin
  assert ring_count < RING "ring overflow";
  ring[ring_count].op := op;
  ring[ring_count].rec := r;
  ring[ring_count].generation := next_gen;
  ring_count := ring_count + 1;
  host[r].generation := next_gen;
  next_gen := next_gen + 1;
end;

procedure pop_ring();
begin
  for i : ring_t do
    if i + 1 < ring_count then
      ring[i] := ring[i + 1];
    endif;
  endfor;
  ring_count := ring_count - 1;
  undefine ring[ring_count];
end;

procedure commit(g : gen_t);
begin
  assert g > current_gen "commit generation not above CUR_GEN";
  current_gen := g;
end;

procedure respond(w : walker_t; r : record_t; failed : boolean; d : data_t);
begin
  if walkers[w].state != W_WALKING | walkers[w].request[r] != R_WAIT then
    error "response to a walker that is not waiting";
  endif;
  walkers[w].request[r] := R_GOT;
  if !failed then
    if d.version != walkers[w].linked_version[r] then
      error "walker read a record version it did not link";
    endif;
    if live_at(d, walkers[w].generation) != walkers[w].expected[r] then
      error "walker accepted a record set other than the live one";
    endif;
  endif;
end;

-- ============================================================================
-- Host
-- ============================================================================

ruleset r : record_t do

  rule "host writes a record and posts ADD"
    host[r].state = H_FREE & dram[r].version < VERSIONS
    & next_gen <= GEN_MAX & ring_count < RING
  ==>
  begin
    dram[r].add_gen := next_gen;
    dram[r].delete_gen := GEN_MAX + 1;
    dram[r].version := dram[r].version + 1;
    post(OP_ADD, r);
    host[r].state := H_ADDING;
  end;

  rule "host sees ADD committed"
    host[r].state = H_ADDING & current_gen >= host[r].generation
  ==>
  begin
    host[r].state := H_LIVE;
  end;

  rule "host writes delete_gen and posts DELETE"
    host[r].state = H_LIVE & next_gen <= GEN_MAX & ring_count < RING
  ==>
  begin
    dram[r].delete_gen := next_gen;
    post(OP_DELETE, r);
    host[r].state := H_DELETING;
  end;

  rule "host posts UNLINK once OLDEST_GEN reaches the delete"
    host[r].state = H_DELETING & oldest_gen() >= host[r].generation
    & next_gen <= GEN_MAX & ring_count < RING
  ==>
  begin
    post(OP_UNLINK, r);
    host[r].state := H_UNLINKING;
  end;

  rule "host frees the record once OLDEST_GEN reaches the unlink"
    host[r].state = H_UNLINKING & oldest_gen() >= host[r].generation
  ==>
  begin
    host[r].state := H_FREE;
    undefine host[r].generation;
  end;

end;

-- ============================================================================
-- Command engine
-- ============================================================================

rule "engine executes the ring head"
  engine = E_IDLE & ring_count > 0
==>
var d : descriptor_t;
begin
  d := ring[0];
  if d.op = OP_UNLINK then
    bucket[d.rec] := false;
    undefine bucket_version[d.rec];
    commit(d.generation);
    pop_ring();
  elsif INVALIDATE then
    if invalidate_valid then
      error "invalidation sent while one is outstanding";
    endif;
    invalidate_valid := true;
    invalidate_record := d.rec;
    engine := E_WAIT_INVALIDATE;
  else
    if d.op = OP_ADD then
      bucket[d.rec] := true;
      bucket_version[d.rec] := dram[d.rec].version;
    endif;
    commit(d.generation);
    pop_ring();
  endif;
end;

rule "engine receives invalidation done"
  done_valid
==>
var d : descriptor_t;
begin
  if engine != E_WAIT_INVALIDATE then
    error "invalidation done while the engine is not waiting";
  endif;
  done_valid := false;
  d := ring[0];
  if d.op = OP_ADD then
    bucket[d.rec] := true;
    bucket_version[d.rec] := dram[d.rec].version;
  endif;
  commit(d.generation);
  pop_ring();
  engine := E_IDLE;
end;

-- ============================================================================
-- Cache: one set of one line, fills returning in any order
-- ============================================================================

rule "cache takes an invalidation"
  invalidate_valid
==>
begin
  if line_valid & line_record = invalidate_record then
    line_valid := false;
    undefine line_record;
    undefine line_data;
  endif;
  for f : fill_t do
    if fills[f].busy & fills[f].rec = invalidate_record then
      fills[f].stale := true;
    endif;
  endfor;
  invalidate_valid := false;
  undefine invalidate_record;
  done_valid := true;
end;

ruleset w : walker_t; r : record_t do
  rule "cache takes a lookup"
    walkers[w].state = W_WALKING & walkers[w].request[r] = R_SEND
  ==>
  var merged : boolean;
  var placed : boolean;
  begin
    walkers[w].request[r] := R_WAIT;
    if line_valid & line_record = r then
      respond(w, r, false, line_data);
    else
      merged := false;
      for f : fill_t do
        if !merged & fills[f].busy & fills[f].rec = r & !fills[f].stale then
          fills[f].waiting[w] := true;
          merged := true;
        endif;
      endfor;
      placed := merged;
      for f : fill_t do
        if !placed & !fills[f].busy then
          fills[f].busy := true;
          fills[f].rec := r;
          fills[f].stale := false;
          fills[f].sampled := false;
          for v : walker_t do
            fills[f].waiting[v] := false;
          endfor;
          fills[f].waiting[w] := true;
          placed := true;
        endif;
      endfor;
      if !placed then
        -- No free fill: the lookup waits at the cache input
        walkers[w].request[r] := R_SEND;
      endif;
    endif;
  end;
end;

ruleset f : fill_t do

  rule "DRAM reads a fill"
    fills[f].busy & !fills[f].sampled
  ==>
  begin
    if host[fills[f].rec].state = H_FREE then
      error "fill reads freed record memory";
    endif;
    fills[f].data := dram[fills[f].rec];
    fills[f].sampled := true;
  end;

  ruleset failed : boolean do
    rule "fill returns"
      fills[f].busy & fills[f].sampled
    ==>
    begin
      if !failed & (!fills[f].stale | INSTALL_STALE) then
        line_valid := true;
        line_record := fills[f].rec;
        line_data := fills[f].data;
      endif;
      for w : walker_t do
        if fills[f].waiting[w] then
          respond(w, fills[f].rec, failed, fills[f].data);
        endif;
      endfor;
      fills[f].busy := false;
      undefine fills[f].rec;
      undefine fills[f].stale;
      undefine fills[f].sampled;
      undefine fills[f].data;
      undefine fills[f].waiting;
    end;
  end;

end;

-- ============================================================================
-- Walkers: packets that look records up at their generation
-- ============================================================================

ruleset w : walker_t do

  rule "packet starts and samples CUR_GEN"
    walkers[w].state = W_IDLE
  ==>
  begin
    walkers[w].state := W_STARTED;
    walkers[w].generation := current_gen;
    for r : record_t do
      walkers[w].expected[r] := live_at(dram[r], current_gen);
    endfor;
  end;

  rule "walker reads its bucket row"
    walkers[w].state = W_STARTED
  ==>
  begin
    walkers[w].state := W_WALKING;
    for r : record_t do
      if bucket[r] then
        walkers[w].linked_version[r] := bucket_version[r];
        walkers[w].request[r] := R_SEND;
      else
        walkers[w].request[r] := R_NONE;
      endif;
    endfor;
  end;

  rule "walker finishes"
    walkers[w].state = W_WALKING
    & forall r : record_t do
        walkers[w].request[r] = R_NONE | walkers[w].request[r] = R_GOT
      endforall
  ==>
  begin
    undefine walkers[w];
    walkers[w].state := W_IDLE;
  end;

end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "a valid line matches DRAM unless an update is pending"
  line_valid -> (pending_for(line_record)
                 | (engine = E_WAIT_INVALIDATE & ring[0].rec = line_record)
                 | (line_data.add_gen = dram[line_record].add_gen
                    & line_data.delete_gen = dram[line_record].delete_gen
                    & line_data.version = dram[line_record].version));

invariant "the ring is consumed in generation order"
  forall i : ring_t do
    i < ring_count -> ring[i].generation > current_gen
  endforall;

liveness "every packet, fill and descriptor completes"
  ring_count = 0 & engine = E_IDLE
  & (forall w : walker_t do walkers[w].state = W_IDLE endforall)
  & (forall f : fill_t do !fills[f].busy endforall);

-- ============================================================================
-- Reset
-- ============================================================================

startstate
begin
  for r : record_t do
    dram[r].add_gen := 0;
    dram[r].delete_gen := 0;
    dram[r].version := 0;
    host[r].state := H_FREE;
    undefine host[r].generation;
    bucket[r] := false;
    undefine bucket_version[r];
  endfor;
  next_gen := 1;
  undefine ring;
  ring_count := 0;
  engine := E_IDLE;
  current_gen := 0;
  invalidate_valid := false;
  undefine invalidate_record;
  done_valid := false;
  line_valid := false;
  undefine line_record;
  undefine line_data;
  for f : fill_t do
    fills[f].busy := false;
    undefine fills[f].rec;
    undefine fills[f].stale;
    undefine fills[f].sampled;
    undefine fills[f].data;
    undefine fills[f].waiting;
  endfor;
  for w : walker_t do
    undefine walkers[w];
    walkers[w].state := W_IDLE;
  endfor;
end;
