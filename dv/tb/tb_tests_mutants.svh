  // WbDirty acceptances in the cycle of a dirty BackInv response, socket 0

  longint cov_wb_meets_binv = 0;

  always @(posedge sock_clk[0]) begin
    if (g_sock[0].u_sock.llc_wb_valid && g_sock[0].u_sock.llc_wb_ready && g_sock[0].u_sock.llc_wb_opc &&
        g_sock[0].u_sock.llc_snp_rsp_valid && g_sock[0].u_sock.llc_snp_rsp_ready &&
        g_sock[0].u_sock.llc_snp_rsp_tag[8] && g_sock[0].u_sock.llc_snp_rsp_state == ST_M)
      cov_wb_meets_binv++;
  end

  task automatic test_wb_meets_binv();
    region_t regions[20];
    line_t written[$];
    setup_system(2);
    ev_on = 0;
    llc_capacity = 1024;
    binv_delay_min = 0;
    binv_delay_max = 30;
    snp_delay_max = 4;
    wb_present_pct = 100;
    for (int k = 0; k < 20; k++) regions[k] = region_at(1, 80) + 36'(k << 10);

    // one filter set full of dirty regions
    for (int k = 0; k < 8; k++) begin
      for (int j = 0; j < 6; j++) push_read(0, line_at(regions[k], 9 * j), 1);
      for (int j = 0; j < 6; j++) wait_filled_any(0, line_at(regions[k], 9 * j));
      for (int j = 0; j < 6; j++) begin
        store_line(0, line_at(regions[k], 9 * j));
        written.push_back(line_at(regions[k], 9 * j));
      end
    end
    drain("setup");

    for (int k = 8; k < 20; k++) begin
      line_t others[$];

      // dirty lines of other sets, to be written back during the BackInvs
      for (int j = 0; j < 32; j++) others.push_back(line_at(region_at(0, 150 + 2 * k + j / 16), 4 * (j % 16)));
      foreach (others[j]) push_read(0, others[j], 1);
      foreach (others[j]) begin
        wait_filled_any(0, others[j]);
        store_if_writable(0, others[j]);
        written.push_back(others[j]);
      end
      drain($sformatf("others %0d", k));

      for (int j = 0; j < 6; j++) push_read(0, line_at(regions[k], 9 * j), 1);
      foreach (others[j]) begin
        cmd_q[0].push_back('{CMD_EVICT, others[j]});
        wait_cycles(1 + j % 4);
      end
      for (int j = 0; j < 6; j++) begin
        wait_filled_any(0, line_at(regions[k], 9 * j));
        store_if_writable(0, line_at(regions[k], 9 * j));
        written.push_back(line_at(regions[k], 9 * j));
      end
      drain($sformatf("region %0d", k));
    end
    check_inclusion("victims");
    check_memory(1);

    // read every written line from the other socket; its own filter set overflows too, so a
    // line can be back-invalidated again before it is looked at, and the fill count is checked
    begin
      int fills_before[line_t];
      foreach (written[i])
        if (!held[1].exists(written[i]) && !fills_before.exists(written[i])) begin
          fills_before[written[i]] = line_fills[1].exists(written[i]) ? line_fills[1][written[i]] : 0;
          push_read(1, written[i], 0);
        end
      drain("read back");
      foreach (fills_before[a])
        if (!line_fills[1].exists(a) || line_fills[1][a] <= fills_before[a])
          error($sformatf("s1 read of line=%h got no fill", a));
    end
    flush_all();
    check_memory(0);
    test_counts = $sformatf("wb_meets_binv=%0d ", cov_wb_meets_binv);
    if (cov_wb_meets_binv == 0) error("no WbDirty was accepted beside a dirty BackInv response");
  endtask

  // a burst of snoops, half to dirty lines, half to lines held in writeback trackers
  task automatic test_snoop_burst_wb();
    int tracker_hits;
    int dirty_given;
    setup_system(4);
    ev_on = 1;
    steady_links(40);
    snp_delay_max = 0;
    snp_ready_pct = 100;
    rsp_ready_pct = 100;
    wb_present_pct = 100;
    llc_capacity = 1024;
    tracker_hits = 0;
    dirty_given = 0;
    for (int r = 0; r < 8; r++) begin
      line_t evicted[4][$];
      line_t kept[4][$];
      line_t absent[4][$];
      longint start;

      // dirty lines of socket 0, homed at each other socket
      for (int h = 1; h < 4; h++)
        for (int j = 0; j < 8; j++) begin
          evicted[h].push_back(line_at(region_at(h, 600 + r), 3 * j));
          kept[h].push_back(line_at(region_at(h, 600 + r), 3 * j + 1));
          absent[h].push_back(line_at(region_at(h, 600 + r), 3 * j + 2));
        end
      for (int h = 1; h < 4; h++)
        foreach (evicted[h][j]) begin
          push_read(0, evicted[h][j], 1);
          push_read(0, kept[h][j], 1);
        end
      for (int h = 1; h < 4; h++)
        foreach (evicted[h][j]) begin
          wait_filled_any(0, evicted[h][j]);
          store_if_writable(0, evicted[h][j]);
          wait_filled_any(0, kept[h][j]);
          store_if_writable(0, kept[h][j]);
        end
      drain($sformatf("owner %0d", r));

      // the home snoops cross the WbDirty on the link
      start = cycle;
      for (int j = 0; j < 8; j++) begin
        cmd_q[0].push_back('{CMD_EVICT, evicted[1][j]});
        cmd_q[0].push_back('{CMD_EVICT, evicted[2][j]});
        cmd_q[0].push_back('{CMD_EVICT, evicted[3][j]});
      end
      for (int h = 1; h < 4; h++)
        for (int j = 0; j < 8; j++) begin
          push_read(h, evicted[h][j], j % 2);
          push_read(h, kept[h][j], (j + r) % 2);
          push_read(h, absent[h][j], 0);
        end
      for (int h = 1; h < 4; h++)
        for (int j = 0; j < 8; j++) begin
          wait_filled_any(h, evicted[h][j]);
          wait_filled_any(h, kept[h][j]);
          wait_filled_any(h, absent[h][j]);
        end
      drain($sformatf("burst %0d", r));
      for (int h = 1; h < 4; h++)
        for (int j = 0; j < 8; j++) begin
          tracker_hits += count_events(EV_WB_DATA, 0, evicted[h][j], 1, start);
          dirty_given += count_events(EV_SNP_DATA, 0, kept[h][j], -1, start);
        end
      check_memory(1);
    end
    flush_all();
    check_memory(0);
    test_counts = $sformatf("tracker_hits=%0d dirty_given=%0d ", tracker_hits, dirty_given);
    if (tracker_hits == 0) error("no snoop found a writeback tracker");
    if (dirty_given == 0) error("no snoop took dirty data from the llc");
  endtask

  // eight reads fill the ways of a set, a ninth waits for a way while a snoop of its region passes
  task automatic test_pinned_set_snoop();
    int waited;
    setup_system(3);
    ev_on = 1;
    steady_links(20);
    snp_delay_max = 0;
    waited = 0;
    for (int t = 0; t < 6; t++) begin
      region_t regions[9];
      line_t waiting;
      line_t other;
      longint start;
      ev_t ser;
      ev_t last;
      int count;
      for (int k = 0; k < 9; k++) regions[k] = region_at(1, 100 + 3 * t) + 36'(k << 10);
      waiting = line_at(regions[8], 3 + t);
      other = line_at(regions[8], 20 + t);
      start = cycle;

      // eight reads take the eight ways and pin them while their fills are held. none of them may
      // get Retry, because until a fill is released no tracker of the set retires.
      rsp_ready_pct = 0;
      for (int k = 0; k < 8; k++) push_read(0, line_at(regions[k], t), 0);
      for (int k = 0; k < 8; k++) begin
        while (count_events(EV_SER, 0, line_at(regions[k], t), -1, start) == 0 && cycle - start < 2000)
          @(posedge sock_clk[0]);
        if (count_events(EV_SER, 0, line_at(regions[k], t), -1, start) == 0)
          error($sformatf("trial %0d: read %0d of eight new regions found no way in a set with a free way",
                          t, k));
      end
      push_read(0, waiting, t % 2);
      wait_cycles(40);
      if (count_events(EV_SER, 0, waiting, -1, start) != 0)
        error($sformatf("trial %0d: read of line=%h found a way in a set with every way pinned", t, waiting));

      // s2 misses in the region and snoops s0 while that read waits
      push_read(2, other, t % 3 == 0);
      while (count_events(EV_SER, 2, other, -1, start) == 0 && cycle - start < 5000) @(posedge sock_clk[0]);
      if (find_event(EV_SER, 2, other, -1, start).sset[0] != 1'b1)
        error($sformatf("trial %0d: s2 read of a region new to it did not snoop s0", t));
      wait_cycles(120);
      if (count_events(EV_SER, 0, waiting, -1, start) == 0) waited++;

      rsp_ready_pct = 100;
      for (int k = 0; k < 8; k++) wait_filled(0, line_at(regions[k], t), start);
      wait_filled(2, other, start);
      wait_filled(0, waiting, start);
      drain($sformatf("trial %0d", t));

      // looked up after the snoop, so it snooped s2 and kept its completion
      sers_of(0, waiting, start, ser, last, count);
      if (count == 0) error($sformatf("trial %0d: read of line=%h never serialized", t, waiting));
      else if (!ser.sset[2])
        error($sformatf("trial %0d: read of line=%h looked up after the snoop of s2 and snooped %b", t,
                        waiting, ser.sset));
      if (count_events(EV_REQ, 0, waiting, 1, start) != 0 || count > 1)
        error($sformatf("trial %0d: read of line=%h was marked by a snoop that came before its lookup", t,
                        waiting));
      system_checks++;
    end
    rsp_ready_pct = 70;
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("waited_through_snoop=%0d ", waited);
    if (waited == 0) error("no read was still waiting when the snoop of its region passed");
  endtask

  // snoops that need no llc snoop reach A in a burst, together with the WbGo of its writebacks,
  // so its writeback searches queue behind each other; every read must still fill
  task automatic test_search_backpressure();
    longint burst_snoops;
    setup_system(4);
    ev_on = 1;
    steady_links(20);
    snp_delay_max = 0;
    wb_present_pct = 100;
    llc_capacity = 1024;
    burst_snoops = 0;
    for (int r = 0; r < 4; r++) begin
      region_t regions[12];
      line_t dirty[$];
      line_t reads[$];
      int readers[$];
      longint start;
      longint snoops_before;
      for (int k = 0; k < 12; k++) begin
        regions[k] = region_at(1 + k % 3, 320 + 12 * r + k);
        push_read(0, line_at(regions[k], 0), 0);
      end
      for (int k = 0; k < 24; k++) begin
        dirty.push_back(line_at(region_at(1 + k % 3, 520 + 8 * r + k / 3), k % 3));
        push_read(0, dirty[$], 1);
      end
      foreach (dirty[i]) begin
        wait_filled_any(0, dirty[i]);
        store_line(0, dirty[i]);
      end
      drain($sformatf("learn %0d", r));

      // everything bound for A waits on the links, then arrives at once
      start = cycle;
      snoops_before = snoops_to[0];
      for (int s = 1; s < 4; s++) link_hold[s][0] = 1;
      foreach (dirty[i]) cmd_q[0].push_back('{CMD_EVICT, dirty[i]});
      for (int k = 0; k < 12; k++)
        for (int j = 1; j < 4; j++) begin
          reads.push_back(line_at(regions[k], 8 * j + r));
          readers.push_back(1 + (k + j) % 3);
          push_read(readers[$], reads[$], (k + j) % 2);
        end
      wait_cycles(200 + 40 * r);
      burst_snoops += snoops_to[0] - snoops_before;
      for (int s = 1; s < 4; s++) link_hold[s][0] = 0;

      foreach (reads[i]) wait_filled(readers[i], reads[i], start);
      drain($sformatf("round %0d", r));
      check_memory(1);
    end
    flush_all();
    check_memory(0);
    test_counts = $sformatf("burst_snoops=%0d ", burst_snoops);
    if (burst_snoops == 0) error("no snoop was held on a link into A");
  endtask

  // with one active way, a read that waits behind the writeback of its line has not looked up and
  // pins nothing, so a miss of the set that holds its tracker's previous read takes the way at once
  task automatic test_wait_pins_nothing();
    int late;
    int worst;
    setup_system(2);
    ev_on = 1;
    llc_capacity = 1024;
    snp_delay_max = 0;

    // random traffic first, so no tracker holds what reset left in it
    build_pools(2);
    random_phase(2, 300, "traffic");
    llc_capacity = 1024;
    steady_links(20);
    for (int t = 0; t < 6; t++) begin
      read_line(0, line_at(region_at(1, 841 + 2 * t), 5), 1, GRANT_E);
      store_line(0, line_at(region_at(1, 841 + 2 * t), 5));
    end
    drain("dirty lines");
    apply_all(2, 8'h01, 1, 1);
    late = 0;
    worst = 0;
    for (int t = 0; t < 6; t++) begin
      region_t base;
      line_t y;
      line_t fresh;
      longint start;
      ev_t taken;
      ev_t sent;
      base = region_at(0, 840 + 2 * t);
      y = line_at(region_at(1, 841 + 2 * t), 5);
      fresh = line_at(base + 36'(100 << 10), 1);
      steady_links(20);

      // every read tracker of A takes part, each one last looking up the one way of this set
      start = cycle;
      for (int k = 0; k < 100; k++) push_read(0, line_at(base + 36'(k << 10), k % 64), 0);
      for (int k = 0; k < 100; k++) wait_filled(0, line_at(base + 36'(k << 10), k % 64), start);
      drain("set warmup");

      // the read of y waits for its writeback over slow links, then a miss needs the way
      steady_links(200);
      start = cycle;
      cmd_q[0].push_back('{CMD_EVICT, y});
      push_read(0, y, 0);
      while (count_events(EV_LLC_REQ, 0, y, -1, start) == 0 && cycle - start < 5000) @(posedge sock_clk[0]);
      wait_cycles(20);
      push_read(0, fresh, 0);
      wait_filled(0, fresh, start);
      taken = find_event(EV_LLC_REQ, 0, fresh, -1, start);
      sent = find_event(EV_REQ, 0, fresh, -1, start);
      if (count_events(EV_FILL, 0, y, -1, start) != 0)
        error($sformatf("trial %0d: read of line=%h filled before the miss, the trial proves nothing", t, y));
      if (taken.cycle < 0 || sent.cycle < 0) begin
        error($sformatf("trial %0d: miss of line=%h not seen at the llc port or at the requester", t, fresh));
      end else begin
        if (sent.cycle - taken.cycle > worst) worst = int'(sent.cycle - taken.cycle);
        if (sent.cycle - taken.cycle > 100) begin
          late++;
          error($sformatf("trial %0d: miss of line=%h left the requester %0d cycles after acceptance, while only a read that had not looked up was open",
                          t, fresh, sent.cycle - taken.cycle));
        end
      end
      wait_filled(0, y, start);
      drain($sformatf("trial %0d", t));
      check_inclusion($sformatf("trial %0d", t));
      system_checks++;
    end
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("trials=%0d worst_wait=%0d late=%0d ", system_checks, worst, late);
  endtask

  // link errors of different kinds on two ports in the same cycle: both reported, port 0 first
  task automatic test_link_errors_same_cycle();
    logic [255:0] type3[$];
    logic [255:0] credit[$];
    setup_system(3);
    build_pools(3);
    type3.push_back(flit_of_type(2'd3));
    credit.push_back(flit_with_credit(0, 7));
    for (int t = 0; t < 4; t++) begin
      bit flit_first;
      flit_first = (t % 2 == 0);
      apb_write(0, ADDR_ERR_STATUS, 32'hf);
      @(negedge sock_clk[0]);
      if (flit_first) begin
        sys_inject(0, 0, type3);
        sys_inject(0, 1, credit);
      end else begin
        sys_inject(0, 0, credit);
        sys_inject(0, 1, type3);
      end
      wait_cycles(40);
      expect_errors(0, 4'b0011, $sformatf("trial %0d: errors on two ports in one cycle", t));
      expect_err_info(0, 0, flit_first ? ERR_FLIT : ERR_CREDIT, $sformatf("trial %0d: lower port first", t));
      system_checks++;
    end
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    for (int s = 1; s < 3; s++) expect_errors(s, 4'b0000, "bridge without errors");
    traffic_on(4'b0111, 300);
    traffic_off("after the errors");
    expect_errors(0, 4'b0000, "after the errors");
    check_memory(1);
    test_counts = $sformatf("pairs=%0d ", system_checks);
  endtask
