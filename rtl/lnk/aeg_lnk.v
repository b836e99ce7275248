module aeg_lnk (
    input wire clk,
    input wire rst_n,
    input wire [1:0] socket_id,
    input wire rfa_init_done,
    input wire [3:0] cfg_members,

    // socket links
    output wire [  2:0] lnk_tx_valid,
    input  wire [  2:0] lnk_tx_ready,
    output wire [767:0] lnk_tx_flit,
    input  wire [  2:0] lnk_rx_valid,
    output wire [  2:0] lnk_rx_ready,
    input  wire [767:0] lnk_rx_flit,

    // requester
    input wire rqt_req_valid,
    output wire lnk_req_ready,
    input wire [79:0] rqt_req_msg,
    input wire [1:0] rqt_req_dst,
    output wire [7:0] lnk_req_room,
    input wire rqt_rsp_valid,
    output wire lnk_rqt_rsp_ready,
    input wire [79:0] rqt_rsp_msg,
    input wire [1:0] rqt_rsp_dst,
    input wire [511:0] rqt_rsp_data,
    output wire lnk_rqt_valid,
    input wire rqt_in_ready,
    output wire [79:0] lnk_rqt_msg,
    output wire [1:0] lnk_rqt_src,
    output wire [511:0] lnk_rqt_data,

    // home
    output wire [3:0] lnk_hom_rd_valid,
    input wire [3:0] hom_rd_ready,
    output wire [319:0] lnk_hom_rd_msg,
    output wire [3:0] lnk_hom_wb_valid,
    input wire [3:0] hom_wb_ready,
    output wire [319:0] lnk_hom_wb_msg,
    output wire lnk_hom_valid,
    input wire hom_in_ready,
    output wire [79:0] lnk_hom_msg,
    output wire [1:0] lnk_hom_src,
    output wire [511:0] lnk_hom_data,
    input wire [3:0] hom_snp_valid,
    output wire [3:0] lnk_snp_ready,
    input wire [319:0] hom_snp_msg,
    input wire hom_rsp_valid,
    output wire lnk_hom_rsp_ready,
    input wire [79:0] hom_rsp_msg,
    input wire [1:0] hom_rsp_dst,
    input wire [511:0] hom_rsp_data,

    // snoop responder
    output wire [3:0] lnk_snp_valid,
    input wire [3:0] snp_in_ready,
    output wire [319:0] lnk_snp_msg,
    input wire snp_rsp_valid,
    output wire lnk_snp_rsp_ready,
    input wire [79:0] snp_rsp_msg,
    input wire [1:0] snp_rsp_dst,
    input wire [511:0] snp_rsp_data,

    // errors and status
    output reg lnk_err_valid,
    output reg [3:0] lnk_err_code,
    output reg [31:0] lnk_err_info,
    output wire [2:0] lnk_port_up
);

  // shared definitions, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam UNITS = 3;
  localparam U_RQT = 0;
  localparam U_HOM = 1;
  localparam U_SNP = 2;
  localparam HOM_SOURCES = 5;
  localparam RQT_SOURCES = 4;
  localparam ERR_SOURCES = 6;
  localparam ERR_ADDR_W = 22;

  // link port of a remote socket, and socket of a link port
  // the own socket maps to port 0 so that unused port selects stay in range
  function automatic [1:0] port_of;
    input [1:0] socket;
    input [1:0] self;
    begin
      if (socket > self) begin
        port_of = socket - 2'd1;
      end else if (socket == self) begin
        port_of = 2'd0;
      end else begin
        port_of = socket;
      end
    end
  endfunction

  function automatic [1:0] socket_of;
    input [1:0] port;
    input [1:0] self;
    begin
      socket_of = (port >= self) ? port + 2'd1 : port;
    end
  endfunction

  function automatic is_data_msg;
    input [3:0] opc;
    begin
      is_data_msg = (opc == AEG_MSG_COMP_DATA) || (opc == AEG_MSG_SNP_DATA) ||
          (opc == AEG_MSG_WB_DATA);
    end
  endfunction

  // per-port wires
  wire [AEG_PORTS-1:0] tx_rd_ready;
  wire [AEG_PORTS-1:0] tx_wb_ready;
  wire [AEG_PORTS-1:0] tx_snp_ready;
  wire [AEG_PORTS*UNITS-1:0] tx_rsp_grant;
  wire [AEG_PORTS*UNITS-1:0] tx_dat_grant;
  wire [AEG_PORTS-1:0] rx_rd_valid;
  wire [AEG_PORTS-1:0] rx_wb_valid;
  wire [AEG_PORTS-1:0] rx_snp_valid;
  wire [AEG_PORTS-1:0] rx_hom_valid;
  wire [AEG_PORTS-1:0] rx_rqt_valid;
  wire [AEG_PORTS-1:0] rx_rd_pop;
  wire [AEG_PORTS-1:0] rx_wb_pop;
  wire [AEG_PORTS-1:0] rx_snp_pop;
  wire [AEG_PORTS-1:0] rx_hom_pop;
  wire [AEG_PORTS-1:0] rx_rqt_pop;
  wire [AEG_PORTS*AEG_MSG_W-1:0] rx_rd_msg;
  wire [AEG_PORTS*AEG_MSG_W-1:0] rx_wb_msg;
  wire [AEG_PORTS*AEG_MSG_W-1:0] rx_snp_msg;
  wire [AEG_PORTS-1:0] rx_rsp_valid;
  wire [AEG_PORTS-1:0] rx_rsp_to_rqt;
  wire [AEG_PORTS*AEG_MSG_W-1:0] rx_rsp_msg;
  wire [AEG_PORTS*AEG_DATA_W-1:0] rx_rsp_data;
  wire [AEG_PORTS-1:0] err_rx_valid;
  wire [AEG_PORTS*AEG_ERR_W-1:0] err_rx_code;
  wire [AEG_PORTS*AEG_OPC_W-1:0] err_rx_opc;
  wire [AEG_PORTS*ERR_ADDR_W-1:0] err_rx_addr;
  wire [AEG_PORTS-1:0] err_tx_valid;
  wire [AEG_PORTS*AEG_ERR_W-1:0] err_tx_code;

  // destination decode
  wire req_local = rqt_req_dst == socket_id;
  wire [1:0] req_port = port_of(rqt_req_dst, socket_id);
  wire req_is_wb = rqt_req_msg[AEG_MSG_OPC_LSB+:AEG_OPC_W] == AEG_MSG_WB_REQ;

  wire [UNITS-1:0] rsp_valid = {snp_rsp_valid, hom_rsp_valid, rqt_rsp_valid};
  wire [UNITS*AEG_SOCK_W-1:0] rsp_dst = {snp_rsp_dst, hom_rsp_dst, rqt_rsp_dst};
  wire [UNITS*AEG_MSG_W-1:0] rsp_msg = {snp_rsp_msg, hom_rsp_msg, rqt_rsp_msg};
  wire [UNITS*AEG_DATA_W-1:0] rsp_data = {snp_rsp_data, hom_rsp_data, rqt_rsp_data};
  wire [UNITS-1:0] rsp_local;
  wire [UNITS-1:0] rsp_is_data;
  wire [UNITS*2-1:0] rsp_port;
  wire [UNITS-1:0] rsp_ready;

  genvar u;
  generate
    for (u = 0; u < UNITS; u = u + 1) begin : g_unit
      wire [1:0] dst = rsp_dst[u*AEG_SOCK_W+:AEG_SOCK_W];
      wire [3:0] opc = rsp_msg[u*AEG_MSG_W+AEG_MSG_OPC_LSB+:AEG_OPC_W];
      assign rsp_local[u] = dst == socket_id;
      assign rsp_is_data[u] = is_data_msg(opc);
      assign rsp_port[u*2+:2] = port_of(dst, socket_id);
    end
  endgenerate

  // link ports
  genvar p;
  generate
    for (p = 0; p < AEG_PORTS; p = p + 1) begin : g_port
      wire [1:0] peer = socket_of(p[1:0], socket_id);
      wire init_valid;
      wire [AEG_CRD_W-1:0] init_rd;
      wire [AEG_CRD_W-1:0] init_wb;
      wire [AEG_CRD_W-1:0] init_snp;
      wire ret_valid;
      wire [AEG_FLIT_CRD_RET_W-1:0] ret_rd;
      wire [AEG_FLIT_CRD_RET_W-1:0] ret_wb;
      wire [AEG_FLIT_CRD_RET_W-1:0] ret_snp;
      wire [UNITS-1:0] to_port;

      assign to_port = rsp_valid & ~rsp_local & {
        rsp_port[U_SNP*2+:2] == p, rsp_port[U_HOM*2+:2] == p, rsp_port[U_RQT*2+:2] == p
      };

      wire rd_push = rqt_req_valid && !req_local && (req_port == p) && !req_is_wb && tx_rd_ready[p];
      wire wb_push = rqt_req_valid && !req_local && (req_port == p) && req_is_wb && tx_wb_ready[p];
      // the home's snoop channel of the peer socket feeds this port alone
      wire snp_push = hom_snp_valid[peer] && tx_snp_ready[p];
      wire [AEG_MSG_W-1:0] snp_msg = hom_snp_msg[peer*AEG_MSG_W+:AEG_MSG_W];

      assign rx_rd_pop[p]  = rx_rd_valid[p] && hom_rd_ready[peer];
      assign rx_wb_pop[p]  = rx_wb_valid[p] && hom_wb_ready[peer];
      assign rx_snp_pop[p] = rx_snp_valid[p] && snp_in_ready[peer];

      aeg_lnk_tx u_tx (
          .clk(clk),
          .rst_n(rst_n),
          .rfa_init_done(rfa_init_done),
          .socket_id(socket_id),
          .peer_member(cfg_members[peer]),
          .rd_push(rd_push),
          .wb_push(wb_push),
          .req_msg(rqt_req_msg),
          .rd_ready(tx_rd_ready[p]),
          .wb_ready(tx_wb_ready[p]),
          .snp_push(snp_push),
          .snp_msg(snp_msg),
          .snp_ready(tx_snp_ready[p]),
          .rsp_offer(to_port & ~rsp_is_data),
          .rsp_grant(tx_rsp_grant[p*UNITS+:UNITS]),
          .rsp_msg(rsp_msg),
          .dat_offer(to_port & rsp_is_data),
          .dat_grant(tx_dat_grant[p*UNITS+:UNITS]),
          .dat_msg(rsp_msg),
          .dat_data(rsp_data),
          .init_valid(init_valid),
          .init_rd(init_rd),
          .init_wb(init_wb),
          .init_snp(init_snp),
          .ret_valid(ret_valid),
          .ret_rd(ret_rd),
          .ret_wb(ret_wb),
          .ret_snp(ret_snp),
          .rd_freed(rx_rd_pop[p]),
          .wb_freed(rx_wb_pop[p]),
          .snp_freed(rx_snp_pop[p]),
          .tx_valid(lnk_tx_valid[p]),
          .tx_ready(lnk_tx_ready[p]),
          .tx_flit(lnk_tx_flit[p*AEG_FLIT_W+:AEG_FLIT_W]),
          .port_up(lnk_port_up[p]),
          .err_valid(err_tx_valid[p]),
          .err_code(err_tx_code[p*AEG_ERR_W+:AEG_ERR_W])
      );

      aeg_lnk_rx u_rx (
          .clk(clk),
          .rst_n(rst_n),
          .rfa_init_done(rfa_init_done),
          .peer_socket(peer),
          .port_up(lnk_port_up[p]),
          .rx_valid(lnk_rx_valid[p]),
          .rx_ready(lnk_rx_ready[p]),
          .rx_flit(lnk_rx_flit[p*AEG_FLIT_W+:AEG_FLIT_W]),
          .init_valid(init_valid),
          .init_rd(init_rd),
          .init_wb(init_wb),
          .init_snp(init_snp),
          .ret_valid(ret_valid),
          .ret_rd(ret_rd),
          .ret_wb(ret_wb),
          .ret_snp(ret_snp),
          .rd_valid(rx_rd_valid[p]),
          .rd_pop(rx_rd_pop[p]),
          .rd_msg(rx_rd_msg[p*AEG_MSG_W+:AEG_MSG_W]),
          .wb_valid(rx_wb_valid[p]),
          .wb_pop(rx_wb_pop[p]),
          .wb_msg(rx_wb_msg[p*AEG_MSG_W+:AEG_MSG_W]),
          .snp_valid(rx_snp_valid[p]),
          .snp_pop(rx_snp_pop[p]),
          .snp_msg(rx_snp_msg[p*AEG_MSG_W+:AEG_MSG_W]),
          .rsp_valid(rx_rsp_valid[p]),
          .rsp_to_rqt(rx_rsp_to_rqt[p]),
          .rsp_pop(rx_hom_pop[p] || rx_rqt_pop[p]),
          .rsp_msg(rx_rsp_msg[p*AEG_MSG_W+:AEG_MSG_W]),
          .rsp_data(rx_rsp_data[p*AEG_DATA_W+:AEG_DATA_W]),
          .err_valid(err_rx_valid[p]),
          .err_code(err_rx_code[p*AEG_ERR_W+:AEG_ERR_W]),
          .err_opc(err_rx_opc[p*AEG_OPC_W+:AEG_OPC_W]),
          .err_addr(err_rx_addr[p*ERR_ADDR_W+:ERR_ADDR_W])
      );
    end
  endgenerate

  // local request queues, bypassed while empty
  wire local_rd_room;
  wire local_rd_valid;
  wire [AEG_MSG_W-1:0] local_rd_msg;
  wire local_wb_room;
  wire local_wb_valid;
  wire [AEG_MSG_W-1:0] local_wb_msg;

  aeg_lnk_local_queue u_local_rd (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(rfa_init_done),
      .offer_valid(rqt_req_valid && req_local && !req_is_wb),
      .offer_msg(rqt_req_msg),
      .room_q(local_rd_room),
      .home_valid(local_rd_valid),
      .home_ready(hom_rd_ready[socket_id]),
      .home_msg(local_rd_msg)
  );

  aeg_lnk_local_queue u_local_wb (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(rfa_init_done),
      .offer_valid(rqt_req_valid && req_local && req_is_wb),
      .offer_msg(rqt_req_msg),
      .room_q(local_wb_room),
      .home_valid(local_wb_valid),
      .home_ready(hom_wb_ready[socket_id]),
      .home_msg(local_wb_msg)
  );

  // request and snoop loopback, remote queue heads by source socket
  // socket s is on port s when it is below this socket and on port s-1 above it, so each
  // head is a two-way choice between fixed ports
  genvar s;
  generate
    for (s = 0; s < AEG_SOCKS; s = s + 1) begin : g_socket
      localparam LOW_PORT = (s == 0) ? 0 : s - 1;
      localparam HIGH_PORT = (s == AEG_PORTS) ? AEG_PORTS - 1 : s;
      wire self = socket_id == s;
      wire above = socket_id > s;
      wire [AEG_MSG_W-1:0] rd_low = rx_rd_msg[LOW_PORT*AEG_MSG_W+:AEG_MSG_W];
      wire [AEG_MSG_W-1:0] rd_high = rx_rd_msg[HIGH_PORT*AEG_MSG_W+:AEG_MSG_W];
      wire [AEG_MSG_W-1:0] wb_low = rx_wb_msg[LOW_PORT*AEG_MSG_W+:AEG_MSG_W];
      wire [AEG_MSG_W-1:0] wb_high = rx_wb_msg[HIGH_PORT*AEG_MSG_W+:AEG_MSG_W];
      wire [AEG_MSG_W-1:0] snp_low = rx_snp_msg[LOW_PORT*AEG_MSG_W+:AEG_MSG_W];
      wire [AEG_MSG_W-1:0] snp_high = rx_snp_msg[HIGH_PORT*AEG_MSG_W+:AEG_MSG_W];

      assign lnk_hom_rd_valid[s] = self ? local_rd_valid :
          above ? rx_rd_valid[HIGH_PORT] : rx_rd_valid[LOW_PORT];
      assign lnk_hom_rd_msg[s*AEG_MSG_W+:AEG_MSG_W] = self ? local_rd_msg :
          above ? rd_high : rd_low;
      assign lnk_hom_wb_valid[s] = self ? local_wb_valid :
          above ? rx_wb_valid[HIGH_PORT] : rx_wb_valid[LOW_PORT];
      assign lnk_hom_wb_msg[s*AEG_MSG_W+:AEG_MSG_W] = self ? local_wb_msg :
          above ? wb_high : wb_low;
      assign lnk_snp_valid[s] = self ? hom_snp_valid[s] :
          above ? rx_snp_valid[HIGH_PORT] : rx_snp_valid[LOW_PORT];
      assign lnk_snp_msg[s*AEG_MSG_W+:AEG_MSG_W] = self ? hom_snp_msg[s*AEG_MSG_W+:AEG_MSG_W] :
          above ? snp_high : snp_low;

      // snoop channel ready of the home, per destination socket
      assign lnk_snp_ready[s] = self ? snp_in_ready[s] :
          above ? tx_snp_ready[HIGH_PORT] : tx_snp_ready[LOW_PORT];
    end
  endgenerate

  // ready of a remote destination, one-hot over the ports
  wire [AEG_PORTS-1:0] req_port_hot;

  generate
    for (p = 0; p < AEG_PORTS; p = p + 1) begin : g_port_hot
      assign req_port_hot[p] = req_port == p;
    end
  endgenerate

  assign lnk_req_ready = req_local ? (req_is_wb ? local_wb_room : local_rd_room) :
      |(req_port_hot & (req_is_wb ? tx_wb_ready : tx_rd_ready));

  // one response queue per port feeds both merges
  assign rx_hom_valid = rx_rsp_valid & ~rx_rsp_to_rqt;
  assign rx_rqt_valid = rx_rsp_valid & rx_rsp_to_rqt;

  // responses and data into the home
  wire [HOM_SOURCES-1:0] hom_grant;
  wire [RQT_SOURCES-1:0] rqt_grant;

  aeg_lnk_merge #(
      .SOURCES(HOM_SOURCES)
  ) u_hom_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid({
        rx_hom_valid, snp_rsp_valid && rsp_local[U_SNP], rqt_rsp_valid && rsp_local[U_RQT]
      }),
      .in_grant(hom_grant),
      .in_msg({rx_rsp_msg, snp_rsp_msg, rqt_rsp_msg}),
      .in_src({
        socket_of(2'd2, socket_id),
        socket_of(2'd1, socket_id),
        socket_of(2'd0, socket_id),
        socket_id,
        socket_id
      }),
      .in_data({rx_rsp_data, snp_rsp_data, rqt_rsp_data}),
      .out_valid(lnk_hom_valid),
      .out_ready(hom_in_ready),
      .out_msg(lnk_hom_msg),
      .out_src(lnk_hom_src),
      .out_data(lnk_hom_data)
  );

  assign rx_hom_pop = hom_grant[HOM_SOURCES-1:2];

  // completions and writeback grants into the requester
  aeg_lnk_merge #(
      .SOURCES(RQT_SOURCES)
  ) u_rqt_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid({rx_rqt_valid, hom_rsp_valid && rsp_local[U_HOM]}),
      .in_grant(rqt_grant),
      .in_msg({rx_rsp_msg, hom_rsp_msg}),
      .in_src({
        socket_of(2'd2, socket_id),
        socket_of(2'd1, socket_id),
        socket_of(2'd0, socket_id),
        socket_id
      }),
      .in_data({rx_rsp_data, hom_rsp_data}),
      .out_valid(lnk_rqt_valid),
      .out_ready(rqt_in_ready),
      .out_msg(lnk_rqt_msg),
      .out_src(lnk_rqt_src),
      .out_data(lnk_rqt_data)
  );

  assign rx_rqt_pop = rqt_grant[RQT_SOURCES-1:1];

  // readiness of the response sources, granted by the port of their destination
  generate
    for (u = 0; u < UNITS; u = u + 1) begin : g_ready
      wire [AEG_PORTS-1:0] granted;
      for (p = 0; p < AEG_PORTS; p = p + 1) begin : g_granted
        assign granted[p] = tx_rsp_grant[p*UNITS+u] || tx_dat_grant[p*UNITS+u];
      end
      assign rsp_ready[u] = |granted;
    end
  endgenerate

  assign lnk_rqt_rsp_ready = rsp_local[U_RQT] ? hom_grant[0] : rsp_ready[U_RQT];
  assign lnk_snp_rsp_ready = rsp_local[U_SNP] ? hom_grant[1] : rsp_ready[U_SNP];
  assign lnk_hom_rsp_ready = rsp_local[U_HOM] ? rqt_grant[0] : rsp_ready[U_HOM];

  // a credit return is checked on the transmit side a cycle after its header
  // leaves the receive side, so receive errors wait one cycle to keep the
  // reports in the order of the flits
  reg [AEG_PORTS-1:0] err_rx_valid_q;
  reg [AEG_PORTS*AEG_ERR_W-1:0] err_rx_code_q;
  reg [AEG_PORTS*AEG_OPC_W-1:0] err_rx_opc_q;
  reg [AEG_PORTS*ERR_ADDR_W-1:0] err_rx_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_rx_valid_q <= {AEG_PORTS{1'b0}};
    end else begin
      err_rx_valid_q <= err_rx_valid;
    end
  end

  always @(posedge clk) begin
    err_rx_code_q <= err_rx_code;
    err_rx_opc_q  <= err_rx_opc;
    err_rx_addr_q <= err_rx_addr;
  end

  // error capture, one report per cycle, sources interleaved rx and tx per port
  reg [ERR_SOURCES-1:0] err_pending_q;
  reg [AEG_ERR_W-1:0] err_code_q[0:ERR_SOURCES-1];
  reg [AEG_OPC_W-1:0] err_opc_q[0:ERR_SOURCES-1];
  reg [ERR_ADDR_W-1:0] err_addr_q[0:ERR_SOURCES-1];
  reg [ERR_SOURCES-1:0] err_take;
  wire [ERR_SOURCES-1:0] err_event = {
    err_tx_valid[2],
    err_rx_valid_q[2],
    err_tx_valid[1],
    err_rx_valid_q[1],
    err_tx_valid[0],
    err_rx_valid_q[0]
  };
  integer e;

  always @(*) begin
    err_take = {ERR_SOURCES{1'b0}};
    lnk_err_valid = 1'b0;
    lnk_err_code = {AEG_ERR_W{1'b0}};
    lnk_err_info = 32'd0;
    for (e = ERR_SOURCES - 1; e >= 0; e = e - 1) begin
      if (err_pending_q[e]) begin
        err_take = {ERR_SOURCES{1'b0}};
        err_take[e] = 1'b1;
        lnk_err_valid = 1'b1;
        lnk_err_code = err_code_q[e];
        lnk_err_info = {err_addr_q[e], err_code_q[e], err_opc_q[e], e[2:1]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pending_q <= {ERR_SOURCES{1'b0}};
    end else begin
      err_pending_q <= (err_pending_q & ~err_take) | err_event;
    end
  end

  // a source that is still pending keeps its first error
  always @(posedge clk) begin
    for (e = 0; e < ERR_SOURCES; e = e + 1) begin
      if (err_event[e] && (!err_pending_q[e] || err_take[e])) begin
        if (e[0] == 1'b0) begin
          err_code_q[e] <= err_rx_code_q[(e/2)*AEG_ERR_W+:AEG_ERR_W];
          err_opc_q[e]  <= err_rx_opc_q[(e/2)*AEG_OPC_W+:AEG_OPC_W];
          err_addr_q[e] <= err_rx_addr_q[(e/2)*ERR_ADDR_W+:ERR_ADDR_W];
        end else begin
          err_code_q[e] <= err_tx_code[(e/2)*AEG_ERR_W+:AEG_ERR_W];
          err_opc_q[e]  <= {AEG_OPC_W{1'b0}};
          err_addr_q[e] <= {ERR_ADDR_W{1'b0}};
        end
      end
    end
  end

  // request room per home
  // a remote home has room while its staging queue is not full, and the local home while its
  // local queue of that class is not full. only an accepted request fills either.
  generate
    for (s = 0; s < AEG_SOCKS; s = s + 1) begin : g_room
      localparam LOW_PORT = (s == 0) ? 0 : s - 1;
      localparam HIGH_PORT = (s == AEG_PORTS) ? AEG_PORTS - 1 : s;
      wire self = socket_id == s;
      wire above = socket_id > s;

      assign lnk_req_room[s] = self ? local_rd_room :
          above ? tx_rd_ready[HIGH_PORT] : tx_rd_ready[LOW_PORT];
      assign lnk_req_room[AEG_SOCKS+s] = self ? local_wb_room :
          above ? tx_wb_ready[HIGH_PORT] : tx_wb_ready[LOW_PORT];
    end
  endgenerate

endmodule
