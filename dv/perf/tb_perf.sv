module tb_perf;

  import aeg_ref_pkg::*;
  import aeg_perf_pkg::*;

  localparam int SOCKS = 4;

  localparam logic [11:0] REG_HOME = 12'h004;
  localparam logic [11:0] REG_MODE_SHADOW = 12'h008;
  localparam logic [11:0] REG_MODE_ACTIVE = 12'h00C;
  localparam logic [11:0] REG_APPLY = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_LEAVE = 12'h01C;
  localparam logic [11:0] REG_ERR_STATUS = 12'h020;
  localparam logic [11:0] REG_LINK_STATUS = 12'h02C;
  localparam logic [7:0] HOME_MAP = 8'hE4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  always @(negedge clk) cycle++;

  string test_name = "throughput";
  int unsigned seed_value = 1;
  longint max_cycles = 2_000_000;
  int sock_count = 4;

  // one bridge facing three socket models, or four bridges
  bit models_on = 0;

  logic psel[SOCKS];
  logic penable[SOCKS];
  logic pwrite[SOCKS];
  logic [11:0] paddr[SOCKS];
  logic [31:0] pwdata[SOCKS];
  wire pready[SOCKS];
  wire [31:0] prdata[SOCKS];
  wire pslverr[SOCKS];
  wire irq[SOCKS];

  wire link_tx_valid[SOCKS][3];
  wire link_tx_ready[SOCKS][3];
  wire [255:0] link_tx_flit[SOCKS][3];
  wire link_rx_valid[SOCKS][3];
  wire link_rx_ready[SOCKS][3];
  wire [255:0] link_rx_flit[SOCKS][3];
  wire link_busy[SOCKS][3];

  // bridge 0 ports as seen through the socket model links
  wire model_tx_ready[3];
  wire model_rx_valid[3];
  wire [255:0] model_rx_flit[3];
  wire model_busy[3];
  logic model_offer[3];

  wire sock_busy[SOCKS];
  logic sock_clk[SOCKS];
  logic sock_rst_n[SOCKS];

  for (genvar s = 0; s < SOCKS; s++) begin : g_sock
    wire [2:0] lnk_tx_valid;
    wire [767:0] lnk_tx_flit;
    wire [2:0] lnk_rx_ready;
    wire [2:0] tx_ready;
    wire [2:0] rx_valid;
    wire [767:0] rx_flit;

    assign sock_clk[s] = (s < sock_count) ? clk : 1'b0;
    assign sock_rst_n[s] = (s < sock_count) ? rst_n : 1'b0;

    for (genvar k = 0; k < 3; k++) begin : g_port
      assign link_tx_valid[s][k] = lnk_tx_valid[k];
      assign link_tx_flit[s][k] = lnk_tx_flit[256*k+:256];
      assign link_rx_ready[s][k] = lnk_rx_ready[k];
      if (s == 0) begin : g_mux
        assign tx_ready[k] = models_on ? model_tx_ready[k] : link_tx_ready[s][k];
        assign rx_valid[k] = models_on ? model_rx_valid[k] : link_rx_valid[s][k];
        assign rx_flit[256*k+:256] = models_on ? model_rx_flit[k] : link_rx_flit[s][k];
      end else begin : g_direct
        assign tx_ready[k] = link_tx_ready[s][k];
        assign rx_valid[k] = link_rx_valid[s][k];
        assign rx_flit[256*k+:256] = link_rx_flit[s][k];
      end
    end

    aeg_tb_sock #(
        .SOCK(s),
        .PERF_LLC(1)
    ) u_sock (
        .clk(sock_clk[s]),
        .rst_n(sock_rst_n[s]),
        .socket_present(4'b1111),
        .lnk_tx_valid(lnk_tx_valid),
        .lnk_tx_ready(tx_ready),
        .lnk_tx_flit(lnk_tx_flit),
        .lnk_rx_valid(rx_valid),
        .lnk_rx_ready(lnk_rx_ready),
        .lnk_rx_flit(rx_flit),
        .psel(psel[s]),
        .penable(penable[s]),
        .pwrite(pwrite[s]),
        .paddr(paddr[s]),
        .pwdata(pwdata[s]),
        .pstrb(4'hf),
        .pready(pready[s]),
        .prdata(prdata[s]),
        .pslverr(pslverr[s]),
        .irq(irq[s]),
        .busy(sock_busy[s])
    );
  end

  // bridge links, port k naming the k-th other socket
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
          .active(!models_on && a < sock_count && B < sock_count),
          .hold(1'b0),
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

  // socket models on the ports of bridge 0
  for (genvar k = 0; k < 3; k++) begin : g_model
    wire tx_valid;
    wire tx_ready;
    wire [255:0] tx_flit;
    wire rx_valid;
    wire rx_ready;
    wire [255:0] rx_flit;

    aeg_tb_link #(
        .SRC(0),
        .DST(k + 1)
    ) u_to_model (
        .clk(clk),
        .rst_n(rst_n),
        .active(models_on),
        .hold(1'b0),
        .tx_valid(link_tx_valid[0][k]),
        .tx_ready(model_tx_ready[k]),
        .tx_flit(link_tx_flit[0][k]),
        .rx_valid(rx_valid),
        .rx_ready(rx_ready),
        .rx_flit(rx_flit)
    );

    aeg_tb_link #(
        .SRC(k + 1),
        .DST(0)
    ) u_from_model (
        .clk(clk),
        .rst_n(rst_n),
        .active(models_on),
        .hold(1'b0),
        .tx_valid(tx_valid),
        .tx_ready(tx_ready),
        .tx_flit(tx_flit),
        .rx_valid(model_rx_valid[k]),
        .rx_ready(link_rx_ready[0][k]),
        .rx_flit(model_rx_flit[k])
    );

    aeg_perf_sock #(
        .SOCK(k + 1)
    ) u_sock (
        .clk(clk),
        .rst_n(rst_n && models_on),
        .offer(model_offer[k]),
        .tx_valid(tx_valid),
        .tx_ready(tx_ready),
        .tx_flit(tx_flit),
        .rx_valid(rx_valid),
        .rx_ready(rx_ready),
        .rx_flit(rx_flit)
    );

    assign model_busy[k] = u_sock.busy_count != 0 || u_to_model.queued != 0 || u_to_model.rx_valid ||
        u_from_model.queued != 0 || u_from_model.rx_valid;
  end

  bit lookups_on = 0;

  // snoops offered in a share of cycles, each by one model picked at random
  int snoop_offer_pct = 0;
  longint snoop_offers = 0;

  always @(posedge clk) begin
    int pick;
    pick = -1;
    if (rst_n && models_on && snoop_offer_pct != 0 && chance(snoop_offer_pct)) pick = int'(rnd() % 3);
    if (pick >= 0 && lookups_on) snoop_offers++;
    for (int k = 0; k < 3; k++) model_offer[k] <= (pick == k);
  end

  int idle_cycles = 0;

  always @(posedge clk) begin
    bit busy;
    busy = 0;
    for (int s = 0; s < sock_count; s++) begin
      if (sock_busy[s]) busy = 1;
      for (int k = 0; k < 3; k++) if (link_busy[s][k]) busy = 1;
    end
    for (int k = 0; k < 3; k++) if (models_on && model_busy[k]) busy = 1;
    if (busy || !rst_n) idle_cycles <= 0;
    else if (idle_cycles < 1_000_000) idle_cycles <= idle_cycles + 1;
  end

  // watchdogs
  longint last_progress = 0;
  longint last_fills = 0;

  always @(posedge clk) begin
    if (fills_checked != last_fills || idle_cycles > 0) begin
      last_fills = fills_checked;
      last_progress = cycle;
    end
    if (cycle > max_cycles) finish_test("watchdog: cycle limit reached");
    if (cycle - last_progress > 40_000) finish_test("watchdog: no fill for 40000 cycles with traffic pending");
  end

  // filter lookups of bridge 0: local requests and incoming snoops that enter the pipeline
  longint lookups_req = 0;
  longint lookups_snp = 0;
  longint lookups_cancelled = 0;
  longint lookup_cycles = 0;
  bit req_op_taken = 0;

  always @(posedge clk) begin
    if (rst_n && lookups_on) begin
      lookup_cycles++;
      if (req_op_taken && g_sock[0].u_sock.u_bridge.rqt_cancel_p1) lookups_cancelled++;
      if (g_sock[0].u_sock.u_bridge.rqt_req_op_valid && g_sock[0].u_sock.u_bridge.rfa_req_op_ready) lookups_req++;
      if (g_sock[0].u_sock.u_bridge.snp_op_valid && g_sock[0].u_sock.u_bridge.rfa_snp_op_ready) lookups_snp++;
    end
    req_op_taken = rst_n && lookups_on && g_sock[0].u_sock.u_bridge.rqt_req_op_valid &&
        g_sock[0].u_sock.u_bridge.rfa_req_op_ready;
  end

  // filter op channels of every bridge, one segment per epoch
  localparam int SEGMENTS = 8;
  localparam int OP_READ = 0;
  localparam int OP_EVICT = 1;
  localparam int OP_SNOOP = 2;
  localparam int OP_MERGE = 3;
  localparam int OP_REENTRY = 4;
  localparam int OP_SWEEP = 5;
  localparam int OP_KINDS = 6;

  bit ops_on = 0;
  int ops_segment[SOCKS];
  logic ops_epoch[SOCKS];
  longint ops_cycles[SOCKS][SEGMENTS];
  longint ops_offered[SOCKS][SEGMENTS];
  longint ops_taken[SOCKS][SEGMENTS][OP_KINDS];

  function automatic void ops_clear();
    for (int s = 0; s < SOCKS; s++) begin
      ops_segment[s] = 0;
      for (int g = 0; g < SEGMENTS; g++) begin
        ops_cycles[s][g] = 0;
        ops_offered[s][g] = 0;
        for (int k = 0; k < OP_KINDS; k++) ops_taken[s][g][k] = 0;
      end
    end
  endfunction

  for (genvar s = 0; s < SOCKS; s++) begin : g_ops
    always @(posedge clk) begin
      logic epoch;
      bit [4:0] valid;
      bit [4:0] ready;
      int segment;
      epoch = g_sock[s].u_sock.u_bridge.cfg_epoch;
      if (rst_n && s < sock_count && ops_on) begin
        if (epoch != ops_epoch[s] && ops_segment[s] < SEGMENTS - 1) ops_segment[s]++;
        segment = ops_segment[s];
        valid = {g_sock[s].u_sock.u_bridge.biv_swp_valid, g_sock[s].u_sock.u_bridge.rqt_rpl_valid,
                 g_sock[s].u_sock.u_bridge.rqt_mrg_valid, g_sock[s].u_sock.u_bridge.snp_op_valid,
                 g_sock[s].u_sock.u_bridge.rqt_req_op_valid};
        ready = {g_sock[s].u_sock.u_bridge.rfa_swp_ready, g_sock[s].u_sock.u_bridge.rfa_rpl_ready,
                 g_sock[s].u_sock.u_bridge.rfa_mrg_ready, g_sock[s].u_sock.u_bridge.rfa_snp_op_ready,
                 g_sock[s].u_sock.u_bridge.rfa_req_op_ready};
        ops_cycles[s][segment]++;
        ops_offered[s][segment] += $countones(valid);
        if (valid[0] && ready[0]) begin
          if (g_sock[s].u_sock.u_bridge.rqt_req_op[3:0] inside {4'd3, 4'd4}) ops_taken[s][segment][OP_EVICT]++;
          else ops_taken[s][segment][OP_READ]++;
        end
        if (valid[1] && ready[1]) ops_taken[s][segment][OP_SNOOP]++;
        if (valid[2] && ready[2]) ops_taken[s][segment][OP_MERGE]++;
        if (valid[3] && ready[3]) ops_taken[s][segment][OP_REENTRY]++;
        if (valid[4] && ready[4]) ops_taken[s][segment][OP_SWEEP]++;
      end
      ops_epoch[s] = epoch;
    end
  end

  function automatic longint ops_accepted(int s, int segment);
    longint total;
    total = 0;
    for (int k = 0; k < OP_KINDS; k++) total += ops_taken[s][segment][k];
    return total;
  endfunction

  // offered/accepted ops per clock of every bridge in one segment
  function automatic string ops_figure(int segment);
    string text;
    text = "";
    for (int s = 0; s < sock_count; s++) begin
      real cycles;
      cycles = (ops_cycles[s][segment] == 0) ? 1.0 : real'(ops_cycles[s][segment]);
      text = {text, (s == 0) ? "" : ",", $sformatf("%.2f/%.2f", real'(ops_offered[s][segment]) / cycles,
                                                  real'(ops_accepted(s, segment)) / cycles)};
    end
    return text;
  endfunction

  function automatic void ops_report(int segment, string name);
    for (int s = 0; s < sock_count; s++) begin
      real cycles;
      if (ops_cycles[s][segment] == 0) continue;
      cycles = real'(ops_cycles[s][segment]);
      $display("s%0d %s: %0d cycles, ops offered %.3f accepted %.3f per clock (reads %.3f evictions %.3f snoops %.3f merges %.3f re-entries %.3f sweeps %.3f)",
               s, name, ops_cycles[s][segment], real'(ops_offered[s][segment]) / cycles,
               real'(ops_accepted(s, segment)) / cycles, real'(ops_taken[s][segment][OP_READ]) / cycles,
               real'(ops_taken[s][segment][OP_EVICT]) / cycles, real'(ops_taken[s][segment][OP_SNOOP]) / cycles,
               real'(ops_taken[s][segment][OP_MERGE]) / cycles, real'(ops_taken[s][segment][OP_REENTRY]) / cycles,
               real'(ops_taken[s][segment][OP_SWEEP]) / cycles);
    end
  endfunction

  // apb
  task automatic apb_access(int s, bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    psel[s] <= 1'b1;
    penable[s] <= 1'b0;
    pwrite[s] <= write;
    paddr[s] <= addr;
    pwdata[s] <= wdata;
    @(posedge clk);
    penable[s] <= 1'b1;
    @(posedge clk);
    while (!pready[s]) @(posedge clk);
    rdata = prdata[s];
    if (pslverr[s]) error($sformatf("s%0d apb %s of %h answered pslverr", s, write ? "write" : "read", addr));
    psel[s] <= 1'b0;
    penable[s] <= 1'b0;
  endtask

  task automatic apb_write(int s, logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    apb_access(s, 1, addr, data, rdata);
  endtask

  task automatic apb_read(int s, logic [11:0] addr, output logic [31:0] data);
    apb_access(s, 0, addr, 32'd0, data);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic poll(int s, logic [11:0] addr, logic [31:0] mask, logic [31:0] value, int limit,
                      string what);
    logic [31:0] data;
    longint start;
    start = cycle;
    do apb_read(s, addr, data); while ((data & mask) != value && cycle - start < limit);
    if ((data & mask) != value) error($sformatf("s%0d %s: register %h reads %h", s, what, addr, data));
  endtask

  function automatic int bridges();
    return models_on ? 1 : sock_count;
  endfunction

  task automatic setup(bit with_models);
    models_on = with_models;
    sock_count = with_models ? 1 : 4;
    num_socks = 4;
    home_shift = HOME_SHIFT;
    for (int i = 0; i < 4; i++) home_map[i] = i;
    lnk_stall_pct = 0;
    rst_n <= 1'b0;
    wait_cycles(rnd_range(5, 20));
    @(negedge clk);
    rst_n <= 1'b1;
    reset_model();
    reset_counts();
    wait_cycles(4);
    for (int s = 0; s < bridges(); s++) begin
      poll(s, REG_STATUS, 32'h1, 32'h1, 2000, "filter walk");
      apb_write(s, REG_HOME, {16'd0, HOME_MAP, 8'(HOME_SHIFT)});
    end
    for (int s = 0; s < bridges(); s++) poll(s, REG_LINK_STATUS, 32'h7, 32'h7, 4000, "links up");
  endtask

  task automatic drain(string where);
    longint start;
    wait_cycles(2);
    start = cycle;
    while (idle_cycles < 200 && cycle - start < 200_000) @(posedge clk);
    if (idle_cycles < 200) error($sformatf("drain at %s did not finish", where));
  endtask

  // the bridges' own error capture must stay clear
  task automatic check_errors();
    for (int s = 0; s < bridges(); s++) begin
      logic [31:0] status;
      apb_read(s, REG_ERR_STATUS, status);
      if (status[3:0] != 0) error($sformatf("s%0d ERR_STATUS %h after the run", s, status));
    end
  endtask

  string figures = "";

  `include "tb_perf_tests.svh"
  bit finished = 0;

  function automatic void finish_test(string reason);
    string summary;
    if (finished) return;
    finished = 1;
    if (reason != "") error(reason);
    summary = $sformatf("requests=%0d fills=%0d snoop_sets=%0d replays=%0d backinv=%0d llc_snoops=%0d snoop_msgs=%0d stores=%0d wb_dirty=%0d evict_clean=%0d cycles=%0d",
                        requests, fills_checked, ser_checked, replays, backinv, snoops_llc,
                        snoop_msgs, stores, wb_dirty, evict_clean, cycle);
    if (errors == 0) begin
      $display("PASS %s seed=%0d %s%s", test_name, seed_value, figures, summary);
      $finish;
    end else begin
      $display("FAIL %s seed=%0d errors=%0d %s%s", test_name, seed_value, errors, figures, summary);
      $fatal(1, "test %s failed", test_name);
    end
  endfunction

  function automatic void require(bit condition, string what);
    if (!condition) error($sformatf("nothing checked: %s", what));
  endfunction

  initial begin
    #1 rst_n = 1'b0;
    for (int s = 0; s < SOCKS; s++) begin
      psel[s] = 1'b0;
      penable[s] = 1'b0;
      pwrite[s] = 1'b0;
      paddr[s] = '0;
      pwdata[s] = '0;
    end
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed_value));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    seed = seed_value;
    trace = $test$plusargs("trace");
    rng_seed(seed_value);

    case (test_name)
      "throughput": test_throughput();
      "snoop_ratio": test_snoop_ratio();
      "mode_stop": test_mode_stop(0);
      "mode_stop_carried": test_mode_stop(1);
      default: error($sformatf("unknown test %s", test_name));
    endcase

    require(fills_checked > 0, "fills");
    require(ser_checked > 0, "serializations");
    finish_test("");
  end

endmodule
