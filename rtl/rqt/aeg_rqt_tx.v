module aeg_rqt_tx #(
    parameter N = 96,
    parameter ID_W = 7,
    parameter LINE_W = 42,
    parameter SOCKS = 4,
    parameter MSG_W = 80,
    parameter DATA_W = 512
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] socket_id,
    input wire [5:0] cfg_home_shift,
    input wire [7:0] cfg_home_map,

    // tracker fields
    input wire [N*LINE_W-1:0] trk_addr,
    input wire [N-1:0] trk_wb,
    input wire [N-1:0] trk_own,
    input wire [N*SOCKS-1:0] trk_sset,
    input wire [N-1:0] trk_replay,
    input wire [N*6-1:0] trk_hid,
    input wire [N*2-1:0] trk_gst,
    input wire [N-1:0] trk_given,

    // requests, with a direct path for a lookup that just finished
    input wire [N-1:0] send_cand,
    input wire res_send,
    input wire [ID_W-1:0] res_id,
    input wire res_own,
    input wire [LINE_W-1:0] res_addr,
    input wire [SOCKS-1:0] res_sset,
    output wire req_valid,
    input wire req_ready,
    output wire [MSG_W-1:0] req_msg,
    output wire [1:0] req_dst,
    output wire [N-1:0] send_load,
    output wire res_sent,
    output wire res_held,
    output wire send_fire,
    output wire [ID_W-1:0] send_fire_id,

    // completion acks and writeback data
    input wire [N-1:0] rsp_cand,
    input wire [N-1:0] rsp_is_wbd,
    output wire rsp_free,
    output wire rsp_read,
    output wire [ID_W-1:0] rsp_row,
    input wire [DATA_W-1:0] wb_rdata,
    output wire rsp_valid,
    input wire rsp_ready,
    output wire [MSG_W-1:0] rsp_msg,
    output wire [1:0] rsp_dst,
    output wire [DATA_W-1:0] rsp_data,
    output wire [N-1:0] rsp_load,
    output wire rsp_fire,
    output wire [ID_W-1:0] rsp_fire_id,

    // fills
    input wire [N-1:0] fill_cand,
    output wire fill_read,
    output wire [ID_W-1:0] fill_row,
    input wire [DATA_W-1:0] fill_rdata,
    output wire fill_valid,
    input wire fill_ready,
    output wire [LINE_W-1:0] fill_addr,
    output wire [1:0] fill_state,
    output wire [DATA_W-1:0] fill_data,
    output wire [N-1:0] fill_load,
    output wire fill_fire,
    output wire [ID_W-1:0] fill_fire_id
);

  `include "aeg_defs.vh"

  function [MSG_W-1:0] msg_record;
    input [AEG_OPC_W-1:0] opc;
    input [LINE_W-1:0] addr;
    input [ID_W-1:0] rid;
    input [AEG_HOM_W-1:0] hid;
    input [1:0] soc;
    input [SOCKS-1:0] set;
    input flg;
    begin
      msg_record = {MSG_W{1'b0}};
      msg_record[AEG_MSG_VLD] = 1'b1;
      msg_record[AEG_MSG_OPC_LSB+:AEG_OPC_W] = opc;
      msg_record[AEG_MSG_ADDR_LSB+:LINE_W] = addr;
      msg_record[AEG_MSG_RID_LSB+:ID_W] = rid;
      msg_record[AEG_MSG_HID_LSB+:AEG_HOM_W] = hid;
      msg_record[AEG_MSG_SOC_LSB+:2] = soc;
      msg_record[AEG_MSG_SET_LSB+:SOCKS] = set;
      msg_record[AEG_MSG_FLG] = flg;
    end
  endfunction

  // home socket from pa[s+1:s], which is line address bit s-6
  localparam [5:0] LINE_SHIFT = 6'd6;

  function [1:0] home_of;
    input [LINE_W-1:0] addr;
    input [5:0] shift;
    input [7:0] map;
    reg [1:0] sel;
    integer k;
    begin
      sel = 2'd0;
      for (k = 0; k < LINE_W - 1; k = k + 1) begin
        if (k[5:0] == shift - LINE_SHIFT) begin
          sel = addr[k+:2];
        end
      end
      home_of = map[{sel, 1'b0}+:2];
    end
  endfunction

  localparam [SOCKS-1:0] NO_SOCKS = {SOCKS{1'b0}};
  localparam [AEG_HOM_W-1:0] NO_HID = {AEG_HOM_W{1'b0}};
  localparam [ID_W-1:0] NO_RID = {ID_W{1'b0}};

  // requests
  reg req_valid_q;
  reg [MSG_W-1:0] req_msg_q;
  reg [1:0] req_dst_q;
  reg [ID_W-1:0] req_id_q;

  wire [MSG_W-1:0] res_msg = msg_record(
      res_own ? AEG_MSG_RD_OWN : AEG_MSG_RD_SHARED,
      res_addr,
      res_id,
      NO_HID,
      socket_id,
      res_sset,
      1'b0
  );
  wire [1:0] res_dst = home_of(res_addr, cfg_home_shift, cfg_home_map);

  wire direct = !req_valid_q && res_send;
  assign req_valid = req_valid_q || res_send;
  assign req_msg = req_valid_q ? req_msg_q : res_msg;
  assign req_dst = req_valid_q ? req_dst_q : res_dst;
  assign send_fire = req_valid_q && req_ready;
  assign send_fire_id = req_id_q;
  assign res_sent = direct && req_ready;
  assign res_held = direct && !req_ready;

  wire req_free = !req_valid_q || req_ready;
  wire send_any;
  wire [ID_W-1:0] send_pick;
  wire [N-1:0] send_pick_oh;
  wire send_take = req_free && !res_held && send_any;

  aeg_rqt_rr #(
      .N(N),
      .W(ID_W)
  ) u_send_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(send_cand),
      .advance(send_take),
      .any(send_any),
      .idx(send_pick),
      .onehot(send_pick_oh)
  );

  wire [LINE_W-1:0] pick_addr = trk_addr[send_pick*LINE_W+:LINE_W];
  wire [AEG_OPC_W-1:0] pick_opc = trk_wb[send_pick] ? AEG_MSG_WB_REQ :
      (trk_own[send_pick] ? AEG_MSG_RD_OWN : AEG_MSG_RD_SHARED);
  wire [SOCKS-1:0] pick_set = trk_wb[send_pick] ? NO_SOCKS : trk_sset[send_pick*SOCKS+:SOCKS];
  wire pick_flg = !trk_wb[send_pick] && trk_replay[send_pick];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_msg_q <= {MSG_W{1'b0}};
      req_dst_q <= 2'd0;
      req_id_q <= {ID_W{1'b0}};
    end else if (res_held) begin
      req_valid_q <= 1'b1;
      req_msg_q <= res_msg;
      req_dst_q <= res_dst;
      req_id_q <= res_id;
    end else if (req_free) begin
      req_valid_q <= send_any;
      if (send_any) begin
        req_msg_q <= msg_record(
            pick_opc, pick_addr, send_pick, NO_HID, socket_id, pick_set, pick_flg
        );
        req_dst_q <= home_of(pick_addr, cfg_home_shift, cfg_home_map);
        req_id_q <= send_pick;
      end
    end
  end

  assign send_load = send_take ? send_pick_oh : {N{1'b0}};

  // completion acks and writeback data
  reg rsp_valid_q;
  reg [MSG_W-1:0] rsp_msg_q;
  reg [1:0] rsp_dst_q;
  reg [ID_W-1:0] rsp_id_q;
  reg rsp_from_buf_q;
  reg [DATA_W-1:0] rsp_data_q;

  assign rsp_free = !rsp_valid_q || rsp_ready;

  wire rsp_any;
  wire [ID_W-1:0] rsp_pick;
  wire [N-1:0] rsp_pick_oh;
  wire rsp_take = rsp_free && rsp_any;

  aeg_rqt_rr #(
      .N(N),
      .W(ID_W)
  ) u_rsp_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(rsp_cand),
      .advance(rsp_take),
      .any(rsp_any),
      .idx(rsp_pick),
      .onehot(rsp_pick_oh)
  );

  wire [LINE_W-1:0] rsp_pick_addr = trk_addr[rsp_pick*LINE_W+:LINE_W];
  wire rsp_pick_wbd = rsp_is_wbd[rsp_pick];
  wire rsp_pick_given = trk_given[rsp_pick];
  wire [MSG_W-1:0] rsp_pick_msg = msg_record(
      rsp_pick_wbd ? AEG_MSG_WB_DATA : AEG_MSG_COMP_ACK,
      rsp_pick_addr,
      NO_RID,
      trk_hid[rsp_pick*AEG_HOM_W+:AEG_HOM_W],
      2'd0,
      NO_SOCKS,
      rsp_pick_wbd && rsp_pick_given
  );

  assign rsp_read = rsp_take && rsp_pick_wbd && !rsp_pick_given;
  assign rsp_row  = rsp_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_msg_q <= {MSG_W{1'b0}};
      rsp_dst_q <= 2'd0;
      rsp_id_q <= {ID_W{1'b0}};
      rsp_from_buf_q <= 1'b0;
    end else if (rsp_free) begin
      rsp_valid_q <= rsp_any;
      if (rsp_any) begin
        rsp_msg_q <= rsp_pick_msg;
        rsp_dst_q <= home_of(rsp_pick_addr, cfg_home_shift, cfg_home_map);
        rsp_id_q <= rsp_pick;
        rsp_from_buf_q <= rsp_read;
      end
    end else begin
      rsp_from_buf_q <= 1'b0;
    end
  end

  // buffer data shows for one cycle, then holds in the capture register
  always @(posedge clk) begin
    if (rsp_take && !rsp_read) begin
      rsp_data_q <= {DATA_W{1'b0}};
    end else if (rsp_valid_q && rsp_from_buf_q) begin
      rsp_data_q <= wb_rdata;
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp_msg = rsp_msg_q;
  assign rsp_dst = rsp_dst_q;
  assign rsp_data = rsp_from_buf_q ? wb_rdata : rsp_data_q;
  assign rsp_load = rsp_take ? rsp_pick_oh : {N{1'b0}};
  assign rsp_fire = rsp_valid_q && rsp_ready;
  assign rsp_fire_id = rsp_id_q;

  // fills
  reg fill_valid_q;
  reg [LINE_W-1:0] fill_addr_q;
  reg [1:0] fill_state_q;
  reg [ID_W-1:0] fill_id_q;
  reg fill_from_buf_q;
  reg [DATA_W-1:0] fill_data_q;

  wire fill_free = !fill_valid_q || fill_ready;
  wire fill_any;
  wire [ID_W-1:0] fill_pick;
  wire [N-1:0] fill_pick_oh;
  wire fill_take = fill_free && fill_any;

  aeg_rqt_rr #(
      .N(N),
      .W(ID_W)
  ) u_fill_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(fill_cand),
      .advance(fill_take),
      .any(fill_any),
      .idx(fill_pick),
      .onehot(fill_pick_oh)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      fill_addr_q <= {LINE_W{1'b0}};
      fill_state_q <= 2'd0;
      fill_id_q <= {ID_W{1'b0}};
      fill_from_buf_q <= 1'b0;
    end else if (fill_free) begin
      fill_valid_q <= fill_any;
      fill_from_buf_q <= fill_any;
      if (fill_any) begin
        fill_addr_q  <= trk_addr[fill_pick*LINE_W+:LINE_W];
        fill_state_q <= trk_gst[fill_pick*2+:2];
        fill_id_q    <= fill_pick;
      end
    end else begin
      fill_from_buf_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fill_valid_q && fill_from_buf_q) begin
      fill_data_q <= fill_rdata;
    end
  end

  assign fill_read = fill_take;
  assign fill_row = fill_pick;
  assign fill_valid = fill_valid_q;
  assign fill_addr = fill_addr_q;
  assign fill_state = fill_state_q;
  assign fill_data = fill_from_buf_q ? fill_rdata : fill_data_q;
  assign fill_load = fill_take ? fill_pick_oh : {N{1'b0}};
  assign fill_fire = fill_valid_q && fill_ready;
  assign fill_fire_id = fill_id_q;

endmodule
