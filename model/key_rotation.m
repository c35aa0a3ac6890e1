-- ============================================================================
-- key_rotation.m : hash-key rotation of the Bloom filters
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  SIGNATURES : 2;
  RING       : 3;
  PREFETCH   : 2;
  PACKETS    : 1;
  VERSIONS   : 2;

  -- Design switches, each false in the design as built
  NO_FLUSH           : false;  -- a key write keeps the prefetched hashes
  NO_CLAIM           : false;  -- a bank is in use only while a filter holds bits
  SINGLE_FAMILY      : false;  -- hash with each filter's family at fetch
  FAMILY_WHILE_HOLDS : false;  -- REBUILD sets the family during the clear
  TAKE_AT_FLUSH      : false;  -- take a descriptor in the flush cycle
  CLEAR_EMPTY        : false;  -- SWAP clears a retired filter holding no bits

type
  signature_t : scalarset(SIGNATURES);
  filter_t    : 0..1;
  ring_t      : 0..RING-1;
  count_t     : 0..RING;
  packet_t    : 0..PACKETS-1;
  version_t   : 0..VERSIONS-1;

  bank_t         : enum { BANK_A, BANK_B };
  op_t           : enum { OP_ADD, OP_REBUILD, OP_INSERT, OP_SWAP };
  packet_phase_t : enum { P_IDLE, P_ENTERED, P_HASHED };

  descriptor_t : record
    op            : op_t;
    sig           : signature_t;
    family        : bank_t;
    hashed        : boolean;
    key           : array[bank_t] of version_t;
    hashed_family : array[filter_t] of bank_t;
  end;

  filter_state_t : record
    family   : bank_t;
    holds    : boolean;
    clearing : boolean;
    bits     : array[signature_t] of array[bank_t] of array[version_t] of boolean;
  end;

  packet_state_t : record
    state    : packet_phase_t;
    filter   : filter_t;
    expected : array[signature_t] of boolean;
    bank     : bank_t;
    version  : version_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  key           : array[bank_t] of version_t;
  filters       : array[filter_t] of filter_state_t;
  live          : filter_t;
  ingress_map   : filter_t;
  rebuilding    : boolean;
  ring          : array[ring_t] of descriptor_t;
  ring_count    : count_t;
  flush_pending : boolean;
  executing     : boolean;
  exec          : descriptor_t;
  published     : boolean;
  claim         : array[bank_t] of boolean;
  add_posted    : array[signature_t] of boolean;
  added         : array[signature_t] of boolean;
  rotating      : boolean;
  to_insert     : array[signature_t] of boolean;
  packets       : array[packet_t] of packet_state_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function spare() : filter_t;
begin
  return 1 - live;
end;

function in_use(b : bank_t) : boolean;
begin
  for f : filter_t do
    if filters[f].family = b & filters[f].holds then
      return true;
    endif;
  endfor;
  return claim[b] & !NO_CLAIM;
end;

function bits_with_bank(b : bank_t) : boolean;
begin
  for f : filter_t do
    for s : signature_t do
      for v : version_t do
        if filters[f].bits[s][b][v] then
          return true;
        endif;
      endfor;
    endfor;
  endfor;
  return false;
end;

function hashed_count() : count_t;
var n : count_t;
begin
  n := 0;
  for i : ring_t do
    if i < ring_count & ring[i].hashed then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function old_map_in_flight() : boolean;
begin
  for p : packet_t do
    if packets[p].state != P_IDLE & packets[p].filter = live then
      return true;
    endif;
  endfor;
  return false;
end;

procedure post(d : descriptor_t);
begin
  assert ring_count < RING "ring overflow";
  ring[ring_count] := d;
  ring[ring_count].hashed := false;
  ring_count := ring_count + 1;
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

-- Families the descriptor sets bits with, as known when it is taken
procedure claim_banks(d : descriptor_t);
begin
  if d.op = OP_ADD then
    claim[filters[live].family] := true;
    if rebuilding then
      claim[filters[spare()].family] := true;
    endif;
  elsif d.op = OP_INSERT then
    claim[filters[spare()].family] := true;
  endif;
end;

procedure set_bits(f : filter_t);
var b : bank_t;
begin
  if filters[f].clearing then
    error "bits written into a filter being cleared";
  endif;
  if SINGLE_FAMILY then
    b := exec.hashed_family[f];
  else
    b := filters[f].family;
  endif;
  filters[f].bits[exec.sig][b][exec.key[b]] := true;
  filters[f].holds := true;
end;

procedure set_family(f : filter_t; b : bank_t);
begin
  if filters[f].holds & filters[f].family != b then
    error "family changed while the filter holds bits";
  endif;
  filters[f].family := b;
end;

procedure complete();
begin
  executing := false;
  undefine exec;
  undefine published;
  for b : bank_t do
    claim[b] := false;
  endfor;
end;

-- ============================================================================
-- Host
-- ============================================================================

ruleset s : signature_t do
  rule "host posts ADD"
    !add_posted[s] & ring_count < RING
  ==>
  var d : descriptor_t;
  begin
    undefine d;
    d.op := OP_ADD;
    d.sig := s;
    post(d);
    add_posted[s] := true;
  end;
end;

-- A REBUILD during a rotation abandons it and starts again
ruleset b : bank_t do
  rule "host posts REBUILD"
    ring_count < RING
  ==>
  var d : descriptor_t;
  begin
    undefine d;
    d.op := OP_REBUILD;
    d.family := b;
    post(d);
    rotating := true;
    for s : signature_t do
      to_insert[s] := add_posted[s];
    endfor;
  end;
end;

ruleset s : signature_t do
  rule "host posts INSERT"
    rotating & to_insert[s] & ring_count < RING
  ==>
  var d : descriptor_t;
  begin
    undefine d;
    d.op := OP_INSERT;
    d.sig := s;
    post(d);
    to_insert[s] := false;
  end;
end;

rule "host posts SWAP"
  rotating & ring_count < RING
  & forall s : signature_t do !to_insert[s] endforall
==>
var d : descriptor_t;
begin
  undefine d;
  d.op := OP_SWAP;
  post(d);
  rotating := false;
  undefine to_insert;
end;

-- The host writes either bank at any time, in use or not
ruleset b : bank_t do
  rule "host writes a key"
    true
  ==>
  begin
    if !in_use(b) then
      if bits_with_bank(b) then
        error "key changed under bits set with it";
      endif;
      key[b] := (key[b] + 1) % VERSIONS;
      flush_pending := !NO_FLUSH;
    endif;
  end;
end;

-- ============================================================================
-- Command engine: fetch and hash
-- ============================================================================

-- The prefetch buffer and the fetch in flight form one queue of hashed
-- descriptors at the head of the ring
rule "engine fetches and hashes a descriptor"
  !flush_pending & hashed_count() < ring_count & hashed_count() < PREFETCH
==>
var i : ring_t;
var d : descriptor_t;
begin
  i := hashed_count();
  d := ring[i];
  d.hashed := true;
  if d.op = OP_ADD | d.op = OP_INSERT then
    if SINGLE_FAMILY then
      for f : filter_t do
        d.hashed_family[f] := filters[f].family;
        d.key[filters[f].family] := key[filters[f].family];
      endfor;
    else
      for b : bank_t do
        d.key[b] := key[b];
      endfor;
    endif;
  endif;
  ring[i] := d;
end;

rule "engine flushes the prefetch"
  flush_pending
==>
begin
  for i : ring_t do
    if i < ring_count then
      ring[i].hashed := false;
      undefine ring[i].key;
      undefine ring[i].hashed_family;
    endif;
  endfor;
  flush_pending := false;
end;

rule "engine takes a descriptor"
  !executing & ring_count > 0 & ring[0].hashed
  & (!flush_pending | TAKE_AT_FLUSH)
==>
begin
  exec := ring[0];
  pop_ring();
  executing := true;
  if exec.op = OP_SWAP then
    published := false;
  endif;
  claim_banks(exec);
end;

-- ============================================================================
-- Command engine: execution
-- ============================================================================

rule "ADD sets its bits and commits"
  executing & exec.op = OP_ADD
==>
begin
  set_bits(live);
  if rebuilding then
    set_bits(spare());
  endif;
  added[exec.sig] := true;
  complete();
end;

rule "INSERT sets its bits"
  executing & exec.op = OP_INSERT
==>
begin
  set_bits(spare());
  complete();
end;

rule "REBUILD starts a clear of the spare"
  executing & exec.op = OP_REBUILD
  & filters[spare()].holds & !filters[spare()].clearing
==>
begin
  filters[spare()].clearing := true;
end;

rule "REBUILD gives the spare its family"
  executing & exec.op = OP_REBUILD
  & (!filters[spare()].holds
     | (FAMILY_WHILE_HOLDS & filters[spare()].clearing))
==>
begin
  set_family(spare(), exec.family);
  rebuilding := true;
  complete();
end;

rule "SWAP publishes the new map"
  executing & exec.op = OP_SWAP & !published
==>
begin
  ingress_map := spare();
  published := true;
end;

rule "SWAP retires the old filter"
  executing & exec.op = OP_SWAP & published & !old_map_in_flight()
==>
var old : filter_t;
begin
  old := live;
  live := spare();
  rebuilding := false;
  if filters[old].holds | CLEAR_EMPTY then
    filters[old].clearing := true;
  endif;
  complete();
end;

-- Bits stay readable until the clear completes
ruleset f : filter_t do
  rule "clear completes"
    filters[f].clearing
  ==>
  begin
    filters[f].clearing := false;
    filters[f].holds := false;
    for s : signature_t do
      for b : bank_t do
        for v : version_t do
          filters[f].bits[s][b][v] := false;
        endfor;
      endfor;
    endfor;
  end;
end;

-- ============================================================================
-- Packets
-- ============================================================================

ruleset p : packet_t do

  rule "packet enters and samples the map"
    packets[p].state = P_IDLE
  ==>
  begin
    packets[p].state := P_ENTERED;
    packets[p].filter := ingress_map;
    for s : signature_t do
      packets[p].expected[s] := added[s];
    endfor;
  end;

  rule "hash stage reads the family and key"
    packets[p].state = P_ENTERED
  ==>
  begin
    packets[p].state := P_HASHED;
    packets[p].bank := filters[packets[p].filter].family;
    packets[p].version := key[packets[p].bank];
  end;

  rule "packet reads the filter"
    packets[p].state = P_HASHED
  ==>
  begin
    for s : signature_t do
      if packets[p].expected[s]
         & !filters[packets[p].filter].bits[s][packets[p].bank][packets[p].version] then
        error "packet missed a signature added before it entered";
      endif;
    endfor;
    undefine packets[p];
    packets[p].state := P_IDLE;
  end;

end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "every bit was set with its filter's family and that bank's key"
  forall f : filter_t do forall s : signature_t do
    forall b : bank_t do forall v : version_t do
      filters[f].bits[s][b][v] -> (b = filters[f].family & v = key[b])
    endforall endforall
  endforall endforall;

invariant "the ingress filter holds every added signature"
  forall s : signature_t do
    added[s] -> filters[ingress_map].bits[s][filters[ingress_map].family]
                                      [key[filters[ingress_map].family]]
  endforall;

invariant "no packet reads a filter being cleared"
  forall p : packet_t do
    packets[p].state != P_IDLE -> !filters[packets[p].filter].clearing
  endforall;

liveness "every rotation and descriptor completes"
  ring_count = 0 & !executing & !rotating & !flush_pending
  & forall f : filter_t do !filters[f].clearing endforall;

-- ============================================================================
-- Reset
-- ============================================================================

startstate
begin
  for b : bank_t do
    key[b] := 0;
    claim[b] := false;
  endfor;
  for f : filter_t do
    filters[f].family := BANK_A;
    filters[f].holds := false;
    filters[f].clearing := false;
    for s : signature_t do
      for b : bank_t do
        for v : version_t do
          filters[f].bits[s][b][v] := false;
        endfor;
      endfor;
    endfor;
  endfor;
  live := 0;
  ingress_map := 0;
  rebuilding := false;
  undefine ring;
  ring_count := 0;
  flush_pending := false;
  executing := false;
  undefine exec;
  undefine published;
  for s : signature_t do
    add_posted[s] := false;
    added[s] := false;
  endfor;
  rotating := false;
  undefine to_insert;
  for p : packet_t do
    undefine packets[p];
    packets[p].state := P_IDLE;
  endfor;
end;
