  // WbDirty acceptances in the cycle of a dirty BackInv response, socket 0

  longint cov_wb_meets_binv = 0;

  always @(posedge sock_clk[0]) begin
    if (g_sock[0].llc_wb_valid && g_sock[0].llc_wb_ready && g_sock[0].llc_wb_opc &&
        g_sock[0].llc_snp_rsp_valid && g_sock[0].llc_snp_rsp_ready &&
        g_sock[0].llc_snp_rsp_tag[8] && g_sock[0].llc_snp_rsp_state == ST_M)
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
