module aeg_rqt_wbs #(
    parameter N = 96,
    parameter ID_W = 7,
    parameter LINE_W = 42,
    parameter DATA_W = 512,
    parameter SNP_W = 6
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
    input wire [SNP_W-1:0] snp_wbq_id,
    input wire wb_acc,
    input wire [ID_W-1:0] wb_id,
    input wire llc_wb_dirty,
    input wire [LINE_W-1:0] llc_wb_addr,
    output wire wbq_push,
    output wire [SNP_W-1:0] wbq_push_id,
    output wire wbq_hit,
    output wire [ID_W-1:0] wbq_row,
    output wire [N-1:0] give_oh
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

  // writeback search. the candidates are found in the cycle of the transfer and
  // registered, and the pick, the give and the answer follow in the next cycle, so
  // the snoop responder's address only reaches the line compares. the tracker given
  // in that cycle is left out of the search that runs beside it.
  wire wbq_fire = snp_wbq_valid && rqt_wbq_ready;
  wire [N-1:0] wbq_cand = wbq_line & ~give_oh & ((trk_vld & trk_dirty & ~trk_given) | fin_dirty);
  wire wbq_new_hit = wb_acc && llc_wb_dirty && (llc_wb_addr == snp_wbq_addr);

  reg found_valid_q;
  reg [N-1:0] found_q;
  reg found_new_q;
  reg [ID_W-1:0] found_new_id_q;
  reg [SNP_W-1:0] found_snp_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_valid_q <= 1'b0;
      found_q <= {N{1'b0}};
      found_new_q <= 1'b0;
    end else begin
      found_valid_q <= wbq_fire;
      found_q <= wbq_fire ? wbq_cand : {N{1'b0}};
      found_new_q <= wbq_fire && wbq_new_hit;
    end
  end

  always @(posedge clk) begin
    if (wbq_fire) begin
      found_new_id_q <= wb_id;
      found_snp_id_q <= snp_wbq_id;
    end
  end

  // an older tracker first, then the writeback accepted with the search
  wire found_old = |found_q;
  wire [N-1:0] found_pick = lowest(found_q);
  wire [N-1:0] found_new_oh = found_new_q ? decode(found_new_id_q) : {N{1'b0}};

  assign wbq_push = found_valid_q;
  assign wbq_push_id = found_snp_id_q;
  assign wbq_hit = found_old || found_new_q;
  assign wbq_row = found_old ? encode(found_pick) : found_new_id_q;
  assign give_oh = found_old ? found_pick : found_new_oh;

endmodule
