      // a writeback and a read of one line meeting at the home's memory port
      "mc12_early_read": begin
        int trials;
        bit watch;
        int met;
        int reread;
        int writes_out[line_t];
        line_t tag_line[64];
        bit tag_write[64];
        bit tag_busy[64];
        bit must_reread[64];
        trials = 48;
        met = 0;
        reread = 0;
        setup_system(3);
        ev_on = 1;
        steady_links(12);
        mem_ready_pct = 100;
        mem_lat_min = 40;
        mem_lat_max = 70;
        foreach (tag_busy[i]) begin
          tag_busy[i] = 0;
          must_reread[i] = 0;
        end
        watch = 1;
        fork
          // memory port of the home, socket 0
          while (watch) begin
            @(posedge sock_clk[0]);
            if (g_sock[0].u_sock.mem_rsp_valid && g_sock[0].u_sock.mem_rsp_ready) begin
              int tag;
              tag = g_sock[0].u_sock.mem_rsp_tag;
              if (tag_busy[tag] && tag_write[tag]) begin
                writes_out[tag_line[tag]]--;
                if (writes_out[tag_line[tag]] == 0) writes_out.delete(tag_line[tag]);
              end
              tag_busy[tag] = 0;
            end
            if (g_sock[0].u_sock.mem_req_valid && g_sock[0].u_sock.mem_req_ready) begin
              int tag;
              line_t addr;
              tag = g_sock[0].u_sock.mem_req_tag;
              addr = g_sock[0].u_sock.mem_req_addr;
              // a read that met an unacknowledged write of its line is discarded and sent again on its tag
              if (must_reread[tag]) begin
                must_reread[tag] = 0;
                if (g_sock[0].u_sock.mem_req_write || addr != tag_line[tag])
                  error($sformatf("tag %0d: read of line=%h during its write was not read again", tag,
                                  tag_line[tag]));
                else reread++;
              end
              if (!g_sock[0].u_sock.mem_req_write && writes_out.exists(addr)) begin
                met++;
                must_reread[tag] = 1;
              end
              if (g_sock[0].u_sock.mem_req_write) begin
                if (writes_out.exists(addr)) writes_out[addr]++;
                else writes_out[addr] = 1;
              end
              tag_busy[tag] = 1;
              tag_write[tag] = g_sock[0].u_sock.mem_req_write;
              tag_line[tag] = addr;
            end
          end
        join_none

        // the read leaves socket 2 from before the WbDirty to after its write is acknowledged
        for (int t = 0; t < trials; t++) begin
          line_t x;
          longint start;
          x = line_at(region_at(0, 620 + t), t % 64);
          read_line(1, x, 1, GRANT_E);
          store_line(1, x);
          drain("owner");
          start = cycle;
          cmd_q[1].push_back('{CMD_EVICT, x});
          wait_cycles(3 * t);
          push_read(2, x, t % 2);
          wait_filled(2, x, start);
          store_if_writable(2, x);
          drain("race");
          if (count_events(EV_WB_DATA, 1, x, -1, start) != 1)
            error($sformatf("trial %0d: %0d WbData for line=%h, expected 1", t,
                            count_events(EV_WB_DATA, 1, x, -1, start), x));
        end
        watch = 0;
        wait_cycles(2);
        foreach (must_reread[i])
          if (must_reread[i]) error($sformatf("tag %0d: read of line=%h during its write never read again", i,
                                              tag_line[i]));
        check_memory(1);
        test_counts = $sformatf("reads_during_writes=%0d read_again=%0d ", met, reread);
        if (met == 0) error("no read reached memory while a write of its line was unacknowledged");
      end

      // one active way: reads of a reserved set reach the home behind the holder, in order
      "mc15_rsv_order": begin
        logic [31:0] status;
        longint flip_at;
        longint start;
        int ordered;
        setup_system(2);
        ev_on = 1;
        steady_links(80);
        pin_apply(0, 8'h01, flip_at);
        start = cycle;
        do apb_read(0, REG_STATUS, status); while (status[STATUS_SWEEP_BUSY] && cycle - start < 400_000);
        if (status[STATUS_SWEEP_BUSY]) error("sweep to way mask 01 never finished on an idle system");
        ordered = 0;
        for (int t = 0; t < 8; t++) begin
          region_t r0;
          region_t r1;
          line_t a;
          line_t b;
          line_t c;
          line_t d;
          ev_t ser_b;
          ev_t ser_c;
          ev_t ser_d;
          r0 = region_at(1, 640 + 4 * t);
          r1 = r0 + 36'(1 << 10);
          a = line_at(r0, 0);
          b = line_at(r1, 0);
          c = line_at(r0, 1);
          d = line_at(r1, 1);

          // a pins the way, b takes the reservation, c and d wait behind it in that order
          start = cycle;
          push_read(0, a, 0);
          wait_cycles(20);
          push_read(0, b, 0);
          wait_cycles(12 + t);
          push_read(0, c, t % 2);
          wait_cycles(4);
          push_read(0, d, 0);
          wait_filled(0, a, start);
          wait_filled(0, b, start);
          wait_filled(0, c, start);
          wait_filled(0, d, start);
          drain("reserved set");
          ser_b = find_event(EV_SER, 0, b, -1, start);
          ser_c = find_event(EV_SER, 0, c, -1, start);
          ser_d = find_event(EV_SER, 0, d, -1, start);
          if (ser_b.cycle < 0 || ser_c.cycle < 0 || ser_d.cycle < 0)
            error($sformatf("trial %0d: a read of the reserved set was never serialized", t));
          else if (ser_c.cycle < ser_b.cycle || ser_d.cycle < ser_c.cycle)
            error($sformatf("trial %0d: home order b=%0d c=%0d d=%0d, expected the holder first and then the waiters",
                            t, ser_b.cycle, ser_c.cycle, ser_d.cycle));
          else ordered++;
          check_inclusion($sformatf("trial %0d", t));
        end
        test_counts = $sformatf("ordered=%0d ", ordered);
      end

      // one active way: the read c of the pinned region follows the taker b by 0 to 8 cycles
      "mc15_race": begin
        logic [31:0] status;
        longint flip_at;
        longint start;
        int ordered;
        int behind;
        int spaced[int];
        setup_system(2);
        ev_on = 1;
        steady_links(80);
        pin_apply(0, 8'h01, flip_at);
        start = cycle;
        do apb_read(0, REG_STATUS, status); while (status[STATUS_SWEEP_BUSY] && cycle - start < 400_000);
        if (status[STATUS_SWEEP_BUSY]) error("sweep to way mask 01 never finished on an idle system");
        ordered = 0;
        behind = 0;
        for (int t = 0; t < 36; t++) begin
          int gap;
          bit known;
          region_t r0;
          region_t r1;
          line_t a;
          line_t b;
          line_t c;
          line_t d;
          line_t pin;
          ev_t req_b;
          ev_t req_c;
          ev_t ser_b;
          ev_t ser_c;
          ev_t ser_d;
          gap = t / 4;
          known = t % 2;
          r0 = region_at(1, 700 + 4 * t);
          r1 = r0 + 36'(1 << 10);
          a = line_at(r0, 0);
          b = line_at(r1, 0);
          c = line_at(r0, 1);
          d = line_at(r1, 1);

          // a pins the way, or in a known region a second read of R0 pins it after a has merged
          start = cycle;
          push_read(0, a, 0);
          pin = a;
          if (known) begin
            wait_filled(0, a, start);
            drain("first read");
            pin = line_at(r0, 2);
            push_read(0, pin, 0);
          end
          wait_cycles(20);

          // b takes the reservation, c follows b by the gap, d waits behind c
          push_read(0, b, 0);
          if (gap > 0) wait_cycles(gap);
          push_read(0, c, (t / 2) % 2);
          wait_cycles(4);
          push_read(0, d, 0);
          wait_filled(0, pin, start);
          wait_filled(0, b, start);
          wait_filled(0, c, start);
          wait_filled(0, d, start);
          drain("reserved set");

          // the refusal does not show at the ports, so c counts as one op behind b when llc_req
          // takes it one or two cycles after b
          req_b = find_event(EV_LLC_REQ, 0, b, -1, start);
          req_c = find_event(EV_LLC_REQ, 0, c, -1, start);
          if (req_b.cycle < 0 || req_c.cycle < 0) error($sformatf("trial %0d: b or c never taken on llc_req", t));
          else begin
            int apart;
            apart = int'(req_c.cycle - req_b.cycle);
            if (spaced.exists(apart)) spaced[apart]++;
            else spaced[apart] = 1;
            if (apart == 1 || apart == 2) behind++;
          end

          ser_b = find_event(EV_SER, 0, b, -1, start);
          ser_c = find_event(EV_SER, 0, c, -1, start);
          ser_d = find_event(EV_SER, 0, d, -1, start);
          if (ser_b.cycle < 0 || ser_c.cycle < 0 || ser_d.cycle < 0)
            error($sformatf("trial %0d gap %0d: a read of the reserved set was never serialized", t, gap));
          else if (ser_c.cycle < ser_b.cycle || ser_d.cycle < ser_c.cycle)
            error($sformatf("trial %0d gap %0d known %0d: home order b=%0d c=%0d d=%0d, expected the holder first and then the waiters",
                            t, gap, known, ser_b.cycle, ser_c.cycle, ser_d.cycle));
          else ordered++;
          check_inclusion($sformatf("trial %0d", t));
        end
        test_counts = $sformatf("ordered=%0d one_behind=%0d ", ordered, behind);
        foreach (spaced[k]) test_counts = {test_counts, $sformatf("apart%0d=%0d ", k, spaced[k])};
        if (behind == 0) error("c never taken on llc_req one or two cycles after b");
      end
