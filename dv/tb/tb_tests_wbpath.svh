  // cycles in which socket 0's snoop responder offered a writeback search that the requester
  // refused, read from the unit interface inside the bridge
  longint wbq_refused = 0;

  always @(posedge sock_clk[0])
    if (rst_n && g_sock[0].u_sock.u_bridge.snp_wbq_valid && !g_sock[0].u_sock.u_bridge.rqt_wbq_ready)
      wbq_refused++;

  // A's snoops for lines it is evicting are held on the links while its memory is stalled. Memory
  // and links are then let go together, so the local home sends WbGo as fast as its writes are
  // acknowledged while the held snoops arrive, and the search answers that carry data compete
  // with WbData for the requester's buffer port
  task automatic test_search_refused();
    setup_system(4);
    ev_on = 1;
    steady_links(20);
    snp_delay_max = 0;
    wb_present_pct = 100;
    llc_capacity = 1024;
    for (int r = 0; r < 4; r++) begin
      line_t local_lines[$];
      line_t remote_lines[$];
      line_t reads[$];
      int readers[$];
      longint start;
      for (int k = 0; k < 32; k++) begin
        local_lines.push_back(line_at(region_at(0, 1520 + 8 * r + k / 8), k % 8));
        push_read(0, local_lines[$], 1);
      end
      for (int k = 0; k < 36; k++) begin
        remote_lines.push_back(line_at(region_at(1 + k % 3, 1720 + 8 * r + k / 6), k % 6));
        push_read(0, remote_lines[$], 1);
      end
      foreach (local_lines[i]) begin
        wait_filled_any(0, local_lines[i]);
        store_line(0, local_lines[i]);
      end
      foreach (remote_lines[i]) begin
        wait_filled_any(0, remote_lines[i]);
        store_line(0, remote_lines[i]);
      end
      drain($sformatf("dirty lines %0d", r));

      start = cycle;
      for (int s = 1; s < 4; s++) link_hold[s][0] = 1;
      foreach (remote_lines[i]) begin
        reads.push_back(remote_lines[i]);
        readers.push_back(1 + (i + r) % 3);
        push_read(readers[$], reads[$], i % 2);
      end
      wait_cycles(100);
      mem_ready_pct = 0;
      foreach (remote_lines[i]) cmd_q[0].push_back('{CMD_EVICT, remote_lines[i]});
      foreach (local_lines[i]) cmd_q[0].push_back('{CMD_EVICT, local_lines[i]});
      wait_cycles(150);
      mem_lat_min = 2;
      mem_lat_max = 4;
      mem_ready_pct = 100;
      for (int s = 1; s < 4; s++) link_hold[s][0] = 0;
      foreach (reads[i]) wait_filled(readers[i], reads[i], start);
      drain($sformatf("round %0d", r));
      mem_lat_min = 10;
      mem_lat_max = 60;
      mem_ready_pct = 75;
      check_memory(1);
    end
    flush_all();
    check_memory(0);
    test_counts = $sformatf("searches_refused=%0d wb_cancelled=%0d ", wbq_refused, cov_wb_cancelled);
    if (wbq_refused == 0) error("no writeback search of socket 0 met a low snp_wbq ready");
  endtask


  // an eviction that the bridge holds on llc_wb, snooped by another socket meanwhile. Memory is
  // stalled, so the local home's writeback trackers stay busy and A's trackers fill with evictions
  // that wait for WbGo.
  task automatic test_eviction_refused();
    int trials;
    longint held_before;
    setup_system(3);
    ev_on = 1;
    steady_links(20);
    wb_present_pct = 100;
    llc_capacity = 1024;
    trials = 0;
    held_before = cov_snoop_held;
    for (int t = 0; t < 3; t++) begin
      line_t dirty[$];
      line_t presented;
      line_t waiting;
      longint start;
      int refused;
      for (int k = 0; k < 128; k++) begin
        dirty.push_back(line_at(region_at(0, 1900 + 16 * t + k / 8), 8 * t + k % 8));
        push_read(0, dirty[$], 1);
      end
      foreach (dirty[i]) begin
        wait_filled_any(0, dirty[i]);
        store_line(0, dirty[i]);
      end
      drain($sformatf("trial %0d dirty lines", t));

      // fill the writeback path until an eviction stays refused at the port
      start = cycle;
      mem_ready_pct = 0;
      foreach (dirty[i]) cmd_q[0].push_back('{CMD_EVICT, dirty[i]});
      refused = 0;
      while (refused < 64 && cycle - start < 5000) begin
        @(posedge sock_clk[0]);
        if (g_sock[0].u_sock.llc_wb_valid && !g_sock[0].u_sock.llc_wb_ready) refused++;
        else refused = 0;
      end
      if (refused < 64) begin
        error($sformatf("trial %0d: no eviction of socket 0 was held on llc_wb", t));
        mem_ready_pct = 75;
        drain($sformatf("trial %0d", t));
        continue;
      end
      presented = g_sock[0].u_sock.llc_wb_addr;
      if (!g_sock[0].u_sock.llc_wb_opc) error($sformatf("trial %0d: held eviction of line=%h is not WbDirty", t, presented));

      // B reads the held line, C a line still in the victim buffer
      waiting = presented;
      foreach (dirty[i]) if (dirty[i] != presented && held[0].exists(dirty[i])) waiting = dirty[i];
      if (waiting == presented) error($sformatf("trial %0d: no eviction left unpresented", t));
      push_read(1, presented, t % 2);
      push_read(2, waiting, (t + 1) % 2);
      wait_cycles(400);
      if (!held[0].exists(presented))
        error($sformatf("trial %0d: eviction of line=%h accepted while memory was stalled", t, presented));
      if (state_of(1, presented) != ST_I)
        error($sformatf("trial %0d: s1 filled line=%h before socket 0 gave it up", t, presented));

      mem_ready_pct = 100;
      wait_filled(1, presented, start);
      wait_filled(2, waiting, start);
      drain($sformatf("trial %0d", t));
      mem_ready_pct = 75;

      // the snoop found the line in the writeback tracker before WbGo, so the WbData is cancelled
      if (count_events(EV_WB_DATA, 0, presented, 0, start) != 0 || count_events(EV_WB_DATA, 0, presented, 1, start) != 1)
        error($sformatf("trial %0d: line=%h sent %0d WbData with data and %0d cancelled, expected one cancelled", t,
                        presented, count_events(EV_WB_DATA, 0, presented, 0, start),
                        count_events(EV_WB_DATA, 0, presented, 1, start)));
      if (count_events(EV_WB_DATA, 0, waiting, -1, start) != 0)
        error($sformatf("trial %0d: line=%h given up from the victim buffer still sent WbData", t, waiting));
      check_memory(1);
      check_inclusion($sformatf("trial %0d", t));
      trials++;
    end
    flush_all();
    check_memory(0);
    test_counts = $sformatf("trials=%0d snoop_held_cycles=%0d ", trials, cov_snoop_held - held_before);
    if (cov_snoop_held == held_before) error("no snoop waited at the llc behind a held eviction");
  endtask

  // evict one line of socket 0 and wait until it is accepted or has been refused for 64 cycles
  task automatic evict_or_refused(line_t addr, output bit refused);
    int waited;
    cmd_q[0].push_back('{CMD_EVICT, addr});
    waited = 0;
    while (held[0].exists(addr) && waited < 64) begin
      @(posedge sock_clk[0]);
      if (g_sock[0].u_sock.llc_wb_valid && !g_sock[0].u_sock.llc_wb_ready && g_sock[0].u_sock.llc_wb_addr == addr)
        waited++;
    end
    refused = held[0].exists(addr);
  endtask

  // the same with the links into A held, so WbGo and writeback credits stay on the links. A first
  // finds how many evictions it accepts before one is refused, then evicts that many again and
  // a line that B reads meanwhile, whose snoop is let in before the WbGo
  task automatic test_eviction_refused_link();
    int accepted_max;
    int trials;
    longint held_before;
    setup_system(4);
    ev_on = 1;
    steady_links(20);
    wb_present_pct = 100;
    llc_capacity = 1024;
    accepted_max = -1;
    trials = 0;
    held_before = cov_snoop_held;
    for (int t = 0; t < 3; t++) begin
      line_t stuck[$];
      line_t snooped;
      longint start;
      int accepted;
      bit refused;
      for (int k = 0; k < 120; k++) begin
        stuck.push_back(line_at(region_at(3, 2100 + 16 * t + k / 8), 8 * t + k % 8));
        push_read(0, stuck[$], 1);
      end
      snooped = line_at(region_at(2, 2100 + 16 * t), 8 * t + 1);
      push_read(0, snooped, 1);
      foreach (stuck[i]) begin
        wait_filled_any(0, stuck[i]);
        store_line(0, stuck[i]);
      end
      wait_filled_any(0, snooped);
      store_line(0, snooped);
      drain($sformatf("trial %0d dirty lines", t));

      start = cycle;
      link_hold[2][0] = 1;
      link_hold[3][0] = 1;
      if (t > 0) begin
        push_read(1, snooped, t % 2);
        wait_cycles(100);
      end
      accepted = 0;
      refused = 0;
      foreach (stuck[i]) begin
        if (t > 0 && accepted == accepted_max) break;
        evict_or_refused(stuck[i], refused);
        if (refused) break;
        accepted++;
      end
      if (t == 0) begin
        if (!refused) error("no eviction was refused with the links into socket 0 held");
        accepted_max = accepted;
        link_hold[2][0] = 0;
        link_hold[3][0] = 0;
        drain("calibration");
        continue;
      end
      if (refused) begin
        error($sformatf("trial %0d: eviction refused after %0d, earlier than in the first trial", t, accepted));
        link_hold[2][0] = 0;
        link_hold[3][0] = 0;
        drain($sformatf("trial %0d", t));
        continue;
      end
      evict_or_refused(snooped, refused);
      if (!refused) error($sformatf("trial %0d: eviction of line=%h accepted after %0d others", t, snooped, accepted));

      // the snoop reaches the llc while the eviction is held, the WbGo come later
      link_hold[2][0] = 0;
      wait_cycles(200);
      if (!held[0].exists(snooped))
        error($sformatf("trial %0d: eviction of line=%h accepted before the WbGo came in", t, snooped));
      link_hold[3][0] = 0;
      wait_filled(1, snooped, start);
      drain($sformatf("trial %0d", t));
      if (count_events(EV_WB_DATA, 0, snooped, 0, start) != 0 || count_events(EV_WB_DATA, 0, snooped, 1, start) != 1)
        error($sformatf("trial %0d: line=%h sent %0d WbData with data and %0d cancelled, expected one cancelled", t,
                        snooped, count_events(EV_WB_DATA, 0, snooped, 0, start),
                        count_events(EV_WB_DATA, 0, snooped, 1, start)));
      if (count_events(EV_SNP_DATA, 0, snooped, -1, start) != 1)
        error($sformatf("trial %0d: line=%h left socket 0 in %0d SnpData, expected one", t, snooped,
                        count_events(EV_SNP_DATA, 0, snooped, -1, start)));
      check_memory(1);
      check_inclusion($sformatf("trial %0d", t));
      trials++;
    end
    flush_all();
    check_memory(0);
    test_counts = $sformatf("trials=%0d accepted_before_refusal=%0d snoop_held_cycles=%0d ", trials, accepted_max,
                            cov_snoop_held - held_before);
    if (cov_snoop_held == held_before) error("no snoop waited at the llc behind a held eviction");
  endtask

  // random traffic in which the links into the last socket stall far longer than the others, so
  // the snoops of one read can leave its home for different sockets at different times
  task automatic test_snoop_split(int count, int per_socket = 1600);
    setup_system(count);
    void'($value$plusargs("reqs=%d", per_socket));
    build_pools(count);
    own_pool_pct = 30;
    lnk_stall_pct_to[count - 1] = 12;
    lnk_stall_max_to[count - 1] = 60;
    for (int p = 0; p < 4; p++) random_phase(count, per_socket / 4, $sformatf("phase %0d", p));
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("split_reads=%0d spread_max=%0d copies_over_16=%0d ", split_reads, split_spread_max,
                            split_late);
    if (split_reads == 0) error("no read sent snoops over two links");
  endtask
