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

    // response and data queue heads
    output wire hom_valid,
    input wire hom_pop,
    output wire [79:0] hom_msg,
    output wire [511:0] hom_data,
    output wire rqt_valid,
    input wire rqt_pop,
    output wire [79:0] rqt_msg,
    output wire [511:0] rqt_data,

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
  localparam RXQ_DEPTH = 4;
  localparam RXQ_ADDR_W = 2;
  localparam RD_ADDR_W = 4;
  localparam WB_ADDR_W = 3;
  localparam SNP_ADDR_W = 4;
  localparam DATA_FLITS_W = 3;
  localparam ERR_ADDR_W = 22;

  // unpacking buffer
  reg flit_full_q;
  reg [AEG_FLIT_W-1:0] flit_q;
  reg [DATA_FLITS_W-1:0] data_left_q;
  reg data_half_q;
  reg [SLOTS-1:0] target_rqt_q;
  reg [RXQ_ADDR_W-1:0] target_index_q[0:SLOTS-1];

  wire in_data = data_left_q != {DATA_FLITS_W{1'b0}};
  wire [1:0] flit_type = flit_q[AEG_FLIT_TYPE_LSB+:2];
  wire is_header = flit_full_q && !in_data && (flit_type == AEG_FLIT_HDR);
  wire is_init = flit_full_q && !in_data && (flit_type == AEG_FLIT_INIT);
  wire is_bad_type = flit_full_q && !in_data && (flit_type != AEG_FLIT_HDR) &&
      (flit_type != AEG_FLIT_INIT);
  wire is_data = flit_full_q && in_data;
  wire init_socket_ok = flit_q[AEG_FLIT_INIT_SOC_LSB+:AEG_SOCK_W] == peer_socket;

  // slot decode
  wire [RXQ_ADDR_W:0] hom_count;
  wire [RXQ_ADDR_W:0] rqt_count;
  wire [RD_ADDR_W:0] rd_count;
  wire [WB_ADDR_W:0] wb_count;
  wire [SNP_ADDR_W:0] snp_count;

  reg [AEG_MSG_W-1:0] slot_msg[0:SLOTS-1];
  reg [SLOTS-1:0] slot_rd;
  reg [SLOTS-1:0] slot_wb;
  reg [SLOTS-1:0] slot_snp;
  reg [SLOTS-1:0] slot_hom;
  reg [SLOTS-1:0] slot_rqt;
  reg [SLOTS-1:0] slot_dat;
  reg [SLOTS-1:0] slot_reserved;
  reg [SLOTS-1:0] slot_rd_fit;
  reg [SLOTS-1:0] slot_wb_fit;
  reg [SLOTS-1:0] slot_snp_fit;
  reg [1:0] need_hom;
  reg [1:0] need_rqt;
  reg [1:0] seen_rd;
  reg [1:0] seen_wb;
  reg [1:0] seen_snp;
  reg [3:0] opc;
  integer k;

  always @(*) begin
    need_hom = 2'd0;
    need_rqt = 2'd0;
    seen_rd  = 2'd0;
    seen_wb  = 2'd0;
    seen_snp = 2'd0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      slot_msg[k] = flit_q[AEG_FLIT_SLOT0_LSB+k*AEG_MSG_W+:AEG_MSG_W];
      opc = slot_msg[k][AEG_MSG_OPC_LSB+:AEG_OPC_W];
      slot_rd[k] = slot_msg[k][AEG_MSG_VLD] &&
          ((opc == AEG_MSG_RD_SHARED) || (opc == AEG_MSG_RD_OWN));
      slot_wb[k] = slot_msg[k][AEG_MSG_VLD] && (opc == AEG_MSG_WB_REQ);
      slot_snp[k] = slot_msg[k][AEG_MSG_VLD] &&
          ((opc == AEG_MSG_SNP_SHARED) || (opc == AEG_MSG_SNP_INV));
      slot_hom[k] = slot_msg[k][AEG_MSG_VLD] &&
          ((opc == AEG_MSG_SNP_RSP) || (opc == AEG_MSG_COMP_ACK) ||
           (opc == AEG_MSG_SNP_DATA) || (opc == AEG_MSG_WB_DATA));
      slot_rqt[k] = slot_msg[k][AEG_MSG_VLD] &&
          ((opc == AEG_MSG_WB_GO) || (opc == AEG_MSG_COMP_DATA));
      slot_dat[k] = slot_msg[k][AEG_MSG_VLD] &&
          ((opc == AEG_MSG_COMP_DATA) || (opc == AEG_MSG_SNP_DATA) || (opc == AEG_MSG_WB_DATA));
      slot_reserved[k] = slot_msg[k][AEG_MSG_VLD] && !slot_rd[k] && !slot_wb[k] &&
          !slot_snp[k] && !slot_hom[k] && !slot_rqt[k];

      // a credited message fits when the sender kept to its credits
      slot_rd_fit[k] = ({1'b0, rd_count} + {4'd0, seen_rd}) < AEG_CRD_RD;
      slot_wb_fit[k] = ({1'b0, wb_count} + {3'd0, seen_wb}) < AEG_CRD_WB;
      slot_snp_fit[k] = ({1'b0, snp_count} + {4'd0, seen_snp}) < AEG_CRD_SNP;

      need_hom = need_hom + {1'b0, slot_hom[k]};
      need_rqt = need_rqt + {1'b0, slot_rqt[k]};
      seen_rd = seen_rd + {1'b0, slot_rd[k]};
      seen_wb = seen_wb + {1'b0, slot_wb[k]};
      seen_snp = seen_snp + {1'b0, slot_snp[k]};
    end
  end

  // a header waits until the response queues have room for all its slots
  wire hom_room = {1'b0, need_hom} <= (RXQ_DEPTH[RXQ_ADDR_W:0] - hom_count);
  wire rqt_room = {1'b0, need_rqt} <= (RXQ_DEPTH[RXQ_ADDR_W:0] - rqt_count);
  wire header_use = is_header && port_up;
  wire flit_pop = flit_full_q && (!header_use || (hom_room && rqt_room));
  wire header_pop = header_use && flit_pop;

  assign rx_ready = rfa_init_done && (!flit_full_q || flit_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_full_q <= 1'b0;
    end else if (rx_ready) begin
      flit_full_q <= rx_valid;
    end else if (flit_pop) begin
      flit_full_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rx_ready && rx_valid) begin
      flit_q <= rx_flit;
    end
  end

  // initialization flit
  assign init_valid = is_init && init_socket_ok;
  assign init_rd = flit_q[AEG_FLIT_INIT_RD_LSB+:AEG_CRD_W];
  assign init_wb = flit_q[AEG_FLIT_INIT_WB_LSB+:AEG_CRD_W];
  assign init_snp = flit_q[AEG_FLIT_INIT_SNP_LSB+:AEG_CRD_W];

  // credit returns
  assign ret_valid = header_pop;
  assign ret_rd = flit_q[AEG_FLIT_CRD_RD_LSB+:AEG_FLIT_CRD_RET_W];
  assign ret_wb = flit_q[AEG_FLIT_CRD_WB_LSB+:AEG_FLIT_CRD_RET_W];
  assign ret_snp = flit_q[AEG_FLIT_CRD_SNP_LSB+:AEG_FLIT_CRD_RET_W];

  // credited queues
  wire [SLOTS-1:0] rd_push = {SLOTS{header_pop}} & slot_rd & slot_rd_fit;
  wire [SLOTS-1:0] wb_push = {SLOTS{header_pop}} & slot_wb & slot_wb_fit;
  wire [SLOTS-1:0] snp_push = {SLOTS{header_pop}} & slot_snp & slot_snp_fit;
  wire [SLOTS*AEG_MSG_W-1:0] slots_flat = flit_q[AEG_FLIT_SLOT0_LSB+:SLOTS*AEG_MSG_W];
  // only the head entry leaves a receive queue
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3*AEG_MSG_W-1:0] rd_heads;
  wire [3*AEG_MSG_W-1:0] wb_heads;
  wire [3*AEG_MSG_W-1:0] snp_heads;
  /* verilator lint_on UNUSEDSIGNAL */

  aeg_lnk_fifo #(
      .WIDTH (AEG_MSG_W),
      .DEPTH (AEG_CRD_RD),
      .ADDR_W(RD_ADDR_W),
      .PUSHES(SLOTS)
  ) u_rd_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(rd_push),
      .push_data(slots_flat),
      .pop_count({1'b0, rd_pop}),
      .count(rd_count),
      .head_data(rd_heads)
  );

  aeg_lnk_fifo #(
      .WIDTH (AEG_MSG_W),
      .DEPTH (AEG_CRD_WB),
      .ADDR_W(WB_ADDR_W),
      .PUSHES(SLOTS)
  ) u_wb_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(wb_push),
      .push_data(slots_flat),
      .pop_count({1'b0, wb_pop}),
      .count(wb_count),
      .head_data(wb_heads)
  );

  aeg_lnk_fifo #(
      .WIDTH (AEG_MSG_W),
      .DEPTH (AEG_CRD_SNP),
      .ADDR_W(SNP_ADDR_W),
      .PUSHES(SLOTS)
  ) u_snp_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(snp_push),
      .push_data(slots_flat),
      .pop_count({1'b0, snp_pop}),
      .count(snp_count),
      .head_data(snp_heads)
  );

  assign rd_valid = rd_count != {(RD_ADDR_W + 1) {1'b0}};
  assign rd_msg = rd_heads[0+:AEG_MSG_W];
  assign wb_valid = wb_count != {(WB_ADDR_W + 1) {1'b0}};
  assign wb_msg = wb_heads[0+:AEG_MSG_W];
  assign snp_valid = snp_count != {(SNP_ADDR_W + 1) {1'b0}};
  assign snp_msg = snp_heads[0+:AEG_MSG_W];

  // response and data queues
  wire [SLOTS-1:0] hom_push = {SLOTS{header_pop}} & slot_hom;
  wire [SLOTS-1:0] rqt_push = {SLOTS{header_pop}} & slot_rqt;
  wire [SLOTS*RXQ_ADDR_W-1:0] hom_index;
  wire [SLOTS*RXQ_ADDR_W-1:0] rqt_index;
  wire fill_valid = is_data;
  wire hom_fill = fill_valid && !target_rqt_q[0];
  wire rqt_fill = fill_valid && target_rqt_q[0];

  aeg_lnk_rxq #(
      .DEPTH (RXQ_DEPTH),
      .ADDR_W(RXQ_ADDR_W)
  ) u_hom_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(hom_push),
      .push_has_data(slot_dat),
      .push_msg(slots_flat),
      .push_index(hom_index),
      .fill_valid(hom_fill),
      .fill_index(target_index_q[0]),
      .fill_half(data_half_q),
      .fill_data(flit_q),
      .pop(hom_pop),
      .count(hom_count),
      .head_valid(hom_valid),
      .head_msg(hom_msg),
      .head_data(hom_data)
  );

  aeg_lnk_rxq #(
      .DEPTH (RXQ_DEPTH),
      .ADDR_W(RXQ_ADDR_W)
  ) u_rqt_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(rqt_push),
      .push_has_data(slot_dat),
      .push_msg(slots_flat),
      .push_index(rqt_index),
      .fill_valid(rqt_fill),
      .fill_index(target_index_q[0]),
      .fill_half(data_half_q),
      .fill_data(flit_q),
      .pop(rqt_pop),
      .count(rqt_count),
      .head_valid(rqt_valid),
      .head_msg(rqt_msg),
      .head_data(rqt_data)
  );

  // data flit targets in slot order
  reg [1:0] data_rank;
  reg [SLOTS-1:0] target_rqt_next;
  reg [RXQ_ADDR_W-1:0] target_index_next[0:SLOTS-1];
  reg [DATA_FLITS_W-1:0] data_left_next;
  reg data_half_next;

  always @(*) begin
    target_rqt_next = target_rqt_q;
    data_left_next = data_left_q;
    data_half_next = data_half_q;
    data_rank = 2'd0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      target_index_next[k] = target_index_q[k];
    end
    if (header_pop) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (slot_dat[k]) begin
          target_rqt_next[data_rank] = slot_rqt[k];
          target_index_next[data_rank] = slot_rqt[k] ? rqt_index[k*RXQ_ADDR_W+:RXQ_ADDR_W] :
              hom_index[k*RXQ_ADDR_W+:RXQ_ADDR_W];
          data_rank = data_rank + 2'd1;
        end
      end
      data_left_next = {data_rank, 1'b0};
      data_half_next = 1'b0;
    end else if (is_data) begin
      data_left_next = data_left_q - 3'd1;
      data_half_next = !data_half_q;
      if (data_half_q) begin
        for (k = 0; k < SLOTS - 1; k = k + 1) begin
          target_rqt_next[k]   = target_rqt_q[k+1];
          target_index_next[k] = target_index_q[k+1];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_left_q  <= {DATA_FLITS_W{1'b0}};
      data_half_q  <= 1'b0;
      target_rqt_q <= {SLOTS{1'b0}};
      for (k = 0; k < SLOTS; k = k + 1) begin
        target_index_q[k] <= {RXQ_ADDR_W{1'b0}};
      end
    end else begin
      data_left_q  <= data_left_next;
      data_half_q  <= data_half_next;
      target_rqt_q <= target_rqt_next;
      for (k = 0; k < SLOTS; k = k + 1) begin
        target_index_q[k] <= target_index_next[k];
      end
    end
  end

  // first error of the flit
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
    end else if (header_pop) begin
      for (k = SLOTS - 1; k >= 0; k = k - 1) begin
        if (slot_reserved[k] || (slot_rd[k] && !slot_rd_fit[k]) ||
            (slot_wb[k] && !slot_wb_fit[k]) || (slot_snp[k] && !slot_snp_fit[k])) begin
          err_valid = 1'b1;
          err_code = slot_reserved[k] ? AEG_ERR_FLIT[AEG_ERR_W-1:0] : AEG_ERR_CREDIT[AEG_ERR_W-1:0];
          err_opc = slot_msg[k][AEG_MSG_OPC_LSB+:AEG_OPC_W];
          err_addr = slot_msg[k][AEG_MSG_ADDR_LSB+:ERR_ADDR_W];
        end
      end
    end
  end

endmodule
