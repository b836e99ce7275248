/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_rfa;
  import rfa_model_pkg::*;

  localparam int CH_MRG = 0;
  localparam int CH_SNP = 1;
  localparam int CH_REQ = 2;
  localparam int CH_RPL = 3;
  localparam int CH_SWP = 4;
  localparam int CH_N = 5;
  localparam int SWEEP_LIMIT = 24;
  localparam int TRK_N = 128;
  localparam longint WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut ports
  logic [1:0] socket_id;
  logic rfa_init_done;
  logic cfg_filter_en;
  logic [7:0] cfg_way_mask;
  logic [3:0] cfg_members;
  logic cfg_epoch;

  logic rqt_req_op_valid, rfa_req_op_ready;
  logic [66:0] rqt_req_op;
  logic rqt_mrg_valid, rfa_mrg_ready;
  logic [66:0] rqt_mrg_op;
  logic rqt_rpl_valid, rfa_rpl_ready;
  logic [66:0] rqt_rpl_op;
  logic rqt_cancel_p1;
  logic snp_op_valid, rfa_snp_op_ready;
  logic [66:0] snp_op;
  logic biv_swp_valid, rfa_swp_ready;
  logic [66:0] biv_swp_op;

  logic rfa_qry_valid_p2;
  logic [3:0] rfa_qry_type_p2;
  logic [41:0] rfa_qry_addr_p2;
  logic [7:0] rqt_pin_mask_p2;
  logic [7:0] rqt_learn_mask_p2;
  logic rqt_line_busy_p2;
  logic rqt_region_busy_p2;
  logic biv_slot_hit_p2;
  logic [1:0] biv_slot_idx_p2;
  logic [63:0] biv_slot_pres_p2;
  logic [3:0] biv_free_mask;

  logic rqt_wake_valid;
  logic [1:0] rqt_wake_bank;
  logic [7:0] rqt_wake_set;
  logic biv_slot_freed;
  logic rfa_rsv_wake_valid;
  logic [1:0] rfa_rsv_wake_bank;
  logic [7:0] rfa_rsv_wake_set;
  logic rfa_rsv_wake_rd;
  logic [6:0] rfa_rsv_wake_id;

  logic [66:0] rfa_p3_op;
  logic [767:0] rfa_p3_row;
  logic [7:0] rfa_p3_hit;
  logic [7:0] rfa_p3_alloc;
  logic rfa_p3_filter_en;
  logic [3:0] rfa_p3_members;
  logic rfa_p3_line_busy;
  logic rfa_p3_region_busy;
  logic rfa_p3_slot_hit;
  logic [63:0] rfa_p3_slot_pres;
  logic [767:0] rse_row;
  logic rse_row_write;
  logic [3:0] rse_sset;
  logic rse_line_pres;
  logic rse_region_pres;
  logic rse_changed;

  logic rfa_res_valid;
  logic [3:0] rfa_res_type;
  logic [6:0] rfa_res_id;
  logic [41:0] rfa_res_addr;
  logic [1:0] rfa_res_soc;
  logic rfa_res_hit;
  logic [2:0] rfa_res_way;
  logic rfa_res_retry;
  logic rfa_res_park_slot;
  logic rfa_res_wake;
  logic [3:0] rfa_res_sset;
  logic [1:0] rfa_res_rstate;
  logic [3:0] rfa_res_rshr;
  logic rfa_res_epoch;
  logic rfa_res_filter_en;
  logic rfa_res_line_pres;
  logic rfa_res_region_pres;
  logic rfa_res_slot_hit;
  logic [1:0] rfa_res_slot;
  logic rfa_res_vic_valid;
  logic [1:0] rfa_res_vic_slot;
  logic [35:0] rfa_res_vic_region;
  logic [63:0] rfa_res_vic_pres;
  logic rfa_res_swp_pinned;

  aeg_rfa u_rfa (
      .clk(clk),
      .rst_n(rst_n),
      .socket_id(socket_id),
      .rfa_init_done(rfa_init_done),
      .cfg_filter_en(cfg_filter_en),
      .cfg_way_mask(cfg_way_mask),
      .cfg_members(cfg_members),
      .cfg_epoch(cfg_epoch),
      .rqt_mrg_valid(rqt_mrg_valid),
      .rfa_mrg_ready(rfa_mrg_ready),
      .rqt_mrg_op(rqt_mrg_op),
      .snp_op_valid(snp_op_valid),
      .rfa_snp_op_ready(rfa_snp_op_ready),
      .snp_op(snp_op),
      .rqt_req_op_valid(rqt_req_op_valid),
      .rfa_req_op_ready(rfa_req_op_ready),
      .rqt_req_op(rqt_req_op),
      .rqt_rpl_valid(rqt_rpl_valid),
      .rfa_rpl_ready(rfa_rpl_ready),
      .rqt_rpl_op(rqt_rpl_op),
      .biv_swp_valid(biv_swp_valid),
      .rfa_swp_ready(rfa_swp_ready),
      .biv_swp_op(biv_swp_op),
      .rqt_cancel_p1(rqt_cancel_p1),
      .rfa_qry_valid_p2(rfa_qry_valid_p2),
      .rfa_qry_type_p2(rfa_qry_type_p2),
      .rfa_qry_addr_p2(rfa_qry_addr_p2),
      .rqt_pin_mask_p2(rqt_pin_mask_p2),
      .rqt_learn_mask_p2(rqt_learn_mask_p2),
      .rqt_line_busy_p2(rqt_line_busy_p2),
      .rqt_region_busy_p2(rqt_region_busy_p2),
      .biv_slot_hit_p2(biv_slot_hit_p2),
      .biv_slot_idx_p2(biv_slot_idx_p2),
      .biv_slot_pres_p2(biv_slot_pres_p2),
      .biv_free_mask(biv_free_mask),
      .rqt_wake_valid(rqt_wake_valid),
      .rqt_wake_bank(rqt_wake_bank),
      .rqt_wake_set(rqt_wake_set),
      .biv_slot_freed(biv_slot_freed),
      .rfa_rsv_wake_valid(rfa_rsv_wake_valid),
      .rfa_rsv_wake_bank(rfa_rsv_wake_bank),
      .rfa_rsv_wake_set(rfa_rsv_wake_set),
      .rfa_rsv_wake_rd(rfa_rsv_wake_rd),
      .rfa_rsv_wake_id(rfa_rsv_wake_id),
      .rfa_p3_op(rfa_p3_op),
      .rfa_p3_row(rfa_p3_row),
      .rfa_p3_hit(rfa_p3_hit),
      .rfa_p3_alloc(rfa_p3_alloc),
      .rfa_p3_filter_en(rfa_p3_filter_en),
      .rfa_p3_members(rfa_p3_members),
      .rfa_p3_line_busy(rfa_p3_line_busy),
      .rfa_p3_region_busy(rfa_p3_region_busy),
      .rfa_p3_slot_hit(rfa_p3_slot_hit),
      .rfa_p3_slot_pres(rfa_p3_slot_pres),
      .rse_row(rse_row),
      .rse_row_write(rse_row_write),
      .rse_sset(rse_sset),
      .rse_line_pres(rse_line_pres),
      .rse_region_pres(rse_region_pres),
      .rse_changed(rse_changed),
      .rfa_res_valid(rfa_res_valid),
      .rfa_res_type(rfa_res_type),
      .rfa_res_id(rfa_res_id),
      .rfa_res_addr(rfa_res_addr),
      .rfa_res_soc(rfa_res_soc),
      .rfa_res_hit(rfa_res_hit),
      .rfa_res_way(rfa_res_way),
      .rfa_res_retry(rfa_res_retry),
      .rfa_res_park_slot(rfa_res_park_slot),
      .rfa_res_wake(rfa_res_wake),
      .rfa_res_sset(rfa_res_sset),
      .rfa_res_rstate(rfa_res_rstate),
      .rfa_res_rshr(rfa_res_rshr),
      .rfa_res_epoch(rfa_res_epoch),
      .rfa_res_filter_en(rfa_res_filter_en),
      .rfa_res_line_pres(rfa_res_line_pres),
      .rfa_res_region_pres(rfa_res_region_pres),
      .rfa_res_slot_hit(rfa_res_slot_hit),
      .rfa_res_slot(rfa_res_slot),
      .rfa_res_vic_valid(rfa_res_vic_valid),
      .rfa_res_vic_slot(rfa_res_vic_slot),
      .rfa_res_vic_region(rfa_res_vic_region),
      .rfa_res_vic_pres(rfa_res_vic_pres),
      .rfa_res_swp_pinned(rfa_res_swp_pinned)
  );

  aeg_rse u_rse (
      .socket_id(socket_id),
      .rfa_p3_op(rfa_p3_op),
      .rfa_p3_row(rfa_p3_row),
      .rfa_p3_hit(rfa_p3_hit),
      .rfa_p3_alloc(rfa_p3_alloc),
      .rfa_p3_filter_en(rfa_p3_filter_en),
      .rfa_p3_members(rfa_p3_members),
      .rfa_p3_line_busy(rfa_p3_line_busy),
      .rfa_p3_region_busy(rfa_p3_region_busy),
      .rfa_p3_slot_hit(rfa_p3_slot_hit),
      .rfa_p3_slot_pres(rfa_p3_slot_pres),
      .rse_row(rse_row),
      .rse_row_write(rse_row_write),
      .rse_sset(rse_sset),
      .rse_line_pres(rse_line_pres),
      .rse_region_pres(rse_region_pres),
      .rse_changed(rse_changed)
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

  // bench records
  typedef struct {
    int seq;
    int ch;
    logic [3:0] typ;
    logic [41:0] addr;
    logic [6:0] id;
    logic [1:0] soc;
    logic [3:0] mset;
    logic [3:0] mpres;
    logic [3:0] mobs;
    longint t_acc;
    logic filter_en;
    logic [7:0] way_mask;
    logic [3:0] members;
    logic epoch;
    bit cancelled;
    bit p2_seen;
    logic [7:0] pin;
    logic [7:0] learn;
    bit line_busy;
    bit region_busy;
    bit slot_hit;
    logic [1:0] slot_idx;
    logic [63:0] slot_pres;
    bit p3_seen;
    logic [3:0] free_eff;
    bit wake;
  } op_rec_t;

  typedef struct {
    bit done;
    bit cancelled;
    longint acc;
    logic hit;
    logic [2:0] way;
    logic retry;
    logic park;
    logic wake;
    logic [3:0] sset;
    logic [1:0] rstate;
    logic [3:0] rshr;
    logic line_pres;
    logic region_pres;
    logic slot_hit;
    logic [1:0] slot;
    logic vic_valid;
    logic [1:0] vic_slot;
    logic [35:0] vic_region;
    logic [63:0] vic_pres;
    logic swp_pinned;
  } res_t;

  typedef struct {
    logic [66:0] op;
    int seq;
    int after;
  } qent_t;

  typedef struct packed {
    logic valid;
    logic [41:0] line;
    logic [2:0] way;
    logic learn;
    logic merging;
  } trk_t;

  typedef struct packed {
    logic valid;
    logic [35:0] region;
    logic [63:0] pres;
  } slot_t;

  qent_t chq[CH_N][$];
  logic ch_valid[CH_N];
  logic [66:0] ch_op[CH_N];
  int ch_seq[CH_N];
  longint ch_wait_from[CH_N];
  // the same waits counted with the held cycles
  longint ch_wall_from[CH_N];
  int ch_wall_max;
  int ch_held_max;

  op_rec_t inflight[longint];
  res_t res_log[int];
  int next_seq;

  trk_t trk[TRK_N];
  trk_t trk_view[TRK_N];
  longint trk_end[TRK_N];
  slot_t slot[4];
  slot_t slot_view[4];
  longint slot_end[4];
  logic [3:0] free_mask_q;

  longint cyc;
  longint last_acc_cyc;
  longint prev_acc_cyc;
  logic [9:0] prev_acc_set;
  logic [9:0] last_acc_set;
  longint reset_rise_cyc;
  bit init_seen;
  bit in_reset;

  // knobs
  string test_name;
  int seed;
  int gap_pct;
  int cancel_pct;
  bit auto_retire;
  bit auto_free;
  int trk_life_max;
  int slot_life_max;
  bit gen_on;
  int gen_rate[CH_N];
  bit busy_mode;
  bit mode_toggle;
  bit way_toggle;
  int gen_sets;
  int gen_tags;
  logic [9:0] gen_set_list[8];
  bit swp_hold;
  logic [9:0] swp_hold_set;
  int swp_hold_seq;
  int trk_life_min;

  // re-entry of reads that got Retry or park, as the requester does it
  typedef struct {
    logic [66:0] op;
    logic [9:0] key;
    longint due;
    bit slot;
  } park_t;

  bit reenter;
  park_t parked[$];

  // starvation test: one id per outstanding read, waiting times and bounds
  bit starve_mode;
  bit starve_on;
  logic [9:0] starve_key;
  // more contended sets, one drawn per read when starve_key_n is set
  logic [9:0] starve_keys[8];
  int starve_key_n;
  // while a resolution is due, fresh reads refused by the other reservations
  bit res_press;
  // every served read of the starvation traffic is checked against the
  // waiting bound, with no records ahead when it had none
  bit wait_all;
  longint slots_busy_cycles;
  int n_slot_retry;
  int hot_tag[8];
  int hot_n;
  int hot_pct;
  int waiter_pm;
  int waiter_tag;
  bit id_busy[96];
  longint id_since[96];
  longint rsv_since[int];
  longint rsv_bound;
  int n_rsv_take;
  int n_rsv_release;
  int n_rsv_pass;
  int n_rsv_assign;
  int n_rsv_free;
  int n_slot_bar;
  longint wait_first[int];
  int wait_ahead[int];
  int wait_ahead_max;
  longint rec_wait_max;
  typedef struct {
    longint cycles;
    int ahead;
    int tag;
  } wait_t;
  wait_t wait_log[$];

  // figures of the waiting bound as this bench sets them: tracker life after
  // lookup, slot busy time, re-entry time and sweep revisit interval
  longint trk_start[TRK_N];
  longint slot_start[4];
  longint reenter_from[int];
  longint swp_res_cyc;
  longint fig_l;
  longint fig_b;
  longint fig_t;
  longint fig_v;
  int n_refused;
  longint rsv_hold_max;
  longint read_wait_max;
  int read_wait_tag;
  bit swp_drive;
  bit swp_wait;
  bit swp_done;
  longint swp_due;
  int swp_seq;
  logic [66:0] swp_op;
  int n_swp_visits;

  // checks and counts
  int errors;
  int err_kind[string];
  int n_res;
  int n_rd_hit;
  int n_rd_alloc;
  int n_retry;
  int n_park;
  int n_vic;
  int n_drop;
  int n_snp;
  int n_mrg;
  int n_evict;
  int n_swp;
  int n_sset;
  int n_wake;
  int n_cancel;
  int n_same_set_block;
  int n_rows_checked;
  int n_starve_max;
  int n_region_pres_alt;
  int n_learn_wait;
  int n_rsv_wake;

  // release wake the model expects in this cycle
  bit rsv_wake_exp;
  logic [9:0] rsv_wake_exp_key;
  bit rsv_wake_exp_rd;
  logic [6:0] rsv_wake_exp_id;
  longint rsv_wake_cyc[$];
  logic [9:0] rsv_wake_key[$];

  function automatic void fail(string kind, string msg);
    errors++;
    if (!err_kind.exists(kind)) err_kind[kind] = 0;
    err_kind[kind]++;
    if (err_kind[kind] <= 5) $display("ERROR cycle %0d [%s] %s", cyc, kind, msg);
  endfunction

  function automatic logic [66:0] mk_op(logic [3:0] typ, logic [41:0] addr, int id = 0, int soc = 0,
                                        logic [3:0] mset = 0, logic [3:0] mpres = 0,
                                        logic [3:0] mobs = 0);
    logic [66:0] op;
    op = '0;
    op[3:0] = typ;
    op[45:4] = addr;
    op[52:46] = 7'(id);
    op[54:53] = 2'(soc);
    op[58:55] = mset;
    op[62:59] = mpres;
    op[66:63] = mobs;
    return op;
  endfunction

  function automatic bit is_read(logic [3:0] t);
    return t == AEG_OP_RD_SHARED || t == AEG_OP_RD_OWN;
  endfunction

  function automatic bit is_evict(logic [3:0] t);
    return t == AEG_OP_EVICT_CLEAN || t == AEG_OP_WB_DIRTY;
  endfunction

  function automatic bit is_snoop(logic [3:0] t);
    return t == AEG_OP_SNP_SHARED || t == AEG_OP_SNP_INV;
  endfunction

  function automatic bit is_sweep(logic [3:0] t);
    return t == AEG_OP_SWP_WAY || t == AEG_OP_SWP_DEPART || t == AEG_OP_SWP_FLUSH;
  endfunction

  function automatic logic [9:0] set_key(logic [41:0] la);
    return la[15:6];
  endfunction

  // p2 answers: registered tracker and slot state plus the result on the bus
  always_comb begin
    logic [41:0] qa;
    rqt_pin_mask_p2 = '0;
    rqt_learn_mask_p2 = '0;
    rqt_line_busy_p2 = 1'b0;
    rqt_region_busy_p2 = 1'b0;
    biv_slot_hit_p2 = 1'b0;
    biv_slot_idx_p2 = '0;
    biv_slot_pres_p2 = '0;
    qa = rfa_qry_addr_p2;
    if (rfa_qry_valid_p2) begin
      for (int k = 0; k < TRK_N; k++) begin
        if (trk_view[k].valid) begin
          if (trk_view[k].line[15:6] == qa[15:6]) rqt_pin_mask_p2[trk_view[k].way] = 1'b1;
          // the result on the bus is left out here, the filter must add it
          if (trk_view[k].line[15:6] == qa[15:6] && trk_view[k].learn)
            rqt_learn_mask_p2[trk_view[k].way] = 1'b1;
          if (trk_view[k].line == qa) rqt_line_busy_p2 = 1'b1;
          if (trk_view[k].line[41:6] == qa[41:6]) rqt_region_busy_p2 = 1'b1;
        end
      end
      if (rfa_res_valid && is_read(rfa_res_type) && !rfa_res_retry && !rfa_res_park_slot) begin
        if (rfa_res_addr[15:6] == qa[15:6]) rqt_pin_mask_p2[rfa_res_way] = 1'b1;
        if (rfa_res_addr == qa) rqt_line_busy_p2 = 1'b1;
        if (rfa_res_addr[41:6] == qa[41:6]) rqt_region_busy_p2 = 1'b1;
      end
      for (int k = 0; k < 4; k++) begin
        if (slot_view[k].valid && slot_view[k].region == qa[41:6]) begin
          biv_slot_hit_p2 = 1'b1;
          biv_slot_idx_p2 = 2'(k);
          biv_slot_pres_p2 = slot_view[k].pres;
        end
      end
      if (rfa_res_valid && rfa_res_vic_valid && rfa_res_vic_region == qa[41:6]) begin
        biv_slot_hit_p2 = 1'b1;
        biv_slot_idx_p2 = rfa_res_vic_slot;
        biv_slot_pres_p2 = rfa_res_vic_pres;
      end
      if (rfa_res_valid && is_evict(rfa_res_type) && rfa_res_slot_hit && biv_slot_hit_p2 &&
          biv_slot_idx_p2 == rfa_res_slot && rfa_res_addr[41:6] == qa[41:6])
        biv_slot_pres_p2[rfa_res_addr[5:0]] = 1'b0;
    end
  end

  assign biv_free_mask = free_mask_q;
  assign rqt_mrg_valid = ch_valid[CH_MRG];
  assign rqt_mrg_op = ch_op[CH_MRG];
  assign snp_op_valid = ch_valid[CH_SNP];
  assign snp_op = ch_op[CH_SNP];
  assign rqt_req_op_valid = ch_valid[CH_REQ];
  assign rqt_req_op = ch_op[CH_REQ];
  assign rqt_rpl_valid = ch_valid[CH_RPL];
  assign rqt_rpl_op = ch_op[CH_RPL];
  assign biv_swp_valid = ch_valid[CH_SWP];
  assign biv_swp_op = ch_op[CH_SWP];

  function automatic logic ch_ready(int ch);
    case (ch)
      CH_MRG: return rfa_mrg_ready;
      CH_SNP: return rfa_snp_op_ready;
      CH_REQ: return rfa_req_op_ready;
      CH_RPL: return rfa_rpl_ready;
      default: return rfa_swp_ready;
    endcase
  endfunction

  // result checking against the model
  function automatic void chk(bit ok, string kind, string msg);
    if (!ok) fail(kind, msg);
  endfunction

  function automatic void check_result(op_rec_t r);
    res_t a;
    entry_t e;
    int h;
    bit refused;
    bit waiting;
    logic [1:0] b;
    logic [7:0] s;
    logic [5:0] li;
    logic [1:0] self;
    string tag;
    self = socket_id;
    b = la_bank(r.addr);
    s = la_set(r.addr);
    li = la_lidx(r.addr);
    h = find_way(r.addr);
    e = (h >= 0) ? filt[b][s][h] : '0;
    tag = $sformatf("seq=%0d type=%0d addr=%h acc=%0d", r.seq, r.typ, r.addr, r.t_acc);
    refused = is_read(r.typ) && rsv_refused_at_p2(set_key(r.addr), r.id, h < 0);
    // a filtered read that hits an Unknown entry while its learning tracker is outstanding
    waiting = is_read(r.typ) && !refused && h >= 0 && r.filter_en && e.st == AEG_RS_UNK &&
        r.learn[h];

    a.done = 1;
    a.cancelled = 0;
    a.acc = r.t_acc;
    a.hit = rfa_res_hit;
    a.way = rfa_res_way;
    a.retry = rfa_res_retry;
    a.park = rfa_res_park_slot;
    a.wake = rfa_res_wake;
    a.sset = rfa_res_sset;
    a.rstate = rfa_res_rstate;
    a.rshr = rfa_res_rshr;
    a.line_pres = rfa_res_line_pres;
    a.region_pres = rfa_res_region_pres;
    a.slot_hit = rfa_res_slot_hit;
    a.slot = rfa_res_slot;
    a.vic_valid = rfa_res_vic_valid;
    a.vic_slot = rfa_res_vic_slot;
    a.vic_region = rfa_res_vic_region;
    a.vic_pres = rfa_res_vic_pres;
    a.swp_pinned = rfa_res_swp_pinned;
    res_log[r.seq] = a;
    n_res++;

    // own fields and mode
    chk(rfa_res_type == r.typ, "res.type", $sformatf("%s got type %0d", tag, rfa_res_type));
    chk(rfa_res_addr == r.addr, "res.addr", $sformatf("%s got addr %h", tag, rfa_res_addr));
    if (!is_sweep(r.typ)) begin
      chk(rfa_res_id == r.id, "res.id", $sformatf("%s got id %0d exp %0d", tag, rfa_res_id, r.id));
      chk(rfa_res_soc == r.soc, "res.soc", $sformatf("%s got soc %0d", tag, rfa_res_soc));
    end
    chk(rfa_res_epoch == r.epoch, "res.epoch", $sformatf("%s got epoch %0d", tag, rfa_res_epoch));
    chk(rfa_res_filter_en == r.filter_en, "res.filter_en",
        $sformatf("%s got filter_en %0d", tag, rfa_res_filter_en));
    if (rfa_res_wake != r.wake)
      fail("res.wake", $sformatf("%s got wake %0d exp %0d (events %s)", tag, rfa_res_wake, r.wake, event_history(r)));
    if (r.wake) n_wake++;
    if (!r.p2_seen && !is_sweep(r.typ) && r.typ != AEG_OP_MERGE)
      fail("p2.query", $sformatf("%s no p2 search seen for the op", tag));

    if (!is_sweep(r.typ)) begin
      chk(rfa_res_hit == (h >= 0 && !refused && !waiting), "res.hit",
          $sformatf("%s got hit %0d exp %0d (refused %0d waiting %0d)", tag, rfa_res_hit,
                    h >= 0 && !refused && !waiting, refused, waiting));
      if (h >= 0 && !refused && !waiting)
        chk(rfa_res_way == 3'(h), "res.way", $sformatf("%s got way %0d exp %0d", tag, rfa_res_way, h));
      chk(rfa_res_rstate == ((h >= 0) ? e.st : AEG_RS_INV), "res.rstate",
          $sformatf("%s got rstate %0d exp %0d", tag, rfa_res_rstate, (h >= 0) ? e.st : AEG_RS_INV));
      chk(rfa_res_rshr == ((h >= 0) ? shr_to_mask(self, e.shr) : 4'b0), "res.rshr",
          $sformatf("%s got rshr %b exp %b", tag, rfa_res_rshr, (h >= 0) ? shr_to_mask(self, e.shr) : 4'b0));
      chk(rfa_res_slot_hit == r.slot_hit, "res.slot_hit",
          $sformatf("%s got slot_hit %0d exp %0d", tag, rfa_res_slot_hit, r.slot_hit));
      if (r.slot_hit)
        chk(rfa_res_slot == r.slot_idx, "res.slot", $sformatf("%s got slot %0d exp %0d", tag, rfa_res_slot, r.slot_idx));
    end
    if (!is_read(r.typ)) begin
      chk(!rfa_res_retry, "res.retry", $sformatf("%s retry on a non-read", tag));
      chk(!rfa_res_park_slot, "res.park_slot", $sformatf("%s park_slot on a non-read", tag));
    end
    if (!is_read(r.typ) && !(r.typ == AEG_OP_SWP_WAY || r.typ == AEG_OP_SWP_FLUSH))
      chk(!rfa_res_vic_valid, "res.vic", $sformatf("%s victim on an op that allocates nothing", tag));
    if (!is_sweep(r.typ))
      chk(!rfa_res_swp_pinned, "res.swp_pinned", $sformatf("%s swp_pinned on a non-sweep", tag));

    case (1'b1)
      is_read(r.typ): check_read(r, h, e, tag, refused, waiting);
      is_evict(r.typ): begin
        n_evict++;
        if (h >= 0) filt[b][s][h].pres[li] = 1'b0;
        else if (r.slot_hit && slot[r.slot_idx].valid && slot[r.slot_idx].region == la_region(r.addr))
          slot[r.slot_idx].pres[li] = 1'b0;
      end
      is_snoop(r.typ): begin
        logic lp, rp, rp_after;
        n_snp++;
        lp = ((h >= 0) && e.pres[li]) || (r.slot_hit && r.slot_pres[li]);
        rp = ((h >= 0) && (e.pres != 0)) || r.region_busy || r.slot_hit;
        chk(rfa_res_line_pres == lp, "res.line_pres",
            $sformatf("%s got line_pres %0d exp %0d", tag, rfa_res_line_pres, lp));
        if (h >= 0) begin
          if (r.soc != self) begin
            logic [3:0] m;
            m = shr_to_mask(self, filt[b][s][h].shr);
            m[r.soc] = 1'b1;
            filt[b][s][h].shr = mask_to_shr(self, m);
          end
          if (filt[b][s][h].st == AEG_RS_PRV) filt[b][s][h].st = AEG_RS_SHD;
          if (r.typ == AEG_OP_SNP_INV && !r.line_busy) filt[b][s][h].pres[li] = 1'b0;
        end
        // a SnpInv that clears the last line may report the region before or after the clear
        rp_after = ((h >= 0) && (filt[b][s][h].pres != 0)) || r.region_busy || r.slot_hit;
        if (rfa_res_region_pres != rp) begin
          if (rfa_res_region_pres == rp_after) n_region_pres_alt++;
          else
            fail("res.region_pres", $sformatf("%s got region_pres %0d exp %0d", tag, rfa_res_region_pres, rp));
        end
      end
      r.typ == AEG_OP_MERGE: begin
        n_mrg++;
        if (h >= 0) filt[b][s][h] = merge_entry(filt[b][s][h], self, r.mset, r.mpres, r.mobs);
        if (starve_mode && trk[r.id].valid && trk[r.id].merging) trk_end[r.id] = cyc;
      end
      default: check_sweep(r, tag);
    endcase
  endfunction

  function automatic void check_read(op_rec_t r, int h, entry_t e, string tag, bit refused,
                                     bit waiting);
    logic [1:0] b;
    logic [7:0] s;
    logic [5:0] li;
    logic [1:0] self;
    logic [7:0] cand;
    int min_cnt;
    bit has_inv;
    bit exp_retry;
    logic [3:0] free;
    self = socket_id;
    b = la_bank(r.addr);
    s = la_set(r.addr);
    li = la_lidx(r.addr);

    if (refused) begin
      n_refused++;
      chk(rfa_res_retry && !rfa_res_park_slot, "read.refused",
          $sformatf("%s set reserved for another waiter, got retry %0d park %0d hit %0d", tag,
                    rfa_res_retry, rfa_res_park_slot, rfa_res_hit));
      chk(!rfa_res_vic_valid, "read.refused", $sformatf("%s refused read moved a victim", tag));
      rsv_read(r, 1, 0, 0, 0);
      note_wait(r, 0);
      return;
    end

    if (waiting) begin
      n_learn_wait++;
      chk(rfa_res_retry && !rfa_res_park_slot, "read.learn_wait",
          $sformatf("%s hit Unknown way %0d while learning (mask %b), got retry %0d park %0d", tag, h,
                    r.learn, rfa_res_retry, rfa_res_park_slot));
      chk(!rfa_res_vic_valid, "read.learn_wait", $sformatf("%s waiting read moved a victim", tag));
      rsv_read(r, 0, 0, 0, 0);
      note_wait(r, 0);
      return;
    end

    if (h >= 0) begin
      n_rd_hit++;
      chk(!rfa_res_retry && !rfa_res_park_slot, "read.hit", $sformatf("%s hit with retry or park", tag));
      chk(!rfa_res_vic_valid, "read.hit", $sformatf("%s hit with a victim", tag));
      chk(rfa_res_sset == hit_sset(e, self, r.filter_en, r.members), "read.sset",
          $sformatf("%s got sset %b exp %b (state %0d shr %b)", tag, rfa_res_sset,
                    hit_sset(e, self, r.filter_en, r.members), e.st, e.shr));
      n_sset++;
      filt[b][s][h].pres[li] = 1'b1;
      add_tracker(r.addr, 3'(h), e.st == AEG_RS_UNK);
      rsv_read(r, 0, 0, 0, 1);
      note_served(r);
      return;
    end

    if (r.slot_hit) begin
      n_park++;
      chk(rfa_res_park_slot && !rfa_res_retry, "read.park",
          $sformatf("%s region held by slot %0d, got park %0d retry %0d", tag, r.slot_idx,
                    rfa_res_park_slot, rfa_res_retry));
      chk(!rfa_res_vic_valid, "read.park", $sformatf("%s parked read moved a victim", tag));
      rsv_read(r, 0, 0, 0, 0);
      note_wait(r, 1);
      return;
    end
    chk(!rfa_res_park_slot, "read.park", $sformatf("%s park_slot without a slot", tag));

    // replacement rules, with the free slots kept for the first holder waiting for one
    free = rsv_slot_bar(set_key(r.addr), rsv_holds(set_key(r.addr), r.id)) ? 4'b0 : r.free_eff;
    cand = r.way_mask & ~r.pin;
    has_inv = 0;
    min_cnt = 65;
    for (int w = 0; w < 8; w++) begin
      if (cand[w]) begin
        if (filt[b][s][w].st == AEG_RS_INV) has_inv = 1;
        else if (popcount(filt[b][s][w].pres) < min_cnt) min_cnt = popcount(filt[b][s][w].pres);
      end
    end
    exp_retry = (cand == 0) || (!has_inv && min_cnt > 0 && free == 0);
    if (exp_retry) begin
      n_retry++;
      chk(rfa_res_retry, "read.retry",
          $sformatf("%s expected Retry (cand %b free %b), got way %0d", tag, cand, free, rfa_res_way));
      chk(!rfa_res_vic_valid, "read.retry", $sformatf("%s retry with a victim", tag));
      if (cand != 0 && free == 0 && r.free_eff != 0) n_slot_bar++;
      rsv_read(r, 0, cand == 0, cand != 0, 0);
      note_wait(r, 0);
      return;
    end
    if (rfa_res_retry) begin
      fail("read.retry", $sformatf("%s unexpected Retry (cand %b inv %0d min %0d free %b pin %b mask %b)",
                                   tag, cand, has_inv, min_cnt, free, r.pin, r.way_mask));
      n_retry++;
      rsv_read(r, 0, 0, 0, 0);
      note_wait(r, 0);
      return;
    end

    n_rd_alloc++;
    chk(rfa_res_sset == others(self, r.members), "read.sset", $sformatf("%s miss got sset %b exp %b", tag, rfa_res_sset, others(self, r.members)));
    n_sset++;
    begin
      int w;
      entry_t v;
      w = rfa_res_way;
      v = filt[b][s][w];
      if (!cand[w]) fail("read.victim", $sformatf("%s way %0d not an active unpinned way (cand %b)", tag, w, cand));
      else if (has_inv && v.st != AEG_RS_INV)
        fail("read.victim", $sformatf("%s way %0d valid while an Invalid candidate exists", tag, w));
      else if (!has_inv && popcount(v.pres) != min_cnt)
        fail("read.victim", $sformatf("%s way %0d has %0d lines, fewest is %0d", tag, w, popcount(v.pres), min_cnt));
      if (v.st != AEG_RS_INV && v.pres != 0) begin
        n_vic++;
        if (!rfa_res_vic_valid) fail("read.victim", $sformatf("%s victim with lines not moved to a slot", tag));
        else begin
          chk(free[rfa_res_vic_slot], "read.vic_slot",
              $sformatf("%s victim slot %0d not free (free %b)", tag, rfa_res_vic_slot, free));
          chk(rfa_res_vic_region == entry_region(v, s, b), "read.vic_region",
              $sformatf("%s vic region %h exp %h", tag, rfa_res_vic_region, entry_region(v, s, b)));
          chk(rfa_res_vic_pres == v.pres, "read.vic_pres",
              $sformatf("%s vic pres %h exp %h", tag, rfa_res_vic_pres, v.pres));
          slot[rfa_res_vic_slot].valid = 1'b1;
          slot[rfa_res_vic_slot].region = entry_region(v, s, b);
          slot[rfa_res_vic_slot].pres = v.pres;
          slot_end[rfa_res_vic_slot] = auto_free ? cyc + urange(4, slot_life_max) : -1;
          slot_start[rfa_res_vic_slot] = cyc;
        end
      end else begin
        if (v.st != AEG_RS_INV) n_drop++;
        chk(!rfa_res_vic_valid, "read.victim", $sformatf("%s victim without lines moved to a slot", tag));
      end
      filt[b][s][w] = '0;
      filt[b][s][w].st = AEG_RS_UNK;
      filt[b][s][w].tag = la_tag(r.addr);
      filt[b][s][w].pres[li] = 1'b1;
      add_tracker(r.addr, 3'(w), 1'b1);
      rsv_read(r, 0, 0, 0, 1);
      note_served(r);
    end
  endfunction

  // reservation changes of the model, with holding times and waiting times
  function automatic void rsv_read(op_rec_t r, bit refused, bit pinned, bit slot, bit served);
    if (slot && !rsv_holds(set_key(r.addr), r.id)) n_slot_retry++;
    rsv_p3(0, r.id, set_key(r.addr), refused, pinned, slot, served, 0, 0);
    rsv_note(r.id, 0);
  endfunction

  function automatic void rsv_note(logic [6:0] id, bit sweep);
    if (ev_take) begin
      n_rsv_take++;
      rsv_since[int'(ev_key)] = cyc;
    end
    if (ev_release) begin
      longint held;
      n_rsv_release++;
      rsv_wake_exp = 1;
      rsv_wake_exp_key = ev_key;
      rsv_wake_exp_rd = ev_pass && !ev_rec.sweep;
      rsv_wake_exp_id = ev_pass ? ev_rec.id : 7'd0;
      if (rsv_since.exists(int'(ev_key))) begin
        held = cyc - rsv_since[int'(ev_key)];
        if (held > rsv_hold_max) rsv_hold_max = held;
        rsv_since.delete(int'(ev_key));
      end
    end
    if (ev_pass) begin
      n_rsv_pass++;
      rsv_since[int'(ev_key)] = cyc;
    end
    if (ev_ins && !sweep) begin
      wait_first[int'(id)] = cyc;
      wait_ahead[int'(id)] = ev_ahead;
      if (ev_ahead > wait_ahead_max) wait_ahead_max = ev_ahead;
    end
  endfunction

  // resolution of pending and free reservations at the end of the cycle
  function automatic void rsv_resolve();
    bit p2_valid;
    logic [9:0] p2_key;
    bit p1_valid;
    logic [9:0] p1_key;
    p2_valid = inflight.exists(cyc - 3) && !inflight[cyc - 3].cancelled;
    p2_key = p2_valid ? inflight[cyc - 3].addr[15:6] : 10'd0;
    // the op in p1 counts even when it is cancelled there
    p1_valid = inflight.exists(cyc - 2);
    p1_key = p1_valid ? inflight[cyc - 2].addr[15:6] : 10'd0;
    rsv_tick_end(p2_valid, p2_key, p1_valid, p1_key);
    if (res_due_run > RES_BOUND)
      fail("rsv.resolve_bound", $sformatf("a resolution due for %0d cycles, bound %0d", res_due_run, RES_BOUND));
    if (hold_run > RES_BOUND - RES_WAIT + 1)
      fail("rsv.hold_bound", $sformatf("pipeline held for %0d cycles, bound %0d", hold_run, RES_BOUND - RES_WAIT + 1));
    if (ev_assign) begin
      n_rsv_assign++;
      rsv_wake_exp = 1;
      rsv_wake_exp_key = ev_rec.key;
      rsv_wake_exp_rd = !ev_rec.sweep;
      rsv_wake_exp_id = ev_rec.id;
      rsv_since[int'(ev_rec.key)] = cyc;
    end
    if (ev_free) n_rsv_free++;
  endfunction

  // a read that hit or allocated
  function automatic void note_served(op_rec_t r);
    if (wait_first.exists(int'(r.id))) begin
      longint w;
      w = cyc - wait_first[int'(r.id)];
      wait_log.push_back('{w, wait_ahead[int'(r.id)], la_tag(r.addr)});
      if (w > rec_wait_max) rec_wait_max = w;
      wait_first.delete(int'(r.id));
      wait_ahead.delete(int'(r.id));
    end else if (wait_all && starve_mode && id_busy[r.id]) begin
      wait_log.push_back('{cyc - id_since[r.id], 0, la_tag(r.addr)});
    end
    if (starve_mode && id_busy[r.id]) begin
      if (cyc - id_since[r.id] > read_wait_max) begin
        read_wait_max = cyc - id_since[r.id];
        read_wait_tag = la_tag(r.addr);
      end
      id_busy[r.id] = 0;
    end
  endfunction

  // a read that must wait re-enters on a wake event of its set, a slot
  // release, or after 128 to 256 cycles, and at once if an event came in flight
  function automatic void note_wait(op_rec_t r, bit slot_park);
    park_t p;
    if (starve_mode) reenter_from[int'(r.id)] = cyc;
    if (!reenter) return;
    if (!starve_mode && parked.size() >= 64 && !rsv_holds(set_key(r.addr), r.id)) return;
    p.op = mk_op(r.typ, r.addr, r.id, r.soc);
    p.key = set_key(r.addr);
    p.due = r.wake ? cyc : cyc + urange(128, 256);
    p.slot = slot_park;
    parked.push_back(p);
  endfunction

  function automatic void check_sweep(op_rec_t r, string tag);
    logic [1:0] b;
    logic [7:0] s;
    logic [1:0] self;
    bit pinned_any;
    int movers;
    int mover;
    logic [3:0] free;
    self = socket_id;
    b = la_bank(r.addr);
    s = la_set(r.addr);
    n_swp++;
    if (r.typ == AEG_OP_SWP_DEPART) begin
      for (int w = 0; w < 8; w++) begin
        if (filt[b][s][w].st != AEG_RS_INV) begin
          logic [3:0] m;
          m = shr_to_mask(self, filt[b][s][w].shr);
          m[r.soc] = 1'b0;
          filt[b][s][w].shr = mask_to_shr(self, m);
          if (filt[b][s][w].st == AEG_RS_SHD && filt[b][s][w].shr == 0) filt[b][s][w].st = AEG_RS_PRV;
        end
      end
      chk(!rfa_res_vic_valid, "swp.depart", $sformatf("%s departure sweep moved a victim", tag));
      if (r.pin == 0) chk(!rfa_res_swp_pinned, "swp.depart", $sformatf("%s swp_pinned with no pin", tag));
      return;
    end
    free = rsv_slot_bar(set_key(r.addr), rsv_sweep_holds(set_key(r.addr))) ? 4'b0 : r.free_eff;
    pinned_any = 0;
    movers = 0;
    mover = -1;
    for (int w = 0; w < 8; w++) begin
      entry_t v;
      v = filt[b][s][w];
      if (v.st != AEG_RS_INV && (r.typ == AEG_OP_SWP_FLUSH || !r.way_mask[w])) begin
        if (r.pin[w]) pinned_any = 1;
        else if (v.pres == 0) filt[b][s][w] = '0;
        else begin
          movers++;
          mover = w;
        end
      end
    end
    if (movers > 1) fail("model", $sformatf("%s sweep with %0d victims is not predictable", tag, movers));
    if (movers == 1 && free != 0) begin
      entry_t v;
      v = filt[b][s][mover];
      if (!rfa_res_vic_valid) fail("swp.victim", $sformatf("%s sweep victim in way %0d not moved", tag, mover));
      else begin
        chk(free[rfa_res_vic_slot], "swp.vic_slot", $sformatf("%s victim slot %0d not free", tag, rfa_res_vic_slot));
        chk(rfa_res_vic_region == entry_region(v, s, b), "swp.vic_region",
            $sformatf("%s vic region %h exp %h", tag, rfa_res_vic_region, entry_region(v, s, b)));
        chk(rfa_res_vic_pres == v.pres, "swp.vic_pres", $sformatf("%s vic pres mismatch", tag));
        slot[rfa_res_vic_slot].valid = 1'b1;
        slot[rfa_res_vic_slot].region = entry_region(v, s, b);
        slot[rfa_res_vic_slot].pres = v.pres;
        slot_end[rfa_res_vic_slot] = auto_free ? cyc + urange(4, slot_life_max) : -1;
        slot_start[rfa_res_vic_slot] = cyc;
        n_vic++;
      end
      filt[b][s][mover] = '0;
    end else begin
      chk(!rfa_res_vic_valid, "swp.victim", $sformatf("%s sweep moved an unexpected victim", tag));
      if (movers == 1) pinned_any = 1;
    end
    chk(rfa_res_swp_pinned == pinned_any, "swp.pinned",
        $sformatf("%s got swp_pinned %0d exp %0d (pin %b)", tag, rfa_res_swp_pinned, pinned_any, r.pin));
    rsv_p3(1, r.id, set_key(r.addr), 0, 0, 0, 0, pinned_any, free == 0);
    rsv_note(r.id, 1);
    if (swp_drive && r.seq == swp_seq) begin
      n_swp_visits++;
      swp_res_cyc = cyc;
      swp_wait = 0;
      if (pinned_any) swp_due = cyc + 32;
      else begin
        swp_done = 1;
        swp_drive = 0;
      end
    end
  endfunction

  function automatic void add_tracker(logic [41:0] line, logic [2:0] way, bit learn);
    // the op two behind this one sees the new tracker only through the result bus
    if (inflight.exists(cyc - 2) && learn && inflight[cyc - 2].addr[15:6] == line[15:6])
      inflight[cyc - 2].learn[way] = 1'b1;
    for (int k = 0; k < TRK_N; k++) begin
      if (!trk[k].valid) begin
        trk[k].valid = 1'b1;
        trk[k].line = line;
        trk[k].way = way;
        trk[k].learn = learn;
        trk[k].merging = 1'b0;
        trk_end[k] = auto_retire ? cyc + urange(trk_life_min, trk_life_max) : -1;
        trk_start[k] = cyc;
        return;
      end
    end
    fail("bench", "tracker table full");
  endfunction

  // wake events of the last cycles, for messages
  longint ev_cyc[$];
  string ev_txt[$];

  function automatic string event_history(op_rec_t r);
    string t;
    t = "";
    foreach (ev_cyc[i])
      if (ev_cyc[i] >= r.t_acc - 4 && ev_cyc[i] <= r.t_acc + 5)
        t = {t, $sformatf(" %s@%0d", ev_txt[i], ev_cyc[i] - r.t_acc)};
    return t;
  endfunction

  // one bench cycle, sampled at the rising edge that ends cycle cyc
  bit wake_drive;
  int wake_trk;
  logic [9:0] wake_drive_set;
  bit freed_drive;
  int freed_slot_drive;

  task automatic tick();
    op_rec_t r;
    int n_hs;
    int hs_ch;

    if (!rst_n) begin
      if (in_reset && (rfa_mrg_ready || rfa_snp_op_ready || rfa_req_op_ready || rfa_rpl_ready || rfa_swp_ready))
        fail("reset", "ready high in reset");
      if (in_reset && (rfa_res_valid || rfa_init_done || rfa_rsv_wake_valid))
        fail("reset", "result, release wake or init_done high in reset");
      in_reset = 1;
      init_seen = 0;
      foreach (ch_valid[c]) begin
        ch_valid[c] <= 1'b0;
        ch_wait_from[c] = -1;
      end
      inflight.delete();
      foreach (trk[k]) trk[k] = '0;
      foreach (slot[k]) slot[k] = '0;
      rqt_cancel_p1 <= 1'b0;
      rqt_wake_valid <= 1'b0;
      biv_slot_freed <= 1'b0;
      free_mask_q <= 4'hF;
      foreach (trk[k]) trk_view[k] <= '0;
      foreach (slot[k]) slot_view[k] <= '0;
      filt_clear();
      rsv_clear();
      rsv_since.delete();
      wait_first.delete();
      wait_ahead.delete();
      parked.delete();
      last_acc_cyc = -10;
      cyc++;
      return;
    end
    if (in_reset) begin
      in_reset = 0;
      reset_rise_cyc = cyc;
      spy_clear();
    end

    // initialization walk
    if (!init_seen) begin
      if (rfa_init_done) begin
        longint walk;
        walk = cyc - reset_rise_cyc;
        init_seen = 1;
        if (walk < AEG_INIT_CYCLES || walk > AEG_INIT_CYCLES + 4)
          fail("init", $sformatf("rfa_init_done after %0d cycles, walk is %0d", walk, AEG_INIT_CYCLES));
      end else begin
        if (rfa_mrg_ready || rfa_snp_op_ready || rfa_req_op_ready || rfa_rpl_ready || rfa_swp_ready)
          fail("init", "ready high before rfa_init_done");
        if (rfa_res_valid) fail("init", "result valid during the initialization walk");
      end
    end else if (!rfa_init_done) fail("init", "rfa_init_done fell");

    // cancel in p1
    if (inflight.exists(cyc - 1) && inflight[cyc - 1].ch == CH_REQ && rqt_cancel_p1) begin
      inflight[cyc - 1].cancelled = 1;
      n_cancel++;
    end

    // p2 searches
    if (inflight.exists(cyc - 2) && !inflight[cyc - 2].cancelled) begin
      r = inflight[cyc - 2];
      if (rfa_qry_valid_p2) begin
        bit addr_ok;
        addr_ok = is_sweep(r.typ) ? (rfa_qry_addr_p2[15:6] == r.addr[15:6]) : (rfa_qry_addr_p2 == r.addr);
        if (!addr_ok || rfa_qry_type_p2 != r.typ)
          fail("p2.query", $sformatf("seq=%0d p2 query addr %h type %0d, op addr %h type %0d", r.seq,
                                     rfa_qry_addr_p2, rfa_qry_type_p2, r.addr, r.typ));
        r.p2_seen = 1;
        r.pin = rqt_pin_mask_p2;
        r.learn = rqt_learn_mask_p2;
        r.line_busy = rqt_line_busy_p2;
        r.region_busy = rqt_region_busy_p2;
        r.slot_hit = biv_slot_hit_p2;
        r.slot_idx = biv_slot_idx_p2;
        r.slot_pres = biv_slot_pres_p2;
      end
      inflight[cyc - 2] = r;
    end else if (rfa_qry_valid_p2 && !inflight.exists(cyc - 2))
      fail("p2.query", "p2 query with no op in p2");

    // p3 free slots
    if (inflight.exists(cyc - 3)) begin
      logic [3:0] f;
      f = biv_free_mask;
      if (rfa_res_valid && rfa_res_vic_valid) f[rfa_res_vic_slot] = 1'b0;
      inflight[cyc - 3].free_eff = f;
      inflight[cyc - 3].p3_seen = 1;
    end

    if (rqt_wake_valid) begin
      ev_cyc.push_back(cyc);
      ev_txt.push_back($sformatf("retire(%h)", {rqt_wake_set, rqt_wake_bank}));
    end
    if (biv_slot_freed) begin
      ev_cyc.push_back(cyc);
      ev_txt.push_back("slot_freed");
    end
    while (ev_cyc.size() > 0 && ev_cyc[0] < cyc - 12) begin
      void'(ev_cyc.pop_front());
      void'(ev_txt.pop_front());
    end

    // wake events while in flight
    for (longint t = cyc - 3; t <= cyc; t++) begin
      if (inflight.exists(t)) begin
        if (biv_slot_freed || (rqt_wake_valid && {rqt_wake_set, rqt_wake_bank} == inflight[t].addr[15:6]))
          inflight[t].wake = 1;
      end
    end

    // result bus
    rsv_wake_exp = 0;
    rsv_tick_begin();
    if (rfa_res_valid) begin
      if (!inflight.exists(cyc - 4)) fail("res.timing", $sformatf("result with no op accepted 4 cycles before (addr %h)", rfa_res_addr));
      else if (inflight[cyc - 4].cancelled) fail("res.cancel", $sformatf("seq=%0d cancelled op has a result", inflight[cyc - 4].seq));
      else check_result(inflight[cyc - 4]);
    end else if (inflight.exists(cyc - 4) && !inflight[cyc - 4].cancelled) begin
      fail("res.timing", $sformatf("seq=%0d accepted at %0d has no result in cycle %0d", inflight[cyc - 4].seq, cyc - 4, cyc));
    end
    if (inflight.exists(cyc - 4)) begin
      if (inflight[cyc - 4].cancelled) begin
        res_log[inflight[cyc - 4].seq].done = 1;
        res_log[inflight[cyc - 4].seq].cancelled = 1;
      end
      inflight.delete(cyc - 4);
    end

    // a released reservation wakes its set in the result cycle of the op that released it
    rsv_resolve();
    if (rfa_rsv_wake_valid) begin
      n_rsv_wake++;
      rsv_wake_cyc.push_back(cyc);
      rsv_wake_key.push_back({rfa_rsv_wake_set, rfa_rsv_wake_bank});
      ev_cyc.push_back(cyc);
      ev_txt.push_back($sformatf("release(%h)", {rfa_rsv_wake_set, rfa_rsv_wake_bank}));
    end
    if (rfa_rsv_wake_valid != rsv_wake_exp ||
        (rsv_wake_exp && ({rfa_rsv_wake_set, rfa_rsv_wake_bank} != rsv_wake_exp_key ||
                          rfa_rsv_wake_rd != rsv_wake_exp_rd ||
                          (rsv_wake_exp_rd && rfa_rsv_wake_id != rsv_wake_exp_id))))
      fail("rsv_wake", $sformatf("release wake %0d set %h read %0d id %0d, model %0d set %h read %0d id %0d",
                                 rfa_rsv_wake_valid, {rfa_rsv_wake_set, rfa_rsv_wake_bank}, rfa_rsv_wake_rd,
                                 rfa_rsv_wake_id, rsv_wake_exp, rsv_wake_exp_key, rsv_wake_exp_rd, rsv_wake_exp_id));
    if (rsv_wake_exp) begin
      for (longint t = cyc - 3; t < cyc; t++)
        if (inflight.exists(t) && inflight[t].addr[15:6] == rsv_wake_exp_key) inflight[t].wake = 1;
    end

    // handshakes
    prev_acc_cyc = last_acc_cyc;
    prev_acc_set = last_acc_set;
    n_hs = 0;
    hs_ch = -1;
    for (int c = 0; c < CH_N; c++) begin
      if (ch_valid[c] && ch_ready(c)) begin
        n_hs++;
        hs_ch = c;
      end
    end
    if (n_hs > 1) fail("arb", $sformatf("%0d ops accepted in one cycle", n_hs));
    if (n_hs >= 1 && res_hold) fail("rsv.hold", "op accepted while an overdue resolution holds the pipeline");
    if (n_hs >= 1 && !init_seen) fail("init", "op accepted before rfa_init_done");
    if (hs_ch >= 0) begin
      logic [66:0] op;
      op = ch_op[hs_ch];
      if (last_acc_cyc == cyc - 1 && last_acc_set == op[19:10])
        fail("same_set", $sformatf("ops to bank/set %h accepted in cycles %0d and %0d", op[19:10], cyc - 1, cyc));
      r = '{default: 0};
      r.seq = ch_seq[hs_ch];
      r.ch = hs_ch;
      r.typ = op[3:0];
      r.addr = op[45:4];
      r.id = op[52:46];
      r.soc = op[54:53];
      r.mset = op[58:55];
      r.mpres = op[62:59];
      r.mobs = op[66:63];
      r.t_acc = cyc;
      r.filter_en = cfg_filter_en;
      r.way_mask = cfg_way_mask;
      r.members = cfg_members;
      r.epoch = cfg_epoch;
      r.wake = biv_slot_freed || (rqt_wake_valid && {rqt_wake_set, rqt_wake_bank} == op[19:10]) ||
          (rsv_wake_exp && rsv_wake_exp_key == op[19:10]);
      inflight[cyc] = r;
      res_log[r.seq].acc = cyc;
      // re-entry times and sweep revisit intervals, for the waiting bound
      if (starve_mode && is_read(r.typ) && reenter_from.exists(int'(r.id))) begin
        if (cyc - reenter_from[int'(r.id)] > fig_t) fig_t = cyc - reenter_from[int'(r.id)];
        reenter_from.delete(int'(r.id));
      end
      if (swp_drive && r.ch == CH_SWP && swp_res_cyc >= 0 && cyc - swp_res_cyc > fig_v)
        fig_v = cyc - swp_res_cyc;
      last_acc_cyc = cyc;
      last_acc_set = op[19:10];
      ch_valid[hs_ch] <= 1'b0;
    end

    if (biv_free_mask == 4'b0) slots_busy_cycles++;

    // starvation guard and same-set blocks
    for (int c = 0; c < CH_N; c++) begin
      if (ch_valid[c] && !(c == hs_ch)) begin
        if (init_seen && prev_acc_cyc == cyc - 1 && ch_op[c][19:10] == prev_acc_set) n_same_set_block++;
        if (ch_wait_from[c] < 0 && init_seen) begin
          ch_wait_from[c] = cyc;
          ch_wall_from[c] = cyc;
        end
        // cycles held for a resolution do not count against the guard
        if (res_hold && ch_wait_from[c] >= 0) ch_wait_from[c]++;
        if (c != CH_MRG && ch_wait_from[c] >= 0) begin
          if (cyc - ch_wait_from[c] > n_starve_max) n_starve_max = int'(cyc - ch_wait_from[c]);
          if (c != CH_SWP && cyc - ch_wall_from[c] > ch_wall_max) ch_wall_max = int'(cyc - ch_wall_from[c]);
          if (ch_wait_from[c] - ch_wall_from[c] > ch_held_max) ch_held_max = int'(ch_wait_from[c] - ch_wall_from[c]);
          if (cyc - ch_wait_from[c] > ((c == CH_SWP) ? SWEEP_LIMIT : AEG_STARVE_LIMIT))
            fail("starve", $sformatf("channel %0d waited %0d cycles", c, cyc - ch_wait_from[c] + 1));
        end
      end else ch_wait_from[c] = -1;
    end

    // tracker retirements and slot releases that were driven in this cycle
    if (wake_drive) begin
      trk[wake_trk].valid = 1'b0;
      if (cyc - trk_start[wake_trk] > fig_l) fig_l = cyc - trk_start[wake_trk];
    end
    if (freed_drive) begin
      slot[freed_slot_drive].valid = 1'b0;
      if (cyc - slot_start[freed_slot_drive] > fig_b) fig_b = cyc - slot_start[freed_slot_drive];
    end
    for (int k = 0; k < 4; k++) free_mask_q[k] <= !slot[k].valid;

    // a learning tracker of the starvation test merges before it retires, as
    // the requester does, so its entry leaves Unknown
    if (starve_mode) begin
      for (int k = 0; k < TRK_N; k++) begin
        if (trk[k].valid && trk[k].learn && !trk[k].merging && trk_end[k] >= 0 && trk_end[k] <= cyc + 1) begin
          trk[k].merging = 1'b1;
          trk_end[k] = -1;
          void'(push(CH_MRG, mk_op(AEG_OP_MERGE, trk[k].line, k)));
        end
      end
    end

    // next cycle: one retirement pulse and one slot release at most
    wake_drive = 0;
    freed_drive = 0;
    for (int k = 0; k < TRK_N; k++) begin
      if (trk[k].valid && trk_end[k] >= 0 && trk_end[k] <= cyc + 1) begin
        wake_drive = 1;
        wake_trk = k;
        wake_drive_set = trk[k].line[15:6];
        break;
      end
    end
    rqt_wake_valid <= wake_drive;
    rqt_wake_bank <= wake_drive_set[1:0];
    rqt_wake_set <= wake_drive_set[9:2];
    for (int k = 0; k < 4; k++) begin
      if (slot[k].valid && slot_end[k] >= 0 && slot_end[k] <= cyc + 1) begin
        freed_drive = 1;
        freed_slot_drive = k;
        break;
      end
    end
    biv_slot_freed <= freed_drive;

    // cancel decision for the req op accepted this cycle
    rqt_cancel_p1 <= (hs_ch == CH_REQ) && chance(cancel_pct);

    // random traffic
    if (gen_on) generate_traffic();
    if (starve_on) starve_traffic();
    if (swp_drive && !swp_wait && cyc >= swp_due) begin
      swp_seq = push(CH_SWP, swp_op);
      swp_wait = 1;
    end

    // re-entries
    if (parked.size() > 0) begin
      park_t keep[$];
      foreach (parked[i]) begin
        if (cyc >= parked[i].due || biv_slot_freed ||
            (!parked[i].slot && rqt_wake_valid && {rqt_wake_set, rqt_wake_bank} == parked[i].key) ||
            (!parked[i].slot && rsv_wake_exp && rsv_wake_exp_rd && rsv_wake_exp_id == parked[i].op[52:46]))
          void'(push(CH_RPL, parked[i].op));
        else keep.push_back(parked[i]);
      end
      parked = keep;
    end

    // a reservation held past the bound
    if (rsv_bound > 0) begin
      foreach (rsv_since[k]) begin
        if (cyc - rsv_since[k] == rsv_bound)
          fail("starve.holder", $sformatf("bank/set %h reserved for %0d cycles", k, rsv_bound));
      end
    end

    // present the next op per channel
    for (int c = 0; c < CH_N; c++) begin
      if (!ch_valid[c] || c == hs_ch) begin
        if (chq[c].size() > 0 && !(gap_pct > 0 && chance(gap_pct))) begin
          qent_t q;
          q = chq[c][0];
          if (q.after < 0 || (res_log.exists(q.after) && res_log[q.after].acc >= 0)) begin
            void'(chq[c].pop_front());
            ch_valid[c] <= 1'b1;
            ch_op[c] <= q.op;
            ch_seq[c] <= q.seq;
          end else if (c == hs_ch) ch_valid[c] <= 1'b0;
        end else if (c == hs_ch) ch_valid[c] <= 1'b0;
      end
    end

    foreach (trk[k]) trk_view[k] <= trk[k];
    foreach (slot[k]) slot_view[k] <= slot[k];
    cyc++;
  endtask

  function automatic int push(int ch, logic [66:0] op, int after = -1);
    qent_t q;
    res_t e;
    q.op = op;
    q.seq = next_seq++;
    q.after = after;
    e = '{default: 0};
    e.acc = -1;
    res_log[q.seq] = e;
    chq[ch].push_back(q);
    return q.seq;
  endfunction

  // random traffic over a few sets
  // half the lines fall in one group of eight, the rest spread over the region
  function automatic logic [41:0] rand_line(logic [9:0] key);
    logic [5:0] li;
    li = chance(50) ? 6'(urange(0, 7)) : 6'(urange(0, 7) * 9);
    return {26'(urange(1, gen_tags)), key[9:2], key[1:0], li};
  endfunction

  function automatic logic [1:0] rand_other();
    logic [3:0] o;
    int s;
    o = others(socket_id, cfg_members);
    if (o == 0) return socket_id + 2'd1;
    do s = urange(0, 3); while (!o[s]);
    return 2'(s);
  endfunction

  function automatic bit set_quiet(logic [9:0] key);
    foreach (trk[k]) if (trk[k].valid && trk[k].line[15:6] == key) return 0;
    foreach (inflight[t]) if (inflight[t].addr[15:6] == key) return 0;
    for (int c = 0; c < CH_N; c++) begin
      if (ch_valid[c] && ch_op[c][19:10] == key) return 0;
      foreach (chq[c][i]) if (chq[c][i].op[19:10] == key) return 0;
    end
    return 1;
  endfunction

  function automatic void generate_traffic();
    for (int c = 0; c < CH_N; c++) begin
      if (chq[c].size() < 2 && (busy_mode || chance(gen_rate[c]))) begin
        logic [9:0] key;
        logic [41:0] la;
        logic [3:0] o;
        key = gen_set_list[urange(0, gen_sets - 1)];
        if (swp_hold && key == swp_hold_set && c != CH_SWP) continue;
        la = rand_line(key);
        o = others(socket_id, cfg_members);
        case (c)
          CH_MRG: begin
            logic [3:0] ms;
            ms = 4'(rnd()) & o;
            void'(push(c, mk_op(AEG_OP_MERGE, la, urange(0, 95), 0, ms, 4'(rnd()) & ms, 4'(rnd()) & o)));
          end
          CH_SNP: void'(push(c, mk_op(chance(50) ? AEG_OP_SNP_SHARED : AEG_OP_SNP_INV, la, urange(0, 47), rand_other())));
          CH_REQ: begin
            int p;
            p = urange(0, 99);
            void'(push(c, mk_op(p < 40 ? AEG_OP_RD_SHARED : p < 65 ? AEG_OP_RD_OWN : p < 85 ? AEG_OP_EVICT_CLEAN : AEG_OP_WB_DIRTY,
                                la, urange(0, 95))));
          end
          CH_RPL: void'(push(c, mk_op(chance(50) ? AEG_OP_RD_SHARED : AEG_OP_RD_OWN, la, urange(0, 95))));
          default: begin
            // a departure sweep waits until its set has no tracker and no op in flight
            if (!swp_hold) begin
              swp_hold = 1;
              swp_hold_set = key;
              swp_hold_seq = -1;
            end else if (swp_hold_seq < 0 && set_quiet(swp_hold_set)) begin
              swp_hold_seq = push(c, mk_op(AEG_OP_SWP_DEPART, {26'b0, swp_hold_set, 6'b0}, 0, rand_other()));
            end else if (swp_hold_seq >= 0 && res_log[swp_hold_seq].done) begin
              swp_hold = 0;
            end
          end
        endcase
      end
    end
    if (way_toggle && chance(1)) begin
      logic [7:0] m;
      m = 8'(rnd()) | (8'b1 << urange(0, 7));
      cfg_way_mask <= m;
    end
    if (mode_toggle && chance(2)) begin
      cfg_filter_en <= chance(70);
      cfg_epoch <= ~cfg_epoch;
      cfg_members <= 4'(rnd()) | (4'b1 << socket_id) | (4'b1 << ((socket_id + 1) % 4));
    end
  endfunction

  function automatic bit trk_busy();
    foreach (trk[k]) if (trk[k].valid) return 1;
    return 0;
  endfunction

  function automatic int alloc_id();
    for (int k = 0; k < 96; k++) begin
      if (!id_busy[k]) begin
        id_busy[k] = 1;
        id_since[k] = cyc;
        return k;
      end
    end
    return -1;
  endfunction

  // reads that keep hot regions of one set pinned, and now and then a read
  // of a new region of that set
  function automatic void starve_traffic();
    int id;
    logic [9:0] key;
    key = (starve_key_n > 0) ? starve_keys[urange(0, starve_key_n - 1)] : starve_key;
    if (hot_n > 0 && chq[CH_REQ].size() < 2 && chance(hot_pct)) begin
      id = alloc_id();
      if (id >= 0)
        void'(push(CH_REQ, mk_op(chance(50) ? AEG_OP_RD_SHARED : AEG_OP_RD_OWN,
                                 {26'(hot_tag[urange(0, hot_n - 1)]), key, 6'(urange(0, 63))}, id)));
    end
    if (res_press && res_due && chq[CH_REQ].size() < 4) begin
      int k;
      k = urange(0, RSV_N - 1);
      if (rsv[k].valid && !rsv[k].pend) begin
        id = alloc_id();
        if (id >= 0) begin
          void'(push(CH_REQ, mk_op(AEG_OP_RD_SHARED, {26'(waiter_tag), rsv[k].key, 6'(urange(0, 63))}, id)));
          waiter_tag++;
        end
      end
    end
    if (waiter_pm > 0 && chq[CH_REQ].size() < 2 && int'(rnd() % 1000) < waiter_pm) begin
      id = alloc_id();
      if (id >= 0) begin
        void'(push(CH_REQ, mk_op(AEG_OP_RD_SHARED, {26'(waiter_tag), key, 6'(urange(0, 63))}, id)));
        waiter_tag++;
      end
    end
  endfunction

  // directed helpers
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_seq(int seq);
    longint start;
    start = cyc;
    while (!res_log[seq].done) begin
      @(posedge clk);
      if (cyc - start > 5000) begin
        fail("hang", $sformatf("seq=%0d never completed", seq));
        return;
      end
    end
  endtask

  task automatic wait_idle();
    longint start;
    bit busy;
    start = cyc;
    do begin
      @(posedge clk);
      busy = inflight.size() != 0;
      for (int c = 0; c < CH_N; c++) if (chq[c].size() != 0 || ch_valid[c]) busy = 1;
      if (cyc - start > 20000) begin
        fail("hang", "bench never went idle");
        return;
      end
    end while (busy);
  endtask

  function automatic res_t res(int seq);
    return res_log[seq];
  endfunction

  function automatic void expect_(bit ok, string what);
    if (!ok) fail("directed", what);
  endfunction

  function automatic void retire_all();
    foreach (trk[k]) if (trk[k].valid) trk_end[k] = cyc;
  endfunction

  function automatic void retire_line(logic [41:0] la);
    foreach (trk[k]) if (trk[k].valid && trk[k].line == la) trk_end[k] = cyc;
  endfunction

  function automatic void free_slot(int k);
    if (slot[k].valid) slot_end[k] = cyc;
  endfunction

  // one op, waited for
  task automatic do_op(int ch, logic [66:0] op, output res_t r);
    int s;
    s = push(ch, op);
    wait_seq(s);
    r = res_log[s];
  endtask

  task automatic rd(logic [41:0] la, output res_t r, input bit own = 0);
    do_op(CH_REQ, mk_op(own ? AEG_OP_RD_OWN : AEG_OP_RD_SHARED, la, 1), r);
  endtask

  task automatic settle();
    wait_idle();
    wait_cycles(4);
  endtask

  `include "rfa_tests.svh"

  // end of test: contents of every bank against the model
  task automatic check_contents();
    int bank_of[12];
    string names[12];
    int col_of[12];
    int idx[4][$];
    if (spy_path.size() != 12) begin
      fail("observe", $sformatf("%0d filter macros found, expected 12", spy_path.size()));
      return;
    end
    for (int i = 0; i < 12; i++) begin
      int p;
      p = -1;
      for (int j = 0; j + 7 < spy_path[i].len(); j++) if (spy_path[i].substr(j, j + 6) == "g_bank[") p = j + 7;
      if (p < 0) begin
        fail("observe", $sformatf("macro %s is not under g_bank", spy_path[i]));
        return;
      end
      bank_of[i] = spy_path[i].getc(p) - "0";
      idx[bank_of[i]].push_back(i);
    end
    // the three macros of a bank are taken in name order, low bits first
    for (int b = 0; b < 4; b++) begin
      idx[b].sort() with (spy_path[item]);
      foreach (idx[b][k]) col_of[idx[b][k]] = k;
    end
    for (int b = 0; b < 4; b++) begin
      for (int s = 0; s < 256; s++) begin
        logic [767:0] row;
        bit ok;
        ok = 1;
        for (int k = 0; k < 3; k++) begin
          if (!shadow_written[idx[b][k]][s]) ok = 0;
          row[256*k+:256] = shadow[idx[b][k]][s];
        end
        if (!ok) begin
          fail("contents", $sformatf("bank %0d set %0d never written since reset", b, s));
          continue;
        end
        for (int w = 0; w < 8; w++) begin
          entry_t got, exp;
          got = row[95*w+:95];
          exp = filt[b][s][w];
          if (exp.st == AEG_RS_INV) begin
            if (got.st != AEG_RS_INV)
              fail("contents", $sformatf("bank %0d set %0d way %0d valid (st %0d tag %h), model Invalid", b, s, w, got.st, got.tag));
          end else if (got != exp)
            fail("contents", $sformatf("bank %0d set %0d way %0d got st %0d shr %b tag %h pres %h, exp st %0d shr %b tag %h pres %h",
                                       b, s, w, got.st, got.shr, got.tag, got.pres, exp.st, exp.shr, exp.tag, exp.pres));
        end
        n_rows_checked++;
      end
    end
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_init();
    longint start;
    start = cyc;
    while (!init_seen) begin
      @(posedge clk);
      if (cyc - start > 2000) begin
        fail("init", "rfa_init_done never rose");
        return;
      end
    end
    @(negedge clk);
  endtask

  initial begin
    forever begin
      @(posedge clk);
      tick();
    end
  end

  initial begin
    int wd;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E3779B97F4A7C15 ^ (64'(seed) * 64'hBF58476D1CE4E5B9);
    if (rng_state == 0) rng_state = 1;
    void'(rnd());
    cyc = 0;
    next_seq = 0;
    errors = 0;
    gap_pct = 0;
    cancel_pct = 0;
    auto_retire = 0;
    auto_free = 0;
    trk_life_max = 40;
    trk_life_min = 2;
    reenter = 0;
    starve_mode = 0;
    starve_on = 0;
    starve_key_n = 0;
    res_press = 0;
    wait_all = 0;
    slots_busy_cycles = 0;
    n_slot_retry = 0;
    hot_n = 0;
    waiter_pm = 0;
    rsv_bound = 0;
    swp_res_cyc = -1;
    fig_l = 0;
    fig_b = 0;
    fig_t = 0;
    fig_v = 0;
    swp_drive = 0;
    swp_wait = 0;
    swp_done = 0;
    slot_life_max = 60;
    gen_on = 0;
    busy_mode = 0;
    mode_toggle = 0;
    way_toggle = 0;
    swp_hold = 0;
    foreach (gen_rate[c]) gen_rate[c] = 0;
    socket_id = 2'd1;
    cfg_filter_en <= 1'b1;
    cfg_way_mask <= 8'hFF;
    cfg_members <= 4'b1111;
    cfg_epoch <= 1'b0;
    foreach (ch_valid[c]) ch_valid[c] <= 1'b0;
    foreach (ch_op[c]) ch_op[c] <= '0;
    rst_n <= 1'b0;
    wake_drive = 0;
    freed_drive = 0;
    rqt_cancel_p1 <= 0;
    rqt_wake_valid <= 0;
    rqt_wake_bank <= 0;
    rqt_wake_set <= 0;
    biv_slot_freed <= 0;
    free_mask_q <= 4'hF;
    in_reset = 0;
    wait_cycles(5);
    @(negedge clk);
    rst_n <= 1'b1;
    run_test(test_name);
    // trackers of the starvation tests merge before they retire, so the rows
    // are compared only once every tracker has retired
    if (starve_mode) begin
      longint start;
      start = cyc;
      while (trk_busy() && cyc - start < 20000) @(posedge clk);
      if (trk_busy()) fail("hang", "trackers still valid 20000 cycles after the test");
    end
    settle();
    wait_cycles(32);
    check_contents();
    if (n_res == 0) fail("vacuous", "no result checked");
    $display("counts results=%0d reads_hit=%0d allocs=%0d retries=%0d parks=%0d victims=%0d dropped=%0d snoops=%0d merges=%0d evictions=%0d sweeps=%0d ssets=%0d wakes=%0d cancels=%0d same_set_blocks=%0d max_wait=%0d rows=%0d region_pres_after=%0d cycles=%0d",
             n_res, n_rd_hit, n_rd_alloc, n_retry, n_park, n_vic, n_drop, n_snp, n_mrg, n_evict, n_swp, n_sset, n_wake,
             n_cancel, n_same_set_block, n_starve_max, n_rows_checked, n_region_pres_alt, cyc);
    $display("reservations taken=%0d released=%0d release_wakes=%0d refused_reads=%0d learn_waits=%0d longest_hold=%0d longest_read_wait=%0d (tag %0d)",
             n_rsv_take, n_rsv_release, n_rsv_wake, n_refused, n_learn_wait, rsv_hold_max, read_wait_max,
             read_wait_tag);
    $display("passing passed=%0d assigned=%0d freed=%0d slot_bars=%0d longest_record_wait=%0d most_ahead=%0d longest_resolution_wait=%0d held_cycles=%0d longest_held_run=%0d holds_past_a_resolution=%0d holds_ended_undue=%0d longest_channel_wait_with_holds=%0d most_held_in_a_wait=%0d",
             n_rsv_pass, n_rsv_assign, n_rsv_free, n_slot_bar, rec_wait_max, wait_ahead_max, res_due_max,
             n_res_hold, hold_run_max, n_hold_chain, n_hold_undue, ch_wall_max, ch_held_max);
    if (errors == 0) $display("PASS %s seed=%0d results=%0d rows=%0d", test_name, seed, n_res, n_rows_checked);
    else begin
      foreach (err_kind[k]) $display("  %s: %0d", k, err_kind[k]);
      $display("FAIL %s seed=%0d errors=%0d results=%0d cycles=%0d", test_name, seed, errors, n_res, cyc);
      $fatal(1, "FAIL %s", test_name);
    end
    $finish;
  end

  initial begin
    wait (cyc >= WATCHDOG);
    $display("FAIL %s seed=%0d watchdog at cycle %0d results=%0d", test_name, seed, cyc, n_res);
    $fatal(1, "watchdog");
  end
endmodule
