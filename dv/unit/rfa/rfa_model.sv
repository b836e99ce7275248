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

  // set reservations, each for one waiting read tracker or for the sweep
  localparam int RSV_N = 4;

  typedef struct packed {
    logic valid;
    logic sweep;
    logic [9:0] key;
    logic [6:0] id;
  } rsv_t;

  rsv_t rsv[RSV_N];

  function automatic void rsv_clear();
    foreach (rsv[i]) rsv[i] = '0;
  endfunction

  function automatic int rsv_find(logic [9:0] key);
    foreach (rsv[i]) if (rsv[i].valid && rsv[i].key == key) return i;
    return -1;
  endfunction

  // a read is refused when its set is reserved for another waiter
  function automatic bit rsv_refuses(logic [9:0] key, logic [6:0] id);
    int i;
    i = rsv_find(key);
    return i >= 0 && (rsv[i].sweep || rsv[i].id != id);
  endfunction

  function automatic bit rsv_holds(logic [9:0] key, logic [6:0] id);
    int i;
    i = rsv_find(key);
    return i >= 0 && !rsv[i].sweep && rsv[i].id == id;
  endfunction

  // taken only when the set has none and one is free
  function automatic bit rsv_take(logic [9:0] key, bit sweep, logic [6:0] id);
    if (rsv_find(key) >= 0) return 0;
    foreach (rsv[i]) begin
      if (!rsv[i].valid) begin
        rsv[i].valid = 1'b1;
        rsv[i].sweep = sweep;
        rsv[i].key = key;
        rsv[i].id = sweep ? 7'd0 : id;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void rsv_release(logic [9:0] key);
    int i;
    i = rsv_find(key);
    if (i >= 0) rsv[i] = '0;
  endfunction

endpackage
