module aeg_hom_msg (
    input wire clk,
    input wire rst_n,

    // read tracker fields, tracker t in each field's slice t
    input wire [48*4-1:0] rd_todo_flat,
    input wire [47:0] rd_own,
    input wire [48*2-1:0] rd_soc_flat,
    input wire [48*7-1:0] rd_rid_flat,
    input wire [48*6-1:0] rd_blt_flat,
    input wire [48*4-1:0] rd_pres_flat,
    input wire [47:0] rd_held,
    input wire [47:0] cmp_cand,
    input wire [64*42-1:0] trk_addr_flat,

    // writeback tracker fields
    input wire [15:0] go_cand,
    input wire [16*7-1:0] wb_rid_flat,
    input wire [16*2-1:0] wb_soc_flat,

    // line buffer read for completions
    output wire cf_want,
    output wire [5:0] cmp_trk,
    input wire cf_issue,
    input wire [511:0] buf_rdata,

    // tracker events, snoop copies taken per destination socket d in slice d
    output wire [4*48-1:0] snp_take_flat,
    output wire go_load,
    output wire [3:0] go_wb,
    output wire rsp_comp_fire,
    output reg [5:0] rsp_trk_q,

    // snoops, destination socket d on bit d and message slice d
    output wire [3:0] hom_snp_valid,
    input wire [3:0] lnk_snp_ready,
    output wire [4*80-1:0] hom_snp_msg,

    // completions and writeback grants
    output wire hom_rsp_valid,
    input wire lnk_hom_rsp_ready,
    output wire [79:0] hom_rsp_msg,
    output wire [1:0] hom_rsp_dst,
    output wire [511:0] hom_rsp_data
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RD_N = AEG_HOM_RD_N;
  localparam WB_N = AEG_HOM_WB_N;
  localparam TRK_N = AEG_HOM_N;
  localparam TRK_W = AEG_HOM_W;
  localparam WB_W = 4;
  localparam SRC_N = AEG_SOCKS;
  localparam SRC_W = AEG_SOCK_W;
  localparam LINE_W = AEG_LINE_W;
  localparam MSG_W = AEG_MSG_W;
  localparam DATA_W = AEG_DATA_W;
  localparam RID_W = AEG_RQT_W;
  localparam ST_W = 2;

  // writeback tracker w is tracker 48 + w
  localparam [1:0] WB_TOP = 2'b11;

  // unpacked views, read fields padded to every tracker number
  wire [SRC_N-1:0] rd_todo[0:TRK_N-1];
  wire [SRC_W-1:0] rd_soc[0:TRK_N-1];
  wire [RID_W-1:0] rd_rid[0:TRK_N-1];
  wire [TRK_W-1:0] rd_blt[0:TRK_N-1];
  wire [SRC_N-1:0] rd_pres[0:TRK_N-1];
  wire [TRK_N-1:0] rd_own_all = {{WB_N{1'b0}}, rd_own};
  wire [TRK_N-1:0] rd_held_all = {{WB_N{1'b0}}, rd_held};
  wire [LINE_W-1:0] trk_addr[0:TRK_N-1];
  wire [RID_W-1:0] wb_rid[0:WB_N-1];
  wire [SRC_W-1:0] wb_soc[0:WB_N-1];

  genvar g;
  generate
    for (g = 0; g < RD_N; g = g + 1) begin : g_rd
      assign rd_todo[g] = rd_todo_flat[g*SRC_N+:SRC_N];
      assign rd_soc[g]  = rd_soc_flat[g*SRC_W+:SRC_W];
      assign rd_rid[g]  = rd_rid_flat[g*RID_W+:RID_W];
      assign rd_blt[g]  = rd_blt_flat[g*TRK_W+:TRK_W];
      assign rd_pres[g] = rd_pres_flat[g*SRC_N+:SRC_N];
    end
    for (g = RD_N; g < TRK_N; g = g + 1) begin : g_rd_pad
      assign rd_todo[g] = {SRC_N{1'b0}};
      assign rd_soc[g]  = {SRC_W{1'b0}};
      assign rd_rid[g]  = {RID_W{1'b0}};
      assign rd_blt[g]  = {TRK_W{1'b0}};
      assign rd_pres[g] = {SRC_N{1'b0}};
    end
    for (g = 0; g < TRK_N; g = g + 1) begin : g_trk
      assign trk_addr[g] = trk_addr_flat[g*LINE_W+:LINE_W];
    end
    for (g = 0; g < WB_N; g = g + 1) begin : g_wb
      assign wb_rid[g] = wb_rid_flat[g*RID_W+:RID_W];
      assign wb_soc[g] = wb_soc_flat[g*SRC_W+:SRC_W];
    end
  endgenerate

  // snoop output, one pick, pick register, output register and skid per
  // destination socket
  // pick and skid state, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SRC_N-1:0] snp_pick_valid;
  wire [SRC_N*TRK_W-1:0] snp_pick_trk_flat;
  wire [SRC_N-1:0] snp_skid_valid;
  wire [SRC_N-1:0] snp_send;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar d;
  generate
    for (d = 0; d < SRC_N; d = d + 1) begin : g_dst
      reg pick_valid_q;
      reg [RD_N-1:0] pick_hot_q;
      reg [TRK_W-1:0] pick_trk_q;
      reg out_valid_q;
      reg [MSG_W-1:0] out_msg_q;
      reg skid_valid_q;
      reg [MSG_W-1:0] skid_msg_q;
      reg [RD_N-1:0] cand;
      reg [MSG_W-1:0] msg;
      wire any;
      wire [TRK_W-1:0] pick_trk;
      wire [RD_N-1:0] pick_hot;
      integer k;

      // the tracker in the pick register has its list bit cleared only at
      // the end of this cycle, so it is left out here
      always @* begin
        for (k = 0; k < RD_N; k = k + 1) begin
          cand[k] = rd_todo[k][d] & ~pick_hot_q[k];
        end
      end

      // the pick register moves on whenever the skid is empty, so neither the
      // pick nor the tracker lists wait for the late ready
      wire send = pick_valid_q & ~skid_valid_q;
      wire pick_open = ~pick_valid_q | ~skid_valid_q;

      // the priority moves one cycle after the grant, which keeps the second
      // prefix over the grant off the loop through the pick register
      aeg_rr_pick #(
          .N(RD_N),
          .W(TRK_W),
          .ADVANCE_LATE(1)
      ) u_pick (
          .clk(clk),
          .rst_n(rst_n),
          .req(cand),
          .advance(pick_open),
          .any(any),
          .idx(pick_trk),
          .onehot(pick_hot)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pick_valid_q <= 1'b0;
          pick_hot_q   <= {RD_N{1'b0}};
          pick_trk_q   <= {TRK_W{1'b0}};
        end else if (pick_open) begin
          pick_valid_q <= any;
          pick_hot_q   <= pick_hot;
          pick_trk_q   <= pick_trk;
        end
      end

      // message from the registered tracker number
      always @* begin
        msg = {MSG_W{1'b0}};
        msg[AEG_MSG_VLD] = 1'b1;
        msg[AEG_MSG_OPC_LSB+:AEG_OPC_W] = rd_own_all[pick_trk_q] ? AEG_MSG_SNP_INV : AEG_MSG_SNP_SHARED;
        msg[AEG_MSG_ADDR_LSB+:LINE_W] = trk_addr[pick_trk_q];
        msg[AEG_MSG_HID_LSB+:TRK_W] = pick_trk_q;
        msg[AEG_MSG_SOC_LSB+:SRC_W] = rd_soc[pick_trk_q];
      end

      // output register and skid, the late ready steers only these
      wire out_open = ~out_valid_q | lnk_snp_ready[d];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_valid_q  <= 1'b0;
          out_msg_q    <= {MSG_W{1'b0}};
          skid_valid_q <= 1'b0;
        end else if (out_open) begin
          out_valid_q  <= skid_valid_q | send;
          skid_valid_q <= 1'b0;
          if (skid_valid_q) begin
            out_msg_q <= skid_msg_q;
          end else if (send) begin
            out_msg_q <= msg;
          end
        end else if (send) begin
          skid_valid_q <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!out_open && send) begin
          skid_msg_q <= msg;
        end
      end

      assign hom_snp_valid[d] = out_valid_q;
      assign hom_snp_msg[d*MSG_W+:MSG_W] = out_msg_q;
      assign snp_take_flat[d*RD_N+:RD_N] = pick_hot_q;
      assign snp_pick_valid[d] = pick_valid_q;
      assign snp_pick_trk_flat[d*TRK_W+:TRK_W] = pick_trk_q;
      assign snp_skid_valid[d] = skid_valid_q;
      assign snp_send[d] = send;
    end
  endgenerate

  // completion and grant output
  reg rsp_valid_q;
  reg rsp_comp_q;
  reg [MSG_W-1:0] rsp_msg_q;
  reg [SRC_W-1:0] rsp_dst_q;
  reg [DATA_W-1:0] rsp_data_q;
  reg cf_q;
  reg [TRK_W-1:0] cf_trk_q;
  reg rsp_go_first_q;
  wire cmp_any;
  wire go_any;
  wire rsp_fire = rsp_valid_q & lnk_hom_rsp_ready;
  wire rsp_idle = (~rsp_valid_q | lnk_hom_rsp_ready) & ~cf_q;

  // only the index of the pick is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RD_N-1:0] cmp_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  aeg_rr_pick #(
      .N(RD_N),
      .W(TRK_W)
  ) u_cmp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(cmp_cand),
      .advance(cf_issue),
      .any(cmp_any),
      .idx(cmp_trk),
      .onehot(cmp_onehot)
  );

  // only the index of the pick is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WB_N-1:0] go_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  aeg_rr_pick #(
      .N(WB_N),
      .W(WB_W)
  ) u_go_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(go_cand),
      .advance(go_load),
      .any(go_any),
      .idx(go_wb),
      .onehot(go_onehot)
  );

  assign go_load = rsp_idle & go_any & (~cmp_any | rsp_go_first_q);
  assign cf_want = rsp_idle & cmp_any & ~go_load;

  // completion message
  reg [MSG_W-1:0] cmp_msg;
  reg [MSG_W-1:0] go_msg;

  always @* begin
    cmp_msg = {MSG_W{1'b0}};
    cmp_msg[AEG_MSG_VLD] = 1'b1;
    cmp_msg[AEG_MSG_OPC_LSB+:AEG_OPC_W] = AEG_MSG_COMP_DATA;
    cmp_msg[AEG_MSG_ADDR_LSB+:LINE_W] = trk_addr[cf_trk_q];
    cmp_msg[AEG_MSG_RID_LSB+:RID_W] = rd_rid[cf_trk_q];
    cmp_msg[AEG_MSG_HID_LSB+:TRK_W] = rd_blt[cf_trk_q];
    cmp_msg[AEG_MSG_SET_LSB+:SRC_N] = rd_pres[cf_trk_q];
    cmp_msg[AEG_MSG_ST_LSB+:ST_W] = (rd_held_all[cf_trk_q] & ~rd_own_all[cf_trk_q]) ? AEG_ST_S : AEG_ST_E;
    go_msg = {MSG_W{1'b0}};
    go_msg[AEG_MSG_VLD] = 1'b1;
    go_msg[AEG_MSG_OPC_LSB+:AEG_OPC_W] = AEG_MSG_WB_GO;
    go_msg[AEG_MSG_ADDR_LSB+:LINE_W] = trk_addr[{WB_TOP, go_wb}];
    go_msg[AEG_MSG_RID_LSB+:RID_W] = wb_rid[go_wb];
    go_msg[AEG_MSG_HID_LSB+:TRK_W] = {WB_TOP, go_wb};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_comp_q <= 1'b0;
      rsp_trk_q <= {TRK_W{1'b0}};
      rsp_msg_q <= {MSG_W{1'b0}};
      rsp_dst_q <= {SRC_W{1'b0}};
      cf_q <= 1'b0;
      cf_trk_q <= {TRK_W{1'b0}};
      rsp_go_first_q <= 1'b0;
    end else begin
      cf_q <= cf_issue;
      if (cf_issue) begin
        cf_trk_q <= cmp_trk;
      end
      if (go_load | cf_issue) begin
        rsp_go_first_q <= ~go_load;
      end
      if (cf_q) begin
        rsp_valid_q <= 1'b1;
        rsp_comp_q  <= 1'b1;
        rsp_trk_q   <= cf_trk_q;
        rsp_msg_q   <= cmp_msg;
        rsp_dst_q   <= rd_soc[cf_trk_q];
      end else if (go_load) begin
        rsp_valid_q <= 1'b1;
        rsp_comp_q  <= 1'b0;
        rsp_trk_q   <= {WB_TOP, go_wb};
        rsp_msg_q   <= go_msg;
        rsp_dst_q   <= wb_soc[go_wb];
      end else if (rsp_fire) begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cf_q) begin
      rsp_data_q <= buf_rdata;
    end
  end

  assign hom_rsp_valid = rsp_valid_q;
  assign hom_rsp_msg   = rsp_msg_q;
  assign hom_rsp_dst   = rsp_dst_q;
  assign hom_rsp_data  = rsp_data_q;

  assign rsp_comp_fire = rsp_fire & rsp_comp_q;

endmodule
