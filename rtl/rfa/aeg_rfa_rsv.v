module aeg_rfa_rsv (
    input wire clk,
    input wire rst_n,

    // p2 op
    input wire valid_p2,
    input wire [3:0] type_p2,
    input wire [6:0] id_p2,
    input wire [9:0] bankset_p2,

    // p1 op, kept clear of a resolution's set
    input wire valid_p1,
    input wire [9:0] bankset_p1,

    // refusal of a read that does not hold its set's reservation, and
    // whether the read hit, which a slot reservation lets through
    output wire block_p3,
    input wire hit_p3,
    // free slots kept for the holder that has waited longest for one
    output wire slot_bar_p3,

    // no new op while an overdue resolution waits for an empty pipeline
    output reg res_hold_q,

    // p3 outcome
    input wire valid_p3,
    input wire [3:0] type_p3,
    input wire [6:0] id_p3,
    input wire [9:0] bankset_p3,
    input wire retry_pinned_p3,
    input wire retry_slot_p3,
    input wire served_p3,
    input wire swp_pinned_p3,
    input wire slot_none_p3,

    // release of a reservation, a wake event for its set
    output reg wake_valid_q,
    output reg [9:0] wake_bankset_q,
    output reg wake_rd_q,
    output reg [6:0] wake_id_q
);

  `include "aeg_defs.vh"

  localparam RSV_N = 4;
  localparam KEY_W = AEG_BANK_W + AEG_SET_W;
  localparam QN = AEG_RQT_N + 16;
  localparam ID_N = 1 << AEG_RQT_W;
  localparam WAIT_W = 5;
  localparam [WAIT_W-1:0] RES_WAIT = 16;
  localparam [WAIT_W-1:0] WAIT_ONE = 1;

  // candidates of a pick
  localparam N = QN;

  integer e;
  integer x;
  integer i;

  // reservation table
  reg [RSV_N-1:0] rsv_valid_q;
  reg [RSV_N-1:0] rsv_pend_q;
  reg [RSV_N-1:0] rsv_sweep_q;
  reg [RSV_N-1:0] rsv_slot_q;
  reg [RSV_N-1:0] rsv_swait_q;
  reg [RSV_N*RSV_N-1:0] swait_older_q;
  reg [KEY_W-1:0] rsv_key_q[0:RSV_N-1];
  reg [AEG_RQT_W-1:0] rsv_id_q[0:RSV_N-1];

  // table decisions of the previous cycle, applied at the end of this one
  reg [RSV_N-1:0] take_mask_q;
  reg take_slot_q;
  reg [RSV_N-1:0] upg_mask_q;
  reg res_same_q;
  reg take_sweep_q;
  reg [KEY_W-1:0] take_key_q;
  reg [AEG_RQT_W-1:0] take_id_q;
  reg [RSV_N-1:0] rel_mask_q;
  reg pass_q;
  reg pass_sweep_q;
  reg [AEG_RQT_W-1:0] pass_id_q;
  reg [RSV_N-1:0] res_mask_q;
  reg res_assign_q;
  reg res_sweep_q;
  reg [KEY_W-1:0] res_key_q;
  reg [AEG_RQT_W-1:0] res_id_q;

  // the table as the decisions of this cycle see it
  reg [RSV_N-1:0] rsv_valid;
  reg [RSV_N-1:0] rsv_pend;
  reg [RSV_N-1:0] rsv_sweep;
  reg [RSV_N-1:0] rsv_slot;
  reg [KEY_W-1:0] rsv_key[0:RSV_N-1];
  reg [AEG_RQT_W-1:0] rsv_id[0:RSV_N-1];

  always @(*) begin
    for (e = 0; e < RSV_N; e = e + 1) begin
      rsv_valid[e] = rsv_valid_q[e];
      rsv_pend[e]  = rsv_pend_q[e];
      rsv_sweep[e] = rsv_sweep_q[e];
      rsv_slot[e]  = rsv_slot_q[e] && !upg_mask_q[e];
      rsv_key[e]   = rsv_key_q[e];
      rsv_id[e]    = rsv_id_q[e];
      if (take_mask_q[e]) begin
        rsv_valid[e] = 1'b1;
        rsv_pend[e]  = 1'b0;
        rsv_sweep[e] = take_sweep_q;
        rsv_slot[e]  = take_slot_q;
        rsv_key[e]   = take_key_q;
        rsv_id[e]    = take_id_q;
      end else if (rel_mask_q[e]) begin
        rsv_pend[e]  = !pass_q;
        rsv_sweep[e] = pass_sweep_q;
        if (pass_q) begin
          rsv_id[e] = pass_id_q;
        end
      end else if (res_mask_q[e]) begin
        rsv_valid[e] = res_assign_q;
        rsv_pend[e]  = 1'b0;
        rsv_sweep[e] = res_sweep_q;
        rsv_slot[e]  = res_assign_q && res_same_q && rsv_slot_q[e];
        if (res_assign_q) begin
          rsv_key[e] = res_key_q;
          rsv_id[e]  = res_id_q;
        end
      end
    end
  end

  // waiting reads and sweeps in arrival order, oldest in entry 0
  reg [QN-1:0] q_valid_q;
  reg [QN-1:0] q_sweep_q;
  reg [QN*AEG_RQT_W-1:0] q_id_q;
  reg [QN*KEY_W-1:0] q_key_q;
  reg [ID_N-1:0] present_q;

  // queue change decided in the previous cycle, applied at the end of this one
  reg ins_q;
  reg [RSV_N-1:0] ins_match_q;
  reg ins_sweep_q;
  reg [AEG_RQT_W-1:0] ins_id_q;
  reg [KEY_W-1:0] ins_key_q;
  reg rem_q;
  reg rem_sweep_q;
  reg [AEG_RQT_W-1:0] rem_id_q;
  reg [KEY_W-1:0] rem_key_q;
  reg quiet_q;

  // copies of the previous decision for the logic of the next one, apart
  // from those that fan out to every record
  reg ins_rd_q;
  reg ins_swp_q;
  reg [AEG_RQT_W-1:0] ins_rd_id_q;
  reg srch_q;
  reg srch_sweep_q;
  reg [KEY_W-1:0] srch_val_q;
  reg [RSV_N-1:0] new_sel_q;
  reg new_valid_q;
  reg [KEY_W-1:0] new_key_q;

  // and the changes of the cycle before that
  reg ins2_q;
  reg rem2_q;
  reg rem2_sweep_q;
  reg [AEG_RQT_W-1:0] rem2_id_q;
  reg [KEY_W-1:0] rem2_key_q;
  reg quiet2_q;

  // op classes
  wire read_p2 = (type_p2 == AEG_OP_RD_SHARED) || (type_p2 == AEG_OP_RD_OWN);
  wire swp_evict_p2 = (type_p2 == AEG_OP_SWP_WAY) || (type_p2 == AEG_OP_SWP_FLUSH);
  wire read_p3 = (type_p3 == AEG_OP_RD_SHARED) || (type_p3 == AEG_OP_RD_OWN);
  wire swp_evict_p3 = (type_p3 == AEG_OP_SWP_WAY) || (type_p3 == AEG_OP_SWP_FLUSH);

  // record removed this cycle, found in the cycle before, and the pick candidates
  reg [QN-1:0] rem_hit_q;
  reg [QN-1:0] live_q;
  reg [QN-1:0] rem_here;
  reg [QN-1:0] live_now;
  reg [N-1:0] cand;
  reg [N-1:0] cand_sweep;
  reg [N*AEG_RQT_W-1:0] cand_id;
  reg [N*KEY_W-1:0] cand_key;

  // record removed by the previous cycle's decision, searched now by the key
  // of a sweep's record or the tracker of a read's
  reg [KEY_W-1:0] rec_val;

  always @(*) begin
    for (i = 0; i < QN; i = i + 1) begin
      rec_val = q_sweep_q[i] ? q_key_q[i*KEY_W+:KEY_W] :
          {{(KEY_W - AEG_RQT_W) {1'b0}}, q_id_q[i*AEG_RQT_W+:AEG_RQT_W]};
      rem_here[i] = srch_q && live_q[i] && (q_sweep_q[i] == srch_sweep_q) && (rec_val == srch_val_q);
    end
    live_now = live_q & ~rem_here;
  end

  // the picks see the records and reservations left by the decisions of
  // three cycles before and earlier
  always @(*) begin
    cand = live_q;
    cand_sweep = q_sweep_q;
    cand_id = q_id_q;
    cand_key = q_key_q;
  end

  // oldest waiter of each reserved set, and of the sets without a reservation
  // each pick is a tree of two-way choices, the left one when it has a record
  localparam PICK_N = 128;
  localparam PICK_L = 7;
  localparam IDX_W = 7;
  localparam PICK_W = IDX_W + 1 + AEG_RQT_W + KEY_W;

  // set compares of the records with each reservation, kept beside the queue
  reg [QN-1:0] match_q[0:RSV_N-1];
  reg [N-1:0] key_match[0:RSV_N-1];
  reg [N-1:0] covered;
  reg [PICK_N*PICK_W-1:0] pick_data;

  function [PICK_W:0] first_rec;
    input [PICK_N-1:0] vec;
    input [PICK_N*PICK_W-1:0] data;
    integer level;
    integer k;
    reg [PICK_N-1:0] found;
    reg [PICK_N*PICK_W-1:0] sel;
    begin
      found = vec;
      sel = data;
      for (level = 0; level < PICK_L; level = level + 1) begin
        for (k = 0; k < (PICK_N >> (level + 1)); k = k + 1) begin
          sel[k*PICK_W+:PICK_W] = found[2*k] ? sel[2*k*PICK_W+:PICK_W] :
              sel[(2*k+1)*PICK_W+:PICK_W];
          found[k] = found[2*k] | found[2*k+1];
        end
      end
      first_rec = {found[0], sel[PICK_W-1:0]};
    end
  endfunction

  reg [PICK_W:0] same_rec[0:RSV_N-1];
  reg [PICK_W:0] any_rec;
  reg [IDX_W-1:0] idx_const;

  always @(*) begin
    pick_data = {(PICK_N * PICK_W) {1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      idx_const = i[IDX_W-1:0];
      pick_data[i*PICK_W+:PICK_W] = {idx_const, cand_sweep[i], cand_id[i*AEG_RQT_W+:AEG_RQT_W],
          cand_key[i*KEY_W+:KEY_W]};
    end
    covered = {N{1'b0}};
    for (e = 0; e < RSV_N; e = e + 1) begin
      key_match[e] = match_q[e];
      covered = covered | key_match[e];
      same_rec[e] = first_rec({{(PICK_N - N) {1'b0}}, cand & key_match[e]}, pick_data);
    end
    any_rec = first_rec({{(PICK_N - N) {1'b0}}, cand & ~covered}, pick_data);
  end

  // registered picks, used by the releases and the resolution of the next cycle
  // a set's oldest record goes first unless a record of a set without a
  // reservation is older, which is decided here too
  reg [RSV_N-1:0] same_first_q;
  reg [RSV_N-1:0] same_sweep_q;
  reg [AEG_RQT_W-1:0] same_id_q[0:RSV_N-1];
  reg any_found_q;
  reg any_sweep_q;
  reg [AEG_RQT_W-1:0] any_id_q;
  reg [KEY_W-1:0] any_key_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      same_first_q <= {RSV_N{1'b0}};
      any_found_q  <= 1'b0;
    end else begin
      for (e = 0; e < RSV_N; e = e + 1) begin
        same_first_q[e] <= same_rec[e][PICK_W] &&
            (!any_rec[PICK_W] || (same_rec[e][PICK_W-1-:IDX_W] < any_rec[PICK_W-1-:IDX_W]));
      end
      any_found_q <= any_rec[PICK_W];
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < RSV_N; e = e + 1) begin
      {same_sweep_q[e], same_id_q[e]} <= same_rec[e][PICK_W-IDX_W-1:KEY_W];
    end
    {any_sweep_q, any_id_q, any_key_q} <= any_rec[PICK_W-IDX_W-1:0];
  end

  // p2 match of the op's set
  // only ops of the same set and the resolution change its entry, the first
  // are at least two cycles apart and the second waits for a p2 op of the set,
  // so a match taken in p2 still holds in p3
  reg [RSV_N-1:0] match_p2;
  reg [RSV_N-1:0] own_p2;
  reg [RSV_N-1:0] own_swp_p2;
  reg [QN-1:0] swp_rec_hit;

  always @(*) begin
    for (e = 0; e < RSV_N; e = e + 1) begin
      match_p2[e] = rsv_valid[e] && (rsv_key[e] == bankset_p2);
      own_p2[e] = match_p2[e] && !rsv_pend[e] && !rsv_sweep[e] && (rsv_id[e] == id_p2);
      own_swp_p2[e] = match_p2[e] && !rsv_pend[e] && rsv_sweep[e];
    end
    for (i = 0; i < QN; i = i + 1) begin
      swp_rec_hit[i] = live_now[i] && q_sweep_q[i] &&
          (q_key_q[i*KEY_W+:KEY_W] == bankset_p2);
    end
  end

  wire swp_rec_p2 = (|swp_rec_hit) || (ins_q && ins_sweep_q && (ins_key_q == bankset_p2));

  // a slot reservation refuses only the reads that miss
  reg block_all_p3;
  reg block_miss_p3;
  assign block_p3 = block_all_p3 || (block_miss_p3 && !hit_p3);

  reg held_p3;
  reg [RSV_N-1:0] match_p3;
  reg [RSV_N-1:0] own_oh_p3;
  reg own_read_p3;
  reg own_swp_p3;
  reg swp_rec_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_all_p3 <= 1'b0;
      block_miss_p3 <= 1'b0;
      held_p3 <= 1'b0;
      match_p3 <= {RSV_N{1'b0}};
      own_oh_p3 <= {RSV_N{1'b0}};
      own_read_p3 <= 1'b0;
      own_swp_p3 <= 1'b0;
      swp_rec_p3 <= 1'b0;
    end else if (valid_p2) begin
      block_all_p3 <= read_p2 && (|(match_p2 & ~own_p2 & (~rsv_slot | rsv_pend)));
      block_miss_p3 <= read_p2 && (|(match_p2 & ~own_p2 & rsv_slot & ~rsv_pend));
      held_p3 <= |match_p2;
      match_p3 <= match_p2;
      own_oh_p3 <= read_p2 ? own_p2 : (swp_evict_p2 ? own_swp_p2 : {RSV_N{1'b0}});
      own_read_p3 <= read_p2 && (|own_p2);
      own_swp_p3 <= swp_evict_p2 && (|own_swp_p2);
      swp_rec_p3 <= swp_rec_p2;
    end
  end

  // slots go to the holder that has waited longest for one
  reg [RSV_N-1:0] slot_first;

  always @(*) begin
    for (e = 0; e < RSV_N; e = e + 1) begin
      slot_first[e] = rsv_swait_q[e];
      for (x = 0; x < RSV_N; x = x + 1) begin
        if ((x != e) && rsv_swait_q[x] && swait_older_q[x*RSV_N+e]) begin
          slot_first[e] = 1'b0;
        end
      end
    end
  end

  assign slot_bar_p3 = (|rsv_swait_q) && !(|(own_oh_p3 & slot_first));

  // p3 outcome of the op
  wire own_p3 = own_read_p3 || own_swp_p3;
  // presence of a read's record, with the previous cycle's insert or removal
  reg read_rec_p3;

  always @(*) begin
    read_rec_p3 = present_q[id_p3];
    if (ins_rd_q && (ins_rd_id_q == id_p3)) begin
      read_rec_p3 = 1'b1;
    end
    if (rem_q && !rem_sweep_q && (rem_id_q == id_p3)) begin
      read_rec_p3 = 1'b0;
    end
  end

  wire rec_p3 = swp_evict_p3 ? swp_rec_p3 : read_rec_p3;
  wire rel_go = valid_p3 && ((own_read_p3 && read_p3 && served_p3) ||
      (own_swp_p3 && swp_evict_p3 && !swp_pinned_p3));
  // a read short of a way takes a reservation for the set, and a read short
  // of a slot for its victim one that refuses only misses
  wire want_take = valid_p3 && !held_p3 &&
      ((read_p3 && (retry_pinned_p3 || retry_slot_p3)) || (swp_evict_p3 && swp_pinned_p3));
  wire [RSV_N-1:0] rsv_free = ~rsv_valid;
  wire [RSV_N-1:0] take_pick = rsv_free & (~rsv_free + {{(RSV_N - 1) {1'b0}}, 1'b1});

  // a take would jump the waiters of sets without a reservation, so it waits,
  // and also after an insert of the two cycles before, whose record the
  // picks do not hold yet
  wire take = want_take && (|rsv_free) && !any_found_q && !ins_rd_q && !ins_swp_q && !ins2_q;
  wire wait_cond = valid_p3 && !own_p3 &&
      ((read_p3 && (block_p3 || retry_pinned_p3 || retry_slot_p3)) ||
      (swp_evict_p3 && swp_pinned_p3));
  wire waiter = wait_cond && !take;
  wire ins = waiter && !rec_p3;
  wire rem_self = valid_p3 && !own_p3 && rec_p3 && (take || (read_p3 && served_p3) ||
      (swp_evict_p3 && !swp_pinned_p3));

  // a release passes to the oldest waiter of the set, unless a waiter of a
  // set without a reservation is older or the waiter left in the two cycles before
  reg [RSV_N-1:0] same_ok;

  always @(*) begin
    for (e = 0; e < RSV_N; e = e + 1) begin
      same_ok[e] = same_first_q[e] &&
          !(rem_q && (rem_sweep_q == same_sweep_q[e]) &&
          (rem_sweep_q ? (rem_key_q == rsv_key[e]) : (rem_id_q == same_id_q[e]))) &&
          !(rem2_q && (rem2_sweep_q == same_sweep_q[e]) &&
          (rem2_sweep_q ? (rem2_key_q == rsv_key[e]) : (rem2_id_q == same_id_q[e])));
    end
  end

  wire pass = rel_go && (|(match_p3 & same_ok));
  reg pass_sweep;
  reg [AEG_RQT_W-1:0] pass_id;

  always @(*) begin
    pass_sweep = 1'b0;
    pass_id = {AEG_RQT_W{1'b0}};
    for (e = 0; e < RSV_N; e = e + 1) begin
      if (match_p3[e]) begin
        pass_sweep = pass_sweep | same_sweep_q[e];
        pass_id = pass_id | same_id_q[e];
      end
    end
  end

  // resolution of a pending or free reservation
  // it runs only when neither of the two cycles before changed a record or
  // a reservation, so the registered picks are exact
  wire [RSV_N-1:0] pend_v = rsv_valid & rsv_pend;
  wire [RSV_N-1:0] pend_pick = pend_v & (~pend_v + {{(RSV_N - 1) {1'b0}}, 1'b1});
  wire [RSV_N-1:0] res_pick = (|pend_v) ? pend_pick : (any_found_q ? take_pick : {RSV_N{1'b0}});

  reg res_same;
  reg [KEY_W-1:0] res_key;

  always @(*) begin
    res_same = 1'b0;
    res_key  = any_key_q;
    for (e = 0; e < RSV_N; e = e + 1) begin
      if (pend_pick[e] && same_first_q[e]) begin
        res_same = 1'b1;
        res_key  = rsv_key[e];
      end
    end
  end

  wire res_assign_want = res_same || any_found_q;
  // only reads and evicting sweeps make decisions in p3, so a resolution in a
  // cycle without one needs no term of those decisions
  wire rsv_op_p3 = valid_p3 && (read_p3 || swp_evict_p3);
  // an op of the named set in p1 or p2 would miss the change, and its release
  // would use picks that miss it too
  wire res_p2_clash = (valid_p2 && (res_key == bankset_p2)) || (valid_p1 && (res_key == bankset_p1));
  wire res_go = quiet_q && quiet2_q && !rsv_op_p3 && (|res_pick) &&
      !(res_assign_want && res_p2_clash);
  wire res_assign = res_go && res_assign_want;

  // every entry counts the cycles in which its resolution is due and not
  // made. the hold stays up while any entry has counted RES_WAIT, so
  // resolutions due together all come in one hold, three cycles apart.
  wire [RSV_N-1:0] res_due = pend_v | (rsv_free & {RSV_N{any_found_q}});
  wire [RSV_N-1:0] res_wait_on = res_due & ~(res_go ? res_pick : {RSV_N{1'b0}});
  reg [WAIT_W-1:0] res_wait_q[0:RSV_N-1];
  reg [RSV_N-1:0] res_late;

  always @(*) begin
    for (e = 0; e < RSV_N; e = e + 1) begin
      res_late[e] = res_wait_on[e] && (res_wait_q[e] >= RES_WAIT - WAIT_ONE);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < RSV_N; e = e + 1) begin
        res_wait_q[e] <= {WAIT_W{1'b0}};
      end
      res_hold_q <= 1'b0;
    end else begin
      for (e = 0; e < RSV_N; e = e + 1) begin
        if (!res_wait_on[e]) begin
          res_wait_q[e] <= {WAIT_W{1'b0}};
        end else if (res_wait_q[e] != RES_WAIT) begin
          res_wait_q[e] <= res_wait_q[e] + WAIT_ONE;
        end
      end
      res_hold_q <= |res_late;
    end
  end

  wire res_sweep = res_same ? (|(pend_pick & same_sweep_q)) : any_sweep_q;
  reg [AEG_RQT_W-1:0] res_id;

  always @(*) begin
    res_id = any_id_q;
    for (e = 0; e < RSV_N; e = e + 1) begin
      if (res_same && pend_pick[e]) begin
        res_id = same_id_q[e];
      end
    end
  end

  // table update
  wire [RSV_N-1:0] take_mask = take ? take_pick : {RSV_N{1'b0}};
  wire [RSV_N-1:0] rel_mask = rel_go ? match_p3 : {RSV_N{1'b0}};
  wire [RSV_N-1:0] res_mask = res_go ? res_pick : {RSV_N{1'b0}};
  wire [RSV_N-1:0] swait_own = valid_p3 ? own_oh_p3 & ~rel_mask : {RSV_N{1'b0}};
  wire swait_cond = (own_read_p3 && read_p3 && retry_slot_p3) ||
      (own_swp_p3 && swp_evict_p3 && swp_pinned_p3 && slot_none_p3);
  // a take for want of a slot starts the holder's slot wait at once
  wire take_slot = read_p3 && retry_slot_p3;
  wire [RSV_N-1:0] swait_new = ((swait_own & ~rsv_swait_q) & {RSV_N{swait_cond}}) |
      (take_mask & {RSV_N{take_slot}});
  // a slot holder short of a way turns its reservation into a full one
  wire [RSV_N-1:0] upg_mask = (valid_p3 && own_read_p3 && read_p3 && retry_pinned_p3) ?
      own_oh_p3 : {RSV_N{1'b0}};

  // decisions are registered here and applied to the table, the records and
  // their compares in the next cycle, which sees them through rsv_valid and
  // the other views
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_mask_q <= {RSV_N{1'b0}};
      upg_mask_q <= {RSV_N{1'b0}};
      rel_mask_q <= {RSV_N{1'b0}};
      res_mask_q <= {RSV_N{1'b0}};
      pass_q <= 1'b0;
      res_assign_q <= 1'b0;
    end else begin
      take_mask_q <= take_mask;
      upg_mask_q <= upg_mask;
      rel_mask_q <= rel_mask;
      res_mask_q <= res_mask;
      pass_q <= pass;
      res_assign_q <= res_assign;
    end
  end

  always @(posedge clk) begin
    take_sweep_q <= swp_evict_p3;
    take_slot_q <= take_slot;
    res_same_q <= res_same;
    take_key_q <= bankset_p3;
    take_id_q <= id_p3;
    pass_sweep_q <= pass_sweep;
    pass_id_q <= pass_id;
    res_sweep_q <= res_sweep;
    res_key_q <= res_key;
    res_id_q <= res_id;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_valid_q <= {RSV_N{1'b0}};
      rsv_pend_q <= {RSV_N{1'b0}};
      rsv_sweep_q <= {RSV_N{1'b0}};
      rsv_slot_q <= {RSV_N{1'b0}};
    end else begin
      rsv_slot_q <= rsv_slot;
      rsv_valid_q <= rsv_valid;
      rsv_pend_q <= rsv_pend;
      rsv_sweep_q <= rsv_sweep;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < RSV_N; e = e + 1) begin
      rsv_key_q[e] <= rsv_key[e];
      rsv_id_q[e]  <= rsv_id[e];
    end
  end

  // slot waits follow the decisions at once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_swait_q <= {RSV_N{1'b0}};
      swait_older_q <= {(RSV_N * RSV_N) {1'b0}};
    end else begin
      for (e = 0; e < RSV_N; e = e + 1) begin
        if (take_mask[e]) begin
          rsv_swait_q[e] <= take_slot;
        end else if (rel_mask[e] || res_mask[e]) begin
          rsv_swait_q[e] <= 1'b0;
        end else if (swait_own[e]) begin
          rsv_swait_q[e] <= swait_cond;
        end
        // a new slot waiter is younger than every current one
        if (swait_new[e]) begin
          for (x = 0; x < RSV_N; x = x + 1) begin
            swait_older_q[e*RSV_N+x] <= 1'b0;
            swait_older_q[x*RSV_N+e] <= rsv_swait_q[x];
          end
        end
      end
    end
  end

  // records, applied one cycle later
  wire rem_any = rem_self || pass || res_assign;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q <= {ID_N{1'b0}};
      ins_q <= 1'b0;
      rem_q <= 1'b0;
      quiet_q <= 1'b0;
      ins2_q <= 1'b0;
      rem2_q <= 1'b0;
      quiet2_q <= 1'b0;
      ins_rd_q <= 1'b0;
      ins_swp_q <= 1'b0;
      srch_q <= 1'b0;
      new_sel_q <= {RSV_N{1'b0}};
      new_valid_q <= 1'b0;
    end else begin
      if (ins_q && !ins_sweep_q) begin
        present_q[ins_id_q] <= 1'b1;
      end
      if (srch_q && !srch_sweep_q) begin
        present_q[srch_val_q[AEG_RQT_W-1:0]] <= 1'b0;
      end
      ins_q <= ins;
      rem_q <= rem_any;
      quiet_q <= !rem_any && !ins && !take && !rel_go && !res_go;
      ins2_q <= ins_q;
      rem2_q <= rem_q;
      quiet2_q <= quiet_q;
      ins_rd_q <= ins && read_p3;
      ins_swp_q <= ins && swp_evict_p3;
      srch_q <= rem_any;
      new_sel_q <= take_mask | res_mask;
      new_valid_q <= take || res_assign;
    end
  end

  // a take and a resolution never come together
  always @(posedge clk) begin
    ins_rd_id_q <= id_p3;
    new_key_q <= take ? bankset_p3 : res_key;
    if (rem_self) begin
      srch_sweep_q <= swp_evict_p3;
      srch_val_q <= swp_evict_p3 ? bankset_p3 : {{(KEY_W - AEG_RQT_W) {1'b0}}, id_p3};
    end else if (pass) begin
      srch_sweep_q <= pass_sweep;
      srch_val_q <= pass_sweep ? bankset_p3 : {{(KEY_W - AEG_RQT_W) {1'b0}}, pass_id};
    end else if (res_assign) begin
      srch_sweep_q <= res_sweep;
      srch_val_q <= res_sweep ? res_key : {{(KEY_W - AEG_RQT_W) {1'b0}}, res_id};
    end
  end

  always @(posedge clk) begin
    rem2_sweep_q <= rem_sweep_q;
    rem2_id_q <= rem_id_q;
    rem2_key_q <= rem_key_q;
  end

  always @(posedge clk) begin
    if (ins) begin
      // the p2 match still holds, but for a resolution in the op's p2 cycle,
      // which may free or move the entry of its set
      ins_match_q <= match_p3 & ~res_mask_q;
      ins_sweep_q <= swp_evict_p3;
      ins_id_q <= id_p3;
      ins_key_q <= bankset_p3;
    end
    if (rem_self) begin
      rem_sweep_q <= swp_evict_p3;
      rem_id_q <= id_p3;
      rem_key_q <= bankset_p3;
    end else if (pass) begin
      rem_sweep_q <= pass_sweep;
      rem_id_q <= pass_id;
      rem_key_q <= bankset_p3;
    end else if (res_assign) begin
      rem_sweep_q <= res_sweep;
      rem_id_q <= res_id;
      rem_key_q <= res_key;
    end
  end

  // queue apply: the removed record's place closes up, a new one goes to the tail
  reg [QN-1:0] shift;
  reg [QN-1:0] kept_valid;
  reg [QN-1:0] tail_oh;

  // entries at and above the removed one move down, a log-depth prefix or
  always @(*) begin
    shift = rem_hit_q;
    for (x = 1; x < QN; x = x + x) begin
      shift = shift | (shift << x);
    end
    kept_valid = (q_valid_q & ~shift) | ({1'b0, q_valid_q[QN-1:1]} & shift);
    tail_oh = ~kept_valid & {kept_valid[QN-2:0], 1'b1};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid_q <= {QN{1'b0}};
    end else begin
      q_valid_q <= kept_valid | (ins_q ? tail_oh : {QN{1'b0}});
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < QN; i = i + 1) begin
      if (ins_q && tail_oh[i]) begin
        q_sweep_q[i] <= ins_sweep_q;
        q_id_q[i*AEG_RQT_W+:AEG_RQT_W] <= ins_id_q;
        q_key_q[i*KEY_W+:KEY_W] <= ins_key_q;
      end else if (shift[i] && (i < QN - 1)) begin
        q_sweep_q[i] <= q_sweep_q[(i+1)%QN];
        q_id_q[i*AEG_RQT_W+:AEG_RQT_W] <= q_id_q[((i+1)%QN)*AEG_RQT_W+:AEG_RQT_W];
        q_key_q[i*KEY_W+:KEY_W] <= q_key_q[((i+1)%QN)*KEY_W+:KEY_W];
      end
    end
  end

  // the removed record in the places it takes after this cycle's move, so
  // the move next cycle starts from a register. an insert and a removal
  // never come from one decision.
  reg [QN-1:0] rem_hit_next;

  always @(*) begin
    for (i = 0; i < QN; i = i + 1) begin
      if (ins_q && tail_oh[i]) begin
        rem_hit_next[i] = 1'b0;
      end else if (shift[i]) begin
        rem_hit_next[i] = (i < QN - 1) && rem_here[(i+1)%QN];
      end else begin
        rem_hit_next[i] = rem_here[i];
      end
    end
  end

  // records that stay next cycle, so the picks need not wait for the removal
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_hit_q <= {QN{1'b0}};
      live_q <= {QN{1'b0}};
    end else begin
      rem_hit_q <= rem_hit_next;
      live_q <= (kept_valid | (ins_q ? tail_oh : {QN{1'b0}})) & ~rem_hit_next;
    end
  end

  // the compares follow the previous cycle's decision and move with their records
  reg [QN-1:0] new_here;
  reg [QN-1:0] match_next[0:RSV_N-1];

  always @(*) begin
    for (i = 0; i < QN; i = i + 1) begin
      new_here[i] = new_valid_q && (q_key_q[i*KEY_W+:KEY_W] == new_key_q);
    end
    for (e = 0; e < RSV_N; e = e + 1) begin
      match_next[e] = new_sel_q[e] ? new_here : match_q[e];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < RSV_N; e = e + 1) begin
        match_q[e] <= {QN{1'b0}};
      end
    end else begin
      for (e = 0; e < RSV_N; e = e + 1) begin
        for (i = 0; i < QN; i = i + 1) begin
          if (ins_q && tail_oh[i]) begin
            match_q[e][i] <= ins_match_q[e];
          end else if (shift[i]) begin
            match_q[e][i] <= (i < QN - 1) && match_next[e][(i+1)%QN];
          end else begin
            match_q[e][i] <= match_next[e][i];
          end
        end
      end
    end
  end

  // wake of a released or resolved set, naming the read that now holds it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid_q <= 1'b0;
      wake_bankset_q <= {KEY_W{1'b0}};
      wake_rd_q <= 1'b0;
      wake_id_q <= {AEG_RQT_W{1'b0}};
    end else begin
      wake_valid_q <= rel_go || res_assign;
      wake_rd_q <= rel_go ? (pass && !pass_sweep) : (res_assign && !res_sweep);
      if (rel_go) begin
        wake_bankset_q <= bankset_p3;
        wake_id_q <= pass_id;
      end else if (res_assign) begin
        wake_bankset_q <= res_key;
        wake_id_q <= res_id;
      end
    end
  end

endmodule
