  // random variants for corners the plain random tests leave alone

  int soak_in_flight = 0;
  int soak_flips = 0;
  int soak_same_socket = 0;
  int soak_cross_socket = 0;
  int soak_swept_masks = 0;
  int soak_mixed_masks = 0;
  longint soak_off_at[SOCKS] = '{default: -1};

  // WbDirty transfers per socket, for the epoch windows
  typedef struct {
    line_t addr;
    longint cycle;
  } soak_wb_t;

  soak_wb_t soak_wbs[SOCKS][$];

  always @(posedge clk) begin
    if (g_sock[0].u_sock.llc_wb_valid && g_sock[0].u_sock.llc_wb_ready && g_sock[0].u_sock.llc_wb_opc)
      soak_wbs[0].push_back('{g_sock[0].u_sock.llc_wb_addr, cycle});
    if (g_sock[1].u_sock.llc_wb_valid && g_sock[1].u_sock.llc_wb_ready && g_sock[1].u_sock.llc_wb_opc)
      soak_wbs[1].push_back('{g_sock[1].u_sock.llc_wb_addr, cycle});
    if (g_sock[2].u_sock.llc_wb_valid && g_sock[2].u_sock.llc_wb_ready && g_sock[2].u_sock.llc_wb_opc)
      soak_wbs[2].push_back('{g_sock[2].u_sock.llc_wb_addr, cycle});
    if (g_sock[3].u_sock.llc_wb_valid && g_sock[3].u_sock.llc_wb_ready && g_sock[3].u_sock.llc_wb_opc)
      soak_wbs[3].push_back('{g_sock[3].u_sock.llc_wb_addr, cycle});
  end

  // sweep results that met a pinned entry, all sets and the conflict set
  longint soak_swp_pinned = 0;
  longint soak_swp_pinned_conflict = 0;
  logic [9:0] soak_conflict_set = '1;

`define AEG_SOAK_SWEEP(S) \
    if (g_sock[S].u_sock.u_bridge.rfa_res_valid && g_sock[S].u_sock.u_bridge.rfa_res_swp_pinned) begin \
      soak_swp_pinned++; \
      if (g_sock[S].u_sock.u_bridge.rfa_res_addr[15:6] == soak_conflict_set) soak_swp_pinned_conflict++; \
    end

  always @(posedge clk) begin
    `AEG_SOAK_SWEEP(0)
    `AEG_SOAK_SWEEP(1)
    `AEG_SOAK_SWEEP(2)
    `AEG_SOAK_SWEEP(3)
  end

`undef AEG_SOAK_SWEEP

  // whole-system reset under traffic at any socket count
  task automatic test_reset_traffic_wide(int count);
    longint resets_at;
    setup_system(count);
    build_pools(count);
    random_phase(count, 300, "before reset");
    for (int s = 0; s < count; s++) begin
      random_left[s] = 1000;
      random_on[s] = 1;
    end
    resets_at = cycle + longint'(rnd_range(500, 1500));
    while (cycle < resets_at) @(posedge sock_clk[0]);

    // what the reset cuts off
    for (int s = 0; s < count; s++) begin
      random_on[s] = 0;
      soak_in_flight += llc_busy_lines(s) + llc_snoops_open(s) + onway[s].num() + link_flits_at(s);
    end
    setup_system(count);
    random_phase(count, 600, "after reset");
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("in_flight_at_reset=%0d ", soak_in_flight);
    if (soak_in_flight == 0) error("nothing was in flight when the reset came");
  endtask

  // one APPLY, returning the last poll that showed the old epoch and the first that showed the new
  task automatic soak_flip(int s, logic [31:0] shadow, output longint last_old, output longint first_new);
    logic [31:0] earlier;
    logic [31:0] active;
    longint start;
    apb_read(s, ADDR_MODE_ACTIVE, earlier);
    apb_write(s, ADDR_MODE_SHADOW, shadow);
    apb_write(s, ADDR_APPLY, 32'd1);
    start = cycle;
    last_old = cycle;
    first_new = -1;
    do begin
      longint polled;
      polled = cycle;
      apb_read(s, ADDR_MODE_ACTIVE, active);
      if (active[31] == earlier[31]) last_old = polled;
      else first_new = cycle;
    end while (first_new < 0 && cycle - start < 100_000);
    if (first_new < 0) begin
      error($sformatf("s%0d MODE_ACTIVE never flipped after APPLY of %h", s, shadow));
      return;
    end
    soak_flips++;
    if (active !== {~earlier[31], 11'd0, shadow[19:16], shadow[15:8], 7'd0, shadow[0]})
      error($sformatf("s%0d MODE_ACTIVE %h after APPLY of %h from %h", s, active, shadow, earlier));
  endtask

  // flips seen by the epoch test, reduced to cover counts at the end
  typedef struct {
    int sock;
    longint last_old;
    longint first_new;
  } soak_flip_t;

  soak_flip_t soak_flip_log[$];

  function automatic longint soak_first_after(longint times[$], longint from);
    foreach (times[i]) if (times[i] > from) return times[i];
    return -1;
  endfunction

  // lines with trackers of both epochs around a flip, counted once per flip and line
  function automatic void soak_epoch_cover();
    longint req_at[SOCKS][line_t][$];
    longint fill_at[SOCKS][line_t][$];
    longint wb_data_at[SOCKS][line_t][$];
    foreach (ev_log[i]) begin
      int s;
      line_t addr;
      s = ev_log[i].sock;
      addr = ev_log[i].addr;
      if (s < 0 || s >= SOCKS) continue;
      case (ev_log[i].kind)
        EV_LLC_REQ: req_at[s][addr].push_back(ev_log[i].cycle);
        EV_FILL: fill_at[s][addr].push_back(ev_log[i].cycle);
        EV_WB_DATA: wb_data_at[s][addr].push_back(ev_log[i].cycle);
        default: ;
      endcase
    end
    foreach (soak_flip_log[f]) begin
      int s;
      longint last_old;
      longint first_new;
      s = soak_flip_log[f].sock;
      last_old = soak_flip_log[f].last_old;
      first_new = soak_flip_log[f].first_new;

      // a WbDirty tracker of the old epoch, then a read of its line in the new one
      foreach (soak_wbs[s][i]) begin
        longint sent;
        longint read_at;
        line_t addr;
        addr = soak_wbs[s][i].addr;
        if (soak_wbs[s][i].cycle >= last_old) continue;
        sent = wb_data_at[s].exists(addr) ? soak_first_after(wb_data_at[s][addr], soak_wbs[s][i].cycle) : -1;
        if (sent >= 0 && sent <= first_new) continue;
        read_at = req_at[s].exists(addr) ? soak_first_after(req_at[s][addr], first_new) : -1;
        if (read_at >= 0 && (sent < 0 || read_at < sent)) soak_same_socket++;
      end

      // a read of the old epoch still open when another socket asks for its line
      foreach (req_at[s][addr]) begin
        foreach (req_at[s][addr][i]) begin
          longint accepted;
          longint filled;
          accepted = req_at[s][addr][i];
          if (accepted >= last_old) continue;
          filled = fill_at[s].exists(addr) ? soak_first_after(fill_at[s][addr], accepted) : -1;
          if (filled >= 0 && filled <= first_new) continue;
          for (int o = 0; o < sock_count; o++) begin
            longint other;
            if (o == s || !req_at[o].exists(addr)) continue;
            other = soak_first_after(req_at[o][addr], first_new);
            if (other >= 0 && (filled < 0 || other < filled)) begin
              soak_cross_socket++;
              break;
            end
          end
        end
      end
    end
  endfunction

  // reads taken in broadcast mode and serialized before the next APPLY snoop every other socket
  typedef struct {
    int sock;
    longint from;
    longint limit;
  } soak_window_t;

  soak_window_t soak_off_log[$];

  function automatic void soak_broadcast_check(output int broadcast);
    longint last_req[SOCKS][line_t];
    int filtered[SOCKS];
    broadcast = 0;
    foreach (filtered[s]) filtered[s] = 0;
    foreach (ev_log[i]) begin
      int s;
      s = ev_log[i].sock;
      if (s < 0 || s >= SOCKS) continue;
      if (ev_log[i].kind == EV_LLC_REQ) last_req[s][ev_log[i].addr] = ev_log[i].cycle;
      if (ev_log[i].kind != EV_SER || !last_req[s].exists(ev_log[i].addr)) continue;
      foreach (soak_off_log[w]) begin
        if (soak_off_log[w].sock != s || last_req[s][ev_log[i].addr] <= soak_off_log[w].from) continue;
        if (ev_log[i].cycle >= soak_off_log[w].limit) continue;
        if (ev_log[i].sset == others(s)) broadcast++;
        else filtered[s]++;
      end
    end
    foreach (filtered[s])
      if (filtered[s] != 0)
        error($sformatf("s%0d: %0d reads in broadcast mode serialized with a snoop set other than %b", s,
                        filtered[s], others(s)));
  endfunction

  // four sockets toggle the filter under traffic, every APPLY right behind the last flip
  task automatic test_epoch_random();
    int count;
    int broadcast_total;
    int rounds;
    count = 4;
    setup_system(count);
    build_pools(count);
    ev_on = 1;
    evict_pct = 30;
    traffic_begin(count, 1500);
    wait_traffic_left(count, 1350);
    broadcast_total = 0;
    rounds = rnd_range(6, 9);
    for (int r = 0; r < rounds; r++) begin
      longint last_old[4];
      longint first_new[4];
      bit filter_en;
      filter_en = r % 2;
      fork
        soak_flip(0, mode_value(filter_en, 8'hff, members_now()), last_old[0], first_new[0]);
        soak_flip(1, mode_value(filter_en, 8'hff, members_now()), last_old[1], first_new[1]);
        soak_flip(2, mode_value(filter_en, 8'hff, members_now()), last_old[2], first_new[2]);
        soak_flip(3, mode_value(filter_en, 8'hff, members_now()), last_old[3], first_new[3]);
      join
      for (int s = 0; s < count; s++) begin
        soak_flip_log.push_back('{s, last_old[s], first_new[s]});
        soak_off_at[s] = filter_en ? -1 : first_new[s];
      end
      wait_cycles(rnd_range(0, 300));
      for (int s = 0; s < count; s++) if (soak_off_at[s] >= 0) soak_off_log.push_back('{s, soak_off_at[s], cycle});
    end
    for (int s = 0; s < count; s++) begin
      longint last_old;
      longint first_new;
      logic [31:0] active;
      apb_read(s, ADDR_MODE_ACTIVE, active);
      if (!active[0]) soak_flip(s, mode_value(1, 8'hff, members_now()), last_old, first_new);
    end
    traffic_end(count, "filter toggled");
    soak_epoch_cover();
    soak_broadcast_check(broadcast_total);
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("flips=%0d broadcast_reads=%0d same_socket_epochs=%0d cross_socket_epochs=%0d ",
                            soak_flips, broadcast_total, soak_same_socket, soak_cross_socket);
    if (broadcast_total == 0) error("no read was serialized in broadcast mode");
    if (soak_cross_socket == 0) error("no line had reads open on both sides of an epoch flip");
    if (soak_same_socket == 0) error("no line had a writeback and a read of one socket on both sides of a flip");
  endtask

  // random way masks under traffic that keeps the conflict set pinned
  function automatic logic [7:0] soak_mask();
    logic [7:0] mask;
    do mask = 8'(rnd()); while ($countones(mask) < 1 || $countones(mask) > 5);
    return mask;
  endfunction

  task automatic test_mask_random();
    int count;
    int rounds;
    logic [7:0] mask;
    count = 4;
    setup_system(count);
    build_pools(count);
    soak_conflict_set = region_of(pool_conflict[0])[9:0];
    mask = 8'hff;
    rounds = 0;

    // rounds go on past the fifth while no sweep has met a pinned entry in the conflict set,
    // because on some seeds no read holds an entry outside the mask when the sweep gets there
    for (int r = 0; r < 5 || (soak_swp_pinned_conflict == 0 && r < 13); r++) begin
      logic [7:0] next;
      bit sweep;
      rounds++;
      next = (r % 3 == 2) ? 8'hff : soak_mask();
      sweep = (mask & ~next) != 0;
      if (sweep && (next & ~mask) != 0) soak_mixed_masks++;
      traffic_begin(count, 700);
      conflict_pct = 60;
      wait_traffic_left(count, 450);
      apply_all(count, next, 1, sweep);
      traffic_end(count, $sformatf("way mask %h", next));
      if (sweep) begin
        check_ways(count, next, $sformatf("after the sweep to %h", next));
        soak_swept_masks++;
      end
      check_memory(1);
      mask = next;
    end
    if (mask != 8'hff) apply_all(count, 8'hff, 1, 0);
    traffic_begin(count, 200);
    traffic_end(count, "restored");
    flush_all();
    check_memory(0);
    test_counts = $sformatf("rounds=%0d swept=%0d mixed=%0d sweep_pinned=%0d in_conflict_set=%0d ", rounds,
                            soak_swept_masks, soak_mixed_masks, soak_swp_pinned, soak_swp_pinned_conflict);
    if (soak_swept_masks == 0) error("no way mask was reduced");
    if (soak_swp_pinned_conflict == 0) error("no sweep met a pinned entry in the conflict set");
  endtask

  // a leave under four-socket traffic over slow links, then removal, a lone reset and a rejoin
  task automatic test_leave_random();
    int gone;
    int in_flight;
    longint departed_at;
    longint flip_at[4];
    logic [7:0] map;
    setup_system(4);
    gone = 3;

    // the leaving socket homes no memory, so it can be reset alone
    home_map[3] = 0;
    for (int i = 0; i < 4; i++) map[2*i+:2] = 2'(home_map[i]);
    for (int s = 0; s < 4; s++) apb_write(s, REG_HOME, {16'd0, map, 8'(home_shift)});
    build_pools(4);
    lnk_lat_min = 100;
    lnk_lat_max = 400;
    snp_delay_max = 2;
    traffic_on(4'b1111, 100_000);
    wait_cycles(rnd_range(1500, 4000));

    // leave while the others keep reading, so its snoop answers are still travelling
    stop_cores(gone);
    leave_and_check(gone, 60_000, departed_at);
    in_flight = link_flits_at(gone);
    fork
      members_apply(0, 4'b0111, 1, flip_at[0]);
      members_apply(1, 4'b0111, 1, flip_at[1]);
      members_apply(2, 4'b0111, 1, flip_at[2]);
    join
    for (int s = 0; s < 3; s++) random_left[s] = rnd_range(100, 300);
    traffic_off("removed");
    for (int s = 0; s < 3; s++) expect_no_sharer(s, gone, "after the removal");
    quiet_but(gone);

    // lone reset and join
    lnk_lat_min = 5;
    lnk_lat_max = 40;
    reset_alone(gone);
    fork
      members_apply(0, 4'b1111, 0, flip_at[0]);
      members_apply(1, 4'b1111, 0, flip_at[1]);
      members_apply(2, 4'b1111, 0, flip_at[2]);
    join
    for (int s = 0; s < 4; s++) wait_prev_drained(s);
    traffic_on(4'b1111, 400);
    traffic_off("after the join");
    for (int s = 0; s < 4; s++) expect_errors(s, 4'b0000, "ERR_STATUS after leave and join");
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("departed_at=%0d flits_in_flight_at_departed=%0d ", departed_at, in_flight);
    if (in_flight == 0) error("no flit to or from the leaving socket was on a link when DEPARTED was read");
  endtask

  // random traffic in which the llc also upgrades lines it holds in S
  task automatic test_random_upgrade(int count);
    setup_system(count);
    build_pools(count);
    upgrade_pct = 20;
    for (int p = 0; p < 4; p++) random_phase(count, 500, $sformatf("phase %0d", p));
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("upgrades=%0d upgrades_snooped=%0d ", upgrades, cov_upgrade_snooped);
    if (upgrades == 0) error("no line held in S was read again with RdOwn");
    if (cov_upgrade_snooped == 0) error("no snoop found a line in S while its upgrade was outstanding");
  endtask
