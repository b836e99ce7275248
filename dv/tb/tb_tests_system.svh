  // reset, unexpected messages, stalled homes, leave and join

  localparam int STATUS_DEPARTED = 4;
  localparam int ERR_UNEXPECTED = 2;

  localparam logic [3:0] OPC_SNP_RSP = 4'd5;
  localparam logic [3:0] OPC_COMP_ACK = 4'd6;
  localparam logic [3:0] OPC_WB_GO = 4'd7;
  localparam logic [3:0] OPC_COMP_DATA = 4'd9;
  localparam logic [3:0] OPC_SNP_DATA = 4'd10;
  localparam logic [3:0] OPC_WB_DATA = 4'd11;

  int system_checks = 0;

  // link into port p of socket s
  function automatic int peer_of(int s, int p);
    return (p < s) ? p : p + 1;
  endfunction

  function automatic int port_to(int a, int s);
    return (s < a) ? s : s - 1;
  endfunction

`define AEG_SYS_LINKS(STMT) \
    case (4 * a + k) \
      0: g_from[0].g_port[0].u_link.STMT; \
      1: g_from[0].g_port[1].u_link.STMT; \
      2: g_from[0].g_port[2].u_link.STMT; \
      4: g_from[1].g_port[0].u_link.STMT; \
      5: g_from[1].g_port[1].u_link.STMT; \
      6: g_from[1].g_port[2].u_link.STMT; \
      8: g_from[2].g_port[0].u_link.STMT; \
      9: g_from[2].g_port[1].u_link.STMT; \
      10: g_from[2].g_port[2].u_link.STMT; \
      12: g_from[3].g_port[0].u_link.STMT; \
      13: g_from[3].g_port[1].u_link.STMT; \
      14: g_from[3].g_port[2].u_link.STMT; \
      default: error($sformatf("no link from s%0d port %0d", a, k)); \
    endcase

`define AEG_SYS_GET(VALUE, FIELD) \
    case (4 * a + k) \
      0: VALUE = g_from[0].g_port[0].u_link.FIELD; \
      1: VALUE = g_from[0].g_port[1].u_link.FIELD; \
      2: VALUE = g_from[0].g_port[2].u_link.FIELD; \
      4: VALUE = g_from[1].g_port[0].u_link.FIELD; \
      5: VALUE = g_from[1].g_port[1].u_link.FIELD; \
      6: VALUE = g_from[1].g_port[2].u_link.FIELD; \
      8: VALUE = g_from[2].g_port[0].u_link.FIELD; \
      9: VALUE = g_from[2].g_port[1].u_link.FIELD; \
      10: VALUE = g_from[2].g_port[2].u_link.FIELD; \
      12: VALUE = g_from[3].g_port[0].u_link.FIELD; \
      13: VALUE = g_from[3].g_port[1].u_link.FIELD; \
      14: VALUE = g_from[3].g_port[2].u_link.FIELD; \
      default: error($sformatf("no link from s%0d port %0d", a, k)); \
    endcase

  // put flits on the receive side of port p of socket s, kept together
  function automatic void sys_inject(int s, int p, logic [255:0] flits[$]);
    int a;
    int k;
    a = peer_of(s, p);
    k = port_to(a, s);
    foreach (flits[i]) begin
      logic [255:0] flit;
      flit = flits[i];
      `AEG_SYS_LINKS(inject_q.push_back(flit))
    end
  endfunction

  function automatic int sys_inject_pending(int s, int p);
    int a;
    int k;
    int pending;
    a = peer_of(s, p);
    k = port_to(a, s);
    pending = 0;
    `AEG_SYS_GET(pending, inject_q.size())
    return pending;
  endfunction

  // request credits from home h to requester socket s held back or let go
  function automatic void hold_request_credits(int h, int s, bit hold);
    int a;
    int k;
    a = h;
    k = port_to(h, s);
    `AEG_SYS_LINKS(hold_credits = hold)
  endfunction

  function automatic int credits_held(int h, int s);
    int a;
    int k;
    int held_read;
    int held_writeback;
    a = h;
    k = port_to(h, s);
    held_read = 0;
    held_writeback = 0;
    `AEG_SYS_GET(held_read, held_rd)
    `AEG_SYS_GET(held_writeback, held_wb)
    return held_read + held_writeback;
  endfunction


  function automatic logic [79:0] slot_msg(logic [3:0] opc, line_t addr, int rid, int hid,
                                           int soc, logic [1:0] st, bit flg);
    logic [79:0] slot;
    slot = '0;
    slot[0] = 1'b1;
    slot[4:1] = opc;
    slot[46:5] = addr;
    slot[53:47] = 7'(rid);
    slot[59:54] = 6'(hid);
    slot[61:60] = 2'(soc);
    slot[67:66] = st;
    slot[68] = flg;
    return slot;
  endfunction

  // header flit and its data flits
  function automatic void header_with(logic [79:0] slots[$], output logic [255:0] flits[$]);
    logic [255:0] head;
    head = '0;
    head[1:0] = 2'd1;
    foreach (slots[i]) head[2+80*i+:80] = slots[i];
    flits.delete();
    flits.push_back(head);
    foreach (slots[i]) begin
      if (slots[i][4:1] inside {OPC_COMP_DATA, OPC_SNP_DATA, OPC_WB_DATA}) begin
        data_t line;
        line = rnd_data();
        flits.push_back(line[255:0]);
        flits.push_back(line[511:256]);
      end
    end
  endfunction

  task automatic inject_wait(int s, int p, logic [255:0] flits[$]);
    longint start;
    sys_inject(s, p, flits);
    start = cycle;
    while (sys_inject_pending(s, p) != 0 && cycle - start < 5000) @(posedge sock_clk[0]);
    if (sys_inject_pending(s, p) != 0) error($sformatf("injected flits never reached s%0d port %0d", s, p));
    wait_cycles(40);
  endtask

  // fills accepted per socket
  longint fills_at[SOCKS] = '{default: 0};

  always @(posedge clk) begin
    if (g_sock[0].u_sock.llc_rsp_valid && g_sock[0].u_sock.llc_rsp_ready) fills_at[0]++;
    if (g_sock[1].u_sock.llc_rsp_valid && g_sock[1].u_sock.llc_rsp_ready) fills_at[1]++;
    if (g_sock[2].u_sock.llc_rsp_valid && g_sock[2].u_sock.llc_rsp_ready) fills_at[2]++;
    if (g_sock[3].u_sock.llc_rsp_valid && g_sock[3].u_sock.llc_rsp_ready) fills_at[3]++;
  end

  // setup after a test's own reset
  task automatic setup_after_reset(int count);
    logic [7:0] map;
    for (int i = 0; i < 4; i++) map[2*i+:2] = 2'(home_map[i]);
    wait_init();
    for (int s = 0; s < count; s++) apb_write(s, REG_HOME, {16'd0, map, 8'(home_shift)});
    wait_links();
  endtask

  // apb during reset

  // one apb access per socket, run edge by edge against the reset
  typedef struct {
    bit active;
    bit write;
    logic [11:0] addr;
    logic [31:0] wdata;
    bit in_access;
    int done_edge;
    logic [31:0] rdata;
    bit slverr;
  } apb_job_t;

  apb_job_t apb_jobs[SOCKS];
  int edges_since_rise = -1;

  task automatic apb_job_start(int s, bit write, logic [11:0] addr, logic [31:0] wdata);
    apb_jobs[s].active = 1;
    apb_jobs[s].write = write;
    apb_jobs[s].addr = addr;
    apb_jobs[s].wdata = wdata;
    apb_jobs[s].in_access = 0;
    apb_jobs[s].done_edge = -100;
    psel[s] <= 1'b1;
    penable[s] <= 1'b0;
    pwrite[s] <= write;
    paddr[s] <= addr;
    pwdata[s] <= wdata;
    pstrb[s] <= 4'hf;
  endtask

  // one rising edge
  task automatic apb_jobs_edge();
    @(posedge sock_clk[0]);
    if (rst_n) edges_since_rise++;
    for (int s = 0; s < sock_count; s++) begin
      if (!apb_jobs[s].active) continue;
      if (apb_jobs[s].in_access && pready[s]) begin
        apb_jobs[s].active = 0;
        apb_jobs[s].done_edge = rst_n ? edges_since_rise : 0;
        apb_jobs[s].rdata = prdata[s];
        apb_jobs[s].slverr = pslverr[s];
        psel[s] <= 1'b0;
        penable[s] <= 1'b0;
      end else if (!apb_jobs[s].in_access) begin
        apb_jobs[s].in_access = 1;
        penable[s] <= 1'b1;
      end
    end
  endtask

  // edges are counted from the rise of rst_n: reset ends at the second, so the third edge is the
  // first that may complete a transfer, and a transfer held over the reset may take one more
  task automatic apb_job_check(int s, int first_edge, logic [31:0] expect_rdata, string what);
    system_checks++;
    if (apb_jobs[s].active) begin
      error($sformatf("s%0d %s: apb access to %h never completed", s, what, apb_jobs[s].addr));
      psel[s] <= 1'b0;
      penable[s] <= 1'b0;
      apb_jobs[s].active = 0;
      return;
    end
    if (apb_jobs[s].done_edge < first_edge || apb_jobs[s].done_edge > 4)
      error($sformatf("s%0d %s: apb access to %h completed at edge %0d after the rise of rst_n, expected %0d to 4",
                      s, what, apb_jobs[s].addr, apb_jobs[s].done_edge, first_edge));
    if (apb_jobs[s].slverr)
      error($sformatf("s%0d %s: apb access to %h answered pslverr", s, what, apb_jobs[s].addr));
    if (!apb_jobs[s].write && apb_jobs[s].rdata !== expect_rdata)
      error($sformatf("s%0d %s: read of %h gave %h, expected the reset value %h", s, what,
                      apb_jobs[s].addr, apb_jobs[s].rdata, expect_rdata));
  endtask

  // start: 0 in reset, 1 with the setup phase at the first edge after the rise, 2 with the
  // access phase in the first cycle after reset ends
  task automatic apb_reset_trial(int start, bit s0_writes, logic [11:0] read_addr,
                                 logic [31:0] read_value, logic [31:0] irq_value);
    int hold;
    int first_edge;
    int s_read;
    int s_write;
    s_write = s0_writes ? 0 : 1;
    s_read = 1 - s_write;
    @(negedge sock_clk[0]);
    rst_n <= 1'b0;
    edges_since_rise = -1;
    reset_model();
    hold = rnd_range(5, 20);
    for (int e = 0; e < hold; e++) begin
      if (start == 0 && e == 1) begin
        apb_job_start(s_read, 0, read_addr, 32'd0);
        apb_job_start(s_write, 1, REG_IRQ_EN, irq_value);
      end
      if (start == 1 && e == hold - 1) begin
        apb_job_start(s_read, 0, read_addr, 32'd0);
        apb_job_start(s_write, 1, REG_IRQ_EN, irq_value);
      end
      apb_jobs_edge();
    end
    @(negedge sock_clk[0]);
    rst_n <= 1'b1;
    edges_since_rise = 0;
    for (int e = 1; e <= 8; e++) begin
      if (start == 2 && e == 2) begin
        apb_job_start(s_read, 0, read_addr, 32'd0);
        apb_job_start(s_write, 1, REG_IRQ_EN, irq_value);
      end
      apb_jobs_edge();
    end
    first_edge = 3;
    apb_job_check(s_read, first_edge, read_value, $sformatf("read started at point %0d", start));
    apb_job_check(s_write, first_edge, 32'd0, $sformatf("write started at point %0d", start));
    if (start == 2 && (apb_jobs[s_read].done_edge != 3 || apb_jobs[s_write].done_edge != 3))
      error($sformatf("accesses in the first cycle after reset completed at edges %0d and %0d, expected 3",
                      apb_jobs[s_read].done_edge, apb_jobs[s_write].done_edge));
    reg_expect(s_write, REG_IRQ_EN, 32'hffff_ffff, irq_value, "IRQ_EN written over the reset");
    reg_expect(s_read, REG_IRQ_EN, 32'hffff_ffff, 32'd0, "IRQ_EN reset value");
    apb_write(s_write, REG_IRQ_EN, 32'd0);
  endtask

  task automatic test_apb_reset();
    logic [11:0] addrs[3] = '{REG_ID, REG_HOME, ADDR_MODE_SHADOW};
    logic [31:0] values[3];
    sock_count = 2;
    num_socks = 2;
    home_shift = 12;
    for (int i = 0; i < 4; i++) home_map[i] = i % 2;
    values[0] = ID_VALUE;
    values[1] = HOME_RESET;
    values[2] = mode_value(1, 8'hff, 4'b0011);
    for (int t = 0; t < 6; t++) begin
      apb_reset_trial(t % 3, t / 3, addrs[t % 3], values[t % 3], {28'd0, 4'(t + 3)});
      setup_after_reset(2);
      read_line(t % 2, line_at(region_at(1 - t % 2, 640 + t), t), t % 2, GRANT_E);
      drain($sformatf("trial %0d", t));
    end
    test_counts = $sformatf("apb_checks=%0d ", system_checks);
    require(system_checks == 12, "apb accesses over the reset");
  endtask

  // unexpected messages

  function automatic logic [31:0] unexpected_info(int src, logic [3:0] opc, line_t addr);
    return {addr[21:0], 4'(ERR_UNEXPECTED), opc, 2'(src)};
  endfunction

  // pools homed at sockets 1 and 2
  task automatic pools_away_from_0();
    pool_all.delete();
    pool_conflict.delete();
    for (int s = 0; s < SOCKS; s++) pool_own[s].delete();
    for (int r = 0; r < 6; r++) begin
      region_t region;
      region = region_at(1 + r % 2, 110 + r);
      for (int j = 0; j < 8; j++) begin
        pool_own[1].push_back(line_at(region, (j * 9 + r) % 64));
        pool_own[2].push_back(line_at(region, (j * 9 + r) % 64));
      end
    end
    for (int k = 0; k < 16; k++) pool_conflict.push_back(line_at(region_at(1, 310) + 36'(k << 10), 3 * k));
    own_pool_pct = 100;
  endtask

  task automatic traffic_on(bit [3:0] socks, int per_socket);
    llc_capacity = 32;
    conflict_pct = 30;
    rsp_ready_pct = 60;
    snp_ready_pct = 60;
    mem_ready_pct = 60;
    for (int s = 0; s < SOCKS; s++) begin
      if (!socks[s]) continue;
      random_left[s] = per_socket;
      random_on[s] = 1;
    end
  endtask

  task automatic traffic_off(string where);
    bit running;
    do begin
      @(posedge sock_clk[0]);
      running = 0;
      for (int s = 0; s < sock_count; s++) if (random_on[s] && random_left[s] > 0) running = 1;
    end while (running);
    for (int s = 0; s < SOCKS; s++) random_on[s] = 0;
    drain(where);
    check_inclusion(where);
    check_swmr_all();
  endtask

  // one stray into socket 0
  task automatic stray_one(logic [79:0] slot, int case_no);
    logic [79:0] slots[$];
    logic [255:0] flits[$];
    logic [3:0] enable;
    bit level;
    enable = (case_no % 2 == 0) ? 4'b0100 : 4'b1011;
    level = case_no % 2 == 0;
    apb_write(0, REG_IRQ_EN, 32'(enable));
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    expect_irq(0, 0, "ERR_STATUS cleared");
    slots.push_back(slot);
    header_with(slots, flits);
    inject_wait(0, 1, flits);
    expect_errors(0, 4'b0100, $sformatf("stray opcode %0d", slot[4:1]));
    reg_expect(0, ADDR_ERR_INFO, 32'hffff_ffff, unexpected_info(2, slot[4:1], slot[46:5]),
               $sformatf("ERR_INFO of stray opcode %0d", slot[4:1]));
    expect_irq(0, level, $sformatf("stray opcode %0d with IRQ_EN %b", slot[4:1], enable));
    system_checks++;
  endtask

  task automatic test_unexpected();
    logic [79:0] slots[$];
    logic [255:0] flits[$];
    logic [255:0] other[$];
    logic [31:0] info;
    line_t at_home0[8];
    line_t at_home2[4];
    logic [79:0] bad;
    setup_system(3);
    pools_away_from_0();
    for (int i = 0; i < 8; i++) at_home0[i] = line_at(region_at(0, 93), 5 * i + 1);
    for (int i = 0; i < 4; i++) at_home2[i] = line_at(region_at(2, 94), 7 * i + 2);
    traffic_on(4'b0110, 150);
    traffic_off("before strays");

    traffic_on(4'b0110, 600);
    wait_cycles(300);

    // socket 0 has no requester or home tracker in use, so every one of these is unexpected
    stray_one(slot_msg(OPC_COMP_DATA, at_home2[0], 5, 3, 0, 2'd2, 0), 0);
    stray_one(slot_msg(OPC_SNP_RSP, at_home0[0], 0, 7, 0, 2'd0, 1), 1);
    stray_one(slot_msg(OPC_SNP_DATA, at_home0[1], 0, 8, 0, 2'd3, 1), 2);
    stray_one(slot_msg(OPC_WB_DATA, at_home0[2], 0, 9, 0, 2'd0, 0), 3);
    stray_one(slot_msg(OPC_COMP_ACK, at_home0[3], 0, 10, 0, 2'd0, 0), 4);
    stray_one(slot_msg(OPC_WB_GO, at_home2[1], 11, 12, 0, 2'd0, 0), 5);

    // three strays in one flit, the home's first: the later ones must not overwrite it
    apb_write(0, REG_IRQ_EN, 32'h4);
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    slots.delete();
    slots.push_back(slot_msg(OPC_SNP_RSP, at_home0[4], 0, 13, 0, 2'd0, 0));
    slots.push_back(slot_msg(OPC_WB_GO, at_home2[2], 14, 15, 0, 2'd0, 0));
    slots.push_back(slot_msg(OPC_COMP_ACK, at_home0[5], 0, 16, 0, 2'd0, 0));
    header_with(slots, flits);
    inject_wait(0, 1, flits);
    expect_errors(0, 4'b0100, "three strays in one flit");
    reg_expect(0, ADDR_ERR_INFO, 32'hffff_ffff, unexpected_info(2, OPC_SNP_RSP, at_home0[4]),
               "ERR_INFO keeps the first of three strays");
    expect_irq(0, 1, "three strays");
    system_checks++;

    // a reserved opcode ahead of a stray in one flit: the link's error is the first
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    bad = slot_msg(4'd12, at_home0[6], 0, 0, 0, 2'd0, 0);
    slots.delete();
    slots.push_back(bad);
    slots.push_back(slot_msg(OPC_SNP_RSP, at_home0[7], 0, 17, 0, 2'd0, 0));
    header_with(slots, flits);
    inject_wait(0, 1, flits);
    expect_errors(0, 4'b0101, "reserved opcode ahead of a stray");
    reg_expect(0, ADDR_ERR_INFO, 32'hffff_ffff, {at_home0[6][21:0], 4'(ERR_FLIT), 4'd12, 2'd1},
               "ERR_INFO of the reserved opcode ahead of a stray");
    system_checks++;

    // strays on two ports in one cycle: either may be first, but not a mix of the two
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    slots.delete();
    slots.push_back(slot_msg(OPC_SNP_RSP, at_home0[6], 0, 18, 0, 2'd0, 0));
    header_with(slots, flits);
    slots.delete();
    slots.push_back(slot_msg(OPC_COMP_ACK, at_home0[7], 0, 19, 0, 2'd0, 0));
    header_with(slots, other);
    sys_inject(0, 0, other);
    inject_wait(0, 1, flits);
    expect_errors(0, 4'b0100, "strays on two ports");
    apb_read(0, ADDR_ERR_INFO, info);
    if (info !== unexpected_info(2, OPC_SNP_RSP, at_home0[6]) &&
        info !== unexpected_info(1, OPC_COMP_ACK, at_home0[7]))
      error($sformatf("ERR_INFO %h after strays on two ports is neither of them", info));
    system_checks++;
    if (random_left[1] == 0 || random_left[2] == 0) error("random traffic ended before the last stray");

    traffic_off("strays under traffic");
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    expect_irq(0, 0, "cleared");
    for (int s = 1; s < 3; s++) begin
      expect_errors(s, 4'b0000, "bridge that got no stray");
      expect_irq(s, 0, "bridge that got no stray");
    end

    // nothing was written for the stray data, and traffic runs on
    check_memory(1);
    if (state_of(0, at_home2[0]) != ST_I) error("a stray CompData was filled");
    traffic_on(4'b0110, 150);
    traffic_off("after strays");
    for (int s = 0; s < 3; s++) expect_errors(s, 4'b0000, "ERR_STATUS after clean traffic");
    flush_all();
    check_memory(0);
    test_counts = $sformatf("stray_checks=%0d ", system_checks);
    require(system_checks == 9, "stray messages");
  endtask

  // one home without credits

  // pools, socket 0 without the stalled home
  task automatic pools_around_home(int stalled);
    region_t shared_regions[$];
    pool_all.delete();
    pool_conflict.delete();
    for (int s = 0; s < SOCKS; s++) pool_own[s].delete();
    for (int h = 0; h < 4; h++)
      for (int r = 0; r < 2; r++) shared_regions.push_back(region_at(h, 130 + 2 * h + r));
    foreach (shared_regions[i]) begin
      for (int j = 0; j < 6; j++) begin
        line_t addr;
        addr = line_at(shared_regions[i], (j * 11 + i) % 64);
        for (int s = 0; s < 4; s++)
          if (s != 0 || home_of(addr) != stalled) pool_own[s].push_back(addr);
      end
    end
    for (int k = 0; k < 16; k++) pool_conflict.push_back(line_at(region_at(0, 320) + 36'(k << 10), 3 * k));
    own_pool_pct = 100;
  endtask

  task automatic fills_over(int s, int span, output longint count);
    longint earlier;
    earlier = fills_at[s];
    wait_cycles(span);
    count = fills_at[s] - earlier;
  endtask

  // completions of socket 0 to the other homes while one home holds back its credits must keep
  // at least this share of the rate seen with every home open
  localparam int STALL_RATE_PCT = 70;
  localparam int STALL_SPAN = 2000;

  task automatic test_stalled_home();
    int stalled;
    line_t stuck[$];
    int waiting;
    longint base;
    longint during;
    longint start;
    longint issued_at;
    setup_system(4);
    stalled = 1;
    pools_around_home(stalled);

    // every home open
    traffic_on(4'b1111, 100_000);
    wait_cycles(500);
    fills_over(0, STALL_SPAN, base);
    for (int s = 0; s < 4; s++) random_left[s] = 0;
    traffic_off("open homes");

    // 24 reads to the stalled home: 16 take its credits and complete, 8 wait for room
    hold_request_credits(stalled, 0, 1);
    ev_on = 1;
    for (int i = 0; i < 24; i++) stuck.push_back(line_at(region_at(stalled, 140 + i / 8), 8 * (i % 8) + 1));
    foreach (stuck[i]) push_read(0, stuck[i], 0);
    issued_at = cycle;
    start = cycle;
    while (cmd_q[0].size() != 0 && cycle - start < 5000) @(posedge sock_clk[0]);
    wait_cycles(1500);
    waiting = 0;
    foreach (stuck[i]) begin
      if (count_events(EV_FILL, 0, stuck[i], -1, issued_at) == 0) waiting++;
      else cmd_q[0].push_back('{CMD_EVICT, stuck[i]});
    end
    while (cmd_q[0].size() != 0) @(posedge sock_clk[0]);
    if (waiting != 8)
      error($sformatf("%0d of 24 reads to a home holding back its credits are waiting, expected 8", waiting));

    // other homes meanwhile
    traffic_on(4'b1111, 100_000);
    llc_capacity = 32 + waiting;
    wait_cycles(500);
    fills_over(0, STALL_SPAN, during);
    foreach (stuck[i])
      if (count_events(EV_LLC_REQ, 0, stuck[i], -1, issued_at) == 0)
        error($sformatf("read of line=%h never accepted", stuck[i]));
    waiting = 0;
    foreach (stuck[i]) if (count_events(EV_FILL, 0, stuck[i], -1, issued_at) == 0) waiting++;
    if (waiting != 8) error($sformatf("%0d reads waiting at the end of the stall, expected 8", waiting));
    if (during * 100 < base * STALL_RATE_PCT)
      error($sformatf("socket 0 filled %0d reads in %0d cycles with one home stalled, %0d with every home open",
                      during, STALL_SPAN, base));
    system_checks++;

    // credits back
    test_counts = $sformatf("open_fills=%0d stalled_fills=%0d credits_held=%0d ", base, during,
                            credits_held(stalled, 0));
    hold_request_credits(stalled, 0, 0);
    start = cycle;
    foreach (stuck[i])
      while (count_events(EV_FILL, 0, stuck[i], -1, issued_at) == 0 && cycle - start < 5000) wait_cycles(16);
    foreach (stuck[i])
      if (count_events(EV_FILL, 0, stuck[i], -1, issued_at) == 0) error($sformatf("read of line=%h not filled after the credits came back", stuck[i]));
    for (int s = 0; s < 4; s++) random_left[s] = 300;
    traffic_off("credits back");
    for (int s = 0; s < 4; s++) expect_errors(s, 4'b0000, "ERR_STATUS after the stall");
    check_memory(1);
    flush_all();
    check_memory(0);
    require(base > 0, "fills with every home open");
  endtask

  // a local read refused by a busy local home

  // read trackers of home 0 in use, counted from its serialization point and its CompData, so a
  // tracker is missed only between its arrival and its serialization
  int home_reads_open = 0;
  bit local_watch = 0;
  bit trackers_watch = 0;
  line_t watched_line;
  longint local_offer_cycle = -1;
  longint local_take_cycle = -1;
  int open_at_offer = -1;
  int open_lowest = -1;

  always @(posedge sock_clk[0]) begin
    if (!sock_rst_n[0]) begin
      home_reads_open = 0;
    end else begin
      logic [79:0] msg;
      if (g_sock[0].u_sock.u_bridge.u_hom.hom_ser_valid) home_reads_open++;
      msg = g_sock[0].u_sock.u_bridge.u_hom.hom_rsp_msg;
      if (g_sock[0].u_sock.u_bridge.u_hom.hom_rsp_valid && g_sock[0].u_sock.u_bridge.u_hom.lnk_hom_rsp_ready &&
          msg[0] && msg[4:1] == OPC_COMP_DATA)
        home_reads_open--;

      if (local_watch) begin
        msg = g_sock[0].u_sock.u_bridge.u_rqt.rqt_req_msg;
        if (g_sock[0].u_sock.u_bridge.u_rqt.rqt_req_valid && msg[46:5] == watched_line) begin
          if (local_offer_cycle < 0) begin
            local_offer_cycle = cycle;
            open_at_offer = home_reads_open;
            open_lowest = home_reads_open;
          end
          if (g_sock[0].u_sock.u_bridge.u_rqt.lnk_req_ready && local_take_cycle < 0) local_take_cycle = cycle;
        end
      end
      if (trackers_watch && local_offer_cycle >= 0 && home_reads_open < open_lowest)
        open_lowest = home_reads_open;
    end
  end

  localparam int HOME_READ_TRACKERS = 48;
  localparam int BLOCK_LINK_LATENCY = 20;
  localparam int BLOCK_MEM_LATENCY = 3000;

  // the test's own bound, from the acceptance of a read on llc_req to its serialization at
  // another home
  localparam int OTHER_HOME_BOUND = 100 + BLOCK_LINK_LATENCY;

  task automatic test_local_home_block();
    region_t regions[4];
    line_t flood[$];
    line_t other_line;
    longint start;
    longint other_req;
    longint window_end;
    ev_t other_ser;
    ev_t local_ser;
    int mem_min;
    int mem_max;
    setup_system(2);
    ev_on = 1;
    steady_links(BLOCK_LINK_LATENCY);

    // regions of home 0 learned by socket 1, so its later reads there snoop nobody
    for (int r = 0; r < 4; r++) begin
      regions[r] = region_at(0, 660 + 2 * r);
      read_line(1, line_at(regions[r], 0), 0, GRANT_E);
    end
    drain("regions learned");

    // memory answers held back for 3,000 cycles, so 48 of the 56 reads of socket 1 take every
    // read tracker of home 0 and the other 8 wait in its queue
    mem_min = mem_lat_min;
    mem_max = mem_lat_max;
    mem_lat_min = BLOCK_MEM_LATENCY;
    mem_lat_max = BLOCK_MEM_LATENCY;
    for (int i = 0; i < 56; i++) flood.push_back(line_at(regions[i % 4], 1 + i / 4));
    foreach (flood[i]) push_read(1, flood[i], 0);
    start = cycle;
    while (home_reads_open < HOME_READ_TRACKERS && cycle - start < 2000) @(posedge sock_clk[0]);
    wait_cycles(50);
    if (home_reads_open > HOME_READ_TRACKERS)
      error($sformatf("home 0 has %0d reads serialized and not completed, above its %0d read trackers",
                      home_reads_open, HOME_READ_TRACKERS));

    // socket 0 reads a line of its own home, then one of home 1
    watched_line = line_at(region_at(0, 680), 5);
    other_line = line_at(region_at(1, 681), 9);
    local_watch = 1;
    trackers_watch = 1;
    start = cycle;
    push_read(0, watched_line, 0);
    push_read(0, other_line, 0);
    while (count_events(EV_LLC_REQ, 0, other_line, -1, start) == 0 && cycle - start < 1000)
      @(posedge sock_clk[0]);
    other_req = find_event(EV_LLC_REQ, 0, other_line, -1, start).cycle;
    if (other_req < 0) begin
      error($sformatf("read of line=%h never accepted on llc_req", other_line));
      window_end = cycle;
    end else begin
      window_end = other_req + OTHER_HOME_BOUND;
    end
    while (cycle <= window_end) @(posedge sock_clk[0]);
    trackers_watch = 0;

    // every read tracker of home 0 busy from the local offer to the bound
    if (local_offer_cycle < 0)
      error($sformatf("read of line=%h never offered on rqt_req", watched_line));
    else if (open_at_offer < HOME_READ_TRACKERS || open_lowest < HOME_READ_TRACKERS)
      error($sformatf("case not reached: home 0 had %0d read trackers busy when the local read was offered, at least %0d until the bound, all %0d needed",
                      open_at_offer, open_lowest, HOME_READ_TRACKERS));
    else
      system_checks++;

    // read to home 1 within the bound
    other_ser = find_event(EV_SER, 0, other_line, -1, start);
    if (other_ser.cycle < 0 || other_ser.cycle > window_end)
      error($sformatf("read of line=%h to home 1 not serialized within %0d cycles of llc_req at %0d while the local read waits, refused on rqt_req since %0d",
                      other_line, OTHER_HOME_BOUND, other_req, local_offer_cycle));
    else
      system_checks++;

    // memory answers again
    mem_lat_min = mem_min;
    mem_lat_max = mem_max;
    wait_filled(0, other_line, start);
    wait_filled(0, watched_line, start);
    foreach (flood[i]) wait_filled_any(1, flood[i]);
    local_watch = 0;
    other_ser = find_event(EV_SER, 0, other_line, -1, start);
    local_ser = find_event(EV_SER, 0, watched_line, -1, start);
    if (other_ser.cycle >= 0 && other_ser.home != 1)
      error($sformatf("read of line=%h serialized at home %0d", other_line, other_ser.home));
    if (local_ser.cycle >= 0 && local_ser.home != 0)
      error($sformatf("read of line=%h serialized at home %0d", watched_line, local_ser.home));
    test_counts = $sformatf("trackers_at_offer=%0d trackers_lowest=%0d local_offered=%0d local_taken=%0d other_llc_req=%0d other_serialized=%0d other_wait=%0d bound=%0d ",
                            open_at_offer, open_lowest, local_offer_cycle, local_take_cycle, other_req,
                            other_ser.cycle, other_ser.cycle - other_req, OTHER_HOME_BOUND);
    drain("fills");
    flush_all();
    check_memory(0);
    require(system_checks > 0, "busy local home");
  endtask

  // leave

  longint last_snp_rsp_at[SOCKS] = '{default: -1};

  always @(posedge clk) begin
    if (g_sock[0].u_sock.llc_snp_rsp_valid && g_sock[0].u_sock.llc_snp_rsp_ready) last_snp_rsp_at[0] = cycle;
    if (g_sock[1].u_sock.llc_snp_rsp_valid && g_sock[1].u_sock.llc_snp_rsp_ready) last_snp_rsp_at[1] = cycle;
    if (g_sock[2].u_sock.llc_snp_rsp_valid && g_sock[2].u_sock.llc_snp_rsp_ready) last_snp_rsp_at[2] = cycle;
    if (g_sock[3].u_sock.llc_snp_rsp_valid && g_sock[3].u_sock.llc_snp_rsp_ready) last_snp_rsp_at[3] = cycle;
  end

  function automatic int llc_snoops_open(int s);
    case (s)
      0: return g_sock[0].u_sock.g_llc.u_llc.snoops_pending + g_sock[0].u_sock.llc_snp_rsp_valid + g_sock[0].u_sock.llc_snp_valid;
      1: return g_sock[1].u_sock.g_llc.u_llc.snoops_pending + g_sock[1].u_sock.llc_snp_rsp_valid + g_sock[1].u_sock.llc_snp_valid;
      2: return g_sock[2].u_sock.g_llc.u_llc.snoops_pending + g_sock[2].u_sock.llc_snp_rsp_valid + g_sock[2].u_sock.llc_snp_valid;
      default: return g_sock[3].u_sock.g_llc.u_llc.snoops_pending + g_sock[3].u_sock.llc_snp_rsp_valid + g_sock[3].u_sock.llc_snp_valid;
    endcase
  endfunction

  function automatic int llc_busy_lines(int s);
    case (s)
      0: return g_sock[0].u_sock.g_llc.u_llc.reads_outstanding + g_sock[0].u_sock.g_llc.u_llc.victims_pending;
      1: return g_sock[1].u_sock.g_llc.u_llc.reads_outstanding + g_sock[1].u_sock.g_llc.u_llc.victims_pending;
      2: return g_sock[2].u_sock.g_llc.u_llc.reads_outstanding + g_sock[2].u_sock.g_llc.u_llc.victims_pending;
      default: return g_sock[3].u_sock.g_llc.u_llc.reads_outstanding + g_sock[3].u_sock.g_llc.u_llc.victims_pending;
    endcase
  endfunction

  // no llc snoop while DEPARTED is set, until the socket is reset
  bit departed_watch[SOCKS] = '{default: 0};

  always @(posedge clk) begin
    if (departed_watch[0] && g_sock[0].u_sock.llc_snp_valid) error("s0 llc snoop sent while DEPARTED is set");
    if (departed_watch[1] && g_sock[1].u_sock.llc_snp_valid) error("s1 llc snoop sent while DEPARTED is set");
    if (departed_watch[2] && g_sock[2].u_sock.llc_snp_valid) error("s2 llc snoop sent while DEPARTED is set");
    if (departed_watch[3] && g_sock[3].u_sock.llc_snp_valid) error("s3 llc snoop sent while DEPARTED is set");
  end

  // write LEAVE and poll STATUS until DEPARTED; at that read the llc must hold nothing and
  // have no snoop or BackInv open
  task automatic leave_and_check(int s, int limit, output longint departed_at);
    logic [31:0] status;
    longint start;
    apb_write(s, ADDR_LEAVE, 32'd1);
    start = cycle;
    departed_at = -1;
    do begin
      apb_read(s, REG_STATUS, status);
      if (status[STATUS_DEPARTED]) begin
        departed_at = cycle;
        departed_watch[s] = 1;
        system_checks++;
        if (llc_snoops_open(s) != 0)
          error($sformatf("s%0d DEPARTED with %0d llc snoops or responses open, the last response accepted at %0d",
                          s, llc_snoops_open(s), last_snp_rsp_at[s]));
        if (held[s].num() != 0)
          error($sformatf("s%0d DEPARTED while its llc holds %0d lines", s, held[s].num()));
        if (llc_busy_lines(s) != 0)
          error($sformatf("s%0d DEPARTED with %0d llc reads or evictions open", s, llc_busy_lines(s)));
      end
    end while (departed_at < 0 && cycle - start < limit);
    if (departed_at < 0) error($sformatf("s%0d never reported DEPARTED after LEAVE", s));
  endtask

  // empty filter and slots
  task automatic expect_filter_empty(int s, string where);
    int per_way[8];
    int total;
    ways_in_use(s, per_way);
    total = 0;
    for (int w = 0; w < 8; w++) total += per_way[w];
    if (total != 0) error($sformatf("%s: s%0d filter holds %0d valid entries", where, s, total));
    if (slots_busy(s) != 0) error($sformatf("%s: s%0d has %0d slots busy", where, s, slots_busy(s)));
  endtask

  task automatic test_departed_llc();
    int c;
    line_t lines[$];
    line_t taken[$];
    int takers[$];
    longint departed_at;
    longint held_until;
    setup_system(3);
    c = 2;
    llc_capacity = 128;

    // four regions fit the four slots, so the flush ends with every BackInv still held
    for (int r = 0; r < 4; r++) begin
      region_t region;
      region = region_at(r % 2, 150 + r);
      for (int j = 0; j < 4; j++) lines.push_back(line_at(region, 13 * j + r));
    end
    foreach (lines[i]) read_line(c, lines[i], i % 2, i % 2 ? GRANT_E : ANY);
    foreach (lines[i]) if (i % 4 == 1) store_line(c, lines[i]);
    for (int r = 0; r < 4; r++) read_line(0, line_at(region_at(r % 2, 150 + r), 60), 0);
    drain("lines at the leaving socket");

    // answers of the flush BackInvs held long, snoops of other reads held too
    held_until = cycle + 3000;
    binv_not_before = held_until;
    snp_delay_max = 400;
    for (int i = 1; i < lines.size(); i += 5) begin
      push_read(i % 2, lines[i], 1);
      taken.push_back(lines[i]);
      takers.push_back(i % 2);
    end
    wait_cycles(80);
    leave_and_check(c, 40_000, departed_at);
    if (departed_at >= 0 && departed_at <= held_until)
      error($sformatf("s%0d DEPARTED at %0d while BackInv answers were held until %0d", c, departed_at,
                      held_until));
    binv_not_before = 0;
    snp_delay_max = 12;
    drain("departed");
    expect_filter_empty(c, "after the leave");
    foreach (taken[i])
      if (state_of(takers[i], taken[i]) != ST_E)
        error($sformatf("RdOwn of line=%h during the leave did not end in E", taken[i]));
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("departed_after=%0d ", departed_at - held_until);
    require(system_checks > 0, "DEPARTED");
  endtask

  // join

  localparam int STATUS_PREV_DRAINED = 2;

  longint reqs_at[SOCKS] = '{default: 0};

  always @(posedge clk) begin
    if (g_sock[0].u_sock.llc_req_valid && g_sock[0].u_sock.llc_req_ready) reqs_at[0]++;
    if (g_sock[1].u_sock.llc_req_valid && g_sock[1].u_sock.llc_req_ready) reqs_at[1]++;
    if (g_sock[2].u_sock.llc_req_valid && g_sock[2].u_sock.llc_req_ready) reqs_at[2]++;
    if (g_sock[3].u_sock.llc_req_valid && g_sock[3].u_sock.llc_req_ready) reqs_at[3]++;
  end

  function automatic bit llc_req_presented(int s);
    case (s)
      0: return g_sock[0].u_sock.llc_req_valid;
      1: return g_sock[1].u_sock.llc_req_valid;
      2: return g_sock[2].u_sock.llc_req_valid;
      default: return g_sock[3].u_sock.llc_req_valid;
    endcase
  endfunction

  // flits queued to and from socket s
  function automatic int link_flits_at(int s);
    int total;
    total = 0;
    for (int a = 0; a < sock_count; a++) begin
      int k;
      int queued_here;
      if (a == s) continue;
      k = port_to(a, s);
      queued_here = 0;
      `AEG_SYS_GET(queued_here, queued)
      total += queued_here;
      k = port_to(s, a);
      queued_here = 0;
      begin
        int b;
        b = a;
        a = s;
        `AEG_SYS_GET(queued_here, queued)
        a = b;
      end
      total += queued_here;
    end
    return total;
  endfunction

  function automatic logic [3:0] all_members();
    return 4'((1 << sock_count) - 1);
  endfunction

  // stop the cores of one socket
  task automatic stop_cores(int s);
    longint start;
    random_on[s] = 0;
    start = cycle;
    while (llc_req_presented(s) && cycle - start < 20_000) @(posedge sock_clk[0]);
    if (llc_req_presented(s)) error($sformatf("s%0d read presented before the leave never accepted", s));
  endtask

  // every other socket idle and nothing on the links, while s may still present a refused read
  task automatic quiet_but(int s);
    longint start;
    int quiet;
    start = cycle;
    quiet = 0;
    while (quiet < 200 && cycle - start < 50_000) begin
      bit busy;
      @(posedge sock_clk[0]);
      busy = link_flits_at(s) != 0;
      for (int o = 0; o < sock_count; o++)
        if (o != s && (llc_busy_lines(o) != 0 || llc_snoops_open(o) != 0 || llc_req_presented(o))) busy = 1;
      quiet = busy ? 0 : quiet + 1;
    end
    if (quiet < 200) error($sformatf("the sockets other than s%0d never became quiet", s));
  endtask

  // reset one socket alone
  task automatic reset_alone(int s);
    logic [31:0] status;
    logic [7:0] map;
    longint start;
    @(negedge sock_clk[0]);
    lone_reset[s] = 1'b1;
    departed_watch[s] = 0;
    wait_cycles(rnd_range(5, 20));
    @(negedge sock_clk[0]);
    lone_reset[s] = 1'b0;
    wait_cycles(4);
    start = cycle;
    do apb_read(s, REG_STATUS, status);
    while (!status[STATUS_INIT_DONE] && cycle - start < 2000);
    if (!status[STATUS_INIT_DONE]) error($sformatf("s%0d STATUS.INIT_DONE never set after its own reset", s));
    for (int i = 0; i < 4; i++) map[2*i+:2] = 2'(home_map[i]);
    apb_write(s, REG_HOME, {16'd0, map, 8'(home_shift)});

    // the members answer its initialization flits, so every port comes up
    start = cycle;
    do apb_read(s, REG_LINK_STATUS, status);
    while (status[2:0] != 3'((1 << (sock_count - 1)) - 1) && cycle - start < 4000);
    system_checks++;
    if (status[2:0] != 3'((1 << (sock_count - 1)) - 1))
      error($sformatf("s%0d LINK_STATUS %b after its own reset, its ports never came up", s, status[2:0]));
    for (int o = 0; o < sock_count; o++) begin
      if (o == s) continue;
      reg_expect(o, REG_LINK_STATUS, 32'h7, 32'(3'((1 << (sock_count - 1)) - 1)),
                 $sformatf("peer of s%0d after its reset", s));
    end
  endtask

  // member mask change
  task automatic members_apply(int s, logic [3:0] members, bit sweep, output longint flip_at);
    mode_apply(s, mode_value(1, 8'hff, members), sweep, flip_at);
  endtask

  task automatic wait_prev_drained(int s);
    logic [31:0] status;
    longint start;
    start = cycle;
    do apb_read(s, REG_STATUS, status);
    while (!status[STATUS_PREV_DRAINED] && cycle - start < 20_000);
    if (!status[STATUS_PREV_DRAINED]) error($sformatf("s%0d STATUS.PREV_EPOCH_DRAINED never set", s));
  endtask

  // sharer bits of a departed socket
  task automatic expect_no_sharer(int s, int gone, string where);
    int named;
    int empty_shared;
    int port;
    port = port_to(s, gone);
    named = 0;
    empty_shared = 0;
    for (int bank = 0; bank < 4; bank++) begin
      for (int set = 0; set < 256; set++) begin
        logic [767:0] row;
        row = row_of(s, bank, set);
        for (int w = 0; w < 8; w++) begin
          logic [94:0] bits;
          bits = row[95*w+:95];
          if (bits[94:93] == RS_INV) continue;
          if (bits[90 + port]) named++;
          if (bits[94:93] == RS_SHD && bits[92:90] == 3'd0) empty_shared++;
        end
      end
    end
    system_checks++;
    if (named != 0) error($sformatf("%s: s%0d has %0d entries naming departed s%0d", where, s, named, gone));
    if (empty_shared != 0)
      error($sformatf("%s: s%0d has %0d Shared entries with no sharer", where, s, empty_shared));
  endtask

  // serializations of reads by s accepted after from and serialized before limit that snoop gone
  function automatic int snooped_gone(int s, int gone, longint from, longint limit, output int total);
    int named;
    named = 0;
    total = 0;
    foreach (ev_log[i]) begin
      longint accepted;
      if (ev_log[i].kind != EV_SER || ev_log[i].sock != s || ev_log[i].cycle >= limit) continue;
      accepted = -1;
      for (int j = i - 1; j >= 0; j--) begin
        if (ev_log[j].kind == EV_LLC_REQ && ev_log[j].sock == s && ev_log[j].addr == ev_log[i].addr) begin
          accepted = ev_log[j].cycle;
          break;
        end
      end
      if (accepted <= from) continue;
      total++;
      if (ev_log[i].sset[gone]) named++;
    end
    return named;
  endfunction

  // an APPLY that adds gone back while the departure sweep for it runs must wait for the sweep
  task automatic apply_during_sweep(int s, int gone, output longint removed_at, output longint added_at);
    logic [31:0] status;
    logic [31:0] active;
    logic [31:0] earlier;
    logic [3:0] without;
    longint start;
    int held_polls;
    without = all_members() & ~4'(1 << gone);
    apb_read(s, ADDR_MODE_ACTIVE, earlier);
    apb_write(s, ADDR_MODE_SHADOW, mode_value(1, 8'hff, without));
    apb_write(s, ADDR_APPLY, 32'd1);
    start = cycle;
    removed_at = -1;
    added_at = -1;
    do begin
      apb_read(s, ADDR_MODE_ACTIVE, active);
      apb_read(s, REG_STATUS, status);
    end while (active[31] == earlier[31] && cycle - start < 20_000);
    if (active[31] == earlier[31] || active[19:16] != without) begin
      error($sformatf("s%0d MODE_ACTIVE %h after the APPLY that removes s%0d", s, active, gone));
      return;
    end
    removed_at = cycle;
    if (!status[STATUS_SWEEP_BUSY]) begin
      error($sformatf("s%0d departure sweep already over when its epoch flip was read", s));
      return;
    end

    // add it back at once
    apb_write(s, ADDR_MODE_SHADOW, mode_value(1, 8'hff, all_members()));
    apb_write(s, ADDR_APPLY, 32'd1);
    earlier = active;
    held_polls = 0;
    start = cycle;
    // MODE_ACTIVE is read ahead of STATUS, so a flip seen with the sweep busy is a real overlap
    do begin
      apb_read(s, ADDR_MODE_ACTIVE, active);
      apb_read(s, REG_STATUS, status);
      if (status[STATUS_SWEEP_BUSY]) begin
        held_polls++;
        if (!status[STATUS_APPLY_PENDING])
          error($sformatf("s%0d APPLY_PENDING low while the departure sweep of s%0d runs", s, gone));
      end
      if (active[31] != earlier[31] && status[STATUS_SWEEP_BUSY])
        error($sformatf("s%0d took s%0d back while its departure sweep still ran", s, gone));
    end while (active[31] == earlier[31] && cycle - start < 400_000);
    added_at = cycle;
    system_checks++;
    if (active !== {~earlier[31], 11'd0, all_members(), 8'hff, 7'd0, 1'b1})
      error($sformatf("s%0d MODE_ACTIVE %h after the APPLY that adds s%0d back", s, active, gone));
    if (held_polls == 0)
      error($sformatf("s%0d departure sweep ended before the APPLY that adds s%0d back was seen pending", s, gone));
    test_counts = {test_counts, $sformatf("held_polls=%0d ", held_polls)};
  endtask

  task automatic test_leave_join();
    int gone;
    longint departed_at;
    longint removed_at[4];
    longint added_at[4];
    longint flip_at;
    longint refused_from;
    region_t region;
    line_t refused;
    logic [7:0] map;
    int named;
    int total;
    int checked;
    setup_system(4);
    gone = 3;

    // socket 3 homes no memory, so it can be reset alone
    home_map[3] = 0;
    for (int i = 0; i < 4; i++) map[2*i+:2] = 2'(home_map[i]);
    for (int s = 0; s < 4; s++) apb_write(s, REG_HOME, {16'd0, map, 8'(home_shift)});
    build_pools(4);
    ev_on = 1;
    traffic_on(4'b1111, 100_000);
    wait_cycles(800);

    // leave under traffic
    stop_cores(gone);
    leave_and_check(gone, 60_000, departed_at);
    refused = line_at(region_at(1, 160), 3);
    refused_from = reqs_at[gone];
    push_read(gone, refused, 0);
    wait_cycles(300);
    system_checks++;
    if (reqs_at[gone] != refused_from) error($sformatf("s%0d accepted a read after it left", gone));

    // the others take it out, one of them adding it back while its sweep runs
    fork
      apply_during_sweep(0, gone, removed_at[0], added_at[0]);
      members_apply(1, all_members() & ~4'(1 << gone), 1, removed_at[1]);
      members_apply(2, all_members() & ~4'(1 << gone), 1, removed_at[2]);
    join
    wait_cycles(200);
    for (int s = 0; s < 3; s++) random_left[s] = 0;
    for (int s = 0; s < 3; s++) stop_cores(s);
    quiet_but(gone);

    // reads taken after the removal snoop it no more
    checked = 0;
    for (int s = 0; s < 3; s++) begin
      longint limit;
      limit = (s == 0) ? added_at[0] : 64'h7fff_ffff_ffff;
      named = snooped_gone(s, gone, removed_at[s], limit, total);
      checked += total;
      if (named != 0) error($sformatf("s%0d snooped departed s%0d in %0d of %0d reads after removing it", s, gone, named, total));
    end
    if (checked == 0) error("no read was serialized between a removal and the return");

    // reset alone, dropping the refused read
    reset_alone(gone);
    drain("departure sweeps");
    for (int s = 0; s < 3; s++) expect_no_sharer(s, gone, "after the departure sweeps");
    check_inclusion("after the departure sweeps");

    // join
    members_apply(1, all_members(), 0, added_at[1]);
    members_apply(2, all_members(), 0, added_at[2]);
    for (int s = 0; s < 4; s++) wait_prev_drained(s);

    // its new sharer bits stay: a later RdOwn by socket 0 must snoop it
    region = region_at(1, 255);
    read_line(0, line_at(region, 0), 0, GRANT_E);
    drain("learn");
    expect_entry(0, line_at(region, 0), RS_PRV, 0);
    read_line(gone, line_at(region, 1), 0, GRANT_E);
    drain("rejoined read");
    expect_entry(0, line_at(region, 0), RS_SHD, 3'(1 << port_to(0, gone)));
    read_line(0, line_at(region, 3), 1, GRANT_E);
    expect_sset(line_at(region, 3), 0, 4'(1 << gone), "RdOwn after the rejoined socket read the region");
    drain("rejoined");

    traffic_on(4'b1111, 150);
    traffic_off("after the join");
    for (int s = 0; s < 4; s++) expect_errors(s, 4'b0000, "ERR_STATUS after leave and join");
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = {test_counts, $sformatf("departed_at=%0d reads_checked=%0d ", departed_at, checked)};
  endtask

  // MC-4 and MC-5: a leave behind a read that has not looked up, then a reset alone and a rejoin
  task automatic test_mc4_leave_read();
    int c;
    int raced;
    logic [7:0] map;
    setup_system(3);
    c = 2;
    ev_on = 1;
    steady_links(20);
    home_map[2] = 0;
    home_map[3] = 1;
    for (int i = 0; i < 4; i++) map[2*i+:2] = 2'(home_map[i]);
    for (int s = 0; s < 3; s++) apb_write(s, REG_HOME, {16'd0, map, 8'(home_shift)});
    raced = 0;
    for (int r = 0; r < 4; r++) begin
      line_t y;
      longint accepted_from;
      longint leave_at;
      longint departed_at;
      longint flip_at;
      ev_t ser;
      y = line_at(region_at(r % 2, 170 + r), 9);

      // the read of y waits behind the writeback tracker of y
      read_line(c, y, 1, GRANT_E);
      store_line(c, y);
      read_line(0, line_at(region_at(r % 2, 170 + r), 10), 0);
      drain("holder");
      evict_line(c, y);
      accepted_from = reqs_at[c];
      push_read(c, y, 0);
      while (reqs_at[c] == accepted_from) @(posedge sock_clk[0]);
      wait_cycles(3 * r);
      leave_at = cycle;
      leave_and_check(c, 40_000, departed_at);
      ser = find_event(EV_SER, c, y, -1, leave_at);
      if (ser.cycle >= 0) raced++;
      if (count_events(EV_FILL, c, y, -1, leave_at - 3 * r - 2) == 0)
        error($sformatf("round %0d: read of line=%h accepted before the leave was never filled", r, y));
      drain($sformatf("round %0d departed", r));
      expect_filter_empty(c, $sformatf("round %0d", r));

      // the others take it out, it is reset alone and comes back
      fork
        members_apply(0, 4'b0011, 1, flip_at);
        members_apply(1, 4'b0011, 1, flip_at);
      join
      quiet_but(c);
      reset_alone(c);
      fork
        members_apply(0, 4'b0111, 0, flip_at);
        members_apply(1, 4'b0111, 0, flip_at);
      join
      for (int s = 0; s < 3; s++) wait_prev_drained(s);
      read_line(c, line_at(region_at(0, 180 + r), 4), 0, GRANT_E);
      read_line(c, line_at(region_at(1, 180 + r), 5), 1, GRANT_E);
      drain($sformatf("round %0d rejoined", r));
      for (int s = 0; s < 3; s++) expect_errors(s, 4'b0000, $sformatf("round %0d", r));
    end
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("serialized_after_leave=%0d ", raced);
    if (raced == 0) error("no read was still waiting for its lookup when LEAVE was written");
  endtask

  // corner cases at four sockets

  function automatic int way_of(int s, region_t region);
    logic [767:0] row;
    row = row_of(s, int'(region[1:0]), int'(region[9:2]));
    for (int w = 0; w < 8; w++)
      if (row[95*w+93+:2] != RS_INV && row[95*w+:26] == region[35:10]) return w;
    return -1;
  endfunction

  // APPLY of a new mode on one bridge, returning once MODE_ACTIVE has flipped
  task automatic apply_now(int s, logic [31:0] shadow);
    logic [31:0] earlier;
    logic [31:0] active;
    longint start;
    apb_read(s, ADDR_MODE_ACTIVE, earlier);
    apb_write(s, ADDR_MODE_SHADOW, shadow);
    apb_write(s, ADDR_APPLY, 32'd1);
    start = cycle;
    do apb_read(s, ADDR_MODE_ACTIVE, active);
    while (active[31] == earlier[31] && cycle - start < 20_000);
    if (active[31] == earlier[31]) error($sformatf("s%0d MODE_ACTIVE never flipped after APPLY of %h", s, shadow));
  endtask

  // a way mask of 0x0F while hits pin ways 0 to 3 and one way outside the mask
  task automatic test_mask_pinned();
    region_t regions[9];
    int ways[8];
    region_t pinned[$];
    line_t pins[$];
    line_t miss;
    logic [31:0] status;
    longint start;
    int busy_polls;
    setup_system(4);
    build_pools(4);
    ev_on = 1;
    llc_capacity = 128;
    for (int k = 0; k < 9; k++) regions[k] = region_at(1, 255) + 36'(k << 10);
    for (int k = 0; k < 8; k++) read_line(0, line_at(regions[k], k), k % 2);
    drain("set full");
    for (int k = 0; k < 8; k++) begin
      ways[k] = way_of(0, regions[k]);
      if (ways[k] < 0) error($sformatf("region %h not in the filter", regions[k]));
    end
    for (int w = 0; w < 8; w++) begin
      if (w > 3 && w != 5) continue;
      for (int k = 0; k < 8; k++) if (ways[k] == w) pinned.push_back(regions[k]);
    end
    if (pinned.size() != 5) error($sformatf("%0d regions found in ways 0 to 3 and 5", pinned.size()));

    // hits held unfilled pin their ways, the sweep starts behind them
    apply_now(0, mode_value(1, 8'h0f, all_members()));
    rsp_ready_pct = 0;
    foreach (pinned[i]) begin
      pins.push_back(line_at(pinned[i], 40 + i));
      push_read(0, pins[i], 0);
    end

    // lookups of one set need not follow acceptance order, so the miss waits for every pin
    start = cycle;
    foreach (pins[i])
      while (count_events(EV_SER, 0, pins[i], -1, start) == 0 && cycle - start < 2000) wait_cycles(4);
    foreach (pins[i])
      if (count_events(EV_SER, 0, pins[i], -1, start) == 0) error($sformatf("hit on line=%h never sent", pins[i]));
    miss = line_at(regions[8], 0);
    push_read(0, miss, 0);
    start = cycle;
    busy_polls = 0;
    while (cycle - start < 2000) begin
      apb_read(0, REG_STATUS, status);
      if (status[STATUS_SWEEP_BUSY]) busy_polls++;
      else begin
        error("way sweep finished while an entry outside the mask was pinned");
        break;
      end
    end
    if (count_events(EV_SER, 0, miss, -1, start) != 0)
      error($sformatf("miss line=%h was sent at %0d while every active way of its set was pinned, now in way %0d",
                      miss, find_event(EV_SER, 0, miss, -1, start).cycle, way_of(0, regions[8])));
    wait_cycles(20);
    if (way_of(0, pinned[pinned.size() - 1]) < 0) error("the pinned entry outside the mask was removed");
    system_checks++;

    // fills let go: the pins retire, the sweep ends and the miss takes a way of the mask
    rsp_ready_pct = 70;
    wait_filled(0, miss, start);
    foreach (pins[i]) wait_filled(0, pins[i], start);
    start = cycle;
    do apb_read(0, REG_STATUS, status);
    while (status[STATUS_SWEEP_BUSY] && cycle - start < 40_000);
    if (status[STATUS_SWEEP_BUSY]) error("way sweep never finished after the pins retired");
    drain("sweep");
    check_inclusion("after the sweep");
    begin
      int per_way[8];
      ways_in_use(0, per_way);
      for (int w = 4; w < 8; w++)
        if (per_way[w] != 0) error($sformatf("s0 holds %0d entries in way %0d outside mask 0x0f", per_way[w], w));
    end
    if (way_of(0, regions[8]) < 0 || way_of(0, regions[8]) > 3)
      error($sformatf("the miss region sits in way %0d under mask 0x0f", way_of(0, regions[8])));
    apply_now(0, mode_value(1, 8'hff, all_members()));
    traffic_on(4'b1111, 150);
    traffic_off("after the sweep");
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("sweep_busy_polls=%0d ", busy_polls);
  endtask

  // a leave while the socket's snoop answers are still on the links
  task automatic test_leave_rsp_on_link();
    int c;
    line_t lines[$];
    int takers[$];
    logic [7:0] map;
    longint departed_at;
    longint flip_at[4];
    longint start;
    int in_flight;
    setup_system(4);
    c = 3;
    ev_on = 1;
    home_map[3] = 0;
    for (int i = 0; i < 4; i++) map[2*i+:2] = 2'(home_map[i]);
    for (int s = 0; s < 4; s++) apb_write(s, REG_HOME, {16'd0, map, 8'(home_shift)});
    llc_capacity = 64;
    for (int r = 0; r < 6; r++) begin
      line_t addr;
      addr = line_at(region_at(r % 3, 190 + r), 3 * r + 1);
      read_line(c, addr, 1, GRANT_E);
      store_line(c, addr);
      lines.push_back(addr);
      takers.push_back(r % 3);
    end
    drain("dirty at the leaving socket");

    // slow links, quick llc answers: the SnpData are still travelling when LEAVE is written
    steady_links(1500);
    snp_delay_max = 0;
    stop_cores(c);
    start = cycle;
    foreach (lines[i]) push_read(takers[i], lines[i], 1);
    while (held[c].num() != 0 && cycle - start < 20_000) @(posedge sock_clk[0]);
    leave_and_check(c, 20_000, departed_at);
    in_flight = link_flits_at(c);
    foreach (lines[i]) wait_filled(takers[i], lines[i], start);
    foreach (lines[i])
      if (state_of(takers[i], lines[i]) == ST_I) error($sformatf("line=%h lost", lines[i]));
    fork
      members_apply(0, 4'b0111, 1, flip_at[0]);
      members_apply(1, 4'b0111, 1, flip_at[1]);
      members_apply(2, 4'b0111, 1, flip_at[2]);
    join
    drain("removed");
    for (int s = 0; s < 3; s++) expect_no_sharer(s, c, "after the removal");
    steady_links(20);

    // reads after the removal
    foreach (lines[i]) begin
      line_t other;
      other = line_at(region_of(lines[i]), 50 + i);
      read_line((takers[i] + 1) % 3, other, 1, GRANT_E);
      if (last_ser_sset[c]) error($sformatf("read of line=%h after the removal snooped departed s%0d", other, c));
    end
    drain("after the removal");
    check_memory(1);
    for (int s = 0; s < 4; s++) expect_errors(s, 4'b0000, "ERR_STATUS after the leave");
    flush_all();
    check_memory(0);
    test_counts = $sformatf("flits_in_flight_at_departed=%0d ", in_flight);
    if (in_flight == 0) error("no flit of the leaving socket was on a link when DEPARTED was read");
  endtask

  // link errors on two ports in consecutive cycles: both counted, the first captured
  task automatic test_link_errors_ports();
    logic [255:0] type3[$];
    logic [255:0] credit[$];
    setup_system(3);
    build_pools(3);
    type3.push_back(flit_of_type(2'd3));
    credit.push_back(flit_with_credit(0, 7));
    for (int t = 0; t < 4; t++) begin
      int first;
      first = t % 2;
      apb_write(0, ADDR_ERR_STATUS, 32'hf);
      @(negedge sock_clk[0]);
      if (t < 2) begin
        sys_inject(0, first, type3);
        @(negedge sock_clk[0]);
        sys_inject(0, 1 - first, credit);
      end else begin
        sys_inject(0, first, credit);
        @(negedge sock_clk[0]);
        sys_inject(0, 1 - first, type3);
      end
      wait_cycles(40);
      expect_errors(0, 4'b0011, $sformatf("trial %0d: errors on two ports in consecutive cycles", t));
      expect_err_info(0, first, t < 2 ? ERR_FLIT : ERR_CREDIT, $sformatf("trial %0d: first of two ports", t));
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

  // a read of one line kept open across two APPLYs, with another socket's read of the line behind it
  task automatic test_epoch_line();
    int held_polls;
    setup_system(4);
    ev_on = 1;
    held_polls = 0;
    for (int t = 0; t < 3; t++) begin
      region_t region;
      line_t x;
      line_t y;
      logic [31:0] before_mode;
      logic [31:0] active;
      logic [31:0] status;
      longint start;
      longint opened;
      int other;
      other = 1 + t;
      region = region_at(t % 4, 200 + t);
      x = line_at(region, 5);
      y = line_at(region, 6);
      read_line(0, line_at(region, 0), 0, GRANT_E);
      drain("learn");
      expect_entry(0, x, RS_PRV, 0);

      // x open in the old epoch, its fill held
      rsp_ready_pct = 0;
      start = cycle;
      opened = cycle;
      push_read(0, x, 1);
      while (count_events(EV_SER, 0, x, -1, start) == 0 && cycle - start < 5000) @(posedge sock_clk[0]);
      expect_sset(x, 0, 4'b0000, "read of x in a Private region");
      apply_now(0, mode_value(0, 8'hff, all_members()));
      if (state_of(0, x) != ST_I) error("the fill of x was not held");
      push_read(other, x, 1);
      wait_cycles(200);
      if (count_events(EV_SER, other, x, -1, start) != 0)
        error($sformatf("s%0d read of x serialized while the read of x by s0 is open", other));

      // the second APPLY waits for the old epoch, which holds x
      apb_read(0, ADDR_MODE_ACTIVE, before_mode);
      apb_write(0, ADDR_MODE_SHADOW, mode_value(1, 8'hff, all_members()));
      apb_write(0, ADDR_APPLY, 32'd1);
      for (int p = 0; p < 100; p++) begin
        apb_read(0, REG_STATUS, status);
        apb_read(0, ADDR_MODE_ACTIVE, active);
        held_polls++;
        if (!status[STATUS_APPLY_PENDING] || status[STATUS_PREV_DRAINED] || active !== before_mode) begin
          error($sformatf("trial %0d: APPLY not held while the old epoch's read is open: STATUS %h MODE_ACTIVE %h",
                          t, status, active));
          break;
        end
      end

      // let the fills go: x fills, the other read follows, the epoch flips again
      rsp_ready_pct = 70;
      wait_filled(0, x, start);
      wait_filled(other, x, start);
      start = cycle;
      do apb_read(0, ADDR_MODE_ACTIVE, active);
      while (active[31] == before_mode[31] && cycle - start < 20_000);
      if (active !== {~before_mode[31], 11'd0, all_members(), 8'hff, 7'd0, 1'b1})
        error($sformatf("trial %0d: MODE_ACTIVE %h after the old epoch drained", t, active));
      if (find_event(EV_SER, other, x, -1, opened).sset[0] != 1'b1)
        error($sformatf("trial %0d: s%0d read of x did not snoop s0", t, other));
      drain("trial");
      if (state_of(other, x) != ST_E || state_of(0, x) != ST_I)
        error($sformatf("trial %0d: x ends %s at s0 and %s at s%0d", t, st_name(state_of(0, x)),
                        st_name(state_of(other, x)), other));

      // a new read of the region takes the mode of the new epoch
      read_line(0, y, 0);
      if (last_ser_addr === y && last_ser_sset[other] !== 1'b1)
        error($sformatf("trial %0d: read of y after s%0d took x did not snoop it", t, other));
      drain("after");
    end
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("held_polls=%0d ", held_polls);
  endtask

  // a read that looks up after a snoop of its region has the snooper in its set and is never replayed
  task automatic test_snoop_then_read();
    int delta;
    int after;
    delta = -1;
    after = 0;
    setup_system(3);
    ev_on = 1;
    steady_links(20);
    snp_delay_max = 0;
    for (int t = 0; t < 16; t++) begin
      region_t region;
      line_t y;
      longint start;
      ev_t first;
      ev_t last;
      int count;
      region = region_at(1, 220 + t);
      y = line_at(region, 2);
      read_line(0, line_at(region, 0), 0, GRANT_E);
      drain("learn");
      expect_entry(0, line_at(region, 0), RS_PRV, 0);
      start = cycle;
      push_read(2, line_at(region, 1), t % 2);
      if (delta < 0) begin
        // first pass measures the path from the read of s2 to its serialization at home 1
        wait_filled(2, line_at(region, 1), start);
        delta = int'(find_event(EV_SER, 2, line_at(region, 1), -1, start).cycle - start);
        drain("calibration");
        continue;
      end

      // s0 reads around the time the snoop reaches it
      wait_cycles(delta + 14 + t);
      push_read(0, y, t % 3 == 0);
      wait_filled(2, line_at(region, 1), start);
      wait_filled(0, y, start);
      drain("trial");
      sers_of(0, y, start, first, last, count);
      if (count != 0 && first.sset[2]) begin
        after++;
        if (count_events(EV_REQ, 0, y, 1, start) != 0 || count != 1)
          error($sformatf("trial %0d: read of line=%h snooped s2 at its lookup and was replayed", t, y));
      end
      classify_race(0, 2, y, line_at(region, 1), 20, start, $sformatf("offset %0d", t));
      system_checks++;
    end
    test_counts = $sformatf("delta=%0d after_snoop=%0d replayed=%0d apart=%0d ", delta, after, race_replayed,
                            race_apart);
    if (after == 0) error("no read looked up after the snoop of its region");
  endtask

`undef AEG_SYS_LINKS
`undef AEG_SYS_GET
