const
  SOCKETS: 3;
  REGIONS: 2;
  LINES: 2;
  VALUES: 2;
  DEPTH: 2;
  READS: 1;
  LLC_DEPTH: 4;
  LEAVER: 2;
  TOGGLER: 1;

  -- configuration, set per run by run.sh: 1 one read, 2 racing reads,
  -- 3 back-invalidation, 4 leave and join, 5 epoch switch, 6 memory port
  CONFIG: 1;
  PROGRESS: true;
  MEMORY_PORT: false;

  -- counterexample switches, every one true for the checked protocol
  LLC_LINE_ORDER: true;
  GIVEN_MARK: true;
  HOME_WRITES_DIRTY: true;
  FLUSH_AFTER_READS: true;
  PEER_ANSWERS_INIT: true;
  WB_REGION_PRESENT: true;
  DISCARD_EARLY_READ: true;
  REREAD_AFTER_ANSWER: true;
  RELEASE_AFTER_WRITE_ACK: true;
  CLEAR_AFTER_FILL: true;

type
  socket: 0..SOCKETS-1;
  region: 0..REGIONS-1;
  line: 0..LINES-1;
  value: 0..VALUES-1;
  mesi: enum {I, S, E, M};
  rstate: enum {RInv, RUnk, RShr, RPrv};
  class: enum {REQ, SNP, RSP, DAT};
  opcode: enum {RdShared, RdOwn, WbReq, SnpShared, SnpInv, SnpRsp, Comp, CompAck, WbGo, WbData};
  vector: array[socket] of boolean;

  message: record
    op: opcode;
    r: region;
    l: line;
    src: socket;
    requester: socket;
    snoops: vector;
    found: mesi;
    dirty: boolean;
    data: value;
    present: boolean;
    presence: vector;
    cancelled: boolean;
  end;

  queue: record
    count: 0..DEPTH;
    slots: array[0..DEPTH-1] of message;
  end;

  cacheline: record
    st: mesi;
    data: value;
  end;

  entry: record
    tag: region;
    st: rstate;
    presence: array[line] of boolean;
    sharers: vector;
  end;

  slotline: enum {BNone, BSent, BDone};
  biv_slot: record
    busy: boolean;
    tag: region;
    presence: array[line] of boolean;
    inv: array[line] of slotline;
  end;

  rd_state: enum {RFree, RLook, RPark, RWait, RMerge};
  rd_tracker: record
    st: rd_state;
    r: region;
    l: line;
    op: opcode;
    snoops: vector;
    marked: boolean;
    observed: vector;
    presence: vector;
  end;

  wb_state: enum {WFree, WBiv, WWait};
  wb_tracker: record
    st: wb_state;
    r: region;
    l: line;
    data: value;
    given: boolean;
  end;

  snp_tracker: record
    busy: boolean;
    home: socket;
    requester: socket;
    inv: boolean;
    present: boolean;
  end;

  llc_op: record
    biv: boolean;
    r: region;
    l: line;
    inv: boolean;
  end;

  llc_rsp: record
    biv: boolean;
    r: region;
    l: line;
    found: mesi;
    dirty: boolean;
    data: value;
  end;

  phase: enum {Member, Leaving, Flushed, Departed};

  bridge: record
    llc: array[region] of array[line] of cacheline;
    ent: entry;
    slot: biv_slot;
    rd: rd_tracker;
    wb: wb_tracker;
    snp: array[region] of array[line] of snp_tracker;
    llc_q_count: 0..LLC_DEPTH;
    llc_q: array[0..LLC_DEPTH-1] of llc_op;
    llc_r_count: 0..LLC_DEPTH;
    llc_r: array[0..LLC_DEPTH-1] of llc_rsp;
    filter_on: boolean;
    members: vector;
    leave: phase;
    credit: vector;
    init_rx: vector;
  end;

  hl_state: enum {HFree, HSnoop, HAck, HWb};
  mw_state: enum {MwNone, MwDue, MwSent};
  home_line: record
    st: hl_state;
    requester: socket;
    op: opcode;
    pending: vector;
    presence: vector;
    holder: boolean;
    dirty: boolean;
    data: value;
    acked: boolean;
    have: boolean;
    need_read: boolean;
    mw: mw_state;
    wdata: value;
  end;

  -- TEarly and TDone only with DISCARD_EARLY_READ false
  tag_state: enum {TFree, TRead, TDiscard, TWrite, TEarly, TDone};
  mem_tag: record
    st: tag_state;
    l: line;
    data: value;
    old: value;
    second: boolean;
    old2: value;
  end;

  home_read: record
    valid: boolean;
    op: opcode;
    l: line;
    snoops: vector;
  end;

  home: record
    lines: array[line] of home_line;
    reads: array[socket] of home_read;
    wbs: array[socket] of boolean;
    wb_line: array[socket] of line;
    mem: array[line] of value;
    rtag: array[socket] of mem_tag;
    wtag: array[socket] of mem_tag;
  end;

var
  sock: array[socket] of bridge;
  homes: array[region] of home;
  chan: array[0..SOCKETS*SOCKETS*4-1] of queue;
  last: array[region] of array[line] of value;

function link(src: socket; dst: socket; c: class): 0..SOCKETS*SOCKETS*4-1;
var k: 0..3;
begin
  switch c
  case REQ: k := 0;
  case SNP: k := 1;
  case RSP: k := 2;
  else k := 3;
  end;
  return (src * SOCKETS + dst) * 4 + k;
end;

-- region r is homed at socket r
function home_of(r: region): socket;
begin
  return r;
end;

function class_of(op: opcode): class;
begin
  switch op
  case RdShared, RdOwn, WbReq: return REQ;
  case SnpShared, SnpInv: return SNP;
  case SnpRsp, CompAck, WbGo: return RSP;
  else return DAT;
  end;
end;

procedure send(src: socket; dst: socket; m: message);
var c: class;
begin
  c := class_of(m.op);
  if m.op = SnpRsp & m.dirty then
    c := DAT;
  end;
  assert chan[link(src, dst, c)].count < DEPTH "link queue overflow";
  chan[link(src, dst, c)].slots[chan[link(src, dst, c)].count] := m;
  chan[link(src, dst, c)].slots[chan[link(src, dst, c)].count].src := src;
  chan[link(src, dst, c)].count := chan[link(src, dst, c)].count + 1;
end;

procedure pop(src: socket; dst: socket; c: class);
begin
  for i: 0..DEPTH-2 do
    if i + 1 < chan[link(src, dst, c)].count then
      chan[link(src, dst, c)].slots[i] := chan[link(src, dst, c)].slots[i + 1];
    end;
  end;
  chan[link(src, dst, c)].count := chan[link(src, dst, c)].count - 1;
  undefine chan[link(src, dst, c)].slots[chan[link(src, dst, c)].count];
end;

procedure llc_push(s: socket; biv: boolean; r: region; l: line; inv: boolean);
var n: 0..LLC_DEPTH;
begin
  n := sock[s].llc_q_count;
  assert n < LLC_DEPTH "llc snoop queue overflow";
  sock[s].llc_q[n].biv := biv;
  sock[s].llc_q[n].r := r;
  sock[s].llc_q[n].l := l;
  sock[s].llc_q[n].inv := inv;
  sock[s].llc_q_count := n + 1;
end;

-- reads offered by each socket, line 0 of region 0 (Y) may also be stored
function allowed(s: socket; r: region; l: line; op: opcode): boolean;
begin
  switch CONFIG
  case 1:
    if r = 0 & l = 0 then return s != 0; end;
    if r = 0 then return s != 1 & op = RdShared; end;
    return false;
  case 2:
    if r = 0 & l = 0 then return s != 0 & op = RdOwn; end;
    if r = 0 then return s = 0 & op = RdShared; end;
    return false;
  case 3:
    if r = 0 & l = 0 then return s != 0; end;
    if r = 1 then return s = 1 & l = 0 & op = RdShared; end;
    return false;
  case 4:
    if r = 0 & l = 0 then return s = 1; end;
    return s = LEAVER & op = RdShared & (r = 0 | l = 0);
  else
    return r = 0 & l = 0 & s != 0;
  end;
end;

-- ownership of a line for the snoop-set check, not counting a line that a SnpInv
-- has already taken out of the filter and that the home has not yet seen answered
function holds_region(s: socket; r: region): boolean;
begin
  for l: line do
    if !(sock[s].snp[r][l].busy & sock[s].snp[r][l].inv) then
      if sock[s].llc[r][l].st != I then
        return true;
      end;
      if sock[s].wb.st = WWait & sock[s].wb.r = r & sock[s].wb.l = l & !sock[s].wb.given then
        return true;
      end;
    end;
  end;
  return false;
end;

function reads_out(): 0..SOCKETS;
var n: 0..SOCKETS;
begin
  n := 0;
  for s: socket do
    if sock[s].rd.st != RFree then
      n := n + 1;
    end;
  end;
  return n;
end;

function rd_busy_line(s: socket; r: region; l: line): boolean;
begin
  return sock[s].rd.st != RFree & sock[s].rd.r = r & sock[s].rd.l = l;
end;

-- a read that has looked up and has had no fill, the one whose line a SnpInv leaves present
function rd_unfilled_line(s: socket; r: region; l: line): boolean;
begin
  return sock[s].rd.st = RWait & sock[s].rd.r = r & sock[s].rd.l = l;
end;

function rd_looked_up_line(s: socket; r: region; l: line): boolean;
begin
  return (sock[s].rd.st = RWait | sock[s].rd.st = RMerge) & sock[s].rd.r = r & sock[s].rd.l = l;
end;

function wb_busy_line(s: socket; r: region; l: line): boolean;
begin
  return sock[s].wb.st != WFree & sock[s].wb.r = r & sock[s].wb.l = l;
end;

function entry_hit(s: socket; r: region): boolean;
begin
  return sock[s].ent.st != RInv & sock[s].ent.tag = r;
end;

function slot_hit(s: socket; r: region): boolean;
begin
  return sock[s].slot.busy & sock[s].slot.tag = r;
end;

function entry_any(s: socket): boolean;
begin
  for l: line do
    if sock[s].ent.presence[l] then
      return true;
    end;
  end;
  return false;
end;

function broadcast_set(s: socket): vector;
var v: vector;
begin
  for x: socket do
    v[x] := x != s & sock[s].members[x];
  end;
  return v;
end;

function any_of(v: vector): boolean;
begin
  return exists x: socket do v[x] end;
end;

procedure clear_entry(s: socket);
begin
  sock[s].ent.st := RInv;
  undefine sock[s].ent.tag;
  for l: line do
    sock[s].ent.presence[l] := false;
  end;
  for x: socket do
    sock[s].ent.sharers[x] := false;
  end;
end;

procedure free_rd(s: socket);
begin
  undefine sock[s].rd;
  sock[s].rd.st := RFree;
end;

procedure free_wb(s: socket);
begin
  undefine sock[s].wb;
  sock[s].wb.st := WFree;
end;

-- move a victim entry into the slot and clear the way
procedure evict_entry(s: socket);
begin
  if entry_any(s) then
    assert !sock[s].slot.busy "victim with no free slot";
    sock[s].slot.busy := true;
    sock[s].slot.tag := sock[s].ent.tag;
    for l: line do
      sock[s].slot.presence[l] := sock[s].ent.presence[l];
      sock[s].slot.inv[l] := BNone;
    end;
  end;
  clear_entry(s);
end;

procedure send_ack(s: socket; r: region; l: line);
var m: message;
begin
  undefine m;
  m.op := CompAck;
  m.r := r;
  m.l := l;
  send(s, home_of(r), m);
end;

procedure send_request(s: socket; replay: boolean);
var m: message;
begin
  undefine m;
  m.op := sock[s].rd.op;
  m.r := sock[s].rd.r;
  m.l := sock[s].rd.l;
  m.requester := s;
  m.snoops := sock[s].rd.snoops;
  send(s, home_of(sock[s].rd.r), m);
end;

procedure send_wbreq(s: socket);
var m: message;
begin
  undefine m;
  m.op := WbReq;
  m.r := sock[s].wb.r;
  m.l := sock[s].wb.l;
  m.requester := s;
  send(s, home_of(sock[s].wb.r), m);
end;

-- pipeline ops

procedure read_lookup(s: socket);
var r: region; l: line; snoops: vector;
begin
  r := sock[s].rd.r;
  l := sock[s].rd.l;

  if slot_hit(s, r) then
    sock[s].rd.st := RPark;
    return;
  end;

  if !entry_hit(s, r) then
    if sock[s].ent.st != RInv & entry_any(s) & sock[s].slot.busy then
      sock[s].rd.st := RPark;
      return;
    end;
    evict_entry(s);
    sock[s].ent.tag := r;
    sock[s].ent.st := RUnk;
  end;
  sock[s].ent.presence[l] := true;

  -- snoop set
  if !sock[s].filter_on | sock[s].ent.st = RUnk then
    snoops := broadcast_set(s);
  elsif sock[s].ent.st = RShr then
    for x: socket do
      snoops[x] := sock[s].ent.sharers[x] & sock[s].members[x] & x != s;
    end;
  else
    for x: socket do
      snoops[x] := false;
    end;
  end;

  sock[s].rd.snoops := snoops;
  sock[s].rd.marked := false;
  sock[s].rd.st := RWait;
  send_request(s, false);
end;

procedure probe_merge(s: socket);
var r: region; any: boolean;
begin
  r := sock[s].rd.r;
  if entry_hit(s, r) then
    for x: socket do
      if sock[s].rd.snoops[x] then
        if sock[s].rd.presence[x] then
          sock[s].ent.sharers[x] := true;
        elsif !sock[s].rd.observed[x] then
          sock[s].ent.sharers[x] := false;
        end;
      end;
    end;
    any := false;
    for x: socket do
      if sock[s].ent.sharers[x] then
        any := true;
      end;
    end;
    if sock[s].ent.st = RUnk & !any then
      sock[s].ent.st := RPrv;
    elsif any then
      sock[s].ent.st := RShr;
    elsif sock[s].ent.st = RShr then
      sock[s].ent.st := RPrv;
    end;
  end;
end;

-- presence clear for EvictClean and WbDirty
procedure evict_op(s: socket; r: region; l: line);
begin
  if entry_hit(s, r) then
    sock[s].ent.presence[l] := false;
  elsif slot_hit(s, r) then
    sock[s].slot.presence[l] := false;
  elsif !(sock[s].snp[r][l].busy & sock[s].snp[r][l].inv) then
    error "eviction of a line with no filter record";
  end;
end;

procedure snoop_respond(s: socket; r: region; l: line; found: mesi; dirty: boolean; data: value);
var m: message;
begin
  undefine m;
  m.op := SnpRsp;
  m.r := r;
  m.l := l;
  m.requester := sock[s].snp[r][l].requester;
  m.found := found;
  m.dirty := dirty;
  if dirty then
    m.data := data;
  end;
  m.present := sock[s].snp[r][l].present;
  send(s, sock[s].snp[r][l].home, m);
  undefine sock[s].snp[r][l];
  sock[s].snp[r][l].busy := false;
end;

procedure snoop_lookup(s: socket; h: socket; op: opcode; r: region; l: line; c: socket);
var hit: boolean; in_slot: boolean; line_present: boolean; region_present: boolean;
    dirty: boolean; data: value;
begin
  if sock[s].snp[r][l].busy then
    error "second snoop to one line";
  end;
  hit := entry_hit(s, r);
  in_slot := slot_hit(s, r);
  line_present := (hit & sock[s].ent.presence[l]) | (in_slot & sock[s].slot.presence[l]);
  region_present := (hit & entry_any(s)) | in_slot
                    | (sock[s].rd.st != RFree & sock[s].rd.r = r)
                    | (WB_REGION_PRESENT & sock[s].wb.st != WFree & sock[s].wb.r = r);

  -- entry update
  if hit then
    sock[s].ent.sharers[c] := true;
    if sock[s].ent.st = RPrv then
      sock[s].ent.st := RShr;
    end;
    if op = SnpInv
       & !(CLEAR_AFTER_FILL ? rd_unfilled_line(s, r, l) : rd_looked_up_line(s, r, l)) then
      sock[s].ent.presence[l] := false;
    end;
  end;

  -- replay mark and observed snoop
  if sock[s].rd.st != RFree & sock[s].rd.r = r then
    sock[s].rd.observed[c] := true;
    if sock[s].rd.st = RWait & !sock[s].rd.snoops[c] then
      sock[s].rd.marked := true;
    end;
  end;

  sock[s].snp[r][l].busy := true;
  sock[s].snp[r][l].home := h;
  sock[s].snp[r][l].requester := c;
  sock[s].snp[r][l].inv := op = SnpInv;
  sock[s].snp[r][l].present := region_present;

  if line_present then
    llc_push(s, false, r, l, op = SnpInv);
  else
    dirty := false;
    if sock[s].wb.st = WWait & sock[s].wb.r = r & sock[s].wb.l = l & !sock[s].wb.given then
      dirty := true;
      data := sock[s].wb.data;
      if GIVEN_MARK then
        sock[s].wb.given := true;
      end;
    end;
    snoop_respond(s, r, l, I, dirty, data);
  end;
end;

startstate
begin
  for s: socket do
    for r: region do
      for l: line do
        sock[s].llc[r][l].st := I;
        undefine sock[s].llc[r][l].data;
        undefine sock[s].snp[r][l];
        sock[s].snp[r][l].busy := false;
      end;
    end;
    clear_entry(s);
    undefine sock[s].slot;
    sock[s].slot.busy := false;
    free_rd(s);
    free_wb(s);
    sock[s].llc_q_count := 0;
    undefine sock[s].llc_q;
    sock[s].llc_r_count := 0;
    undefine sock[s].llc_r;
    sock[s].filter_on := true;
    for x: socket do
      sock[s].members[x] := true;
      sock[s].credit[x] := true;
      sock[s].init_rx[x] := false;
    end;
    sock[s].leave := Member;
    for d: socket do
      for c: class do
        chan[link(s, d, c)].count := 0;
        undefine chan[link(s, d, c)].slots;
      end;
    end;
  end;
  for r: region do
    for l: line do
      undefine homes[r].lines[l];
      homes[r].lines[l].st := HFree;
      homes[r].mem[l] := 0;
      last[r][l] := 0;
    end;
    for x: socket do
      undefine homes[r].reads[x];
      homes[r].reads[x].valid := false;
      homes[r].wbs[x] := false;
      undefine homes[r].wb_line[x];
      undefine homes[r].rtag[x];
      homes[r].rtag[x].st := TFree;
      undefine homes[r].wtag[x];
      homes[r].wtag[x].st := TFree;
    end;
  end;
end;

-- llc: requests, stores, evictions

ruleset s: socket; r: region; l: line; op: opcode do
  rule "llc read"
    (op = RdShared | op = RdOwn)
    & sock[s].leave = Member
    & sock[s].rd.st = RFree
    & reads_out() < READS
    & allowed(s, r, l, op)
    & (sock[s].llc[r][l].st = I | (op = RdOwn & sock[s].llc[r][l].st = S))
  ==>
  begin
    sock[s].rd.st := RLook;
    sock[s].rd.r := r;
    sock[s].rd.l := l;
    sock[s].rd.op := op;
    for x: socket do
      sock[s].rd.observed[x] := false;
    end;
  end;
end;

ruleset s: socket; r: region; l: line do
  rule "llc store"
    r = 0 & l = 0 & allowed(s, r, l, RdOwn)
    & (sock[s].llc[r][l].st = E | sock[s].llc[r][l].st = M)
  ==>
  begin
    sock[s].llc[r][l].st := M;
    sock[s].llc[r][l].data := (sock[s].llc[r][l].data + 1) % VALUES;
    last[r][l] := sock[s].llc[r][l].data;
  end;

  -- the llc never evicts a line that its own read is upgrading
  rule "llc evict clean"
    (sock[s].llc[r][l].st = S | sock[s].llc[r][l].st = E)
    & !rd_busy_line(s, r, l)
  ==>
  begin
    evict_op(s, r, l);
    sock[s].llc[r][l].st := I;
    undefine sock[s].llc[r][l].data;
  end;

  rule "llc evict dirty"
    sock[s].llc[r][l].st = M
    & !rd_busy_line(s, r, l)
    & sock[s].wb.st = WFree
    & sock[s].credit[home_of(r)]
  ==>
  begin
    evict_op(s, r, l);
    sock[s].wb.st := WWait;
    sock[s].wb.r := r;
    sock[s].wb.l := l;
    sock[s].wb.data := sock[s].llc[r][l].data;
    sock[s].wb.given := false;
    sock[s].llc[r][l].st := I;
    undefine sock[s].llc[r][l].data;
    send_wbreq(s);
  end;
end;

-- requester trackers

ruleset s: socket do
  rule "read lookup"
    sock[s].rd.st = RLook
    & !wb_busy_line(s, sock[s].rd.r, sock[s].rd.l)
    & sock[s].credit[home_of(sock[s].rd.r)]
  ==>
  begin
    read_lookup(s);
  end;

  -- re-entry after a slot frees or after the timeout
  rule "read wake"
    sock[s].rd.st = RPark
  ==>
  begin
    sock[s].rd.st := RLook;
  end;

  rule "probe merge"
    sock[s].rd.st = RMerge
  ==>
  begin
    probe_merge(s);
    free_rd(s);
  end;
end;

-- back-invalidation slot

ruleset s: socket; l: line do
  rule "backinv send"
    sock[s].slot.busy & sock[s].slot.presence[l] & sock[s].slot.inv[l] = BNone
    & sock[s].wb.st = WFree
  ==>
  begin
    sock[s].wb.st := WBiv;
    sock[s].wb.r := sock[s].slot.tag;
    sock[s].wb.l := l;
    sock[s].slot.inv[l] := BSent;
    llc_push(s, true, sock[s].slot.tag, l, true);
  end;
end;

ruleset s: socket do
  rule "slot free"
    sock[s].slot.busy
    & forall l: line do
        sock[s].slot.inv[l] != BSent & (!sock[s].slot.presence[l] | sock[s].slot.inv[l] = BDone)
      end
  ==>
  begin
    undefine sock[s].slot;
    sock[s].slot.busy := false;
  end;
end;

-- llc snoop port

ruleset s: socket do
  rule "llc snoop"
    sock[s].llc_q_count > 0
  ==>
  var o: llc_op; c: cacheline; n: 0..LLC_DEPTH;
  begin
    o := sock[s].llc_q[0];
    for i: 0..LLC_DEPTH-2 do
      if i + 1 < sock[s].llc_q_count then
        sock[s].llc_q[i] := sock[s].llc_q[i + 1];
      end;
    end;
    sock[s].llc_q_count := sock[s].llc_q_count - 1;
    undefine sock[s].llc_q[sock[s].llc_q_count];

    c := sock[s].llc[o.r][o.l];
    n := sock[s].llc_r_count;
    assert n < LLC_DEPTH "llc response queue overflow";
    sock[s].llc_r[n].biv := o.biv;
    sock[s].llc_r[n].r := o.r;
    sock[s].llc_r[n].l := o.l;
    sock[s].llc_r[n].found := c.st;
    sock[s].llc_r[n].dirty := c.st = M;
    if c.st = M then
      sock[s].llc_r[n].data := c.data;
    else
      undefine sock[s].llc_r[n].data;
    end;
    sock[s].llc_r_count := n + 1;

    if o.inv then
      sock[s].llc[o.r][o.l].st := I;
      undefine sock[s].llc[o.r][o.l].data;
    elsif c.st != I then
      sock[s].llc[o.r][o.l].st := S;
    end;
  end;
end;

ruleset s: socket; i: 0..LLC_DEPTH-1 do
  rule "llc response"
    i < sock[s].llc_r_count
    & (!LLC_LINE_ORDER
       | forall j: 0..LLC_DEPTH-1 do
           j >= i | sock[s].llc_r[j].r != sock[s].llc_r[i].r | sock[s].llc_r[j].l != sock[s].llc_r[i].l
         end)
  ==>
  var p: llc_rsp; dirty: boolean; data: value;
  begin
    p := sock[s].llc_r[i];
    for j: 0..LLC_DEPTH-2 do
      if j >= i & j + 1 < sock[s].llc_r_count then
        sock[s].llc_r[j] := sock[s].llc_r[j + 1];
      end;
    end;
    sock[s].llc_r_count := sock[s].llc_r_count - 1;
    undefine sock[s].llc_r[sock[s].llc_r_count];

    if p.biv then
      assert sock[s].wb.st = WBiv & sock[s].wb.r = p.r & sock[s].wb.l = p.l "backinv response with no reserved tracker";
      sock[s].slot.inv[p.l] := BDone;
      if p.dirty then
        sock[s].wb.st := WWait;
        sock[s].wb.data := p.data;
        sock[s].wb.given := false;
        send_wbreq(s);
      else
        free_wb(s);
      end;
    else
      assert sock[s].snp[p.r][p.l].busy "llc response with no snoop tracker";
      dirty := p.dirty;
      if dirty then
        data := p.data;
      end;
      -- same-cycle check of the writeback trackers
      if !dirty & sock[s].wb.st = WWait & sock[s].wb.r = p.r & sock[s].wb.l = p.l & !sock[s].wb.given then
        dirty := true;
        data := sock[s].wb.data;
        if GIVEN_MARK then
          sock[s].wb.given := true;
        end;
      end;
      snoop_respond(s, p.r, p.l, p.found, dirty, data);
    end;
  end;
end;

procedure completion(s: socket; m: message);
begin
  if sock[s].rd.marked then
    sock[s].rd.marked := false;
    sock[s].rd.snoops := broadcast_set(s);
    send_ack(s, m.r, m.l);
    send_request(s, true);
    return;
  end;

  if m.data != last[m.r][m.l] then
    error "fill returns a stale value";
  end;
  if m.found = M & HOME_WRITES_DIRTY then
    error "home granted M";
  end;
  sock[s].llc[m.r][m.l].st := m.found;
  sock[s].llc[m.r][m.l].data := m.data;
  send_ack(s, m.r, m.l);
  if any_of(sock[s].rd.snoops) then
    sock[s].rd.presence := m.presence;
    sock[s].rd.st := RMerge;
  else
    free_rd(s);
  end;
end;

-- the line frees at CompAck and, with the memory port, at the acknowledge of its write
procedure line_free(r: region; l: line);
begin
  if homes[r].lines[l].st = HAck & homes[r].lines[l].acked
     & (!MEMORY_PORT | homes[r].lines[l].mw = MwNone
        | (!RELEASE_AFTER_WRITE_ACK & homes[r].lines[l].mw = MwSent)) then
    undefine homes[r].lines[l];
    homes[r].lines[l].st := HFree;
  end;
end;

procedure home_complete(h: region; l: line);
var m: message;
begin
  undefine m;
  m.op := Comp;
  m.r := h;
  m.l := l;
  m.data := homes[h].lines[l].data;
  if homes[h].lines[l].op = RdOwn then
    m.found := (!HOME_WRITES_DIRTY & homes[h].lines[l].dirty) ? M : E;
  else
    m.found := homes[h].lines[l].holder ? S : E;
  end;
  m.presence := homes[h].lines[l].presence;
  send(home_of(h), homes[h].lines[l].requester, m);

  -- dirty data won, so a read still on the port is dropped at its answer
  if MEMORY_PORT & homes[h].rtag[homes[h].lines[l].requester].st = TRead then
    homes[h].rtag[homes[h].lines[l].requester].st := TDiscard;
  end;
  homes[h].lines[l].need_read := false;
  undefine homes[h].lines[l].have;
  homes[h].lines[l].st := HAck;
  undefine homes[h].lines[l].pending;
  undefine homes[h].lines[l].presence;
  undefine homes[h].lines[l].holder;
  undefine homes[h].lines[l].dirty;
  undefine homes[h].lines[l].data;
  undefine homes[h].lines[l].op;
end;

procedure try_complete(h: region; l: line);
begin
  if homes[h].lines[l].st = HSnoop & !any_of(homes[h].lines[l].pending)
     & (homes[h].lines[l].have | homes[h].lines[l].dirty) then
    home_complete(h, l);
  end;
end;

procedure mem_read(h: region; x: socket; l: line; st: tag_state);
begin
  homes[h].rtag[x].st := st;
  homes[h].rtag[x].l := l;
  homes[h].rtag[x].old := homes[h].mem[l];
  homes[h].rtag[x].second := false;
end;

-- a line is held from the arrival of a request for it, as in the blocked-line table
function line_held(h: region; l: line): boolean;
begin
  if homes[h].lines[l].st != HFree then
    return true;
  end;
  for y: socket do
    if homes[h].reads[y].valid & homes[h].reads[y].l = l then
      return true;
    end;
    if homes[h].wbs[y] & homes[h].wb_line[y] = l then
      return true;
    end;
  end;
  return false;
end;

procedure serialize(h: region; x: socket);
var l: line; m: message;
begin
  l := homes[h].reads[x].l;

  -- serialization point
  for y: socket do
    if y != x & holds_region(y, h) & !homes[h].reads[x].snoops[y] & !sock[x].rd.marked then
      error "snoop set misses a holder of the region";
    end;
  end;

  homes[h].lines[l].st := HSnoop;
  homes[h].lines[l].requester := x;
  homes[h].lines[l].op := homes[h].reads[x].op;
  homes[h].lines[l].holder := false;
  homes[h].lines[l].dirty := false;
  homes[h].lines[l].acked := false;
  homes[h].lines[l].mw := MwNone;
  homes[h].lines[l].need_read := false;
  if !MEMORY_PORT then
    homes[h].lines[l].have := true;
    homes[h].lines[l].data := homes[h].mem[l];
  else
    homes[h].lines[l].have := false;

    -- the memory read: kept from arrival, sent now, or sent once the tag frees
    switch homes[h].rtag[x].st
    case TFree:
      mem_read(h, x, l, TRead);
    case TEarly:
      homes[h].rtag[x].st := TRead;
    case TDone:
      homes[h].lines[l].have := true;
      homes[h].lines[l].data := homes[h].rtag[x].data;
      undefine homes[h].rtag[x];
      homes[h].rtag[x].st := TFree;
    case TDiscard:
      if REREAD_AFTER_ANSWER then
        homes[h].lines[l].need_read := true;
      else
        homes[h].rtag[x].second := true;
        homes[h].rtag[x].old2 := homes[h].mem[l];
      end;
    else
      homes[h].lines[l].need_read := true;
    end;
  end;
  for y: socket do
    homes[h].lines[l].pending[y] := homes[h].reads[x].snoops[y] & y != x;
    homes[h].lines[l].presence[y] := false;
    if homes[h].lines[l].pending[y] then
      undefine m;
      m.op := (homes[h].reads[x].op = RdOwn) ? SnpInv : SnpShared;
      m.r := h;
      m.l := l;
      m.requester := x;
      send(home_of(h), y, m);
    end;
  end;
  undefine homes[h].reads[x];
  homes[h].reads[x].valid := false;
  try_complete(h, l);
end;

-- link receive

-- early: a read that finds the memory port idle and its tag free is sent to memory at arrival
ruleset src: socket; dst: socket; c: class; early: boolean do
  rule "receive"
    chan[link(src, dst, c)].count > 0
    & (!early
       | (MEMORY_PORT & c = REQ
          & (chan[link(src, dst, c)].slots[0].op = RdShared | chan[link(src, dst, c)].slots[0].op = RdOwn)
          & homes[chan[link(src, dst, c)].slots[0].r].rtag[src].st = TFree))
  ==>
  var m: message; r: region; l: line; hl: home_line; held: boolean;
  begin
    m := chan[link(src, dst, c)].slots[0];
    r := m.r;
    l := m.l;
    pop(src, dst, c);

    switch m.op
    case RdShared, RdOwn:
      if home_of(r) != dst | homes[r].reads[src].valid then
        error "unexpected read request";
      end;
      held := line_held(r, l);
      homes[r].reads[src].valid := true;
      homes[r].reads[src].op := m.op;
      homes[r].reads[src].l := l;
      homes[r].reads[src].snoops := m.snoops;
      if early then
        if !held then
          serialize(r, src);
        elsif DISCARD_EARLY_READ then
          mem_read(r, src, l, TDiscard);
        else
          mem_read(r, src, l, TEarly);
        end;
      end;

    case WbReq:
      if home_of(r) != dst | homes[r].wbs[src] then
        error "unexpected WbReq";
      end;
      homes[r].wbs[src] := true;
      homes[r].wb_line[src] := l;

    case SnpShared, SnpInv:
      snoop_lookup(dst, src, m.op, r, l, m.requester);

    case SnpRsp:
      if homes[r].lines[l].st != HSnoop | !homes[r].lines[l].pending[src] then
        error "unexpected snoop response";
      end;
      homes[r].lines[l].pending[src] := false;
      homes[r].lines[l].presence[src] := m.present;
      if m.found != I then
        homes[r].lines[l].holder := true;
      end;
      if m.dirty then
        if homes[r].lines[l].dirty then
          error "two dirty snoop responses";
        end;
        homes[r].lines[l].dirty := true;
        homes[r].lines[l].data := m.data;
        if HOME_WRITES_DIRTY | homes[r].lines[l].op = RdShared then
          if MEMORY_PORT then
            homes[r].lines[l].mw := MwDue;
            homes[r].lines[l].wdata := m.data;
          else
            homes[r].mem[l] := m.data;
          end;
        end;
      end;
      try_complete(r, l);

    case Comp:
      if sock[dst].rd.st != RWait | sock[dst].rd.r != r | sock[dst].rd.l != l then
        error "unexpected completion";
      end;
      completion(dst, m);

    case CompAck:
      if homes[r].lines[l].st != HAck | homes[r].lines[l].requester != src | homes[r].lines[l].acked then
        error "unexpected CompAck";
      end;
      homes[r].lines[l].acked := true;
      line_free(r, l);

    case WbGo:
      if sock[dst].wb.st != WWait | sock[dst].wb.r != r | sock[dst].wb.l != l then
        error "unexpected WbGo";
      end;
      undefine m;
      m.op := WbData;
      m.r := r;
      m.l := l;
      m.cancelled := sock[dst].wb.given;
      if !m.cancelled then
        m.data := sock[dst].wb.data;
      end;
      send(dst, src, m);
      free_wb(dst);

    case WbData:
      if homes[r].lines[l].st != HWb | homes[r].lines[l].requester != src then
        error "unexpected WbData";
      end;
      if MEMORY_PORT & !m.cancelled then
        homes[r].wtag[src].st := TWrite;
        homes[r].wtag[src].l := l;
        homes[r].wtag[src].data := m.data;
        if !RELEASE_AFTER_WRITE_ACK then
          undefine homes[r].lines[l];
          homes[r].lines[l].st := HFree;
        end;
      else
        if !m.cancelled then
          homes[r].mem[l] := m.data;
        end;
        homes[r].lines[l].st := HAck;
        homes[r].lines[l].acked := true;
        homes[r].lines[l].mw := MwNone;
        line_free(r, l);
      end;

    else
      error "unknown message";
    end;
  end;
end;

-- home agent

ruleset h: region; x: socket do
  rule "home read"
    homes[h].reads[x].valid
    & homes[h].lines[homes[h].reads[x].l].st = HFree
  ==>
  begin
    serialize(h, x);
  end;

  -- one home writeback tracker per source, held until its memory write is acknowledged
  rule "home writeback"
    homes[h].wbs[x]
    & homes[h].lines[homes[h].wb_line[x]].st = HFree
    & homes[h].wtag[x].st = TFree
  ==>
  var l: line; m: message;
  begin
    l := homes[h].wb_line[x];
    homes[h].lines[l].st := HWb;
    homes[h].lines[l].requester := x;
    undefine m;
    m.op := WbGo;
    m.r := h;
    m.l := l;
    send(home_of(h), x, m);
    homes[h].wbs[x] := false;
    undefine homes[h].wb_line[x];
  end;
end;

-- memory port: requests are answered in any order, and a read returns a value that its
-- line had between the request and the answer (old at the request, or the current one)

ruleset h: region; x: socket do
  rule "home memory read"
    MEMORY_PORT
    & exists l: line do
        homes[h].lines[l].st = HSnoop & homes[h].lines[l].requester = x & homes[h].lines[l].need_read
      end
    & homes[h].rtag[x].st = TFree
  ==>
  begin
    for l: line do
      if homes[h].lines[l].st = HSnoop & homes[h].lines[l].requester = x & homes[h].lines[l].need_read then
        homes[h].lines[l].need_read := false;
        mem_read(h, x, l, TRead);
      end;
    end;
  end;

  rule "home memory write"
    MEMORY_PORT
    & exists l: line do
        (homes[h].lines[l].st = HSnoop | homes[h].lines[l].st = HAck)
        & homes[h].lines[l].requester = x & homes[h].lines[l].mw = MwDue
      end
    & homes[h].rtag[x].st = TFree
  ==>
  begin
    for l: line do
      if (homes[h].lines[l].st = HSnoop | homes[h].lines[l].st = HAck)
         & homes[h].lines[l].requester = x & homes[h].lines[l].mw = MwDue then
        homes[h].lines[l].mw := MwSent;
        homes[h].rtag[x].st := TWrite;
        homes[h].rtag[x].l := l;
        homes[h].rtag[x].data := homes[h].lines[l].wdata;
        undefine homes[h].lines[l].wdata;
      end;
    end;
  end;

  rule "memory write of a read tracker"
    homes[h].rtag[x].st = TWrite
  ==>
  var l: line;
  begin
    l := homes[h].rtag[x].l;
    homes[h].mem[l] := homes[h].rtag[x].data;
    undefine homes[h].rtag[x];
    homes[h].rtag[x].st := TFree;
    if (homes[h].lines[l].st = HSnoop | homes[h].lines[l].st = HAck)
       & homes[h].lines[l].requester = x & homes[h].lines[l].mw = MwSent then
      homes[h].lines[l].mw := MwNone;
      line_free(h, l);
    elsif RELEASE_AFTER_WRITE_ACK then
      error "unexpected write acknowledge";
    end;
  end;

  rule "memory write of a writeback tracker"
    homes[h].wtag[x].st = TWrite
  ==>
  var l: line;
  begin
    l := homes[h].wtag[x].l;
    homes[h].mem[l] := homes[h].wtag[x].data;
    undefine homes[h].wtag[x];
    homes[h].wtag[x].st := TFree;
    if RELEASE_AFTER_WRITE_ACK then
      if homes[h].lines[l].st != HWb | homes[h].lines[l].requester != x then
        error "unexpected write acknowledge";
      end;
      undefine homes[h].lines[l];
      homes[h].lines[l].st := HFree;
    end;
  end;
end;

ruleset h: region; x: socket; old: boolean do
  rule "memory read answer"
    homes[h].rtag[x].st = TRead | homes[h].rtag[x].st = TDiscard | homes[h].rtag[x].st = TEarly
  ==>
  var l: line; v: value;
  begin
    l := homes[h].rtag[x].l;
    v := old ? homes[h].rtag[x].old : homes[h].mem[l];
    switch homes[h].rtag[x].st
    case TEarly:
      homes[h].rtag[x].st := TDone;
      homes[h].rtag[x].data := v;
      undefine homes[h].rtag[x].old;
    case TDiscard:
      if homes[h].rtag[x].second then
        -- two reads on one tag: the first answer is taken for the kept read
        homes[h].rtag[x].second := false;
        homes[h].rtag[x].old := homes[h].rtag[x].old2;
        undefine homes[h].rtag[x].old2;
        if homes[h].lines[l].st = HSnoop & homes[h].lines[l].requester = x
           & !homes[h].lines[l].have & !homes[h].lines[l].dirty then
          homes[h].lines[l].have := true;
          homes[h].lines[l].data := v;
          try_complete(h, l);
        end;
      else
        undefine homes[h].rtag[x];
        homes[h].rtag[x].st := TFree;
      end;
    else
      undefine homes[h].rtag[x];
      homes[h].rtag[x].st := TFree;
      if homes[h].lines[l].st != HSnoop | homes[h].lines[l].requester != x | homes[h].lines[l].have then
        error "unexpected memory read answer";
      end;
      if !homes[h].lines[l].dirty then
        homes[h].lines[l].have := true;
        homes[h].lines[l].data := v;
        try_complete(h, l);
      end;
    end;
  end;
end;

-- epoch switch

ruleset s: socket do
  -- the previous epoch has drained when the read tracker has not looked up
  rule "filter enable toggle"
    CONFIG = 5 & s = TOGGLER
    & (sock[s].rd.st = RFree | sock[s].rd.st = RLook | sock[s].rd.st = RPark)
  ==>
  begin
    sock[s].filter_on := !sock[s].filter_on;
  end;
end;

-- leave, departure and join of one socket

rule "leave apply"
  CONFIG = 4 & sock[LEAVER].leave = Member
  & forall s: socket do sock[s].members[LEAVER] end
==>
begin
  sock[LEAVER].leave := Leaving;
end;

rule "leave flush"
  sock[LEAVER].leave = Leaving
  & (sock[LEAVER].rd.st = RFree | !FLUSH_AFTER_READS)
  & (sock[LEAVER].rd.st != RWait & sock[LEAVER].rd.st != RMerge)
  & !(sock[LEAVER].ent.st != RInv & entry_any(LEAVER) & sock[LEAVER].slot.busy)
==>
begin
  evict_entry(LEAVER);
  sock[LEAVER].leave := Flushed;
end;

-- a SnpInv clears presence at lookup, so departure also waits for the llc snoop port to empty
rule "departed"
  sock[LEAVER].leave = Flushed
  & sock[LEAVER].llc_q_count = 0
  & sock[LEAVER].llc_r_count = 0
  & sock[LEAVER].rd.st = RFree
  & sock[LEAVER].wb.st = WFree
  & !sock[LEAVER].slot.busy
==>
begin
  sock[LEAVER].leave := Departed;
end;

ruleset s: socket do
  rule "member remove"
    s != LEAVER
    & sock[LEAVER].leave = Departed
    & sock[s].members[LEAVER]
  ==>
  begin
    sock[s].members[LEAVER] := false;

    -- departure sweep of the one entry
    if sock[s].ent.st != RInv then
      sock[s].ent.sharers[LEAVER] := false;
      if sock[s].ent.st = RShr & !any_of(sock[s].ent.sharers) then
        sock[s].ent.st := RPrv;
      end;
    end;
  end;

  rule "member add"
    s != LEAVER
    & sock[LEAVER].leave = Departed
    & !sock[s].members[LEAVER]
  ==>
  begin
    sock[s].members[LEAVER] := true;
  end;
end;

rule "join"
  sock[LEAVER].leave = Departed
  & forall s: socket do sock[s].members[LEAVER] end
  & forall s: socket do sock[LEAVER].credit[s] end
==>
begin
  sock[LEAVER].leave := Member;
end;

-- lone reset of the departed socket and link re-initialization
rule "lone reset"
  sock[LEAVER].leave = Departed
  & forall s: socket do s = LEAVER | !sock[s].members[LEAVER] end
  & forall s: socket do
      forall c: class do
        chan[link(s, LEAVER, c)].count = 0 & chan[link(LEAVER, s, c)].count = 0
      end
    end
==>
begin
  sock[LEAVER].filter_on := true;
  for s: socket do
    if s != LEAVER then
      sock[LEAVER].credit[s] := false;
      sock[s].init_rx[LEAVER] := true;
    end;
  end;
end;

ruleset s: socket; d: socket do
  rule "init flit"
    sock[d].init_rx[s]
  ==>
  begin
    sock[d].init_rx[s] := false;
    sock[d].credit[s] := true;
    if d != LEAVER & PEER_ANSWERS_INIT then
      sock[s].init_rx[d] := true;
    end;
  end;
end;

-- properties

invariant "single writer or multiple readers"
  forall r: region do
    forall l: line do
      forall s: socket do
        (sock[s].llc[r][l].st = E | sock[s].llc[r][l].st = M)
        -> forall y: socket do y = s | sock[y].llc[r][l].st = I end
      end
    end
  end;

invariant "every copy holds the last write"
  forall r: region do
    forall l: line do
      forall s: socket do
        sock[s].llc[r][l].st != I -> sock[s].llc[r][l].data = last[r][l]
      end
    end
  end;

invariant "inclusion"
  forall s: socket do
    forall r: region do
      forall l: line do
        sock[s].llc[r][l].st != I
        -> ((entry_hit(s, r) & sock[s].ent.presence[l])
            | (slot_hit(s, r) & sock[s].slot.presence[l])
            | (sock[s].snp[r][l].busy & sock[s].snp[r][l].inv))
      end
    end
  end;

invariant "every presence bit is backed"
  forall s: socket do
    forall l: line do
      (sock[s].ent.st != RInv & sock[s].ent.presence[l])
      -> (sock[s].llc[sock[s].ent.tag][l].st != I
          | rd_unfilled_line(s, sock[s].ent.tag, l))
    end
  end;

invariant "departed socket holds nothing"
  sock[LEAVER].leave = Departed
  -> forall r: region do forall l: line do sock[LEAVER].llc[r][l].st = I end end;

liveness "leaver can join again"
  !PROGRESS | CONFIG != 4 | sock[LEAVER].leave = Member;

liveness "drain"
  !PROGRESS | forall s: socket do
    sock[s].rd.st = RFree & sock[s].wb.st = WFree & !sock[s].slot.busy
  end;
