module aeg_rqt_rx #(
    parameter N = 96,
    parameter ID_W = 7,
    parameter LINE_W = 42,
    parameter MSG_W = 80,
    parameter SOCKS = 4,
    parameter HID_W = 6,
    parameter ERR_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire init,

    // completions and writeback grants
    input wire lnk_rqt_valid,
    output wire rqt_in_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the valid, socket, flag and reserved fields are not read
    input wire [MSG_W-1:0] lnk_rqt_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [1:0] lnk_rqt_src,

    // tracker states
    input wire [N*LINE_W-1:0] trk_addr,
    input wire [N-1:0] in_comp,
    input wire [N-1:0] is_rd,
    input wire [N-1:0] trk_mark,
    input wire [N-1:0] mark_set,

    output wire [ID_W-1:0] in_rid,
    output wire [HID_W-1:0] in_hid,
    output wire [SOCKS-1:0] in_set,
    output wire [1:0] in_st,
    output wire [N-1:0] cd_keep,
    output wire [N-1:0] cd_drop,
    output wire [N-1:0] wg_oh,

    // unexpected messages
    output reg rqt_err_valid,
    output reg [ERR_W-1:0] rqt_err_code,
    output reg [31:0] rqt_err_info
);

  `include "aeg_defs.vh"

  function [N-1:0] decode;
    input [ID_W-1:0] id;
    begin
      decode = {{(N - 1) {1'b0}}, 1'b1} << id;
    end
  endfunction

  wire in_fire = lnk_rqt_valid && rqt_in_ready;
  wire [AEG_OPC_W-1:0] in_opc = lnk_rqt_msg[AEG_MSG_OPC_LSB+:AEG_OPC_W];
  assign in_rid = lnk_rqt_msg[AEG_MSG_RID_LSB+:ID_W];
  assign in_hid = lnk_rqt_msg[AEG_MSG_HID_LSB+:HID_W];
  assign in_set = lnk_rqt_msg[AEG_MSG_SET_LSB+:SOCKS];
  assign in_st  = lnk_rqt_msg[AEG_MSG_ST_LSB+:2];
  wire [LINE_W-1:0] in_addr = lnk_rqt_msg[AEG_MSG_ADDR_LSB+:LINE_W];

  wire in_cd = in_fire && (in_opc == AEG_MSG_COMP_DATA);
  wire in_wg = in_fire && (in_opc == AEG_MSG_WB_GO);
  // every tracker's line is compared with the message's, beside the id decode, so the
  // check adds no select of the named tracker's address to the completion path
  wire [N-1:0] line_hit;
  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_line
      assign line_hit[i] = (trk_addr[i*LINE_W+:LINE_W] == in_addr);
    end
  endgenerate
  wire [N-1:0] in_oh = decode(in_rid) & line_hit;
  wire [N-1:0] cd_oh = in_cd ? in_oh & in_comp & is_rd : {N{1'b0}};
  assign wg_oh = in_wg ? in_oh & in_comp & ~is_rd : {N{1'b0}};

  // a mark taken in the cycle the completion arrives still drops it
  wire [N-1:0] cd_marked = trk_mark | mark_set;
  assign cd_keep = cd_oh & ~cd_marked;
  assign cd_drop = cd_oh & cd_marked;
  assign rqt_in_ready = init;

  // a message that no tracker waits for, or for another line, is dropped and reported
  localparam ERR_ADDR_W = 22;
  localparam [ERR_W-1:0] ERR_CODE = AEG_ERR_UNEXPECTED;

  wire unexpected = (in_cd || in_wg) && !(|cd_oh) && !(|wg_oh);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rqt_err_valid <= 1'b0;
      rqt_err_code  <= {ERR_W{1'b0}};
      rqt_err_info  <= 32'd0;
    end else begin
      rqt_err_valid <= unexpected;
      // code and info are loaded for every completion and grant, and read only with valid
      if (in_cd || in_wg) begin
        rqt_err_code <= ERR_CODE;
        rqt_err_info <= {in_addr[ERR_ADDR_W-1:0], ERR_CODE, in_opc, lnk_rqt_src};
      end
    end
  end

  reg [31:0] rqt_replay_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rqt_replay_count <= 32'd0;
    end else if (|cd_drop) begin
      rqt_replay_count <= rqt_replay_count + 32'd1;
    end
  end

endmodule
