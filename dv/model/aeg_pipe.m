const
  SETS: 1;
  WAYS: 2;
  REGIONS: 3;
  REMOTES: 1;
  TRACKERS: 2;
  BUFFER: 4;

  -- configuration, set per run by run.sh
  SNOOPING: true;

  -- counterexample switches, every one false for the checked pipeline
  SEARCH_IN_P1: false;
  MARK_IN_P1: false;
  NO_WAKE_IN_FLIGHT: false;

  -- the 256-cycle re-entry is left out so that a lost wake-up shows
  TIMEOUT_REENTRY: false;

type
  set_t: 0..SETS-1;
  way: 0..WAYS-1;
  region: 0..REGIONS-1;
  remote: 1..REMOTES;
  tracker: 0..TRACKERS-1;
  rstate: enum {RInv, RUnk, RShr, RPrv};
  kind: enum {ORead, OEvict, OSnoop};
  tstate: enum {TFree, TReady, TPipe, TParked, TWait, TFilled};

  entry: record
    st: rstate;
    tag: region;
    presence: boolean;
    sharers: array[remote] of boolean;
  end;
  row: array[way] of entry;
  mask: array[way] of boolean;

  op: record
    valid: boolean;
    k: kind;
    t: tracker;
    r: region;
    c: remote;
    data: row;
    pinned: mask;
    in_slot: boolean;
    woken: boolean;
  end;

  tracker_rec: record
    st: tstate;
    r: region;
    w: way;
    snoops: array[remote] of boolean;
    marked: boolean;
  end;

  slot_rec: record
    busy: boolean;
    tag: region;
    presence: boolean;
  end;

var
  ram: array[set_t] of row;
  buffer_count: 0..BUFFER;
  buffer_row: row;
  p3_valid: boolean;
  p3_set: set_t;
  p3_row: row;
  p0: op;
  p1: op;
  p2: op;
  p3: op;
  trk: array[tracker] of tracker_rec;
  slot: slot_rec;
  llc: array[region] of boolean;
  holders: array[region] of array[remote] of boolean;
  next_valid: boolean;
  next_set: set_t;
  next_row: row;

function set_of(r: region): set_t;
begin
  return r % SETS;
end;

-- newest contents of the set: P3's registered result, then the write buffer, then the macro
function newest(s: set_t): row;
begin
  if p3_valid & p3_set = s then
    return p3_row;
  end;
  if buffer_count > 0 then
    return buffer_row;
  end;
  return ram[s];
end;

function pinned_ways(s: set_t): mask;
var p: mask;
begin
  for w: way do
    p[w] := false;
  end;
  for t: tracker do
    if (trk[t].st = TWait | trk[t].st = TFilled) & set_of(trk[t].r) = s then
      p[trk[t].w] := true;
    end;
  end;
  return p;
end;

function in_slot(r: region): boolean;
begin
  return slot.busy & slot.tag = r;
end;

procedure clear_op(var o: op);
begin
  undefine o;
  o.valid := false;
end;

procedure empty_entry(var e: entry);
begin
  undefine e;
  e.st := RInv;
  e.presence := false;
  for c: remote do
    e.sharers[c] := false;
  end;
end;

-- P1 and P2 work

procedure mark(r: region; c: remote);
begin
  for t: tracker do
    if trk[t].st = TWait & trk[t].r = r & !trk[t].snoops[c] then
      trk[t].marked := true;
    end;
  end;
end;


procedure search(var o: op);
begin
  if o.valid then
    o.pinned := pinned_ways(set_of(o.r));
    o.in_slot := in_slot(o.r);
  end;
end;

procedure stage1(var o: op);
begin
  if o.valid then
    if SEARCH_IN_P1 then
      search(o);
    end;
    if MARK_IN_P1 & o.k = OSnoop then
      mark(o.r, o.c);
    end;
  end;
end;

procedure stage2(var o: op);
begin
  if o.valid then
    o.data := newest(set_of(o.r));
    if !SEARCH_IN_P1 then
      search(o);
    end;
  end;
end;

-- P3: next state, victim, result

procedure retry(o: op);
begin
  if o.woken then
    trk[o.t].st := TReady;
  else
    trk[o.t].st := TParked;
  end;
end;

procedure stage3(o: op);
var x: row; hit: boolean; hw: way; victim: way; found: boolean; best: 0..2; cost: 0..2;
begin
  x := o.data;
  hit := false;
  for w: way do
    if x[w].st != RInv & x[w].tag = o.r then
      hit := true;
      hw := w;
    end;
  end;

  switch o.k
  case OSnoop:
    -- sharer bits are kept only in Private and Shared, which no entry reaches here without merges
    if hit & x[hw].st != RUnk then
      x[hw].sharers[o.c] := true;
      if x[hw].st = RPrv then
        x[hw].st := RShr;
      end;
    end;
    if !MARK_IN_P1 then
      mark(o.r, o.c);
    end;
    holders[o.r][o.c] := true;
    for t: tracker do
      if trk[t].st = TWait & trk[t].r = o.r & !trk[t].snoops[o.c] & !trk[t].marked then
        error "read neither snooped nor marked";
      end;
    end;

  case OEvict:
    if hit then
      x[hw].presence := false;
    elsif o.in_slot then
      slot.presence := false;
    end;

  case ORead:
    if o.in_slot then
      retry(o);
      return;
    end;
    if !hit then
      -- victim: Invalid first, then fewest presence bits, lowest way on a tie
      found := false;
      best := 2;
      for w: way do
        if !o.pinned[w] then
          cost := (x[w].st = RInv) ? 0 : ((x[w].presence) ? 2 : 1);
          if !found | cost < best then
            found := true;
            best := cost;
            victim := w;
          end;
        end;
      end;
      if !found then
        retry(o);
        return;
      end;
      -- free-slot check in P3
      if x[victim].st != RInv & x[victim].presence then
        if slot.busy then
          retry(o);
          return;
        end;
        slot.busy := true;
        slot.tag := x[victim].tag;
        slot.presence := true;
      end;
      empty_entry(x[victim]);
      x[victim].st := RUnk;
      x[victim].tag := o.r;
      hw := victim;
    end;
    x[hw].presence := true;

    trk[o.t].st := TWait;
    trk[o.t].w := hw;
    trk[o.t].marked := false;
    for c: remote do
      trk[o.t].snoops[c] := x[hw].st = RUnk | (x[hw].st = RShr & x[hw].sharers[c]);
      if holders[o.r][c] & !trk[o.t].snoops[c] then
        error "lookup misses a holder of the region";
      end;
    end;
  end;

  -- registered result, into the write buffer next cycle
  next_valid := true;
  next_set := set_of(o.r);
  next_row := x;
end;

procedure wake_parked(s: set_t; any_set: boolean);
begin
  for t: tracker do
    if trk[t].st = TParked & (any_set | set_of(trk[t].r) = s) then
      trk[t].st := TReady;
    end;
  end;
end;

procedure wake_in_flight(s: set_t; any_set: boolean);
begin
  if !NO_WAKE_IN_FLIGHT then
    if p0.valid & p0.k = ORead & (any_set | set_of(p0.r) = s) then p0.woken := true; end;
    if p1.valid & p1.k = ORead & (any_set | set_of(p1.r) = s) then p1.woken := true; end;
    if p2.valid & p2.k = ORead & (any_set | set_of(p2.r) = s) then p2.woken := true; end;
    if p3.valid & p3.k = ORead & (any_set | set_of(p3.r) = s) then p3.woken := true; end;
  end;
end;

function busy_ops(): 0..5;
var n: 0..5;
begin
  n := 0;
  if p1.valid then n := n + 1; end;
  if p2.valid then n := n + 1; end;
  if p3.valid then n := n + 1; end;
  if p3_valid then n := n + 1; end;
  return n;
end;

function evict_in_flight(r: region): boolean;
begin
  return (p0.valid & p0.k = OEvict & p0.r = r) | (p1.valid & p1.k = OEvict & p1.r = r)
       | (p2.valid & p2.k = OEvict & p2.r = r) | (p3.valid & p3.k = OEvict & p3.r = r);
end;

startstate
begin
  for s: set_t do
    for w: way do
      empty_entry(ram[s][w]);
    end;
  end;
  buffer_count := 0;
  undefine buffer_row;
  p3_valid := false;
  undefine p3_set;
  undefine p3_row;
  next_valid := false;
  undefine next_set;
  undefine next_row;
  clear_op(p0);
  clear_op(p1);
  clear_op(p2);
  clear_op(p3);
  for t: tracker do
    undefine trk[t];
    trk[t].st := TFree;
  end;
  undefine slot;
  slot.busy := false;
  for r: region do
    llc[r] := false;
    for c: remote do
      holders[r][c] := false;
    end;
  end;
end;

-- llc read accepted into a tracker, behind any eviction of its line
ruleset t: tracker; r: region do
  rule "accept read"
    trk[t].st = TFree
    & !llc[r]
    & !evict_in_flight(r)
    & forall u: tracker do trk[u].st = TFree | trk[u].r != r end
  ==>
  begin
    trk[t].st := TReady;
    trk[t].r := r;
  end;
end;

ruleset t: tracker do
  rule "timeout re-entry"
    TIMEOUT_REENTRY & trk[t].st = TParked
  ==>
  begin
    trk[t].st := TReady;
  end;
end;

-- tracker and slot events between clocks, compared with the ops in P0 to P3
ruleset t: tracker do
  rule "fill"
    trk[t].st = TWait
  ==>
  begin
    if trk[t].marked then
      trk[t].marked := false;
      for x: remote do
        trk[t].snoops[x] := true;
      end;
    else
      trk[t].st := TFilled;
      llc[trk[t].r] := true;
    end;
  end;

  rule "retire"
    trk[t].st = TFilled
  ==>
  var s: set_t;
  begin
    s := set_of(trk[t].r);
    wake_in_flight(s, false);
    undefine trk[t];
    trk[t].st := TFree;
    wake_parked(s, false);
  end;
end;

rule "slot release"
  slot.busy
==>
begin
  wake_in_flight(0, true);
  llc[slot.tag] := false;
  undefine slot;
  slot.busy := false;
  wake_parked(0, true);
end;

function stalled(): boolean;
begin
  return p0.valid
         & ((p1.valid & set_of(p1.r) = set_of(p0.r)) | buffer_count + busy_ops() >= BUFFER);
end;

function kind_in_flight(k: kind): boolean;
begin
  return (p0.valid & p0.k = k) | (p1.valid & p1.k = k) | (p2.valid & p2.k = k) | (p3.valid & p3.k = k);
end;

-- at most one eviction and one snoop in the pipeline at a time
function offer_ok(src: 0..TRACKERS+REGIONS+REGIONS*REMOTES): boolean;
var r: region;
begin
  if src = TRACKERS + REGIONS + REGIONS * REMOTES then
    return true;
  end;
  if stalled() then
    return false;
  end;
  if src < TRACKERS then
    return trk[src].st = TReady;
  elsif src < TRACKERS + REGIONS then
    r := src - TRACKERS;
    return llc[r] & !kind_in_flight(OEvict) & forall u: tracker do trk[u].st = TFree | trk[u].r != r end;
  end;
  return SNOOPING & !kind_in_flight(OSnoop);
end;

-- one clock, src picks the op offered to P0 (a read, an eviction, a snoop or none)
ruleset src: 0..TRACKERS+REGIONS+REGIONS*REMOTES do
  rule "clock"
    offer_ok(src)
  ==>
  var offered: op; stall: boolean; r: region; c: remote;
  begin
    stall := stalled();
    next_valid := false;

    -- offered op
    clear_op(offered);
    if src < TRACKERS then
      offered.valid := true;
      offered.k := ORead;
      offered.t := src;
      offered.r := trk[src].r;
      offered.woken := false;
      trk[src].st := TPipe;
    elsif src < TRACKERS + REGIONS then
      r := src - TRACKERS;
      offered.valid := true;
      offered.k := OEvict;
      offered.r := r;
      offered.woken := false;
      llc[r] := false;
    elsif src < TRACKERS + REGIONS + REGIONS * REMOTES then
      r := (src - TRACKERS - REGIONS) / REMOTES;
      c := (src - TRACKERS - REGIONS) % REMOTES + 1;
      offered.valid := true;
      offered.k := OSnoop;
      offered.r := r;
      offered.c := c;
      offered.woken := false;
    end;

    -- stage work on registered state
    stage2(p2);
    stage1(p1);
    if p3.valid then
      stage3(p3);
    end;

    -- write buffer: take P3's registered result, drain one row when P1 does not read
    -- with one set only the newest buffered row can be read, so older rows are not kept
    if !p1.valid & buffer_count > 0 then
      buffer_count := buffer_count - 1;
      if buffer_count = 0 then
        ram[0] := buffer_row;
        undefine buffer_row;
      end;
    end;
    if p3_valid then
      assert buffer_count < BUFFER "write buffer overflow";
      buffer_row := p3_row;
      buffer_count := buffer_count + 1;
    end;
    p3_valid := next_valid;
    if next_valid then
      p3_set := next_set;
      p3_row := next_row;
    else
      undefine p3_set;
      undefine p3_row;
    end;
    next_valid := false;
    undefine next_set;
    undefine next_row;

    -- advance
    p3 := p2;
    p2 := p1;
    if stall then
      clear_op(p1);
    else
      p1 := p0;
      p0 := offered;
    end;
  end;
end;

function current(s: set_t; w: way): entry;
var x: row;
begin
  x := newest(s);
  return x[w];
end;

function recorded(r: region): boolean;
var e: entry;
begin
  for w: way do
    e := current(set_of(r), w);
    if e.st != RInv & e.tag = r & e.presence then
      return true;
    end;
  end;
  return slot.busy & slot.tag = r & slot.presence;
end;

function pin_held(t: tracker): boolean;
var e: entry;
begin
  e := current(set_of(trk[t].r), trk[t].w);
  return e.st != RInv & e.tag = trk[t].r;
end;

function single_record(s: set_t): boolean;
var x: row;
begin
  x := newest(s);
  for w: way do
    if x[w].st != RInv then
      if slot.busy & slot.tag = x[w].tag then
        return false;
      end;
      for v: way do
        if v != w & x[v].st != RInv & x[v].tag = x[w].tag then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

-- properties

invariant "inclusion"
  forall r: region do llc[r] -> recorded(r) end;

invariant "pinned entry kept"
  forall t: tracker do (trk[t].st = TWait | trk[t].st = TFilled) -> pin_held(t) end;

invariant "one record per region"
  forall s: set_t do single_record(s) end;

invariant "parked read has a wake-up"
  forall t: tracker do
    trk[t].st = TParked
    -> (TIMEOUT_REENTRY | slot.busy
        | exists u: tracker do (trk[u].st = TWait | trk[u].st = TFilled) & set_of(trk[u].r) = set_of(trk[t].r) end)
  end;
