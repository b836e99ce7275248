module aeg_hom_arv (
    input wire clk,
    input wire rst_n,
    input wire init_done,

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

  // read arrival
  wire rd_room;
  wire [SRC_W-1:0] rd_src;

  assign rd_room = init_done & (|(~rd_live)) & blt_avail;

  // only the index of the pick is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SRC_N-1:0] rd_src_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  aeg_rr_pick #(
      .N(SRC_N),
      .W(SRC_W)
  ) u_rd_src_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(lnk_hom_rd_valid & {SRC_N{rd_room}}),
      .advance(1'b1),
      .any(rd_take),
      .idx(rd_src),
      .onehot(rd_src_onehot)
  );

  // the replay flag needs nothing at the home
  /* verilator lint_off UNUSED */
  reg [MSG_W-1:0] rd_msg;

  always @* begin
    rd_msg = {MSG_W{1'b0}};
    for (t = 0; t < SRC_N; t = t + 1) begin
      if (rd_src == t[SRC_W-1:0]) begin
        rd_msg = lnk_hom_rd_msg[t*MSG_W+:MSG_W];
      end
    end
  end
  /* verilator lint_on UNUSED */
  assign rd_addr = rd_msg[AEG_MSG_ADDR_LSB+:LINE_W];
  assign rd_own  = rd_msg[AEG_MSG_OPC_LSB+:AEG_OPC_W] == AEG_MSG_RD_OWN;
  assign rd_rid  = rd_msg[AEG_MSG_RID_LSB+:RID_W];
  assign rd_soc  = rd_msg[AEG_MSG_SOC_LSB+:SRC_W];
  assign rd_sset = rd_msg[AEG_MSG_SET_LSB+:SRC_N];

  // prefer a tracker whose tag has no write ack outstanding
  reg [TRK_W-1:0] rd_new_any;
  reg [TRK_W-1:0] rd_new_idle;

  always @* begin
    rd_new_any  = {TRK_W{1'b0}};
    rd_new_idle = {TRK_W{1'b0}};
    rd_idle_any = 1'b0;
    for (t = RD_N - 1; t >= 0; t = t - 1) begin
      if (!rd_live[t]) begin
        rd_new_any = t[TRK_W-1:0];
      end
      if (!rd_live[t] && !tag_busy[t]) begin
        rd_new_idle = t[TRK_W-1:0];
        rd_idle_any = 1'b1;
      end
    end
    rd_new = rd_idle_any ? rd_new_idle : rd_new_any;
  end

  // writeback arrival
  wire wb_room;
  wire [SRC_W-1:0] wb_src;

  assign wb_room = init_done & (|(~wb_live));

  // only the index of the pick is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SRC_N-1:0] wb_src_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  aeg_rr_pick #(
      .N(SRC_N),
      .W(SRC_W)
  ) u_wb_src_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(lnk_hom_wb_valid & {SRC_N{wb_room}}),
      .advance(1'b1),
      .any(wb_take),
      .idx(wb_src),
      .onehot(wb_src_onehot)
  );

  /* verilator lint_off UNUSED */
  reg [MSG_W-1:0] wb_msg;

  always @* begin
    wb_msg = {MSG_W{1'b0}};
    for (t = 0; t < SRC_N; t = t + 1) begin
      if (wb_src == t[SRC_W-1:0]) begin
        wb_msg = lnk_hom_wb_msg[t*MSG_W+:MSG_W];
      end
    end
  end
  /* verilator lint_on UNUSED */
  assign wb_addr = wb_msg[AEG_MSG_ADDR_LSB+:LINE_W];
  assign wb_rid  = wb_msg[AEG_MSG_RID_LSB+:RID_W];
  assign wb_soc  = wb_msg[AEG_MSG_SOC_LSB+:SRC_W];

  always @* begin
    wb_new = {WB_W{1'b0}};
    for (w = WB_N - 1; w >= 0; w = w - 1) begin
      if (!wb_live[w]) begin
        wb_new = w[WB_W-1:0];
      end
    end
  end

  // ready to the source granted
  genvar g;
  generate
    for (g = 0; g < SRC_N; g = g + 1) begin : g_ready
      assign hom_rd_ready[g] = rd_take & (rd_src == g);
      assign hom_wb_ready[g] = wb_take & (wb_src == g);
    end
  endgenerate

endmodule
