  function automatic logic [41:0] L(int n);
    return line_base + 42'(n) * 42'd64 + 42'd7;
  endfunction

  function automatic void expect_(bit ok, string what);
    if (!ok) fail("directed", what);
  endfunction

  function automatic void release_holds();
    hold_snoops = 0;
    hold_acks = 0;
    hold_write_acks = 0;
    hold_reads = 0;
    foreach (to_home[i]) if (to_home[i].when > cyc + 1000000) to_home[i].when = cyc + urange(1, 20);
    foreach (mem_q[i]) if (mem_q[i].when > cyc + 1000000) mem_q[i].when = cyc + urange(1, 20);
  endfunction

  task automatic t_read_flow();
    void'(push_req(0, K_RD_SHARED, L(1), 4'b0000));
    void'(push_req(1, K_RD_SHARED, L(2), 4'b1101, -1, 4'b0000, 4'b0101));
    void'(push_req(2, K_RD_SHARED, L(3), 4'b0011, -1, 4'b0010, 4'b0011));
    void'(push_req(3, K_RD_OWN, L(4), 4'b0111, -1, 4'b0111, 4'b0000));
    void'(push_req(socket_id, K_RD_OWN, L(5), 4'b1111, -1, 4'b0000, 4'b1111));
    drain(5000);
    expect_(n_comp == 5 && n_comp_s == 1, $sformatf("five completions, one shared (%0d, %0d)", n_comp, n_comp_s));
    expect_(n_mem_wr == 0 && n_mem_rd == 5, "clean reads write nothing");
  endtask

  task automatic t_dirty_snoop();
    void'(push_req(0, K_RD_SHARED, L(1), 4'b1110, 2, 4'b0100, 4'b0110));
    void'(push_req(1, K_RD_OWN, L(2), 4'b1101, 3, 4'b1001, 4'b1000));
    void'(push_req(2, K_RD_SHARED, L(3), 4'b0001, 0, 4'b0000, 4'b0000));
    drain(5000);
    // a later reader of each line must see the dirty data
    void'(push_req(3, K_RD_SHARED, L(1), 4'b0000));
    void'(push_req(3, K_RD_SHARED, L(2), 4'b0000));
    void'(push_req(0, K_RD_OWN, L(3), 4'b0000));
    drain(5000);
    expect_(n_snpdata == 3 && n_mem_wr == 3, $sformatf("three dirty snoops written back (%0d, %0d)", n_snpdata, n_mem_wr));
  endtask

  task automatic t_wb_flow();
    void'(push_req(0, K_WB, L(1)));
    void'(push_req(1, K_WB, L(2), 0, -1, 0, 0, 1));
    void'(push_req(socket_id, K_WB, L(3)));
    drain(5000);
    void'(push_req(2, K_RD_SHARED, L(1), 4'b0000));
    void'(push_req(3, K_RD_SHARED, L(2), 4'b0000));
    void'(push_req(0, K_RD_OWN, L(3), 4'b0000));
    drain(5000);
    expect_(n_wbgo == 3 && n_wbdata_cancel == 1 && n_mem_wr == 2, "two writebacks written, one cancelled");
  endtask

  task automatic t_line_conflict();
    for (int round = 0; round < 12; round++) begin
      logic [41:0] x;
      x = L(100 + round);
      for (int s = 0; s < 4; s++) begin
        int k;
        k = (s + round) % 4;
        if (k == 3 && round % 2 == 1) void'(push_req(s, K_WB, x, 0, -1, 0, 0, round % 4 == 1));
        else void'(push_req(s, (round + s) % 3 == 0 ? K_RD_OWN : K_RD_SHARED, x, 4'(rnd()), round % 3 == 0 ? urange(0, 3) : -1,
                            4'(rnd()), 4'(rnd())));
      end
      if (round % 3 == 2) drain(8000);
    end
    drain(8000);
    expect_(n_conflict_wait >= 30, $sformatf("line handed over between waiters (%0d)", n_conflict_wait));
  endtask

  task automatic t_mem_write_stall();
    // dirty lines whose write acknowledges wait while clean reads reuse the trackers
    hold_write_acks = 1;
    for (int i = 0; i < 6; i++) void'(push_req(i % 4, K_RD_OWN, L(i), 4'b1111, (i + 1) % 4, 4'b1111, 4'b1111));
    for (int i = 0; i < 4; i++) void'(push_req(i, K_WB, L(10 + i)));
    wait_cycles(300);
    for (int n = 0; n < 160; n++) void'(push_req(n % 4, K_RD_SHARED, L(200 + n), 4'(rnd()), -1, 4'(rnd()), 4'(rnd())));
    // readers of the dirty lines queue behind the pending writes
    for (int i = 0; i < 6; i++) void'(push_req((i + 2) % 4, K_RD_SHARED, L(i), 4'b0000));
    wait_cycles(1500);
    expect_(n_mem_wr == 10, $sformatf("writes issued (%0d)", n_mem_wr));
    expect_(n_comp >= 150, $sformatf("completions went out while writes were pending (%0d)", n_comp));
    expect_(n_comp <= 166, "readers of the dirty lines waited");
    release_holds();
    drain(10000);
    // then writes refused at the port for a while
    @(negedge clk);
    write_stall = 1;
    for (int i = 0; i < 6; i++) void'(push_req(i % 4, K_RD_SHARED, L(20 + i), 4'b1111, (i + 1) % 4, 4'b1111, 4'b1111));
    for (int n = 0; n < 40; n++) void'(push_req(n % 4, K_RD_SHARED, L(400 + n), 4'(rnd()), -1, 4'(rnd()), 4'(rnd())));
    wait_cycles(600);
    @(negedge clk);
    write_stall = 0;
    drain(10000);
    expect_(n_mem_wr >= 14, $sformatf("every dirty line written (%0d)", n_mem_wr));
  endtask

  task automatic t_pool();
    hold_snoops = 1;
    for (int n = 0; n < 60; n++) void'(push_req(n % 4, K_RD_SHARED, L(300 + n), 4'b1111, -1, 4'b0000, 4'b0000));
    wait_cycles(400);
    expect_(max_rd_busy == AEG_HOM_RD_N, $sformatf("read pool filled (%0d)", max_rd_busy));
    for (int n = 0; n < 12; n++) void'(push_req(n % 4, K_WB, L(500 + n), 0, -1, 0, 0, n % 3 == 0));
    wait_cycles(400);
    expect_(n_wb_taken_full > 0, "writebacks taken while every read tracker is busy");
    expect_(n_wbgo == 12, $sformatf("writebacks granted while reads wait (%0d)", n_wbgo));
    release_holds();
    drain(10000);
  endtask

  task automatic t_blt_full();
    // lines stay blocked after CompData until CompAck
    hold_acks = 1;
    for (int n = 0; n < 90; n++) void'(push_req(n % 4, K_RD_SHARED, L(700 + n), 4'b0000));
    for (int s = 0; s < 4; s++) void'(push_req((s + 1) % 4, K_RD_OWN, L(700 + s), 4'b0000));
    wait_cycles(1500);
    expect_(n_comp >= AEG_HOM_RD_N && n_comp <= AEG_BLT_N,
            $sformatf("completions stop when the blocked-line table is full (%0d)", n_comp));
    release_holds();
    drain(10000);
  endtask

  // snoop responses held, so the lines stay owned
  task automatic release_snoops();
    hold_snoops = 0;
    foreach (to_home[i]) if (to_home[i].when > cyc + 1000000) to_home[i].when = cyc + urange(1, 20);
  endtask

  // one read at a time to a held line, each with the memory port idle
  task automatic read_held(int first, int count, kind_e kind, bit dirty);
    for (int k = 0; k < count; k++) begin
      void'(push_req((k + 2) % 4, kind, L(first + k), dirty ? 4'b1111 : 4'b0000, dirty ? (k + 3) % 4 : -1,
                     4'(rnd()), 4'(rnd())));
      wait_cycles(40);
    end
  endtask

  // reads that arrive while their line is held are sent to memory at once,
  // and the reference model's data of each line must still reach CompData
  task automatic t_early_discard();
    int early;
    int writes;
    int comps;

    // the holder's dirty data arrives after the early read
    hold_snoops = 1;
    for (int k = 0; k < 6; k++) void'(push_req(k % 4, K_RD_OWN, L(800 + k), 4'b1111, (k + 1) % 4, 4'b1111, 4'b0000));
    wait_cycles(300);
    expect_(n_mem_early == 0, "no early read while the lines were free");
    read_held(800, 6, K_RD_SHARED, 0);
    wait_cycles(100);
    expect_(n_mem_early == 6, $sformatf("every read of a held line read memory at arrival (%0d)", n_mem_early));
    expect_(n_comp == 0, "nothing completed while the holders wait for snoops");
    release_holds();
    drain(5000);
    expect_(n_comp == 12, $sformatf("holders and readers completed (%0d)", n_comp));

    // the early answer is held until the reader owns its line and has snooped
    hold_snoops = 1;
    for (int k = 0; k < 6; k++) void'(push_req(k % 4, K_RD_OWN, L(820 + k), 4'b1111, (k + 1) % 4, 4'b1111, 4'b0000));
    wait_cycles(300);
    hold_reads = 1;
    read_held(820, 3, K_RD_OWN, 1);
    read_held(823, 3, K_RD_SHARED, 0);
    wait_cycles(100);
    expect_(n_mem_early == 12, $sformatf("early reads with their answers held (%0d)", n_mem_early));
    release_snoops();
    wait_cycles(600);
    comps = n_comp;
    expect_(comps == 18, $sformatf("readers wait for the answer of their discarded read (%0d completions)", comps));
    release_holds();
    drain(5000);
    expect_(n_comp == 24, $sformatf("readers completed after their second read (%0d)", n_comp));

    // the early read meets a memory write of the line that is not yet acknowledged
    writes = n_mem_wr;
    hold_write_acks = 1;
    for (int k = 0; k < 4; k++) void'(push_req(k % 4, K_RD_OWN, L(840 + k), 4'b1111, (k + 1) % 4, 4'b1111, 4'b0000));
    for (int k = 0; k < 4; k++) void'(push_req(k % 4, K_WB, L(844 + k)));
    wait_cycles(300);
    expect_(n_mem_wr == writes + 8, $sformatf("holders' writes issued (%0d)", n_mem_wr - writes));
    early = n_mem_early;
    read_held(840, 8, K_RD_SHARED, 0);
    wait_cycles(100);
    expect_(n_mem_early == early + 8, $sformatf("early reads beside pending writes (%0d)", n_mem_early - early));
    release_holds();
    drain(5000);
    expect_(n_comp == 36, $sformatf("every read completed (%0d)", n_comp));

    // memory answers in the cycle after it takes a read, before the search
    // result has reached the tracker
    hold_snoops = 1;
    for (int k = 0; k < 4; k++) void'(push_req(k % 4, K_RD_OWN, L(860 + k), 4'b1111, (k + 1) % 4, 4'b1111, 4'b0000));
    wait_cycles(300);
    mem_lat_min = 0;
    mem_lat_max = 0;
    early = n_mem_early;
    read_held(860, 4, K_RD_SHARED, 0);
    expect_(n_mem_early == early + 4, $sformatf("early reads answered at once (%0d)", n_mem_early - early));
    mem_lat_min = 2;
    mem_lat_max = 40;
    release_holds();
    drain(5000);
    expect_(n_comp == 44, $sformatf("every read completed (%0d)", n_comp));
    expect_(n_mem_rd == 44, $sformatf("one kept memory read per completion (%0d)", n_mem_rd));
  endtask

  // one snoop channel held for a long time while the others are always ready.
  // every read names three sockets, the held one among them for most reads, so
  // the other copies must leave at once and the reads that avoid the held
  // socket must complete meanwhile
  task automatic stall_one(int held, int first, int ready_pct, int bound);
    int ids[$];
    int comps;
    int sent;
    snp_ready_pct = ready_pct;
    snp_bound = bound;
    @(negedge clk);
    snp_stall = 4'b1 << held;
    sent = n_snp_dst[held];
    comps = n_comp;
    for (int n = 0; n < 36; n++) begin
      int src;
      logic [3:0] sset;
      src = (held + 1 + n % 3) % 4;
      // every fourth read leaves the held socket out of its set
      sset = (n % 4 == 3) ? ~(4'b1 << held) : 4'b1111;
      ids.push_back(push_req(src, n % 2 ? K_RD_OWN : K_RD_SHARED, L(first + n), sset, -1, 4'(rnd()), 4'(rnd())));
    end
    wait_cycles(1500);
    expect_(n_snp_dst[held] == sent, $sformatf("no snoop to the held socket %0d (%0d)", held, n_snp_dst[held] - sent));
    foreach (ids[i]) begin
      int id;
      id = ids[i];
      if (rq[id].sset[held]) begin
        expect_(rq[id].phase == S_OWNER && rq[id].snooped == (rq[id].sset & ~snp_stall) && !rq[id].comp_sent,
                $sformatf("%s holds only its copy to socket %0d (phase %0d snooped %b set %b)", rs(id), held,
                          rq[id].phase, rq[id].snooped, rq[id].sset));
      end else begin
        expect_(rq[id].comp_sent, $sformatf("%s, which does not snoop socket %0d, completed", rs(id), held));
      end
    end
    expect_(n_comp - comps == 9, $sformatf("only the reads without the held socket completed (%0d)", n_comp - comps));
    // the held copies are past any bound when the channel opens
    snp_bound = 0;
    @(negedge clk);
    snp_stall = '0;
    drain(5000);
    expect_(n_comp - comps == 36, $sformatf("every read completed after the release (%0d)", n_comp - comps));
  endtask

  task automatic t_snoop_stall();
    int together;
    // a remote socket held, then the home's own socket, then a remote one
    // under random readiness of the others
    stall_one((socket_id + 1) % 4, 1000, 100, 64);
    together = n_snp_together;
    expect_(together > 0, "copies of one read left in the same cycle");
    stall_one(socket_id, 1100, 100, 64);
    stall_one((socket_id + 2) % 4, 1200, 60, 400);
    expect_(n_snp == 3 * (27 * 3 + 9 * 2), $sformatf("each copy sent exactly once (%0d snoops)", n_snp));
  endtask

  task automatic t_random(int cycles);
    gen_on = 1;
    wait_cycles(cycles);
    gen_on = 0;
  endtask

  task automatic t_reset();
    gen_on = 1;
    wait_cycles(3000);
    @(negedge clk);
    rst_n <= 1'b0;
    wait_cycles(3);
    gen_on = 0;
    @(negedge clk);
    rst_n <= 1'b1;
    wait_cycles(1);
    // requests wait at the queue heads for the first cycle after initialization
    for (int s = 0; s < 4; s++) void'(push_req(s, s % 2 ? K_RD_OWN : K_RD_SHARED, L(600 + s), 4'b1111, -1, 4'(rnd()), 4'(rnd())));
    void'(push_req(1, K_WB, L(610)));
    wait_init();
    gen_on = 1;
    wait_cycles(3000);
    gen_on = 0;
  endtask

  // stray messages of every kind mixed into traffic, with windows of held
  // write acknowledges so writeback trackers wait with their data
  task automatic t_unexpected(int cycles, int pct);
    stray_pct = pct;
    gen_on = 1;
    fork
      wait_cycles(cycles);
      repeat (cycles / 1000) begin
        wait_cycles(urange(300, 700));
        @(negedge clk);
        hold_write_acks = 1;
        wait_cycles(urange(100, 300));
        @(negedge clk);
        release_holds();
      end
    join
    gen_on = 0;
    release_holds();
    drain(20000);
    // a stray delivered as the drain ends is reported a few cycles later
    stray_pct = 0;
    wait_cycles(int'(ERR_DELAY_MAX) + 1);
    for (int k = 0; k < STRAY_KINDS; k++)
      expect_(n_stray_kind[k] > 0, $sformatf("stray messages of kind %0d delivered (%0d)", k, n_stray_kind[k]));
    expect_(n_err == n_stray, $sformatf("one report per stray message (%0d reports, %0d strays)", n_err, n_stray));
  endtask

  task automatic run_test(string name);
    case (name)
      "read_flow": t_read_flow();
      "dirty_snoop": t_dirty_snoop();
      "wb_flow": t_wb_flow();
      "line_conflict": t_line_conflict();
      "mem_write_stall": t_mem_write_stall();
      "pool": t_pool();
      "blt_full": t_blt_full();
      "early_discard": t_early_discard();
      "snoop_stall": t_snoop_stall();
      "random": t_random(20000);
      "random_conflict": begin
        hot_pct = 85;
        hot_lines = 4;
        dirty_pct = 40;
        t_random(20000);
      end
      "random_stall": begin
        rsp_ready_pct = 40;
        snp_ready_pct = 40;
        mem_ready_pct = 50;
        mem_lat_max = 120;
        max_out = 40;
        gen_rate = 40;
        ack_delay_max = 200;
        fork
          t_random(20000);
          repeat (20) begin
            wait_cycles(urange(200, 800));
            @(negedge clk);
            write_stall = !write_stall;
            hold_write_acks = write_stall;
            if (!hold_write_acks) foreach (mem_q[i]) if (mem_q[i].when > cyc + 1000000) mem_q[i].when = cyc + urange(1, 20);
          end
        join
        write_stall = 0;
      end
      "random_snoop_stall": begin
        gen_rate = 40;
        max_out = 40;
        fork
          t_random(20000);
          repeat (24) begin
            wait_cycles(urange(200, 600));
            @(negedge clk);
            snp_stall = 4'b1 << urange(0, 3);
            if (chance(30)) snp_stall[urange(0, 3)] = 1'b1;
            wait_cycles(urange(100, 500));
            @(negedge clk);
            snp_stall = '0;
          end
        join
      end
      "reset": t_reset();
      "unexpected": t_unexpected(6000, 20);
      "random_unexpected": t_unexpected(20000, 3);
      default: run_arrival_test(name);
    endcase
  endtask
