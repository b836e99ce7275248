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

    // what the trackers and blocked lines wait for
    input wire [48*4-1:0] rd_todo_flat,
    input wire [48*4-1:0] rd_pend_flat,
    input wire [15:0] wb_gsel,
    input wire [15:0] wb_data,
    input wire [63:0] blt_valid,
    input wire [63:0] blt_done,
    input wire [63:0] blt_ack,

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
    output wire in_ack_ok,
    output wire in_wbd,
    output wire in_wbd_ok,

    // unexpected messages
    output reg hom_err_valid,
    output wire [3:0] hom_err_code,
    output reg [31:0] hom_err_info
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
  localparam ERR_ADDR_W = 22;
  localparam [TRK_W-1:0] WB_BASE = RD_N;

  wire [SRC_N-1:0] rd_todo[0:RD_N-1];
  wire [SRC_N-1:0] rd_pend[0:RD_N-1];

  genvar g;
  generate
    for (g = 0; g < RD_N; g = g + 1) begin : g_rd
      assign rd_todo[g] = rd_todo_flat[g*SRC_N+:SRC_N];
      assign rd_pend[g] = rd_pend_flat[g*SRC_N+:SRC_N];
    end
  endgenerate

  // input stage
  reg in_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the rid, soc, set and reserved fields are not used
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

  // a snoop response is awaited once its snoop has left and until it arrives
  assign in_snp = in_valid_q & ((in_opc == AEG_MSG_SNP_RSP) | (in_opc == AEG_MSG_SNP_DATA));
  wire [SRC_N-1:0] in_todo = (in_hid < WB_BASE) ? rd_todo[in_hid] : {SRC_N{1'b0}};
  wire [SRC_N-1:0] in_pend = (in_hid < WB_BASE) ? rd_pend[in_hid] : {SRC_N{1'b0}};
  assign in_snp_ok = in_snp & in_pend[in_src_q] & ~in_todo[in_src_q];
  assign in_dirty = in_snp_ok & (in_opc == AEG_MSG_SNP_DATA);

  // CompAck is awaited from the CompData of the entry's read
  assign in_ack = in_valid_q & (in_opc == AEG_MSG_COMP_ACK);
  assign in_ack_ok = in_ack & blt_valid[in_hid] & blt_done[in_hid] & ~blt_ack[in_hid];

  // WbData is awaited from the WbGo choice
  assign in_wbd = in_valid_q & (in_opc == AEG_MSG_WB_DATA);
  assign in_wbd_ok = in_wbd & ~in_is_rd & wb_gsel[in_wb] & ~wb_data[in_wb];

  // anything else is dropped and reported
  wire in_unexpected = (in_snp & ~in_snp_ok) | (in_ack & ~in_ack_ok) | (in_wbd & ~in_wbd_ok);
  localparam [AEG_ERR_W-1:0] ERR_CODE = AEG_ERR_UNEXPECTED;

  assign hom_err_code = ERR_CODE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hom_err_valid <= 1'b0;
      hom_err_info  <= 32'd0;
    end else begin
      hom_err_valid <= in_unexpected;
      if (in_unexpected) begin
        hom_err_info <= {in_msg_q[AEG_MSG_ADDR_LSB+:ERR_ADDR_W], ERR_CODE, in_opc, in_src_q};
      end
    end
  end

  // the response stage owns the write port in a cycle where it carries a line
  assign in_buf_busy = in_valid_q & ((in_opc == AEG_MSG_SNP_DATA) | (in_opc == AEG_MSG_WB_DATA));

endmodule
