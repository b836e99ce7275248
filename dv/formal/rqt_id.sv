module fv_rqt_id #(
    parameter N = 96,
    parameter ID_W = 7,
    parameter CNT_W = 8,
    parameter WB_RSV = 8,
    parameter BV_RSV = 4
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

  aeg_rqt_id_sva #(
      .N(N)
  ) u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_rd(alloc_rd),
      .alloc_wb(alloc_wb),
      .alloc_bv(alloc_bv),
      .retire(retire | retire_data)
  );

  function automatic logic [CNT_W-1:0] ones(input logic [N-1:0] vec);
    ones = '0;
    for (int i = 0; i < N; i++) begin
      ones = ones + CNT_W'(vec[i]);
    end
  endfunction

  // trackers left beyond the writeback and back-invalidation reserves
  function automatic logic keeps(input logic [CNT_W-1:0] rd, input logic [CNT_W-1:0] wb,
                                 input logic [CNT_W-1:0] bv);
    logic [CNT_W+1:0] used;
    logic [CNT_W+1:0] need;
    used = (CNT_W + 2)'(rd) + (CNT_W + 2)'(wb) + (CNT_W + 2)'(bv);
    need = (wb < WB_RSV ? (CNT_W + 2)'(WB_RSV - wb) : '0) + (bv < BV_RSV ? (CNT_W + 2)'(BV_RSV - bv) : '0);
    keeps = used + need <= (CNT_W + 2)'(N);
  endfunction

  wire [CNT_W-1:0] taken_rd = ones(~u_pool.free_q & is_rd);
  wire [CNT_W-1:0] taken_wb = ones(~u_pool.free_q & is_wb);
  wire [CNT_W-1:0] taken_bv = ones(~u_pool.free_q & is_bv);

  // induction helpers: the ids in use are the valid trackers, the pool's
  // counts are those of each class, its free set holds none in use, and its
  // room is that of the trackers outside the free set
  always @* begin
    if (rst_n) begin
      assert (u_sva.used_q == trk_vld);
      assert ((trk_vld & ~(is_rd | is_wb | is_bv)) == '0);
      assert ((is_rd & is_wb) == '0 && (is_rd & is_bv) == '0 && (is_wb & is_bv) == '0);
      assert (u_pool.cnt_rd_q == ones(trk_vld & is_rd));
      assert (u_pool.cnt_wb_q == ones(trk_vld & is_wb));
      assert (u_pool.cnt_bv_q == ones(trk_vld & is_bv));
      assert ((u_pool.free_q & trk_vld) == '0);
      assert ((~u_pool.free_q & ~(is_rd | is_wb | is_bv)) == '0);
      assert (u_pool.room_q == u_pool.rooms(taken_rd, taken_wb, taken_bv));
      assert (keeps(taken_rd, taken_wb, taken_bv));
    end
  end

endmodule
