  // learning wait, and the requester's line check of CompData and WbGo

  localparam bit [1:0] RS_UNK = 2'd1;

  int learn_checks = 0;
  string region_messages = "";

  // tracker of the latest request of each line leaving a requester
  int req_rid[SOCKS][line_t];
  longint req_at[SOCKS][line_t];

  for (genvar s = 0; s < SOCKS; s++) begin : g_learn_mon
    always @(posedge sock_clk[s]) begin
      if (!sock_rst_n[s]) begin
        req_rid[s].delete();
        req_at[s].delete();
      end else if (g_sock[s].u_sock.u_bridge.u_rqt.rqt_req_valid && g_sock[s].u_sock.u_bridge.u_rqt.lnk_req_ready) begin
        logic [79:0] msg;
        msg = g_sock[s].u_sock.u_bridge.u_rqt.rqt_req_msg;
        req_rid[s][msg[46:5]] = int'(msg[53:47]);
        req_at[s][msg[46:5]] = cycle;
      end
    end
  end

  // reads of one region by one requester, as serialized at the home
  task automatic expect_learned(int s, region_t region, longint from, int lines, bit [3:0] first_set,
                                bit [3:0] later_set, string what);
    int reads;
    int with_first;
    int with_later;
    int messages;
    reads = 0;
    with_first = 0;
    with_later = 0;
    messages = 0;
    foreach (ev_log[i]) begin
      if (ev_log[i].kind != EV_SER || ev_log[i].sock != s || ev_log[i].cycle < from) continue;
      if (region_of(ev_log[i].addr) != region) continue;
      reads++;
      messages += $countones(ev_log[i].sset);
      if (ev_log[i].sset == first_set) with_first++;
      else if (ev_log[i].sset == later_set) with_later++;
      else
        error($sformatf("%s: s%0d read of line=%h snooped %b, expected %b or %b", what, s,
                        ev_log[i].addr, ev_log[i].sset, first_set, later_set));
    end
    learn_checks++;
    if (reads != lines)
      error($sformatf("%s: %0d serializations of s%0d in region %h, expected %0d", what, reads, s,
                      region, lines));
    else if (first_set == later_set && with_first != lines)
      error($sformatf("%s: %0d of %0d reads snooped %b", what, with_first, lines, first_set));
    else if (first_set != later_set && (with_first != 1 || with_later != lines - 1))
      error($sformatf("%s: %0d reads snooped %b and %0d snooped %b, expected 1 and %0d", what,
                      with_first, first_set, with_later, later_set, lines - 1));
    region_messages = {region_messages, (region_messages == "") ? "" : ",", $sformatf("%0d", messages)};
  endtask

  // one socket reads many lines of one region back to back
  task automatic learn_burst(int s, region_t region, int lines, bit own, output longint start);
    start = cycle;
    for (int j = 0; j < lines; j++) push_read(s, line_at(region, (5 * j + 2) % 64), own && j % 3 == 1);
    for (int j = 0; j < lines; j++) wait_filled(s, line_at(region, (5 * j + 2) % 64), start);
    drain("burst");
  endtask

  // sharer bit of socket h in the entries of socket s
  function automatic int sharer_bit(int s, int h);
    return 1 << port_to(s, h);
  endfunction

  task automatic test_learn_burst(int count);
    region_t region;
    longint start;
    int holder;
    int last;
    setup_system(count);
    ev_on = 1;
    last = count - 1;

    // region no other socket holds, homed at the reader
    region = region_at(0, 820);
    learn_burst(0, region, 12, 0, start);
    expect_learned(0, region, start, 12, others(0), 4'b0000, "new region at s0");
    expect_entry(0, line_at(region, 2), RS_PRV, 0);
    region = region_at(last, 821);
    learn_burst(last, region, 12, 1, start);
    expect_learned(last, region, start, 12, others(last), 4'b0000, "new region at the last socket");
    expect_entry(last, line_at(region, 2), RS_PRV, 0);

    // another socket holds a line of the region first
    holder = (count == 2) ? 1 : 2;
    region = region_at(0, 822);
    read_line(holder, line_at(region, 63), 0, GRANT_E);
    drain("holder");
    learn_burst(0, region, 12, 0, start);
    expect_learned(0, region, start, 12, others(0), 4'(1 << holder), "region with a holder");
    expect_entry(0, line_at(region, 2), RS_SHD, sharer_bit(0, holder));
    if (state_of(holder, line_at(region, 63)) == ST_I) error("the holder lost its line to the burst");

    // broadcast mode never waits
    apply_all(count, 8'hff, 0, 0);
    region = region_at(0, 823);
    learn_burst(0, region, 12, 0, start);
    expect_learned(0, region, start, 12, others(0), others(0), "broadcast mode");

    // filtered again: a fresh region learns once more
    apply_all(count, 8'hff, 1, 0);
    region = region_at(0, 824);
    learn_burst(0, region, 12, 1, start);
    expect_learned(0, region, start, 12, others(0), 4'b0000, "filtered mode again");

    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("snoop_messages_per_region=%s learn_checks=%0d ", region_messages, learn_checks);
    require(learn_checks == 5, "bursts");
  endtask

  // a second read of a new region while the first one's fill is held
  task automatic test_learn_rd_own();
    int count;
    count = 3;
    setup_system(count);
    ev_on = 1;
    for (int t = 0; t < 4; t++) begin
      region_t region;
      line_t x;
      line_t y;
      longint start;
      entry_t entry;
      bit first_own;
      bit second_own;
      first_own = t == 1 || t == 3;
      second_own = t != 2;
      region = region_at(t % count, 850 + t);
      x = line_at(region, 10 + t);
      y = line_at(region, 40 + t);

      // the first read allocates the entry and stays open
      rsp_ready_pct = 0;
      start = cycle;
      push_read(0, x, first_own);
      while (count_events(EV_SER, 0, x, -1, start) == 0 && cycle - start < 5000) @(posedge sock_clk[0]);
      expect_sset(x, 0, others(0), $sformatf("trial %0d: read of a new region", t));

      // the second read finds the entry Unknown and must wait, over several re-entries
      push_read(0, y, second_own);
      while (count_events(EV_LLC_REQ, 0, y, -1, start) == 0 && cycle - start < 5000)
        @(posedge sock_clk[0]);
      wait_cycles(1200);
      learn_checks++;
      if (count_events(EV_SER, 0, y, -1, start) != 0 || (req_at[0].exists(y) && req_at[0][y] >= start))
        error($sformatf("trial %0d: read of line=%h left the requester while the entry was learning", t, y));
      entry = entry_of(0, x);
      if (!entry.found || entry.state != RS_UNK || entry.pres != 64'(1) << x[5:0])
        error($sformatf("trial %0d: entry of region %h found=%0d state=%0d pres=%h while learning, expected Unknown with line %0d alone",
                        t, region, entry.found, entry.state, entry.pres, x[5:0]));

      // once the first read retires, the waiting one is sent with the learned set
      rsp_ready_pct = 70;
      wait_filled(0, x, start);
      wait_filled(0, y, start);
      drain($sformatf("trial %0d", t));
      expect_learned(0, region, start, 2, others(0), 4'b0000, $sformatf("trial %0d", t));
      if (second_own && state_of(0, y) != ST_E)
        error($sformatf("trial %0d: RdOwn of line=%h ends in %s", t, y, st_name(state_of(0, y))));
      expect_entry(0, y, RS_PRV, 0);
    end
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("learn_checks=%0d ", learn_checks);
    require(learn_checks == 8, "waiting reads");
  endtask

  // a CompData or WbGo that names a busy tracker of another line

  task automatic stray_for_tracker(logic [3:0] opc, line_t own_line, line_t other, int port,
                                   longint from, string what);
    logic [79:0] slots[$];
    logic [255:0] flits[$];
    longint start;
    int rid;
    int src;
    start = cycle;
    while (!(req_at[0].exists(own_line) && req_at[0][own_line] >= from) && cycle - start < 5000)
      @(posedge sock_clk[0]);
    if (!req_at[0].exists(own_line) || req_at[0][own_line] < from) begin
      error($sformatf("%s: request of line=%h never left s0", what, own_line));
      return;
    end
    rid = req_rid[0][own_line];
    src = peer_of(0, port);
    apb_write(0, REG_IRQ_EN, 32'h4);
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    slots.push_back(slot_msg(opc, other, rid, 21 + port, 0, (opc == OPC_COMP_DATA) ? 2'd2 : 2'd0, 0));
    header_with(slots, flits);
    inject_wait(0, port, flits);
    expect_errors(0, 4'b0100, $sformatf("%s: tracker %0d", what, rid));
    reg_expect(0, ADDR_ERR_INFO, 32'hffff_ffff, unexpected_info(src, opc, other),
               $sformatf("%s: ERR_INFO", what));
    expect_irq(0, 1, what);

    // cleared, so an error at the tracker's own completion shows
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    expect_irq(0, 0, $sformatf("%s, cleared", what));
    system_checks++;
  endtask

  task automatic test_unexpected_line();
    int count;
    count = 3;
    setup_system(count);
    ev_on = 1;
    llc_capacity = 128;
    steady_links(300);
    for (int t = 0; t < 4; t++) begin
      region_t region;
      line_t x;
      line_t y;
      longint start;
      int port;
      string what;
      port = (t < 2) ? 1 : 0;
      region = region_at(2, 870 + t);
      x = line_at(region, 4 + t);
      y = line_at(region_at(2, 880 + t), 4 + t);
      if (t % 2 == 0) begin
        what = $sformatf("trial %0d: CompData of line=%h for the tracker of line=%h", t, y, x);
        start = cycle;
        push_read(0, x, t == 2);
        stray_for_tracker(OPC_COMP_DATA, x, y, port, start, what);
        if (count_events(EV_FILL, 0, x, -1, start) != 0 || state_of(0, y) != ST_I)
          error($sformatf("%s: a fill was delivered for the stray", what));
        wait_filled(0, x, start);
        drain(what);
        if (count_events(EV_SER, 0, x, -1, start) != 1 || count_events(EV_ACK, 0, x, -1, start) != 1)
          error($sformatf("%s: line=%h serialized %0d times with %0d CompAck, expected one each", what,
                          x, count_events(EV_SER, 0, x, -1, start), count_events(EV_ACK, 0, x, -1, start)));
      end else begin
        what = $sformatf("trial %0d: WbGo of line=%h for the writeback of line=%h", t, y, x);
        read_line(0, x, 1, GRANT_E);
        store_line(0, x);
        drain("dirty line");
        start = cycle;
        cmd_q[0].push_back('{CMD_EVICT, x});
        stray_for_tracker(OPC_WB_GO, x, y, port, start, what);
        if (count_events(EV_WB_DATA, 0, x, -1, start) != 0 || count_events(EV_WB_DATA, 0, y, -1, start) != 0)
          error($sformatf("%s: WbData sent on the stray", what));
        drain(what);
        if (count_events(EV_WB_DATA, 0, x, 0, start) != 1)
          error($sformatf("%s: %0d WbData of line=%h, expected one not cancelled", what,
                          count_events(EV_WB_DATA, 0, x, 0, start), x));
        if (mem_read(x) !== gold(x)) error($sformatf("%s: memory of line=%h lost the writeback", what, x));
      end
      for (int s = 0; s < count; s++) expect_errors(s, 4'b0000, $sformatf("%s, after the completion", what));
    end

    // the lines named by the strays, read for real
    steady_links(5);
    for (int t = 0; t < 4; t++) read_line(0, line_at(region_at(2, 880 + t), 4 + t), 0, GRANT_E);
    drain("after the strays");
    for (int s = 0; s < count; s++) expect_errors(s, 4'b0000, "after the strays");
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("stray_checks=%0d ", system_checks);
    require(system_checks == 4, "strays for busy trackers");
  endtask

  // a read waiting on a learning entry re-enters at the learning tracker's retirement
  task automatic test_mc10_learn_wake();
    int count;
    int worst;
    int calibration;
    int waited;
    count = 2;
    worst = -1;
    setup_system(count);
    ev_on = 1;
    for (int t = 0; t < 12; t++) begin
      region_t region;
      line_t pair[2];
      line_t first;
      line_t waiter;
      longint start;
      ev_t ack;
      int gap;
      region = region_at(t % count, 960 + t);
      pair[0] = line_at(region, 20);
      pair[1] = line_at(region, 21);

      // the pair back to back, fills held for a time that moves against the 256-cycle re-entry
      rsp_ready_pct = 0;
      start = cycle;
      push_read(0, pair[0], t % 3 == 0);
      push_read(0, pair[1], t % 2 == 1);
      while (count_events(EV_SER, 0, pair[0], -1, start) == 0 &&
             count_events(EV_SER, 0, pair[1], -1, start) == 0 && cycle - start < 5000)
        @(posedge sock_clk[0]);
      wait_cycles(40 + 23 * t);
      rsp_ready_pct = 100;
      wait_filled(0, pair[0], start);
      wait_filled(0, pair[1], start);
      drain($sformatf("trial %0d", t));
      rsp_ready_pct = 70;

      // either read of the pair may look up first, so the one serialized first is the learner
      first = pair[0];
      waiter = pair[1];
      if (find_event(EV_SER, 0, pair[1], -1, start).cycle >= 0 &&
          find_event(EV_SER, 0, pair[1], -1, start).cycle < find_event(EV_SER, 0, pair[0], -1, start).cycle) begin
        first = pair[1];
        waiter = pair[0];
      end
      ack = find_event(EV_ACK, 0, first, -1, start);
      learn_checks++;
      if (ack.cycle < 0 || !req_at[0].exists(waiter) || req_at[0][waiter] < start) begin
        error($sformatf("trial %0d: no CompAck of line=%h or no request of line=%h", t, first, waiter));
        continue;
      end
      gap = int'(req_at[0][waiter] - ack.cycle);
      if (gap > worst) worst = gap;
      if (gap <= 0)
        error($sformatf("trial %0d: read of line=%h left %0d cycles before the CompAck of line=%h", t,
                        waiter, -gap, first));
      else if (gap > 100)
        error($sformatf("trial %0d: read of line=%h left %0d cycles after the CompAck of line=%h", t,
                        waiter, gap, first));
      expect_learned(0, region, start, 2, others(0), 4'b0000, $sformatf("trial %0d", t));
    end

    // the second read sent around the first one's retirement, so it can be in flight when the wake comes
    steady_timing();
    calibration = -1;
    waited = 0;
    for (int t = 0; t < 18; t++) begin
      region_t region;
      line_t x;
      line_t y;
      longint start;
      longint values[CNT_N];
      longint lookups;
      ev_t ack;
      int gap;
      region = region_at(0, 980 + t);
      x = line_at(region, 30);
      y = line_at(region, 31);
      read_counters(0, values);
      lookups = values[CNT_LOOKUP];
      start = cycle;
      push_read(0, x, 0);
      if (calibration < 0) begin
        wait_filled(0, x, start);
        drain("calibration");
        calibration = int'(find_event(EV_ACK, 0, x, -1, start).cycle - start);
        continue;
      end
      wait_cycles(calibration + t - 9);
      push_read(0, y, t % 2 == 0);
      wait_filled(0, x, start);
      wait_filled(0, y, start);
      drain($sformatf("close trial %0d", t));
      read_counters(0, values);

      // one lookup of x, and a second one of y when it had to wait
      if (values[CNT_LOOKUP] - lookups > 2) waited++;
      ack = find_event(EV_ACK, 0, x, -1, start);
      learn_checks++;
      if (ack.cycle < 0 || !req_at[0].exists(y) || req_at[0][y] < start) begin
        error($sformatf("close trial %0d: no CompAck of line=%h or no request of line=%h", t, x, y));
        continue;
      end
      gap = int'(req_at[0][y] - ack.cycle);
      if (gap > worst) worst = gap;
      if (gap <= 0 || gap > 100)
        error($sformatf("close trial %0d: read of line=%h left %0d cycles from the CompAck of line=%h, expected 1 to 100",
                        t, y, gap, x));
      expect_learned(0, region, start, 2, others(0), 4'b0000, $sformatf("close trial %0d", t));
    end
    check_memory(1);
    test_counts = $sformatf("worst_gap=%0d calibration=%0d waited=%0d learn_checks=%0d ", worst,
                            calibration, waited, learn_checks);
    require(learn_checks == 58, "waiting reads woken");
    if (waited == 0) error("no read sent around the retirement had to wait");
  endtask

  // fixed latencies and no backpressure, so a calibrated offset holds from trial to trial
  task automatic steady_timing();
    steady_links(20);
    snp_delay_max = 0;
    rsp_ready_pct = 100;
    snp_ready_pct = 100;
    mem_ready_pct = 100;
    mem_lat_min = 20;
    mem_lat_max = 20;
  endtask

  // MC-7: a read of a Private region whose line was evicted, a cycle or two from a snoop of the region
  task automatic test_mc7_mark();
    int delta;
    setup_system(3);
    ev_on = 1;
    steady_timing();
    delta = -1;
    for (int t = 0; t < 22; t++) begin
      region_t region;
      line_t y;
      line_t z;
      longint start;
      int k;
      region = region_at(0, 1010 + t);
      y = line_at(region, 1);
      z = line_at(region, 2);
      read_line(0, y, 0, GRANT_E);
      drain("learn");
      expect_entry(0, y, RS_PRV, 0);
      evict_line(0, y);
      drain("evict");
      start = cycle;
      push_read(2, z, t % 2);
      if (delta < 0) begin
        // first pass measures the path from C's read to its serialization at A's home
        wait_filled(2, z, start);
        delta = int'(find_event(EV_SER, 2, z, -1, start).cycle - start);
        drain("calibration");
        continue;
      end
      k = t - 11;
      if (delta + k > 0) wait_cycles(delta + k);
      push_read(0, y, 0);
      wait_filled(2, z, start);
      wait_filled(0, y, start);
      drain("race");
      classify_race(0, 2, y, z, 0, start, $sformatf("offset %0d", k));
      learn_checks++;
    end
    check_memory(1);
    test_counts = $sformatf("delta=%0d replayed=%0d ordered=%0d apart=%0d ", delta, race_replayed,
                            race_ordered, race_apart);
    require(learn_checks == 21, "races");
    if (race_replayed == 0) error("no replay over the sweep");
    if (race_ordered == 0) error("no read ordered after the snoop over the sweep");
  endtask

  // MC-11: a snoop of the region reaching the requester while its probe merge is in flight
  task automatic test_mc11_merge_snoop();
    int ack_delay;
    int ser_delay;
    int close;
    close = 0;
    setup_system(3);
    ev_on = 1;
    steady_timing();
    ack_delay = -1;
    ser_delay = -1;
    for (int t = 0; t < 26; t++) begin
      region_t region;
      line_t y;
      line_t z;
      longint start;
      int offset;
      region = region_at(0, 1040 + t);
      y = line_at(region, 3);
      z = line_at(region, 4);
      start = cycle;

      // calibration: A's read alone to its CompAck, C's read alone to its serialization
      if (t == 0) begin
        push_read(0, y, 0);
        wait_filled(0, y, start);
        drain("calibration");
        ack_delay = int'(find_event(EV_ACK, 0, y, -1, start).cycle - start);
        start = cycle;
        push_read(2, z, 0);
        wait_filled(2, z, start);
        drain("calibration");
        ser_delay = int'(find_event(EV_SER, 2, z, -1, start).cycle - start);
        continue;
      end

      // C's read serialized from 12 cycles before A's CompAck to 12 after
      offset = ack_delay - ser_delay + t - 13;
      if (offset < 0) begin
        push_read(2, z, t % 2);
        wait_cycles(-offset);
        push_read(0, y, 0);
      end else begin
        push_read(0, y, 0);
        wait_cycles(offset);
        push_read(2, z, t % 2);
      end
      wait_filled(0, y, start);
      wait_filled(2, z, start);
      drain($sformatf("trial %0d", t));
      expect_entry(0, y, RS_SHD, sharer_bit(0, 2));
      if (find_event(EV_ACK, 0, y, -1, start).cycle >= 0 && find_event(EV_SER, 2, z, -1, start).cycle >= 0) begin
        longint apart;
        apart = find_event(EV_SER, 2, z, -1, start).cycle - find_event(EV_ACK, 0, y, -1, start).cycle;
        if (apart >= -6 && apart <= 6) close++;
      end

      // A takes z from C, who must be snooped
      read_line(0, z, 1, GRANT_E);
      expect_sset(z, 0, 4'b0100, $sformatf("trial %0d: RdOwn of a line C holds", t));
      if (state_of(2, z) != ST_I) error($sformatf("trial %0d: C kept line=%h after the RdOwn", t, z));
      drain($sformatf("trial %0d RdOwn", t));
      learn_checks++;
    end
    check_memory(1);
    test_counts = $sformatf("ack_delay=%0d ser_delay=%0d close=%0d learn_checks=%0d ", ack_delay,
                            ser_delay, close, learn_checks);
    require(learn_checks == 25, "snoops around the merge");
    if (close == 0) error("no read of C was serialized within 6 cycles of A's CompAck");
  endtask

  // llc snoops of socket 1, and what its link to socket 0 says of its hold on a region: the
  // region-present bit of a snoop answer, or the vector bit of socket 1 in a CompData of its home

  typedef struct {
    longint cycle;
    logic [1:0] opc;
  } llc_snoop_t;

  typedef struct {
    longint cycle;
    logic [3:0] opc;
    logic [1:0] st;
    bit present;
  } region_report_t;

  bit after_fill_watch = 0;
  llc_snoop_t s1_llc_snoops[line_t][$];

  always @(posedge sock_clk[1]) begin
    if (sock_rst_n[1] && after_fill_watch && g_sock[1].u_sock.llc_snp_valid && g_sock[1].u_sock.llc_snp_ready) begin
      llc_snoop_t snoop;
      snoop.cycle = cycle;
      snoop.opc = g_sock[1].u_sock.llc_snp_opc;
      s1_llc_snoops[g_sock[1].u_sock.llc_snp_addr].push_back(snoop);
    end
  end

  function automatic int llc_snoops_since(line_t addr, longint from, int opc = -1);
    int count;
    count = 0;
    if (s1_llc_snoops.exists(addr))
      foreach (s1_llc_snoops[addr][i])
        if (s1_llc_snoops[addr][i].cycle >= from && (opc < 0 || s1_llc_snoops[addr][i].opc == 2'(opc))) count++;
    return count;
  endfunction

  // socket 1's answers for the line on its link since a cycle, from the reference model's record
  function automatic void reports_since(line_t addr, longint from, output region_report_t found[$]);
    found.delete();
    if (!sent_slots[1].exists(addr)) return;
    foreach (sent_slots[1][addr][i]) begin
      logic [79:0] slot;
      region_report_t report;
      slot = sent_slots[1][addr][i].slot;
      if (sent_slots[1][addr][i].cycle < from || !(slot[4:1] inside {OPC_SNP_RSP, OPC_SNP_DATA, OPC_COMP_DATA}))
        continue;
      report.cycle = sent_slots[1][addr][i].cycle;
      report.opc = slot[4:1];
      report.st = slot[67:66];
      report.present = (slot[4:1] == OPC_COMP_DATA) ? slot[63] : slot[68];
      found.push_back(report);
    end
  endfunction

  // socket 1's answer to one later snoop of region R from socket 0, against the reference model
  task automatic check_later_snoop(int home, line_t addr, longint from, bit expect_present, string what,
                                   output bit stale);
    region_report_t found[$];
    ev_t ser;
    stale = 0;
    ser = find_event(EV_SER, 0, addr, -1, from);
    if (ser.cycle < 0 || !ser.sset[1]) begin
      error($sformatf("%s: s0 read of line=%h did not snoop s1, snoop set %b", what, addr, ser.sset));
      return;
    end
    reports_since(addr, from, found);
    if (found.size() != 1) begin
      error($sformatf("%s: %0d answers of s1 for line=%h seen on its link, expected 1", what, found.size(), addr));
      return;
    end

    // a home at s0 gets the snoop answer over the link, a home at s1 sends the CompData over it
    if (home == 0 && (found[0].opc != OPC_SNP_RSP || found[0].st != ST_I))
      error($sformatf("%s: s1 answered the snoop of line=%h with opcode %0d state %s, expected SnpRsp I", what,
                      addr, found[0].opc, st_name(found[0].st)));
    if (home == 1 && found[0].st != ST_E)
      error($sformatf("%s: s0 granted %s for line=%h, so s1 did not answer I", what, st_name(found[0].st), addr));
    if (found[0].present != expect_present) begin
      stale = 1;
      error($sformatf("%s: s1 reported region present %0d in the answer for line=%h at cycle %0d, its llc holds %0d lines of the region",
                      what, found[0].present, addr, found[0].cycle,
                      region_held[1].exists(region_of(addr)) ? region_held[1][region_of(addr)] : 0));
    end
    if (state_of(1, addr) == ST_I && llc_snoops_since(addr, from) != 0) begin
      stale = 1;
      error($sformatf("%s: snoop of line=%h sent to the llc of s1 at cycle %0d, which does not hold it", what,
                      addr, s1_llc_snoops[addr][$].cycle));
    end
  endtask

  // socket 1 reads x of a new region and socket 0 takes x with RdOwn, so the SnpInv can reach
  // socket 1 after the fill while its read still waits for CompAck or the probe merge. The llc
  // gives x up, so later snoops of the region must find socket 1 holding nothing.
  task automatic test_snpinv_after_fill();
    int cases;
    int stale_cases;
    string stale_list;
    int fill_after[2];
    int req_after;
    setup_system(2);
    ev_on = 1;
    steady_links(1);
    snp_delay_max = 0;
    rsp_ready_pct = 100;
    snp_ready_pct = 100;
    mem_ready_pct = 100;
    mem_lat_min = 10;
    mem_lat_max = 10;
    after_fill_watch = 1;
    slot_watch[1] = 1;
    cases = 0;
    stale_cases = 0;
    stale_list = "";

    // calibration: cycles from pushing a read to its fill at each home, and to its llc_req
    for (int home = 0; home < 2; home++) begin
      line_t y;
      longint start;
      y = line_at(region_at(home, 1090 + home), 1);
      start = cycle;
      push_read(1, y, 1);
      wait_filled(1, y, start);
      drain("calibration");
      fill_after[home] = int'(find_event(EV_FILL, 1, y, -1, start).cycle - start);
      req_after = int'(find_event(EV_LLC_REQ, 1, y, -1, start).cycle - start);
    end

    for (int home = 0; home < 2; home++) begin
      for (int offset = -24; offset <= 24; offset++) begin
        region_t region;
        line_t x;
        line_t other;
        longint start;
        longint filled;
        longint later;
        region_report_t found[$];
        ev_t ser;
        int lag;
        bit expect_present;
        bit stale_x;
        bit stale_other;
        string what;
        region = region_at(home, 1100 + 50 * home + offset + 24);
        x = line_at(region, 1);
        other = line_at(region, 30);
        what = $sformatf("home %0d offset %0d", home, offset);

        // socket 0's llc_req runs from 24 cycles before socket 1's fill to 24 after. A RdOwn
        // taken before the fill waits at the home for socket 1's CompAck, which gives the
        // earliest SnpInv. Every start follows socket 1's serialization, so the SnpInv of every
        // case is sent after the fill.
        start = cycle;
        push_read(1, x, 1);
        while (cycle < start + fill_after[home] + offset - req_after) @(posedge sock_clk[0]);
        push_read(0, x, 1);
        wait_filled(1, x, start);
        wait_filled(0, x, start);
        drain(what);
        filled = find_event(EV_FILL, 1, x, -1, start).cycle;
        lag = int'(find_event(EV_LLC_REQ, 0, x, -1, start).cycle - filled);
        if (lag != offset)
          error($sformatf("%s: s0 RdOwn accepted %0d cycles after the fill of s1, calibration gave %0d", what,
                          lag, offset));
        ser = find_event(EV_SER, 0, x, -1, start);
        if (ser.cycle < 0 || !ser.sset[1])
          error($sformatf("%s: s0 RdOwn of line=%h did not snoop s1, snoop set %b", what, x, ser.sset));
        if (ser.cycle < find_event(EV_SER, 1, x, -1, start).cycle)
          error($sformatf("%s: s0 RdOwn of line=%h serialized ahead of the read of s1", what, x));
        if (llc_snoops_since(x, filled, 1) != 1)
          error($sformatf("%s: %0d SnpInv of line=%h reached the llc of s1 after its fill, expected 1", what,
                          llc_snoops_since(x, filled, 1), x));
        if (state_of(1, x) != ST_I || state_of(0, x) != ST_E)
          error($sformatf("%s: line=%h ends %s at s1 and %s at s0", what, x, st_name(state_of(1, x)),
                          st_name(state_of(0, x))));
        reports_since(x, filled, found);
        if (found.size() != 1 || !found[0].present)
          error($sformatf("%s: s1 did not report region present once for the SnpInv of line=%h it held (%0d answers)",
                          what, x, found.size()));

        // socket 0 gives x up and reads it again with another line of the region. Its entry is
        // Shared with socket 1 from the RdOwn, so both reads snoop socket 1. No tracker or slot
        // of socket 1 is busy then, so its region-present bit follows the lines its llc holds.
        evict_line(0, x);
        drain(what);
        expect_present = region_held[1].exists(region) || region_onway[1].exists(region);
        later = cycle;
        push_read(0, x, 0);
        push_read(0, other, 0);
        wait_filled(0, x, later);
        wait_filled(0, other, later);
        drain(what);
        check_later_snoop(home, other, later, expect_present, what, stale_other);
        check_later_snoop(home, x, later, expect_present, what, stale_x);
        check_inclusion(what);
        if (stale_x || stale_other) begin
          stale_cases++;
          stale_list = {stale_list, (stale_list == "") ? "" : ",", $sformatf("h%0d/%0d", home, offset)};
        end
        cases++;
      end
    end
    after_fill_watch = 0;
    slot_watch[1] = 0;
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("fill_after=%0d,%0d stale=%0d stale_cases=%s ", fill_after[0], fill_after[1],
                            stale_cases, (stale_list == "") ? "none" : stale_list);
    require(cases == 98, "races");
  endtask
