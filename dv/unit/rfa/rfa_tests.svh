  // directed tests run with socket 1 of four members, so the other sockets
  // are 0, 2 and 3 (sharer bits 0, 1 and 2)

  localparam logic [3:0] OTHERS = 4'b1101;

  function automatic logic [41:0] A(int tag, int set, int bank, int lidx);
    return line_addr(26'(tag), 8'(set), 2'(bank), 6'(lidx));
  endfunction

  // allocate 8 regions in one set, region i with lines[i] lines, and return their ways
  // the later lines are read in broadcast mode, so they do not wait for the first read
  task automatic fill_set(int bank, int set, int base_tag, int lines[8], output int way[8]);
    res_t r;
    logic filter_en;
    for (int i = 0; i < 8; i++) begin
      rd(A(base_tag + i, set, bank, 0), r);
      expect_(!r.retry && !r.park, $sformatf("fill read tag %0d line 0 not placed", base_tag + i));
      way[i] = r.way;
    end
    filter_en = cfg_filter_en;
    cfg_filter_en <= 1'b0;
    wait_cycles(2);
    for (int i = 0; i < 8; i++) begin
      for (int l = 1; l < lines[i]; l++) begin
        rd(A(base_tag + i, set, bank, l), r);
        expect_(!r.retry && !r.park, $sformatf("fill read tag %0d line %0d not placed", base_tag + i, l));
      end
    end
    cfg_filter_en <= filter_en;
    wait_cycles(2);
    for (int i = 0; i < 8; i++)
      for (int j = 0; j < i; j++) expect_(way[i] != way[j], "fill placed two regions in one way");
  endtask

  task automatic evict(logic [41:0] la, output res_t r);
    do_op(CH_REQ, mk_op(AEG_OP_EVICT_CLEAN, la, 2), r);
  endtask

  task automatic snoop(logic [41:0] la, int soc, bit inv, output res_t r);
    do_op(CH_SNP, mk_op(inv ? AEG_OP_SNP_INV : AEG_OP_SNP_SHARED, la, 5, soc), r);
  endtask

  task automatic merge(logic [41:0] la, logic [3:0] mset, logic [3:0] mpres, logic [3:0] mobs, output res_t r);
    do_op(CH_MRG, mk_op(AEG_OP_MERGE, la, 7, 0, mset, mpres, mobs), r);
  endtask

  task automatic wait_accepted(int seq);
    while (res_log[seq].acc < 0) @(negedge clk);
  endtask

  task automatic t_init();
    int s[5];
    res_t r;
    // offered during the walk, accepted only after it
    s[0] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(3, 1, 0, 0), 1));
    s[1] = push(CH_SNP, mk_op(AEG_OP_SNP_SHARED, A(4, 2, 0, 0), 2, 0));
    s[2] = push(CH_MRG, mk_op(AEG_OP_MERGE, A(5, 3, 0, 0), 3, 0, OTHERS, 0, 0));
    s[3] = push(CH_RPL, mk_op(AEG_OP_RD_OWN, A(6, 4, 0, 0), 4));
    s[4] = push(CH_SWP, mk_op(AEG_OP_SWP_DEPART, A(0, 5, 0, 0), 0, 2));
    wait_init();
    for (int i = 0; i < 5; i++) wait_seq(s[i]);
    r = res(s[0]);
    expect_(!r.hit && !r.retry && r.rstate == AEG_RS_INV && r.sset == OTHERS, "first read after the walk");
    r = res(s[1]);
    expect_(!r.hit && !r.line_pres && !r.region_pres, "snoop to an empty filter");
    settle();
    // reset in the middle of traffic, then the walk again
    auto_retire = 1;
    auto_free = 1;
    gap_pct = 10;
    gen_sets = 2;
    gen_tags = 12;
    gen_set_list[0] = 10'h013;
    gen_set_list[1] = 10'h2A1;
    gen_rate = '{10, 30, 60, 15, 0};
    gen_on = 1;
    wait_cycles(800);
    do_reset(3);
    gen_on = 0;
    foreach (chq[c]) chq[c].delete();
    wait_init();
    s[0] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(3, 1, 0, 0), 1));
    wait_seq(s[0]);
    r = res(s[0]);
    expect_(!r.hit && r.rstate == AEG_RS_INV, "read after a reset under traffic misses");
    gen_on = 1;
    wait_cycles(800);
    gen_on = 0;
  endtask

  task automatic t_hit();
    res_t r;
    int w0;
    wait_init();
    rd(A(5, 3, 1, 3), r);
    expect_(!r.hit && !r.retry && !r.park && r.sset == OTHERS && r.rstate == AEG_RS_INV, "miss allocates");
    w0 = r.way;
    retire_all();
    settle();
    rd(A(5, 3, 1, 9), r, 1);
    expect_(r.hit && r.way == w0 && r.rstate == AEG_RS_UNK && r.sset == OTHERS, "second line hits Unknown");
    retire_all();
    settle();
    evict(A(5, 3, 1, 3), r);
    expect_(r.hit, "eviction hits");
    snoop(A(5, 3, 1, 3), 0, 0, r);
    expect_(r.hit && !r.line_pres && r.region_pres, "snoop after eviction sees no line");
    snoop(A(5, 3, 1, 9), 0, 0, r);
    expect_(r.hit && r.line_pres && r.region_pres, "snoop sees the other line");
    rd(A(5, 3, 1, 3), r);
    expect_(r.hit && r.rstate == AEG_RS_UNK && r.rshr == 4'b0001, "snoop recorded its requester");
  endtask

  task automatic t_miss_alloc();
    res_t r;
    int way[8];
    int lines[8] = '{1, 2, 3, 2, 4, 2, 3, 2};
    wait_init();
    fill_set(2, 7, 1, lines, way);
    retire_all();
    settle();
    rd(A(20, 7, 2, 0), r);
    expect_(!r.retry && r.way == way[0] && r.vic_valid && r.vic_region == {26'd1, 8'd7, 2'd2} &&
            r.vic_pres == 64'h1, "fewest lines is the victim");
    // a region with no lines left is dropped
    evict(A(2, 7, 2, 0), r);
    evict(A(2, 7, 2, 1), r);
    retire_all();
    settle();
    rd(A(21, 7, 2, 5), r);
    expect_(!r.retry && r.way == way[1] && !r.vic_valid, "empty region dropped");
  endtask

  task automatic t_snoop_sets();
    res_t r;
    wait_init();
    rd(A(1, 5, 0, 0), r);
    retire_all();
    settle();
    rd(A(1, 5, 0, 1), r);
    expect_(r.hit && r.rstate == AEG_RS_UNK && r.sset == OTHERS, "Unknown snoops every other member");
    merge(A(1, 5, 0, 0), OTHERS, 4'b0100, 4'b0000, r);
    rd(A(1, 5, 0, 2), r);
    expect_(r.hit && r.rstate == AEG_RS_SHD && r.rshr == 4'b0100 && r.sset == 4'b0100, "Shared snoops its sharers");
    cfg_members <= 4'b1011;
    wait_cycles(2);
    rd(A(1, 5, 0, 3), r);
    expect_(r.hit && r.sset == 4'b0000, "sharers masked by members");
    rd(A(9, 5, 0, 3), r);
    expect_(!r.hit && r.sset == 4'b1001, "miss snoops every other member");
    cfg_members <= 4'b1111;
    rd(A(2, 5, 0, 0), r);
    merge(A(2, 5, 0, 0), OTHERS, 4'b0000, 4'b0000, r);
    rd(A(2, 5, 0, 1), r);
    expect_(r.hit && r.rstate == AEG_RS_PRV && r.sset == 4'b0000, "Private snoops nobody");
    cfg_filter_en <= 1'b0;
    wait_cycles(2);
    rd(A(2, 5, 0, 2), r);
    expect_(r.hit && r.rstate == AEG_RS_PRV && r.sset == OTHERS && !r.cancelled, "broadcast mode");
    cfg_filter_en <= 1'b1;
    wait_cycles(2);
    rd(A(2, 5, 0, 3), r);
    expect_(r.hit && r.sset == 4'b0000, "filter enabled again");
  endtask

  task automatic t_snoop_private();
    res_t r;
    wait_init();
    rd(A(3, 6, 3, 4), r);
    merge(A(3, 6, 3, 4), OTHERS, 4'b0000, 4'b0000, r);
    snoop(A(3, 6, 3, 4), 3, 0, r);
    expect_(r.hit && r.rstate == AEG_RS_PRV && r.line_pres && r.region_pres, "snoop finds Private");
    rd(A(3, 6, 3, 5), r);
    expect_(r.hit && r.rstate == AEG_RS_SHD && r.rshr == 4'b1000 && r.sset == 4'b1000, "snoop turned Private into Shared");
    // a snoop to a region the filter does not hold
    snoop(A(4, 6, 3, 0), 0, 1, r);
    expect_(!r.hit && !r.line_pres && !r.region_pres, "snoop miss");
  endtask

  task automatic t_snpinv();
    res_t r;
    wait_init();
    rd(A(4, 8, 1, 2), r);
    snoop(A(4, 8, 1, 2), 0, 1, r);
    expect_(r.hit && r.line_pres, "SnpInv with the line busy");
    snoop(A(4, 8, 1, 2), 2, 0, r);
    expect_(r.line_pres, "line busy keeps the presence bit");
    retire_all();
    settle();
    snoop(A(4, 8, 1, 2), 0, 1, r);
    expect_(r.line_pres, "SnpInv without busy line");
    snoop(A(4, 8, 1, 2), 2, 0, r);
    expect_(!r.line_pres && !r.region_pres, "SnpInv cleared the last line");
    rd(A(4, 8, 1, 7), r);
    expect_(r.hit && r.rshr == 4'b0101, "both requesters recorded");
    snoop(A(4, 8, 1, 6), 3, 0, r);
    expect_(!r.line_pres && r.region_pres, "tracker in the region makes it present");
  endtask

  // move one region of a full set into a slot and return the slot; the
  // other regions stay pinned so the victim does not depend on the count
  task automatic make_victim(int bank, int set, int base_tag, output int slot_idx);
    res_t r;
    int way[8];
    int lines[8] = '{1, 2, 2, 2, 2, 2, 2, 2};
    fill_set(bank, set, base_tag, lines, way);
    retire_line(A(base_tag, set, bank, 0));
    settle();
    rd(A(base_tag + 20, set, bank, 0), r);
    expect_(r.vic_valid && r.vic_region == {26'(base_tag), 8'(set), 2'(bank)}, "victim moved to a slot");
    slot_idx = r.vic_slot;
    retire_all();
    settle();
  endtask

  task automatic t_evict();
    res_t r;
    int k;
    wait_init();
    rd(A(6, 9, 0, 1), r);
    retire_all();
    settle();
    rd(A(6, 9, 0, 2), r);
    retire_all();
    settle();
    evict(A(6, 9, 0, 1), r);
    do_op(CH_REQ, mk_op(AEG_OP_WB_DIRTY, A(6, 9, 0, 2), 3), r);
    expect_(r.hit, "WbDirty hits");
    snoop(A(6, 9, 0, 2), 0, 0, r);
    expect_(!r.line_pres && !r.region_pres, "evictions cleared the region");
    make_victim(1, 12, 40, k);
    rd(A(40, 12, 1, 1), r);
    rd(A(41, 12, 1, 0), r);
    // the region held by a slot loses its bit there
    snoop(A(40, 12, 1, 0), 0, 0, r);
    expect_(r.slot_hit && r.slot == k && r.line_pres && r.region_pres, "snoop answered from the slot");
    evict(A(40, 12, 1, 0), r);
    expect_(!r.hit && r.slot_hit && r.slot == k, "eviction to a slot region");
    snoop(A(40, 12, 1, 0), 0, 0, r);
    expect_(r.slot_hit && !r.line_pres && r.region_pres, "slot bit cleared");
  endtask

  task automatic t_slot_park();
    res_t r;
    int k;
    wait_init();
    make_victim(2, 30, 60, k);
    rd(A(60, 30, 2, 5), r);
    expect_(r.park && !r.hit && !r.retry && r.slot_hit && r.slot == k, "read to a slot region parks");
    do_op(CH_RPL, mk_op(AEG_OP_RD_OWN, A(60, 30, 2, 6), 9), r);
    expect_(r.park, "re-entry parks again");
    free_slot(k);
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_OWN, A(60, 30, 2, 6), 9), r);
    expect_(!r.park && !r.hit && !r.retry, "read allocates after the slot frees");
  endtask

  task automatic t_merge();
    res_t r;
    wait_init();
    rd(A(7, 11, 3, 0), r);
    merge(A(7, 11, 3, 0), OTHERS, 4'b0101, 4'b0000, r);
    expect_(r.hit && r.rstate == AEG_RS_UNK, "merge into Unknown");
    rd(A(7, 11, 3, 1), r);
    expect_(r.rstate == AEG_RS_SHD && r.rshr == 4'b0101, "Unknown became Shared");
    merge(A(7, 11, 3, 0), 4'b0101, 4'b0000, 4'b0100, r);
    rd(A(7, 11, 3, 2), r);
    expect_(r.rstate == AEG_RS_SHD && r.rshr == 4'b0100, "observed snoop keeps its bit");
    merge(A(7, 11, 3, 0), 4'b1000, 4'b1000, 4'b0000, r);
    rd(A(7, 11, 3, 3), r);
    expect_(r.rshr == 4'b1100, "present sets a bit");
    merge(A(7, 11, 3, 0), 4'b0001, 4'b0000, 4'b0000, r);
    rd(A(7, 11, 3, 4), r);
    expect_(r.rshr == 4'b1100, "absent socket that was no sharer");
    merge(A(7, 11, 3, 0), 4'b1100, 4'b0000, 4'b0000, r);
    rd(A(7, 11, 3, 5), r);
    expect_(r.rstate == AEG_RS_PRV && r.rshr == 4'b0000, "Shared with no sharer left became Private");
    rd(A(8, 11, 3, 0), r);
    merge(A(8, 11, 3, 0), OTHERS, 4'b0000, 4'b0000, r);
    rd(A(8, 11, 3, 1), r);
    expect_(r.rstate == AEG_RS_PRV, "Unknown with nobody present became Private");
    merge(A(9, 11, 3, 0), OTHERS, OTHERS, 4'b0000, r);
    expect_(!r.hit, "merge to an absent region");
    rd(A(9, 11, 3, 0), r);
    expect_(!r.hit, "merge allocated nothing");
  endtask

  task automatic t_way_mask();
    res_t r;
    int s;
    wait_init();
    cfg_way_mask <= 8'h0F;
    wait_cycles(2);
    for (int i = 0; i < 4; i++) begin
      rd(A(10 + i, 40, 1, 0), r);
      expect_(!r.retry && r.way < 4, "allocation inside the way mask");
    end
    rd(A(14, 40, 1, 0), r);
    expect_(r.retry && !r.vic_valid, "active ways pinned gives Retry");
    cfg_way_mask <= 8'hFF;
    wait_cycles(2);
    rd(A(14, 40, 1, 0), r);
    expect_(!r.retry && r.way >= 4, "mask widened");
    retire_all();
    settle();
    cfg_way_mask <= 8'h30;
    wait_cycles(2);
    rd(A(15, 41, 1, 0), r);
    expect_(!r.retry && (r.way == 4 || r.way == 5), "two-way mask");
    cfg_way_mask <= 8'hFF;
  endtask

  task automatic t_pinned_retry();
    res_t r;
    int way[8];
    int lines[8] = '{1, 2, 2, 2, 2, 2, 2, 2};
    int k;
    wait_init();
    fill_set(0, 50, 1, lines, way);
    rd(A(30, 50, 0, 0), r);
    expect_(r.retry && !r.vic_valid, "all ways pinned");
    // fill every slot from other sets
    for (int i = 0; i < 4; i++) make_victim(i, 60 + i, 100 + 30 * i, k);
    retire_line(A(1, 50, 0, 0));
    settle();
    rd(A(30, 50, 0, 0), r);
    expect_(r.retry && !r.vic_valid, "no free slot for a victim with lines");
    free_slot(2);
    settle();
    rd(A(30, 50, 0, 0), r);
    expect_(!r.retry && r.way == way[0] && r.vic_valid && r.vic_slot == 2, "victim takes the freed slot");
  endtask

  task automatic t_wake();
    res_t r;
    int way[8];
    int lines[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
    int s;
    int k;
    wait_init();
    fill_set(3, 70, 1, lines, way);
    s = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(30, 70, 3, 0), 1));
    wait_accepted(s);
    foreach (trk[i]) if (trk[i].valid && trk[i].line == A(4, 70, 3, 0)) trk_end[i] = res_log[s].acc + 2;
    wait_seq(s);
    r = res(s);
    expect_(r.retry && r.wake, "retirement in flight sets wake");
    settle();
    rd(A(30, 70, 3, 0), r);
    expect_(!r.retry && r.way == way[3], "retry succeeds after the wake");
    // slot release in flight
    make_victim(0, 80, 200, k);
    s = push(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(200, 80, 0, 3), 1));
    wait_accepted(s);
    slot_end[k] = res_log[s].acc + 2;
    wait_seq(s);
    r = res(s);
    expect_(r.park && r.wake, "slot release in flight sets wake");
    // no event, no wake
    rd(A(31, 70, 3, 0), r);
    expect_(!r.wake, "no wake without an event");
  endtask

  task automatic t_same_set();
    res_t r;
    int way[8];
    int lines[8] = '{2, 1, 2, 2, 2, 2, 2, 2};
    int s[4];
    int k;
    wait_init();

    // two ops to one set offered together
    rd(A(1, 90, 2, 0), r);
    s[0] = push(CH_SNP, mk_op(AEG_OP_SNP_SHARED, A(1, 90, 2, 0), 3, 0));
    s[1] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 90, 2, 1), 4));
    s[2] = push(CH_MRG, mk_op(AEG_OP_MERGE, A(1, 90, 2, 0), 5, 0, OTHERS, 4'b0001, 0));
    for (int i = 0; i < 3; i++) wait_seq(s[i]);
    expect_(n_same_set_block > 0, "same-set wait seen");
    retire_all();
    settle();

    // a miss two ops behind a hit in the same set sees the hit's pin
    fill_set(2, 91, 1, lines, way);
    retire_line(A(1, 91, 2, 0));
    retire_line(A(1, 91, 2, 1));
    settle();
    s[0] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 91, 2, 5), 1));
    s[1] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 92, 2, 0), 2));
    s[2] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(30, 91, 2, 0), 3));
    for (int i = 0; i < 3; i++) wait_seq(s[i]);
    expect_(res(s[1]).acc == res(s[0]).acc + 1 && res(s[2]).acc == res(s[1]).acc + 1, "hit, other set, miss back to back");
    expect_(res(s[0]).hit && res(s[0]).way == way[0], "hit");
    expect_(res(s[2]).retry && !res(s[2]).vic_valid, "miss behind the hit finds every way pinned");
    retire_all();
    settle();

    // a snoop directly behind a miss that evicts the snooped region
    fill_set(3, 93, 1, lines, way);
    retire_line(A(2, 93, 3, 0));
    settle();
    s[0] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(40, 93, 3, 0), 1));
    s[1] = push(CH_SNP, mk_op(AEG_OP_SNP_SHARED, A(2, 93, 3, 0), 6, 0), s[0]);
    wait_seq(s[0]);
    wait_seq(s[1]);
    expect_(res(s[1]).acc == res(s[0]).acc + 2, "snoop two cycles behind the miss");
    expect_(res(s[0]).vic_valid && res(s[0]).vic_region == {26'd2, 8'd93, 2'd3}, "miss evicted the region");
    k = res(s[0]).vic_slot;
    expect_(res(s[1]).slot_hit && res(s[1]).slot == k && res(s[1]).line_pres && res(s[1]).region_pres,
            "snoop sees the slot");
    retire_all();
    settle();

    // a SnpInv directly behind a miss to its line sees the new pin
    fill_set(0, 95, 1, lines, way);
    retire_line(A(2, 95, 0, 0));
    settle();
    s[0] = push(CH_REQ, mk_op(AEG_OP_RD_OWN, A(41, 95, 0, 4), 1));
    s[1] = push(CH_SNP, mk_op(AEG_OP_SNP_INV, A(41, 95, 0, 4), 7, 3), s[0]);
    wait_seq(s[0]);
    wait_seq(s[1]);
    expect_(res(s[1]).acc == res(s[0]).acc + 2, "SnpInv two cycles behind the miss");
    expect_(res(s[1]).hit && res(s[1]).line_pres && res(s[1]).rstate == AEG_RS_UNK, "SnpInv sees the new entry");
    snoop(A(41, 95, 0, 4), 0, 0, r);
    expect_(r.line_pres, "line busy kept the presence bit");
    retire_all();
    settle();
  endtask

  task automatic t_sweep();
    res_t r;
    int way[8];
    int lines[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
    int w4;
    int w7;
    wait_init();

    // departure
    rd(A(1, 20, 1, 0), r);
    merge(A(1, 20, 1, 0), OTHERS, 4'b0101, 0, r);
    rd(A(2, 20, 1, 0), r);
    merge(A(2, 20, 1, 0), OTHERS, 4'b0100, 0, r);
    retire_all();
    settle();
    do_op(CH_SWP, mk_op(AEG_OP_SWP_DEPART, A(0, 20, 1, 0), 0, 2), r);
    expect_(!r.swp_pinned && !r.vic_valid, "departure sweep");
    rd(A(1, 20, 1, 1), r);
    expect_(r.rstate == AEG_RS_SHD && r.rshr == 4'b0001, "departed sharer cleared");
    rd(A(2, 20, 1, 1), r);
    expect_(r.rstate == AEG_RS_PRV && r.rshr == 4'b0000, "Shared with no sharer left became Private");
    retire_all();
    settle();

    // way sweep: one region with lines, two without, one pinned
    fill_set(1, 21, 1, lines, way);
    for (int i = 0; i < 8; i++) begin
      if (way[i] == 5 || way[i] == 6) evict(A(1 + i, 21, 1, 0), r);
      if (way[i] == 4) w4 = i;
      if (way[i] == 7) w7 = i;
    end
    for (int i = 0; i < 8; i++) if (way[i] != 7) retire_line(A(1 + i, 21, 1, 0));
    settle();
    cfg_way_mask <= 8'h0F;
    wait_cycles(2);
    do_op(CH_SWP, mk_op(AEG_OP_SWP_WAY, A(0, 21, 1, 0)), r);
    expect_(r.swp_pinned && r.vic_valid && r.vic_region == {26'(1 + w4), 8'd21, 2'd1}, "way sweep");
    retire_all();
    settle();
    do_op(CH_SWP, mk_op(AEG_OP_SWP_WAY, A(0, 21, 1, 0)), r);
    expect_(!r.swp_pinned && r.vic_valid && r.vic_region == {26'(1 + w7), 8'd21, 2'd1}, "way sweep revisit");
    cfg_way_mask <= 8'hFF;
    wait_cycles(2);

    // flush sweep
    rd(A(1, 22, 1, 0), r);
    rd(A(2, 22, 1, 0), r);
    evict(A(2, 22, 1, 0), r);
    retire_all();
    settle();
    do_op(CH_SWP, mk_op(AEG_OP_SWP_FLUSH, A(0, 22, 1, 0)), r);
    expect_(!r.swp_pinned && r.vic_valid && r.vic_region == {26'd1, 8'd22, 2'd1}, "flush sweep");
    rd(A(2, 22, 1, 0), r);
    expect_(!r.hit, "flushed entry gone");
  endtask

  task automatic t_random(int cycles);
    wait_init();
    socket_id = 2'(urange(0, 3));
    cfg_members <= 4'(rnd()) | (4'b1 << socket_id) | (4'b1 << ((socket_id + 1) % 4));
    wait_cycles(2);
    auto_retire = 1;
    auto_free = 1;
    gen_sets = 4;
    gen_tags = 14;
    for (int i = 0; i < gen_sets; i++) gen_set_list[i] = 10'(rnd());
    gen_set_list[1] = {gen_set_list[0][9:2] ^ 8'h01, gen_set_list[0][1:0]};
    reenter = 1;
    gen_on = 1;
    wait_cycles(cycles);
    gen_on = 0;
    auto_retire = 1;
    // waiting reads are dropped, so the final contents are stable
    reenter = 0;
    parked.delete();
  endtask

  // a read refused for a pinned way reserves its set, and new hits wait
  task automatic t_reserve();
    res_t r;
    wait_init();
    cfg_way_mask <= 8'h01;
    wait_cycles(2);
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 120, 2, 0), 10), r);
    expect_(!r.retry && r.way == 0, "hot region in the only active way");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 120, 2, 0), 20), r);
    expect_(r.retry && !r.vic_valid, "waiter gets Retry for the pinned way");

    // hits by other trackers are refused on both read channels
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 120, 2, 1), 11), r);
    expect_(r.retry && !r.hit, "new hit refused while the set is reserved");
    do_op(CH_RPL, mk_op(AEG_OP_RD_OWN, A(1, 120, 2, 2), 12), r);
    expect_(r.retry && !r.hit, "re-entry of another tracker refused");

    // snoops, merges and evictions go on
    snoop(A(1, 120, 2, 0), 0, 0, r);
    expect_(r.hit && r.line_pres, "snoop in a reserved set");
    merge(A(1, 120, 2, 0), OTHERS, 4'b0001, 4'b0000, r);
    expect_(r.hit, "merge in a reserved set");
    evict(A(1, 120, 2, 0), r);
    expect_(r.hit, "eviction in a reserved set");

    // the holder passes, and another set is not held back
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(2, 120, 2, 0), 20), r);
    expect_(r.retry, "holder still finds the way pinned");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 121, 2, 0), 13), r);
    expect_(!r.retry, "another set is not reserved");
    retire_all();
    settle();
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(3, 120, 2, 0), 30), r);
    expect_(r.retry && !r.hit, "reservation outlasts the pin");
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(2, 120, 2, 0), 20), r);
    expect_(!r.retry && !r.hit && r.way == 0, "holder allocates the freed way");

    // passed to the first refused read: the old region now misses and its reader waits in turn
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(1, 120, 2, 1), 11), r);
    expect_(r.retry && !r.hit, "next holder finds the way pinned");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 120, 2, 1), 21), r);
    expect_(r.retry && !r.hit, "hit on the new entry refused");
    retire_all();
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(1, 120, 2, 1), 11), r);
    expect_(!r.retry && r.way == 0 && r.vic_valid, "second holder served");
    retire_line(A(1, 120, 2, 1));
    settle();
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 120, 2, 2), 22), r);
    expect_(r.retry && !r.hit, "a new read is refused while reads wait");

    // the refused reads are served in the order they were first refused
    begin
      int ids[4] = '{12, 30, 21, 22};
      logic [41:0] las[4];
      las = '{A(1, 120, 2, 2), A(3, 120, 2, 0), A(2, 120, 2, 1), A(1, 120, 2, 2)};
      for (int k = 0; k < 4; k++) begin
        retire_all();
        for (int j = 0; j < 4; j++) free_slot(j);
        settle();
        if (k < 3) begin
          do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, las[k+1], ids[k+1]), r);
          expect_(r.retry && !r.hit, $sformatf("waiter %0d refused before waiter %0d", ids[k+1], ids[k]));
        end
        do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, las[k], ids[k]), r);
        expect_(!r.retry, $sformatf("waiter %0d served in its turn", ids[k]));
      end
    end
    retire_all();
    for (int j = 0; j < 4; j++) free_slot(j);
    settle();
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 120, 2, 3), 23), r);
    expect_(!r.retry, "reads pass once every waiter is served");
    retire_all();
    for (int j = 0; j < 4; j++) free_slot(j);
    settle();

    // four reservations at most, a fifth waiting set takes none
    for (int i = 0; i < 5; i++) begin
      do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 130 + i, 0, 0), 40 + i), r);
      do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 130 + i, 0, 0), 50 + i), r);
      expect_(r.retry, "waiter of a pinned set");
    end
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 133, 0, 1), 60), r);
    expect_(r.retry && !r.hit, "fourth reserved set refuses hits");
    retire_line(A(1, 134, 0, 0));
    settle();
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 134, 0, 1), 61), r);
    expect_(r.hit, "fifth set has no reservation");
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    for (int i = 0; i < 4; i++) begin
      do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(2, 130 + i, 0, 0), 50 + i), r);
      expect_(!r.retry, "holders served");
      if (r.vic_valid) free_slot(r.vic_slot);
      settle();
    end

    // the first release with no waiter of its set goes to the waiter of the fifth set
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(3, 134, 0, 0), 62), r);
    expect_(r.retry && !r.hit, "fifth set reserved for its waiter");
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(2, 134, 0, 0), 54), r);
    expect_(!r.retry, "waiter of the fifth set served");
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    cfg_way_mask <= 8'hFF;
    wait_cycles(2);
  endtask

  // a sweep that meets a pinned entry reserves the set until it is done
  task automatic t_reserve_sweep();
    res_t r;
    int way[8];
    int lines[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
    int w7;
    int w0;
    wait_init();
    fill_set(3, 140, 1, lines, way);
    for (int i = 0; i < 8; i++) begin
      if (way[i] == 7) w7 = i;
      if (way[i] == 0) w0 = i;
      if (way[i] != 7) retire_line(A(1 + i, 140, 3, 0));
    end
    settle();
    cfg_way_mask <= 8'h7F;
    wait_cycles(2);
    do_op(CH_SWP, mk_op(AEG_OP_SWP_WAY, A(0, 140, 3, 0)), r);
    expect_(r.swp_pinned && !r.vic_valid, "sweep meets the pinned entry");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1 + w7, 140, 3, 1), 5), r);
    expect_(r.retry && !r.hit, "hit on the pinned entry refused during the sweep");
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(1 + w0, 140, 3, 1), 6), r);
    expect_(r.retry && !r.hit, "hit on an active way refused during the sweep");
    snoop(A(1 + w7, 140, 3, 0), 2, 0, r);
    expect_(r.hit && r.line_pres, "snoop during the sweep");
    retire_all();
    settle();
    do_op(CH_SWP, mk_op(AEG_OP_SWP_WAY, A(0, 140, 3, 0)), r);
    expect_(!r.swp_pinned && r.vic_valid && r.vic_region == {26'(1 + w7), 8'd140, 2'd3}, "sweep revisit evicts");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1 + w0, 140, 3, 1), 6), r);
    expect_(r.retry && !r.hit, "passed to the first refused read");
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(1 + w7, 140, 3, 1), 5), r);
    expect_(!r.retry && !r.park, "first refused read served");
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(1 + w0, 140, 3, 1), 6), r);
    expect_(!r.retry && !r.park, "second refused read served");
    retire_all();
    settle();
    cfg_way_mask <= 8'hFF;
    wait_cycles(2);
  endtask

  // hot regions that new hits keep pinned, with reads of other regions of
  // the set and a way sweep waiting; every waiter must be served in bounded time
  task automatic t_random_starve(int cycles);
    logic [9:0] keys[3];
    res_t r;
    int hot;
    wait_init();
    for (int i = 0; i < 3; i++) keys[i] = 10'(rnd());
    keys[1] = {keys[0][9:2] ^ 8'h01, keys[0][1:0]};
    keys[2] = {keys[0][9:2] ^ 8'h02, keys[0][1:0]};
    auto_retire = 1;
    auto_free = 1;
    trk_life_min = 100;
    trk_life_max = 400;
    slot_life_max = 60;
    gap_pct = 5;
    starve_mode = 1;
    reenter = 1;
    // the pins present at a take retire within trk_life_max, then the holder
    // re-enters behind at most 96 other re-entries and may wait for a slot
    rsv_bound = trk_life_max + 1000;
    waiter_tag = 1000;

    // one active way holding one hot region
    cfg_way_mask <= 8'h01;
    wait_cycles(2);
    starve_key = keys[0];
    hot_tag[0] = 1;
    hot_n = 1;
    hot_pct = 4;
    waiter_pm = 2;
    starve_on = 1;
    wait_cycles(cycles / 3);

    // eight active ways holding eight hot regions
    cfg_way_mask <= 8'hFF;
    starve_key = keys[1];
    for (int i = 0; i < 8; i++) hot_tag[i] = 1 + i;
    hot_n = 8;
    hot_pct = 12;
    waiter_pm = 4;
    wait_cycles(cycles / 3);

    // a way sweep of a hot region that new hits keep pinned
    waiter_pm = 0;
    hot_n = 0;
    cfg_way_mask <= 8'h03;
    starve_key = keys[2];
    wait_cycles(2);
    for (int t = 0; t < 2; t++) begin
      int id;
      id = alloc_id();
      do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, {26'(1 + t), keys[2], 6'd0}, id), r);
      expect_(!r.retry && r.way < 2, "sweep set filled");
      if (r.way == 1) hot = 1 + t;
    end
    cfg_way_mask <= 8'h01;
    hot_tag[0] = hot;
    hot_n = 1;
    hot_pct = 4;
    wait_cycles(600);
    swp_op = mk_op(AEG_OP_SWP_WAY, {26'b0, keys[2], 6'b0});
    swp_due = cyc;
    swp_done = 0;
    swp_drive = 1;
    begin
      longint start;
      start = cyc;
      while (!swp_done && cyc - start < rsv_bound + 2000) @(posedge clk);
      if (!swp_done) fail("starve.sweep", $sformatf("way sweep of a hot set unfinished after %0d cycles", cyc - start));
      else $display("way sweep of the hot set finished in %0d cycles, %0d visits", cyc - start, n_swp_visits);
    end
    swp_drive = 0;
    wait_cycles(cycles / 6);

    // no new reads, every waiting read is served
    starve_on = 0;
    begin
      longint start;
      bit busy;
      start = cyc;
      do begin
        @(posedge clk);
        busy = 0;
        foreach (id_busy[k]) if (id_busy[k]) busy = 1;
      end while (busy && cyc - start < 20000);
      if (busy) fail("starve.drain", "reads still waiting 20000 cycles after the traffic stopped");
    end
    reenter = 0;
    parked.delete();
    cfg_way_mask <= 8'hFF;
    if (n_rsv_take == 0) fail("vacuous", "no reservation taken");
    check_wait_bound();
  endtask

  // hits in sets 142 and 143, one a cycle, keep a read in p3 and the
  // resolution off until the model holds the pipeline or stop() is called
  int hit_line;
  int hit_id;

  function automatic void push_hit();
    hit_line = hit_line % 63 + 1;
    hit_id = (hit_id < 70 || hit_id >= 95) ? 70 : hit_id + 1;
    void'(push(CH_REQ, mk_op(AEG_OP_RD_SHARED, (hit_line % 2) ? A(1, 142, 3, hit_line) : A(1, 143, 1, hit_line),
                            hit_id)));
  endfunction

  function automatic int res_wait_max();
    int m;
    m = 0;
    foreach (res_wait[i]) if (res_wait[i] > m) m = res_wait[i];
    return m;
  endfunction

  task automatic hold_setup();
    res_t r;
    gap_pct = 0;
    cfg_filter_en <= 1'b0;
    cfg_way_mask <= 8'h01;
    wait_cycles(2);
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 142, 3, 0), 61), r);
    expect_(!r.retry, "set 142 allocated");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 143, 1, 0), 62), r);
    expect_(!r.retry, "set 143 allocated");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 141, 2, 0), 60), r);
    expect_(!r.retry, "set 141 pinned");
  endtask

  task automatic hold_cleanup();
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
  endtask

  // a record of a set without a reservation makes a free entry due. hits keep
  // the resolution off until the hold, and the waiter re-enters just before it
  // and allocates, so nothing is left to resolve and the hold must end.
  task automatic hold_ends_undue();
    res_t r;
    int s_w;
    int s_z;
    int s_re;
    int undue;
    int held;
    int wakes;
    logic filter_en;
    filter_en = cfg_filter_en;
    hold_setup();
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 130, 0, 0), 40), r);
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 130, 0, 0), 50), r);
    expect_(r.retry && !r.hit, "reader of a pinned set takes a reservation");
    settle();
    undue = n_hold_undue;
    held = n_res_hold;
    wakes = rsv_wake_cyc.size();

    // a refused read adds a record, so the pinned read behind it takes none
    s_w = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(3, 130, 0, 0), 51));
    s_z = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 141, 2, 0), 64));
    push_hit();
    begin
      longint start;
      bit retired;
      start = cyc;
      retired = 0;
      while (res_wait_max() < 12 && cyc - start < 200) begin
        if (chq[CH_REQ].size() < 2) push_hit();
        if (!retired && res(s_z).done) begin
          retire_line(A(1, 141, 2, 0));
          retired = 1;
        end
        @(posedge clk);
      end
    end
    s_re = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 141, 2, 0), 64));
    wait_seq(s_re);
    settle();
    expect_(res(s_w).retry && !res(s_w).hit, "read of the reserved set refused");
    expect_(res(s_z).retry && !res(s_z).hit, "read of the pinned set waits");
    expect_(!res(s_re).retry && res(s_re).way == 0, "waiter allocates during the hold");
    expect_(n_res_hold > held, "resolution hold raised");
    expect_(n_hold_undue == undue + 1, "hold ended with nothing left to resolve");
    expect_(rsv_wake_cyc.size() == wakes, "no resolution made");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 142, 3, 0), 65), r);
    expect_(r.hit && !r.retry, "filter takes ops after the hold");

    hold_cleanup();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(2, 130, 0, 0), 50), r);
    expect_(!r.retry, "holder served");
    hold_cleanup();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(3, 130, 0, 0), 51), r);
    expect_(!r.retry, "waiter served");
    hold_cleanup();
    cfg_filter_en <= filter_en;
    wait_cycles(2);
  endtask

  // two holders released one cycle apart behind an older waiter of a set
  // without a reservation, so both entries are pending and due together.
  // hits keep them off until the hold, which must last until both are made.
  task automatic hold_two_due();
    res_t r;
    int s[2];
    int s_w;
    int chain;
    int held;
    int due_max;
    logic filter_en;
    filter_en = cfg_filter_en;
    hold_setup();
    for (int i = 0; i < 4; i++) begin
      do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 130 + i, 0, 0), 40 + i), r);
      do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 130 + i, 0, 0), 50 + i), r);
      expect_(r.retry && !r.hit, "reader of a pinned set takes a reservation");
    end
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(3, 141, 2, 0), 66), r);
    expect_(r.retry && !r.hit, $sformatf("read of set 141 waits without a reservation, retry %0d hit %0d way %0d",
                                         r.retry, r.hit, r.way));
    retire_line(A(1, 130, 0, 0));
    retire_line(A(1, 131, 0, 0));
    settle();
    chain = n_hold_chain;
    held = n_res_hold;
    due_max = res_due_max;
    res_due_max = 0;

    s[0] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 130, 0, 0), 50));
    s[1] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 131, 0, 0), 51));
    push_hit();
    push_hit();
    begin
      longint start;
      start = cyc;
      while (!res_hold && cyc - start < 200) begin
        if (chq[CH_REQ].size() < 2) push_hit();
        @(posedge clk);
      end
    end
    settle();
    expect_(!res(s[0]).retry && !res(s[1]).retry, "both holders served");
    expect_(res(s[1]).acc == res(s[0]).acc + 1, "holders released one cycle apart");
    expect_(n_res_hold > held, "resolution hold raised");
    expect_(n_hold_chain > chain, "hold kept past the first resolution");
    expect_(res_due_max > RES_WAIT && res_due_max <= RES_BOUND,
            $sformatf("second resolution waited %0d cycles", res_due_max));
    $display("two due: longest resolution wait %0d cycles", res_due_max);
    if (due_max > res_due_max) res_due_max = due_max;

    hold_cleanup();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(3, 141, 2, 0), 66), r);
    expect_(!r.retry, "older waiter served");
    for (int i = 2; i < 4; i++) begin
      hold_cleanup();
      do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(2, 130 + i, 0, 0), 50 + i), r);
      expect_(!r.retry, "holders served");
    end
    hold_cleanup();
    cfg_filter_en <= filter_en;
    wait_cycles(2);
  endtask

  // six sets of one active way each, kept pinned by hot reads, so that
  // reservations are released and passed while refused reads of the other
  // sets keep making records. every resolution must come within its bound,
  // which the bench checks in every cycle, and every waiter within its own.
  task automatic t_starve_resolve(int cycles);
    wait_init();
    hold_ends_undue();
    hold_two_due();
    auto_retire = 1;
    auto_free = 1;
    trk_life_min = 20;
    trk_life_max = 120;
    slot_life_max = 60;
    gap_pct = 0;
    starve_mode = 1;
    reenter = 1;
    rsv_bound = trk_life_max + 1000;
    waiter_tag = 1000;
    cfg_way_mask <= 8'h01;
    wait_cycles(2);
    begin
      logic [7:0] base;
      base = 8'(rnd());
      for (int i = 0; i < 8; i++) starve_keys[i] = {base + 8'(i), 2'(i)};
    end
    starve_key_n = 8;
    for (int i = 0; i < 3; i++) hot_tag[i] = 1 + i;
    hot_n = 3;
    hot_pct = 90;
    waiter_pm = 300;
    res_press = 1;
    starve_on = 1;
    wait_cycles(cycles);

    // no new reads, every waiting read is served
    starve_on = 0;
    begin
      longint start;
      bit busy;
      start = cyc;
      do begin
        @(posedge clk);
        busy = 0;
        foreach (id_busy[k]) if (id_busy[k]) busy = 1;
      end while (busy && cyc - start < 20000);
      if (busy) fail("starve.drain", "reads still waiting 20000 cycles after the traffic stopped");
    end
    reenter = 0;
    parked.delete();
    starve_key_n = 0;
    res_press = 0;
    cfg_way_mask <= 8'hFF;
    if (n_rsv_take == 0) fail("vacuous", "no reservation taken");
    if (n_rsv_assign == 0) fail("vacuous", "no reservation resolved to a waiter");
    if (res_due_max <= RES_WAIT) fail("vacuous", $sformatf("no resolution waited past %0d cycles", RES_WAIT));
    if (ch_held_max == 0) fail("vacuous", "no channel wait spanned a hold");
    check_wait_bound();
  endtask

  // reads of eight regions in each of eight sets by trackers that live 20 to
  // 40 cycles, whose victims have lines while slots are held for up to 600
  // cycles, so the four slots are often all busy. a read short of a slot
  // takes a reservation that refuses misses only, or waits with a record,
  // and every read must be served within the waiting bound with the records
  // ahead of it
  task automatic t_random_slots(int cycles);
    longint start;
    wait_init();
    auto_retire = 1;
    auto_free = 1;
    trk_life_min = 20;
    trk_life_max = 40;
    slot_life_max = 600;
    gap_pct = 0;
    starve_mode = 1;
    reenter = 1;
    wait_all = 1;
    rsv_bound = trk_life_max + 5 * slot_life_max + 2000;
    waiter_tag = 1000;
    wait_cycles(2);
    begin
      logic [7:0] base;
      base = 8'(rnd());
      for (int i = 0; i < 8; i++) starve_keys[i] = {base + 8'(i), 2'(i)};
    end
    starve_key_n = 8;
    for (int i = 0; i < 8; i++) hot_tag[i] = 1 + i;
    hot_n = 8;
    hot_pct = 60;
    waiter_pm = 200;
    start = cyc;
    starve_on = 1;
    wait_cycles(cycles);

    // no new reads, every waiting read is served
    starve_on = 0;
    begin
      longint stop;
      bit busy;
      stop = cyc;
      do begin
        @(posedge clk);
        busy = 0;
        foreach (id_busy[k]) if (id_busy[k]) busy = 1;
      end while (busy && cyc - stop < 20000);
      if (busy) fail("starve.drain", "reads still waiting 20000 cycles after the traffic stopped");
    end
    reenter = 0;
    parked.delete();
    starve_key_n = 0;
    wait_all = 0;
    $display("slots all busy in %0d of %0d cycles, %0d reads short of a slot, %0d reservations taken for one",
             slots_busy_cycles, cyc - start, n_slot_retry, n_slot_take);
    if (slots_busy_cycles * 4 < cycles) fail("vacuous", "the four slots were busy in less than a quarter of the cycles");
    if (n_slot_retry == 0) fail("vacuous", "no read was short of a slot");
    check_wait_bound();
  endtask

  // every read that waited with a record is served within (n + 2)(H + 22),
  // where n records were ahead of it, H = L + 2B + (R + 2)T + 8V and 22 covers
  // a resolution and its wake (Filter entries, Waiting bound), from the
  // figures this bench gave the design
  task automatic check_wait_bound();
    longint h;
    longint worst;
    real ratio;
    h = fig_l + 2 * fig_b + (RSV_N + 2) * fig_t + AEG_WAYS * fig_v;
    ratio = 0.0;
    worst = 0;
    foreach (wait_log[i]) begin
      longint bound;
      bound = longint'(wait_log[i].ahead + 2) * (h + RES_BOUND + 1);
      if (real'(wait_log[i].cycles) / real'(bound) > ratio) begin
        ratio = real'(wait_log[i].cycles) / real'(bound);
        worst = i;
      end
      if (wait_log[i].cycles > bound)
        fail("starve.bound", $sformatf("read of tag %0d waited %0d cycles with %0d ahead, bound %0d",
                                       wait_log[i].tag, wait_log[i].cycles, wait_log[i].ahead, bound));
    end
    if (wait_log.size() == 0) fail("vacuous", "no waiting read served");
    else
      $display("waiting bound L=%0d B=%0d T=%0d V=%0d H=%0d waits=%0d closest %0d cycles with %0d ahead (%.3f of the bound)",
               fig_l, fig_b, fig_t, fig_v, h, wait_log.size(), wait_log[worst].cycles,
               wait_log[worst].ahead, ratio);
  endtask

  // with every candidate tied, the victim pointer has to move between replacements
  task automatic t_tie_break();
    res_t r;
    int way[8];
    int ones[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
    int mixed[8] = '{1, 1, 2, 2, 2, 2, 2, 2};
    int picks[8];
    int distinct;
    string order;
    wait_init();

    // eight empty regions, each replacement emptied again
    fill_set(1, 100, 1, ones, way);
    for (int i = 0; i < 8; i++) evict(A(1 + i, 100, 1, 0), r);
    retire_all();
    settle();
    foreach (picks[w]) picks[w] = 0;
    order = "";
    for (int t = 0; t < 16; t++) begin
      rd(A(40 + t, 100, 1, 0), r);
      expect_(!r.hit && !r.retry && !r.vic_valid, "a tied empty region is dropped");
      picks[r.way]++;
      order = {order, $sformatf(" %0d", r.way)};
      evict(A(40 + t, 100, 1, 0), r);
      retire_all();
      settle();
    end
    distinct = 0;
    foreach (picks[w]) if (picks[w] != 0) distinct++;
    $display("tie_break eight-way ties picked ways%s", order);
    expect_(distinct > 1, $sformatf("16 replacements with eight tied ways all took way%s", order));

    // two regions with one line tie below the rest
    fill_set(1, 101, 1, mixed, way);
    retire_all();
    settle();
    foreach (picks[w]) picks[w] = 0;
    order = "";
    for (int t = 0; t < 12; t++) begin
      rd(A(60 + t, 101, 1, 0), r);
      expect_(!r.hit && !r.retry && r.vic_valid, "a tied region with a line moves to a slot");
      picks[r.way]++;
      order = {order, $sformatf(" %0d", r.way)};
      if (r.vic_valid) free_slot(r.vic_slot);
      retire_all();
      settle();
    end
    distinct = 0;
    foreach (picks[w]) if (picks[w] != 0) distinct++;
    $display("tie_break two-way ties picked ways%s", order);
    expect_(distinct == 2, $sformatf("12 replacements with two tied ways took ways%s", order));
  endtask

  // a filtered read of an Unknown entry waits while the tracker that found it
  // Unknown, or allocated it, is outstanding
  task automatic t_learn_wait();
    res_t r;
    int s[2];
    int w0;
    wait_init();
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(5, 3, 1, 3), 1), r);
    expect_(!r.hit && !r.retry, "first read allocates");
    w0 = r.way;
    do_op(CH_REQ, mk_op(AEG_OP_RD_OWN, A(5, 3, 1, 9), 2), r);
    expect_(r.retry && !r.hit && !r.park && !r.vic_valid && r.rstate == AEG_RS_UNK,
            "read of the entry being learned waits");
    do_op(CH_RPL, mk_op(AEG_OP_RD_OWN, A(5, 3, 1, 9), 2), r);
    expect_(r.retry && !r.hit, "re-entry waits again");

    // the wait takes no reservation and sets no presence bit, and snoops go on
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(6, 3, 1, 0), 3), r);
    expect_(!r.retry && !r.hit, "another region of the set allocates");
    snoop(A(5, 3, 1, 9), 0, 0, r);
    expect_(r.hit && !r.line_pres && r.region_pres, "waiting read set no presence bit");

    // broadcast mode never waits
    cfg_filter_en <= 1'b0;
    wait_cycles(2);
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(5, 3, 1, 10), 4), r);
    expect_(r.hit && r.way == w0 && r.sset == OTHERS, "broadcast read hits");
    cfg_filter_en <= 1'b1;
    wait_cycles(2);

    // once the learners retire a read hits Unknown, and learns in turn
    retire_all();
    settle();
    do_op(CH_REQ, mk_op(AEG_OP_RD_OWN, A(5, 3, 1, 9), 2), r);
    expect_(r.hit && r.way == w0 && r.rstate == AEG_RS_UNK && r.sset == OTHERS, "read hits after the retirement");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(5, 3, 1, 11), 5), r);
    expect_(r.retry && !r.hit, "a hit on Unknown makes a learner too");

    // the merge ends the wait while its tracker is still outstanding
    merge(A(5, 3, 1, 9), OTHERS, 4'b0100, 4'b0000, r);
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(5, 3, 1, 11), 5), r);
    expect_(r.hit && r.rstate == AEG_RS_SHD && r.sset == 4'b0100, "Shared entry needs no wait");
    retire_all();
    settle();

    // a read two cycles behind the allocation sees it on the result bus
    s[0] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(7, 3, 1, 0), 6));
    s[1] = push(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(7, 3, 1, 1), 7), s[0]);
    wait_seq(s[0]);
    wait_seq(s[1]);
    expect_(res(s[1]).acc == res(s[0]).acc + 2, "second read two cycles behind the first");
    expect_(!res(s[0]).hit && !res(s[0]).retry, "first read allocates");
    expect_(res(s[1]).retry && !res(s[1]).hit, "read behind the allocation waits");

    // and one two cycles behind a hit on Unknown
    retire_all();
    settle();
    s[0] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(7, 3, 1, 2), 8));
    s[1] = push(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(7, 3, 1, 3), 9), s[0]);
    wait_seq(s[0]);
    wait_seq(s[1]);
    expect_(res(s[1]).acc == res(s[0]).acc + 2, "second hit two cycles behind the first");
    expect_(res(s[0]).hit && res(s[0]).rstate == AEG_RS_UNK, "first read hits Unknown");
    expect_(res(s[1]).retry && !res(s[1]).hit, "read behind the Unknown hit waits");
    retire_all();
    settle();
    if (n_learn_wait == 0) fail("vacuous", "no learning wait checked");
  endtask

  // a released reservation wakes its set, and ops of the set in flight see it
  task automatic t_rsv_wake();
    res_t r;
    int s[2];
    wait_init();
    cfg_way_mask <= 8'h01;
    wait_cycles(2);
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 120, 2, 0), 10), r);
    expect_(!r.retry && r.way == 0, "hot region in the only active way");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 120, 2, 0), 20), r);
    expect_(r.retry, "waiter reserves the set");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 120, 2, 1), 11), r);
    expect_(r.retry && !r.hit, "other read refused");
    expect_(rsv_wake_cyc.size() == 0, "no release wake before the holder is served");
    retire_all();
    settle();

    // the holder allocates, and a read right behind it is in flight at the release
    s[0] = push(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(2, 120, 2, 0), 20));
    s[1] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(3, 120, 2, 0), 30), s[0]);
    wait_seq(s[0]);
    wait_seq(s[1]);
    expect_(!res(s[0]).retry && res(s[0]).way == 0, "holder allocates");
    expect_(res(s[1]).acc == res(s[0]).acc + 2, "next read two cycles behind the holder");
    expect_(rsv_wake_cyc.size() == 1, $sformatf("one release wake, got %0d", rsv_wake_cyc.size()));
    if (rsv_wake_cyc.size() > 0)
      expect_(rsv_wake_cyc[0] == res(s[0]).acc + 4 && rsv_wake_key[0] == {8'd120, 2'd2},
              "release wake of the set in the holder's result cycle");
    expect_(res(s[1]).retry && res(s[1]).wake, "read in flight at the release gets Retry with wake");

    // the new holder is served once the pin goes, and its release wakes too
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(3, 120, 2, 0), 30), r);
    expect_(r.retry && !r.hit, "passed to the read refused first");
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(1, 120, 2, 1), 11), r);
    expect_(!r.retry && r.way == 0, "second holder allocates");
    expect_(rsv_wake_cyc.size() == 2, "second release wake");
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(3, 120, 2, 0), 30), r);
    expect_(!r.retry && r.way == 0, "third holder allocates");
    expect_(rsv_wake_cyc.size() == 3, "third release wake");
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    cfg_way_mask <= 8'hFF;
    wait_cycles(2);
  endtask

  // a sweep refused its reservation while a read holds it waits in arrival order
  task automatic t_rsv_pass_sweep();
    res_t r;
    int w_first;
    wait_init();
    cfg_way_mask <= 8'h03;
    wait_cycles(2);
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 150, 1, 0), 10), r);
    expect_(!r.retry && r.way < 2, "first region placed");
    w_first = r.way;
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 150, 1, 0), 11), r);
    expect_(!r.retry && r.way < 2 && r.way != w_first, "second region placed");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(3, 150, 1, 0), 20), r);
    expect_(r.retry, "third region waits and reserves the set");
    cfg_way_mask <= 8'h01;
    wait_cycles(2);
    do_op(CH_SWP, mk_op(AEG_OP_SWP_WAY, A(0, 150, 1, 0)), r);
    expect_(r.swp_pinned && !r.vic_valid, "sweep meets the pinned entry of the removed way");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(4, 150, 1, 0), 21), r);
    expect_(r.retry && !r.hit, "later read refused");

    // the holder allocates the active way, and the sweep holds the set next
    retire_line(A(w_first == 0 ? 1 : 2, 150, 1, 0));
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(3, 150, 1, 0), 20), r);
    expect_(!r.retry && r.way == 0, "holder allocates the active way");
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(4, 150, 1, 0), 21), r);
    expect_(r.retry && !r.hit, "read behind the sweep refused");
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    do_op(CH_SWP, mk_op(AEG_OP_SWP_WAY, A(0, 150, 1, 0)), r);
    expect_(!r.swp_pinned && r.vic_valid, "sweep revisit evicts the removed way");

    // then the reads in their order
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(5, 150, 1, 0), 22), r);
    expect_(r.retry && !r.hit, "new read refused after the sweep");
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(4, 150, 1, 0), 21), r);
    expect_(!r.retry && !r.park, "read behind the sweep served");
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(5, 150, 1, 0), 22), r);
    expect_(!r.retry && !r.park, "last read served");
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    cfg_way_mask <= 8'hFF;
    wait_cycles(2);
  endtask

  // a holder that waits for a slot gets the next free one ahead of other victims
  task automatic t_rsv_slot();
    res_t r;
    int k[4];
    int way[8];
    int lines[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
    wait_init();
    for (int i = 0; i < 4; i++) make_victim(0, 200 + i, 10 + 30 * i, k[i]);

    // every way of the holder's set pinned, then its victim finds no slot
    fill_set(2, 210, 200, lines, way);
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(220, 210, 2, 0), 30), r);
    expect_(r.retry && !r.vic_valid, "holder reserves its pinned set");
    retire_all();
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(220, 210, 2, 0), 30), r);
    expect_(r.retry && !r.vic_valid, "holder waits for a slot");

    // a freed slot is kept from the victim of another set
    fill_set(3, 220, 300, lines, way);
    retire_all();
    free_slot(k[0]);
    settle();
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(320, 220, 3, 0), 40), r);
    expect_(r.retry && !r.vic_valid, "other victim kept from the free slot");
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(220, 210, 2, 0), 30), r);
    expect_(!r.retry && r.vic_valid && r.vic_slot == k[0], "holder takes the kept slot");
    retire_all();
    free_slot(k[1]);
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(320, 220, 3, 0), 40), r);
    expect_(!r.retry && r.vic_valid && r.vic_slot == k[1], "other victim takes a slot once the holder is served");
    retire_all();
    for (int i = 0; i < 4; i++) free_slot(i);
    settle();
  endtask

  // a read that wants a take in the cycle after a waiter was recorded must not
  // jump it: the pending entry goes to the older waiter
  task automatic t_rsv_take_order();
    res_t r;
    int s[4];
    int wakes;
    logic filter_en;
    wait_init();
    // broadcast mode, so a hit does not wait for the learning lookup
    filter_en = cfg_filter_en;
    cfg_filter_en <= 1'b0;
    cfg_way_mask <= 8'h01;
    wait_cycles(2);

    // four sets reserved, then two pinned sets without a reservation
    for (int i = 0; i < 4; i++) begin
      do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 130 + i, 0, 0), 40 + i), r);
      do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 130 + i, 0, 0), 50 + i), r);
      expect_(r.retry && !r.hit, "reader of a pinned set takes a reservation");
    end
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 141, 2, 0), 60), r);
    expect_(!r.retry && r.way == 0, "set 141 pinned");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 142, 3, 0), 61), r);
    expect_(!r.retry && r.way == 0, "set 142 pinned");
    retire_line(A(1, 133, 0, 0));
    settle();
    wakes = rsv_wake_cyc.size();

    // release with no waiter of the set, a quiet op, then two pinned reads
    s[0] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 133, 0, 0), 53));
    s[1] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 140, 1, 0), 63));
    s[2] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 141, 2, 0), 64));
    s[3] = push(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(2, 142, 3, 0), 65));
    for (int i = 0; i < 4; i++) wait_seq(s[i]);
    for (int i = 1; i < 4; i++)
      expect_(res(s[i]).acc == res(s[0]).acc + i, $sformatf("op %0d not back to back", i));
    expect_(!res(s[0]).retry, "holder served, its entry left pending");
    expect_(!res(s[1]).retry, "quiet op served");
    expect_(res(s[2]).retry && !res(s[2]).hit, "older read waits in set 141");
    expect_(res(s[3]).retry && !res(s[3]).hit, "younger read waits in set 142");
    settle();

    // the pending entry went to the older waiter and set 142 holds none
    expect_(rsv_wake_cyc.size() == wakes + 2, $sformatf("release and resolution wakes, got %0d",
                                                         rsv_wake_cyc.size() - wakes));
    if (rsv_wake_cyc.size() == wakes + 2)
      expect_(rsv_wake_key[wakes+1] == {8'd141, 2'd2}, "resolution names set 141");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 142, 3, 1), 70), r);
    expect_(r.hit && !r.retry, "set 142 not reserved");
    do_op(CH_REQ, mk_op(AEG_OP_RD_SHARED, A(1, 141, 2, 1), 71), r);
    expect_(r.retry && !r.hit, "set 141 reserved for the older waiter");

    // the older waiter is served first
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(2, 141, 2, 0), 64), r);
    expect_(!r.retry && r.way == 0, "older waiter allocates");
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(1, 141, 2, 1), 71), r);
    expect_(!r.retry && r.way == 0, "refused read of set 141 allocates");
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(2, 142, 3, 0), 65), r);
    expect_(!r.retry && r.way == 0, "younger waiter allocates next");
    retire_all();
    for (int k = 0; k < 4; k++) free_slot(k);
    settle();
    for (int i = 0; i < 3; i++) begin
      do_op(CH_RPL, mk_op(AEG_OP_RD_SHARED, A(2, 130 + i, 0, 0), 50 + i), r);
      expect_(!r.retry, "holders served");
      retire_all();
      for (int k = 0; k < 4; k++) free_slot(k);
      settle();
    end
    cfg_way_mask <= 8'hFF;
    cfg_filter_en <= filter_en;
    wait_cycles(2);
  endtask

  task automatic run_test(string name);
    case (name)
      "init": t_init();
      "hit": t_hit();
      "miss_alloc": t_miss_alloc();
      "snoop_sets": t_snoop_sets();
      "snoop_private": t_snoop_private();
      "snpinv": t_snpinv();
      "evict": t_evict();
      "slot_park": t_slot_park();
      "merge": t_merge();
      "way_mask": t_way_mask();
      "pinned_retry": t_pinned_retry();
      "wake": t_wake();
      "same_set": t_same_set();
      "sweep": t_sweep();
      "tie_break": t_tie_break();
      "reserve": t_reserve();
      "reserve_sweep": t_reserve_sweep();
      "learn_wait": t_learn_wait();
      "rsv_wake": t_rsv_wake();
      "rsv_pass_sweep": t_rsv_pass_sweep();
      "rsv_slot": t_rsv_slot();
      "rsv_take_order": t_rsv_take_order();
      "random_starve": t_random_starve(30000);
      "starve_resolve": t_starve_resolve(20000);
      "random_slots": t_random_slots(20000);
      "random": begin
        gap_pct = 25;
        cancel_pct = 5;
        gen_rate = '{8, 25, 55, 12, 4};
        t_random(100000);
      end
      "random_busy": begin
        busy_mode = 1;
        cancel_pct = 3;
        gen_rate = '{0, 0, 0, 0, 0};
        t_random(60000);
      end
      "random_modes": begin
        gap_pct = 15;
        mode_toggle = 1;
        cancel_pct = 5;
        gen_rate = '{10, 30, 50, 15, 3};
        t_random(100000);
      end
      "random_ways": begin
        gap_pct = 15;
        way_toggle = 1;
        cancel_pct = 5;
        gen_rate = '{10, 30, 50, 15, 0};
        t_random(60000);
      end
      default: fail("test", $sformatf("unknown test %s", name));
    endcase
  endtask
