module aeg_hom_arv (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire [1:0] socket_id,

    // request queue heads, source socket s in bits [80*s +: 80]
    input  wire [  3:0] lnk_hom_rd_valid,
    output wire [  3:0] hom_rd_ready,
    input  wire [319:0] lnk_hom_rd_msg,
    input  wire [  3:0] lnk_hom_wb_valid,
    output wire [  3:0] hom_wb_ready,
    input  wire [319:0] lnk_hom_wb_msg,

    // tracker pools
    input wire [47:0] rd_live,
    input wire [47:0] tag_busy,
    input wire blt_avail,
    input wire [15:0] wb_live,

    // read taken
    output wire rd_take,
    output reg [5:0] rd_new,
    output reg rd_idle_any,
    output wire [41:0] rd_addr,
    output wire rd_own,
    output wire [6:0] rd_rid,
    output wire [1:0] rd_soc,
    output wire [3:0] rd_sset,

    // writeback taken
    output wire wb_take,
    output reg [3:0] wb_new,
    output wire [41:0] wb_addr,
    output wire [6:0] wb_rid,
    output wire [1:0] wb_soc
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RD_N = AEG_HOM_RD_N;
  localparam N = RD_N;
  localparam WB_N = AEG_HOM_WB_N;
  localparam TRK_W = AEG_HOM_W;
  localparam WB_W = 4;
  localparam SRC_N = AEG_SOCKS;
  localparam SRC_W = AEG_SOCK_W;
  localparam LINE_W = AEG_LINE_W;
  localparam MSG_W = AEG_MSG_W;
  localparam RID_W = AEG_RQT_W;

  integer t;
  integer w;

  // the local request comes late from the requester through the loopback,
  // so the local source is the late requester of each pick
  reg [SRC_N-1:0] self_hot;

  always @* begin
    self_hot = {SRC_N{1'b0}};
    self_hot[socket_id] = 1'b1;
  end

  wire [MSG_W-1:0] rd_local_msg = lnk_hom_rd_msg[socket_id*MSG_W+:MSG_W];
  wire [MSG_W-1:0] wb_local_msg = lnk_hom_wb_msg[socket_id*MSG_W+:MSG_W];

  function [MSG_W-1:0] msg_of;
    input [SRC_N*MSG_W-1:0] msgs;
    input [SRC_N-1:0] hot;
    integer m;
    begin
      msg_of = {MSG_W{1'b0}};
      for (m = 0; m < SRC_N; m = m + 1) begin
        msg_of = msg_of | (msgs[m*MSG_W+:MSG_W] & {MSG_W{hot[m]}});
      end
    end
  endfunction

  // trackers are taken at the end of the arrival stage, so the tracker
  // staged there counts as used, from a registered one-hot
  reg rd_take_q;
  reg [RD_N-1:0] rd_new_hot_q;
  reg [WB_N-1:0] wb_new_hot_q;
  reg wb_take_q;
  reg [RD_N-1:0] rd_new_hot;
  reg [WB_N-1:0] wb_new_hot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_take_q <= 1'b0;
      rd_new_hot_q <= {RD_N{1'b0}};
      wb_take_q <= 1'b0;
      wb_new_hot_q <= {WB_N{1'b0}};
    end else begin
      rd_take_q <= rd_take;
      rd_new_hot_q <= rd_new_hot;
      wb_take_q <= wb_take;
      wb_new_hot_q <= wb_new_hot;
    end
  end

  wire [RD_N-1:0] rd_used = rd_live | (rd_new_hot_q & {RD_N{rd_take_q}});
  wire [WB_N-1:0] wb_used = wb_live | (wb_new_hot_q & {WB_N{wb_take_q}});

  // read arrival
  wire rd_room;

  assign rd_room = init_done & (|(~rd_used)) & blt_avail;

  wire [SRC_N-1:0] rd_req = lnk_hom_rd_valid & {SRC_N{rd_room}};
  wire rd_local_valid = |(lnk_hom_rd_valid & self_hot);
  wire [SRC_N-1:0] rd_remote_hot;
  wire rd_local;

  aeg_rr_pick_late #(
      .N(SRC_N)
  ) u_rd_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(rd_req),
      .late_hot(self_hot),
      .late_en(rd_room),
      .late_req(rd_local_valid),
      .take(rd_take),
      .late_take(rd_local),
      .early_hot(rd_remote_hot),
      .grant(hom_rd_ready)
  );

  // the replay flag needs nothing at the home
  /* verilator lint_off UNUSED */
  wire [MSG_W-1:0] rd_remote_msg = msg_of(lnk_hom_rd_msg, rd_remote_hot);
  wire [MSG_W-1:0] rd_msg = rd_local ? rd_local_msg : rd_remote_msg;
  /* verilator lint_on UNUSED */

  assign rd_addr = rd_msg[AEG_MSG_ADDR_LSB+:LINE_W];
  assign rd_own  = rd_msg[AEG_MSG_OPC_LSB+:AEG_OPC_W] == AEG_MSG_RD_OWN;
  assign rd_rid  = rd_msg[AEG_MSG_RID_LSB+:RID_W];
  assign rd_soc  = rd_msg[AEG_MSG_SOC_LSB+:SRC_W];
  assign rd_sset = rd_msg[AEG_MSG_SET_LSB+:SRC_N];

  `include "aeg_prefix.vh"

  // lowest set bit
  function [RD_N-1:0] first_of;
    input [RD_N-1:0] vec;
    begin
      first_of = vec & ~below(vec);
    end
  endfunction

  // prefer a tracker whose tag has no write ack outstanding
  wire [ RD_N-1:0] rd_hot_any = first_of(~rd_used);
  wire [ RD_N-1:0] rd_hot_idle = first_of(~rd_used & ~tag_busy);
  reg  [TRK_W-1:0] rd_new_any;
  reg  [TRK_W-1:0] rd_new_idle;

  always @* begin
    rd_new_any  = {TRK_W{1'b0}};
    rd_new_idle = {TRK_W{1'b0}};
    rd_idle_any = 1'b0;
    for (t = 0; t < RD_N; t = t + 1) begin
      if (rd_hot_any[t]) begin
        rd_new_any = rd_new_any | t[TRK_W-1:0];
      end
      if (rd_hot_idle[t]) begin
        rd_new_idle = rd_new_idle | t[TRK_W-1:0];
        rd_idle_any = 1'b1;
      end
    end
    rd_new = rd_idle_any ? rd_new_idle : rd_new_any;
    rd_new_hot = rd_idle_any ? rd_hot_idle : rd_hot_any;
  end

  // writeback arrival
  wire wb_room;

  assign wb_room = init_done & (|(~wb_used));

  wire [SRC_N-1:0] wb_req = lnk_hom_wb_valid & {SRC_N{wb_room}};
  wire wb_local_valid = |(lnk_hom_wb_valid & self_hot);
  wire [SRC_N-1:0] wb_remote_hot;
  wire wb_local;

  aeg_rr_pick_late #(
      .N(SRC_N)
  ) u_wb_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(wb_req),
      .late_hot(self_hot),
      .late_en(wb_room),
      .late_req(wb_local_valid),
      .take(wb_take),
      .late_take(wb_local),
      .early_hot(wb_remote_hot),
      .grant(hom_wb_ready)
  );

  /* verilator lint_off UNUSED */
  wire [MSG_W-1:0] wb_remote_msg = msg_of(lnk_hom_wb_msg, wb_remote_hot);
  wire [MSG_W-1:0] wb_msg = wb_local ? wb_local_msg : wb_remote_msg;
  /* verilator lint_on UNUSED */

  assign wb_addr = wb_msg[AEG_MSG_ADDR_LSB+:LINE_W];
  assign wb_rid  = wb_msg[AEG_MSG_RID_LSB+:RID_W];
  assign wb_soc  = wb_msg[AEG_MSG_SOC_LSB+:SRC_W];

  always @* begin
    wb_new = {WB_W{1'b0}};
    wb_new_hot = {WB_N{1'b0}};
    for (w = WB_N - 1; w >= 0; w = w - 1) begin
      if (!wb_used[w]) begin
        wb_new = w[WB_W-1:0];
        wb_new_hot = {{(WB_N - 1) {1'b0}}, 1'b1} << w;
      end
    end
  end

endmodule
