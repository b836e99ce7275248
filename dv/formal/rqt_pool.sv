module fv_rqt_pool #(
    parameter N = 8,
    parameter ID_W = 3,
    parameter CNT_W = 4,
    parameter WB_RSV = 2,
    parameter BV_RSV = 1
) (
    input logic clk,
    input logic init,
    input logic cfg_req_enable,
    input logic llc_req_valid,
    input logic llc_wb_valid,
    input logic biv_rsv_valid,
    input logic hold_busy,
    input logic [N-1:0] retire,
    input logic [N-1:0] retire_data
);

  `include "rqt_pool_env.svh"

  aeg_rqt_pool_sva #(
      .N(N),
      .CNT_W(CNT_W)
  ) u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .trk_vld(trk_vld),
      .alloc_rd(alloc_rd),
      .alloc_wb(alloc_wb),
      .alloc_bv(alloc_bv),
      .cnt_rd_q(u_pool.cnt_rd_q),
      .cnt_wb_q(u_pool.cnt_wb_q),
      .cnt_bv_q(u_pool.cnt_bv_q)
  );

endmodule
