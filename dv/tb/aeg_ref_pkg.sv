package aeg_ref_pkg;

  typedef logic [41:0] line_t;
  typedef logic [35:0] region_t;
  typedef logic [511:0] data_t;

  localparam int MAX_SOCKS = 4;

  localparam bit [1:0] ST_I = 2'd0;
  localparam bit [1:0] ST_S = 2'd1;
  localparam bit [1:0] ST_E = 2'd2;
  localparam bit [1:0] ST_M = 2'd3;

  // llc model commands
  typedef enum int {
    CMD_RD_SHARED,
    CMD_RD_OWN,
    CMD_STORE,
    CMD_EVICT
  } cmd_kind_t;

  typedef struct {
    cmd_kind_t kind;
    line_t addr;
  } cmd_t;

  typedef struct {
    bit violation;
    string text;
    longint cycle;
  } ser_rec_t;

  // events kept for the directed tests
  typedef enum int {
    EV_LLC_REQ,
    EV_SER,
    EV_REQ,
    EV_ACK,
    EV_WB_DATA,
    EV_SNP_DATA,
    EV_FILL
  } ev_kind_t;

  typedef struct {
    ev_kind_t kind;
    int sock;
    int home;
    line_t addr;
    bit flag;
    bit [3:0] sset;
    longint cycle;
  } ev_t;

  // system setup
  int num_socks = 2;
  int unsigned seed = 1;
  int home_shift = 12;
  int home_map[4] = '{0, 1, 0, 1};
  longint cycle = 0;

  // llc model settings
  int llc_capacity = 32;
  int llc_victims = 4;
  int rsp_ready_pct = 70;
  int snp_ready_pct = 70;
  int wb_present_pct = 50;
  int snp_delay_max = 12;
  int req_pct = 60;
  int store_pct = 30;
  int evict_pct = 15;
  int rd_own_pct = 40;
  int own_pool_pct = 60;
  int conflict_pct = 12;
  int snp_keep_pct = 50;
  int upgrade_pct = 0;
  int binv_delay_min = 0;
  int binv_delay_max = 0;
  longint binv_not_before = 0;

  // memory model and link settings
  int mem_ready_pct = 75;
  int mem_lat_min = 10;
  int mem_lat_max = 60;
  int lnk_lat_min = 5;
  int lnk_lat_max = 40;
  int lnk_stall_pct = 3;
  int lnk_stall_max = 12;
  // per receiving socket, -1 takes the two above
  int lnk_stall_pct_to[MAX_SOCKS] = '{default: -1};
  int lnk_stall_max_to[MAX_SOCKS] = '{default: -1};
  longint snoops_to[MAX_SOCKS] = '{default: 0};

  // stimulus
  cmd_t cmd_q[MAX_SOCKS][$];
  line_t pool_own[MAX_SOCKS][$];
  line_t pool_all[$];
  line_t pool_conflict[$];
  line_t pool_hot[$];
  int hot_pct = 0;
  int binv_chase_pct = 0;
  bit random_on[MAX_SOCKS] = '{default: 0};
  int random_left[MAX_SOCKS] = '{default: 0};

  // golden memory and memory contents
  data_t golden[line_t];
  data_t memory[line_t];
  longint unsigned store_count = 0;

  // line states as the llc models hold them, victim buffers included
  bit [1:0] held[MAX_SOCKS][line_t];
  data_t held_data[MAX_SOCKS][line_t];
  int region_held[MAX_SOCKS][region_t];

  // completions granted and not yet filled or dropped
  bit onway[MAX_SOCKS][line_t];
  int region_onway[MAX_SOCKS][region_t];

  // latest serialization of every read, per requester socket and line
  ser_rec_t ser_rec[MAX_SOCKS][line_t];

  // last serialization seen, for directed tests
  int last_ser_home = -1;
  line_t last_ser_addr;
  int last_ser_rsoc = -1;
  bit [3:0] last_ser_sset;
  bit last_ser_opc;

  // open writebacks: reads by other sockets that snoop the writer and are not yet filled
  int wb_open[MAX_SOCKS][line_t];

  // snoop set and dirty holder at the latest serialization of every read
  bit [3:0] ser_sset[MAX_SOCKS][line_t];
  bit ser_dirty[MAX_SOCKS][line_t];

  // first snoop copy of the latest serialization of a line seen leaving its home on a link, and
  // the copies seen so far
  longint copy_first[MAX_SOCKS][line_t];
  int copy_count[MAX_SOCKS][line_t];

  // reads whose snoops left their home on two or more links, the largest spread of the copies in
  // cycles, and the copies that left more than 16 cycles after the first
  longint split_reads = 0;
  longint split_spread_max = 0;
  longint split_late = 0;

  // cycles from a fill to its CompAck leaving on a link, per requester socket
  longint fill_cycle[MAX_SOCKS][line_t];
  longint ack_after_fill_max[MAX_SOCKS] = '{default: 0};
  longint acks_after_fill[MAX_SOCKS] = '{default: 0};

  ev_t ev_log[$];
  bit ev_on = 0;

  bit trace = 0;

  // checker self-test: 1 corrupts the golden value, 2 hides snoop-set bits, 3 lets the llc
  // model answer a snoop ahead of the BackInv of its line
  int inject = 0;

  // counters
  int errors = 0;
  longint requests = 0;
  longint reads_issued = 0;
  longint fills_checked = 0;
  longint snoop_data_checked = 0;
  // the link models check SnpData only where the llc models report every store
  bit snoop_data_check = 0;
  int line_fills[MAX_SOCKS][line_t];
  longint ser_checked = 0;
  longint ser_violations_dropped = 0;
  longint replays = 0;
  longint dropped = 0;
  longint backinv = 0;
  longint snoops_llc = 0;
  longint snoop_msgs = 0;
  longint stores = 0;
  longint wb_dirty = 0;
  longint evict_clean = 0;
  longint victims_given = 0;
  longint mem_reads = 0;
  longint mem_writes = 0;
  longint swmr_checked = 0;
  longint incl_checked = 0;
  longint mem_checked = 0;
  longint granted_s = 0;
  longint granted_e = 0;
  longint cov_unsnooped = 0;
  longint cov_wb_cancelled = 0;
  longint cov_snoop_held = 0;
  longint cov_race_replay = 0;
  longint cov_race_ordered = 0;
  longint cov_snoop_behind_binv = 0;
  longint cov_snoop_after_dirty_binv = 0;
  longint cov_sweep_points = 0;
  longint cov_given_twice = 0;
  longint cov_dirty_replay = 0;
  longint cov_binv_dirty_over4 = 0;
  longint cov_same_set_pair = 0;
  longint cov_slot_wake = 0;
  longint cov_rsp_reordered = 0;
  longint upgrades = 0;
  longint cov_upgrade_snooped = 0;

  // port-visible counts of the random race knobs
  int active_ways = 8;
  longint cnt_set_back_to_back = 0;
  longint cnt_read_full_set = 0;
  longint cnt_read_binv_region = 0;
  longint cnt_wb_refused = 0;
  longint cnt_snoop_waits = 0;

  // own generator, so every run of one seed is the same
  longint unsigned rng_state = 64'h2545f4914f6cdd1d;

  function automatic void rng_seed(int unsigned value);
    rng_state = 64'h2545f4914f6cdd1d ^ (64'(value) * 64'h9e3779b97f4a7c15);
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int rnd_range(int low, int high);
    if (high <= low) return low;
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic data_t rnd_data();
    data_t value;
    for (int w = 0; w < 16; w++) value[32*w+:32] = rnd();
    return value;
  endfunction

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle=%0d %s", cycle, text);
  endfunction

  function automatic void log_event(ev_kind_t kind, int sock, int home, line_t addr, bit flag,
                                    bit [3:0] sset);
    ev_t entry;
    if (!ev_on) return;
    entry.kind = kind;
    entry.sock = sock;
    entry.home = home;
    entry.addr = addr;
    entry.flag = flag;
    entry.sset = sset;
    entry.cycle = cycle;
    ev_log.push_back(entry);
  endfunction

  // events of one kind, socket and line (-1 for any socket), from a given cycle on
  function automatic int count_events(ev_kind_t kind, int sock, line_t addr, int flag = -1,
                                      longint from = 0);
    int count;
    count = 0;
    foreach (ev_log[i]) begin
      if (ev_log[i].kind != kind || ev_log[i].addr != addr || ev_log[i].cycle < from) continue;
      if (sock >= 0 && ev_log[i].sock != sock) continue;
      if (flag >= 0 && ev_log[i].flag != flag) continue;
      count++;
    end
    return count;
  endfunction

  // the first such event, or a copy with cycle -1
  function automatic ev_t find_event(ev_kind_t kind, int sock, line_t addr, int flag = -1,
                                     longint from = 0);
    ev_t none;
    foreach (ev_log[i]) begin
      if (ev_log[i].kind != kind || ev_log[i].addr != addr || ev_log[i].cycle < from) continue;
      if (sock >= 0 && ev_log[i].sock != sock) continue;
      if (flag >= 0 && ev_log[i].flag != flag) continue;
      return ev_log[i];
    end
    none.kind = kind;
    none.cycle = -1;
    return none;
  endfunction

  function automatic region_t region_of(line_t addr);
    return addr[41:6];
  endfunction

  function automatic int home_of(line_t addr);
    logic [47:0] pa;
    pa = {addr, 6'd0};
    return home_map[2'((pa >> home_shift) & 48'd3)];
  endfunction

  function automatic bit [31:0] mix32(bit [31:0] x);
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  // memory content before any store, a function of address and seed
  function automatic data_t init_value(line_t addr);
    data_t value;
    for (int w = 0; w < 16; w++) begin
      value[32*w+:32] = mix32(addr[31:0] ^ {addr[41:32], 22'd0} ^ (seed * 32'h9e3779b9) ^ (w << 27));
    end
    return value;
  endfunction

  // fresh value for a store, unique by its count
  function automatic data_t store_value(int sock, line_t addr);
    data_t value;
    store_count++;
    value[63:0] = store_count;
    value[127:64] = {22'd0, addr};
    value[159:128] = 32'(sock);
    for (int w = 5; w < 16; w++) value[32*w+:32] = mix32(32'(store_count) ^ (w << 24) ^ seed);
    return value;
  endfunction

  function automatic data_t gold(line_t addr);
    if (golden.exists(addr)) return golden[addr];
    return init_value(addr);
  endfunction

  function automatic data_t mem_read(line_t addr);
    if (memory.exists(addr)) return memory[addr];
    return init_value(addr);
  endfunction

  function automatic bit [1:0] state_of(int sock, line_t addr);
    if (held[sock].exists(addr)) return held[sock][addr];
    return ST_I;
  endfunction

  function automatic string st_name(bit [1:0] st);
    case (st)
      ST_I: return "I";
      ST_S: return "S";
      ST_E: return "E";
      default: return "M";
    endcase
  endfunction

  // single writer or multiple readers
  function automatic void swmr(line_t addr, string event_name);
    int owners;
    int holders;
    string text;
    owners = 0;
    holders = 0;
    text = "";
    for (int s = 0; s < num_socks; s++) begin
      bit [1:0] st;
      st = state_of(s, addr);
      if (st != ST_I) holders++;
      if (st == ST_E || st == ST_M) owners++;
      text = {text, $sformatf(" s%0d:%s", s, st_name(st))};
    end
    swmr_checked++;
    if (owners > 1 || (owners == 1 && holders > 1))
      error($sformatf("swmr broken at %s line=%h:%s", event_name, addr, text));
  endfunction

  // filter precision at the ports
  // an llc snoop answered I, and a snoop response with the region-present bit, are allowed only
  // where one of these spans of the snooped socket meets the time from the serialization of the
  // snoop's read to the port event
  typedef enum int {
    SPAN_HELD,
    SPAN_FILL,
    SPAN_READ,
    SPAN_WB,
    SPAN_CLEAR,
    SPAN_BINV,
    SPAN_SHARED
  } span_kind_t;

  typedef struct {
    span_kind_t kind;
    longint from;
    longint upto;
    bit behind;
  } span_t;

  typedef struct {
    line_t addr;
    bit [1:0] opc;
    longint sent;
    longint ser;
    bit [1:0] found;
  } llc_snoop_t;

  typedef struct {
    longint cycle;
    int sock;
    line_t addr;
    string text;
  } note_t;

  localparam longint SPAN_OPEN = 64'h7fff_ffff_ffff_ffff;
  localparam int LINE_KINDS = (1 << SPAN_HELD) | (1 << SPAN_FILL) | (1 << SPAN_CLEAR) | (1 << SPAN_BINV) |
      (1 << SPAN_SHARED);
  localparam int REGION_KINDS = LINE_KINDS | (1 << SPAN_READ) | (1 << SPAN_WB);

  // a read tracker retires after its CompAck once its probe merges have their results, and an
  // eviction's filter op waits for an older read tracker of its line to retire
  localparam longint MERGE_SLACK = 64;
  localparam longint EVICT_SLACK = 64;
  localparam longint BINV_SLACK = 8;
  localparam longint WB_SLACK = 8;
  localparam int PREC_SHOWN = 4;

  span_t spans[MAX_SOCKS][line_t][$];
  bit region_lines[MAX_SOCKS][region_t][line_t];
  llc_snoop_t llc_snoop_rec[MAX_SOCKS][int];
  longint ser_at[line_t];
  bit [3:0] ser_set_at[line_t];

  // the last way a socket gave a line up whose presence bit must then be clear, and the cycle
  // from which a later clear of the bit is certain
  string suspect[MAX_SOCKS][line_t];
  longint suspect_at[MAX_SOCKS][line_t];
  longint suspect_until[MAX_SOCKS][line_t];

  note_t notes[region_t][$];

  bit prec_strict = 0;
  longint prec_llc_snoops = 0;
  longint prec_llc_i = 0;
  longint prec_llc_flagged = 0;
  longint prec_rsp = 0;
  longint prec_rsp_present = 0;
  longint prec_rsp_flagged = 0;
  int prec_causes[string];
  longint prec_llc_reason[7] = '{default: 0};
  longint prec_clear_gap = 0;
  longint prec_rsp_reason[7] = '{default: 0};

  function automatic void note(int sock, line_t addr, string text);
    region_t region;
    region = region_of(addr);
    notes[region].push_back('{cycle, sock, addr, text});
    while (notes[region].size() > 600 || notes[region][0].cycle < cycle - 20_000) void'(notes[region].pop_front());
  endfunction

  function automatic void span_open(int sock, line_t addr, span_kind_t kind, longint upto = SPAN_OPEN,
                                    bit behind = 0);
    span_t list[$];
    span_t span;
    if (spans[sock].exists(addr)) list = spans[sock][addr];
    span.kind = kind;
    span.from = cycle;
    span.upto = upto;
    span.behind = behind;
    spans[sock][addr] = list.find(s) with (s.upto >= cycle - 50_000);
    spans[sock][addr].push_back(span);
    region_lines[sock][region_of(addr)][addr] = 1;
  endfunction

  function automatic void span_close(int sock, line_t addr, span_kind_t kind, longint upto);
    span_t list[$];
    if (!spans[sock].exists(addr)) return;
    list = spans[sock][addr];
    foreach (list[i]) if (list[i].kind == kind && list[i].upto == SPAN_OPEN) list[i].upto = upto;
    spans[sock][addr] = list;
  endfunction

  // the latest end of a span of one kind, SPAN_OPEN while one is open, or -1
  function automatic longint span_end(int sock, line_t addr, span_kind_t kind);
    span_t list[$];
    longint last;
    last = -1;
    if (!spans[sock].exists(addr)) return last;
    list = spans[sock][addr];
    foreach (list[i]) if (list[i].kind == kind && list[i].upto > last) last = list[i].upto;
    return last;
  endfunction

  // the first kind, in declaration order, of a span that meets the time, or -1
  function automatic int span_meets(int sock, line_t addr, int kinds, longint from, longint upto);
    span_t list[$];
    int first;
    first = -1;
    if (!spans[sock].exists(addr)) return first;
    list = spans[sock][addr];
    foreach (list[i])
      if (kinds[list[i].kind] && list[i].from <= upto && list[i].upto >= from)
        if (first < 0 || int'(list[i].kind) < first) first = int'(list[i].kind);
    return first;
  endfunction

  // the read of the line whose fill came before the snoop reached the llc, and whose tracker
  // was still allocated when the snoop's read was serialized
  function automatic bit read_after_fill(int sock, line_t addr, longint ser, longint sent);
    span_t list[$];
    if (!spans[sock].exists(addr)) return 0;
    list = spans[sock][addr];
    foreach (list[i]) begin
      if (list[i].kind != SPAN_READ || list[i].from > sent || list[i].upto < ser) continue;
      foreach (list[j])
        if (list[j].kind == SPAN_FILL && list[j].from == list[i].from && list[j].upto <= sent) return 1;
    end
    return 0;
  endfunction

  function automatic void set_suspect(int sock, line_t addr, string how);
    suspect[sock][addr] = how;
    suspect_at[sock][addr] = cycle;
    suspect_until[sock][addr] = SPAN_OPEN;
  endfunction

  // a snoop response reports the entry as its lookup found it, so a suspect stays a cause for
  // snoops whose reads were serialized before the clear
  function automatic void clear_suspect(int sock, line_t addr);
    if (suspect_until[sock].exists(addr) && suspect_until[sock][addr] == SPAN_OPEN) suspect_until[sock][addr] = cycle;
  endfunction

  function automatic void show_notes(region_t region, line_t addr, bit whole_region, longint from,
                                     longint upto);
    note_t list[$];
    if (!notes.exists(region)) return;
    list = notes[region];
    foreach (list[i]) begin
      if (list[i].cycle < from || list[i].cycle > upto) continue;
      if (!whole_region && list[i].addr != addr) continue;
      $display("PRECISION   %0d s%0d line=%h %s", list[i].cycle, list[i].sock, list[i].addr, list[i].text);
    end
  endfunction

  function automatic void prec_flag(int sock, line_t addr, bit whole_region, longint from, string what);
    string cause;
    string text;
    region_t region;
    bit seen[string];
    line_t gone[$];
    region = region_of(addr);
    if (whole_region) begin
      if (region_lines[sock].exists(region))
        foreach (region_lines[sock][region][a])
          if (suspect[sock].exists(a) && suspect_until[sock][a] >= from) gone.push_back(a);
    end else if (suspect[sock].exists(addr) && suspect_until[sock][addr] >= from) begin
      gone.push_back(addr);
    end
    cause = "";
    foreach (gone[i]) seen[suspect[sock][gone[i]]] = 1;
    foreach (seen[how]) cause = (cause == "") ? how : {cause, "+", how};
    if (cause == "") cause = "unexplained";
    cause = {whole_region ? "region_present:" : "llc_snoop_i:", cause};
    if (prec_causes.exists(cause)) prec_causes[cause]++;
    else prec_causes[cause] = 1;
    text = $sformatf("s%0d %s line=%h region=%h read serialized at %0d, cause %s", sock, what, addr, region,
                     from, cause);
    if (prec_strict) error({"precision: ", text});
    if (prec_causes[cause] > PREC_SHOWN) return;
    $display("PRECISION cycle=%0d %s", cycle, text);
    foreach (gone[i]) begin
      $display("PRECISION  line=%h given up by %s at %0d", gone[i], suspect[sock][gone[i]],
               suspect_at[sock][gone[i]]);
      show_notes(region, gone[i], 0, suspect_at[sock][gone[i]] - 300, suspect_at[sock][gone[i]] + 100);
    end
    $display("PRECISION  %s events in the last 500 cycles", whole_region ? "region" : "line");
    show_notes(region, addr, whole_region, cycle - 500, cycle);
  endfunction

  // a snoop response leaving the snooped socket, or the home's own answer seen in its CompData
  function automatic void prec_response(int sock, line_t addr, bit present, string what);
    longint from;
    region_t region;
    prec_rsp++;
    note(sock, addr, $sformatf("%s region present %0d", what, present));
    if (!present) return;
    prec_rsp_present++;
    from = ser_at.exists(addr) ? ser_at[addr] : cycle;
    region = region_of(addr);
    if (region_lines[sock].exists(region)) begin
      int best;
      best = -1;
      foreach (region_lines[sock][region][a]) begin
        int kind;
        kind = span_meets(sock, a, REGION_KINDS, from, cycle);
        if (kind >= 0 && (best < 0 || kind < best)) best = kind;
      end
      if (best >= 0) begin
        prec_rsp_reason[best]++;
        return;
      end
    end
    prec_rsp_flagged++;
    prec_flag(sock, addr, 1, from, {what, " with region present"});
  endfunction

  // llc_req accepted
  function automatic void prec_read(int sock, line_t addr, bit own);
    span_open(sock, addr, SPAN_FILL);
    span_open(sock, addr, SPAN_READ);
    span_close(sock, addr, SPAN_SHARED, cycle);
    clear_suspect(sock, addr);
    note(sock, addr, own ? "llc_req RdOwn" : "llc_req RdShared");
  endfunction

  // llc_wb accepted
  function automatic void prec_evict(int sock, line_t addr, bit dirty);
    longint retired;
    retired = span_end(sock, addr, SPAN_READ);
    if (dirty) begin
      span_open(sock, addr, SPAN_WB);
      span_open(sock, addr, SPAN_CLEAR);
    end else if (retired == SPAN_OPEN) begin
      span_open(sock, addr, SPAN_CLEAR, SPAN_OPEN, 1);
    end else begin
      span_open(sock, addr, SPAN_CLEAR, ((retired > cycle) ? retired : cycle) + EVICT_SLACK);
    end
    set_suspect(sock, addr, dirty ? "wb_dirty" : "evict_clean");
    note(sock, addr, dirty ? "llc_wb WbDirty" : "llc_wb EvictClean");
  endfunction

  // the retiring CompAck of a read, after its fill
  function automatic void prec_retire(int sock, line_t addr);
    span_t list[$];
    span_close(sock, addr, SPAN_READ, cycle + MERGE_SLACK);
    if (!spans[sock].exists(addr)) return;
    list = spans[sock][addr];
    foreach (list[i])
      if (list[i].kind == SPAN_CLEAR && list[i].behind && list[i].upto == SPAN_OPEN)
        list[i].upto = cycle + MERGE_SLACK + EVICT_SLACK;
    spans[sock][addr] = list;
  endfunction

  // WbReq sent, after the writeback tracker has cleared the presence bit
  function automatic void prec_wb_req(int sock, line_t addr);
    span_close(sock, addr, SPAN_CLEAR, cycle + 2);
    note(sock, addr, "WbReq");
  endfunction

  // llc_snp accepted
  function automatic void prec_llc_snoop(int sock, bit [1:0] opc, line_t addr, logic [8:0] tag);
    llc_snoop_rec[sock][int'(tag)] = '{addr, opc, cycle, ser_at.exists(addr) ? ser_at[addr] : cycle, ST_I};
    if (opc == 2'd2) span_open(sock, addr, SPAN_BINV);
    else prec_llc_snoops++;
    note(sock, addr, $sformatf("llc_snp %s tag=%h", (opc == 2'd0) ? "SnpShared" : (opc == 2'd1) ? "SnpInv" : "BackInv",
                               tag));
  endfunction

  // the llc model answers a snoop, leaving the line in state next
  function automatic void prec_llc_answer(int sock, logic [8:0] tag, bit [1:0] found, bit [1:0] next);
    llc_snoop_t rec;
    if (!llc_snoop_rec[sock].exists(int'(tag))) return;
    rec = llc_snoop_rec[sock][int'(tag)];
    llc_snoop_rec[sock][int'(tag)].found = found;
    note(sock, rec.addr, $sformatf("llc_snp_rsp tag=%h found %s, left %s", tag, st_name(found), st_name(next)));
    if (rec.opc != 2'd2 && found == ST_I) begin
      int kind;
      prec_llc_i++;
      kind = span_meets(sock, rec.addr, LINE_KINDS, rec.ser, cycle);
      if (kind == SPAN_CLEAR) begin
        span_t list[$];
        list = spans[sock][rec.addr];
        foreach (list[i])
          if (list[i].kind == SPAN_CLEAR && list[i].from <= cycle && list[i].upto >= rec.ser &&
              rec.sent - list[i].from > prec_clear_gap)
            prec_clear_gap = rec.sent - list[i].from;
      end
      if (kind >= 0) prec_llc_reason[kind]++;
      else begin
        prec_llc_flagged++;
        prec_flag(sock, rec.addr, 0, rec.ser, $sformatf("llc %s answered I", (rec.opc == 2'd0) ? "SnpShared" : "SnpInv"));
      end
    end
    case (rec.opc)
      2'd0: if (found != ST_I && next == ST_I) span_open(sock, rec.addr, SPAN_SHARED);
      2'd1: begin
        span_close(sock, rec.addr, SPAN_SHARED, cycle);
        if (found != ST_I)
          set_suspect(sock, rec.addr, read_after_fill(sock, rec.addr, rec.ser, rec.sent) ? "snpinv_read_not_retired" : "snpinv");
        else clear_suspect(sock, rec.addr);
      end
      default: begin
        span_close(sock, rec.addr, SPAN_SHARED, cycle);
        set_suspect(sock, rec.addr, "backinv");
      end
    endcase
  endfunction

  // llc_snp_rsp accepted
  function automatic void prec_llc_accepted(int sock, logic [8:0] tag);
    llc_snoop_t rec;
    if (!llc_snoop_rec[sock].exists(int'(tag))) return;
    rec = llc_snoop_rec[sock][int'(tag)];
    llc_snoop_rec[sock].delete(int'(tag));
    if (rec.opc != 2'd2) return;
    span_close(sock, rec.addr, SPAN_BINV, cycle + BINV_SLACK);
    if (rec.found == ST_M) span_open(sock, rec.addr, SPAN_WB);
  endfunction

  function automatic void prec_summary();
    $display("PRECISION llc_snoops=%0d answered_i=%0d flagged=%0d responses=%0d region_present=%0d flagged=%0d",
             prec_llc_snoops, prec_llc_i, prec_llc_flagged, prec_rsp, prec_rsp_present, prec_rsp_flagged);
    $display("PRECISION allowed llc answers I by held=%0d fill=%0d clear=%0d binv=%0d shared=%0d",
             prec_llc_reason[SPAN_HELD], prec_llc_reason[SPAN_FILL], prec_llc_reason[SPAN_CLEAR],
             prec_llc_reason[SPAN_BINV], prec_llc_reason[SPAN_SHARED]);
    $display("PRECISION longest gap from an eviction to an llc snoop it allows %0d", prec_clear_gap);
    $display("PRECISION allowed region present by held=%0d fill=%0d read=%0d wb=%0d clear=%0d binv=%0d shared=%0d",
             prec_rsp_reason[SPAN_HELD], prec_rsp_reason[SPAN_FILL], prec_rsp_reason[SPAN_READ],
             prec_rsp_reason[SPAN_WB], prec_rsp_reason[SPAN_CLEAR], prec_rsp_reason[SPAN_BINV],
             prec_rsp_reason[SPAN_SHARED]);
    foreach (prec_causes[cause]) $display("PRECISION cause %s count=%0d", cause, prec_causes[cause]);
  endfunction

  function automatic void prec_reset();
    for (int s = 0; s < MAX_SOCKS; s++) begin
      spans[s].delete();
      region_lines[s].delete();
      llc_snoop_rec[s].delete();
      suspect[s].delete();
      suspect_at[s].delete();
      suspect_until[s].delete();
    end
    ser_at.delete();
    ser_set_at.delete();
  endfunction

  function automatic void install(int sock, line_t addr, bit [1:0] st, data_t data);
    if (!held[sock].exists(addr)) begin
      region_t region;
      region = region_of(addr);
      if (region_held[sock].exists(region)) region_held[sock][region]++;
      else region_held[sock][region] = 1;
      span_open(sock, addr, SPAN_HELD);
    end
    held[sock][addr] = st;
    held_data[sock][addr] = data;
  endfunction

  function automatic void remove(int sock, line_t addr);
    if (held[sock].exists(addr)) begin
      region_t region;
      region = region_of(addr);
      held[sock].delete(addr);
      held_data[sock].delete(addr);
      span_close(sock, addr, SPAN_HELD, cycle);
      region_held[sock][region]--;
      if (region_held[sock][region] == 0) region_held[sock].delete(region);
    end
  endfunction

  function automatic void clear_onway(int sock, line_t addr);
    if (onway[sock].exists(addr)) begin
      region_t region;
      region = region_of(addr);
      onway[sock].delete(addr);
      region_onway[sock][region]--;
      if (region_onway[sock][region] == 0) region_onway[sock].delete(region);
    end
  endfunction

  // fill accepted on llc_rsp
  function automatic void fill(int sock, line_t addr, bit [1:0] st, data_t data, bit rd_own);
    data_t expect_data;
    fills_checked++;
    line_fills[sock][addr]++;
    expect_data = gold(addr);
    if (data !== expect_data)
      error($sformatf("fill s%0d line=%h data mismatch, got %h.. expected %h..", sock, addr,
                      data[127:0], expect_data[127:0]));
    if (st != ST_S && st != ST_E)
      error($sformatf("fill s%0d line=%h granted state %0d is not S or E", sock, addr, st));
    if (rd_own && st != ST_E)
      error($sformatf("fill s%0d line=%h RdOwn granted %s", sock, addr, st_name(st)));
    if (st == ST_S) granted_s++;
    else granted_e++;
    if (ser_rec[sock].exists(addr)) begin
      if (ser_rec[sock][addr].violation)
        error($sformatf("snoop set at serialization cycle %0d missed a holder, fill delivered: %s",
                        ser_rec[sock][addr].cycle, ser_rec[sock][addr].text));
      ser_rec[sock].delete(addr);
    end else begin
      error($sformatf("fill s%0d line=%h with no serialization seen at any home", sock, addr));
    end
    clear_onway(sock, addr);
    span_close(sock, addr, SPAN_FILL, cycle);
    note(sock, addr, $sformatf("llc_rsp fill %s", st_name(st)));
    install(sock, addr, st, data);
    fill_cycle[sock][addr] = cycle;
    log_event(EV_FILL, sock, -1, addr, st == ST_S, 4'd0);
    swmr(addr, "fill");
  endfunction

  function automatic void store(int sock, line_t addr, data_t data);
    bit [1:0] st;
    st = state_of(sock, addr);
    if (st != ST_E && st != ST_M)
      error($sformatf("store s%0d line=%h in state %s", sock, addr, st_name(st)));
    stores++;
    golden[addr] = data;
    if (inject == 1 && stores % 40 == 0) golden[addr] = data ^ 512'd1;
    install(sock, addr, ST_M, data);
    swmr(addr, "store");
  endfunction

  // snoop or backinv answered by an llc model
  function automatic void snooped(int sock, line_t addr, bit [1:0] new_state);
    snoops_llc++;
    if (new_state == ST_I) remove(sock, addr);
    else held[sock][addr] = new_state;
    swmr(addr, "snoop");
  endfunction

  // eviction accepted on llc_wb
  function automatic void evicted(int sock, line_t addr, bit dirty);
    prec_evict(sock, addr, dirty);
    if (dirty) begin
      wb_dirty++;
      wb_open[sock][addr] = 0;
      for (int s = 0; s < num_socks; s++)
        if (s != sock && ser_rec[s].exists(addr) && ser_sset[s][addr][sock]) wb_open[sock][addr]++;
    end else begin
      evict_clean++;
    end
    remove(sock, addr);
  endfunction

  // a read became the owner of its line at its home
  function automatic void serialized(int home, line_t addr, bit rd_own, int rsoc, int rid,
                                     bit [3:0] sset);
    ser_rec_t rec;
    region_t region;
    ser_checked++;
    if (inject == 2 && ser_checked % 8 == 0) sset = 4'b0000;
    if (sset == 0) cov_unsnooped++;
    region = region_of(addr);
    rec.violation = 0;
    rec.text = "";
    rec.cycle = cycle;
    if (home_of(addr) != home)
      error($sformatf("line=%h serialized at socket %0d, home is %0d", addr, home, home_of(addr)));
    if (sset[rsoc]) error($sformatf("line=%h snoop set %b names the requester %0d", addr, sset, rsoc));
    for (int s = num_socks; s < MAX_SOCKS; s++)
      if (sset[s]) error($sformatf("line=%h snoop set %b names absent socket %0d", addr, sset, s));
    for (int s = 0; s < num_socks; s++) begin
      bit in_llc;
      bit granted;
      if (s == rsoc) continue;
      in_llc = region_held[s].exists(region);
      granted = region_onway[s].exists(region);
      if ((in_llc || granted) && !sset[s]) begin
        rec.violation = 1;
        rec.text = {rec.text, $sformatf("home=%0d line=%h opc=%0d requester=%0d rid=%0d sset=%b, socket %0d %s",
                                        home, addr, rd_own, rsoc, rid, sset, s,
                                        in_llc ? "holds a line of the region" : "has a fill of the region on its way")};
      end
    end
    if (ser_rec[rsoc].exists(addr) && ser_rec[rsoc][addr].violation) ser_violations_dropped++;
    ser_rec[rsoc][addr] = rec;
    ser_sset[rsoc][addr] = sset;
    copy_first[home].delete(addr);
    copy_count[home].delete(addr);
    ser_dirty[rsoc][addr] = 0;
    for (int s = 0; s < num_socks; s++) begin
      if (s != rsoc && state_of(s, addr) == ST_M) ser_dirty[rsoc][addr] = 1;
      if (s != rsoc && sset[s] && wb_open[s].exists(addr)) wb_open[s][addr]++;
    end
    log_event(EV_SER, rsoc, home, addr, rd_own, sset);
    ser_at[addr] = cycle;
    ser_set_at[addr] = sset;
    note(rsoc, addr, $sformatf("%s serialized at home s%0d, snoop set %b", rd_own ? "RdOwn" : "RdShared", home, sset));
    last_ser_home = home;
    last_ser_addr = addr;
    last_ser_rsoc = rsoc;
    last_ser_sset = sset;
    last_ser_opc = rd_own;
  endfunction

  // completion sent by a home
  function automatic void comp_data(int home, int dst, line_t addr, bit [3:0] present = 4'd0);
    note(dst, addr, $sformatf("CompData from home s%0d, region present %b", home, present));
    if (ser_set_at.exists(addr) && ser_set_at[addr][home])
      prec_response(home, addr, present[home], "local snoop answer");
    if (!onway[dst].exists(addr)) begin
      region_t region;
      region = region_of(addr);
      onway[dst][addr] = 1;
      if (region_onway[dst].exists(region)) region_onway[dst][region]++;
      else region_onway[dst][region] = 1;
    end
  endfunction

  // a CompAck for a completion that was not filled means it was dropped
  function automatic void comp_ack(int sock, line_t addr);
    log_event(EV_ACK, sock, -1, addr, onway[sock].exists(addr), 4'd0);
    note(sock, addr, onway[sock].exists(addr) ? "CompAck, completion dropped" : "CompAck");
    if (!onway[sock].exists(addr)) prec_retire(sock, addr);
    if (onway[sock].exists(addr)) begin
      dropped++;
      clear_onway(sock, addr);
    end
  endfunction

  // a replay after an unsnooped serialization repairs a region downgrade race, and one after a
  // serialization that met a dirty holder must read the data that holder gave up
  function automatic void request_sent(int sock, line_t addr, bit rd_own, bit replay);
    requests++;
    log_event(EV_REQ, sock, -1, addr, replay, 4'(rd_own));
    if (!replay) return;
    replays++;
    if (ser_sset[sock].exists(addr) && ser_sset[sock][addr] == 0) cov_race_replay++;
    if (ser_dirty[sock].exists(addr) && ser_dirty[sock][addr]) cov_dirty_replay++;
  endfunction

  // message slots of a socket's transmit ports, kept while a test watches that socket
  typedef struct {
    longint cycle;
    logic [79:0] slot;
  } sent_slot_t;

  bit slot_watch[MAX_SOCKS] = '{default: 0};
  sent_slot_t sent_slots[MAX_SOCKS][line_t][$];

  // a message slot that a link model took from socket src's transmit port
  function automatic void link_message(int src, logic [79:0] slot);
    line_t addr;
    addr = slot[46:5];
    if (slot_watch[src]) sent_slots[src][addr].push_back('{cycle, slot});
    if (slot[4:1] == 4'd3 || slot[4:1] == 4'd4) begin
      if (!copy_first[src].exists(addr)) begin
        copy_first[src][addr] = cycle;
        copy_count[src][addr] = 1;
      end else begin
        copy_count[src][addr]++;
        if (copy_count[src][addr] == 2) split_reads++;
        if (cycle - copy_first[src][addr] > split_spread_max) split_spread_max = cycle - copy_first[src][addr];
        if (cycle - copy_first[src][addr] > 16) split_late++;
      end
    end
    if (slot[4:1] == 4'd5 || slot[4:1] == 4'd10)
      prec_response(src, addr, slot[68], $sformatf("%s %s on link", (slot[4:1] == 4'd5) ? "SnpRsp" : "SnpData",
                                                   st_name(slot[67:66])));
    if (slot[4:1] == 4'd6 && fill_cycle[src].exists(addr)) begin
      if (cycle - fill_cycle[src][addr] > ack_after_fill_max[src])
        ack_after_fill_max[src] = cycle - fill_cycle[src][addr];
      acks_after_fill[src]++;
      fill_cycle[src].delete(addr);
    end
  endfunction

  // WbData sent, cancelled when a snoop took the data
  function automatic void wb_data_sent(int sock, line_t addr, bit cancelled);
    log_event(EV_WB_DATA, sock, -1, addr, cancelled, 4'd0);
    span_close(sock, addr, SPAN_WB, cycle + WB_SLACK);
    note(sock, addr, cancelled ? "WbData cancelled" : "WbData");
    if (cancelled) cov_wb_cancelled++;
    if (cancelled && wb_open[sock].exists(addr) && wb_open[sock][addr] >= 2) cov_given_twice++;
    wb_open[sock].delete(addr);
  endfunction

  function automatic void reset_model();
    for (int s = 0; s < MAX_SOCKS; s++) begin
      held[s].delete();
      held_data[s].delete();
      region_held[s].delete();
      onway[s].delete();
      region_onway[s].delete();
      ser_rec[s].delete();
      ser_sset[s].delete();
      ser_dirty[s].delete();
      wb_open[s].delete();
      copy_first[s].delete();
      copy_count[s].delete();
      fill_cycle[s].delete();
      cmd_q[s].delete();
    end
    golden = memory;
    prec_reset();
  endfunction

endpackage
