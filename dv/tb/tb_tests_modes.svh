  // registers, link errors and run-time modes

  localparam logic [11:0] ADDR_MODE_SHADOW = 12'h008;
  localparam logic [11:0] ADDR_MODE_ACTIVE = 12'h00C;
  localparam logic [11:0] ADDR_APPLY = 12'h010;
  localparam logic [11:0] ADDR_REQ_EN = 12'h018;
  localparam logic [11:0] ADDR_LEAVE = 12'h01C;
  localparam logic [11:0] ADDR_ERR_STATUS = 12'h020;
  localparam logic [11:0] ADDR_ERR_INFO = 12'h024;
  localparam logic [11:0] ADDR_COUNTERS = 12'h100;

  localparam logic [31:0] HOME_RESET = 32'h0000_E40C;
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_APPLY_PENDING = 1;
  localparam int STATUS_SWEEP_BUSY = 3;

  localparam int ERR_FLIT = 0;
  localparam int ERR_CREDIT = 1;

  int reg_checks = 0;

  // apb access with its own strobes, no strobes on reads
  task automatic apb_strobed(int s, bit write, logic [11:0] addr, logic [31:0] wdata,
                             logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    psel[s] <= 1'b1;
    penable[s] <= 1'b0;
    pwrite[s] <= write;
    paddr[s] <= addr;
    pwdata[s] <= wdata;
    pstrb[s] <= write ? strb : 4'h0;
    @(posedge sock_clk[0]);
    penable[s] <= 1'b1;
    @(posedge sock_clk[0]);
    if (!pready[s]) begin
      int waits;
      error($sformatf("s%0d apb access to %h inserted a wait state", s, addr));
      waits = 0;
      while (!pready[s] && waits < 16) begin
        @(posedge sock_clk[0]);
        waits++;
      end
    end
    rdata = prdata[s];
    slverr = pslverr[s];
    psel[s] <= 1'b0;
    penable[s] <= 1'b0;
  endtask

  task automatic reg_expect(int s, logic [11:0] addr, logic [31:0] mask, logic [31:0] value,
                            string what);
    logic [31:0] data;
    bit slverr;
    apb_strobed(s, 0, addr, 32'd0, 4'h0, data, slverr);
    reg_checks++;
    if (slverr) error($sformatf("s%0d %s: read of %h answered pslverr", s, what, addr));
    else if ((data & mask) !== (value & mask))
      error($sformatf("s%0d %s: read of %h gave %h, expected %h under mask %h", s, what, addr, data,
                      value, mask));
  endtask

  task automatic reg_write_ok(int s, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                              logic [31:0] expect_value, string what);
    logic [31:0] rdata;
    bit slverr;
    apb_strobed(s, 1, addr, data, strb, rdata, slverr);
    if (slverr)
      error($sformatf("s%0d %s: write %h strobes %b to %h answered pslverr", s, what, data, strb, addr));
    reg_expect(s, addr, 32'hffff_ffff, expect_value, what);
  endtask

  // every readable register, APPLY being write-only
  task automatic reg_snapshot(int s, output logic [31:0] values[12]);
    for (int i = 0; i < 12; i++) begin
      bit slverr;
      values[i] = '0;
      if (12'(4 * i) == ADDR_APPLY) continue;
      apb_strobed(s, 0, 12'(4 * i), 32'd0, 4'h0, values[i], slverr);
    end
  endtask

  // pslverr, and no register changed
  task automatic reg_write_refused(int s, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                                   string what);
    logic [31:0] earlier[12];
    logic [31:0] later[12];
    logic [31:0] rdata;
    bit slverr;
    reg_snapshot(s, earlier);
    apb_strobed(s, 1, addr, data, strb, rdata, slverr);
    reg_checks++;
    if (!slverr)
      error($sformatf("s%0d %s: write %h strobes %b to %h answered without pslverr", s, what, data,
                      strb, addr));
    reg_snapshot(s, later);
    for (int i = 0; i < 12; i++)
      if (later[i] !== earlier[i])
        error($sformatf("s%0d %s: register %h changed from %h to %h", s, what, 12'(4 * i), earlier[i],
                        later[i]));
  endtask

  function automatic logic [31:0] mode_value(bit filter_en, logic [7:0] way_mask, logic [3:0] members);
    return {12'd0, members, way_mask, 7'd0, filter_en};
  endfunction

  function automatic logic [3:0] members_now();
    return 4'((1 << sock_count) - 1);
  endfunction

  // reset values, read before the filter walk ends, then the values after it
  task automatic check_reset_values(int s, bit walk_done);
    logic [31:0] mode;
    mode = mode_value(1, 8'hff, members_now());
    reg_expect(s, REG_ID, 32'hffff_ffff, ID_VALUE, "ID reset");
    reg_expect(s, REG_HOME, 32'hffff_ffff, HOME_RESET, "HOME reset");
    reg_expect(s, ADDR_MODE_SHADOW, 32'hffff_ffff, mode, "MODE_SHADOW reset");
    reg_expect(s, ADDR_MODE_ACTIVE, 32'hffff_ffff, mode, "MODE_ACTIVE reset");
    reg_expect(s, ADDR_REQ_EN, 32'hffff_ffff, 32'd1, "REQ_EN reset");
    reg_expect(s, ADDR_LEAVE, 32'hffff_ffff, 32'd0, "LEAVE reset");
    reg_expect(s, ADDR_ERR_STATUS, 32'hffff_ffff, 32'd0, "ERR_STATUS reset");
    reg_expect(s, ADDR_ERR_INFO, 32'hffff_ffff, 32'd0, "ERR_INFO reset");
    reg_expect(s, REG_IRQ_EN, 32'hffff_ffff, 32'd0, "IRQ_EN reset");
    // the previous epoch has no tracker, so PREV_EPOCH_DRAINED reads 1 from reset on
    if (walk_done) begin
      reg_expect(s, REG_STATUS, 32'hffff_ffff, 32'h5, "STATUS after the walk");
    end else begin
      reg_expect(s, REG_STATUS, 32'hffff_ffff, 32'h4, "STATUS reset");
      reg_expect(s, REG_LINK_STATUS, 32'hffff_ffff, 32'd0, "LINK_STATUS reset");
      reg_expect(s, ADDR_COUNTERS, 32'hffff_ffff, 32'd0, "first counter reset");
    end
    if (irq[s] !== 1'b0) error($sformatf("s%0d irq high after reset", s));
  endtask

  task automatic check_rw_fields(int s);
    int bad_shifts[4] = '{0, 11, 47, 63};
    logic [11:0] unmapped[4] = '{12'h030, 12'h034, 12'h080, 12'h0fc};
    logic [31:0] mode;
    logic [31:0] shifted;
    mode = mode_value(1, 8'hff, members_now());

    // HOME, one byte at a time
    reg_write_ok(s, REG_HOME, 32'hffff_ff0d, 4'b0001, 32'h0000_e40d, "HOME.SHIFT byte");
    reg_write_ok(s, REG_HOME, 32'h0000_1b2f, 4'b0010, 32'h0000_1b0d, "HOME.MAP byte");
    foreach (bad_shifts[i]) begin
      int shift;
      shift = bad_shifts[i];
      reg_write_refused(s, REG_HOME, {16'd0, 8'h1b, 2'b00, 6'(shift)}, 4'hf,
                        $sformatf("HOME.SHIFT=%0d", shift));
    end
    reg_write_ok(s, REG_HOME, 32'h0000_1b2e, 4'hf, 32'h0000_1b2e, "HOME.SHIFT=46");
    reg_write_ok(s, REG_HOME, 32'h0000_e40c, 4'hf, HOME_RESET, "HOME.SHIFT=12");

    // MODE_SHADOW, staged only, so MODE_ACTIVE keeps its value
    shifted = mode;
    shifted[15:8] = 8'h0f;
    reg_write_ok(s, ADDR_MODE_SHADOW, 32'h0000_0f00, 4'b0010, shifted, "MODE_SHADOW.WAY_MASK byte");
    shifted[0] = 1'b0;
    reg_write_ok(s, ADDR_MODE_SHADOW, 32'h0000_0000, 4'b0001, shifted, "MODE_SHADOW.FILTER_EN byte");
    shifted[19:16] = members_now() & ~4'(1 << ((s + 1) % sock_count));
    reg_write_ok(s, ADDR_MODE_SHADOW, {12'd0, shifted[19:16], 16'd0}, 4'b0100, shifted,
                 "MODE_SHADOW.MEMBERS byte");
    reg_write_refused(s, ADDR_MODE_SHADOW, mode_value(1, 8'h00, members_now()), 4'hf,
                      "MODE_SHADOW.WAY_MASK=0");
    reg_write_refused(s, ADDR_MODE_SHADOW, 32'h0000_0000, 4'b0010, "MODE_SHADOW.WAY_MASK byte 0");
    reg_write_ok(s, ADDR_MODE_SHADOW, mode, 4'hf, mode, "MODE_SHADOW restored");
    reg_expect(s, ADDR_MODE_ACTIVE, 32'hffff_ffff, mode, "MODE_ACTIVE after shadow writes");

    // single-bit registers
    reg_write_ok(s, ADDR_REQ_EN, 32'h0000_0000, 4'b0000, 32'd1, "REQ_EN no strobes");
    reg_write_ok(s, ADDR_REQ_EN, 32'h0000_0000, 4'hf, 32'd0, "REQ_EN=0");
    reg_write_ok(s, ADDR_REQ_EN, 32'h0000_0001, 4'b0001, 32'd1, "REQ_EN=1");
    reg_write_ok(s, ADDR_LEAVE, 32'h0000_0000, 4'hf, 32'd0, "LEAVE=0");
    reg_write_ok(s, REG_IRQ_EN, 32'h0000_000a, 4'b0001, 32'h0000_000a, "IRQ_EN byte");
    reg_write_ok(s, REG_IRQ_EN, 32'h0000_0005, 4'b0010, 32'h0000_000a, "IRQ_EN other byte");
    if (irq[s] !== 1'b0) error($sformatf("s%0d irq high with ERR_STATUS clear", s));
    reg_write_ok(s, REG_IRQ_EN, 32'h0000_0000, 4'hf, 32'd0, "IRQ_EN=0");
    reg_write_ok(s, ADDR_ERR_STATUS, 32'h0000_000f, 4'hf, 32'd0, "ERR_STATUS clear when clear");

    // read-only registers
    reg_write_refused(s, REG_ID, 32'h0, 4'hf, "write to ID");
    reg_write_refused(s, ADDR_MODE_ACTIVE, 32'h0000_0f00, 4'hf, "write to MODE_ACTIVE");
    reg_write_refused(s, REG_STATUS, 32'hffff_ffff, 4'hf, "write to STATUS");
    reg_write_refused(s, ADDR_ERR_INFO, 32'hffff_ffff, 4'hf, "write to ERR_INFO");
    reg_write_refused(s, REG_LINK_STATUS, 32'h0, 4'hf, "write to LINK_STATUS");
    reg_write_refused(s, ADDR_COUNTERS, 32'hffff_ffff, 4'hf, "write to the first counter");

    // unmapped addresses
    foreach (unmapped[i]) begin
      logic [11:0] addr;
      logic [31:0] data;
      bit slverr;
      addr = unmapped[i];
      apb_strobed(s, 0, addr, 32'd0, 4'h0, data, slverr);
      if (!slverr) error($sformatf("s%0d read of unmapped %h answered without pslverr", s, addr));
      reg_write_refused(s, addr, 32'hffff_ffff, 4'hf, $sformatf("write to unmapped %h", addr));
    end
  endtask

  task automatic test_regs();
    logic [7:0] map;
    int count;
    line_t held_back;
    count = 3;
    sock_count = count;
    num_socks = count;
    home_shift = 12;
    ev_on = 1;
    for (int i = 0; i < 4; i++) begin
      home_map[i] = i % count;
      map[2*i+:2] = 2'(i % count);
    end
    reset_system();
    // a transfer can complete from the third edge after reset
    wait_cycles(1);
    for (int s = 0; s < count; s++) check_reset_values(s, 0);
    wait_init();
    wait_links();
    for (int s = 0; s < count; s++) begin
      check_reset_values(s, 1);
      reg_expect(s, REG_LINK_STATUS, 32'hffff_ffff, 32'(3'((1 << (count - 1)) - 1)),
                 "LINK_STATUS with every member up");
    end
    for (int s = 0; s < count; s++) check_rw_fields(s);
    for (int s = 0; s < count; s++) apb_write(s, REG_HOME, {16'd0, map, 8'd12});

    // REQ_EN low holds a read back
    held_back = line_at(region_at(0, 70), 5);
    apb_write(0, ADDR_REQ_EN, 32'd0);
    push_read(0, held_back, 0);
    wait_cycles(400);
    if (count_events(EV_LLC_REQ, 0, held_back) != 0 || state_of(0, held_back) != ST_I)
      error("read accepted on llc_req with REQ_EN clear");
    apb_write(0, ADDR_REQ_EN, 32'd1);
    wait_filled(0, held_back, 0);
    for (int s = 0; s < count; s++) read_line(s, line_at(region_at((s + 1) % count, 71 + s), s), 1, GRANT_E);
    drain("reads");

    // counters are readable and refuse writes
    for (int s = 0; s < count; s++) begin
      logic [31:0] data;
      apb_read(s, ADDR_COUNTERS, data);
      reg_write_refused(s, ADDR_COUNTERS, 32'h0, 4'hf, "write to the first counter after traffic");
    end
    test_counts = $sformatf("register_checks=%0d ", reg_checks);
    require(reg_checks > 0, "register checks");
  endtask

  // link error injection on the receive side of a bridge port
  function automatic void inject_flit(int s, int port, logic [255:0] flit);
    case ({2'(s), 2'(port)})
      4'b0000: g_from[1].g_port[0].u_link.inject_q.push_back(flit);
      4'b0100: g_from[0].g_port[0].u_link.inject_q.push_back(flit);
      default: error($sformatf("no injection path to s%0d port %0d", s, port));
    endcase
  endfunction

  function automatic int injected_on(int s, int port);
    case ({2'(s), 2'(port)})
      4'b0000: return g_from[1].g_port[0].u_link.injected;
      4'b0100: return g_from[0].g_port[0].u_link.injected;
      default: return 0;
    endcase
  endfunction

  function automatic int inject_pending(int s, int port);
    case ({2'(s), 2'(port)})
      4'b0000: return g_from[1].g_port[0].u_link.inject_q.size();
      4'b0100: return g_from[0].g_port[0].u_link.inject_q.size();
      default: return 0;
    endcase
  endfunction

  function automatic logic [255:0] flit_of_type(logic [1:0] kind);
    logic [255:0] flit;
    flit = '0;
    flit[1:0] = kind;
    flit[40:9] = 32'hdead_0001;
    return flit;
  endfunction

  function automatic logic [255:0] flit_with_opcode(logic [3:0] opc, line_t addr);
    logic [255:0] flit;
    flit = '0;
    flit[1:0] = 2'd1;
    flit[2] = 1'b1;
    flit[6:3] = opc;
    flit[48:7] = addr;
    return flit;
  endfunction

  // credit returns: 0 read, 1 writeback, 2 snoop
  function automatic logic [255:0] flit_with_credit(int kind, int count);
    logic [255:0] flit;
    flit = '0;
    flit[1:0] = 2'd1;
    flit[242+3*kind+:3] = 3'(count);
    return flit;
  endfunction

  task automatic inject_and_wait(int s, int port, logic [255:0] flit);
    longint start;
    inject_flit(s, port, flit);
    start = cycle;
    while (inject_pending(s, port) != 0 && cycle - start < 5000) @(posedge sock_clk[0]);
    if (inject_pending(s, port) != 0) error($sformatf("injected flit never reached s%0d port %0d", s, port));
    wait_cycles(30);
  endtask

  task automatic expect_errors(int s, logic [3:0] bits, string what);
    reg_expect(s, ADDR_ERR_STATUS, 32'hffff_ffff, 32'(bits), what);
  endtask

  task automatic expect_irq(int s, bit level, string what);
    wait_cycles(2);
    if (irq[s] !== level) error($sformatf("s%0d %s: irq %b, expected %b", s, what, irq[s], level));
  endtask

  task automatic expect_err_info(int s, int port, int code, string what);
    reg_expect(s, ADDR_ERR_INFO, 32'h0000_03c3, {22'd0, 4'(code), 4'd0, 2'(port)}, what);
  endtask

  task automatic test_link_errors();
    logic [3:0] enables[8] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b1100, 4'b0011, 4'b0000, 4'b1111};
    logic [31:0] first_info;
    line_t addr;
    int expected_injections;
    setup_system(2);
    build_pools(2);
    random_phase(2, 300, "before errors");
    expected_injections = 0;
    for (int s = 0; s < 2; s++) begin
      expect_errors(s, 4'b0000, "ERR_STATUS after clean traffic");
      expect_irq(s, 0, "clean traffic");
    end

    // three errors, the first one captured
    inject_and_wait(0, 0, flit_of_type(2'd3));
    expect_errors(0, 4'b0001, "reserved flit type");
    expect_err_info(0, 0, ERR_FLIT, "ERR_INFO of a reserved flit type");
    expect_irq(0, 0, "error with IRQ_EN clear");
    apb_read(0, ADDR_ERR_INFO, first_info);
    addr = line_at(region_at(1, 90), 17);
    inject_and_wait(0, 0, flit_with_opcode(4'd8, addr));
    expect_errors(0, 4'b0001, "reserved opcode after a reserved type");
    reg_expect(0, ADDR_ERR_INFO, 32'hffff_ffff, first_info, "ERR_INFO keeps the first error");
    inject_and_wait(0, 0, flit_with_credit(0, 7));
    expect_errors(0, 4'b0011, "read credit return above the grant");
    reg_expect(0, ADDR_ERR_INFO, 32'hffff_ffff, first_info, "ERR_INFO keeps the first error");
    expected_injections += 3;

    // irq is ERR_STATUS & IRQ_EN
    foreach (enables[i]) begin
      logic [3:0] enable;
      enable = enables[i];
      apb_write(0, REG_IRQ_EN, 32'(enable));
      expect_irq(0, |(enable & 4'b0011), $sformatf("IRQ_EN=%b with FLIT and CREDIT set", enable));
    end

    // write 1 to clear
    apb_write(0, ADDR_ERR_STATUS, 32'h1);
    expect_errors(0, 4'b0010, "FLIT cleared");
    expect_irq(0, 1, "CREDIT still set");
    apb_write(0, ADDR_ERR_STATUS, 32'hc);
    expect_errors(0, 4'b0010, "clear of bits that are not set");
    apb_write(0, ADDR_ERR_STATUS, 32'h2);
    expect_errors(0, 4'b0000, "CREDIT cleared");
    expect_irq(0, 0, "ERR_STATUS clear");

    // each error alone, captured after the clear
    addr = line_at(region_at(1, 91), 42);
    inject_and_wait(0, 0, flit_with_opcode(4'd12, addr));
    expect_errors(0, 4'b0001, "reserved opcode 12");
    reg_expect(0, ADDR_ERR_INFO, 32'hffff_ffff, {addr[21:0], 4'(ERR_FLIT), 4'd12, 2'd0},
               "ERR_INFO of a reserved opcode");
    expect_irq(0, 1, "reserved opcode");
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    expect_irq(0, 0, "cleared");
    inject_and_wait(0, 0, flit_with_credit(2, 7));
    expect_errors(0, 4'b0010, "snoop credit return above the grant");
    expect_err_info(0, 0, ERR_CREDIT, "ERR_INFO of a snoop credit overflow");
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    inject_and_wait(0, 0, flit_with_credit(1, 7));
    expect_errors(0, 4'b0010, "writeback credit return above the grant");
    expect_err_info(0, 0, ERR_CREDIT, "ERR_INFO of a writeback credit overflow");
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    inject_and_wait(0, 0, flit_of_type(2'd0));
    expect_errors(0, 4'b0001, "flit type 0");
    expect_err_info(0, 0, ERR_FLIT, "ERR_INFO of flit type 0");
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    expect_irq(0, 0, "cleared");
    expected_injections += 4;
    expect_errors(1, 4'b0000, "other bridge");
    expect_irq(1, 0, "other bridge");

    // malformed flits between the flits of live traffic
    for (int s = 0; s < 2; s++) begin
      random_left[s] = 400;
      random_on[s] = 1;
    end
    llc_capacity = 32;
    conflict_pct = 30;
    for (int k = 0; k < 6; k++) begin
      wait_cycles(rnd_range(100, 400));
      if (k % 2 == 0) inject_flit(0, 0, flit_of_type(2'(3 * (k % 4 == 0))));
      else inject_flit(0, 0, flit_with_opcode(4'(12 + k / 2), line_at(region_at(0, 92), k)));
      expected_injections++;
    end
    while (random_left[0] > 0 || random_left[1] > 0) @(posedge sock_clk[0]);
    for (int s = 0; s < 2; s++) random_on[s] = 0;
    drain("errors under traffic");
    check_inclusion("errors under traffic");
    check_swmr_all();
    expect_errors(0, 4'b0001, "flit errors under traffic");
    expect_err_info(0, 0, ERR_FLIT, "ERR_INFO under traffic");
    expect_irq(0, 1, "flit errors under traffic");
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    expect_irq(0, 0, "cleared");
    expect_errors(1, 4'b0000, "other bridge");

    random_phase(2, 300, "after errors");
    for (int s = 0; s < 2; s++) expect_errors(s, 4'b0000, "ERR_STATUS after clean traffic");
    check_memory(1);
    flush_all();
    check_memory(0);
    if (injected_on(0, 0) != expected_injections)
      error($sformatf("%0d flits injected, expected %0d", injected_on(0, 0), expected_injections));
    test_counts = $sformatf("injected=%0d ", injected_on(0, 0));
  endtask

  // run-time modes

  task automatic traffic_begin(int count, int per_socket);
    llc_capacity = 32;
    conflict_pct = 30;
    rsp_ready_pct = 60;
    snp_ready_pct = 60;
    mem_ready_pct = 60;
    for (int s = 0; s < count; s++) begin
      random_left[s] = per_socket;
      random_on[s] = 1;
    end
  endtask

  task automatic traffic_end(int count, string where);
    bit running;
    do begin
      @(posedge sock_clk[0]);
      running = 0;
      for (int s = 0; s < count; s++) if (random_left[s] > 0) running = 1;
    end while (running);
    for (int s = 0; s < count; s++) random_on[s] = 0;
    drain(where);
    check_inclusion(where);
    check_swmr_all();
  endtask

  task automatic wait_traffic_left(int count, int left);
    bit waiting;
    do begin
      @(posedge sock_clk[0]);
      waiting = 0;
      for (int s = 0; s < count; s++) if (random_left[s] > left) waiting = 1;
    end while (waiting);
  endtask

  int apply_pending_seen = 0;
  int sweeps_seen = 0;

  // APPLY, then poll until MODE_ACTIVE holds the shadow with the epoch flipped
  task automatic mode_apply(int s, logic [31:0] shadow, bit expect_sweep, output longint seen_at);
    logic [31:0] earlier;
    logic [31:0] active;
    logic [31:0] status;
    longint start;
    bit flipped;
    bit pending;
    bit swept;
    apb_read(s, ADDR_MODE_ACTIVE, earlier);
    apb_write(s, ADDR_MODE_SHADOW, shadow);
    apb_write(s, ADDR_APPLY, 32'd1);
    start = cycle;
    flipped = 0;
    pending = 0;
    swept = 0;
    seen_at = -1;
    while (!flipped && cycle - start < 100_000) begin
      apb_read(s, REG_STATUS, status);
      apb_read(s, ADDR_MODE_ACTIVE, active);
      if (status[STATUS_APPLY_PENDING]) pending = 1;
      if (status[STATUS_SWEEP_BUSY]) swept = 1;
      if (active[31] != earlier[31]) begin
        flipped = 1;
        seen_at = cycle;
      end else if (active[19:0] != earlier[19:0]) begin
        error($sformatf("s%0d MODE_ACTIVE %h changed without an epoch flip", s, active));
        break;
      end
    end
    if (!flipped) begin
      error($sformatf("s%0d MODE_ACTIVE never flipped its epoch after APPLY of %h", s, shadow));
      return;
    end
    if (active !== {~earlier[31], 11'd0, shadow[19:16], shadow[15:8], 7'd0, shadow[0]})
      error($sformatf("s%0d MODE_ACTIVE %h after APPLY of %h from %h", s, active, shadow, earlier));
    reg_expect(s, REG_STATUS, 32'h0000_0002, 32'd0, "APPLY_PENDING after the flip");
    reg_expect(s, ADDR_MODE_SHADOW, 32'hffff_ffff, shadow, "MODE_SHADOW after the flip");
    if (pending) apply_pending_seen++;
    if (!expect_sweep) return;

    // a reduction sweeps every set, at least one op per set
    start = cycle;
    do begin
      apb_read(s, REG_STATUS, status);
      if (status[STATUS_SWEEP_BUSY]) swept = 1;
    end while ((status[STATUS_SWEEP_BUSY] && cycle - start < 400_000) || (!swept && cycle - start < 64));
    if (!swept) error($sformatf("s%0d STATUS never showed the sweep of way mask %h", s, shadow[15:8]));
    else if (status[STATUS_SWEEP_BUSY]) error($sformatf("s%0d sweep of way mask %h never finished", s, shadow[15:8]));
    else sweeps_seen++;
  endtask

  // valid entries per way of one bridge's filter
  task automatic ways_in_use(int s, output int per_way[8]);
    for (int w = 0; w < 8; w++) per_way[w] = 0;
    for (int bank = 0; bank < 4; bank++) begin
      for (int set = 0; set < 256; set++) begin
        logic [767:0] row;
        row = row_of(s, bank, set);
        for (int w = 0; w < 8; w++) if (row[95*w+93+:2] != RS_INV) per_way[w]++;
      end
    end
  endtask

  task automatic check_ways(int count, logic [7:0] mask, string where);
    for (int s = 0; s < count; s++) begin
      int per_way[8];
      int kept;
      ways_in_use(s, per_way);
      kept = 0;
      for (int w = 0; w < 8; w++) begin
        if (mask[w]) kept += per_way[w];
        else if (per_way[w] != 0)
          error($sformatf("%s: s%0d holds %0d valid entries in way %0d outside mask %b", where, s,
                          per_way[w], w, mask));
      end
      if (kept == 0) error($sformatf("%s: s%0d holds no valid entry at all", where, s));
    end
  endtask

  // valid ways of the set of a region at one bridge
  function automatic logic [7:0] set_ways(int s, region_t region);
    logic [767:0] row;
    logic [7:0] valid;
    row = row_of(s, int'(region[1:0]), int'(region[9:2]));
    for (int w = 0; w < 8; w++) valid[w] = row[95*w+93+:2] != RS_INV;
    return valid;
  endfunction

  // reads of n new regions of one set at socket s, with a store to each
  task automatic fill_set_regions(int s, region_t base, int n);
    for (int k = 0; k < n; k++) begin
      line_t addr;
      addr = line_at(base + 36'(k << 10), k);
      read_line(s, addr, 1, GRANT_E);
      store_line(s, addr);
    end
    drain("set fill");
  endtask

  task automatic apply_all(int count, logic [7:0] way_mask, bit filter_en, bit expect_sweep);
    longint seen_at[4];
    fork
      if (count > 0) mode_apply(0, mode_value(filter_en, way_mask, members_now()), expect_sweep, seen_at[0]);
      if (count > 1) mode_apply(1, mode_value(filter_en, way_mask, members_now()), expect_sweep, seen_at[1]);
      if (count > 2) mode_apply(2, mode_value(filter_en, way_mask, members_now()), expect_sweep, seen_at[2]);
      if (count > 3) mode_apply(3, mode_value(filter_en, way_mask, members_now()), expect_sweep, seen_at[3]);
    join
  endtask

  task automatic test_way_mask_reduce();
    logic [7:0] valid;
    int count;
    count = 2;
    setup_system(count);
    build_pools(count);
    fill_set_regions(0, region_at(1, 120), 8);
    fill_set_regions(1, region_at(0, 121), 8);
    if (set_ways(0, region_at(1, 120)) != 8'hff) error("s0 set fill left a way unused");

    // 0xFF to 0x0F under traffic
    traffic_begin(count, 1000);
    wait_traffic_left(count, 700);
    apply_all(count, 8'h0f, 1, 1);
    traffic_end(count, "way mask 0x0f");
    check_ways(count, 8'h0f, "after the sweep to 0x0f");
    check_memory(1);
    fill_set_regions(0, region_at(1, 122), 6);
    valid = set_ways(0, region_at(1, 122));
    if (valid != 8'h0f) error($sformatf("six regions of one set under mask 0x0f left ways %b", valid));
    check_inclusion("six regions under 0x0f");

    // back to 0xFF, usable at once
    apply_all(count, 8'hff, 1, 0);
    fill_set_regions(0, region_at(1, 123), 8);
    valid = set_ways(0, region_at(1, 123));
    if (valid != 8'hff) error($sformatf("eight regions of one set under mask 0xff left ways %b", valid));
    traffic_begin(count, 300);
    traffic_end(count, "way mask 0xff");

    // a single way
    traffic_begin(count, 800);
    wait_traffic_left(count, 600);
    apply_all(count, 8'h20, 1, 1);
    traffic_end(count, "way mask 0x20");
    check_ways(count, 8'h20, "after the sweep to 0x20");
    fill_set_regions(0, region_at(1, 124), 3);
    valid = set_ways(0, region_at(1, 124));
    if (valid != 8'h20) error($sformatf("three regions of one set under mask 0x20 left ways %b", valid));
    check_inclusion("single way");
    check_memory(1);

    apply_all(count, 8'hff, 1, 0);
    traffic_begin(count, 300);
    traffic_end(count, "restored");
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("sweeps=%0d ", sweeps_seen);
    if (sweeps_seen != 2 * count) error($sformatf("%0d sweeps seen, expected %0d", sweeps_seen, 2 * count));
    require(backinv > 0, "back-invalidations");
  endtask

  // serializations of reads accepted on llc_req after cycle from and serialized before cycle limit
  task automatic sets_between(int s, longint from, longint limit, output int broadcast,
                              output int filtered);
    broadcast = 0;
    filtered = 0;
    foreach (ev_log[i]) begin
      longint accepted;
      if (ev_log[i].kind != EV_SER || ev_log[i].sock != s) continue;
      if (ev_log[i].cycle >= limit) continue;
      accepted = -1;
      for (int j = i - 1; j >= 0; j--) begin
        if (ev_log[j].kind == EV_LLC_REQ && ev_log[j].sock == s && ev_log[j].addr == ev_log[i].addr) begin
          accepted = ev_log[j].cycle;
          break;
        end
      end
      if (accepted <= from) continue;
      if (ev_log[i].sset == others(s)) broadcast++;
      else filtered++;
    end
  endtask

  task automatic test_filter_toggle();
    int count;
    longint off_at[4];
    longint back_at[4];
    longint on_at[4];
    int broadcast_total;
    int filtered_after;
    count = 3;
    setup_system(count);
    build_pools(count);
    ev_on = 1;
    traffic_begin(count, 1500);
    wait_traffic_left(count, 1300);

    // broadcast
    for (int s = 0; s < count; s++) mode_apply(s, mode_value(0, 8'hff, members_now()), 0, off_at[s]);
    wait_traffic_left(count, 800);
    for (int s = 0; s < count; s++) begin
      back_at[s] = cycle;
      mode_apply(s, mode_value(1, 8'hff, members_now()), 0, on_at[s]);
    end
    wait_traffic_left(count, 500);

    // a second APPLY right behind the first waits for the first epoch to drain
    for (int s = 0; s < count; s++) begin
      longint flip_at;
      mode_apply(s, mode_value(0, 8'hff, members_now()), 0, flip_at);
      mode_apply(s, mode_value(1, 8'hff, members_now()), 0, flip_at);
    end
    traffic_end(count, "filter toggled");
    check_memory(1);

    broadcast_total = 0;
    filtered_after = 0;
    for (int s = 0; s < count; s++) begin
      int broadcast;
      int filtered;
      if (off_at[s] < 0 || on_at[s] < 0) continue;
      sets_between(s, off_at[s], back_at[s], broadcast, filtered);
      if (filtered != 0)
        error($sformatf("s%0d: %0d reads in broadcast mode serialized with a snoop set other than %b",
                        s, filtered, others(s)));
      broadcast_total += broadcast;
      sets_between(s, on_at[s], 64'h7fff_ffff_ffff, broadcast, filtered);
      filtered_after += filtered;
    end
    for (int s = 0; s < count; s++) reg_expect(s, ADDR_MODE_ACTIVE, 32'h7fff_ffff, mode_value(1, 8'hff, members_now()), "final mode");
    flush_all();
    check_memory(0);
    test_counts = $sformatf("broadcast_reads=%0d filtered_reads_after=%0d pending_applies=%0d ",
                            broadcast_total, filtered_after, apply_pending_seen);
    if (broadcast_total == 0) error("no read was serialized in broadcast mode");
    if (filtered_after == 0) error("no read snooped less than every other socket after the filter came back");
    if (apply_pending_seen == 0) error("no APPLY waited for the previous epoch to drain");
  endtask
