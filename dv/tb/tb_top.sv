module tb_top;

  import aeg_ref_pkg::*;

  localparam int SOCKS = 4;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_HOME = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_EN = 12'h028;
  localparam logic [11:0] REG_LINK_STATUS = 12'h02C;
  localparam logic [31:0] ID_VALUE = 32'hAE65_0100;

  localparam int ANY = -1;
  localparam int GRANT_S = 1;
  localparam int GRANT_E = 2;

  localparam bit [1:0] RS_INV = 2'd0;
  localparam bit [1:0] RS_SHD = 2'd2;
  localparam bit [1:0] RS_PRV = 2'd3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // counted on the falling edge so every model sees one value per cycle
  always @(negedge clk) cycle++;

  string test_name = "random_2s";
  int unsigned seed_value = 1;
  longint max_cycles = 3_000_000;
  // every socket starts in use so that each reset sees the falling edge at time 1,
  // which a two-state start value of 0 would otherwise hide
  int sock_count = SOCKS;

  // apb masters, one per socket
  logic psel[SOCKS];
  logic penable[SOCKS];
  logic pwrite[SOCKS];
  logic [11:0] paddr[SOCKS];
  logic [31:0] pwdata[SOCKS];
  logic [3:0] pstrb[SOCKS];
  wire pready[SOCKS];
  wire [31:0] prdata[SOCKS];
  wire pslverr[SOCKS];
  wire irq[SOCKS];

  // links, indexed by socket and port
  wire link_tx_valid[SOCKS][3];
  wire link_tx_ready[SOCKS][3];
  wire [255:0] link_tx_flit[SOCKS][3];
  wire link_rx_valid[SOCKS][3];
  wire link_rx_ready[SOCKS][3];
  wire [255:0] link_rx_flit[SOCKS][3];
  wire link_busy[SOCKS][3];
  bit link_hold[SOCKS][3] = '{default: 0};

  wire sock_busy[SOCKS];
  logic sock_clk[SOCKS];
  logic sock_rst_n[SOCKS];
  bit lone_reset[SOCKS] = '{default: 0};

  // latency probe on socket 0
  longint probe_accept_cycle = -1;
  longint probe_mem_cycle = -1;
  line_t probe_mem_addr;
  bit probe_armed = 0;

  for (genvar s = 0; s < SOCKS; s++) begin : g_sock
    wire [2:0] lnk_tx_valid;
    wire [767:0] lnk_tx_flit;
    wire [2:0] lnk_rx_ready;

    assign sock_clk[s] = (s < sock_count) ? clk : 1'b0;
    assign sock_rst_n[s] = (s < sock_count) ? rst_n && !lone_reset[s] : 1'b0;

    for (genvar k = 0; k < 3; k++) begin : g_port
      assign link_tx_valid[s][k] = lnk_tx_valid[k];
      assign link_tx_flit[s][k] = lnk_tx_flit[256*k+:256];
      assign link_rx_ready[s][k] = lnk_rx_ready[k];
    end

    aeg_tb_sock #(
        .SOCK(s)
    ) u_sock (
        .clk(sock_clk[s]),
        .rst_n(sock_rst_n[s]),
        .socket_present(4'((1 << sock_count) - 1)),
        .lnk_tx_valid(lnk_tx_valid),
        .lnk_tx_ready({link_tx_ready[s][2], link_tx_ready[s][1], link_tx_ready[s][0]}),
        .lnk_tx_flit(lnk_tx_flit),
        .lnk_rx_valid({link_rx_valid[s][2], link_rx_valid[s][1], link_rx_valid[s][0]}),
        .lnk_rx_ready(lnk_rx_ready),
        .lnk_rx_flit({link_rx_flit[s][2], link_rx_flit[s][1], link_rx_flit[s][0]}),
        .psel(psel[s]),
        .penable(penable[s]),
        .pwrite(pwrite[s]),
        .paddr(paddr[s]),
        .pwdata(pwdata[s]),
        .pstrb(pstrb[s]),
        .pready(pready[s]),
        .prdata(prdata[s]),
        .pslverr(pslverr[s]),
        .irq(irq[s]),
        .busy(sock_busy[s])
    );
  end

  // link models between every pair, port k naming the k-th other socket
  for (genvar a = 0; a < SOCKS; a++) begin : g_from
    for (genvar k = 0; k < 3; k++) begin : g_port
      localparam int B = (k < a) ? k : k + 1;
      localparam int PB = (a < B) ? a : a - 1;
      aeg_tb_link #(
          .SRC(a),
          .DST(B)
      ) u_link (
          .clk(sock_clk[a]),
          .rst_n(rst_n),
          .active(a < sock_count && B < sock_count),
          .hold(link_hold[a][k]),
          .tx_valid(link_tx_valid[a][k]),
          .tx_ready(link_tx_ready[a][k]),
          .tx_flit(link_tx_flit[a][k]),
          .rx_valid(link_rx_valid[B][PB]),
          .rx_ready(link_rx_ready[B][PB]),
          .rx_flit(link_rx_flit[B][PB])
      );
      assign link_busy[a][k] = u_link.queued != 0 || u_link.rx_valid;
    end
  end

  // quiet cycles at every port
  int idle_cycles = 0;

  always @(posedge sock_clk[0]) begin
    bit busy;
    busy = 0;
    for (int s = 0; s < SOCKS; s++) begin
      if (sock_busy[s] && s < sock_count) busy = 1;
      for (int k = 0; k < 3; k++) if (link_busy[s][k]) busy = 1;
      if (s < sock_count && cmd_q[s].size() != 0) busy = 1;
    end
    if (busy || !rst_n) idle_cycles <= 0;
    else if (idle_cycles < 1_000_000) idle_cycles <= idle_cycles + 1;
  end

  // latency probe
  always @(posedge sock_clk[0]) begin
    if (probe_armed && rst_n) begin
      if (probe_accept_cycle < 0 && g_sock[0].u_sock.llc_req_valid && g_sock[0].u_sock.llc_req_ready)
        probe_accept_cycle = cycle;
      if (probe_accept_cycle >= 0 && probe_mem_cycle < 0 && g_sock[0].u_sock.mem_req_valid) begin
        probe_mem_cycle = cycle;
        probe_mem_addr = g_sock[0].u_sock.mem_req_addr;
      end
    end
  end

  // watchdogs
  longint last_progress = 0;
  longint last_fills = 0;

  always @(posedge sock_clk[0]) begin
    if (fills_checked != last_fills || idle_cycles > 0) begin
      last_fills = fills_checked;
      last_progress = cycle;
    end
    if (cycle > max_cycles) finish_test("watchdog: cycle limit reached");
    if (cycle - last_progress > 40_000) begin
      report_busy();
      finish_test("watchdog: no fill for 40000 cycles with traffic pending");
    end
  end

  // model access by socket number
`define AEG_TB_ROW(S, B) \
  {g_sock[S].u_sock.u_bridge.u_rfa.g_bank[B].u_ram.g_macro[2].u_macro.mem[set], \
   g_sock[S].u_sock.u_bridge.u_rfa.g_bank[B].u_ram.g_macro[1].u_macro.mem[set], \
   g_sock[S].u_sock.u_bridge.u_rfa.g_bank[B].u_ram.g_macro[0].u_macro.mem[set]}

  function automatic logic [767:0] row_of(int s, int bank, int set);
    case (4 * s + bank)
      0: return `AEG_TB_ROW(0, 0);
      1: return `AEG_TB_ROW(0, 1);
      2: return `AEG_TB_ROW(0, 2);
      3: return `AEG_TB_ROW(0, 3);
      4: return `AEG_TB_ROW(1, 0);
      5: return `AEG_TB_ROW(1, 1);
      6: return `AEG_TB_ROW(1, 2);
      7: return `AEG_TB_ROW(1, 3);
      8: return `AEG_TB_ROW(2, 0);
      9: return `AEG_TB_ROW(2, 1);
      10: return `AEG_TB_ROW(2, 2);
      11: return `AEG_TB_ROW(2, 3);
      12: return `AEG_TB_ROW(3, 0);
      13: return `AEG_TB_ROW(3, 1);
      14: return `AEG_TB_ROW(3, 2);
      default: return `AEG_TB_ROW(3, 3);
    endcase
  endfunction

`undef AEG_TB_ROW

  // back-invalidation slots, as valid, region and presence per slot
`define AEG_TB_SLOT(S) \
  begin \
    valid = g_sock[S].u_sock.u_bridge.u_biv.slot_valid_q[i]; \
    region = g_sock[S].u_sock.u_bridge.u_biv.slot_region_q[i]; \
    pres = g_sock[S].u_sock.u_bridge.u_biv.slot_pres_q[i]; \
  end

  function automatic void slot_read(int s, int i, output bit valid, output region_t region,
                                    output logic [63:0] pres);
    case (s)
      0: `AEG_TB_SLOT(0)
      1: `AEG_TB_SLOT(1)
      2: `AEG_TB_SLOT(2)
      default: `AEG_TB_SLOT(3)
    endcase
  endfunction

`undef AEG_TB_SLOT

  function automatic bit slot_of(int s, line_t addr);
    for (int i = 0; i < 4; i++) begin
      bit valid;
      region_t region;
      logic [63:0] pres;
      slot_read(s, i, valid, region, pres);
      if (valid && region == addr[41:6] && pres[addr[5:0]]) return 1;
    end
    return 0;
  endfunction

  typedef struct {
    bit found;
    bit [1:0] state;
    bit [2:0] sharers;
    bit [63:0] pres;
  } entry_t;

  function automatic entry_t entry_of(int s, line_t addr);
    logic [767:0] row;
    entry_t entry;
    entry.found = 0;
    entry.state = RS_INV;
    entry.sharers = 0;
    entry.pres = 0;
    row = row_of(s, int'(addr[7:6]), int'(addr[15:8]));
    for (int w = 0; w < 8; w++) begin
      logic [94:0] bits;
      bits = row[95*w+:95];
      if (bits[94:93] != RS_INV && bits[25:0] == addr[41:16]) begin
        entry.found = 1;
        entry.state = bits[94:93];
        entry.sharers = bits[92:90];
        entry.pres = bits[89:26];
      end
    end
    return entry;
  endfunction

  // every line an llc holds has its presence bit or a slot bit
  function automatic void check_inclusion(string where);
    for (int s = 0; s < sock_count; s++) begin
      foreach (held[s][a]) begin
        entry_t entry;
        incl_checked++;
        entry = entry_of(s, a);
        if (!(entry.found && entry.pres[a[5:0]]) && !slot_of(s, a))
          error($sformatf("inclusion %s: s%0d holds line=%h (%s), filter entry found=%0d state=%0d pres=%h, no slot",
                          where, s, a, st_name(held[s][a]), entry.found, entry.state, entry.pres));
      end
    end
  endfunction

  // memory holds the golden value unless an llc holds the line dirty
  function automatic void check_memory(bit allow_dirty);
    line_t lines[$];
    foreach (golden[a]) lines.push_back(a);
    foreach (memory[a]) if (!golden.exists(a)) lines.push_back(a);
    foreach (lines[i]) begin
      bit dirty;
      dirty = 0;
      for (int s = 0; s < sock_count; s++) if (state_of(s, lines[i]) == ST_M) dirty = 1;
      if (dirty && allow_dirty) continue;
      if (dirty) error($sformatf("line=%h still dirty after the flush", lines[i]));
      mem_checked++;
      if (mem_read(lines[i]) !== gold(lines[i]))
        error($sformatf("memory line=%h holds %h.., golden %h..", lines[i], mem_read(lines[i])
                        [127:0], gold(lines[i]) [127:0]));
    end
  endfunction

  // apb
  task automatic apb_access(int s, bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr);
    psel[s] <= 1'b1;
    penable[s] <= 1'b0;
    pwrite[s] <= write;
    paddr[s] <= addr;
    pwdata[s] <= wdata;
    pstrb[s] <= 4'hf;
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

  task automatic apb_write(int s, logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    apb_access(s, 1, addr, data, rdata, slverr);
    if (slverr) error($sformatf("s%0d apb write %h to %h answered pslverr", s, data, addr));
  endtask

  task automatic apb_read(int s, logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb_access(s, 0, addr, 32'd0, data, slverr);
    if (slverr) error($sformatf("s%0d apb read of %h answered pslverr", s, addr));
  endtask

  task automatic apb_expect(int s, logic [11:0] addr, logic [31:0] mask, logic [31:0] value);
    logic [31:0] data;
    apb_read(s, addr, data);
    if ((data & mask) !== (value & mask))
      error($sformatf("s%0d apb read of %h gave %h, expected %h under mask %h", s, addr, data,
                      value, mask));
  endtask

  // sequencing helpers
  task automatic wait_cycles(int count);
    repeat (count) @(posedge sock_clk[0]);
  endtask

  task automatic reset_system();
    rst_n <= 1'b0;
    wait_cycles(rnd_range(5, 20));
    @(negedge sock_clk[0]);
    rst_n <= 1'b1;
    reset_model();
  endtask

  task automatic wait_init();
    for (int s = 0; s < sock_count; s++) begin
      logic [31:0] status;
      int polls;
      polls = 0;
      do begin
        apb_read(s, REG_STATUS, status);
        polls++;
      end while (!status[0] && polls < 400);
      if (!status[0]) error($sformatf("s%0d STATUS.INIT_DONE never set", s));
    end
  endtask

  task automatic wait_links();
    for (int s = 0; s < sock_count; s++) begin
      logic [31:0] status;
      int polls;
      polls = 0;
      do begin
        apb_read(s, REG_LINK_STATUS, status);
        polls++;
      end while (status[2:0] != 3'((1 << (sock_count - 1)) - 1) && polls < 400);
      if (status[2:0] != 3'((1 << (sock_count - 1)) - 1))
        error($sformatf("s%0d LINK_STATUS %h, ports never came up", s, status));
    end
  endtask

  task automatic setup_system(int count);
    logic [7:0] map;
    sock_count = count;
    num_socks = count;
    home_shift = 12;
    for (int i = 0; i < 4; i++) begin
      home_map[i] = i % count;
      map[2*i+:2] = 2'(i % count);
    end
    reset_system();
    // the first cycles after reset are tested by reset_first_cycle alone
    wait_cycles(4);
    wait_init();
    for (int s = 0; s < count; s++) begin
      apb_expect(s, REG_ID, 32'hffff_ffff, ID_VALUE);
      apb_write(s, REG_HOME, {16'd0, map, 8'd12});
      apb_expect(s, REG_HOME, 32'h0000_ff3f, {16'd0, map, 8'd12});
    end
    wait_links();
  endtask

  task automatic drain(string where);
    longint start;
    // the quiet count lags by a cycle, so work queued just now must be seen first
    wait_cycles(2);
    start = cycle;
    while (idle_cycles < 200 && cycle - start < 200_000) @(posedge sock_clk[0]);
    if (idle_cycles < 200) begin
      error($sformatf("drain at %s did not finish", where));
      report_busy();
    end
  endtask

  function automatic void report_busy();
    for (int s = 0; s < sock_count; s++) begin
      $display("s%0d busy=%0d cmds=%0d", s, sock_busy[s], cmd_q[s].size());
      for (int k = 0; k < 3; k++)
        $display("s%0d port %0d tx_valid=%0d tx_ready=%0d link_busy=%0d", s, k, link_tx_valid[s][k],
                 link_tx_ready[s][k], link_busy[s][k]);
    end
    $display("s0 reads=%0d victims=%0d snoops=%0d mem=%0d req=%0d wb=%0d rsp=%0d snp=%0d snp_rsp=%0d mem_req=%0d mem_rsp=%0d",
             g_sock[0].u_sock.g_llc.u_llc.reads_outstanding, g_sock[0].u_sock.g_llc.u_llc.victims_pending,
             g_sock[0].u_sock.g_llc.u_llc.snoops_pending, g_sock[0].u_sock.u_mem.pending_count, g_sock[0].u_sock.llc_req_valid,
             g_sock[0].u_sock.llc_wb_valid, g_sock[0].u_sock.llc_rsp_valid, g_sock[0].u_sock.llc_snp_valid,
             g_sock[0].u_sock.llc_snp_rsp_valid, g_sock[0].u_sock.mem_req_valid, g_sock[0].u_sock.mem_rsp_valid);
    $display("s1 reads=%0d victims=%0d snoops=%0d mem=%0d req=%0d wb=%0d rsp=%0d snp=%0d snp_rsp=%0d mem_req=%0d mem_rsp=%0d",
             g_sock[1].u_sock.g_llc.u_llc.reads_outstanding, g_sock[1].u_sock.g_llc.u_llc.victims_pending,
             g_sock[1].u_sock.g_llc.u_llc.snoops_pending, g_sock[1].u_sock.u_mem.pending_count, g_sock[1].u_sock.llc_req_valid,
             g_sock[1].u_sock.llc_wb_valid, g_sock[1].u_sock.llc_rsp_valid, g_sock[1].u_sock.llc_snp_valid,
             g_sock[1].u_sock.llc_snp_rsp_valid, g_sock[1].u_sock.mem_req_valid, g_sock[1].u_sock.mem_rsp_valid);
  endfunction

  // address helpers, region r being homed at HOME.MAP[r[1:0]]
  function automatic region_t region_at(int home, int index);
    int low;
    low = home + sock_count * (index % 2);
    if (low > 3) low = home;
    return 36'h0_4000_0000 + 36'(index) * 36'd4 + 36'(low);
  endfunction

  function automatic line_t line_at(region_t region, int lidx);
    return {region, 6'(lidx)};
  endfunction

  task automatic read_line(int s, line_t addr, bit own, int expect_state = ANY);
    longint fills;
    longint start;
    fills = fills_checked;
    start = cycle;
    cmd_q[s].push_back('{own ? CMD_RD_OWN : CMD_RD_SHARED, addr});
    while (state_of(s, addr) == ST_I && cycle - start < 20_000) @(posedge sock_clk[0]);
    if (state_of(s, addr) == ST_I) error($sformatf("s%0d read of line=%h got no fill", s, addr));
    else if (expect_state >= 0 && state_of(s, addr) != 2'(expect_state))
      error($sformatf("s%0d read of line=%h granted %s, expected %s", s, addr,
                      st_name(state_of(s, addr)), st_name(2'(expect_state))));
  endtask

  task automatic store_line(int s, line_t addr);
    cmd_q[s].push_back('{CMD_STORE, addr});
    while (cmd_q[s].size() != 0) @(posedge sock_clk[0]);
  endtask

  task automatic evict_line(int s, line_t addr);
    longint start;
    start = cycle;
    cmd_q[s].push_back('{CMD_EVICT, addr});
    while (held[s].exists(addr) && cycle - start < 20_000) @(posedge sock_clk[0]);
    if (held[s].exists(addr)) error($sformatf("s%0d eviction of line=%h never accepted", s, addr));
  endtask

  task automatic expect_sset(line_t addr, int rsoc, bit [3:0] sset, string what);
    if (last_ser_addr !== addr || last_ser_rsoc != rsoc)
      error($sformatf("%s: last serialization was line=%h from s%0d, expected line=%h from s%0d",
                      what, last_ser_addr, last_ser_rsoc, addr, rsoc));
    else if (last_ser_sset != sset)
      error($sformatf("%s: snoop set %b, expected %b", what, last_ser_sset, sset));
  endtask

  task automatic expect_entry(int s, line_t addr, bit [1:0] state, int sharers = -1);
    entry_t entry;
    entry = entry_of(s, addr);
    if (!entry.found) error($sformatf("s%0d has no filter entry for line=%h", s, addr));
    else if (entry.state != state)
      error($sformatf("s%0d filter entry of line=%h in state %0d, expected %0d", s, addr,
                      entry.state, state));
    else if (sharers >= 0 && entry.sharers != 3'(sharers))
      error($sformatf("s%0d filter entry of line=%h sharers %b, expected %b", s, addr,
                      entry.sharers, 3'(sharers)));
  endtask

  // directed tests

  task automatic test_rd_shared_local();
    region_t region;
    setup_system(2);
    region = region_at(0, 1);
    read_line(0, line_at(region, 3), 0, GRANT_E);
    expect_sset(line_at(region, 3), 0, 4'b0010, "first read of a region");
    read_line(0, line_at(region, 9), 0, GRANT_E);
    read_line(1, line_at(region_at(1, 2), 4), 0, GRANT_E);
    expect_sset(line_at(region_at(1, 2), 4), 1, 4'b0001, "first read of a region");
    drain("end");
  endtask

  task automatic test_rd_shared_remote();
    line_t addr;
    setup_system(2);
    addr = line_at(region_at(1, 5), 17);
    read_line(0, addr, 0, GRANT_E);
    expect_sset(addr, 0, 4'b0010, "remote read");
    drain("first read");
    read_line(1, addr, 0, GRANT_S);
    expect_sset(addr, 1, 4'b0001, "local read of a line held remotely");
    drain("end");
  endtask

  task automatic test_rd_own_remote_with_sharer();
    line_t addr;
    longint snoops;
    setup_system(2);
    snp_keep_pct = 100;
    addr = line_at(region_at(1, 7), 33);
    read_line(1, addr, 0, GRANT_E);
    drain("home read");
    read_line(0, addr, 0, GRANT_S);
    if (state_of(1, addr) != ST_S) error("socket 1 should have kept the line shared");
    drain("shared");
    evict_line(0, addr);
    drain("evict");
    snoops = snoops_llc;
    read_line(0, addr, 1, GRANT_E);
    if (state_of(1, addr) != ST_I) error("RdOwn left the sharer holding the line");
    if (snoops_llc == snoops) error("RdOwn with a sharer sent no snoop to the llc");
    store_line(0, addr);
    drain("store");
    read_line(1, addr, 0, GRANT_S);
    drain("end");
    check_memory(1);
  endtask

  task automatic test_wb_dirty();
    line_t remote_line;
    line_t local_line;
    setup_system(2);
    remote_line = line_at(region_at(1, 11), 2);
    local_line = line_at(region_at(0, 12), 61);
    read_line(0, remote_line, 1, GRANT_E);
    store_line(0, remote_line);
    read_line(1, local_line, 1, GRANT_E);
    store_line(1, local_line);
    drain("stores");
    evict_line(0, remote_line);
    evict_line(1, local_line);
    drain("writebacks");
    if (wb_dirty != 2) error($sformatf("%0d WbDirty accepted, expected 2", wb_dirty));
    check_memory(0);
    read_line(1, remote_line, 0, GRANT_E);
    read_line(0, local_line, 0, GRANT_E);
    drain("end");
  endtask

  task automatic test_evict_clean();
    line_t addr;
    setup_system(2);
    addr = line_at(region_at(0, 13), 40);
    read_line(0, addr, 0, GRANT_E);
    drain("read");
    evict_line(0, addr);
    drain("evict");
    if (evict_clean != 1) error($sformatf("%0d EvictClean accepted, expected 1", evict_clean));
    begin
      entry_t entry;
      entry = entry_of(0, addr);
      if (entry.found && entry.pres[addr[5:0]])
        error("EvictClean left the presence bit set");
    end
    read_line(0, addr, 0, GRANT_E);
    drain("end");
  endtask

  task automatic test_private_relearn();
    region_t region;
    longint msgs;
    setup_system(2);
    region = region_at(0, 21);
    read_line(0, line_at(region, 0), 0, GRANT_E);
    expect_sset(line_at(region, 0), 0, 4'b0010, "unknown region");
    drain("learn");
    expect_entry(0, line_at(region, 0), RS_PRV, 0);
    msgs = snoop_msgs;
    read_line(0, line_at(region, 1), 0, GRANT_E);
    expect_sset(line_at(region, 1), 0, 4'b0000, "private region");
    drain("private");
    if (snoop_msgs != msgs) error("a read of a private region sent snoops over the link");
    read_line(1, line_at(region, 2), 0, GRANT_E);
    expect_sset(line_at(region, 2), 1, 4'b0001, "remote read of the region");
    drain("shared");
    expect_entry(0, line_at(region, 0), RS_SHD, 1);
    read_line(0, line_at(region, 3), 0, GRANT_E);
    expect_sset(line_at(region, 3), 0, 4'b0010, "shared region");
    drain("shared read");
    evict_line(1, line_at(region, 2));
    drain("remote eviction");
    read_line(0, line_at(region, 4), 0, GRANT_E);
    expect_sset(line_at(region, 4), 0, 4'b0010, "shared region, sharer gone");
    drain("probe");
    expect_entry(0, line_at(region, 0), RS_PRV, 0);
    msgs = snoop_msgs;
    read_line(0, line_at(region, 5), 0, GRANT_E);
    expect_sset(line_at(region, 5), 0, 4'b0000, "relearned private region");
    drain("end");
    if (snoop_msgs != msgs) error("a read of a relearned private region sent snoops");
  endtask

  task automatic test_victim_backinv();
    line_t lines[10];
    int kept;
    setup_system(2);
    llc_capacity = 64;
    for (int k = 0; k < 10; k++) lines[k] = line_at(region_at(1, 40) + 36'(k << 10), k);
    for (int k = 0; k < 10; k++) begin
      read_line(0, lines[k], 1, GRANT_E);
      store_line(0, lines[k]);
      drain($sformatf("region %0d", k));
      check_inclusion($sformatf("after region %0d", k));
    end
    kept = 0;
    for (int k = 0; k < 10; k++) if (held[0].exists(lines[k])) kept++;
    if (backinv < 2) error($sformatf("%0d BackInv seen, expected at least 2", backinv));
    if (kept != 8) error($sformatf("socket 0 kept %0d of 10 lines of one set, expected 8", kept));
    check_memory(1);
    for (int k = 0; k < 10; k++) if (!held[0].exists(lines[k])) read_line(1, lines[k], 0, GRANT_E);
    drain("end");
  endtask

  int latency = -1;
  longint reset_cycle = 0;
  longint ready_cycle = -1;

  task automatic test_latency();
    region_t region;
    line_t addr;
    setup_system(2);
    region = region_at(0, 50);
    read_line(0, line_at(region, 0), 0, GRANT_E);
    drain("learn");
    expect_entry(0, line_at(region, 0), RS_PRV, 0);
    wait_cycles(300);
    addr = line_at(region, 1);
    probe_armed = 1;
    read_line(0, addr, 0, GRANT_E);
    probe_armed = 0;
    expect_sset(addr, 0, 4'b0000, "latency read");
    drain("end");
    if (probe_accept_cycle < 0 || probe_mem_cycle < 0) begin
      error("latency probe saw no request or no memory read");
    end else begin
      latency = int'(probe_mem_cycle - probe_accept_cycle);
      if (probe_mem_addr !== addr) error("first memory request after the read is another line");
      if (latency > 6) error($sformatf("latency %0d cycles, budget 6", latency));
    end
  endtask

  task automatic test_reset_first_cycle();
    logic [31:0] data;
    line_t addr;
    sock_count = 2;
    num_socks = 2;
    home_shift = 12;
    for (int i = 0; i < 4; i++) home_map[i] = i;
    addr = line_at(region_at(0, 60), 8);
    rst_n <= 1'b0;
    wait_cycles(rnd_range(5, 20));
    reset_model();
    cmd_q[0].push_back('{CMD_RD_SHARED, addr});
    @(negedge sock_clk[0]);
    rst_n <= 1'b1;
    psel[0] <= 1'b1;
    penable[0] <= 1'b0;
    pwrite[0] <= 1'b0;
    paddr[0] <= REG_ID;
    pstrb[0] <= 4'hf;
    @(posedge sock_clk[0]);
    penable[0] <= 1'b1;
    // the synchronized reset ends on the second edge, so the read completes on the third
    @(posedge sock_clk[0]);
    if (pready[0]) error("ID read completed on the second edge after reset, still in reset");
    @(posedge sock_clk[0]);
    if (!pready[0] || pslverr[0] || prdata[0] !== ID_VALUE)
      error($sformatf("ID read on the third edge after reset: pready=%0d pslverr=%0d prdata=%h",
                      pready[0], pslverr[0], prdata[0]));
    psel[0] <= 1'b0;
    penable[0] <= 1'b0;
    apb_write(0, REG_IRQ_EN, 32'h0000_000f);
    apb_expect(0, REG_IRQ_EN, 32'h0000_000f, 32'h0000_000f);
    apb_write(0, REG_IRQ_EN, 32'h0);
    for (int polls = 0; polls < 400; polls++) begin
      apb_read(0, REG_STATUS, data);
      if (data[0]) break;
      // two cycles of skew between the status bit and the ready are tolerated
      if (ready_cycle >= 0 && ready_cycle + 2 < cycle)
        error($sformatf("llc_req_ready high at cycle %0d, STATUS.INIT_DONE still 0 at %0d",
                        ready_cycle, cycle));
    end
    if (!data[0]) error("STATUS.INIT_DONE never set");
    if (ready_cycle >= 0 && ready_cycle - reset_cycle < 256)
      error($sformatf("llc_req_ready high %0d cycles after reset", ready_cycle - reset_cycle));
    wait_init();
    wait_links();
    begin
      longint start;
      start = cycle;
      while (state_of(0, addr) == ST_I && cycle - start < 20_000) @(posedge sock_clk[0]);
      if (state_of(0, addr) != ST_E)
        error($sformatf("read presented at reset ended in state %s, expected E", st_name(state_of(0, addr))));
    end
    drain("end");
  endtask

  always @(posedge sock_clk[0]) begin
    if (!rst_n) begin
      reset_cycle = cycle;
      ready_cycle = -1;
    end else if (ready_cycle < 0 && g_sock[0].u_sock.llc_req_ready) begin
      ready_cycle = cycle;
    end
  end

  // corner cases

  string test_counts = "";

  // fixed link latency and no stalls, so the timing between sockets is repeatable
  task automatic steady_links(int latency);
    lnk_lat_min = latency;
    lnk_lat_max = latency;
    lnk_stall_pct = 0;
  endtask

  function automatic void push_read(int s, line_t addr, bit own);
    cmd_q[s].push_back('{own ? CMD_RD_OWN : CMD_RD_SHARED, addr});
  endfunction

  task automatic wait_filled(int s, line_t addr, longint from);
    longint start;
    start = cycle;
    while (count_events(EV_FILL, s, addr, -1, from) == 0 && cycle - start < 20_000)
      @(posedge sock_clk[0]);
    if (count_events(EV_FILL, s, addr, -1, from) == 0)
      error($sformatf("s%0d read of line=%h got no fill", s, addr));
  endtask

  task automatic store_if_writable(int s, line_t addr);
    if (state_of(s, addr) == ST_E || state_of(s, addr) == ST_M) store_line(s, addr);
  endtask

  function automatic bit [3:0] others(int s);
    return 4'((1 << sock_count) - 1) & ~4'(1 << s);
  endfunction

  // serializations of a read since a cycle: the first and the last
  function automatic void sers_of(int s, line_t addr, longint from, output ev_t first,
                                  output ev_t last, output int count);
    count = 0;
    first.cycle = -1;
    last.cycle = -1;
    foreach (ev_log[i]) begin
      if (ev_log[i].kind != EV_SER || ev_log[i].sock != s || ev_log[i].addr != addr) continue;
      if (ev_log[i].cycle < from) continue;
      if (count == 0) first = ev_log[i];
      last = ev_log[i];
      count++;
    end
  endfunction

  // outcome of a read of socket a that raced a snoop from socket c in its region
  int race_replayed = 0;
  int race_ordered = 0;
  int race_apart = 0;

  // a read that was neither replayed nor ordered after the snoop must have had its completion
  // before the snoop reached it, so its fill may come only a little after that
  localparam int FILL_SLACK = 60;

  task automatic classify_race(int a, int c, line_t addr, line_t c_addr, int snoop_latency,
                               longint from, string what);
    ev_t first;
    ev_t last;
    ev_t c_ser;
    ev_t a_fill;
    int count;
    sers_of(a, addr, from, first, last, count);
    c_ser = find_event(EV_SER, c, c_addr, -1, from);
    a_fill = find_event(EV_FILL, a, addr, -1, from);
    if (count == 0) begin
      error($sformatf("%s: no serialization of s%0d line=%h", what, a, addr));
    end else if (count_events(EV_REQ, a, addr, 1, from) != 0) begin
      race_replayed++;
      if (count < 2) error($sformatf("%s: replay of line=%h never serialized", what, addr));
      else if (last.sset != others(a))
        error($sformatf("%s: replay of line=%h snooped %b, expected every other socket %b", what,
                        addr, last.sset, others(a)));
    end else if (first.sset[c]) begin
      race_ordered++;
      cov_race_ordered++;
    end else begin
      race_apart++;
      if (c_ser.cycle >= 0 && a_fill.cycle > c_ser.cycle + snoop_latency + FILL_SLACK)
        error($sformatf("%s: s%0d read of line=%h unsnooped and not replayed, filled at %0d, snoop of s%0d serialized at %0d",
                        what, a, addr, a_fill.cycle, c, c_ser.cycle));
    end
    if (trace)
      $display("%s: sers=%0d first_sset=%b replays=%0d a_fill=%0d c_ser=%0d", what, count, first.sset,
               count_events(EV_REQ, a, addr, 1, from), a_fill.cycle, c_ser.cycle);
    if (count_events(EV_ACK, a, addr, 1, from) != count_events(EV_REQ, a, addr, 1, from))
      error($sformatf("%s: line=%h has %0d dropped completions and %0d replays", what, addr,
                      count_events(EV_ACK, a, addr, 1, from), count_events(EV_REQ, a, addr, 1, from)));
  endtask

  // region downgrade at A racing an unsnooped read of A, across a sweep of offsets
  task automatic test_downgrade_race(int count);
    int a;
    int c;
    setup_system(count);
    ev_on = 1;
    steady_links(20);
    a = 0;
    c = count - 1;
    for (int t = 0; t < 10 + 10 * count; t++) begin
      region_t region;
      line_t x;
      line_t y;
      int offset;
      longint start;
      region = region_at(1, 400 + t);
      x = line_at(region, 1);
      y = line_at(region, 2);
      read_line(a, line_at(region, 0), 0, GRANT_E);
      drain("learn");
      expect_entry(a, line_at(region, 0), RS_PRV, 0);

      offset = -60 * (count - 1) + 6 * t + int'(rnd() % 6);
      start = cycle;
      if (offset < 0) begin
        push_read(c, y, t % 2);
        wait_cycles(-offset);
        push_read(a, x, 0);
      end else begin
        push_read(a, x, 0);
        wait_cycles(offset);
        push_read(c, y, t % 2);
      end
      wait_filled(a, x, start);
      wait_filled(c, y, start);
      drain("race");
      classify_race(a, c, x, y, 20, start, $sformatf("offset %0d", offset));
      cov_sweep_points++;
    end
    test_counts = $sformatf("replayed=%0d ordered=%0d apart=%0d ", race_replayed, race_ordered, race_apart);
    if (race_replayed == 0) error("no replay over the sweep");
    if (race_ordered == 0) error("no read ordered after the snoop over the sweep");
  endtask

  // a snoop reaching A within a few cycles of A's own lookup of the region, and of the same line
  task automatic test_dr04_sweep();
    int a;
    int c;
    int delta;
    a = 0;
    c = 1;
    setup_system(2);
    ev_on = 1;
    steady_links(20);
    snp_delay_max = 0;
    delta = -1;
    for (int t = 0; t < 27; t++) begin
      region_t region;
      line_t y;
      longint start;
      int k;
      region = region_at(0, 450 + t);
      y = line_at(region, 7);
      read_line(a, line_at(region, 0), 0, GRANT_E);
      drain("learn");
      expect_entry(a, line_at(region, 0), RS_PRV, 0);
      start = cycle;
      push_read(c, y, t % 3 == 0);
      if (delta < 0) begin
        // first pass measures the path from C's read to its serialization at A's home
        wait_filled(c, y, start);
        delta = int'(find_event(EV_SER, c, y, -1, start).cycle - start);
        drain("calibration");
        continue;
      end
      k = t - 15;
      if (delta + k > 0) wait_cycles(delta + k);
      push_read(a, y, t % 2);
      wait_filled(c, y, start);
      wait_filled(a, y, start);
      drain("race");
      classify_race(a, c, y, y, 0, start, $sformatf("offset %0d", k));
      cov_sweep_points++;
    end
    test_counts = $sformatf("delta=%0d replayed=%0d ordered=%0d apart=%0d ", delta, race_replayed,
                            race_ordered, race_apart);
    if (race_replayed == 0) error("no replay over the sweep");
    if (race_ordered == 0) error("no read ordered after the snoop over the sweep");
  endtask

  // random traffic that must replay, with every replay matched by a dropped completion
  task automatic test_replay_count();
    setup_system(3);
    build_pools(3);
    own_pool_pct = 30;
    for (int p = 0; p < 2; p++) random_phase(3, 600, $sformatf("phase %0d", p));
    check_memory(1);
    test_counts = $sformatf("race_replays=%0d dirty_replays=%0d ", cov_race_replay, cov_dirty_replay);
    if (replays == 0) error("no replay in a random run");
    if (dropped != replays)
      error($sformatf("%0d replays but %0d dropped completions", replays, dropped));
  endtask

  // BackInv of a dirty line held back while a remote snoop and a local read meet it
  task automatic test_backinv_meets_snoop();
    region_t regions[12];
    int met;
    setup_system(3);
    ev_on = 1;
    llc_capacity = 64;
    snp_delay_max = 4;
    for (int k = 0; k < 12; k++) regions[k] = region_at(1, 40) + 36'(k << 10);
    for (int k = 0; k < 8; k++) begin
      for (int j = 0; j < 2; j++) begin
        read_line(0, line_at(regions[k], 2 * j), 1, GRANT_E);
        store_line(0, line_at(regions[k], 2 * j));
      end
    end
    drain("setup");
    binv_delay_min = 120;
    binv_delay_max = 200;
    met = 0;
    for (int r = 0; r < 4; r++) begin
      region_t victim;
      bit found;
      line_t dirty[$];
      longint start;
      longint prior;
      bit busy_before[4];
      prior = cov_snoop_after_dirty_binv;
      start = cycle;
      for (int i = 0; i < 4; i++) begin
        region_t region;
        logic [63:0] pres;
        slot_read(0, i, busy_before[i], region, pres);
      end
      push_read(0, line_at(regions[8 + r], 0), 1);

      // the victim shows up in a slot that was free; a region can be a victim
      // again in a later round, after it was read back
      found = 0;
      while (!found && cycle - start < 2000) begin
        @(posedge sock_clk[0]);
        for (int i = 0; i < 4; i++) begin
          bit valid;
          region_t region;
          logic [63:0] pres;
          slot_read(0, i, valid, region, pres);
          if (valid && !busy_before[i]) begin
            found = 1;
            victim = region;
          end
        end
      end
      if (!found) begin
        error($sformatf("round %0d: no back-invalidation slot taken", r));
        break;
      end
      foreach (held[0][a]) if (region_of(a) == victim && held[0][a] == ST_M) dirty.push_back(a);
      if (dirty.size() == 0) begin
        error($sformatf("round %0d: victim region %h holds no dirty line", r, victim));
        continue;
      end

      // remote snoop from C, local read of another line of the region at A
      push_read(2, dirty[0], r % 2);
      push_read(0, line_at(victim, 1 + 2 * r), 0);
      fork
        begin
          while (state_of(0, dirty[0]) != ST_I && cycle - start < 5000) @(posedge sock_clk[0]);
          push_read(0, dirty[0], 0);
        end
      join
      wait_filled(2, dirty[0], start);
      wait_filled(0, line_at(victim, 1 + 2 * r), start);
      wait_filled(0, dirty[0], start);
      drain($sformatf("round %0d", r));
      check_inclusion($sformatf("round %0d", r));
      if (cov_snoop_after_dirty_binv != prior) met++;
      store_if_writable(0, line_at(regions[8 + r], 0));
      // lines read back stay dirty where granted E, so the region can be a
      // victim with dirty lines again in a later round
      store_if_writable(0, line_at(victim, 1 + 2 * r));
      store_if_writable(0, dirty[0]);
    end
    check_memory(1);
    test_counts = $sformatf("met=%0d snoop_behind_binv=%0d ", met, cov_snoop_behind_binv);
    if (met == 0) error("no snoop was answered I behind a dirty BackInv");
  endtask

  // WbDirty at A waiting for WbGo while B and C read the line in turn
  task automatic test_dr02_given();
    int both;
    setup_system(3);
    ev_on = 1;
    steady_links(20);
    both = 0;
    for (int t = 0; t < 10; t++) begin
      line_t x;
      longint start;
      int cancelled;
      int given;
      ev_t c_ser;
      ev_t wb_data;
      x = line_at(region_at(1, 500 + t), 3);
      read_line(0, x, 1, GRANT_E);
      store_line(0, x);
      drain("owner");
      start = cycle;
      push_read(1, x, 1);
      if (t % 2 == 1) wait_cycles(2);
      push_read(2, x, 0);
      wait_cycles(t);
      cmd_q[0].push_back('{CMD_EVICT, x});
      fork
        begin
          wait_filled(1, x, start);
          store_if_writable(1, x);
        end
        wait_filled(2, x, start);
      join
      drain("race");
      cancelled = count_events(EV_WB_DATA, 0, x, 1, start);
      given = count_events(EV_SNP_DATA, 0, x, -1, start);
      if (count_events(EV_WB_DATA, 0, x, -1, start) != 1)
        error($sformatf("trial %0d: %0d WbData for line=%h, expected 1", t,
                        count_events(EV_WB_DATA, 0, x, -1, start), x));
      if (given != cancelled)
        error($sformatf("trial %0d: line=%h gave dirty data %0d times with %0d cancelled WbData", t,
                        x, given, cancelled));
      c_ser = find_event(EV_SER, 2, x, -1, start);
      wb_data = find_event(EV_WB_DATA, 0, x, -1, start);
      if (cancelled == 1 && c_ser.cycle >= 0 && c_ser.sset[0] && c_ser.cycle < wb_data.cycle) both++;
      if (mem_read(x) !== gold(x) && state_of(1, x) != ST_M)
        error($sformatf("trial %0d: memory of line=%h is not the last value", t, x));
    end
    check_memory(1);
    test_counts = $sformatf("both_snooped=%0d ", both);
    if (both == 0) error("no writeback tracker was snooped twice before WbGo");
  endtask

  // A's RdOwn snooping B, who holds the line dirty, replayed on a snoop from C
  task automatic test_dr01_dirty_replay();
    int hits;
    setup_system(3);
    ev_on = 1;
    steady_links(20);
    hits = 0;
    for (int t = 0; t < 10; t++) begin
      region_t region;
      line_t y;
      line_t z;
      longint start;
      longint prior;
      int offset;
      ev_t first;
      ev_t last;
      int count;
      region = region_at(2, 600 + t);
      y = line_at(region, 1);
      z = line_at(region, 2);
      read_line(0, line_at(region, 0), 0, GRANT_E);
      drain("learn");
      expect_entry(0, y, RS_PRV, 0);
      read_line(1, y, 1, GRANT_E);
      store_line(1, y);
      drain("dirty at B");
      expect_entry(0, y, RS_SHD, 3'b001);

      prior = cov_dirty_replay;
      offset = -10 + 8 * t;
      start = cycle;
      if (offset < 0) begin
        push_read(2, z, 0);
        wait_cycles(-offset);
        push_read(0, y, 1);
      end else begin
        push_read(0, y, 1);
        wait_cycles(offset);
        push_read(2, z, 0);
      end
      wait_filled(0, y, start);
      wait_filled(2, z, start);
      drain("race");
      sers_of(0, y, start, first, last, count);
      if (count == 0) error($sformatf("trial %0d: RdOwn of line=%h never serialized", t, y));
      else if (first.sset != 4'b0010)
        error($sformatf("trial %0d: RdOwn of line=%h snooped %b, expected the sharer 0010", t, y,
                        first.sset));
      if (state_of(0, y) != ST_E) error($sformatf("trial %0d: A holds line=%h in %s", t, y, st_name(state_of(0, y))));
      if (mem_read(y) !== gold(y))
        error($sformatf("trial %0d: memory of line=%h lost the dirty data B gave up", t, y));
      if (cov_dirty_replay != prior) hits++;
    end
    check_memory(1);
    test_counts = $sformatf("dirty_replays=%0d ", hits);
    if (hits == 0) error("no RdOwn that met dirty data was replayed");
  endtask

  // victims with six dirty lines back-invalidated while reads and snoops go on
  task automatic test_dr06_backinv_dirty();
    region_t regions[11];
    longint binv_before;
    setup_system(3);
    ev_on = 0;
    llc_capacity = 128;
    binv_delay_min = 0;
    binv_delay_max = 40;
    for (int k = 0; k < 11; k++) regions[k] = region_at(1, 80) + 36'(k << 10);
    for (int k = 0; k < 8; k++) begin
      for (int j = 0; j < 6; j++) push_read(0, line_at(regions[k], 9 * j), 1);
      for (int j = 0; j < 6; j++) wait_filled_any(0, line_at(regions[k], 9 * j));
      for (int j = 0; j < 6; j++) store_line(0, line_at(regions[k], 9 * j));
    end
    drain("setup");
    binv_before = backinv;
    for (int k = 8; k < 11; k++) begin
      for (int j = 0; j < 6; j++) push_read(0, line_at(regions[k], 9 * j), 1);
      for (int j = 0; j < 8; j++) begin
        line_t other;
        other = line_at(regions[(k + j) % 8], 9 * (j % 6) + 4);
        if (!held[1].exists(other)) push_read(1, other, j % 2);
        other = line_at(regions[(k + 3 * j) % 8], 9 * ((j + 1) % 6));
        if (!held[2].exists(other) && state_of(0, other) != ST_I) push_read(2, other, 0);
      end
      for (int j = 0; j < 6; j++) begin
        wait_filled_any(0, line_at(regions[k], 9 * j));
        store_if_writable(0, line_at(regions[k], 9 * j));
      end
    end
    drain("victims");
    check_inclusion("victims");
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("binv_this_phase=%0d ", backinv - binv_before);
    if (cov_binv_dirty_over4 == 0) error("no victim region had more than 4 dirty lines");
  endtask

  task automatic wait_filled_any(int s, line_t addr);
    longint start;
    start = cycle;
    while (state_of(s, addr) == ST_I && cycle - start < 20_000) @(posedge sock_clk[0]);
    if (state_of(s, addr) == ST_I) error($sformatf("s%0d read of line=%h got no fill", s, addr));
  endtask

  // two misses of one set in consecutive cycles, the first taking the set's last invalid way
  task automatic test_mc6_pin();
    setup_system(2);
    ev_on = 1;
    llc_capacity = 128;
    for (int t = 0; t < 6; t++) begin
      region_t regions[9];
      line_t y;
      line_t z;
      longint start;
      longint binv_before;
      ev_t req_y;
      ev_t req_z;
      entry_t entry;
      for (int k = 0; k < 9; k++) regions[k] = region_at(t % 2, 720 + t) + 36'(k << 10);
      for (int k = 0; k < 7; k++) begin
        push_read(0, line_at(regions[k], 4), 0);
        push_read(0, line_at(regions[k], 5), 0);
      end
      for (int k = 0; k < 7; k++) begin
        wait_filled_any(0, line_at(regions[k], 4));
        wait_filled_any(0, line_at(regions[k], 5));
      end
      drain("seven ways");
      y = line_at(regions[7], 0);
      z = line_at(regions[8], 0);
      binv_before = backinv;
      start = cycle;
      push_read(0, y, t % 2);
      push_read(0, z, 0);
      wait_filled(0, y, start);
      wait_filled(0, z, start);
      drain("pair");
      req_y = find_event(EV_LLC_REQ, 0, y, -1, start);
      req_z = find_event(EV_LLC_REQ, 0, z, -1, start);
      if (req_y.cycle >= 0 && req_z.cycle >= 0 && req_z.cycle - req_y.cycle <= 2) cov_same_set_pair++;
      entry = entry_of(0, y);
      if (!entry.found || !entry.pres[0]) error($sformatf("trial %0d: entry of line=%h lost", t, y));
      entry = entry_of(0, z);
      if (!entry.found || !entry.pres[0]) error($sformatf("trial %0d: entry of line=%h missing", t, z));
      if (backinv - binv_before != 2)
        error($sformatf("trial %0d: %0d BackInv, expected the two lines of one older region", t,
                        backinv - binv_before));
      check_inclusion($sformatf("trial %0d", t));
    end
    test_counts = $sformatf("pairs=%0d ", cov_same_set_pair);
    if (cov_same_set_pair == 0) error("no two misses of one set were accepted within 2 cycles");
  endtask

  // every slot busy, a miss that needs one, and the slots freed around its lookup
  task automatic test_mc8_wake();
    int late;
    setup_system(2);
    ev_on = 1;
    llc_capacity = 128;
    snp_delay_max = 0;
    late = 0;
    for (int t = 0; t < 12; t++) begin
      region_t regions[13];
      line_t last;
      longint start;
      longint release_at;
      longint freed;
      ev_t req;
      for (int k = 0; k < 13; k++) regions[k] = region_at(0, 760 + t) + 36'(k << 10);
      binv_not_before = 64'h7fff_ffff_ffff;
      for (int k = 0; k < 12; k++) push_read(0, line_at(regions[k], 0), 0);
      for (int k = 0; k < 12; k++) wait_filled_any(0, line_at(regions[k], 0));
      wait_cycles(100);
      if (slots_busy(0) != 4) error($sformatf("trial %0d: %0d slots busy, expected 4", t, slots_busy(0)));
      last = line_at(regions[12], 0);
      start = cycle;
      push_read(0, last, 0);
      release_at = start + 2 + (t - 2);
      while (cycle < release_at) @(posedge sock_clk[0]);
      binv_not_before = release_at;
      freed = -1;
      while (count_events(EV_REQ, 0, last, -1, start) == 0 && cycle - start < 5000) begin
        @(posedge sock_clk[0]);
        if (freed < 0 && slots_busy(0) < 4) freed = cycle;
      end
      req = find_event(EV_REQ, 0, last, -1, start);
      if (req.cycle < 0 || freed < 0) begin
        error($sformatf("trial %0d: read of line=%h never left the requester", t, last));
      end else begin
        if (req.cycle - freed > 100) begin
          late++;
          error($sformatf("trial %0d: read left %0d cycles after a slot freed", t, req.cycle - freed));
        end
        if (freed - start <= 12) cov_slot_wake++;
      end
      wait_filled(0, last, start);
      drain("trial");
      check_inclusion($sformatf("trial %0d", t));
    end
    binv_not_before = 0;
    test_counts = $sformatf("close_frees=%0d late=%0d ", cov_slot_wake, late);
    if (cov_slot_wake == 0) error("no slot freed within 12 cycles of the parked read");
  endtask

  function automatic int slots_busy(int s);
    int busy;
    busy = 0;
    for (int i = 0; i < 4; i++) begin
      bit valid;
      region_t region;
      logic [63:0] pres;
      slot_read(s, i, valid, region, pres);
      if (valid) busy++;
    end
    return busy;
  endfunction

  // llc answers held long and returned out of order across lines
  task automatic test_llc_order();
    setup_system(3);
    build_pools(3);
    for (int p = 0; p < 2; p++) begin
      snp_delay_max = 150;
      binv_delay_max = 100;
      random_phase(3, 400, $sformatf("phase %0d", p));
    end
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("reordered=%0d ", cov_rsp_reordered);
    if (cov_rsp_reordered == 0) error("no llc response passed an older one");
  endtask

  // random traffic
  // knobs of the random phases
  int random_llc_lines = 32;
  int random_ready_pct = 60;
  int hot_sets = 0;

  task automatic build_pools(int count);
    line_t all[$];
    pool_all.delete();
    pool_conflict.delete();
    for (int s = 0; s < SOCKS; s++) pool_own[s].delete();
    for (int s = 0; s < count; s++) begin
      for (int r = 0; r < 3; r++) begin
        region_t region;
        region = region_at((r == 2) ? (s + 1) % count : s, 100 + 8 * s + r);
        for (int j = 0; j < 8; j++) begin
          pool_own[s].push_back(line_at(region, (j * 9 + r) % 64));
          pool_all.push_back(line_at(region, (j * 9 + r) % 64));
        end
      end
    end
    for (int r = 0; r < 4; r++) begin
      region_t region;
      region = region_at(r % count, 200 + r);
      for (int j = 0; j < 6; j++) pool_all.push_back(line_at(region, j * 5));
    end
    for (int k = 0; k < 16; k++) pool_conflict.push_back(line_at(region_at(0, 300) + 36'(k << 10), 5 * k));

    // a few hot sets, each with more regions than ways, homed in turn at every socket
    pool_hot.delete();
    for (int h = 0; h < hot_sets; h++)
      for (int k = 0; k < 12; k++)
        for (int j = 0; j < 3; j++) pool_hot.push_back(line_at(region_at(h % count, 900 + 2 * h) + 36'(k << 10), 11 * j + k));
  endtask

  // random traffic aimed at the pipeline races: hot sets, a small llc with a slow port, stalled
  // links and a narrow way mask. each knob can be set by a plusarg, and otherwise comes from the seed.
  task automatic test_random_races(int count, int per_socket = 2000);
    logic [7:0] mask;
    int ways;
    int link_stall;
    setup_system(count);
    void'($value$plusargs("reqs=%d", per_socket));
    hot_sets = rnd_range(2, 3);
    hot_pct = 40;
    random_llc_lines = rnd_range(8, 12);
    random_ready_pct = rnd_range(30, 45);
    link_stall = rnd_range(5, 10);
    ways = rnd_range(1, 3);
    mask = 8'(((1 << ways) - 1) << rnd_range(0, 8 - ways));
    void'($value$plusargs("hot_sets=%d", hot_sets));
    void'($value$plusargs("hot_pct=%d", hot_pct));
    void'($value$plusargs("llc_lines=%d", random_llc_lines));
    void'($value$plusargs("llc_ready=%d", random_ready_pct));
    void'($value$plusargs("link_stall=%d", link_stall));
    void'($value$plusargs("way_mask=%h", mask));
    binv_delay_max = rnd_range(40, 80);
    binv_chase_pct = 25;
    void'($value$plusargs("binv_chase=%d", binv_chase_pct));
    void'($value$plusargs("binv_delay=%d", binv_delay_max));
    lnk_stall_pct = link_stall;
    lnk_stall_max = 40;
    snp_delay_max = 20;
    build_pools(count);
    if (mask != 8'hff) apply_all(count, mask, 1, 1);
    active_ways = $countones(mask);
    $display("knobs hot_sets=%0d hot_pct=%0d llc_lines=%0d llc_ready=%0d binv_delay=%0d binv_chase=%0d link_stall=%0d way_mask=%h",
             hot_sets, hot_pct, random_llc_lines, random_ready_pct, binv_delay_max, binv_chase_pct, link_stall, mask);
    for (int p = 0; p < 4; p++) random_phase(count, per_socket / 4, $sformatf("phase %0d", p));
    check_memory(1);
    flush_all();
    check_memory(0);
    test_counts = $sformatf("set_back_to_back=%0d read_full_set=%0d read_binv_region=%0d snoop_waits=%0d wb_refused=%0d snoop_held_cycles=%0d ",
                            cnt_set_back_to_back, cnt_read_full_set, cnt_read_binv_region, cnt_snoop_waits,
                            cnt_wb_refused, cov_snoop_held);
  endtask

  task automatic random_phase(int count, int per_socket, string where);
    bit running;
    llc_capacity = random_llc_lines;
    conflict_pct = 30;
    rsp_ready_pct = random_ready_pct;
    snp_ready_pct = random_ready_pct;
    mem_ready_pct = 60;
    for (int s = 0; s < count; s++) begin
      random_left[s] = per_socket;
      random_on[s] = 1;
    end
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

  task automatic test_random(int count, int per_socket = 3000);
    setup_system(count);
    void'($value$plusargs("reqs=%d", per_socket));
    build_pools(count);
    for (int p = 0; p < 4; p++) random_phase(count, per_socket / 4, $sformatf("phase %0d", p));
    check_memory(1);
    flush_all();
    check_memory(0);
  endtask

  // whole-system reset with traffic in flight, then traffic again
  task automatic test_reset_traffic();
    longint resets_at;
    setup_system(2);
    build_pools(2);
    random_phase(2, 300, "before reset");
    for (int s = 0; s < 2; s++) begin
      random_left[s] = 1000;
      random_on[s] = 1;
    end
    resets_at = cycle + longint'(rnd_range(500, 1500));
    while (cycle < resets_at) @(posedge sock_clk[0]);
    for (int s = 0; s < 2; s++) random_on[s] = 0;
    setup_system(2);
    random_phase(2, 600, "after reset");
    check_memory(1);
    flush_all();
    check_memory(0);
  endtask

  // a line the bridge never saw, so the inclusion check must flag it
  task automatic test_selftest_inclusion();
    line_t fake;
    setup_system(2);
    build_pools(2);
    random_phase(2, 200, "traffic");
    fake = line_at(region_at(1, 500), 9);
    install(0, fake, ST_S, gold(fake));
    check_inclusion("fake line");
    remove(0, fake);
  endtask

  function automatic void check_swmr_all();
    bit lines[line_t];
    for (int s = 0; s < sock_count; s++) foreach (held[s][a]) lines[a] = 1;
    foreach (lines[a]) swmr(a, "quiescence");
  endfunction

  task automatic flush_all();
    for (int s = 0; s < sock_count; s++) begin
      line_t lines[$];
      foreach (held[s][a]) lines.push_back(a);
      foreach (lines[i]) cmd_q[s].push_back('{CMD_EVICT, lines[i]});
    end
    drain("flush");
    for (int s = 0; s < sock_count; s++)
      if (held[s].num() != 0) error($sformatf("s%0d still holds %0d lines after the flush", s, held[s].num()));
  endtask

  `include "tb_tests_modes.svh"
  `include "tb_tests_counters.svh"
  `include "tb_tests_perf.svh"
  `include "tb_tests_system.svh"
  `include "tb_tests_mutants.svh"
  `include "tb_tests_learn.svh"
  `include "tb_tests_soak.svh"
  `include "tb_tests_cov.svh"
  `include "tb_tests_wbpath.svh"

  // end of test
  bit finished = 0;

  function automatic void finish_test(string reason);
    string summary;
    if (finished) return;
    finished = 1;
    if (reason != "") error(reason);
    summary = $sformatf(
        "requests=%0d fills=%0d snoop_data=%0d snoop_sets=%0d replays=%0d dropped=%0d backinv=%0d llc_snoops=%0d snoop_msgs=%0d stores=%0d wb_dirty=%0d evict_clean=%0d inclusion=%0d memory=%0d cycles=%0d",
        requests, fills_checked, snoop_data_checked, ser_checked, replays, dropped, backinv, snoops_llc, snoop_msgs,
        stores, wb_dirty, evict_clean, incl_checked, mem_checked, cycle);
    $display("COVER unsnooped=%0d replays=%0d dropped=%0d violations_dropped=%0d backinv=%0d victims_given=%0d snoop_held_cycles=%0d wb_cancelled=%0d granted_s=%0d granted_e=%0d race_replay=%0d race_ordered=%0d sweep_points=%0d snoop_behind_binv=%0d snoop_after_dirty_binv=%0d given_twice=%0d dirty_replay=%0d binv_dirty_over4=%0d same_set_pair=%0d slot_wake=%0d rsp_reordered=%0d",
             cov_unsnooped, replays, dropped, ser_violations_dropped, backinv, victims_given,
             cov_snoop_held, cov_wb_cancelled, granted_s, granted_e, cov_race_replay,
             cov_race_ordered, cov_sweep_points, cov_snoop_behind_binv, cov_snoop_after_dirty_binv,
             cov_given_twice, cov_dirty_replay, cov_binv_dirty_over4, cov_same_set_pair,
             cov_slot_wake, cov_rsp_reordered);
    prec_summary();
    if (latency >= 0) summary = {$sformatf("latency_cycles=%0d ", latency), summary};
    summary = {test_counts, summary};
    // a checker self-test passes when its injected fault was reported
    if (test_name.substr(0, 8) == "selftest_") begin
      if (errors != 0 && reason == "") begin
        $display("PASS %s seed=%0d detected=%0d %s", test_name, seed_value, errors, summary);
        $finish;
      end else begin
        $display("FAIL %s seed=%0d injected fault not reported %s", test_name, seed_value, summary);
        $fatal(1, "test %s failed", test_name);
      end
    end else if (errors == 0) begin
      $display("PASS %s seed=%0d %s", test_name, seed_value, summary);
      $finish;
    end else begin
      $display("FAIL %s seed=%0d errors=%0d %s", test_name, seed_value, errors, summary);
      $fatal(1, "test %s failed", test_name);
    end
  endfunction

  function automatic void require(bit condition, string what);
    if (!condition) error($sformatf("nothing checked: %s", what));
  endfunction

  initial begin
    // a real falling edge, so the asynchronous resets act before the first clock
    #1 rst_n = 1'b0;
    for (int s = 0; s < SOCKS; s++) begin
      psel[s] = 1'b0;
      penable[s] = 1'b0;
      pwrite[s] = 1'b0;
      paddr[s] = '0;
      pwdata[s] = '0;
      pstrb[s] = '0;
    end
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed_value));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    seed = seed_value;
    trace = $test$plusargs("trace");
    // the random rows fail on an imprecise presence answer, the others only report it
    prec_strict = test_name.substr(0, 6) == "random_" || test_name.substr(0, 12) == "reset_traffic" ||
        test_name inside {"epoch_random", "mask_random", "leave_random"};
    snoop_data_check = 1;
    rng_seed(seed_value);

    case (test_name)
      "rd_shared_local": test_rd_shared_local();
      "rd_shared_remote": test_rd_shared_remote();
      "rd_own_remote_with_sharer": test_rd_own_remote_with_sharer();
      "wb_dirty": test_wb_dirty();
      "evict_clean": test_evict_clean();
      "private_relearn": test_private_relearn();
      "victim_backinv": test_victim_backinv();
      "latency": test_latency();
      "reset_first_cycle": test_reset_first_cycle();
      "random_2s": test_random(2);
      "random_3s": test_random(3);
      "random_4s": test_random(4);
      "random_races_2s": test_random_races(2);
      "random_races_3s": test_random_races(3);
      "random_races_4s": test_random_races(4);
      "reset_traffic": test_reset_traffic();
      "selftest_fill": begin
        inject = 1;
        test_random(2, 400);
      end
      "selftest_sset": begin
        inject = 2;
        test_random(2, 400);
      end
      "selftest_inclusion": test_selftest_inclusion();
      "selftest_line_order": begin
        inject = 3;
        test_backinv_meets_snoop();
      end
      "downgrade_race_2s": test_downgrade_race(2);
      "downgrade_race_3s": test_downgrade_race(3);
      "dr04_sweep": test_dr04_sweep();
      "replay_count": test_replay_count();
      "backinv_meets_snoop": test_backinv_meets_snoop();
      "dr02_given": test_dr02_given();
      "dr01_dirty_replay": test_dr01_dirty_replay();
      "dr06_backinv_dirty": test_dr06_backinv_dirty();
      "mc6_pin": test_mc6_pin();
      "mc8_wake": test_mc8_wake();
      "llc_order": test_llc_order();
      "regs": test_regs();
      "link_errors": test_link_errors();
      "way_mask_reduce": test_way_mask_reduce();
      "filter_toggle": test_filter_toggle();
      "counters": test_counters();
      "pin_progress": test_pin_progress();
      "apb_reset": test_apb_reset();
      "unexpected": test_unexpected();
      "stalled_home": test_stalled_home();
      "local_home_block": test_local_home_block();
      "departed_llc": test_departed_llc();
      "leave_join": test_leave_join();
      "mc4_leave_read": test_mc4_leave_read();
      "mask_pinned": test_mask_pinned();
      "leave_rsp_on_link": test_leave_rsp_on_link();
      "link_errors_ports": test_link_errors_ports();
      "epoch_line": test_epoch_line();
      "snoop_then_read": test_snoop_then_read();
      "wb_meets_binv": test_wb_meets_binv();
      "snoop_burst_wb": test_snoop_burst_wb();
      "learn_burst_2s": test_learn_burst(2);
      "learn_burst_4s": test_learn_burst(4);
      "learn_rd_own": test_learn_rd_own();
      "unexpected_line": test_unexpected_line();
      "mc10_learn_wake": test_mc10_learn_wake();
      "mc7_mark": test_mc7_mark();
      "mc11_merge_snoop": test_mc11_merge_snoop();
      "snpinv_after_fill": test_snpinv_after_fill();
      "counters_exact": test_counters_exact(2);
      "counters_exact_4s": test_counters_exact(4);
      "reset_traffic_3s": test_reset_traffic_wide(3);
      "reset_traffic_4s": test_reset_traffic_wide(4);
      "epoch_random": test_epoch_random();
      "mask_random": test_mask_random();
      "leave_random": test_leave_random();
      "random_upgrade": test_random_upgrade(3);
      "pinned_set_snoop": test_pinned_set_snoop();
      "search_backpressure": test_search_backpressure();
      "wait_pins_nothing": test_wait_pins_nothing();
      "link_errors_same_cycle": test_link_errors_same_cycle();
      "link_error_protocol": test_link_error_protocol();
      "search_refused": test_search_refused();
      "eviction_refused": test_eviction_refused();
      "eviction_refused_link": test_eviction_refused_link();
      "snoop_split_3s": test_snoop_split(3);
      "snoop_split_4s": test_snoop_split(4);
      `include "tb_tests_model.svh"
      default: error($sformatf("unknown test %s", test_name));
    endcase

    drain("final");
    check_inclusion("final");
    require(fills_checked > 0, "fills");
    require(ser_checked > 0, "snoop sets");
    require(requests > 0, "requests");
    if (test_name == "victim_backinv") require(backinv > 0, "back-invalidations");
    if (test_name == "replay_count") require(replays > 0, "replays");
    if (test_name == "llc_order") require(backinv > 0 && snoops_llc > 0, "llc snoops and back-invalidations");
    if (test_name == "backinv_meets_snoop") require(cov_snoop_behind_binv > 0, "snoops behind a BackInv");
    if (test_name == "dr02_given") require(cov_given_twice > 0, "writeback trackers snooped twice");
    if (test_name == "dr06_backinv_dirty") require(backinv > 0, "back-invalidations");
    if (test_name.substr(0, 6) == "random_" || test_name.substr(0, 12) == "reset_traffic") begin
      require(snoops_llc > 0, "llc snoops");
      require(replays > 0, "replays");
      require(backinv > 0, "back-invalidations");
      require(incl_checked > 0, "inclusion");
      require(mem_checked > 0, "memory");
    end
    finish_test("");
  end

endmodule
