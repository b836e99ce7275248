/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package rfa_model_pkg;
  `include "aeg_defs.vh"

  typedef struct packed {
    logic [1:0]  st;
    logic [2:0]  shr;
    logic [63:0] pres;
    logic [25:0] tag;
  } entry_t;

  entry_t filt[AEG_BANKS][AEG_SETS][AEG_WAYS];

  // macro contents seen by the write spies, slot 3*bank+column
  logic [AEG_MACRO_W-1:0] shadow[12][AEG_SETS];
  bit shadow_written[12][AEG_SETS];
  string spy_path[$];

  function automatic int spy_register(string path);
    spy_path.push_back(path);
    return spy_path.size() - 1;
  endfunction

  function automatic void spy_write(int id, logic [7:0] row, logic [AEG_MACRO_W-1:0] data);
    if (id < 12) begin
      shadow[id][row] = data;
      shadow_written[id][row] = 1'b1;
    end
  endfunction

  function automatic void spy_clear();
    foreach (shadow_written[i, r]) shadow_written[i][r] = 1'b0;
  endfunction

  function automatic void filt_clear();
    foreach (filt[b, s, w]) filt[b][s][w] = '0;
  endfunction

  // address fields
  function automatic logic [41:0] line_addr(logic [25:0] tag, logic [7:0] set, logic [1:0] bank,
                                            logic [5:0] lidx);
    return {tag, set, bank, lidx};
  endfunction

  function automatic logic [1:0] la_bank(logic [41:0] la);
    return la[7:6];
  endfunction

  function automatic logic [7:0] la_set(logic [41:0] la);
    return la[15:8];
  endfunction

  function automatic logic [25:0] la_tag(logic [41:0] la);
    return la[41:16];
  endfunction

  function automatic logic [5:0] la_lidx(logic [41:0] la);
    return la[5:0];
  endfunction

  function automatic logic [35:0] la_region(logic [41:0] la);
    return la[41:6];
  endfunction

  function automatic logic [35:0] entry_region(entry_t e, logic [7:0] set, logic [1:0] bank);
    return {e.tag, set, bank};
  endfunction

  // sharer bit i names the i-th other socket in ascending order
  function automatic logic [3:0] shr_to_mask(logic [1:0] self, logic [2:0] shr);
    logic [3:0] mask;
    int k;
    mask = '0;
    k = 0;
    for (int s = 0; s < 4; s++) begin
      if (s != self) begin
        mask[s] = shr[k];
        k++;
      end
    end
    return mask;
  endfunction

  function automatic logic [2:0] mask_to_shr(logic [1:0] self, logic [3:0] mask);
    logic [2:0] shr;
    int k;
    shr = '0;
    k = 0;
    for (int s = 0; s < 4; s++) begin
      if (s != self) begin
        shr[k] = mask[s];
        k++;
      end
    end
    return shr;
  endfunction

  function automatic int popcount(logic [63:0] v);
    int n;
    n = 0;
    for (int i = 0; i < 64; i++) n += v[i];
    return n;
  endfunction

  function automatic int find_way(logic [41:0] la);
    for (int w = 0; w < AEG_WAYS; w++) begin
      entry_t e;
      e = filt[la_bank(la)][la_set(la)][w];
      if (e.st != AEG_RS_INV && e.tag == la_tag(la)) return w;
    end
    return -1;
  endfunction

  function automatic logic [3:0] others(logic [1:0] self, logic [3:0] members);
    logic [3:0] m;
    m = members;
    m[self] = 1'b0;
    return m;
  endfunction

  // snoop set of a read that hits, from the entry before the op
  function automatic logic [3:0] hit_sset(entry_t e, logic [1:0] self, logic filter_en,
                                          logic [3:0] members);
    if (!filter_en) return others(self, members);
    case (e.st)
      AEG_RS_UNK: return others(self, members);
      AEG_RS_SHD: return shr_to_mask(self, e.shr) & members & ~(4'b1 << self);
      AEG_RS_PRV: return 4'b0;
      default: return others(self, members);
    endcase
  endfunction

  // probe merge applied to one entry
  function automatic entry_t merge_entry(entry_t e, logic [1:0] self, logic [3:0] mset,
                                         logic [3:0] mpres, logic [3:0] mobs);
    logic [3:0] vec;
    vec = shr_to_mask(self, e.shr);
    for (int s = 0; s < 4; s++) begin
      if (s != self && mset[s]) begin
        if (mpres[s]) vec[s] = 1'b1;
        else if (!mobs[s]) vec[s] = 1'b0;
      end
    end
    e.shr = mask_to_shr(self, vec);
    e.st  = (e.shr == 3'b0) ? AEG_RS_PRV : AEG_RS_SHD;
    return e;
  endfunction

  // set reservations, each for one read tracker or for the sweep, and the
  // waiting reads and sweeps in arrival order (Filter entries, Set reservations)
  localparam int RSV_N = 4;
  localparam int WAIT_N = 112;
  // an overdue resolution holds new ops off (Filter entries, Passing on)
  localparam int RES_WAIT = 16;
  localparam int RES_BOUND = RES_WAIT + 5 + 3 * (RSV_N - 1);

  typedef struct packed {
    logic valid;
    logic pend;
    logic sweep;
    logic [9:0] key;
    logic [6:0] id;
    logic swait;
    logic slot;
    logic [31:0] swait_seq;
  } rsv_t;

  typedef struct packed {
    logic sweep;
    logic [6:0] id;
    logic [9:0] key;
  } rec_t;

  // the state now, and as it stood one, two and three cycles before
  rsv_t rsv[RSV_N];
  rec_t wq[$];
  rsv_t prev2_rsv[RSV_N];
  rec_t prev2_wq[$];
  rsv_t prev_rsv[RSV_N];
  rec_t prev_wq[$];
  rsv_t before_rsv[RSV_N];
  // the table before the last resolution, as the op then in p2 saw it
  rsv_t seen_rsv[RSV_N];
  rec_t before_wq[$];

  // record changes and reservation changes of the previous and this cycle
  bit last_quiet;
  bit last_rem;
  rec_t last_rem_rec;
  bit last_ins;
  bit last_quiet2;
  bit last_rem2;
  rec_t last_rem2_rec;
  bit last_ins2;
  bit cyc_rem;
  rec_t cyc_rem_rec;
  bit cyc_ins;
  bit cyc_table;
  bit cyc_op;
  int unsigned swait_count;

  // cycles the resolution of each entry has been due, and the hold of new
  // ops they cause
  int res_wait[RSV_N];
  bit res_due;
  int res_due_run;
  int n_hold_chain;
  int n_hold_undue;
  int hold_run;
  int hold_run_max;
  int res_due_max;
  bit res_hold;
  int n_res_hold;
  int n_slot_take;

  // what the last call changed, for the bench's counts
  bit ev_take;
  bit ev_release;
  bit ev_pass;
  bit ev_assign;
  bit ev_free;
  bit ev_ins;
  int ev_ahead;
  rec_t ev_rec;
  logic [9:0] ev_key;

  function automatic void rsv_clear();
    foreach (rsv[i]) rsv[i] = '0;
    wq.delete();
    foreach (prev_rsv[i]) prev_rsv[i] = '0;
    prev_wq.delete();
    foreach (prev2_rsv[i]) prev2_rsv[i] = '0;
    prev2_wq.delete();
    last_quiet2 = 0;
    last_rem2 = 0;
    last_ins2 = 0;
    foreach (before_rsv[i]) before_rsv[i] = '0;
    foreach (seen_rsv[i]) seen_rsv[i] = '0;
    before_wq.delete();
    last_quiet = 0;
    last_rem = 0;
    last_ins = 0;
    cyc_rem = 0;
    cyc_ins = 0;
    cyc_table = 0;
    swait_count = 0;
    foreach (res_wait[i]) res_wait[i] = 0;
    res_due = 0;
    res_due_run = 0;
    n_hold_chain = 0;
    n_hold_undue = 0;
    hold_run = 0;
    hold_run_max = 0;
    res_due_max = 0;
    res_hold = 0;
    n_res_hold = 0;
    n_slot_take = 0;
  endfunction

  function automatic int rsv_find(logic [9:0] key);
    foreach (rsv[i]) if (rsv[i].valid && rsv[i].key == key) return i;
    return -1;
  endfunction

  // a read is refused when its set is reserved and it is not the holder
  function automatic bit rsv_refuses(logic [9:0] key, logic [6:0] id);
    int i;
    i = rsv_find(key);
    return i >= 0 && (rsv[i].pend || rsv[i].sweep || rsv[i].id != id);
  endfunction

  // a resolution in the p2 cycle of a read is not seen by that read, and a
  // slot reservation refuses only the reads that miss
  function automatic bit rsv_refused_at_p2(logic [9:0] key, logic [6:0] id, bit miss);
    foreach (seen_rsv[i])
      if (seen_rsv[i].valid && seen_rsv[i].key == key)
        return (seen_rsv[i].pend || seen_rsv[i].sweep || seen_rsv[i].id != id) &&
            (seen_rsv[i].pend || !seen_rsv[i].slot || miss);
    return 0;
  endfunction

  function automatic bit rsv_holds(logic [9:0] key, logic [6:0] id);
    int i;
    i = rsv_find(key);
    return i >= 0 && !rsv[i].pend && !rsv[i].sweep && rsv[i].id == id;
  endfunction

  function automatic bit rsv_sweep_holds(logic [9:0] key);
    int i;
    i = rsv_find(key);
    return i >= 0 && !rsv[i].pend && rsv[i].sweep;
  endfunction

  // free slots are kept for the holder that has waited longest for one
  function automatic bit rsv_slot_bar(logic [9:0] key, bit own);
    int first;
    first = -1;
    foreach (rsv[i])
      if (rsv[i].valid && rsv[i].swait && (first < 0 || rsv[i].swait_seq < rsv[first].swait_seq)) first = i;
    if (first < 0) return 0;
    return !(own && rsv[first].key == key);
  endfunction

  function automatic bit rec_same(rec_t a, rec_t b);
    return a.sweep == b.sweep && (a.sweep ? a.key == b.key : a.id == b.id);
  endfunction

  function automatic int rec_find(rec_t r);
    foreach (wq[i]) if (rec_same(wq[i], r)) return i;
    return -1;
  endfunction

  function automatic void rec_remove(rec_t r);
    int i;
    i = rec_find(r);
    if (i >= 0) wq.delete(i);
  endfunction

  // oldest record of the set of entry e, and of a set without a reservation,
  // as the records stood three cycles before
  function automatic int pick_same(int e);
    if (!prev2_rsv[e].valid) return -1;
    foreach (prev2_wq[i]) if (prev2_wq[i].key == prev2_rsv[e].key) return i;
    return -1;
  endfunction

  function automatic int pick_any();
    foreach (prev2_wq[i]) begin
      bit cov;
      cov = 0;
      foreach (prev2_rsv[e]) if (prev2_rsv[e].valid && prev2_rsv[e].key == prev2_wq[i].key) cov = 1;
      if (!cov) return i;
    end
    return -1;
  endfunction

  function automatic int lowest_free();
    foreach (rsv[i]) if (!rsv[i].valid) return i;
    return -1;
  endfunction

  function automatic void rsv_tick_begin();
    before_rsv = rsv;
    before_wq = wq;
    cyc_rem = 0;
    cyc_ins = 0;
    cyc_table = 0;
    cyc_op = 0;
    ev_take = 0;
    ev_release = 0;
    ev_pass = 0;
    ev_assign = 0;
    ev_free = 0;
    ev_ins = 0;
  endfunction

  // the p3 outcome of a way or flush sweep or of a read
  function automatic void rsv_p3(bit is_swp, logic [6:0] id, logic [9:0] key, bit refused,
                                 bit retry_pinned, bit retry_slot, bit served, bit swp_pinned,
                                 bit slot_none);
    int e;
    int anyp;
    bit own;
    bit held;
    bit has_rec;
    bit rel;
    bit want_take;
    bit take;
    bit waiter;
    rec_t me;
    cyc_op = 1;
    me.sweep = is_swp;
    me.id = is_swp ? 7'd0 : id;
    me.key = key;
    e = rsv_find(key);
    held = e >= 0;
    own = is_swp ? rsv_sweep_holds(key) : rsv_holds(key, id);
    has_rec = rec_find(me) >= 0;
    anyp = pick_any();
    rel = own && (is_swp ? !swp_pinned : served);
    // a read short of a way or of a slot for its victim takes a reservation
    want_take = !held && (is_swp ? swp_pinned : (retry_pinned || retry_slot));
    // a record made in the two cycles before is not yet in the picks
    take = want_take && lowest_free() >= 0 && anyp < 0 && !last_ins && !last_ins2;
    waiter = !own && !take && (is_swp ? swp_pinned : (refused || retry_pinned || retry_slot));

    if (rel) begin
      int s;
      bit ok;
      s = pick_same(e);
      ok = s >= 0 && (anyp < 0 || s < anyp) && !(last_rem && rec_same(last_rem_rec, prev2_wq[s])) &&
          !(last_rem2 && rec_same(last_rem2_rec, prev2_wq[s]));
      ev_release = 1;
      ev_key = key;
      rsv[e].swait = 0;
      cyc_table = 1;
      if (ok) begin
        rsv[e].pend = 0;
        rsv[e].sweep = prev2_wq[s].sweep;
        rsv[e].id = prev2_wq[s].id;
        rec_remove(prev2_wq[s]);
        cyc_rem = 1;
        cyc_rem_rec = prev2_wq[s];
        ev_pass = 1;
        ev_rec = prev2_wq[s];
      end else rsv[e].pend = 1;
    end else if (own) begin
      bit cond;
      // a slot holder short of a way holds the set in full from now on
      if (!is_swp && retry_pinned) rsv[e].slot = 0;
      cond = is_swp ? (swp_pinned && slot_none) : retry_slot;
      if (cond && !rsv[e].swait) begin
        rsv[e].swait = 1;
        rsv[e].swait_seq = swait_count++;
      end else if (!cond) rsv[e].swait = 0;
    end

    if (take) begin
      int f;
      f = lowest_free();
      rsv[f] = '0;
      rsv[f].valid = 1;
      rsv[f].sweep = is_swp;
      rsv[f].key = key;
      rsv[f].id = id;
      // a take for want of a slot refuses only misses and starts a slot wait
      if (!is_swp && retry_slot) begin
        n_slot_take++;
        rsv[f].slot = 1;
        rsv[f].swait = 1;
        rsv[f].swait_seq = swait_count++;
      end
      cyc_table = 1;
      ev_take = 1;
      ev_key = key;
    end
    if (waiter && !has_rec) begin
      ev_ahead = wq.size();
      if (wq.size() < WAIT_N) wq.push_back(me);
      ev_ins = 1;
      cyc_ins = 1;
    end
    if (!own && has_rec && (take || served || (is_swp && !swp_pinned))) begin
      rec_remove(me);
      cyc_rem = 1;
      cyc_rem_rec = me;
    end
  endfunction

  // resolution of a pending or free reservation, in cycles without other changes
  function automatic void rsv_tick_end(bit p2_valid, logic [9:0] p2_key, bit p1_valid,
                                       logic [9:0] p1_key);
    bit due[RSV_N];
    bit go;
    int t;
    bit was_hold;
    go = 0;
    t = -1;
    foreach (before_rsv[i]) begin
      due[i] = (before_rsv[i].valid && before_rsv[i].pend) ||
          (!before_rsv[i].valid && pick_any() >= 0);
    end
    seen_rsv = rsv;
    // a read or an evicting sweep in p3 keeps the resolution off
    if (last_quiet && last_quiet2 && !cyc_op) begin
      int anyp;
      bit pend;
      anyp = pick_any();
      t = -1;
      foreach (rsv[i]) if (t < 0 && rsv[i].valid && rsv[i].pend) t = i;
      pend = t >= 0;
      if (!pend && anyp >= 0) t = lowest_free();
      if (t >= 0) begin
        int s;
        bit same;
        bit assign_want;
        logic [9:0] k;
        s = pend ? pick_same(t) : -1;
        same = s >= 0 && (anyp < 0 || s < anyp);
        assign_want = same || anyp >= 0;
        k = same ? rsv[t].key : (anyp >= 0 ? prev2_wq[anyp].key : 10'd0);
        if (!(assign_want && ((p2_valid && p2_key == k) || (p1_valid && p1_key == k)))) begin
          go = 1;
          cyc_table = 1;
          if (assign_want) begin
            rec_t w;
            bit keep_slot;
            keep_slot = same && rsv[t].slot;
            w = same ? prev2_wq[s] : prev2_wq[anyp];
            rsv[t] = '0;
            rsv[t].slot = keep_slot;
            rsv[t].valid = 1;
            rsv[t].sweep = w.sweep;
            rsv[t].key = k;
            rsv[t].id = w.id;
            rec_remove(w);
            cyc_rem = 1;
            cyc_rem_rec = w;
            ev_assign = 1;
            ev_rec = w;
          end else begin
            rsv[t] = '0;
            ev_free = 1;
          end
        end
      end
    end
    // the hold of the next cycle, and how long each resolution has waited
    was_hold = res_hold;
    res_due = 0;
    res_hold = 0;
    res_due_run = 0;
    foreach (res_wait[i]) begin
      if (due[i] && !(go && t == i)) begin
        res_due = 1;
        if (res_wait[i] >= RES_WAIT - 1) res_hold = 1;
        if (res_wait[i] < RES_BOUND + 1) res_wait[i]++;
      end else res_wait[i] = 0;
      if (res_wait[i] > res_due_run) res_due_run = res_wait[i];
    end
    if (res_due_run > res_due_max) res_due_max = res_due_run;
    if (res_hold) n_res_hold++;
    hold_run = res_hold ? hold_run + 1 : 0;
    if (hold_run > hold_run_max) hold_run_max = hold_run;
    if (was_hold && go && res_hold) n_hold_chain++;
    if (was_hold && !go && !res_hold) n_hold_undue++;
    last_quiet2 = last_quiet;
    last_rem2 = last_rem;
    last_rem2_rec = last_rem_rec;
    last_ins2 = last_ins;
    last_quiet = !cyc_rem && !cyc_ins && !cyc_table;
    last_rem = cyc_rem;
    last_ins = cyc_ins;
    last_rem_rec = cyc_rem_rec;
    prev2_rsv = prev_rsv;
    prev2_wq = prev_wq;
    prev_rsv = before_rsv;
    prev_wq = before_wq;
  endfunction

endpackage
