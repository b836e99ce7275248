  // requests of one line that reach the home zero, one or two cycles apart

  int arrival_next;

  // a request put at an idle queue head is offered in the next cycle and,
  // on an idle home, taken in the cycle after
  function automatic void to_head(int id);
    int s;
    s = rq[id].src;
    if (rq[id].kind == K_WB) begin
      expect_(!wb_head_valid[s] && src_wb_q[s].size() == 1, $sformatf("writeback head of socket %0d free", s));
      void'(src_wb_q[s].pop_back());
      wb_head_valid[s] = 1;
      wb_head_id[s] = id;
    end else begin
      expect_(!rd_head_valid[s] && src_rd_q[s].size() == 1, $sformatf("read head of socket %0d free", s));
      void'(src_rd_q[s].pop_back());
      rd_head_valid[s] = 1;
      rd_head_id[s] = id;
    end
  endfunction

  // reads snoop every other socket, and every second one finds the line dirty
  function automatic int arrival_req(int src, bit wb, logic [41:0] line, int round);
    if (wb) return push_req(src, K_WB, line, 0, -1, 0, 0, round % 3 == 2);
    return push_req(src, round % 2 ? K_RD_OWN : K_RD_SHARED, line, 4'b1111, round % 2 ? (src + 2) % 4 : -1,
                    4'(rnd()), 4'(rnd()));
  endfunction

  // two requests of one line from two sockets, the second offered gap cycles
  // after the first, then a read of the line that must see what they left
  task automatic arrival_pair(bit first_wb, bit second_wb, int gap, int round);
    logic [41:0] line;
    int a;
    int b;
    int c;
    int older;
    int newer;
    int first_src;
    int second_src;
    int spacing;
    int handovers;

    line = L(2000 + arrival_next);
    arrival_next++;
    first_src = round % 4;
    second_src = (first_src + 1 + round / 4 % 3) % 4;
    handovers = n_conflict_wait;

    @(negedge clk);
    a = arrival_req(first_src, first_wb, line, round);
    to_head(a);
    repeat (gap) @(negedge clk);
    b = arrival_req(second_src, second_wb, line, round + 1);
    to_head(b);
    drain(5000);
    wait_cycles(4);
    c = push_req(first_src, K_RD_SHARED, line, 4'b0000);
    drain(5000);

    // two reads offered together are taken one after the other
    spacing = rq[b].t_arrive - rq[a].t_arrive;
    if (!first_wb && !second_wb && gap == 0) begin
      expect_(spacing == 1 || spacing == -1, $sformatf("reads offered together taken one cycle apart (%0d)", spacing));
    end else begin
      expect_(spacing == gap, $sformatf("%s taken %0d cycles after %s, offered %0d apart", rs(b), spacing, rs(a), gap));
    end

    // arrival order, and a read ahead of a writeback taken with it
    if (rq[a].t_arrive < rq[b].t_arrive || (rq[a].t_arrive == rq[b].t_arrive && !first_wb)) begin
      older = a;
      newer = b;
    end else begin
      older = b;
      newer = a;
    end
    expect_(rq[older].phase == S_DONE && rq[newer].phase == S_DONE && rq[c].phase == S_DONE,
            $sformatf("line %h: all three requests finished", line));
    expect_(rq[older].t_owner < rq[newer].t_owner,
            $sformatf("%s (taken %0d) owned its line at %0d, not after %s (taken %0d, owner at %0d)", rs(newer),
                      rq[newer].t_arrive, rq[newer].t_owner, rs(older), rq[older].t_arrive, rq[older].t_owner));
    expect_(n_conflict_wait - handovers == 2, $sformatf("line %h handed over twice (%0d)", line,
                                                         n_conflict_wait - handovers));
  endtask

  task automatic t_arrival(bit first_wb, bit second_wb);
    int pairs;
    pairs = 0;
    for (int round = 0; round < 12; round++) begin
      for (int gap = 0; gap <= 2; gap++) begin
        arrival_pair(first_wb, second_wb, gap, round);
        pairs++;
      end
    end
    expect_(pairs == 36 && arrival_next == 36, $sformatf("pairs run (%0d)", pairs));
  endtask

  task automatic run_arrival_test(string name);
    case (name)
      "arrival_rd_rd": t_arrival(0, 0);
      "arrival_rd_wb": t_arrival(0, 1);
      "arrival_wb_rd": t_arrival(1, 0);
      default: fail("test", $sformatf("unknown test %s", name));
    endcase
  endtask
