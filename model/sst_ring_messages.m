-- =============================================================================
-- sst_ring_messages.m : shootdown ring and walk epochs, message level
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  ISSUERS    : 2;
  SLICES     : 2;
  NODES      : ISSUERS + SLICES + 1;
  WALKER     : ISSUERS + SLICES;
  -- One slot, so that the two issuers contend for admission. The ring has four.
  SLOTS      : 1;
  -- The first-stage leaf is a superpage that maps both pages, each of which
  -- has its own 4 KiB G-stage leaf. Set false for one 4 KiB leaf per page.
  S1_SUPER   : true;
  FENCE_PAGE : 0;

type
  Issuer : 0..ISSUERS-1;
  Slice  : 0..SLICES-1;
  Page   : 0..SLICES-1;
  Node   : 0..NODES-1;
  Hops   : 0..NODES;
  Count  : 0..ISSUERS;
  Slots  : 0..SLOTS;

  -- an address fence names page 0, a GPA fence the guest page-table page
  Kind   : enum { KIND_VA, KIND_GPA };

  -- One write is followed per trace, chosen when it is made. A copy is stale
  -- once that write makes it old, and dead once the fence is acknowledged.
  Ghost  : enum { GHOST_CURRENT, GHOST_STALE, GHOST_DEAD };
  Phase  : enum { TRACK_NONE, TRACK_WRITTEN, TRACK_ACKED };

  Result : record
    s1_super : boolean;
    ghost    : Ghost;
  end;

  ActiveSet : array [Issuer] of boolean;

  -- ---------------------------------------------------------------------------
  -- Nodes
  -- ---------------------------------------------------------------------------
  MissState : enum { MISS_FREE, MISS_SENT, MISS_DROPPED };

  L1Entry : record
    valid  : boolean;
    result : Result;
  end;

  L1Node : record
    entry      : array [Page] of L1Entry;
    miss       : MissState;
    miss_page  : Page;
    in_xbar    : boolean;
    overlapped : boolean;
    land_valid : boolean;
    land       : Result;
    active     : ActiveSet;
  end;

  MshrState : enum { MSHR_FREE, MSHR_DISPATCH, MSHR_WALKING, MSHR_DROPPED };

  SliceNode : record
    entry_valid : boolean;
    entry       : Result;
    mshr        : MshrState;
    waiter      : array [Issuer] of boolean;
    overlapped  : boolean;
    rsp_valid   : boolean;
    rsp_dropped : boolean;
    rsp         : Result;
    active      : ActiveSet;
    pending     : ActiveSet;
  end;

  WalkStep : enum { WALK_IDLE, WALK_TABLE_READ, WALK_LEAF_READ, WALK_AD_ISSUED };

  WalkerNode : record
    step          : WalkStep;
    slice         : Slice;
    table         : Ghost;
    data          : Ghost;
    marked        : boolean;
    insert_seen   : boolean;
    covered       : boolean;
    covered_acked : boolean;
    cache_valid   : boolean;
    cache         : Ghost;
    active        : ActiveSet;
  end;

  -- ---------------------------------------------------------------------------
  -- Issuers and ring controller
  -- ---------------------------------------------------------------------------
  FenceState : enum { FENCE_IDLE, FENCE_QUEUED, FENCE_RING, FENCE_ACKED };

  IssuerState : record
    fence   : FenceState;
    kind    : Kind;
    on_ring : boolean;
    hops    : Hops;
    done    : array [Node] of boolean;
  end;

  CoreState : record
    waiting : boolean;
    page    : Page;
  end;

var
  phase      : Phase;
  tracked    : Issuer;
  core       : array [Issuer] of CoreState;
  l1         : array [Issuer] of L1Node;
  slice      : array [Slice] of SliceNode;
  walker     : WalkerNode;
  issuer     : array [Issuer] of IssuerState;
  queue      : array [Issuer] of Issuer;
  queued     : Count;
  slots_used : Slots;

-- =============================================================================
-- Coverage
-- =============================================================================
-- The test uses the first-stage leaf size carried with the result. The combined
-- size is 4 KiB for every result here and would miss the other page of a
-- first-stage superpage.
function covers(kind : Kind; page : Page; s1_super : boolean) : boolean;
begin
  if kind = KIND_GPA then
    return true;
  end;
  return s1_super | page = FENCE_PAGE;
end;

function leaf_of(page : Page) : Page;
begin
  if S1_SUPER then
    return 0;
  end;
  return page;
end;

-- =============================================================================
-- Ghost bookkeeping
-- =============================================================================
procedure mark(var ghost : Ghost);
begin
  if ghost = GHOST_CURRENT then
    ghost := GHOST_STALE;
  end;
end;

procedure retire_ghost(var ghost : Ghost);
begin
  if ghost = GHOST_STALE then
    ghost := GHOST_DEAD;
  end;
end;

-- Every copy that reflects the written PTE becomes stale. A read in flight
-- counts as a copy, because it may return the old value.
procedure write_pte(kind : Kind);
var touches_leaf : boolean;
begin
  for p : Page do
    touches_leaf := kind = KIND_GPA | leaf_of(p) = leaf_of(FENCE_PAGE);
    if touches_leaf then
      for i : Issuer do
        if l1[i].entry[p].valid then
          mark(l1[i].entry[p].result.ghost);
        end;
        if l1[i].land_valid & l1[i].miss_page = p then
          mark(l1[i].land.ghost);
        end;
      end;
      if slice[p].entry_valid then
        mark(slice[p].entry.ghost);
      end;
      if slice[p].rsp_valid then
        if !slice[p].rsp_dropped then
          mark(slice[p].rsp.ghost);
        end;
      end;
      if walker.step = WALK_LEAF_READ | walker.step = WALK_AD_ISSUED then
        if walker.slice = p then
          mark(walker.data);
        end;
      end;
    end;
  end;

  if kind = KIND_GPA then
    if walker.cache_valid then
      mark(walker.cache);
    end;
    if walker.step != WALK_IDLE then
      mark(walker.table);
    end;
  end;
end;

procedure acknowledge_ghosts();
begin
  for i : Issuer do
    for p : Page do
      if l1[i].entry[p].valid then
        retire_ghost(l1[i].entry[p].result.ghost);
      end;
    end;
    if l1[i].land_valid then
      retire_ghost(l1[i].land.ghost);
    end;
  end;
  for s : Slice do
    if slice[s].entry_valid then
      retire_ghost(slice[s].entry.ghost);
    end;
    if slice[s].rsp_valid then
      if !slice[s].rsp_dropped then
        retire_ghost(slice[s].rsp.ghost);
      end;
    end;
  end;
  if walker.cache_valid then
    retire_ghost(walker.cache);
  end;
  if walker.step != WALK_IDLE then
    retire_ghost(walker.table);
  end;
  if walker.step = WALK_LEAF_READ | walker.step = WALK_AD_ISSUED then
    retire_ghost(walker.data);
  end;
  if walker.step != WALK_IDLE & walker.covered then
    walker.covered_acked := true;
  end;
end;

-- Tracking ends when no copy is stale or dead, which folds those states back
-- into the untracked ones.
function touched(ghost : Ghost) : boolean;
begin
  return ghost != GHOST_CURRENT;
end;

function tracking_over() : boolean;
begin
  for i : Issuer do
    for p : Page do
      if l1[i].entry[p].valid then
        if touched(l1[i].entry[p].result.ghost) then
          return false;
        end;
      end;
    end;
    if l1[i].land_valid then
      if touched(l1[i].land.ghost) then
        return false;
      end;
    end;
  end;
  for s : Slice do
    if slice[s].entry_valid then
      if touched(slice[s].entry.ghost) then
        return false;
      end;
    end;
    if slice[s].rsp_valid then
      if !slice[s].rsp_dropped then
        if touched(slice[s].rsp.ghost) then
          return false;
        end;
      end;
    end;
  end;
  if walker.cache_valid then
    if touched(walker.cache) then
      return false;
    end;
  end;
  if walker.step != WALK_IDLE then
    if touched(walker.table) then
      return false;
    end;
  end;
  if walker.step != WALK_IDLE then
    if walker.covered then
      return false;
    end;
  end;
  if walker.step = WALK_LEAF_READ | walker.step = WALK_AD_ISSUED then
    if touched(walker.data) then
      return false;
    end;
  end;
  return true;
end;

procedure settle();
begin
  if phase != TRACK_NONE then
    if tracking_over() then
      phase := TRACK_NONE;
      undefine tracked;
    end;
  end;
end;

-- =============================================================================
-- Node helpers
-- =============================================================================
function active_covers(active : ActiveSet; page : Page) : boolean;
begin
  for i : Issuer do
    if active[i] & covers(issuer[i].kind, page, S1_SUPER) then
      return true;
    end;
  end;
  return false;
end;

procedure deliver(i : Issuer; result : Result);
begin
  assert core[i].waiting "response without a waiting request";
  assert result.ghost != GHOST_DEAD "core sees a PTE covered by an acknowledged fence";
  core[i].waiting := false;
  undefine core[i].page;
end;

procedure walker_idle();
begin
  walker.step := WALK_IDLE;
  undefine walker.slice;
  undefine walker.table;
  undefine walker.data;
  undefine walker.marked;
  undefine walker.insert_seen;
  walker.covered       := false;
  walker.covered_acked := false;
end;

procedure walk_respond(dropped : boolean);
var s : Slice;
begin
  s := walker.slice;
  assert !slice[s].rsp_valid "walk response channel already full";
  slice[s].rsp_valid   := true;
  slice[s].rsp_dropped := dropped;
  if !dropped then
    slice[s].rsp.s1_super := S1_SUPER;
    slice[s].rsp.ghost    := walker.data;
  end;
  walker_idle();
  settle();
end;

-- =============================================================================
-- Ring arrival at each node
-- =============================================================================
procedure arrive(node : Node; from : Issuer);
var kind : Kind;
var s    : Slice;
begin
  kind := issuer[from].kind;

  if node < ISSUERS then
    assert !l1[node].active[from] "L1 node receives a second message of one issuer";
    l1[node].active[from] := true;

    -- flash invalidate, then record against the outstanding miss
    for p : Page do
      if l1[node].entry[p].valid & covers(kind, p, l1[node].entry[p].result.s1_super) then
        l1[node].entry[p].valid := false;
        undefine l1[node].entry[p].result;
      end;
    end;
    if l1[node].miss = MISS_SENT then
      if covers(kind, l1[node].miss_page, S1_SUPER) then
        l1[node].overlapped := true;
      end;
    end;
    issuer[from].done[node] := true;

  elsif node < WALKER then
    s := node - ISSUERS;
    assert !slice[s].active[from] "slice node receives a second message of one issuer";
    slice[s].active[from]  := true;
    slice[s].pending[from] := true;
    if slice[s].mshr = MSHR_WALKING & covers(kind, s, S1_SUPER) then
      slice[s].overlapped := true;
    end;

  else
    assert !walker.active[from] "walker node receives a second message of one issuer";
    walker.active[from] := true;

    -- walk cache
    if kind = KIND_GPA then
      walker.cache_valid := false;
      undefine walker.cache;
      if walker.step = WALK_TABLE_READ then
        walker.insert_seen := true;
      end;
    end;

    -- mark every walk in progress before done is reported
    if walker.step != WALK_IDLE then
      walker.marked := true;
      if phase = TRACK_WRITTEN then
        if from = tracked & covers(kind, walker.slice, S1_SUPER) then
          walker.covered := true;
        end;
      end;
    end;
    issuer[from].done[node] := true;
  end;

  settle();
end;

-- =============================================================================
-- Reset
-- =============================================================================
startstate "reset"
begin
  phase := TRACK_NONE;
  undefine tracked;
  for i : Issuer do
    core[i].waiting := false;
    undefine core[i].page;
    for p : Page do
      l1[i].entry[p].valid := false;
      undefine l1[i].entry[p].result;
    end;
    l1[i].miss := MISS_FREE;
    undefine l1[i].miss_page;
    l1[i].in_xbar := false;
    undefine l1[i].overlapped;
    l1[i].land_valid := false;
    undefine l1[i].land;
    for j : Issuer do
      l1[i].active[j] := false;
    end;

    issuer[i].fence := FENCE_IDLE;
    undefine issuer[i].kind;
    issuer[i].on_ring := false;
    issuer[i].hops := 0;
    for n : Node do
      issuer[i].done[n] := false;
    end;
    undefine queue[i];
  end;

  for s : Slice do
    slice[s].entry_valid := false;
    undefine slice[s].entry;
    slice[s].mshr := MSHR_FREE;
    for i : Issuer do
      slice[s].waiter[i]  := false;
      slice[s].active[i]  := false;
      slice[s].pending[i] := false;
    end;
    undefine slice[s].overlapped;
    slice[s].rsp_valid := false;
    undefine slice[s].rsp_dropped;
    undefine slice[s].rsp;
  end;

  walker_idle();
  walker.cache_valid := false;
  undefine walker.cache;
  for i : Issuer do
    walker.active[i] := false;
  end;

  queued     := 0;
  slots_used := 0;
end;

-- =============================================================================
-- Cores and L1 nodes
-- =============================================================================
ruleset i : Issuer; p : Page do

  rule "core lookup hits the L1"
    !core[i].waiting & l1[i].entry[p].valid
  ==>
  begin
    core[i].waiting := true;
    core[i].page    := p;
    deliver(i, l1[i].entry[p].result);
  end;

  rule "core lookup misses the L1"
    !core[i].waiting & !l1[i].entry[p].valid & l1[i].miss = MISS_FREE
  ==>
  begin
    core[i].waiting := true;
    core[i].page    := p;
    l1[i].miss      := MISS_SENT;
    l1[i].miss_page := p;
    l1[i].in_xbar   := true;
    l1[i].overlapped := active_covers(l1[i].active, p);
  end;

end;

ruleset i : Issuer do

  rule "slice takes the L1 request"
    l1[i].in_xbar
  ==>
  var s : Slice;
  begin
    s := l1[i].miss_page;
    l1[i].in_xbar := false;

    -- a hit on an entry that an active invalidation covers is a miss
    if slice[s].entry_valid & !active_covers(slice[s].active, s) then
      assert !l1[i].land_valid "landing register already full";
      l1[i].land_valid := true;
      l1[i].land       := slice[s].entry;
    else
      assert !slice[s].waiter[i] "waiter added twice to one MSHR";
      slice[s].waiter[i] := true;
      if slice[s].mshr = MSHR_FREE then
        slice[s].mshr := MSHR_DISPATCH;
      end;
    end;
  end;

  rule "L1 drains the landing register"
    l1[i].land_valid
  ==>
  var p : Page;
  begin
    assert l1[i].miss = MISS_SENT & !l1[i].in_xbar "response to a miss entry that owes none";
    p := l1[i].miss_page;

    if l1[i].overlapped then
      l1[i].miss := MISS_DROPPED;
      undefine l1[i].overlapped;
    else
      l1[i].entry[p].valid  := true;
      l1[i].entry[p].result := l1[i].land;
      deliver(i, l1[i].land);
      l1[i].miss := MISS_FREE;
      undefine l1[i].miss_page;
      undefine l1[i].overlapped;
    end;
    l1[i].land_valid := false;
    undefine l1[i].land;
    settle();
  end;

  rule "L1 re-sends a dropped miss"
    l1[i].miss = MISS_DROPPED & !active_covers(l1[i].active, l1[i].miss_page)
  ==>
  begin
    l1[i].miss    := MISS_SENT;
    l1[i].in_xbar := true;
    l1[i].overlapped := active_covers(l1[i].active, l1[i].miss_page);
  end;

end;

-- =============================================================================
-- Slices
-- =============================================================================
ruleset s : Slice do

  rule "slice invalidation engine processes a message"
    exists i : Issuer do slice[s].pending[i] endexists
  ==>
  begin
    for i : Issuer do
      if slice[s].pending[i] then
        if slice[s].entry_valid & covers(issuer[i].kind, s, slice[s].entry.s1_super) then
          slice[s].entry_valid := false;
          undefine slice[s].entry;
        end;
        slice[s].pending[i] := false;
        issuer[i].done[ISSUERS + s] := true;
      end;
    end;
    settle();
  end;

  rule "walker pool accepts the walk request"
    slice[s].mshr = MSHR_DISPATCH & walker.step = WALK_IDLE
  ==>
  begin
    slice[s].mshr := MSHR_WALKING;
    slice[s].overlapped := active_covers(slice[s].active, s);
    walker.slice         := s;
    walker.marked        := false;
    walker.covered_acked := false;

    -- walk cache probe for the table page
    if walker.cache_valid then
      walker.table := walker.cache;
      walker.data  := walker.cache;
      walker.step  := WALK_LEAF_READ;
    else
      walker.table       := GHOST_CURRENT;
      walker.insert_seen := exists i : Issuer do
                              walker.active[i] & issuer[i].kind = KIND_GPA
                            endexists;
      walker.step        := WALK_TABLE_READ;
    end;
  end;

  rule "MSHR takes the walk result"
    slice[s].rsp_valid
  ==>
  begin
    assert slice[s].mshr = MSHR_WALKING "walk result for an MSHR that owes none";

    if slice[s].rsp_dropped | slice[s].overlapped then
      slice[s].mshr := MSHR_DROPPED;
    else
      slice[s].entry_valid := true;
      slice[s].entry       := slice[s].rsp;
      for i : Issuer do
        if slice[s].waiter[i] then
          assert !l1[i].land_valid "landing register already full";
          l1[i].land_valid  := true;
          l1[i].land        := slice[s].rsp;
          slice[s].waiter[i] := false;
        end;
      end;
      slice[s].mshr := MSHR_FREE;
    end;
    undefine slice[s].overlapped;
    slice[s].rsp_valid := false;
    undefine slice[s].rsp_dropped;
    undefine slice[s].rsp;
    settle();
  end;

  rule "MSHR re-dispatches a dropped walk"
    slice[s].mshr = MSHR_DROPPED & !active_covers(slice[s].active, s)
  ==>
  begin
    slice[s].mshr := MSHR_DISPATCH;
  end;

end;

-- =============================================================================
-- Walker
-- =============================================================================
rule "G-stage read returns and the leaf read is issued"
  walker.step = WALK_TABLE_READ
==>
begin
  if !walker.insert_seen then
    walker.cache_valid := true;
    walker.cache       := walker.table;
  end;
  walker.data := walker.table;
  walker.step := WALK_LEAF_READ;
end;

-- A marked walk issues no A/D write. One already issued is left to the
-- exclusive monitor, which fails it if the PTE was written since the read.
ruleset needs_update : boolean do
  rule "leaf read returns"
    walker.step = WALK_LEAF_READ
  ==>
  begin
    if !needs_update | walker.marked then
      walk_respond(walker.marked);
    else
      assert !walker.covered_acked "A/D write issued after the acknowledgment by a marked walk";
      assert walker.data != GHOST_DEAD "A/D write to a PTE whose fence was acknowledged";
      walker.step := WALK_AD_ISSUED;
    end;
  end;
end;

rule "exclusive A/D write completes"
  walker.step = WALK_AD_ISSUED
==>
begin
  walk_respond(walker.marked);
end;

-- =============================================================================
-- Operating system, fences and the ring
-- =============================================================================
ruleset i : Issuer; kind : Kind; track : boolean do
  rule "OS writes a PTE and requests a fence"
    issuer[i].fence = FENCE_IDLE & (!track | phase = TRACK_NONE)
  ==>
  begin
    if track then
      phase   := TRACK_WRITTEN;
      tracked := i;
      write_pte(kind);
      settle();
    end;
    issuer[i].fence := FENCE_QUEUED;
    issuer[i].kind  := kind;
    queue[queued]   := i;
    queued          := queued + 1;
  end;
end;

rule "ring admits the oldest request"
  queued > 0 & slots_used < SLOTS
==>
var head : Issuer;
begin
  head := queue[0];
  for q : Issuer do
    if q + 1 < queued then
      queue[q] := queue[q + 1];
    end;
  end;
  undefine queue[queued - 1];
  queued := queued - 1;

  slots_used := slots_used + 1;
  issuer[head].fence   := FENCE_RING;
  issuer[head].on_ring := true;
  issuer[head].hops    := 1;
  arrive(head, head);
end;

ruleset i : Issuer do

  rule "message advances to the next node"
    issuer[i].on_ring & issuer[i].hops < NODES
  ==>
  begin
    arrive((i + issuer[i].hops) % NODES, i);
    issuer[i].hops := issuer[i].hops + 1;
  end;

  rule "message returns home and frees its slot"
    issuer[i].on_ring & issuer[i].hops = NODES
  ==>
  begin
    issuer[i].on_ring := false;
    issuer[i].hops    := 0;
    slots_used        := slots_used - 1;
  end;

  rule "controller acknowledges the issuer"
    issuer[i].fence = FENCE_RING & !issuer[i].on_ring
    & forall n : Node do issuer[i].done[n] endforall
  ==>
  begin
    if phase = TRACK_WRITTEN then
      if tracked = i then
        acknowledge_ghosts();
        phase := TRACK_ACKED;
        settle();
      end;
    end;
    issuer[i].fence := FENCE_ACKED;
  end;

  rule "controller broadcasts the retire"
    issuer[i].fence = FENCE_ACKED
  ==>
  begin
    for j : Issuer do
      assert l1[j].active[i] "retire at an L1 node without the descriptor";
      l1[j].active[i] := false;
    end;
    for s : Slice do
      assert slice[s].active[i] & !slice[s].pending[i] "retire at a slice before its done";
      slice[s].active[i] := false;
    end;
    assert walker.active[i] "retire at the walker node without the descriptor";
    walker.active[i] := false;

    for n : Node do
      issuer[i].done[n] := false;
    end;
    issuer[i].fence := FENCE_IDLE;
    undefine issuer[i].kind;
  end;

end;

-- =============================================================================
-- Properties
-- =============================================================================
invariant "no L1 entry reflects a PTE covered by an acknowledged fence"
  forall i : Issuer do forall p : Page do
    l1[i].entry[p].valid -> l1[i].entry[p].result.ghost != GHOST_DEAD
  endforall endforall;

invariant "no L2 entry reflects a PTE covered by an acknowledged fence"
  forall s : Slice do
    slice[s].entry_valid -> slice[s].entry.ghost != GHOST_DEAD
  endforall;

invariant "no walk-cache entry reflects a PTE covered by an acknowledged fence"
  walker.cache_valid -> walker.cache != GHOST_DEAD;

invariant "an MSHR with waiters is busy"
  forall s : Slice do
    (exists i : Issuer do slice[s].waiter[i] endexists) = (slice[s].mshr != MSHR_FREE)
  endforall;

invariant "a waiting core owes exactly one response path"
  forall i : Issuer do
    core[i].waiting = (l1[i].miss != MISS_FREE)
  endforall;
