  // event counters, predicted from the ports, the serialization point and the request channel

  localparam int CNT_N = 13;
  localparam int CNT_LOOKUP = 0;
  localparam int CNT_HIT = 1;
  localparam int CNT_MISS = 2;
  localparam int CNT_ALLOC = 3;
  localparam int CNT_VICTIM = 4;
  localparam int CNT_BACKINV = 5;
  localparam int CNT_WRITEBACK = 6;
  localparam int CNT_HOME_SNOOP = 7;
  localparam int CNT_UNSNOOPED = 8;
  localparam int CNT_REPLAY = 9;
  localparam int CNT_SNOOP_NO_LLC = 10;
  localparam int CNT_EPOCH = 11;
  localparam int CNT_SWEEP = 12;
  localparam logic [11:0] CNT_BASE = 12'h100;

  longint mon_binv[SOCKS];
  longint mon_wb_dirty[SOCKS];
  longint mon_llc_snoops[SOCKS];
  longint mon_home_snoops[SOCKS];
  longint mon_snoops_to[SOCKS];
  longint mon_unsnooped[SOCKS];
  longint mon_replays[SOCKS];
  longint mon_first_reads[SOCKS];

  for (genvar s = 0; s < SOCKS; s++) begin : g_cnt_mon
    always @(posedge sock_clk[s] or negedge rst_n) begin
      if (!rst_n) begin
        mon_binv[s] = 0;
        mon_wb_dirty[s] = 0;
        mon_llc_snoops[s] = 0;
        mon_home_snoops[s] = 0;
        mon_snoops_to[s] = 0;
        mon_unsnooped[s] = 0;
        mon_replays[s] = 0;
        mon_first_reads[s] = 0;
      end else begin
        // llc port
        if (g_sock[s].u_sock.llc_snp_valid && g_sock[s].u_sock.llc_snp_ready) begin
          if (g_sock[s].u_sock.llc_snp_opc == 2'd2) mon_binv[s]++;
          else mon_llc_snoops[s]++;
        end
        if (g_sock[s].u_sock.llc_wb_valid && g_sock[s].u_sock.llc_wb_ready && g_sock[s].u_sock.llc_wb_opc)
          mon_wb_dirty[s]++;

        // serialization at this home: one snoop per socket of the set
        if (g_sock[s].u_sock.u_bridge.u_hom.hom_ser_valid) begin
          logic [3:0] sset;
          sset = g_sock[s].u_sock.u_bridge.u_hom.hom_ser_sset;
          mon_home_snoops[s] += $countones(sset);
          for (int d = 0; d < SOCKS; d++) if (sset[d]) mon_snoops_to[d]++;
          if (sset == 4'd0) mon_unsnooped[g_sock[s].u_sock.u_bridge.u_hom.hom_ser_rsoc]++;
        end

        // reads leaving this requester
        if (g_sock[s].u_sock.u_bridge.u_rqt.rqt_req_valid && g_sock[s].u_sock.u_bridge.u_rqt.lnk_req_ready) begin
          logic [79:0] msg;
          msg = g_sock[s].u_sock.u_bridge.u_rqt.rqt_req_msg;
          if (msg[4:1] == 4'd0 || msg[4:1] == 4'd1) begin
            if (msg[68]) mon_replays[s]++;
            else mon_first_reads[s]++;
          end
        end
      end
    end
  end

  task automatic read_counters(int s, output longint values[CNT_N]);
    for (int i = 0; i < CNT_N; i++) begin
      logic [31:0] data;
      bit slverr;
      apb_strobed(s, 0, CNT_BASE + 12'(4 * i), 32'd0, 4'h0, data, slverr);
      reg_checks++;
      if (slverr) error($sformatf("s%0d read of counter %0d answered pslverr", s, i));
      values[i] = longint'(data);
    end
  endtask

  task automatic counter_equal(int s, int index, longint seen, longint expected, string what);
    reg_checks++;
    if (seen != expected)
      error($sformatf("s%0d counter %0d (%s) is %0d, expected %0d", s, index, what, seen, expected));
  endtask

  task automatic counter_check(int s, bit condition, string what);
    reg_checks++;
    if (!condition) error($sformatf("s%0d counters: %s", s, what));
  endtask

  task automatic test_counters();
    int count;
    longint values[CNT_N];
    longint sums[CNT_N];
    count = 3;
    setup_system(count);

    // zero after reset, read-only, nothing past the last one
    for (int s = 0; s < count; s++) begin
      logic [31:0] data;
      bit slverr;
      read_counters(s, values);
      for (int i = 0; i < CNT_N; i++) counter_equal(s, i, values[i], 0, "after reset");
      apb_strobed(s, 0, CNT_BASE + 12'(4 * CNT_N), 32'd0, 4'h0, data, slverr);
      if (!slverr) error($sformatf("s%0d read past the last counter answered without pslverr", s));
      reg_write_refused(s, CNT_BASE + 12'(4 * CNT_SWEEP), 32'h0, 4'hf, "write to the last counter");
    end

    // traffic, a way-mask reduction under it, then the mask restored
    build_pools(count);
    traffic_begin(count, 600);
    wait_traffic_left(count, 300);
    apply_all(count, 8'h0f, 1, 1);
    traffic_end(count, "counters, way mask 0x0f");
    apply_all(count, 8'hff, 1, 0);
    traffic_begin(count, 300);
    traffic_end(count, "counters, way mask 0xff");

    foreach (sums[i]) sums[i] = 0;
    for (int s = 0; s < count; s++) begin
      read_counters(s, values);
      foreach (sums[i]) sums[i] += values[i];
      counter_equal(s, CNT_BACKINV, values[CNT_BACKINV], mon_binv[s], "BackInvs on llc_snp");
      counter_equal(s, CNT_WRITEBACK, values[CNT_WRITEBACK], mon_wb_dirty[s], "WbDirty on llc_wb");
      counter_equal(s, CNT_HOME_SNOOP, values[CNT_HOME_SNOOP], mon_home_snoops[s],
                    "snoop sets serialized at this home");
      counter_equal(s, CNT_UNSNOOPED, values[CNT_UNSNOOPED], mon_unsnooped[s],
                    "empty snoop sets serialized for this requester");
      counter_equal(s, CNT_REPLAY, values[CNT_REPLAY], mon_replays[s], "replayed reads sent");
      counter_equal(s, CNT_SNOOP_NO_LLC, values[CNT_SNOOP_NO_LLC],
                    mon_snoops_to[s] - mon_llc_snoops[s], "snoops received less llc snoops");
      counter_equal(s, CNT_EPOCH, values[CNT_EPOCH], 2, "two APPLYs");
      counter_equal(s, CNT_SWEEP, values[CNT_SWEEP], 1, "one way-mask reduction");
      counter_equal(s, CNT_LOOKUP, values[CNT_LOOKUP], values[CNT_HIT] + values[CNT_MISS],
                    "hits and misses");
      counter_check(s, values[CNT_LOOKUP] >= mon_snoops_to[s] + mon_first_reads[s],
                    $sformatf("%0d lookups, fewer than %0d snoops received and %0d first reads",
                              values[CNT_LOOKUP], mon_snoops_to[s], mon_first_reads[s]));
      counter_check(s, values[CNT_ALLOC] <= values[CNT_MISS] &&
                    values[CNT_ALLOC] <= mon_first_reads[s] && values[CNT_ALLOC] > 0,
                    $sformatf("%0d allocations against %0d misses and %0d first reads",
                              values[CNT_ALLOC], values[CNT_MISS], mon_first_reads[s]));
      counter_check(s, values[CNT_VICTIM] <= values[CNT_BACKINV] &&
                    (values[CNT_VICTIM] > 0) == (values[CNT_BACKINV] > 0),
                    $sformatf("%0d victims against %0d BackInvs", values[CNT_VICTIM],
                              values[CNT_BACKINV]));
    end
    if (sums[CNT_BACKINV] != backinv || sums[CNT_WRITEBACK] != wb_dirty || sums[CNT_REPLAY] != replays)
      error($sformatf("counter sums BackInv %0d WbDirty %0d replay %0d, models %0d %0d %0d",
                      sums[CNT_BACKINV], sums[CNT_WRITEBACK], sums[CNT_REPLAY], backinv, wb_dirty,
                      replays));
    require(sums[CNT_HOME_SNOOP] > 0 && sums[CNT_UNSNOOPED] > 0 && sums[CNT_BACKINV] > 0 &&
            sums[CNT_SNOOP_NO_LLC] > 0, "counted snoops, unsnooped reads and BackInvs");
    check_memory(1);
    test_counts = $sformatf("lookups=%0d register_checks=%0d ", sums[CNT_LOOKUP], reg_checks);
  endtask

  // exact counts, worked out step by step from the counted events

  longint cnt_expect[SOCKS][CNT_N];
  bit cnt_entry[SOCKS][region_t];

  function automatic string counter_name(int index);
    string names[CNT_N] = '{"lookup", "hit", "miss", "alloc", "victim", "backinv", "writeback",
                            "home_snoop", "unsnooped", "replay", "snoop_no_llc", "epoch", "sweep"};
    return names[index];
  endfunction

  task automatic counters_exact(int count, string where);
    for (int s = 0; s < count; s++) begin
      longint values[CNT_N];
      read_counters(s, values);
      for (int i = 0; i < CNT_N; i++)
        counter_equal(s, i, values[i], cnt_expect[s][i], $sformatf("%s, %s", where, counter_name(i)));
    end
  endtask

  // one read on a quiet system: its own lookup, and a snoop lookup at every socket of its set
  task automatic counted_read(int s, line_t addr, bit own, bit [3:0] sset);
    region_t region;
    region = region_of(addr);
    cnt_expect[s][CNT_LOOKUP]++;
    if (cnt_entry[s].exists(region)) begin
      cnt_expect[s][CNT_HIT]++;
    end else begin
      cnt_expect[s][CNT_MISS]++;
      cnt_expect[s][CNT_ALLOC]++;
      cnt_entry[s][region] = 1;
    end
    if (sset == 4'd0) cnt_expect[s][CNT_UNSNOOPED]++;
    cnt_expect[home_of(addr)][CNT_HOME_SNOOP] += $countones(sset);
    for (int d = 0; d < sock_count; d++) begin
      if (!sset[d]) continue;
      cnt_expect[d][CNT_LOOKUP]++;
      if (cnt_entry[d].exists(region)) cnt_expect[d][CNT_HIT]++;
      else cnt_expect[d][CNT_MISS]++;
      // at quiescence a presence bit is set exactly for a line the llc holds
      if (state_of(d, addr) == ST_I) cnt_expect[d][CNT_SNOOP_NO_LLC]++;
    end
    read_line(s, addr, own, own ? GRANT_E : ANY);
    expect_sset(addr, s, sset, $sformatf("counted read of line=%h", addr));
    drain("counted read");
  endtask

  function automatic int lines_held_in(int s, region_t regions[$]);
    int total;
    total = 0;
    foreach (regions[k]) foreach (held[s][a]) if (region_of(a) == regions[k]) total++;
    return total;
  endfunction

  task automatic test_counters_exact(int count);
    region_t known[4];
    region_t fresh[2];
    region_t in_set[$];
    longint departed_at;
    int held_before;
    setup_system(count);
    snp_keep_pct = 100;
    llc_capacity = 128;
    foreach (cnt_expect[s, i]) cnt_expect[s][i] = 0;
    counters_exact(count, "after reset");

    // new regions in distinct sets, spread over the homes
    for (int r = 0; r < 4; r++) known[r] = region_at(r % count, 900 + r);
    for (int r = 0; r < 4; r++) counted_read(0, line_at(known[r], 0), r % 2, others(0));
    counters_exact(count, "new regions");

    // re-reads of the Private regions
    for (int r = 0; r < 4; r++) counted_read(0, line_at(known[r], 1), r == 1, 4'b0000);
    counters_exact(count, "re-reads");

    // a line held by the other socket, then lines it does not hold
    counted_read(1, line_at(known[0], 0), 0, others(1));
    counted_read(1, line_at(known[0], 2), 0, 4'b0001);
    counted_read(0, line_at(known[0], 3), 0, 4'b0010);
    counters_exact(count, "shared region");

    // evictions: one WbDirty, EvictClean of lines of two regions
    counted_read(0, line_at(known[1], 4), 1, 4'b0000);
    store_line(0, line_at(known[1], 4));
    evict_line(0, line_at(known[1], 4));
    evict_line(0, line_at(known[1], 1));
    evict_line(0, line_at(known[2], 1));
    drain("evictions");
    cnt_expect[0][CNT_WRITEBACK]++;
    counters_exact(count, "evictions");

    // one set filled past its eight ways: an empty victim is dropped, then two with a line each move to slots
    for (int k = 0; k < 11; k++) in_set.push_back(region_at(1, 920) + 36'(k << 10));
    for (int k = 0; k < 8; k++) counted_read(0, line_at(in_set[k], k), 0, others(0));
    evict_line(0, line_at(in_set[3], 3));
    drain("empty entry");
    counters_exact(count, "eight ways");
    held_before = backinv;
    counted_read(0, line_at(in_set[8], 8), 0, others(0));
    if (backinv != held_before) error($sformatf("%0d BackInv for an entry with no line", backinv - held_before));
    counters_exact(count, "empty victim");
    for (int k = 9; k < 11; k++) begin
      held_before = lines_held_in(0, in_set);
      counted_read(0, line_at(in_set[k], k), 0, others(0));
      cnt_expect[0][CNT_VICTIM]++;
      cnt_expect[0][CNT_BACKINV]++;
      if (lines_held_in(0, in_set) != held_before)
        error($sformatf("s0 holds %0d lines of the set after the victim of region %0d, expected %0d",
                        lines_held_in(0, in_set), k, held_before));
      counters_exact(count, $sformatf("victim at region %0d", k));
    end
    check_inclusion("victims");

    // snoops of regions absent at socket 0, and a RdOwn of a line it holds
    for (int r = 0; r < 2; r++) fresh[r] = region_at(r, 940 + r);
    for (int r = 0; r < 2; r++) counted_read(1, line_at(fresh[r], 7), r, others(1));
    counted_read(1, line_at(known[2], 0), 1, others(1));
    if (state_of(0, line_at(known[2], 0)) != ST_I) error("RdOwn left the line at socket 0");
    counters_exact(count, "snoops at socket 0");

    // an APPLY that changes nothing flips the epoch and starts no sweep
    apply_all(count, 8'hff, 1, 0);
    for (int s = 0; s < count; s++) cnt_expect[s][CNT_EPOCH]++;
    drain("apply");
    counters_exact(count, "apply");

    // socket 1 leaves: its flush moves every entry with lines to a slot
    cnt_expect[1][CNT_SWEEP]++;
    cnt_expect[1][CNT_VICTIM] += region_held[1].num();
    cnt_expect[1][CNT_BACKINV] += held[1].num();
    test_counts = $sformatf("flushed_regions=%0d flushed_lines=%0d ", region_held[1].num(), held[1].num());
    leave_and_check(1, 40_000, departed_at);
    drain("leave");
    counters_exact(count, "leave");
    check_memory(0);
    test_counts = {test_counts, $sformatf("register_checks=%0d ", reg_checks)};
    require(reg_checks > 13 * count * 10, "exact counters");
  endtask
