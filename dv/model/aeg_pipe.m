const
  SETS: 1;
  WAYS: 2;
  REGIONS: 3;
  LINES: 1;
  REMOTES: 1;
  TRACKERS: 2;
  BUFFER: 4;

  -- configuration, set per run by run.sh
  SNOOPING: true;
  PROGRESS: false;
  RESERVING: false;
  EVICTING: true;

  -- counterexample switches, every one false for the checked pipeline
  SEARCH_IN_P1: false;
  MARK_IN_P1: false;
  NO_WAKE_IN_FLIGHT: false;
  LEARN_PARKS_ON_SLOT: false;
  ONE_MERGE: false;
  RSV_CHECK_IN_P1: false;
  NO_RSV_WAKE: false;

  -- the 256-cycle re-entry is left out so that a lost wake-up shows
  TIMEOUT_REENTRY: false;

type
  set_t: 0..SETS-1;
  way: 0..WAYS-1;
  region: 0..REGIONS-1;
  line: 0..LINES-1;
  remote: 1..REMOTES;
  tracker: 0..TRACKERS-1;
  tracker_or_none: 0..TRACKERS;
  rsv_state: enum {VFree, VHeld, VPending};
  rstate: enum {RInv, RUnk, RShr, RPrv};
  kind: enum {ORead, OEvict, OSnoop, OMerge};
  tstate: enum {TFree, TReady, TPipe, TParked, TSlotParked, TWait,
                TMergeReady, TMerging, TRemerge, TRemerging, TDone};

  lines: array[line] of boolean;
  remotes: array[remote] of boolean;

  entry: record
    st: rstate;
    tag: region;
    presence: lines;
    sharers: remotes;
  end;
  row: array[way] of entry;
  mask: array[way] of boolean;

  op: record
    valid: boolean;
    k: kind;
    t: tracker;
    r: region;
    l: line;
    c: remote;
    second: boolean;
    data: row;
    pinned: mask;
    learning: mask;
    in_slot: boolean;
    woken: boolean;
    refused: boolean;
  end;

  tracker_rec: record
    st: tstate;
    r: region;
    l: line;
    w: way;
    learn: boolean;
    snoops: remotes;
    present: remotes;
    seen: remotes;
    late: remotes;
    marked: boolean;
  end;

  slot_rec: record
    busy: boolean;
    tag: region;
    presence: lines;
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
  llc: array[region] of lines;
  holders: array[region] of remotes;
  next_valid: boolean;
  next_set: set_t;
  next_row: row;
  result_valid: boolean;
  result_r: region;
  result_c: remote;
  stopped: boolean;

  -- set reservation of the one set, its waiter records in arrival order, and the pass history
  rsv: rsv_state;
  holder: tracker_or_none;
  records: array[0..TRACKERS-1] of tracker_or_none;
  oldest_d1: tracker_or_none;
  oldest_d2: tracker_or_none;
  changed: boolean;
  changed_d1: boolean;
  rsv_wake: tracker_or_none;
  pinned_before: array[tracker] of boolean;

function set_of(r: region): set_t;
begin
  return r % SETS;
end;

-- a tracker that has looked up and not retired pins its way
function looked_up(t: tracker): boolean;
begin
  return trk[t].st = TWait | trk[t].st = TMergeReady | trk[t].st = TMerging
       | trk[t].st = TRemerge | trk[t].st = TRemerging | trk[t].st = TDone;
end;

-- merge results still owed to the entry
function merging(t: tracker): boolean;
begin
  return trk[t].st = TMerging | trk[t].st = TRemerge | trk[t].st = TRemerging;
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
    if looked_up(t) & set_of(trk[t].r) = s then
      p[trk[t].w] := true;
    end;
  end;
  return p;
end;

function learning_ways(s: set_t): mask;
var p: mask;
begin
  for w: way do
    p[w] := false;
  end;
  for t: tracker do
    if looked_up(t) & set_of(trk[t].r) = s & trk[t].learn then
      p[trk[t].w] := true;
    end;
  end;
  return p;
end;

function in_slot(r: region): boolean;
begin
  return slot.busy & slot.tag = r;
end;

function has_record(t: tracker): boolean;
begin
  return exists i: 0..TRACKERS-1 do records[i] = t end;
end;

procedure add_record(t: tracker);
var done: boolean;
begin
  if !has_record(t) then
    done := false;
    for i: 0..TRACKERS-1 do
      if !done & records[i] = TRACKERS then
        records[i] := t;
        done := true;
      end;
    end;
    changed := true;
  end;
end;

procedure remove_record(t: tracker);
begin
  if has_record(t) then
    for i: 0..TRACKERS-1 do
      if records[i] = t then
        for j: 0..TRACKERS-1 do
          if j >= i & j + 1 < TRACKERS then
            records[j] := records[j + 1];
          end;
        end;
        records[TRACKERS - 1] := TRACKERS;
      end;
    end;
    changed := true;
  end;
end;

-- a read that hits or allocates is no longer a waiter, and the holder's releases the reservation
procedure give(t: tracker);
begin
  holder := t;
  rsv := VHeld;
  remove_record(t);
  for u: tracker do
    pinned_before[u] := looked_up(u) & u != t;
  end;
  if !NO_RSV_WAKE then
    rsv_wake := t;
  end;
  changed := true;
end;

procedure served(t: tracker);
begin
  remove_record(t);
  if rsv = VHeld & holder = t then
    -- the pass sees the records as they stood two cycles before
    if oldest_d2 != TRACKERS & has_record(oldest_d2) then
      give(oldest_d2);
    else
      rsv := VPending;
      holder := TRACKERS;
      for u: tracker do
        pinned_before[u] := false;
      end;
      changed := true;
    end;
  end;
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
  for l: line do
    e.presence[l] := false;
  end;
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
  if o.valid & (o.k = ORead | o.k = OEvict) then
    o.in_slot := in_slot(o.r);
  end;
  if o.valid & o.k = ORead then
    o.pinned := pinned_ways(set_of(o.r));
    o.learning := learning_ways(set_of(o.r));
  end;
end;

function refused(o: op): boolean;
begin
  return RESERVING & o.k = ORead & ((rsv = VHeld & holder != o.t) | rsv = VPending);
end;

procedure stage1(var o: op);
begin
  if o.valid then
    if SEARCH_IN_P1 then
      search(o);
    end;
    if RSV_CHECK_IN_P1 then
      o.refused := refused(o);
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
    if !RSV_CHECK_IN_P1 then
      o.refused := refused(o);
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
var x: row; hit: boolean; hw: way; victim: way; found: boolean; best: 0..LINES+1; cost: 0..LINES+1;
    any: boolean;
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
    if hit then
      x[hw].sharers[o.c] := true;
      if x[hw].st = RPrv then
        x[hw].st := RShr;
      end;
    end;
    if !MARK_IN_P1 then
      mark(o.r, o.c);
    end;
    holders[o.r][o.c] := true;
    result_valid := true;
    result_r := o.r;
    result_c := o.c;

    for t: tracker do
      if trk[t].st = TWait & trk[t].r = o.r & !trk[t].snoops[o.c] & !trk[t].marked then
        error "read neither snooped nor marked";
      end;
    end;

  case OEvict:
    if hit then
      x[hw].presence[o.l] := false;
    elsif o.in_slot then
      slot.presence[o.l] := false;
    end;

  case OMerge:
    if hit then
      for c: remote do
        if o.second then
          if trk[o.t].late[c] then
            x[hw].sharers[c] := true;
          end;
        elsif trk[o.t].snoops[c] then
          if trk[o.t].present[c] then
            x[hw].sharers[c] := true;
          elsif !trk[o.t].seen[c] then
            x[hw].sharers[c] := false;
          end;
        end;
      end;
      any := exists c: remote do x[hw].sharers[c] end;
      x[hw].st := (any) ? RShr : RPrv;
    end;
    any := exists c: remote do trk[o.t].late[c] end;
    if !o.second & any & !ONE_MERGE then
      trk[o.t].st := TRemerge;
    else
      trk[o.t].st := TDone;
      undefine trk[o.t].late;
    end;

  case ORead:
    -- refused by the reservation ahead of every other check
    if o.refused then
      add_record(o.t);
      retry(o);
      return;
    end;

    if o.in_slot then
      retry(o);
      return;
    end;

    -- another tracker is still learning this entry
    if hit & x[hw].st = RUnk & o.learning[hw] then
      if LEARN_PARKS_ON_SLOT & !o.woken then
        trk[o.t].st := TSlotParked;
      else
        retry(o);
      end;
      return;
    end;

    if !hit then
      -- victim: Invalid first, then fewest presence bits, lowest way on a tie
      found := false;
      best := LINES + 1;
      for w: way do
        if !o.pinned[w] then
          cost := 0;
          if x[w].st != RInv then
            cost := 1;
            for l: line do
              if x[w].presence[l] then
                cost := cost + 1;
              end;
            end;
          end;
          if !found | cost < best then
            found := true;
            best := cost;
            victim := w;
          end;
        end;
      end;
      if !found then
        if RESERVING & !(rsv = VHeld & holder = o.t) then
          if rsv = VFree & forall i: 0..TRACKERS-1 do records[i] = TRACKERS end then
            give(o.t);
            rsv_wake := TRACKERS;
          else
            add_record(o.t);
          end;
        end;
        retry(o);
        return;
      end;
      -- free-slot check in P3
      if best > 1 then
        if slot.busy then
          retry(o);
          return;
        end;
        slot.busy := true;
        slot.tag := x[victim].tag;
        slot.presence := x[victim].presence;
      end;
      empty_entry(x[victim]);
      x[victim].st := RUnk;
      x[victim].tag := o.r;
      hw := victim;
    end;
    x[hw].presence[o.l] := true;

    trk[o.t].st := TWait;
    if RESERVING then
      served(o.t);
    end;
    trk[o.t].w := hw;
    trk[o.t].learn := x[hw].st = RUnk;
    trk[o.t].marked := false;
    for c: remote do
      trk[o.t].seen[c] := false;
      trk[o.t].snoops[c] := x[hw].st = RUnk | (x[hw].st = RShr & x[hw].sharers[c]);
      for u: tracker do
        if merging(u) & trk[u].r = o.r & trk[u].late[c] then
          trk[o.t].snoops[c] := true;
        end;
      end;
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

-- trackers take a snoop from the result bus, a cycle after its P3
procedure observe();
begin
  if result_valid then
    for t: tracker do
      if merging(t) & trk[t].r = result_r then
        trk[t].late[result_c] := true;
      elsif (trk[t].st = TWait | trk[t].st = TMergeReady) & trk[t].r = result_r then
        trk[t].seen[result_c] := true;
      end;
    end;
  end;
  result_valid := false;
  undefine result_r;
  undefine result_c;
end;

procedure wake_parked(s: set_t; any_set: boolean);
begin
  for t: tracker do
    if trk[t].st = TParked & (any_set | set_of(trk[t].r) = s) then
      trk[t].st := TReady;
    end;
    if trk[t].st = TSlotParked & any_set then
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

function evict_at(o: op; r: region; l: line): boolean;
begin
  return o.valid & o.k = OEvict & o.r = r & o.l = l;
end;

function evict_in_flight(r: region; l: line): boolean;
begin
  return evict_at(p0, r, l) | evict_at(p1, r, l) | evict_at(p2, r, l) | evict_at(p3, r, l);
end;

function line_busy(r: region; l: line): boolean;
begin
  return exists u: tracker do trk[u].st != TFree & trk[u].r = r & trk[u].l = l end;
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
  result_valid := false;
  undefine result_r;
  undefine result_c;
  stopped := false;
  rsv := VFree;
  holder := TRACKERS;
  for i: 0..TRACKERS-1 do
    records[i] := TRACKERS;
  end;
  oldest_d1 := TRACKERS;
  oldest_d2 := TRACKERS;
  changed := false;
  changed_d1 := false;
  rsv_wake := TRACKERS;
  for t: tracker do
    pinned_before[t] := false;
  end;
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
    for l: line do
      llc[r][l] := false;
    end;
    for c: remote do
      holders[r][c] := false;
    end;
  end;
end;

-- llc read accepted into a tracker, behind any eviction of its line
ruleset t: tracker; r: region; l: line do
  rule "accept read"
    trk[t].st = TFree
    & !stopped
    & !llc[r][l]
    & !evict_in_flight(r, l)
    & !line_busy(r, l)
  ==>
  begin
    trk[t].st := TReady;
    trk[t].r := r;
    trk[t].l := l;
  end;
end;

-- no new reads, evictions or snoops from here on, so drain cannot lean on new traffic
rule "stop traffic"
  PROGRESS & !stopped
==>
begin
  stopped := true;
end;

rule "resume traffic"
  stopped & forall t: tracker do trk[t].st = TFree end
==>
begin
  stopped := false;
end;

ruleset t: tracker do
  rule "timeout re-entry"
    TIMEOUT_REENTRY & (trk[t].st = TParked | trk[t].st = TSlotParked)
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
      llc[trk[t].r][trk[t].l] := true;
      for x: remote do
        trk[t].present[x] := trk[t].snoops[x] & holders[trk[t].r][x];
      end;
      if trk[t].learn | exists x: remote do trk[t].snoops[x] end then
        trk[t].st := TMergeReady;
      else
        trk[t].st := TDone;
      end;
    end;
  end;

  rule "retire"
    trk[t].st = TDone
  ==>
  var s: set_t;
  begin
    s := set_of(trk[t].r);
    wake_in_flight(s, false);
    undefine trk[t];
    trk[t].st := TFree;
    pinned_before[t] := false;
    wake_parked(s, false);
  end;
end;

rule "slot release"
  slot.busy
==>
begin
  wake_in_flight(0, true);
  for l: line do
    llc[slot.tag][l] := false;
  end;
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
function offer_ok(src: 0..TRACKERS+REGIONS*LINES+REGIONS*REMOTES): boolean;
var r: region; l: line;
begin
  if src = TRACKERS + REGIONS * LINES + REGIONS * REMOTES then
    return true;
  end;
  if stalled() then
    return false;
  end;
  if src < TRACKERS then
    return trk[src].st = TReady | trk[src].st = TMergeReady | trk[src].st = TRemerge;
  elsif stopped then
    return false;
  elsif src < TRACKERS + REGIONS * LINES then
    r := (src - TRACKERS) / LINES;
    l := (src - TRACKERS) % LINES;
    return EVICTING & llc[r][l] & !kind_in_flight(OEvict) & !line_busy(r, l);
  end;
  return SNOOPING & !kind_in_flight(OSnoop);
end;

-- one clock, src picks the op offered to P0 (a read or merge of a tracker, an eviction, a snoop or none)
ruleset src: 0..TRACKERS+REGIONS*LINES+REGIONS*REMOTES do
  rule "clock"
    offer_ok(src)
  ==>
  var offered: op; stall: boolean; r: region; l: line; c: remote;
  begin
    stall := stalled();
    next_valid := false;

    -- offered op
    clear_op(offered);
    if src < TRACKERS then
      offered.valid := true;
      offered.t := src;
      offered.r := trk[src].r;
      offered.woken := false;
      if trk[src].st = TReady then
        offered.k := ORead;
        offered.l := trk[src].l;
        trk[src].st := TPipe;
      else
        offered.k := OMerge;
        offered.second := trk[src].st = TRemerge;
        if trk[src].st = TMergeReady then
          trk[src].st := TMerging;
          for x: remote do
            trk[src].late[x] := false;
          end;
        else
          trk[src].st := TRemerging;
        end;
      end;
    elsif src < TRACKERS + REGIONS * LINES then
      r := (src - TRACKERS) / LINES;
      l := (src - TRACKERS) % LINES;
      offered.valid := true;
      offered.k := OEvict;
      offered.r := r;
      offered.l := l;
      offered.woken := false;
      llc[r][l] := false;
    elsif src < TRACKERS + REGIONS * LINES + REGIONS * REMOTES then
      r := (src - TRACKERS - REGIONS * LINES) / REMOTES;
      c := (src - TRACKERS - REGIONS * LINES) % REMOTES + 1;
      offered.valid := true;
      offered.k := OSnoop;
      offered.r := r;
      offered.c := c;
      offered.woken := false;
    end;

    -- a merge accepted now was built without the snoop on the result bus
    observe();

    -- reservation wake from the cycle before, and the record history for the pass
    if RESERVING then
      if rsv_wake != TRACKERS then
        if trk[rsv_wake].st = TParked | trk[rsv_wake].st = TSlotParked then
          trk[rsv_wake].st := TReady;
        end;
        rsv_wake := TRACKERS;
      end;
      oldest_d2 := oldest_d1;
      oldest_d1 := records[0];
      changed_d1 := changed;
      changed := false;
    end;

    -- stage work on registered state
    stage2(p2);
    stage1(p1);
    if p3.valid then
      stage3(p3);
    end;

    -- a pending reservation, or a free one with waiters, resolves in a quiet cycle with no op of the set in P2
    if RESERVING & !changed & !changed_d1 & !p2.valid
       & (rsv = VPending | (rsv = VFree & records[0] != TRACKERS)) then
      if records[0] != TRACKERS then
        give(records[0]);
      else
        rsv := VFree;
        changed := true;
      end;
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

function recorded(r: region; l: line): boolean;
var e: entry;
begin
  for w: way do
    e := current(set_of(r), w);
    if e.st != RInv & e.tag = r & e.presence[l] then
      return true;
    end;
  end;
  return slot.busy & slot.tag = r & slot.presence[l];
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

function wake_pending(t: tracker): boolean;
begin
  return TIMEOUT_REENTRY | slot.busy | has_record(t) | rsv_wake = t
       | (trk[t].st = TParked
          & exists u: tracker do looked_up(u) & set_of(trk[u].r) = set_of(trk[t].r) end);
end;

-- properties

invariant "inclusion"
  forall r: region do forall l: line do llc[r][l] -> recorded(r, l) end end;

invariant "pinned entry kept"
  forall t: tracker do looked_up(t) -> pin_held(t) end;

invariant "only the holder pins a reserved set"
  rsv != VHeld
  | forall t: tracker do (looked_up(t) & t != holder) -> pinned_before[t] end;

invariant "one record per region"
  forall s: set_t do single_record(s) end;

invariant "parked read has a wake-up"
  forall t: tracker do (trk[t].st = TParked | trk[t].st = TSlotParked) -> wake_pending(t) end;

-- a read waits for the learning lookup of another tracker of its region
cover "learning wait"
  LINES = 1
  | exists t: tracker do exists u: tracker do
      (trk[t].st = TParked | trk[t].st = TSlotParked)
      & looked_up(u) & trk[u].learn & trk[u].r = trk[t].r
    end end;

cover "waiter behind a holder"
  !RESERVING | (rsv = VHeld & records[0] != TRACKERS);

cover "two waiters"
  !RESERVING | records[1] != TRACKERS;

cover "reservation pending"
  !RESERVING | rsv = VPending;

cover "reservation passed or resolved"
  !RESERVING | (rsv = VHeld & rsv_wake != TRACKERS);

liveness "drain"
  !PROGRESS | (stopped & forall t: tracker do trk[t].st = TFree end);
