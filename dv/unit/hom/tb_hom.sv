/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_hom;
  import hom_model_pkg::*;

  localparam longint WATCHDOG = 300000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic [1:0] socket_id;
  logic rfa_init_done;
  logic [3:0] lnk_hom_rd_valid;
  logic [3:0] hom_rd_ready;
  logic [319:0] lnk_hom_rd_msg;
  logic [3:0] lnk_hom_wb_valid;
  logic [3:0] hom_wb_ready;
  logic [319:0] lnk_hom_wb_msg;
  logic lnk_hom_valid;
  logic hom_in_ready;
  logic [79:0] lnk_hom_msg;
  logic [1:0] lnk_hom_src;
  logic [511:0] lnk_hom_data;
  logic [3:0] hom_snp_valid;
  logic [3:0] lnk_snp_ready;
  logic [319:0] hom_snp_msg;
  logic hom_rsp_valid;
  logic lnk_hom_rsp_ready;
  logic [79:0] hom_rsp_msg;
  logic [1:0] hom_rsp_dst;
  logic [511:0] hom_rsp_data;
  logic mem_req_valid;
  logic mem_req_ready;
  logic mem_req_write;
  logic [41:0] mem_req_addr;
  logic [5:0] mem_req_tag;
  logic [511:0] mem_req_data;
  logic hom_err_valid;
  logic [3:0] hom_err_code;
  logic [31:0] hom_err_info;
  logic mem_rsp_valid;
  logic mem_rsp_ready;
  logic [5:0] mem_rsp_tag;
  logic mem_rsp_write;
  logic [511:0] mem_rsp_data;

  aeg_hom u_hom (
      .clk(clk),
      .rst_n(rst_n),
      .socket_id(socket_id),
      .rfa_init_done(rfa_init_done),
      .lnk_hom_rd_valid(lnk_hom_rd_valid),
      .hom_rd_ready(hom_rd_ready),
      .lnk_hom_rd_msg(lnk_hom_rd_msg),
      .lnk_hom_wb_valid(lnk_hom_wb_valid),
      .hom_wb_ready(hom_wb_ready),
      .lnk_hom_wb_msg(lnk_hom_wb_msg),
      .lnk_hom_valid(lnk_hom_valid),
      .hom_in_ready(hom_in_ready),
      .lnk_hom_msg(lnk_hom_msg),
      .lnk_hom_src(lnk_hom_src),
      .lnk_hom_data(lnk_hom_data),
      .hom_snp_valid(hom_snp_valid),
      .lnk_snp_ready(lnk_snp_ready),
      .hom_snp_msg(hom_snp_msg),
      .hom_rsp_valid(hom_rsp_valid),
      .lnk_hom_rsp_ready(lnk_hom_rsp_ready),
      .hom_rsp_msg(hom_rsp_msg),
      .hom_rsp_dst(hom_rsp_dst),
      .hom_rsp_data(hom_rsp_data),
      .mem_req_valid(mem_req_valid),
      .mem_req_ready(mem_req_ready),
      .mem_req_write(mem_req_write),
      .mem_req_addr(mem_req_addr),
      .mem_req_tag(mem_req_tag),
      .mem_req_data(mem_req_data),
      .hom_err_valid(hom_err_valid),
      .hom_err_code(hom_err_code),
      .hom_err_info(hom_err_info),
      .mem_rsp_valid(mem_rsp_valid),
      .mem_rsp_ready(mem_rsp_ready),
      .mem_rsp_tag(mem_rsp_tag),
      .mem_rsp_write(mem_rsp_write),
      .mem_rsp_data(mem_rsp_data)
  );

  // random numbers
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545F4914F6CDD1D) >> 32);
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'(rnd() % 32'(hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'(rnd() % 100) < pct;
  endfunction

  function automatic logic [511:0] rand_line_data();
    logic [511:0] d;
    for (int i = 0; i < 16; i++) d[32*i+:32] = rnd();
    return d;
  endfunction

  // requests, indexed by id
  req_t rq[$];
  int active[$];
  int src_rd_q[4][$];
  int src_wb_q[4][$];
  bit rd_head_valid[4];
  int rd_head_id[4];
  bit wb_head_valid[4];
  int wb_head_id[4];
  bit rid_busy[4][128];
  int owner_of[logic [41:0]];
  logic [511:0] golden[logic [41:0]];
  logic [511:0] memory[logic [41:0]];

  // messages to the home on lnk_hom
  typedef struct {
    longint when;
    logic [79:0] msg;
    logic [1:0] src;
    logic [511:0] data;
    int id;
    int kind;
    int sock;
  } pend_t;
  pend_t to_home[$];
  bit lnk_busy;
  pend_t lnk_cur;

  // error reports predicted for stray messages
  typedef struct {
    longint when;
    logic [31:0] info;
  } err_exp_t;
  err_exp_t err_exp[$];

  // memory
  typedef struct {
    longint when;
    logic [5:0] tag;
    logic write;
    logic [511:0] data;
    int id;
  } mem_pend_t;
  mem_pend_t mem_q[$];
  bit mem_busy;
  mem_pend_t mem_cur;
  bit mem_req_held;
  longint mem_req_first;
  bit tag_busy[64];
  bit mem_ready_rand;
  bit write_stall_q;
  bit stray_hold;

  longint cyc;
  bit in_reset;

  // knobs
  string test_name;
  int seed;
  bit gen_on;
  int gen_rate;
  int wb_pct;
  int own_pct;
  int dirty_pct;
  int hot_lines;
  int hot_pct;
  int max_out;
  int snp_delay_max;
  int ack_delay_max;
  int mem_lat_min;
  int mem_lat_max;
  int rsp_ready_pct;
  int snp_ready_pct;
  logic [3:0] snp_stall;
  logic [3:0] snp_stall_driven;
  int snp_bound;
  int mem_ready_pct;
  int cancel_pct;
  bit write_stall;
  bit hold_snoops;
  bit hold_acks;
  bit hold_write_acks;
  bit hold_reads;
  int stray_pct;
  logic [41:0] line_base;

  // checks and counts
  int errors;
  int err_kind[string];
  int n_req;
  int n_ser_base;
  int n_comp_base;
  int n_rd;
  int n_wb;
  int n_ser;
  int n_snp;
  int n_snp_dst[4];
  int n_snp_together;
  int n_snpdata;
  int n_comp;
  int n_comp_s;
  int n_wbgo;
  int n_wbdata_cancel;
  int n_mem_rd;
  int n_mem_early;
  int n_mem_wr;
  int n_conflict_wait;
  int max_rd_busy;
  int max_blocked;
  int max_wb_busy;
  int n_wb_taken_full;
  int n_stray;
  int n_stray_kind[5];
  int n_err;

  function automatic void fail(string kind, string msg);
    errors++;
    if (!err_kind.exists(kind)) err_kind[kind] = 0;
    err_kind[kind]++;
    if (err_kind[kind] <= 5) $display("ERROR cycle %0d [%s] %s", cyc, kind, msg);
  endfunction

  function automatic void chk(bit ok, string kind, string msg);
    if (!ok) fail(kind, msg);
  endfunction

  function automatic string rs(int id);
    return $sformatf("req %0d (src %0d rid %0d %s line %h)", id, rq[id].src, rq[id].rid,
                     rq[id].kind == K_WB ? "WbReq" : rq[id].kind == K_RD_OWN ? "RdOwn" : "RdShared", rq[id].line);
  endfunction

  // a request and the behaviour of the sockets it snoops
  function automatic int push_req(int src, kind_e kind, logic [41:0] line, logic [3:0] sset = 0,
                                  int dirty_sock = -1, logic [3:0] found = 0, logic [3:0] pres = 0,
                                  bit cancel = 0);
    req_t r;
    int rid;
    do rid = urange(0, 95); while (rid_busy[src][rid]);
    rid_busy[src][rid] = 1;
    r = '{default: 0};
    r.src = src;
    r.kind = kind;
    r.line = line;
    r.rid = 7'(rid);
    r.sset = (kind == K_WB) ? 4'b0 : sset & ~(4'b1 << src);
    r.replay = (kind != K_WB) && chance(10);
    r.phase = S_QUEUED;
    r.dirty_sock = (dirty_sock >= 0 && r.sset[dirty_sock]) ? dirty_sock : -1;
    r.rsp_found = found & r.sset;
    if (r.dirty_sock >= 0) r.rsp_found[r.dirty_sock] = 1'b1;
    r.rsp_pres = pres;
    r.dirty_data = rand_line_data();
    r.wb_cancel = cancel;
    r.wb_data = rand_line_data();
    r.t_arrive = -1;
    r.snp_cycle = -1;
    rq.push_back(r);
    if (kind == K_WB) src_wb_q[src].push_back(rq.size() - 1);
    else src_rd_q[src].push_back(rq.size() - 1);
    n_req++;
    if (kind == K_WB) n_wb++;
    else n_rd++;
    return rq.size() - 1;
  endfunction

  function automatic bit src_busy_line(int src, logic [41:0] line);
    foreach (active[i]) begin
      int id;
      id = active[i];
      if (rq[id].src == src && rq[id].line == line && rq[id].phase != S_DONE) begin
        if (rq[id].kind == K_WB ? !rq[id].wbdata_delivered : !rq[id].ack_sent) return 1;
      end
    end
    foreach (src_rd_q[src][i]) if (rq[src_rd_q[src][i]].line == line) return 1;
    foreach (src_wb_q[src][i]) if (rq[src_wb_q[src][i]].line == line) return 1;
    return 0;
  endfunction

  function automatic int src_outstanding(int src);
    int n;
    n = src_rd_q[src].size() + src_wb_q[src].size();
    foreach (active[i]) if (rq[active[i]].src == src) n++;
    return n;
  endfunction

  function automatic logic [41:0] pick_line();
    if (chance(hot_pct)) return line_base + 42'(urange(0, hot_lines - 1) * 64 * 5 + 3);
    return line_base + 42'(urange(0, 4095)) * 42'd977 + 42'h400;
  endfunction

  function automatic void generate_traffic();
    for (int s = 0; s < 4; s++) begin
      if (chance(gen_rate) && src_outstanding(s) < max_out) begin
        logic [41:0] line;
        int tries;
        tries = 0;
        do begin
          line = pick_line();
          tries++;
        end while (src_busy_line(s, line) && tries < 8);
        if (!src_busy_line(s, line)) begin
          if (chance(wb_pct)) void'(push_req(s, K_WB, line, 0, -1, 0, 0, chance(cancel_pct)));
          else begin
            logic [3:0] sset;
            sset = 4'(rnd());
            void'(push_req(s, chance(own_pct) ? K_RD_OWN : K_RD_SHARED, line, sset,
                           chance(dirty_pct) ? urange(0, 3) : -1, 4'(rnd()), 4'(rnd())));
          end
        end
      end
    end
  endfunction

  function automatic logic [511:0] mem_value(logic [41:0] line);
    if (memory.exists(line)) return memory[line];
    return init_data(line);
  endfunction

  function automatic logic [511:0] golden_value(logic [41:0] line);
    if (golden.exists(line)) return golden[line];
    return init_data(line);
  endfunction

  function automatic bit released(int id);
    if (rq[id].kind == K_WB) return rq[id].wbdata_delivered && (rq[id].wb_cancel || rq[id].write_acked);
    return rq[id].comp_sent && rq[id].ack_delivered && (!rq[id].dirty_seen || rq[id].write_acked);
  endfunction

  // a request becomes the owner of its line
  function automatic void take_line(int id, string what);
    logic [41:0] line;
    line = rq[id].line;
    if (rq[id].phase != S_ARRIVED) begin
      fail("order", $sformatf("%s for %s, which is not waiting (phase %0d)", what, rs(id), rq[id].phase));
      return;
    end
    if (owner_of.exists(line) && owner_of[line] != id) begin
      int prev;
      prev = owner_of[line];
      if (!released(prev)) begin
        fail("serialize", $sformatf("%s gives line %h to %s while %s still holds it (ack %0d dirty %0d write_acked %0d wbdata %0d)",
                                    what, line, rs(id), rs(prev), rq[prev].ack_delivered, rq[prev].dirty_seen,
                                    rq[prev].write_acked, rq[prev].wbdata_delivered));
      end
      if (rq[prev].t_arrive >= 0) n_conflict_wait++;
    end
    foreach (active[i]) begin
      int o;
      o = active[i];
      if (o != id && rq[o].line == line && rq[o].phase == S_ARRIVED && rq[o].t_arrive < rq[id].t_arrive)
        fail("order", $sformatf("%s serves %s (arrived %0d) before %s (arrived %0d)", what, rs(id),
                                rq[id].t_arrive, rs(o), rq[o].t_arrive));
    end
    if (memory.exists(line) || golden.exists(line))
      chk(mem_value(line) == golden_value(line), "memory", $sformatf("line %h in memory is stale when %s takes it", line, rs(id)));
    owner_of[line] = id;
    rq[id].phase = S_OWNER;
    rq[id].t_owner = cyc;
    rq[id].exp_data = golden_value(line);
  endfunction

  // the read whose arrival, one cycle before a memory request was first
  // presented, may have sent that request early
  function automatic int arrived_at(logic [41:0] line, longint when);
    foreach (active[i]) begin
      int id;
      id = active[i];
      if (rq[id].kind != K_WB && rq[id].line == line && rq[id].t_arrive == when) return id;
    end
    return -1;
  endfunction

  function automatic int find_req(int src, logic [6:0] rid, bit wb);
    foreach (active[i]) begin
      int id;
      id = active[i];
      if (rq[id].src == src && rq[id].rid == rid && (rq[id].kind == K_WB) == wb && rq[id].phase != S_DONE &&
          !(wb ? rq[id].wbdata_delivered : rq[id].comp_sent))
        return id;
    end
    return -1;
  endfunction

  function automatic void send_home(longint when, logic [79:0] m, int src, logic [511:0] data, int id, int kind,
                                    int sock);
    pend_t p;
    p.when = when;
    p.msg = m;
    p.src = 2'(src);
    p.data = data;
    p.id = id;
    p.kind = kind;
    p.sock = sock;
    to_home.push_back(p);
  endfunction

  localparam int P_SNPRSP = 0;
  localparam int P_ACK = 1;
  localparam int P_WBDATA = 2;
  localparam int P_STRAY = 3;

  // stray kinds: a snoop response to a writeback tracker, a snoop response
  // from a socket that a read tracker does not wait for, CompAck to an entry
  // whose completion is not out, WbData to a read tracker, WbData to a
  // writeback tracker that already has its data
  localparam int STRAY_KINDS = 5;
  localparam longint ERR_DELAY_MAX = 4;

  // a message that the specification says no tracker or entry waits for
  function automatic bit make_stray(int kind, output pend_t p);
    int cand[$];
    int id;
    int sock;
    logic [5:0] hid;
    logic [3:0] opc;
    sock = urange(0, 3);
    opc = chance(50) ? AEG_MSG_SNP_RSP : AEG_MSG_SNP_DATA;
    case (kind)
      0: hid = 6'(urange(AEG_HOM_RD_N, AEG_HOM_N - 1));
      1: begin
        foreach (active[i]) begin
          id = active[i];
          if (rq[id].kind != K_WB && rq[id].phase == S_OWNER && rq[id].snooped != 0 && !rq[id].comp_sent) cand.push_back(id);
        end
        if (cand.size() == 0) return 0;
        id = cand[urange(0, cand.size() - 1)];
        cand.delete();
        for (int s = 0; s < 4; s++) if (!rq[id].sset[s] || rq[id].answered[s]) cand.push_back(s);
        if (cand.size() == 0) return 0;
        sock = cand[urange(0, cand.size() - 1)];
        hid = rq[id].snp_hid;
      end
      2: begin
        bit awaited[AEG_BLT_N];
        foreach (active[i]) begin
          id = active[i];
          if (rq[id].kind != K_WB && rq[id].comp_sent && !rq[id].ack_delivered) awaited[rq[id].comp_hid] = 1;
        end
        for (int h = 0; h < AEG_BLT_N; h++) if (!awaited[h]) cand.push_back(h);
        if (cand.size() == 0) return 0;
        hid = 6'(cand[urange(0, cand.size() - 1)]);
        opc = AEG_MSG_COMP_ACK;
      end
      3: begin
        hid = 6'(urange(0, AEG_HOM_RD_N - 1));
        opc = AEG_MSG_WB_DATA;
      end
      default: begin
        foreach (active[i]) begin
          id = active[i];
          if (rq[id].kind == K_WB && rq[id].comp_sent && rq[id].wbdata_delivered && !released(id)) cand.push_back(id);
        end
        if (cand.size() == 0) return 0;
        hid = rq[cand[urange(0, cand.size() - 1)]].comp_hid;
        opc = AEG_MSG_WB_DATA;
      end
    endcase
    p.when = cyc;
    p.msg = msg(opc, pick_line(), 7'(rnd()), hid, 2'(rnd()), 4'(rnd()), 2'(rnd()), 1'(rnd()));
    p.src = 2'(sock);
    p.data = rand_line_data();
    p.id = -1;
    p.kind = P_STRAY;
    p.sock = kind;
    return 1;
  endfunction

  task automatic tick();
    int rd_busy;
    int wb_busy;
    int blocked;

    if (!rst_n) begin
      if (in_reset && (hom_rd_ready != 0 || hom_wb_ready != 0 || hom_in_ready || mem_rsp_ready))
        fail("reset", "ready high in reset");
      if (in_reset && (hom_snp_valid != 0 || hom_rsp_valid || mem_req_valid || hom_err_valid)) fail("reset", "output valid in reset");
      in_reset = 1;
      bench_clear();
      cyc++;
      return;
    end
    in_reset = 0;

    // nothing moves before the filter walk has finished
    if (!rfa_init_done) begin
      if (hom_rd_ready != 0 || hom_wb_ready != 0 || hom_in_ready || mem_rsp_ready)
        fail("init", "ready high before rfa_init_done");
      if (hom_snp_valid != 0 || hom_rsp_valid || mem_req_valid || hom_err_valid) fail("init", "output valid before rfa_init_done");
    end else if (lnk_hom_valid && !hom_in_ready) fail("sink", "hom_in_ready low while a response is offered");

    // requests taken into trackers
    for (int s = 0; s < 4; s++) begin
      if (rd_head_valid[s] && hom_rd_ready[s]) begin
        rq[rd_head_id[s]].phase = S_ARRIVED;
        rq[rd_head_id[s]].t_arrive = cyc;
        active.push_back(rd_head_id[s]);
        rd_head_valid[s] = 0;
      end
      if (wb_head_valid[s] && hom_wb_ready[s]) begin
        rq[wb_head_id[s]].phase = S_ARRIVED;
        rq[wb_head_id[s]].t_arrive = cyc;
        active.push_back(wb_head_id[s]);
        wb_head_valid[s] = 0;
        rd_busy = 0;
        foreach (active[i]) if (rq[active[i]].kind != K_WB && rq[active[i]].phase != S_QUEUED && !rq[active[i]].comp_sent) rd_busy++;
        if (rd_busy >= AEG_HOM_RD_N) n_wb_taken_full++;
      end
    end

    // serialization points
    if (u_hom.hom_ser_valid) begin
      int id;
      id = find_req(int'(u_hom.hom_ser_rsoc), 7'(u_hom.hom_ser_rid), 0);
      n_ser++;
      if (id < 0)
        fail("ser", $sformatf("hom_ser for unknown read src %0d rid %0d", u_hom.hom_ser_rsoc, u_hom.hom_ser_rid));
      else begin
        chk(u_hom.hom_ser_addr == rq[id].line, "ser", $sformatf("%s ser addr %h", rs(id), u_hom.hom_ser_addr));
        chk(int'(u_hom.hom_ser_opc) == (rq[id].kind == K_RD_OWN ? AEG_MSG_RD_OWN : AEG_MSG_RD_SHARED), "ser",
            $sformatf("%s ser opc %0d", rs(id), u_hom.hom_ser_opc));
        chk(4'(u_hom.hom_ser_sset) == rq[id].sset, "ser",
            $sformatf("%s ser sset %b exp %b", rs(id), u_hom.hom_ser_sset, rq[id].sset));
        take_line(id, "serialization");
        rq[id].tag = u_hom.hom_ser_tag;
        if (rq[id].early_read)
          chk(rq[id].tag == rq[id].early_tag, "mem.early",
              $sformatf("%s read early with tag %0d and owns its line with tag %0d", rs(id), rq[id].early_tag, rq[id].tag));
      end
    end

    // snoops, one channel per destination socket
    for (int d = 0; d < 4; d++) begin
      if (hom_snp_valid[d] && lnk_snp_ready[d]) begin
        logic [79:0] m;
        logic [41:0] line;
        int id;
        m = hom_snp_msg[80*d+:80];
        line = m_addr(m);
        n_snp++;
        n_snp_dst[d]++;
        if (snp_stall_driven[d]) fail("snoop.stall", $sformatf("snoop to socket %0d while its channel is stalled", d));
        if (!owner_of.exists(line) || rq[owner_of[line]].kind == K_WB || rq[owner_of[line]].phase != S_OWNER)
          fail("snoop", $sformatf("snoop to socket %0d for line %h that no serialized read owns", d, line));
        else begin
          id = owner_of[line];
          chk(m_opc(m) == (rq[id].kind == K_RD_OWN ? AEG_MSG_SNP_INV : AEG_MSG_SNP_SHARED), "snoop",
              $sformatf("%s snoop opcode %0d", rs(id), m_opc(m)));
          chk(m_soc(m) == rq[id].src, "snoop", $sformatf("%s snoop soc %0d", rs(id), m_soc(m)));
          if (!rq[id].sset[d]) fail("snoop", $sformatf("%s snooped socket %0d outside its set %b", rs(id), d, rq[id].sset));
          else if (rq[id].snooped[d]) fail("snoop", $sformatf("%s snooped socket %0d twice", rs(id), d));
          else begin
            logic [1:0] st;
            bit dirty;
            if (rq[id].snp_cycle == cyc) n_snp_together++;
            rq[id].snp_cycle = cyc;
            rq[id].snooped[d] = 1'b1;
            rq[id].snp_hid = m_hid(m);
            dirty = rq[id].dirty_sock == d;
            st = dirty ? AEG_ST_M : rq[id].rsp_found[d] ? (chance(70) ? AEG_ST_S : AEG_ST_E) : AEG_ST_I;
            send_home(hold_snoops ? 64'h7FFF_FFFF_FFFF_FFFF : cyc + urange(1, snp_delay_max),
                      msg(dirty ? AEG_MSG_SNP_DATA : AEG_MSG_SNP_RSP, line, 0, m_hid(m), 0, 0, st,
                          rq[id].rsp_pres[d]), d, dirty ? rq[id].dirty_data : 512'(0), id, P_SNPRSP, d);
          end
        end
      end
    end

    // a copy to a channel that is not stalled leaves within the bound, whatever
    // the other channels do
    if (snp_bound > 0) begin
      foreach (active[i]) begin
        int id;
        id = active[i];
        if (rq[id].kind != K_WB && rq[id].phase == S_OWNER && cyc - rq[id].t_owner > snp_bound) begin
          logic [3:0] late;
          late = rq[id].sset & ~rq[id].snooped & ~snp_stall;
          if (late != 0)
            fail("snoop.held", $sformatf("%s has copies to %b unsent %0d cycles after it took its line (stalled %b)",
                                         rs(id), late, cyc - rq[id].t_owner, snp_stall));
        end
      end
    end

    // completions and writeback grants
    if (hom_rsp_valid && lnk_hom_rsp_ready) begin
      logic [3:0] opc;
      int id;
      opc = m_opc(hom_rsp_msg);
      if (opc == AEG_MSG_COMP_DATA) begin
        id = find_req(hom_rsp_dst, m_rid(hom_rsp_msg), 0);
        n_comp++;
        if (id < 0 || rq[id].phase != S_OWNER)
          fail("comp", $sformatf("CompData to socket %0d rid %0d with no serialized read", hom_rsp_dst, m_rid(hom_rsp_msg)));
        else begin
          chk(rq[id].answered == rq[id].sset, "comp",
              $sformatf("%s CompData before every snoop response (answered %b of %b)", rs(id), rq[id].answered, rq[id].sset));
          chk(rq[id].snooped == rq[id].sset, "snoop",
              $sformatf("%s completed with snoops to %b, set %b", rs(id), rq[id].snooped, rq[id].sset));
          chk(m_addr(hom_rsp_msg) == rq[id].line, "comp", $sformatf("%s CompData addr %h", rs(id), m_addr(hom_rsp_msg)));
          chk(m_st(hom_rsp_msg) == granted(rq[id]), "comp.state",
              $sformatf("%s granted %0d exp %0d (found %b)", rs(id), m_st(hom_rsp_msg), granted(rq[id]), rq[id].rsp_found));
          chk(m_set(hom_rsp_msg) == present_vector(rq[id]), "comp.present",
              $sformatf("%s present vector %b exp %b", rs(id), m_set(hom_rsp_msg), present_vector(rq[id])));
          chk(hom_rsp_data == rq[id].exp_data, "comp.data",
              $sformatf("%s CompData data wrong (dirty %0d, low word %h exp %h)", rs(id), rq[id].dirty_seen,
                        hom_rsp_data[31:0], rq[id].exp_data[31:0]));
          chk(rq[id].mem_read, "comp", $sformatf("%s completed without a memory read", rs(id)));
          if (m_st(hom_rsp_msg) == AEG_ST_S) n_comp_s++;
          rq[id].comp_sent = 1;
          rq[id].comp_hid = m_hid(hom_rsp_msg);
          send_home(hold_acks ? 64'h7FFF_FFFF_FFFF_FFFF : cyc + urange(1, ack_delay_max),
                    msg(AEG_MSG_COMP_ACK, rq[id].line, 0, m_hid(hom_rsp_msg), 0, 0, 0, 0), rq[id].src, 512'(0),
                    id, P_ACK, 0);
        end
      end else if (opc == AEG_MSG_WB_GO) begin
        id = find_req(hom_rsp_dst, m_rid(hom_rsp_msg), 1);
        n_wbgo++;
        if (id < 0) fail("wbgo", $sformatf("WbGo to socket %0d rid %0d with no writeback", hom_rsp_dst, m_rid(hom_rsp_msg)));
        else begin
          chk(m_addr(hom_rsp_msg) == rq[id].line, "wbgo", $sformatf("%s WbGo addr %h", rs(id), m_addr(hom_rsp_msg)));
          take_line(id, "WbGo");
          rq[id].comp_sent = 1;
          rq[id].comp_hid = m_hid(hom_rsp_msg);
          send_home(cyc + urange(1, ack_delay_max),
                    msg(AEG_MSG_WB_DATA, rq[id].line, 0, m_hid(hom_rsp_msg), 0, 0, 0, rq[id].wb_cancel), rq[id].src,
                    rq[id].wb_cancel ? rand_line_data() : rq[id].wb_data, id, P_WBDATA, 0);
        end
      end else fail("rsp", $sformatf("hom_rsp opcode %0d", opc));
    end

    // memory requests, and the cycle each was first presented
    if (mem_req_valid && !mem_req_held) mem_req_first = cyc;
    if (mem_req_valid && mem_req_ready) begin
      logic [41:0] line;
      mem_pend_t p;
      line = mem_req_addr;
      if (tag_busy[mem_req_tag]) fail("mem.tag", $sformatf("tag %0d reused while outstanding (line %h)", mem_req_tag, line));
      p.tag = mem_req_tag;
      p.write = mem_req_write;
      p.when = (mem_req_write ? hold_write_acks : hold_reads) ? 64'h7FFF_FFFF_FFFF_FFFF : cyc + urange(mem_lat_min, mem_lat_max);
      p.id = -1;
      if (!mem_req_write) begin
        int id;
        int early;
        bit owner_read;
        // a read is the new owner's, with the tag it was serialized with, or
        // the read sent in the cycle after the arrival of a read that then
        // found its line held, whose data the home must discard
        early = arrived_at(line, mem_req_first - 1);
        if (early >= 0 && (rq[early].early_read || (rq[early].phase == S_OWNER && rq[early].t_owner == mem_req_first)))
          early = -1;
        owner_read = 0;
        if (owner_of.exists(line)) begin
          id = owner_of[line];
          owner_read = rq[id].kind != K_WB && rq[id].phase == S_OWNER && !rq[id].mem_read && rq[id].tag == mem_req_tag &&
              id != early;
        end
        if (owner_read) begin
          n_mem_rd++;
          rq[id].mem_read = 1;
          p.id = id;
        end else if (early >= 0) begin
          n_mem_early++;
          rq[early].early_read = 1;
          rq[early].early_tag = mem_req_tag;
          if (rq[early].phase == S_OWNER)
            chk(rq[early].tag == mem_req_tag, "mem.early",
                $sformatf("%s read early with tag %0d and owns its line with tag %0d", rs(early), mem_req_tag, rq[early].tag));
          p.id = early;
        end else fail("mem", $sformatf("memory read of line %h tag %0d for no new owner and no read arrived before it", line, mem_req_tag));
        p.data = mem_value(line);
      end else if (!owner_of.exists(line)) fail("mem", $sformatf("memory write for line %h with no owner", line));
      else begin
        int id;
        id = owner_of[line];
        p.id = id;
        n_mem_wr++;
        if (rq[id].kind == K_WB) begin
          if (!rq[id].wbdata_delivered || rq[id].wb_cancel || rq[id].mem_write)
            fail("mem", $sformatf("memory write for %s (wbdata %0d cancel %0d written %0d)", rs(id),
                                  rq[id].wbdata_delivered, rq[id].wb_cancel, rq[id].mem_write));
          else chk(mem_req_data == rq[id].wb_data, "mem.data", $sformatf("%s writes data that is not its WbData", rs(id)));
        end else begin
          if (!rq[id].dirty_seen || rq[id].mem_write)
            fail("mem", $sformatf("memory write for %s (dirty %0d written %0d)", rs(id), rq[id].dirty_seen, rq[id].mem_write));
          else chk(mem_req_data == rq[id].dirty_data, "mem.data", $sformatf("%s writes data that is not its dirty data", rs(id)));
        end
        rq[id].mem_write = 1;
        memory[line] = mem_req_data;
        p.data = '0;
      end
      tag_busy[mem_req_tag] = 1;
      mem_q.push_back(p);
    end
    mem_req_held = mem_req_valid && !mem_req_ready;

    // memory responses delivered
    if (mem_busy && mem_rsp_ready) begin
      tag_busy[mem_cur.tag] = 0;
      if (mem_cur.write && mem_cur.id >= 0) rq[mem_cur.id].write_acked = 1;
      mem_busy = 0;
    end

    // error reports, in the order of the strays and within a few cycles
    if (hom_err_valid) begin
      n_err++;
      if (err_exp.size() == 0) fail("err", $sformatf("error report with no stray message (code %0d info %h)", hom_err_code, hom_err_info));
      else begin
        err_exp_t e;
        e = err_exp.pop_front();
        chk(hom_err_code == 4'(AEG_ERR_UNEXPECTED), "err", $sformatf("error code %0d", hom_err_code));
        chk(hom_err_info == e.info, "err", $sformatf("error info %h exp %h", hom_err_info, e.info));
      end
    end
    if (err_exp.size() > 0 && cyc - err_exp[0].when > ERR_DELAY_MAX)
      fail("err", $sformatf("no error report for the stray message delivered in cycle %0d (info %h)", err_exp[0].when, err_exp[0].info));

    // messages delivered to the home
    if (lnk_busy && hom_in_ready && lnk_cur.kind == P_STRAY) begin
      err_exp_t e;
      e.when = cyc;
      e.info = {lnk_cur.msg[AEG_MSG_ADDR_LSB+:22], 4'(AEG_ERR_UNEXPECTED), m_opc(lnk_cur.msg), lnk_cur.src};
      err_exp.push_back(e);
      n_stray++;
      n_stray_kind[lnk_cur.sock]++;
      lnk_busy = 0;
    end
    if (lnk_busy && hom_in_ready) begin
      int id;
      id = lnk_cur.id;
      case (lnk_cur.kind)
        P_SNPRSP: begin
          rq[id].answered[lnk_cur.sock] = 1'b1;
          if (m_opc(lnk_cur.msg) == AEG_MSG_SNP_DATA) begin
            rq[id].dirty_seen = 1;
            rq[id].exp_data = rq[id].dirty_data;
            golden[rq[id].line] = rq[id].dirty_data;
            n_snpdata++;
          end
        end
        P_ACK: rq[id].ack_delivered = 1;
        default: begin
          rq[id].wbdata_delivered = 1;
          if (rq[id].wb_cancel) n_wbdata_cancel++;
          else golden[rq[id].line] = rq[id].wb_data;
        end
      endcase
      lnk_busy = 0;
    end

    // tracker pools
    rd_busy = 0;
    wb_busy = 0;
    foreach (active[i]) begin
      int id;
      id = active[i];
      if (rq[id].kind == K_WB) begin
        if (rq[id].phase == S_ARRIVED) wb_busy++;
      end else if (!rq[id].comp_sent) rd_busy++;
    end
    blocked = 0;
    foreach (active[i]) if (rq[active[i]].kind != K_WB && rq[active[i]].comp_sent && !rq[active[i]].ack_delivered) blocked++;
    if (blocked > max_blocked) max_blocked = blocked;
    if (blocked > AEG_BLT_N) fail("blt", $sformatf("%0d lines completed and waiting for CompAck", blocked));
    if (rd_busy > max_rd_busy) max_rd_busy = rd_busy;
    if (wb_busy > max_wb_busy) max_wb_busy = wb_busy;
    if (rd_busy > AEG_HOM_RD_N) fail("pool", $sformatf("%0d reads held in trackers", rd_busy));
    if (wb_busy > AEG_HOM_WB_N) fail("pool", $sformatf("%0d writebacks held in trackers", wb_busy));

    // retire finished requests from the active list
    for (int i = active.size() - 1; i >= 0; i--) begin
      int id;
      id = active[i];
      if (rq[id].phase == S_OWNER && released(id)) begin
        rq[id].phase = S_DONE;
        rid_busy[rq[id].src][rq[id].rid] = 0;
        active.delete(i);
      end
    end

    if (gen_on) generate_traffic();
    drive();
    cyc++;
  endtask

  task automatic drive();
    // request queue heads
    for (int s = 0; s < 4; s++) begin
      if (!rd_head_valid[s] && src_rd_q[s].size() > 0 && chance(80)) begin
        int id;
        id = src_rd_q[s].pop_front();
        rd_head_valid[s] = 1;
        rd_head_id[s] = id;
        rq[id].phase = S_QUEUED;
      end
      if (!wb_head_valid[s] && src_wb_q[s].size() > 0 && chance(80)) begin
        wb_head_valid[s] = 1;
        wb_head_id[s] = src_wb_q[s].pop_front();
      end
    end
    for (int s = 0; s < 4; s++) begin
      req_t r;
      lnk_hom_rd_valid[s] <= rd_head_valid[s];
      lnk_hom_wb_valid[s] <= wb_head_valid[s];
      if (rd_head_valid[s]) begin
        r = rq[rd_head_id[s]];
        lnk_hom_rd_msg[80*s+:80] <= msg(r.kind == K_RD_OWN ? AEG_MSG_RD_OWN : AEG_MSG_RD_SHARED, r.line, r.rid, 0,
                                        2'(s), r.sset, 0, r.replay);
      end
      if (wb_head_valid[s]) begin
        r = rq[wb_head_id[s]];
        lnk_hom_wb_msg[80*s+:80] <= msg(AEG_MSG_WB_REQ, r.line, r.rid, 0, 2'(s), 0, 0, 0);
      end
    end

    // lnk_hom: one message a cycle, any ready one, or now and then a stray
    // one. No completion or grant leaves in the cycle a stray is delivered,
    // so the home's view of what it waits for is the bench's.
    stray_hold = 0;
    if (!lnk_busy && rfa_init_done && chance(stray_pct)) begin
      pend_t p;
      if (make_stray(urange(0, STRAY_KINDS - 1), p)) begin
        lnk_cur = p;
        lnk_busy = 1;
        stray_hold = 1;
      end
    end
    if (!lnk_busy) begin
      int pick[$];
      foreach (to_home[i]) if (to_home[i].when <= cyc) pick.push_back(i);
      if (pick.size() > 0) begin
        int i;
        i = pick[urange(0, pick.size() - 1)];
        lnk_cur = to_home[i];
        to_home.delete(i);
        lnk_busy = 1;
        if (lnk_cur.kind == P_ACK) rq[lnk_cur.id].ack_sent = 1;
      end
    end
    lnk_hom_valid <= lnk_busy;
    lnk_hom_msg <= lnk_cur.msg;
    lnk_hom_src <= lnk_cur.src;
    lnk_hom_data <= lnk_cur.data;

    // memory responses, out of order
    if (!mem_busy) begin
      int pick[$];
      foreach (mem_q[i]) if (mem_q[i].when <= cyc) pick.push_back(i);
      if (pick.size() > 0) begin
        int i;
        i = pick[urange(0, pick.size() - 1)];
        mem_cur = mem_q[i];
        mem_q.delete(i);
        mem_busy = 1;
      end
    end
    mem_rsp_valid <= mem_busy;
    mem_rsp_tag <= mem_cur.tag;
    mem_rsp_write <= mem_cur.write;
    mem_rsp_data <= mem_cur.data;

    mem_ready_rand <= chance(mem_ready_pct);
    write_stall_q <= write_stall;
    snp_stall_driven = snp_stall;
    for (int d = 0; d < 4; d++) lnk_snp_ready[d] <= !snp_stall[d] && chance(snp_ready_pct);
    lnk_hom_rsp_ready <= chance(rsp_ready_pct) && !stray_hold;
  endtask

  assign mem_req_ready = mem_ready_rand && !(write_stall_q && mem_req_write);

  task automatic bench_clear();
    n_ser_base = n_ser;
    n_comp_base = n_comp;
    rq.delete();
    active.delete();
    for (int s = 0; s < 4; s++) begin
      src_rd_q[s].delete();
      src_wb_q[s].delete();
      rd_head_valid[s] = 0;
      wb_head_valid[s] = 0;
      for (int k = 0; k < 128; k++) rid_busy[s][k] = 0;
    end
    owner_of.delete();
    golden.delete();
    memory.delete();
    to_home.delete();
    err_exp.delete();
    mem_q.delete();
    lnk_busy = 0;
    mem_busy = 0;
    mem_req_held = 0;
    foreach (tag_busy[k]) tag_busy[k] = 0;
    lnk_hom_rd_valid <= '0;
    lnk_hom_wb_valid <= '0;
    lnk_hom_valid <= 1'b0;
    mem_rsp_valid <= 1'b0;
    lnk_snp_ready <= '0;
    lnk_hom_rsp_ready <= 1'b0;
    mem_ready_rand <= 1'b0;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // every request finished and every line released
  function automatic bit all_done();
    for (int s = 0; s < 4; s++) if (src_rd_q[s].size() || src_wb_q[s].size() || rd_head_valid[s] || wb_head_valid[s]) return 0;
    foreach (active[i]) if (!released(active[i])) return 0;
    return to_home.size() == 0 && mem_q.size() == 0 && !lnk_busy && !mem_busy;
  endfunction

  task automatic drain(int limit);
    longint start;
    start = cyc;
    while (!all_done()) begin
      @(posedge clk);
      if (cyc - start > limit) begin
        foreach (active[i]) begin
          int id;
          id = active[i];
          if (!released(id))
            fail("hang", $sformatf("%s stuck: phase %0d snooped %b answered %b mem_read %0d comp %0d ack %0d write %0d/%0d wbdata %0d",
                                   rs(id), rq[id].phase, rq[id].snooped, rq[id].answered, rq[id].mem_read,
                                   rq[id].comp_sent, rq[id].ack_delivered, rq[id].mem_write, rq[id].write_acked,
                                   rq[id].wbdata_delivered));
        end
        fail("hang", $sformatf("requests did not drain in %0d cycles", limit));
        return;
      end
    end
  endtask

  task automatic wait_init();
    rfa_init_done <= 1'b0;
    wait_cycles(urange(3, 12));
    @(negedge clk);
    rfa_init_done <= 1'b1;
  endtask

  `include "hom_tests.svh"
  `include "hom_tests_arrival.svh"

  initial begin
    forever begin
      @(posedge clk);
      tick();
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'hD1B54A32D192ED03 ^ (64'(seed) * 64'hBF58476D1CE4E5B9);
    if (rng_state == 0) rng_state = 1;
    void'(rnd());
    cyc = 0;
    errors = 0;
    gen_on = 0;
    gen_rate = 20;
    wb_pct = 25;
    own_pct = 35;
    dirty_pct = 25;
    hot_lines = 6;
    hot_pct = 30;
    max_out = 24;
    snp_delay_max = 30;
    ack_delay_max = 20;
    mem_lat_min = 2;
    mem_lat_max = 40;
    rsp_ready_pct = 75;
    snp_ready_pct = 75;
    snp_stall = '0;
    snp_stall_driven = '0;
    snp_bound = 0;
    mem_ready_pct = 75;
    cancel_pct = 25;
    write_stall = 0;
    hold_snoops = 0;
    hold_acks = 0;
    hold_write_acks = 0;
    hold_reads = 0;
    stray_pct = 0;
    line_base = 42'(rnd()) << 12;
    socket_id = 2'(urange(0, 3));
    rfa_init_done <= 1'b0;
    rst_n <= 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n <= 1'b1;
    wait_init();
    run_test(test_name);
    drain(20000);
    wait_cycles(20);
    if (n_req == 0 || n_comp + n_wbgo == 0) fail("vacuous", "no request completed");
    if (err_exp.size() > 0) fail("err", $sformatf("%0d stray messages never reported", err_exp.size()));
    if (n_ser - n_ser_base != n_comp - n_comp_base) fail("ser", $sformatf("%0d serialization points for %0d completions", n_ser - n_ser_base, n_comp - n_comp_base));
    if (errors == 0)
      $display("PASS %s seed=%0d requests=%0d reads=%0d writebacks=%0d ser=%0d snoops=%0d/%0d/%0d/%0d together=%0d dirty=%0d comps=%0d shared_grants=%0d wbgo=%0d cancelled=%0d mem_reads=%0d early_reads=%0d mem_writes=%0d line_handovers=%0d max_rd_trk=%0d max_wb_trk=%0d wb_taken_rd_full=%0d strays=%0d/%0d/%0d/%0d/%0d reports=%0d cycles=%0d",
               test_name, seed, n_req, n_rd, n_wb, n_ser, n_snp_dst[0], n_snp_dst[1], n_snp_dst[2], n_snp_dst[3],
               n_snp_together, n_snpdata, n_comp, n_comp_s, n_wbgo,
               n_wbdata_cancel, n_mem_rd, n_mem_early, n_mem_wr, n_conflict_wait, max_rd_busy, max_wb_busy, n_wb_taken_full, n_stray_kind[0], n_stray_kind[1],
               n_stray_kind[2], n_stray_kind[3], n_stray_kind[4], n_err, cyc);
    else begin
      foreach (err_kind[k]) $display("  %s: %0d", k, err_kind[k]);
      $display("FAIL %s seed=%0d errors=%0d requests=%0d comps=%0d cycles=%0d", test_name, seed, errors, n_req, n_comp, cyc);
      $fatal(1, "FAIL %s", test_name);
    end
    $finish;
  end

  initial begin
    wait (cyc >= WATCHDOG);
    $display("FAIL %s seed=%0d watchdog at cycle %0d comps=%0d", test_name, seed, cyc, n_comp);
    $fatal(1, "watchdog");
  end
endmodule
