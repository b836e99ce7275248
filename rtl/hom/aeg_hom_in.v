module aeg_hom_in (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // responses, acks and writeback data
    input wire lnk_hom_valid,
    output wire hom_in_ready,
    input wire [79:0] lnk_hom_msg,
    input wire [1:0] lnk_hom_src,
    input wire [511:0] lnk_hom_data,

    // what the trackers wait for
    input wire [48*4-1:0] rd_pend_flat,
    input wire [15:0] wb_gsel,
    input wire [15:0] wb_data,

    // registered message
    output reg [1:0] in_src_q,
    output reg [511:0] in_data_q,
    output wire [5:0] in_hid,
    output wire [3:0] in_wb,
    output wire [1:0] in_st,
    output wire in_flg,
    output wire in_buf_busy,

    // message kinds, and those awaited
    output wire in_snp,
    output wire in_snp_ok,
    output wire in_dirty,
    output wire in_ack,
    output wire in_wbd,
    output wire in_wbd_ok
);

  // shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RD_N = AEG_HOM_RD_N;
  localparam TRK_W = AEG_HOM_W;
  localparam WB_W = 4;
  localparam SRC_N = AEG_SOCKS;
  localparam SRC_W = AEG_SOCK_W;
  localparam MSG_W = AEG_MSG_W;
  localparam ST_W = 2;
  localparam [TRK_W-1:0] WB_BASE = RD_N;

  wire [SRC_N-1:0] rd_pend[0:RD_N-1];

  genvar g;
  generate
    for (g = 0; g < RD_N; g = g + 1) begin : g_rd
      assign rd_pend[g] = rd_pend_flat[g*SRC_N+:SRC_N];
    end
  endgenerate

  // input stage
  reg in_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // only opc, hid, st and flg of a message are used
  reg [MSG_W-1:0] in_msg_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hom_in_ready = init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_msg_q   <= {MSG_W{1'b0}};
      in_src_q   <= {SRC_W{1'b0}};
    end else begin
      in_valid_q <= lnk_hom_valid & hom_in_ready;
      if (lnk_hom_valid & hom_in_ready) begin
        in_msg_q <= lnk_hom_msg;
        in_src_q <= lnk_hom_src;
      end
    end
  end

  always @(posedge clk) begin
    if (lnk_hom_valid & hom_in_ready) begin
      in_data_q <= lnk_hom_data;
    end
  end

  wire [AEG_OPC_W-1:0] in_opc = in_msg_q[AEG_MSG_OPC_LSB+:AEG_OPC_W];
  assign in_hid = in_msg_q[AEG_MSG_HID_LSB+:TRK_W];
  assign in_st  = in_msg_q[AEG_MSG_ST_LSB+:ST_W];
  assign in_flg = in_msg_q[AEG_MSG_FLG];
  assign in_wb  = in_hid[WB_W-1:0];
  wire in_is_rd = in_hid < WB_BASE;

  // unexpected responses are dropped
  assign in_snp = in_valid_q & ((in_opc == AEG_MSG_SNP_RSP) | (in_opc == AEG_MSG_SNP_DATA));
  wire [SRC_N-1:0] in_pend = (in_hid < WB_BASE) ? rd_pend[in_hid] : {SRC_N{1'b0}};
  assign in_snp_ok = in_snp & in_pend[in_src_q];
  assign in_dirty = in_snp_ok & (in_opc == AEG_MSG_SNP_DATA);
  assign in_ack = in_valid_q & (in_opc == AEG_MSG_COMP_ACK);
  assign in_wbd = in_valid_q & (in_opc == AEG_MSG_WB_DATA);
  assign in_wbd_ok = in_wbd & ~in_is_rd & wb_gsel[in_wb] & ~wb_data[in_wb];

  // the response stage owns the write port in a cycle where it carries a line
  assign in_buf_busy = in_valid_q & ((in_opc == AEG_MSG_SNP_DATA) | (in_opc == AEG_MSG_WB_DATA));

endmodule
