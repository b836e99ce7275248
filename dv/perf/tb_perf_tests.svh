  // targets of the interface specification
  localparam real LOOKUPS_TARGET = 0.85;
  localparam real SNOOP_SHARE_TARGET = 0.15;
  localparam int STOP_TARGET = 32;

  int warmup_cycles = 20_000;
  int measure_cycles = 20_000;
  int warmup_reqs = 20_000;
  int measure_reqs = 5_000;
  int stop_warmup_reqs = 10_000;
  int packet_offer_pct = 40;

  task automatic read_settings();
    void'($value$plusargs("warmup_cycles=%d", warmup_cycles));
    void'($value$plusargs("measure_cycles=%d", measure_cycles));
    void'($value$plusargs("warmup_reqs=%d", warmup_reqs));
    void'($value$plusargs("measure_reqs=%d", measure_reqs));
    void'($value$plusargs("stop_warmup_reqs=%d", stop_warmup_reqs));
    void'($value$plusargs("offer_pct=%d", packet_offer_pct));
  endtask

  function automatic longint models_sent();
    return g_model[0].u_sock.snoops_sent + g_model[1].u_sock.snoops_sent + g_model[2].u_sock.snoops_sent;
  endfunction

  // lookups per clock, one bridge and three socket models
  task automatic test_throughput();
    longint reads_before;
    longint evictions_before;
    longint snoops_before;
    longint fill_cycle;
    longint start;
    longint reads;
    longint evictions;
    longint sent_snoops;
    real rate;
    read_settings();
    lnk_lat_min = 80;
    lnk_lat_max = 80;
    setup(1);
    workload = WL_UNIFORM;
    capacity = 16_384;
    offer_pct = 100;
    own_pct = 30;
    traffic_on[0] = 1;
    snoop_offer_pct = 30;

    // the llc fills up first, so every fill then brings an eviction
    start = cycle;
    while (full_at[0] < 0 && cycle - start < 400_000) @(posedge clk);
    if (full_at[0] < 0) error("the llc model never filled up");
    fill_cycle = cycle;
    wait_cycles(warmup_cycles);

    reads_before = accepted[0];
    evictions_before = wb_dirty + evict_clean;
    snoops_before = models_sent();
    lookups_on = 1;
    wait_cycles(measure_cycles);
    lookups_on = 0;
    reads = accepted[0] - reads_before;
    evictions = wb_dirty + evict_clean - evictions_before;
    sent_snoops = models_sent() - snoops_before;

    traffic_on[0] = 0;
    snoop_offer_pct = 0;
    drain("throughput");
    check_errors();

    rate = real'(lookups_req - lookups_cancelled + lookups_snp) / real'(lookup_cycles);
    figures = $sformatf("lookups_per_clock=%.3f local_ops=%0d cancelled=%0d snoop_ops=%0d window=%0d reads=%0d evictions=%0d snoops_offered=%0d snoops_sent=%0d llc_full_at=%0d ",
                        rate, lookups_req, lookups_cancelled, lookups_snp, lookup_cycles, reads,
                        evictions, snoop_offers, sent_snoops, fill_cycle);
    require(lookup_cycles == measure_cycles, "measurement window");
    require(evictions > 0 && lookups_snp > 0, "evictions and snoops in the window");
    if (rate < LOOKUPS_TARGET) error($sformatf("%.3f lookups per clock, target at least %.2f", rate, LOOKUPS_TARGET));
  endtask

  // serializations and snoop messages of every home, also by region class
  localparam int CLASS_RING_FIRST = 0;
  localparam int CLASS_RING_LATER = 1;
  localparam int CLASS_FLOW = 2;
  localparam int CLASS_COUNTER = 3;
  localparam int CLASS_OTHER = 4;
  localparam int CLASSES = 5;
  localparam int RING_REGIONS = MAX_SOCKS * CORES * RING_LINES / 64;

  longint ser_total = 0;
  longint snoop_total = 0;
  longint class_sers[CLASSES] = '{default: 0};
  longint class_snoops[CLASSES] = '{default: 0};
  bit region_read[region_t];

  // a ring region is read by its own socket only, so its first serialization is its first read
  function automatic int region_class(line_t addr);
    region_t region;
    region = region_of(addr);
    if (region >= RING_BASE && region < RING_BASE + RING_REGIONS) begin
      if (region_read.exists(region)) return CLASS_RING_LATER;
      region_read[region] = 1;
      return CLASS_RING_FIRST;
    end
    if (region >= FLOW_BASE && region < FLOW_BASE + FLOW_REGIONS) return CLASS_FLOW;
    if (region >= COUNTER_BASE && region < COUNTER_BASE + COUNTER_REGIONS) return CLASS_COUNTER;
    return CLASS_OTHER;
  endfunction

  for (genvar s = 0; s < SOCKS; s++) begin : g_count
    always @(posedge clk) begin
      if (rst_n && s < sock_count && g_sock[s].u_sock.u_bridge.u_hom.hom_ser_valid) begin
        int class_index;
        int snoops;
        class_index = region_class(g_sock[s].u_sock.u_bridge.u_hom.hom_ser_addr);
        snoops = $countones(g_sock[s].u_sock.u_bridge.u_hom.hom_ser_sset);
        ser_total++;
        snoop_total += snoops;
        class_sers[class_index]++;
        class_snoops[class_index] += snoops;
      end
    end
  end

  function automatic longint least_accepted();
    longint least;
    least = accepted[0];
    for (int s = 1; s < sock_count; s++) if (traffic_on[s] && accepted[s] < least) least = accepted[s];
    return least;
  endfunction

  task automatic wait_requests(longint count, string what);
    longint start;
    start = cycle;
    while (least_accepted() < count && cycle - start < 1_000_000) @(posedge clk);
    if (least_accepted() < count) error($sformatf("%s: %0d requests per socket never reached", what, count));
  endtask

  function automatic logic [31:0] mode_value(bit filter_en, logic [7:0] way_mask, logic [3:0] members);
    return {12'd0, members, way_mask, 7'd0, filter_en};
  endfunction

  task automatic packet_traffic(bit on);
    workload = WL_PACKET;
    capacity = 16_384;
    offer_pct = packet_offer_pct;
    own_pct = 30;
    for (int s = 0; s < sock_count; s++) traffic_on[s] = on;
  endtask

  // one run of the packet workload: serializations and snoops after the warmup
  real ring_passes;

  // ring lines drawn per ring line, averaged over the sockets
  function automatic real ring_coverage();
    longint total;
    total = 0;
    for (int s = 0; s < sock_count; s++) total += ring_reads[s];
    return real'(total) / real'(sock_count * CORES * RING_LINES);
  endfunction

  longint window_sers[CLASSES];
  longint window_snoops[CLASSES];
  string run_ops[2];
  string run_stalls[2];

  task automatic packet_run(bit filter_en, output longint sers, output longint snoops);
    longint ser_before;
    longint snoop_before;
    longint class_sers_before[CLASSES];
    longint class_snoops_before[CLASSES];
    memory.delete();
    golden.delete();
    region_read.delete();
    rng_seed(seed_value);
    setup(0);
    if (!filter_en) begin
      for (int s = 0; s < sock_count; s++) begin
        apb_write(s, REG_MODE_SHADOW, mode_value(0, 8'hff, 4'hf));
        apb_write(s, REG_APPLY, 32'd1);
        poll(s, REG_MODE_ACTIVE, 32'h1, 32'h0, 2000, "broadcast mode");
      end
    end
    packet_traffic(1);
    wait_requests(warmup_reqs, "warmup");
    ser_before = ser_total;
    snoop_before = snoop_total;
    class_sers_before = class_sers;
    class_snoops_before = class_snoops;
    ops_clear();
    stall_clear();
    ops_on = 1;
    stall_on = 1;
    wait_requests(warmup_reqs + measure_reqs, "measurement");
    ops_on = 0;
    stall_on = 0;
    sers = ser_total - ser_before;
    snoops = snoop_total - snoop_before;
    for (int i = 0; i < CLASSES; i++) begin
      window_sers[i] = class_sers[i] - class_sers_before[i];
      window_snoops[i] = class_snoops[i] - class_snoops_before[i];
    end
    if (filter_en) ring_passes = ring_coverage();
    run_ops[filter_en] = ops_figure(0);
    run_stalls[filter_en] = stall_figure(sock_count, 0);
    ops_report(0, filter_en ? "filtered window" : "broadcast window");
    packet_traffic(0);
    drain(filter_en ? "filtered run" : "broadcast run");
    check_errors();
  endtask

  // snoop messages in filtered mode as a share of broadcast mode, per serialized read
  task automatic test_snoop_ratio();
    longint sers_filtered;
    longint snoops_filtered;
    longint sers_broadcast;
    longint snoops_broadcast;
    longint filtered_sers[CLASSES];
    longint filtered_snoops[CLASSES];
    string split;
    real share;
    read_settings();
    packet_run(1, sers_filtered, snoops_filtered);
    filtered_sers = window_sers;
    filtered_snoops = window_snoops;
    packet_run(0, sers_broadcast, snoops_broadcast);
    require(sers_filtered > 0 && sers_broadcast > 0 && snoops_broadcast > 0, "serializations");
    if (filtered_sers[CLASS_OTHER] != 0 || window_sers[CLASS_OTHER] != 0)
      error($sformatf("%0d filtered and %0d broadcast reads outside the packet regions",
                      filtered_sers[CLASS_OTHER], window_sers[CLASS_OTHER]));

    // filtered snoops/reads of each region class
    split = $sformatf("ring_first=%0d/%0d ring_later=%0d/%0d flow=%0d/%0d counters=%0d/%0d ",
                      filtered_snoops[CLASS_RING_FIRST], filtered_sers[CLASS_RING_FIRST],
                      filtered_snoops[CLASS_RING_LATER], filtered_sers[CLASS_RING_LATER],
                      filtered_snoops[CLASS_FLOW], filtered_sers[CLASS_FLOW],
                      filtered_snoops[CLASS_COUNTER], filtered_sers[CLASS_COUNTER]);
    if (snoops_broadcast != 3 * sers_broadcast)
      error($sformatf("broadcast mode sent %0d snoops for %0d reads, expected three each", snoops_broadcast,
                      sers_broadcast));
    share = (real'(snoops_filtered) / real'(sers_filtered)) / (real'(snoops_broadcast) / real'(sers_broadcast));
    figures = $sformatf("snoop_share=%.4f filtered_snoops=%0d filtered_reads=%0d broadcast_snoops=%0d broadcast_reads=%0d %sops_filtered=%s ops_broadcast=%s stalls_filtered=%s stalls_broadcast=%s warmup_reqs=%0d measure_reqs=%0d ring_passes=%.2f ",
                        share, snoops_filtered, sers_filtered, snoops_broadcast, sers_broadcast, split,
                        run_ops[1], run_ops[0], run_stalls[1], run_stalls[0], warmup_reqs, measure_reqs, ring_passes);
    if (share > SNOOP_SHARE_TARGET)
      error($sformatf("filtered mode sent %.4f of the broadcast snoops, target at most %.2f", share,
                      SNOOP_SHARE_TARGET));
  endtask

  // longest llc_req stop of every bridge from each APPLY write to its next one, and from its
  // last APPLY to the end of traffic
  localparam int CHANGES = 5;
  int stop_change[SOCKS];
  int applies[SOCKS];
  bit stop_traffic_end;
  int stop_run[SOCKS];
  int stop_max[SOCKS][CHANGES];
  longint stop_end_at[SOCKS][CHANGES];
  int stop_reads[SOCKS][CHANGES];
  int stop_split_cycles[SOCKS][CHANGES];
  longint stop_split_sums[SOCKS][CHANGES][STOP_ITEMS];
  longint apply_at[SOCKS][CHANGES];
  longint flip_at[SOCKS][CHANGES];
  int flips[SOCKS];
  logic stop_epoch[SOCKS];
  int sweep_run[SOCKS];
  int sweep_max[SOCKS];
  int outside_run[SOCKS];
  int outside_max[SOCKS];

  for (genvar s = 0; s < SOCKS; s++) begin : g_stop
    always @(posedge clk) begin
      bit stalled;
      bit sweeping;
      int change;
      stalled = g_sock[s].u_sock.llc_req_valid && !g_sock[s].u_sock.llc_req_ready;
      sweeping = g_sock[s].u_sock.u_bridge.biv_swp_busy;
      if (!rst_n || s >= sock_count) begin
        stop_change[s] = -1;
        applies[s] = 0;
        stop_run[s] = 0;
        sweep_run[s] = 0;
        sweep_max[s] = 0;
        outside_run[s] = 0;
        outside_max[s] = 0;
        stop_epoch[s] = g_sock[s].u_sock.u_bridge.cfg_epoch;
      end else begin
        // window edges
        if (psel[s] && penable[s] && pwrite[s] && paddr[s] == REG_APPLY && pready[s] && pwdata[s][0] &&
            applies[s] < CHANGES) begin
          change = applies[s];
          applies[s]++;
          stop_change[s] = change;
          stop_run[s] = 0;
          stop_max[s][change] = 0;
          stop_end_at[s][change] = -1;
          stop_reads[s][change] = 0;
          stop_split_cycles[s][change] = 0;
          apply_at[s][change] = cycle;
          flip_at[s][change] = -1;
        end
        if (stop_traffic_end) stop_change[s] = -1;
        change = stop_change[s];
        if (g_sock[s].u_sock.u_bridge.cfg_epoch != stop_epoch[s]) begin
          flips[s]++;
          if (change >= 0 && flip_at[s][change] < 0) flip_at[s][change] = cycle;
        end
        stop_epoch[s] = g_sock[s].u_sock.u_bridge.cfg_epoch;

        // stops while a sweep runs are counted apart, and split the runs around them
        if (sweeping) begin
          sweep_run[s] = stalled ? sweep_run[s] + 1 : 0;
          if (sweep_run[s] > sweep_max[s]) sweep_max[s] = sweep_run[s];
          stop_run[s] = 0;
        end else if (change >= 0) begin
          sweep_run[s] = 0;
          stop_run[s] = stalled ? stop_run[s] + 1 : 0;
          if (stop_run[s] > stop_max[s][change]) begin
            stop_max[s][change] = stop_run[s];
            stop_end_at[s][change] = cycle;
            stop_reads[s][change] = g_sock[s].u_sock.g_llc.u_llc.reads_outstanding;
            stop_split_cycles[s][change] = stop_cycles_run[s];
            stop_split_sums[s][change] = stop_sum_run[s];
          end
        end else if (!stop_traffic_end) begin
          sweep_run[s] = 0;
          outside_run[s] = stalled ? outside_run[s] + 1 : 0;
          if (outside_run[s] > outside_max[s]) outside_max[s] = outside_run[s];
        end
      end
    end
  end

  // APPLY of one bridge, returning at its epoch flip
  task automatic apply_flip(int s, logic [31:0] shadow);
    logic [31:0] active;
    longint start;
    int flipped;
    apb_write(s, REG_MODE_SHADOW, shadow);
    flipped = flips[s];
    apb_write(s, REG_APPLY, 32'd1);
    start = cycle;
    while (flips[s] == flipped && cycle - start < 200_000) @(posedge clk);
    if (flips[s] == flipped) begin
      error($sformatf("s%0d epoch never flipped after APPLY of %h", s, shadow));
      return;
    end
    apb_read(s, REG_MODE_ACTIVE, active);
    if (active[19:0] != shadow[19:0]) error($sformatf("s%0d MODE_ACTIVE %h after APPLY of %h", s, active, shadow));
  endtask

  // one mode change on a group of bridges at once
  task automatic change_all(logic [3:0] group, logic [31:0] shadow, bit wait_sweep);
    fork
      if (group[0]) apply_flip(0, shadow);
      if (group[1]) apply_flip(1, shadow);
      if (group[2]) apply_flip(2, shadow);
      if (group[3]) apply_flip(3, shadow);
    join
    if (wait_sweep)
      for (int s = 0; s < SOCKS; s++) if (group[s]) poll(s, REG_STATUS, 32'h8, 32'h0, 400_000, "sweep");
  endtask

  // longest stop of one change among the bridges that applied it
  function automatic int change_worst(int change, logic [3:0] group, string name);
    int worst;
    worst = 0;
    for (int s = 0; s < sock_count; s++) begin
      if (!group[s]) continue;
      if (applies[s] <= change || flip_at[s][change] < 0) begin
        error($sformatf("s%0d has no window for %s", s, name));
        return -1;
      end
      $display("s%0d %s: APPLY at cycle %0d, epoch flip at %0d, longest stop %0d ending at %0d (%s the flip) with %0d reads outstanding at the llc",
               s, name, apply_at[s][change], flip_at[s][change], stop_max[s][change], stop_end_at[s][change],
               (stop_end_at[s][change] > flip_at[s][change]) ? "after" : "before", stop_reads[s][change]);
      if (stop_max[s][change] > 0)
        $display("s%0d %s longest stop of %0d cycles: %s", s, name, stop_split_cycles[s][change],
                 stop_split(stop_split_cycles[s][change], stop_split_sums[s][change]));
      if (stop_max[s][change] > worst) worst = stop_max[s][change];
    end
    return worst;
  endfunction

  // in the broadcast epoch each bridge gets up to six filter ops per read of one llc, so 1/6 fits one op per clock
  localparam int CARRIED_OFFER_PCT = 16;

  task automatic test_mode_stop(bit carried);
    string names[CHANGES] = '{"filter_off", "filter_on", "ways_down", "ways_up", "members"};
    logic [3:0] groups[CHANGES] = '{4'hf, 4'hf, 4'hf, 4'hf, 4'h7};
    int worst[CHANGES];
    int warmup_stop;
    int sweeps;
    if (carried) packet_offer_pct = CARRIED_OFFER_PCT;
    read_settings();
    stop_traffic_end = 0;
    setup(0);
    ops_clear();
    stall_clear();
    ops_on = 1;
    stall_on = 1;
    packet_traffic(1);
    wait_requests(stop_warmup_reqs, "warmup");

    // each APPLY follows the previous flip at once, so a window also holds the drain of the next epoch
    change_all(4'hf, mode_value(0, 8'hff, 4'hf), 0);
    change_all(4'hf, mode_value(1, 8'hff, 4'hf), 0);
    change_all(4'hf, mode_value(1, 8'h0f, 4'hf), 1);
    change_all(4'hf, mode_value(1, 8'hff, 4'hf), 0);

    // socket 3 stops its cores and leaves, then the others drop it from their members
    traffic_on[3] = 0;
    while (g_sock[3].u_sock.g_llc.u_llc.reads_outstanding != 0 || g_sock[3].u_sock.llc_req_valid) @(posedge clk);
    apb_write(3, REG_LEAVE, 32'd1);
    poll(3, REG_STATUS, 32'h10, 32'h10, 400_000, "departed");
    change_all(4'h7, mode_value(1, 8'hff, 4'h7), 1);

    stop_traffic_end = 1;
    ops_on = 0;
    stall_on = 0;
    packet_traffic(0);
    drain("mode changes");
    check_errors();

    for (int i = 0; i < CHANGES; i++) worst[i] = change_worst(i, groups[i], names[i]);
    warmup_stop = 0;
    sweeps = 0;
    for (int s = 0; s < sock_count; s++) begin
      $display("s%0d longest stop before the first APPLY %0d cycles, while a sweep ran %0d cycles", s,
               outside_max[s], sweep_max[s]);
      if (outside_max[s] > warmup_stop) warmup_stop = outside_max[s];
      if (sweep_max[s] > sweeps) sweeps = sweep_max[s];
    end

    // segment 0 is the warmup, segment i the epoch that change i-1 started
    ops_report(0, "warmup");
    for (int i = 0; i < CHANGES; i++) ops_report(i + 1, $sformatf("after %s", names[i]));

    figures = $sformatf("offer_pct=%0d ", packet_offer_pct);
    for (int i = 0; i < CHANGES; i++) figures = {figures, $sformatf("stop_%s=%0d ", names[i], worst[i])};
    figures = {figures, $sformatf("stop_before_applies=%0d stop_during_sweeps=%0d ops_warmup=%s ", warmup_stop, sweeps,
                                  ops_figure(0))};
    for (int i = 0; i < CHANGES; i++) figures = {figures, $sformatf("ops_%s=%s ", names[i], ops_figure(i + 1))};
    figures = {figures, $sformatf("stalls_warmup=%s ", stall_figure(sock_count, 0))};
    for (int i = 0; i < CHANGES; i++)
      figures = {figures, $sformatf("stalls_%s=%s ", names[i], stall_figure(sock_count, i + 1))};
    for (int i = 0; i < CHANGES; i++)
      if (worst[i] > STOP_TARGET)
        error($sformatf("%s stopped llc_req for %0d cycles, target at most %0d", names[i], worst[i], STOP_TARGET));
  endtask
