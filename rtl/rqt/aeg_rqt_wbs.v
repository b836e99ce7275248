module aeg_rqt_wbs #(
    parameter N = 96,
    parameter ID_W = 7,
    parameter LINE_W = 42,
    parameter DATA_W = 512
) (
    input wire clk,
    input wire rst_n,

    // back-invalidation outcomes
    input wire biv_fin_valid,
    input wire [ID_W-1:0] biv_fin_id,
    input wire biv_fin_dirty,
    input wire [DATA_W-1:0] biv_fin_data,
    input wire [N-1:0] in_bivw,
    output reg fin_valid_q,
    output reg [ID_W-1:0] fin_id_q,
    output reg fin_dirty_q,
    output reg [DATA_W-1:0] fin_data_q,
    output wire [N-1:0] fin_dirty,
    output wire [N-1:0] fin_clean,

    // writeback search
    input wire snp_wbq_valid,
    input wire rqt_wbq_ready,
    input wire [LINE_W-1:0] snp_wbq_addr,
    input wire [N-1:0] wbq_line,
    input wire [N-1:0] trk_vld,
    input wire [N-1:0] trk_dirty,
    input wire [N-1:0] trk_given,
    input wire wb_acc,
    input wire llc_wb_dirty,
    input wire [LINE_W-1:0] llc_wb_addr,
    output wire wbq_fire,
    output wire wbq_hit,
    output wire wbq_old_hit,
    output wire [ID_W-1:0] wbq_old_id,
    output wire [N-1:0] give_oh,
    output wire give_new
);

  `include "aeg_onehot.vh"

  function [N-1:0] decode;
    input [ID_W-1:0] id;
    begin
      decode = {{(N - 1) {1'b0}}, 1'b1} << id;
    end
  endfunction

  // back-invalidation outcomes, one cycle after the llc answer reaches aeg_biv.
  // a snoop answer for the same line comes at least one cycle later on the llc
  // port, so its writeback search still meets this outcome or its tracker.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid_q <= 1'b0;
      fin_id_q <= {ID_W{1'b0}};
      fin_dirty_q <= 1'b0;
    end else begin
      fin_valid_q <= biv_fin_valid;
      fin_id_q <= biv_fin_id;
      fin_dirty_q <= biv_fin_dirty;
    end
  end

  always @(posedge clk) begin
    if (biv_fin_valid && biv_fin_dirty) begin
      fin_data_q <= biv_fin_data;
    end
  end

  wire [N-1:0] fin_oh = fin_valid_q ? decode(fin_id_q) & in_bivw : {N{1'b0}};
  assign fin_dirty = fin_dirty_q ? fin_oh : {N{1'b0}};
  assign fin_clean = fin_dirty_q ? {N{1'b0}} : fin_oh;

  // writeback search, the line is taken by the first snoop that finds it
  assign wbq_fire  = snp_wbq_valid && rqt_wbq_ready;
  wire [N-1:0] wbq_cand = wbq_line & ((trk_vld & trk_dirty & ~trk_given) | fin_dirty);
  wire [N-1:0] wbq_pick = lowest(wbq_cand);
  assign wbq_old_hit = |wbq_cand;
  assign wbq_old_id  = encode(wbq_pick);
  wire wbq_new_hit = wb_acc && llc_wb_dirty && (llc_wb_addr == snp_wbq_addr);
  assign wbq_hit  = wbq_old_hit || wbq_new_hit;
  assign give_oh  = wbq_fire ? wbq_pick : {N{1'b0}};
  assign give_new = wbq_fire && !wbq_old_hit && wbq_new_hit;

endmodule
