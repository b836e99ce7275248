  // progress of a read and of a way sweep while hits keep the only active way pinned

  localparam int PIN_BOUND = 20_000;

  int pin_read_cycles = -1;
  int pin_sweep_cycles = -1;

  // figures of the waiting bound at socket 0 (Filter entries, Passing on): read latency
  // from llc_req to llc_rsp, fill to CompAck on the link as the link models see it, reads
  // outstanding, and slot busy time from the observation point
  bit pin_watch;
  longint pin_fig_l;
  longint pin_fig_c;
  longint pin_fig_b;
  int pin_fig_n;
  longint pin_acks;

  task automatic pin_watch_run();
    longint accepted[line_t];
    longint slot_from[4];
    bit valid;
    region_t region;
    logic [63:0] pres;
    pin_fig_l = 0;
    pin_fig_b = 0;
    pin_fig_n = 0;
    ack_after_fill_max[0] = 0;
    pin_acks = acks_after_fill[0];
    foreach (slot_from[i]) slot_from[i] = -1;
    while (pin_watch) begin
      @(posedge sock_clk[0]);
      if (g_sock[0].u_sock.llc_req_valid && g_sock[0].u_sock.llc_req_ready) accepted[g_sock[0].u_sock.llc_req_addr] = cycle;
      if (g_sock[0].u_sock.llc_rsp_valid && g_sock[0].u_sock.llc_rsp_ready && accepted.exists(g_sock[0].u_sock.llc_rsp_addr)) begin
        if (cycle - accepted[g_sock[0].u_sock.llc_rsp_addr] > pin_fig_l)
          pin_fig_l = cycle - accepted[g_sock[0].u_sock.llc_rsp_addr];
        accepted.delete(g_sock[0].u_sock.llc_rsp_addr);
      end
      if (g_sock[0].u_sock.g_llc.u_llc.reads_outstanding > pin_fig_n) pin_fig_n = g_sock[0].u_sock.g_llc.u_llc.reads_outstanding;
      for (int i = 0; i < 4; i++) begin
        slot_read(0, i, valid, region, pres);
        if (valid && slot_from[i] < 0) slot_from[i] = cycle;
        if ((!valid || !pin_watch) && slot_from[i] >= 0) begin
          if (cycle - slot_from[i] > pin_fig_b) pin_fig_b = cycle - slot_from[i];
          if (!valid) slot_from[i] = -1;
        end
      end
    end
    pin_fig_c = ack_after_fill_max[0];
    pin_acks = acks_after_fill[0] - pin_acks;
  endtask

  task automatic pin_traffic(region_t region, bit on);
    pool_all.delete();
    pool_conflict.delete();
    for (int s = 0; s < SOCKS; s++) pool_own[s].delete();
    for (int s = 0; s < sock_count; s++) begin
      for (int j = 0; j < 16; j++) pool_own[s].push_back(line_at(region, 4 * j));
      random_left[s] = on ? 1_000_000 : 0;
      random_on[s] = on;
    end
  endtask

  task automatic pin_apply(int s, logic [7:0] way_mask, output longint flip_at);
    logic [31:0] active;
    logic [31:0] earlier;
    longint start;
    apb_read(s, ADDR_MODE_ACTIVE, earlier);
    apb_write(s, ADDR_MODE_SHADOW, mode_value(1, way_mask, members_now()));
    apb_write(s, ADDR_APPLY, 32'd1);
    start = cycle;
    flip_at = -1;
    do begin
      apb_read(s, ADDR_MODE_ACTIVE, active);
      if (active[31] != earlier[31]) flip_at = cycle;
    end while (flip_at < 0 && cycle - start < PIN_BOUND);
    if (flip_at < 0) error($sformatf("s%0d way mask %h never applied", s, way_mask));
  endtask

  task automatic test_pin_progress();
    region_t counters;
    line_t other;
    longint flip_at;
    longint start;
    logic [31:0] status;
    setup_system(3);
    counters = region_at(1, 900);
    other = line_at(counters + 36'(1 << 10), 7);

    // one active way at socket 0, swept empty before the traffic starts
    pin_apply(0, 8'h01, flip_at);
    start = cycle;
    do apb_read(0, REG_STATUS, status); while (status[STATUS_SWEEP_BUSY] && cycle - start < 400_000);
    if (status[STATUS_SWEEP_BUSY]) error("sweep to way mask 01 never finished on an idle system");

    // every socket keeps writing lines of the counter region, so socket 0 keeps missing on it
    llc_capacity = 6;
    rd_own_pct = 100;
    store_pct = 60;
    req_pct = 100;
    rsp_ready_pct = 90;
    snp_ready_pct = 90;
    pin_traffic(counters, 1);
    wait_cycles(3000);

    // a read of another region of the same set needs the pinned way
    pin_watch = 1;
    fork
      pin_watch_run();
    join_none
    start = cycle;
    cmd_q[0].push_back('{CMD_RD_SHARED, other});
    while (state_of(0, other) == ST_I && cycle - start < PIN_BOUND) @(posedge sock_clk[0]);
    if (state_of(0, other) != ST_I) pin_read_cycles = int'(cycle - start);
    pin_watch = 0;
    @(posedge sock_clk[0]);
    if (pin_read_cycles < 0) error($sformatf("read of line=%h in the pinned set not filled within %0d cycles", other, PIN_BOUND));

    // the read waits behind at most n others of its socket: (n + 2) H, with H = L + 2B + 6T.
    // L is the port latency, the fill to CompAck time seen on the link and two merges. A merge
    // is the first op source after initialization, so it waits only for the merges of the other
    // n reads, each two cycles apart in one set, and has its result four cycles after it is taken.
    // T = 256 + 17 (n + 1), and then the read's own latency.
    begin
      longint t;
      longint m;
      longint h;
      longint bound;
      t = 256 + 17 * (pin_fig_n + 1);
      m = 2 * (2 * (pin_fig_n + 1) + 4);
      h = (pin_fig_l + pin_fig_c + m) + 2 * pin_fig_b + 6 * t;
      bound = longint'(pin_fig_n + 2) * h + pin_fig_l;
      if (pin_fig_l == 0) error("no read of socket 0 filled while the pinned read waited");
      else if (pin_acks == 0) error("no CompAck of socket 0 seen on a link while the pinned read waited");
      else if (pin_read_cycles > bound)
        error($sformatf("read in the pinned set filled after %0d cycles, bound %0d (n=%0d L=%0d C=%0d M=%0d B=%0d T=%0d)",
                        pin_read_cycles, bound, pin_fig_n, pin_fig_l, pin_fig_c, m, pin_fig_b, t));
      test_counts = $sformatf("read_bound=%0d n=%0d L=%0d C=%0d M=%0d B=%0d T=%0d acks=%0d ", bound, pin_fig_n,
                              pin_fig_l, pin_fig_c, m, pin_fig_b, t, pin_acks);
    end

    // a sweep to another single way must evict the counter region
    pin_apply(0, 8'h02, flip_at);
    start = cycle;
    do apb_read(0, REG_STATUS, status); while (status[STATUS_SWEEP_BUSY] && cycle - start < PIN_BOUND);
    if (!status[STATUS_SWEEP_BUSY]) pin_sweep_cycles = int'(cycle - start);
    else error($sformatf("way sweep past the pinned entry not finished within %0d cycles", PIN_BOUND));

    pin_traffic(counters, 0);
    drain("pinned set");
    check_inclusion("pinned set");
    check_swmr_all();
    flush_all();
    check_memory(0);
    test_counts = {test_counts, $sformatf("read_cycles=%0d sweep_cycles=%0d ", pin_read_cycles, pin_sweep_cycles)};
  endtask
