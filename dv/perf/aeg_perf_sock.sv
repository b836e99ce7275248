module aeg_perf_sock #(
    parameter int SOCK = 1
) (
    input logic clk,
    input logic rst_n,
    input logic offer,

    output logic tx_valid,
    input logic tx_ready,
    output logic [255:0] tx_flit,

    input logic rx_valid,
    output logic rx_ready,
    input logic [255:0] rx_flit
);

  import aeg_ref_pkg::*;
  import aeg_perf_pkg::*;

  localparam bit [3:0] RD_SHARED = 4'd0;
  localparam bit [3:0] RD_OWN = 4'd1;
  localparam bit [3:0] WB_REQ = 4'd2;
  localparam bit [3:0] SNP_SHARED = 4'd3;
  localparam bit [3:0] SNP_INV = 4'd4;
  localparam bit [3:0] SNP_RSP = 4'd5;
  localparam bit [3:0] COMP_ACK = 4'd6;
  localparam bit [3:0] WB_GO = 4'd7;
  localparam bit [3:0] COMP_DATA = 4'd9;
  localparam bit [3:0] SNP_DATA = 4'd10;
  localparam bit [3:0] WB_DATA = 4'd11;

  localparam int TRACKERS = 64;
  localparam int OFFER_LIMIT = 8;

  typedef enum int {
    T_FREE,
    T_LINE,
    T_ACK,
    T_WB_DATA,
    T_SNP_RSP
  } stage_t;

  typedef struct {
    stage_t stage;
    bit [3:0] opc;
    line_t addr;
    logic [6:0] rid;
    bit [3:0] sset;
  } tracker_t;

  typedef struct {
    logic [79:0] msg;
    bit has_data;
    data_t line;
  } out_t;

  tracker_t trk[TRACKERS];
  bit line_busy[line_t];
  int waiting[$];
  logic [79:0] req_q[$];

  out_t tx_q[$];
  logic [79:0] snp_q[$];
  logic [255:0] data_q[$];
  int snp_credits;
  bit peer_up;
  bit init_sent;
  int ret_rd;
  int ret_wb;
  int ret_snp;

  logic [79:0] rx_wait[$];
  data_t rx_line;
  int rx_half;

  // line values of this home, and the sockets that were given lines of a region
  data_t value[line_t];
  bit holds[MAX_SOCKS][region_t];
  int offers;
  int busy_count;

  longint reads_served;
  longint snoops_sent;
  longint offers_lost;

  function automatic logic [79:0] message(bit [3:0] opc, line_t addr, logic [6:0] rid,
                                          logic [5:0] hid, logic [1:0] soc, logic [3:0] set,
                                          logic [1:0] st, bit flg);
    return {11'd0, flg, st, set, soc, hid, rid, addr, opc, 1'b1};
  endfunction

  function automatic void send(logic [79:0] msg, bit has_data, data_t line);
    out_t entry;
    entry.msg = msg;
    entry.has_data = has_data;
    entry.line = line;
    tx_q.push_back(entry);
  endfunction

  function automatic int free_tracker();
    for (int h = 0; h < TRACKERS; h++) if (trk[h].stage == T_FREE) return h;
    return -1;
  endfunction

  // requests come only from socket 0, so a region homed at socket 0 was given to no model
  function automatic bit given(int s, line_t addr);
    return holds[s].exists(region_of(addr));
  endfunction

  function automatic data_t line_value(line_t addr);
    if (value.exists(addr)) return value[addr];
    return init_value(addr);
  endfunction

  function automatic void release_line(int h);
    line_busy.delete(trk[h].addr);
    trk[h].stage = T_FREE;
  endfunction

  function automatic bit waits_for(int h, stage_t stage, line_t addr, string what);
    if (trk[h].stage != stage || trk[h].addr != addr) begin
      error($sformatf("socket model %0d: %s line=%h for tracker %0d in stage %0d line=%h", SOCK,
                      what, addr, h, trk[h].stage, trk[h].addr));
      return 0;
    end
    return 1;
  endfunction

  // a message from the bridge, with its line for data messages
  function automatic void receive(logic [79:0] msg, data_t line);
    bit [3:0] opc;
    line_t addr;
    int h;
    opc = msg[4:1];
    addr = msg[46:5];
    h = int'(msg[59:54]);
    case (opc)
      RD_SHARED, RD_OWN, WB_REQ: req_q.push_back(msg);
      COMP_ACK: if (waits_for(h, T_ACK, addr, "CompAck")) release_line(h);
      WB_DATA: begin
        if (waits_for(h, T_WB_DATA, addr, "WbData")) begin
          if (!msg[68]) value[addr] = line;
          release_line(h);
        end
      end
      SNP_RSP, SNP_DATA: begin
        if (waits_for(h, T_SNP_RSP, addr, "snoop response")) begin
          if (opc == SNP_DATA) begin
            if (msg[67:66] != ST_M) error($sformatf("socket model %0d: SnpData line=%h in state %0d", SOCK, addr, msg[67:66]));
            value[addr] = line;
          end
          release_line(h);
        end
      end
      // models hold no line, so a snoop from the bridge's home finds I
      SNP_SHARED, SNP_INV: begin
        send(message(SNP_RSP, addr, 7'd0, msg[59:54], 2'd0, 4'd0, ST_I, given(SOCK, addr)), 0, '0);
        ret_snp++;
      end
      default: error($sformatf("socket model %0d: unexpected opcode %0d line=%h", SOCK, opc, addr));
    endcase
  endfunction

  function automatic void unpack(logic [255:0] flit);
    if (rx_wait.size() != 0) begin
      if (rx_half == 0) begin
        rx_line[255:0] = flit;
        rx_half = 1;
      end else begin
        rx_line[511:256] = flit;
        rx_half = 0;
        receive(rx_wait.pop_front(), rx_line);
      end
      return;
    end
    case (flit[1:0])
      2'd2: begin
        if (flit[18:17] != 2'd0) error($sformatf("socket model %0d: initialization flit from socket %0d", SOCK, flit[18:17]));
        snp_credits = int'(flit[16:12]);
        peer_up = 1;
      end
      2'd1: begin
        if (!peer_up) error($sformatf("socket model %0d: header flit before initialization", SOCK));
        snp_credits += int'(flit[250:248]);
        if (snp_credits > 16) error($sformatf("socket model %0d: snoop credits above the grant", SOCK));
        for (int k = 0; k < 3; k++) begin
          logic [79:0] slot;
          slot = flit[2+80*k+:80];
          if (!slot[0]) continue;
          if (slot[4:1] inside {COMP_DATA, SNP_DATA, WB_DATA}) rx_wait.push_back(slot);
          else receive(slot, '0);
        end
      end
      default: error($sformatf("socket model %0d: flit of type %0d", SOCK, flit[1:0]));
    endcase
  endfunction

  // requests leave the queue for a tracker in arrival order, which returns their credit
  function automatic void take_requests();
    while (req_q.size() != 0) begin
      int h;
      logic [79:0] msg;
      h = free_tracker();
      if (h < 0) return;
      msg = req_q.pop_front();
      trk[h].stage = T_LINE;
      trk[h].opc = msg[4:1];
      trk[h].addr = msg[46:5];
      trk[h].rid = msg[53:47];
      trk[h].sset = msg[65:62];
      waiting.push_back(h);
      if (msg[4:1] == WB_REQ) ret_wb++;
      else ret_rd++;
    end
  endfunction

  // waiters of a line are served in arrival order
  function automatic void serve_lines();
    int kept[$];
    foreach (waiting[i]) begin
      int h;
      line_t addr;
      h = waiting[i];
      addr = trk[h].addr;
      if (line_busy.exists(addr)) begin
        kept.push_back(h);
        continue;
      end
      line_busy[addr] = 1;
      if (trk[h].opc == WB_REQ) begin
        send(message(WB_GO, addr, trk[h].rid, 6'(h), 2'd0, 4'd0, 2'd0, 0), 0, '0);
        trk[h].stage = T_WB_DATA;
      end else begin
        logic [3:0] present;
        bit [1:0] granted;
        present = '0;
        for (int s = 1; s < MAX_SOCKS; s++) if (trk[h].sset[s] && given(s, addr)) present[s] = 1;
        granted = (trk[h].opc == RD_OWN || present == 0) ? ST_E : ST_S;
        serialized(SOCK, addr, trk[h].opc == RD_OWN, 0, int'(trk[h].rid), trk[h].sset);
        send(message(COMP_DATA, addr, trk[h].rid, 6'(h), 2'd0, present, granted, 0), 1, line_value(addr));
        comp_data(SOCK, 0, addr);
        trk[h].stage = T_ACK;
        reads_served++;
      end
    end
    waiting = kept;
  endfunction

  // a snoop on behalf of another socket, to a line homed here that no tracker owns
  function automatic void make_snoop();
    int index;
    region_t region;
    line_t addr;
    int h;
    int requester;
    if (offers == 0) return;
    h = free_tracker();
    if (h < 0) return;
    index = int'(rnd() % UNIFORM_REGIONS);
    index = (index & ~12) | (SOCK << 2);
    region = UNIFORM_BASE + region_t'(index);
    addr = {region, 6'(rnd() % 64)};
    if (line_busy.exists(addr)) return;
    requester = 1 + int'(rnd() % 3);
    line_busy[addr] = 1;
    trk[h].stage = T_SNP_RSP;
    trk[h].addr = addr;
    holds[requester][region] = 1;
    snp_q.push_back(message(chance(70) ? SNP_SHARED : SNP_INV, addr, 7'd0, 6'(h), 2'(requester),
                            4'd0, 2'd0, 0));
    offers--;
    snoops_sent++;
  endfunction

  function automatic logic [255:0] header();
    logic [255:0] flit;
    int rd;
    int wb;
    int snp;
    flit = '0;
    flit[1:0] = 2'd1;
    for (int k = 0; k < 3; k++) begin
      out_t entry;
      if (tx_q.size() == 0) break;
      entry = tx_q.pop_front();
      flit[2+80*k+:80] = entry.msg;
      if (entry.has_data) begin
        data_q.push_back(entry.line[255:0]);
        data_q.push_back(entry.line[511:256]);
      end
    end
    rd = (ret_rd > 7) ? 7 : ret_rd;
    wb = (ret_wb > 7) ? 7 : ret_wb;
    snp = (ret_snp > 7) ? 7 : ret_snp;
    ret_rd -= rd;
    ret_wb -= wb;
    ret_snp -= snp;
    flit[244:242] = 3'(rd);
    flit[247:245] = 3'(wb);
    flit[250:248] = 3'(snp);
    return flit;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
      tx_flit <= '0;
      rx_ready <= 1'b0;
      for (int h = 0; h < TRACKERS; h++) trk[h].stage = T_FREE;
      line_busy.delete();
      waiting.delete();
      req_q.delete();
      tx_q.delete();
      snp_q.delete();
      data_q.delete();
      rx_wait.delete();
      value.delete();
      for (int s = 0; s < MAX_SOCKS; s++) holds[s].delete();
      snp_credits = 0;
      peer_up = 0;
      init_sent = 0;
      ret_rd = 0;
      ret_wb = 0;
      ret_snp = 0;
      rx_half = 0;
      offers = 0;
      reads_served = 0;
      snoops_sent = 0;
      offers_lost = 0;
    end else begin
      rx_ready <= 1'b1;
      if (rx_valid && rx_ready) unpack(rx_flit);

      if (offer) begin
        if (offers < OFFER_LIMIT) offers++;
        else offers_lost++;
      end

      take_requests();
      serve_lines();
      make_snoop();

      if (!tx_valid || tx_ready) begin
        while (snp_q.size() != 0 && snp_credits > 0) begin
          send(snp_q.pop_front(), 0, '0);
          snp_credits--;
        end
        if (data_q.size() != 0) begin
          tx_valid <= 1'b1;
          tx_flit <= data_q.pop_front();
        end else if (!init_sent) begin
          tx_valid <= 1'b1;
          tx_flit <= {237'd0, 2'(SOCK), 5'd16, 5'd8, 5'd16, 2'd2};
          init_sent = 1;
        end else if (peer_up && (tx_q.size() != 0 || ret_rd != 0 || ret_wb != 0 || ret_snp != 0)) begin
          tx_valid <= 1'b1;
          tx_flit <= header();
        end else begin
          tx_valid <= 1'b0;
        end
      end
    end
    busy_count = req_q.size() + waiting.size() + tx_q.size() + snp_q.size() + data_q.size() + offers;
    for (int h = 0; h < TRACKERS; h++) if (trk[h].stage != T_FREE) busy_count++;
  end

endmodule
