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

  function automatic void install(int sock, line_t addr, bit [1:0] st, data_t data);
    if (!held[sock].exists(addr)) begin
      region_t region;
      region = region_of(addr);
      if (region_held[sock].exists(region)) region_held[sock][region]++;
      else region_held[sock][region] = 1;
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
    last_ser_home = home;
    last_ser_addr = addr;
    last_ser_rsoc = rsoc;
    last_ser_sset = sset;
    last_ser_opc = rd_own;
  endfunction

  // completion sent by a home
  function automatic void comp_data(int home, int dst, line_t addr);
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

  // a message slot that a link model took from socket src's transmit port
  function automatic void link_message(int src, logic [79:0] slot);
    line_t addr;
    addr = slot[46:5];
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
  endfunction

endpackage
