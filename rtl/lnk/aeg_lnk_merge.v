module aeg_lnk_merge #(
    parameter SOURCES = 4,
    parameter INDEX_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [SOURCES-1:0] in_valid,
    output wire [SOURCES-1:0] in_grant,
    input wire [SOURCES*80-1:0] in_msg,
    input wire [SOURCES*2-1:0] in_src,
    input wire [SOURCES*512-1:0] in_data,

    output reg out_valid,
    input wire out_ready,
    output reg [79:0] out_msg,
    output reg [1:0] out_src,
    output reg [511:0] out_data
);

  // shared definitions, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "aeg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire load = !out_valid || out_ready;
  wire found;
  wire [SOURCES-1:0] pick;

  // round robin after the last grant
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INDEX_W-1:0] pick_index;
  /* verilator lint_on UNUSEDSIGNAL */

  aeg_rr_pick #(
      .N(SOURCES),
      .W(INDEX_W)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(in_valid),
      .advance(load),
      .any(found),
      .idx(pick_index),
      .onehot(pick)
  );

  assign in_grant = pick & {SOURCES{load}};

  // one-hot select of the granted source
  reg [AEG_MSG_W-1:0] pick_msg;
  reg [AEG_SOCK_W-1:0] pick_src;
  reg [AEG_DATA_W-1:0] pick_data;
  integer i;

  always @(*) begin
    pick_msg  = {AEG_MSG_W{1'b0}};
    pick_src  = {AEG_SOCK_W{1'b0}};
    pick_data = {AEG_DATA_W{1'b0}};
    for (i = 0; i < SOURCES; i = i + 1) begin
      pick_msg  = pick_msg | (in_msg[i*AEG_MSG_W+:AEG_MSG_W] & {AEG_MSG_W{pick[i]}});
      pick_src  = pick_src | (in_src[i*AEG_SOCK_W+:AEG_SOCK_W] & {AEG_SOCK_W{pick[i]}});
      pick_data = pick_data | (in_data[i*AEG_DATA_W+:AEG_DATA_W] & {AEG_DATA_W{pick[i]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= found;
    end
  end

  always @(posedge clk) begin
    if (load && found) begin
      out_msg  <= pick_msg;
      out_src  <= pick_src;
      out_data <= pick_data;
    end
  end

endmodule
