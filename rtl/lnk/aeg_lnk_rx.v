module aeg_lnk_rx (
    input wire clk,
    input wire rst_n,
    input wire rfa_init_done,
    input wire [1:0] peer_socket,
    input wire port_up,

    // link receive port
    input wire rx_valid,
    output wire rx_ready,
    input wire [255:0] rx_flit,

    // initialization and credit returns for the transmit side
    output wire init_valid,
    output wire [4:0] init_rd,
    output wire [4:0] init_wb,
    output wire [4:0] init_snp,
    output wire ret_valid,
    output wire [2:0] ret_rd,
    output wire [2:0] ret_wb,
    output wire [2:0] ret_snp,

    // credited queue heads
    output wire rd_valid,
    input wire rd_pop,
    output wire [79:0] rd_msg,
    output wire wb_valid,
    input wire wb_pop,
    output wire [79:0] wb_msg,
    output wire snp_valid,
    input wire snp_pop,
    output wire [79:0] snp_msg,

    // response and data queue head, for the home or the requester
    output wire rsp_valid,
    output wire rsp_to_rqt,
    input wire rsp_pop,
    output wire [79:0] rsp_msg,
    output wire [511:0] rsp_data,

    // dropped flit or message
    output reg err_valid,
    output reg [3:0] err_code,
    output reg [3:0] err_opc,
    output reg [21:0] err_addr
);

  // shared definitions, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS = 3;
  localparam RD_ADDR_W = 4;
  localparam WB_ADDR_W = 3;
  localparam SNP_ADDR_W = 4;
  localparam DATA_FLITS_W = 3;
  localparam ERR_ADDR_W = 22;

  // input register and skid, so rx_ready comes from a register
  reg flit_full_q;
  reg [AEG_FLIT_W-1:0] flit_q;
  reg skid_full_q;
  reg [AEG_FLIT_W-1:0] skid_q;
  wire flit_pop;
  wire flit_open = !flit_full_q || flit_pop;
  wire accept = rx_valid && rx_ready;

  assign rx_ready = rfa_init_done && !skid_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_full_q <= 1'b0;
      skid_full_q <= 1'b0;
    end else if (flit_open) begin
      flit_full_q <= skid_full_q || accept;
      skid_full_q <= 1'b0;
    end else if (accept) begin
      skid_full_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (flit_open && skid_full_q) begin
      flit_q <= skid_q;
    end else if (flit_open && accept) begin
      flit_q <= rx_flit;
    end
    if (!flit_open && accept) begin
      skid_q <= rx_flit;
    end
  end

  // flit kind
  reg [DATA_FLITS_W-1:0] data_left_q;

  wire in_data = data_left_q != {DATA_FLITS_W{1'b0}};
  wire [1:0] flit_type = flit_q[AEG_FLIT_TYPE_LSB+:2];
  wire is_header = flit_full_q && !in_data && (flit_type == AEG_FLIT_HDR);
  wire is_init = flit_full_q && !in_data && (flit_type == AEG_FLIT_INIT);
  wire is_bad_type = flit_full_q && !in_data && (flit_type != AEG_FLIT_HDR) &&
      (flit_type != AEG_FLIT_INIT);
  wire is_data = flit_full_q && in_data;
  wire init_socket_ok = flit_q[AEG_FLIT_INIT_SOC_LSB+:AEG_SOCK_W] == peer_socket;
  wire header_use = is_header && port_up;

  // slots of the header, one unpacked per cycle in slot order
  reg [SLOTS-1:0] done_q;
  reg [SLOTS-1:0] slot_vld;
  reg [SLOTS-1:0] slot_dat;
  reg [1:0] data_msgs;
  reg [3:0] slot_opc;
  integer k;

  always @(*) begin
    data_msgs = 2'd0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      slot_vld[k] = flit_q[AEG_FLIT_SLOT0_LSB+k*AEG_MSG_W+AEG_MSG_VLD];
      slot_opc = flit_q[AEG_FLIT_SLOT0_LSB+k*AEG_MSG_W+AEG_MSG_OPC_LSB+:AEG_OPC_W];
      slot_dat[k] = slot_vld[k] && ((slot_opc == AEG_MSG_COMP_DATA) ||
          (slot_opc == AEG_MSG_SNP_DATA) || (slot_opc == AEG_MSG_WB_DATA));
      data_msgs = data_msgs + {1'b0, slot_dat[k]};
    end
  end

  wire [SLOTS-1:0] left = slot_vld & ~done_q;
  wire [SLOTS-1:0] pick = left & ~{left[1:0], 1'b0} & ~{left[0], 2'b0};
  wire last = (left & ~pick) == {SLOTS{1'b0}};
  reg [AEG_MSG_W-1:0] msg;

  always @(*) begin
    msg = {AEG_MSG_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      msg = msg | (flit_q[AEG_FLIT_SLOT0_LSB+k*AEG_MSG_W+:AEG_MSG_W] & {AEG_MSG_W{pick[k]}});
    end
  end

  // class of the picked message
  wire [3:0] opc = msg[AEG_MSG_OPC_LSB+:AEG_OPC_W];
  wire msg_rd = (opc == AEG_MSG_RD_SHARED) || (opc == AEG_MSG_RD_OWN);
  wire msg_wb = opc == AEG_MSG_WB_REQ;
  wire msg_snp = (opc == AEG_MSG_SNP_SHARED) || (opc == AEG_MSG_SNP_INV);
  wire msg_hom = (opc == AEG_MSG_SNP_RSP) || (opc == AEG_MSG_COMP_ACK) ||
      (opc == AEG_MSG_SNP_DATA) || (opc == AEG_MSG_WB_DATA);
  wire msg_rqt = (opc == AEG_MSG_WB_GO) || (opc == AEG_MSG_COMP_DATA);
  wire msg_dat = (opc == AEG_MSG_COMP_DATA) || (opc == AEG_MSG_SNP_DATA) ||
      (opc == AEG_MSG_WB_DATA);
  wire msg_reserved = !msg_rd && !msg_wb && !msg_snp && !msg_hom && !msg_rqt;

  // a response waits for queue room, a credited message never waits
  wire rsp_msg_room;
  wire rsp_data_room;
  wire [RD_ADDR_W:0] rd_count;
  wire [WB_ADDR_W:0] wb_count;
  wire [SNP_ADDR_W:0] snp_count;
  wire rsp_fits = rsp_msg_room && (!msg_dat || rsp_data_room);
  wire any_left = left != {SLOTS{1'b0}};
  wire unpack = header_use && any_left && (!(msg_hom || msg_rqt) || rsp_fits);
  wire header_pop = header_use && (!any_left || (unpack && last));

  // a credited message fits when the sender kept to its credits
  wire rd_fit = rd_count != AEG_CRD_RD[RD_ADDR_W:0];
  wire wb_fit = wb_count != AEG_CRD_WB[WB_ADDR_W:0];
  wire snp_fit = snp_count != AEG_CRD_SNP[SNP_ADDR_W:0];
  wire overflow = (msg_rd && !rd_fit) || (msg_wb && !wb_fit) || (msg_snp && !snp_fit);

  assign flit_pop = flit_full_q && (!header_use || header_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= {SLOTS{1'b0}};
    end else if (header_pop) begin
      done_q <= {SLOTS{1'b0}};
    end else if (unpack) begin
      done_q <= done_q | pick;
    end
  end

  // initialization flit
  assign init_valid = is_init && init_socket_ok;
  assign init_rd = flit_q[AEG_FLIT_INIT_RD_LSB+:AEG_CRD_W];
  assign init_wb = flit_q[AEG_FLIT_INIT_WB_LSB+:AEG_CRD_W];
  assign init_snp = flit_q[AEG_FLIT_INIT_SNP_LSB+:AEG_CRD_W];

  // credit returns, once per header, registered because the release of the header ends a
  // long path through the unpacking step
  reg ret_valid_q;
  reg [AEG_FLIT_CRD_RET_W-1:0] ret_rd_q;
  reg [AEG_FLIT_CRD_RET_W-1:0] ret_wb_q;
  reg [AEG_FLIT_CRD_RET_W-1:0] ret_snp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
      ret_rd_q <= {AEG_FLIT_CRD_RET_W{1'b0}};
      ret_wb_q <= {AEG_FLIT_CRD_RET_W{1'b0}};
      ret_snp_q <= {AEG_FLIT_CRD_RET_W{1'b0}};
    end else begin
      ret_valid_q <= header_pop;
      ret_rd_q <= flit_q[AEG_FLIT_CRD_RD_LSB+:AEG_FLIT_CRD_RET_W];
      ret_wb_q <= flit_q[AEG_FLIT_CRD_WB_LSB+:AEG_FLIT_CRD_RET_W];
      ret_snp_q <= flit_q[AEG_FLIT_CRD_SNP_LSB+:AEG_FLIT_CRD_RET_W];
    end
  end

  assign ret_valid = ret_valid_q;
  assign ret_rd = ret_rd_q;
  assign ret_wb = ret_wb_q;
  assign ret_snp = ret_snp_q;

  // credited queues hold only the fields their messages use, because unused fields are sent
  // as zero. the head is rebuilt in the slot format.
  localparam RID_W = AEG_MSG_HID_LSB - AEG_MSG_RID_LSB;
  localparam HID_W = AEG_MSG_SOC_LSB - AEG_MSG_HID_LSB;
  localparam MASK_W = AEG_MSG_ST_LSB - AEG_MSG_SET_LSB;
  localparam RD_W = 1 + AEG_LINE_W + RID_W + AEG_SOCK_W + MASK_W + 1;
  localparam WB_W = AEG_LINE_W + RID_W + AEG_SOCK_W;
  localparam SNP_W = 1 + AEG_LINE_W + HID_W + AEG_SOCK_W;

  wire [AEG_LINE_W-1:0] msg_addr = msg[AEG_MSG_ADDR_LSB+:AEG_LINE_W];
  wire [RID_W-1:0] msg_rid = msg[AEG_MSG_RID_LSB+:RID_W];
  wire [HID_W-1:0] msg_hid = msg[AEG_MSG_HID_LSB+:HID_W];
  wire [AEG_SOCK_W-1:0] msg_soc = msg[AEG_MSG_SOC_LSB+:AEG_SOCK_W];
  wire [MASK_W-1:0] msg_set = msg[AEG_MSG_SET_LSB+:MASK_W];
  wire msg_own = opc == AEG_MSG_RD_OWN;
  wire msg_inv = opc == AEG_MSG_SNP_INV;

  // only the head entry leaves a receive queue
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3*RD_W-1:0] rd_heads;
  wire [3*WB_W-1:0] wb_heads;
  wire [3*SNP_W-1:0] snp_heads;
  /* verilator lint_on UNUSEDSIGNAL */

  aeg_lnk_fifo #(
      .WIDTH (RD_W),
      .DEPTH (AEG_CRD_RD),
      .ADDR_W(RD_ADDR_W),
      .PUSHES(1)
  ) u_rd_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(unpack && msg_rd && rd_fit),
      .push_data({msg[AEG_MSG_FLG], msg_set, msg_soc, msg_rid, msg_addr, msg_own}),
      .pop_count({1'b0, rd_pop}),
      .count(rd_count),
      .head_data(rd_heads)
  );

  aeg_lnk_fifo #(
      .WIDTH (WB_W),
      .DEPTH (AEG_CRD_WB),
      .ADDR_W(WB_ADDR_W),
      .PUSHES(1)
  ) u_wb_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(unpack && msg_wb && wb_fit),
      .push_data({msg_soc, msg_rid, msg_addr}),
      .pop_count({1'b0, wb_pop}),
      .count(wb_count),
      .head_data(wb_heads)
  );

  aeg_lnk_fifo #(
      .WIDTH (SNP_W),
      .DEPTH (AEG_CRD_SNP),
      .ADDR_W(SNP_ADDR_W),
      .PUSHES(1)
  ) u_snp_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(unpack && msg_snp && snp_fit),
      .push_data({msg_soc, msg_hid, msg_addr, msg_inv}),
      .pop_count({1'b0, snp_pop}),
      .count(snp_count),
      .head_data(snp_heads)
  );

  wire [RD_W-1:0] rd_head = rd_heads[0+:RD_W];
  wire [WB_W-1:0] wb_head = wb_heads[0+:WB_W];
  wire [SNP_W-1:0] snp_head = snp_heads[0+:SNP_W];

  assign rd_valid = rd_count != {(RD_ADDR_W + 1) {1'b0}};
  assign rd_msg = {
    {(AEG_MSG_W - AEG_MSG_FLG - 1) {1'b0}},
    rd_head[RD_W-1],
    {(AEG_MSG_FLG - AEG_MSG_ST_LSB) {1'b0}},
    rd_head[1+AEG_LINE_W+RID_W+:AEG_SOCK_W+MASK_W],
    {HID_W{1'b0}},
    rd_head[1+:AEG_LINE_W+RID_W],
    rd_head[0] ? AEG_MSG_RD_OWN : AEG_MSG_RD_SHARED,
    1'b1
  };
  assign wb_valid = wb_count != {(WB_ADDR_W + 1) {1'b0}};
  assign wb_msg = {
    {(AEG_MSG_W - AEG_MSG_SET_LSB) {1'b0}},
    wb_head[AEG_LINE_W+RID_W+:AEG_SOCK_W],
    {HID_W{1'b0}},
    wb_head[0+:AEG_LINE_W+RID_W],
    AEG_MSG_WB_REQ,
    1'b1
  };
  assign snp_valid = snp_count != {(SNP_ADDR_W + 1) {1'b0}};
  assign snp_msg = {
    {(AEG_MSG_W - AEG_MSG_SET_LSB) {1'b0}},
    snp_head[1+AEG_LINE_W+:HID_W+AEG_SOCK_W],
    {RID_W{1'b0}},
    snp_head[1+:AEG_LINE_W],
    snp_head[0] ? AEG_MSG_SNP_INV : AEG_MSG_SNP_SHARED,
    1'b1
  };

  // responses and data for the home and the requester
  aeg_lnk_rxq u_rsp_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(unpack && (msg_hom || msg_rqt)),
      .push_msg(msg),
      .push_to_rqt(msg_rqt),
      .push_has_data(msg_dat),
      .msg_room(rsp_msg_room),
      .data_room(rsp_data_room),
      .fill_valid(is_data),
      .fill_data(flit_q),
      .pop(rsp_pop),
      .head_valid(rsp_valid),
      .head_to_rqt(rsp_to_rqt),
      .head_msg(rsp_msg),
      .head_data(rsp_data)
  );

  // data flits that follow the header
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_left_q <= {DATA_FLITS_W{1'b0}};
    end else if (header_pop) begin
      data_left_q <= {data_msgs, 1'b0};
    end else if (is_data) begin
      data_left_q <= data_left_q - 3'd1;
    end
  end

  // dropped flit or message
  always @(*) begin
    err_valid = 1'b0;
    err_code  = AEG_ERR_FLIT[AEG_ERR_W-1:0];
    err_opc   = 4'd0;
    err_addr  = {ERR_ADDR_W{1'b0}};
    if (is_bad_type) begin
      err_valid = 1'b1;
    end else if (is_init && !init_socket_ok) begin
      err_valid = 1'b1;
      err_code  = AEG_ERR_PROTOCOL[AEG_ERR_W-1:0];
    end else if (is_header && !port_up) begin
      err_valid = 1'b1;
      err_code  = AEG_ERR_PROTOCOL[AEG_ERR_W-1:0];
    end else if (unpack && (msg_reserved || overflow)) begin
      err_valid = 1'b1;
      err_code = msg_reserved ? AEG_ERR_FLIT[AEG_ERR_W-1:0] : AEG_ERR_CREDIT[AEG_ERR_W-1:0];
      err_opc = opc;
      err_addr = msg[AEG_MSG_ADDR_LSB+:ERR_ADDR_W];
    end
  end

endmodule
